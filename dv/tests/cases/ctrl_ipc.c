/* ctrl_ipc: table-driven control code (gcc -O2) and its IPC (doc/testplan.rst, "Control-code
   IPC"). A command sequencer reads 4-byte descriptors from DTCM (.data) and dispatches them
   through a dense switch that gcc compiles to a jump table (an indirect JALR per descriptor); a
   frame decoder is a table-driven state machine (next-state and action tables in DTCM, the action
   dispatched through a second switch). One warm-up pass trains the BTB and the bimodal table; the
   steady-state region is REPS further passes of both, bracketed by reads of minstret and mcycle.
   Results, in hundredths of an instruction per cycle (retired instructions x 100 / cycles):
   #0 sequencer and state machine together (the requirement's figure), #1 sequencer alone,
   #2 state machine alone; then, for region #0, #3 retired instructions, #4 cycles, #5
   mispredicts (mhpmcounter6), #6 dual-issue groups (mhpmcounter5), #7 interlock cycles
   (mhpmcounter9), #8 bank conflicts (mhpmcounter7), without limits. Every pass must give the
   same checksum as the warm-up pass. */
#include <stdint.h>

#define REPS 4

extern volatile uint32_t result;

enum { OP_MOV, OP_ADD, OP_SUB, OP_XOR, OP_SHL, OP_SHR, OP_ACC, OP_SKIPZ, OP_NOPS };

struct desc {
  uint8_t op;
  uint8_t dst;
  uint8_t src;
  uint8_t imm;
};

/* tables in DTCM: never written, so gcc would otherwise move them to .rodata (ITCM) */
#define IN_DTCM __attribute__((section(".data.ctrl_ipc")))

#define D(o, d, s, i) {OP_##o, d, s, i}
/* descriptors in DTCM: register moves, arithmetic, accumulations and conditional skips */
static IN_DTCM struct desc seq_prog[64] = {
    D(MOV, 0, 0, 5),   D(MOV, 1, 0, 7),   D(ADD, 2, 1, 0),   D(XOR, 3, 2, 9),
    D(SHL, 3, 0, 3),   D(ACC, 0, 3, 0),   D(SUB, 1, 0, 0),   D(SKIPZ, 0, 4, 2),
    D(ADD, 4, 3, 0),   D(SHR, 4, 0, 1),   D(MOV, 5, 0, 1),   D(ACC, 0, 4, 0),
    D(XOR, 6, 5, 17),  D(ADD, 7, 6, 0),   D(SKIPZ, 0, 7, 1), D(SUB, 7, 2, 0),
    D(SHL, 5, 0, 4),   D(ACC, 0, 5, 0),   D(ADD, 0, 5, 0),   D(SHR, 0, 0, 2),
    D(MOV, 2, 0, 0),   D(SKIPZ, 0, 2, 1), D(MOV, 2, 0, 99),  D(ACC, 0, 2, 0),
    D(XOR, 1, 0, 3),   D(ADD, 1, 7, 0),   D(SUB, 3, 1, 0),   D(ACC, 0, 3, 0),
    D(SHR, 3, 0, 5),   D(SHL, 6, 0, 1),   D(ADD, 6, 3, 0),   D(ACC, 0, 6, 0),
    D(MOV, 4, 0, 200), D(SUB, 4, 5, 0),   D(SKIPZ, 0, 4, 3), D(XOR, 4, 4, 1),
    D(ADD, 5, 4, 0),   D(ACC, 0, 5, 0),   D(SHL, 7, 0, 2),   D(ADD, 7, 1, 0),
    D(SHR, 2, 0, 1),   D(ACC, 0, 7, 0),   D(SUB, 0, 2, 0),   D(XOR, 2, 0, 33),
    D(MOV, 6, 0, 0),   D(SKIPZ, 0, 6, 1), D(ADD, 6, 6, 0),   D(ACC, 0, 2, 0),
    D(ADD, 3, 4, 0),   D(SHL, 3, 0, 1),   D(SUB, 5, 3, 0),   D(ACC, 0, 5, 0),
    D(XOR, 7, 3, 5),   D(SHR, 7, 0, 3),   D(ADD, 1, 7, 0),   D(ACC, 0, 1, 0),
    D(MOV, 0, 0, 11),  D(ADD, 0, 6, 0),   D(SUB, 2, 0, 0),   D(ACC, 0, 2, 0),
    D(SHL, 4, 0, 2),   D(XOR, 4, 1, 0),   D(ADD, 4, 0, 0),   D(ACC, 0, 4, 0),
};

static uint32_t regs[8];

static inline uint32_t rd_cycle(void) {
  uint32_t v;
  __asm__ volatile("csrr %0, mcycle" : "=r"(v));
  return v;
}

static inline uint32_t rd_instret(void) {
  uint32_t v;
  __asm__ volatile("csrr %0, minstret" : "=r"(v));
  return v;
}

__attribute__((noipa)) static uint32_t run_seq(const struct desc *d, int n, uint32_t *r) {
  uint32_t acc = 0;
  for (int k = 0; k < 8; k++) r[k] = 0;
  for (int i = 0; i < n; i++) {
    struct desc c = d[i];
    uint32_t *rd = &r[c.dst & 7];
    uint32_t rs = r[c.src & 7];
    switch (c.op) {
      case OP_MOV: *rd = c.imm; break;
      case OP_ADD: *rd += rs; break;
      case OP_SUB: *rd -= rs; break;
      case OP_XOR: *rd ^= rs + c.imm; break;
      case OP_SHL: *rd <<= (c.imm & 31); break;
      case OP_SHR: *rd >>= (c.imm & 31); break;
      case OP_ACC: acc = (acc << 1 | acc >> 31) + rs; break;
      case OP_SKIPZ:
        if (rs == 0) i += c.imm;
        break;
      default: return 0xdeadu;
    }
  }
  return acc ^ r[0];
}

/* Frame decoder: flag 0x7e opens and closes a frame, 0x7d escapes the next byte (xor 0x20),
   the first byte of a frame is its address, the others are summed; a frame with an address of
   zero is dropped. Input classes: 0 flag, 1 escape, 2 address-class (below 0x40), 3 other. */
enum { ST_IDLE, ST_ADDR, ST_BODY, ST_ESC, ST_NSTATES };
enum { CL_FLAG, CL_ESC, CL_LOW, CL_HIGH, CL_NCLASSES };
enum { A_NONE, A_OPEN, A_ADDR, A_DATA, A_EDATA, A_CLOSE, A_ABORT, A_NACTIONS };

static IN_DTCM uint8_t fsm_next[ST_NSTATES][CL_NCLASSES] = {
    /* IDLE */ {ST_ADDR, ST_IDLE, ST_IDLE, ST_IDLE},
    /* ADDR */ {ST_ADDR, ST_ESC, ST_BODY, ST_BODY},
    /* BODY */ {ST_ADDR, ST_ESC, ST_BODY, ST_BODY},
    /* ESC  */ {ST_IDLE, ST_IDLE, ST_BODY, ST_BODY},
};

static IN_DTCM uint8_t fsm_act[ST_NSTATES][CL_NCLASSES] = {
    /* IDLE */ {A_OPEN, A_NONE, A_NONE, A_NONE},
    /* ADDR */ {A_OPEN, A_NONE, A_ADDR, A_ADDR},
    /* BODY */ {A_CLOSE, A_NONE, A_DATA, A_DATA},
    /* ESC  */ {A_ABORT, A_ABORT, A_EDATA, A_EDATA},
};

static uint8_t stream[192];

__attribute__((noipa)) static uint32_t run_fsm(const uint8_t *s, int n) {
  uint32_t st = ST_IDLE;
  uint32_t addr = 0;
  uint32_t sum = 0;
  uint32_t frames = 0;
  uint32_t check = 0;
  for (int i = 0; i < n; i++) {
    uint32_t b = s[i];
    uint32_t cl = b == 0x7e ? CL_FLAG : b == 0x7d ? CL_ESC : b < 0x40 ? CL_LOW : CL_HIGH;
    uint32_t a = fsm_act[st][cl];
    st = fsm_next[st][cl];
    switch (a) {
      case A_NONE: break;
      case A_OPEN: addr = 0; sum = 0; break;
      case A_ADDR: addr = b; break;
      case A_DATA: sum += b; break;
      case A_EDATA: sum += b ^ 0x20; break;
      case A_CLOSE:
        if (addr != 0) {
          frames++;
          check = (check * 31) ^ (addr << 16) ^ sum;
        }
        addr = 0;
        sum = 0;
        break;
      case A_ABORT: addr = 0; sum = 0; check ^= 0x55; break;
      default: return 0xdeadu;
    }
  }
  return check + frames;
}

/* stream: frames of pseudo-random length and content with flags and escapes (a fixed LCG) */
static void make_stream(void) {
  uint32_t x = 12345u;
  int i = 0;
  while (i < (int)sizeof(stream)) {
    x = x * 1103515245u + 12345u;
    uint32_t r = x >> 16;
    uint32_t k = r & 15;
    stream[i++] = (k == 0 || k == 1) ? 0x7e : (k == 2) ? 0x7d : (uint8_t)(r >> 4);
  }
}

static uint32_t pass(void) {
  uint32_t a = run_seq(seq_prog, 64, regs);
  uint32_t b = run_fsm(stream, sizeof(stream));
  return a * 3 + b;
}

/* event counters (doc/registers.rst): mhpmcounter5 dual-issue groups, 6 mispredicts,
   7 bank conflicts, 9 interlock cycles */
#define HPM_READ(n) \
  ({ \
    uint32_t v_; \
    __asm__ volatile("csrr %0, mhpmcounter" #n : "=r"(v_)); \
    v_; \
  })

static uint32_t ipc100(uint32_t instret, uint32_t cycles) {
  return cycles ? (instret * 100u) / cycles : 0;
}

int main(void) {
  make_stream();
  uint32_t ref = pass(); /* warm-up: trains the BTB and the bimodal table */
  uint32_t ref_seq = run_seq(seq_prog, 64, regs);
  uint32_t ref_fsm = run_fsm(stream, sizeof(stream));
  uint32_t bad = 0;

  /* #0: both, REPS passes; the event counters read outside the minstret/mcycle bracket */
  uint32_t h5 = HPM_READ(5), h6 = HPM_READ(6), h7 = HPM_READ(7), h9 = HPM_READ(9);
  uint32_t i0 = rd_instret();
  uint32_t c0 = rd_cycle();
  for (int k = 0; k < REPS; k++) bad |= pass() ^ ref;
  uint32_t c1 = rd_cycle();
  uint32_t i1 = rd_instret();
  h5 = HPM_READ(5) - h5;
  h6 = HPM_READ(6) - h6;
  h7 = HPM_READ(7) - h7;
  h9 = HPM_READ(9) - h9;
  uint32_t cyc0 = c1 - c0, ins0 = i1 - i0;
  result = ipc100(ins0, cyc0);

  /* #1: sequencer alone */
  i0 = rd_instret();
  c0 = rd_cycle();
  for (int k = 0; k < REPS; k++) bad |= run_seq(seq_prog, 64, regs) ^ ref_seq;
  c1 = rd_cycle();
  i1 = rd_instret();
  result = ipc100(i1 - i0, c1 - c0);

  /* #2: state machine alone */
  i0 = rd_instret();
  c0 = rd_cycle();
  for (int k = 0; k < REPS; k++) bad |= run_fsm(stream, sizeof(stream)) ^ ref_fsm;
  c1 = rd_cycle();
  i1 = rd_instret();
  result = ipc100(i1 - i0, c1 - c0);

  /* #3..#8: region #0's instructions, cycles, mispredicts, dual-issue groups, interlock cycles,
     bank conflicts (no limits: the figures explain #0) */
  result = ins0;
  result = cyc0;
  result = h6;
  result = h5;
  result = h9;
  result = h7;

  if (ref == 0xdeadu || ref_seq == 0xdeadu) return 2;
  return bad ? 1 : 0;
}
