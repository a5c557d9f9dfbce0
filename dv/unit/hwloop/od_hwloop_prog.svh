// od_hwloop_prog: a test program for the hardware-loop testbench: abstract instructions at
// halfword addresses, generated as nested loop structures (the instruction-set page's LPSETUP,
// LBCTL and loop CSRs), forward jumps, CSR writes, and a HALT at the end. Addresses outside the
// generated code hold 32-bit no-ops.
typedef enum int {
  K_NOP,     // no effect, 16- or 32-bit
  K_JUMP,    // taken control transfer to target
  K_LPSETUP, // loop setup of lid with count and end
  K_CSRW,    // CSR write of csr with value
  K_LBCTL,   // loop-buffer control op
  K_HALT     // end of the program
} od_hwl_kind_e;

typedef struct {
  od_hwl_kind_e kind;
  int unsigned  len;     // bytes, 2 or 4
  int unsigned  lid;
  int unsigned  count;
  int unsigned  end_pc;
  int unsigned  target;
  logic [11:0]  csr;
  int unsigned  value;
  int unsigned  op;
} od_hwl_instr_t;

class od_hwloop_prog;
  localparam int unsigned MemBytes = 8192;

  od_hwl_instr_t mem[int unsigned];  // by pc
  int unsigned   pc;  // emit pointer
  od_hwloop_rng  rng;
  int unsigned   n_loops;
  bit            tail_nop;  // a 32-bit instruction must follow the body just generated

  function new(od_hwloop_rng r);
    rng = r;
  endfunction

  function od_hwl_instr_t at(int unsigned a);
    od_hwl_instr_t nop;
    if (mem.exists(a)) return mem[a];
    nop = '{kind: K_NOP, len: 4, default: 0};
    return nop;
  endfunction

  local function void emit(od_hwl_instr_t i);
    mem[pc] = i;
    pc += i.len;
  endfunction

  local function void emit_nop();
    od_hwl_instr_t i;
    i = '{kind: K_NOP, len: rng.chance(50) ? 2 : 4, default: 0};
    emit(i);
  endfunction

  // One block of 1..6 items; lids_free: loops that no enclosing loop uses.
  local function void gen_block(int unsigned depth, bit [1:0] lids_free, int unsigned enclosing);
    int unsigned n;
    bit          last_loop;  // the last item was a loop
    n = 1 + rng.below(6);
    last_loop = 0;
    for (int unsigned k = 0; k < n; k++) begin
      int unsigned r;
      r = rng.below(100);
      last_loop = 0;
      if ((r < 30) && (lids_free != 0) && (depth < 2) && (pc < MemBytes - 512)) begin
        gen_loop(depth, lids_free);
        last_loop = 1;
      end else if (r < 40) begin
        od_hwl_instr_t j;
        int unsigned m;
        int unsigned at_j;
        m    = 1 + rng.below(3);
        j    = '{kind: K_JUMP, len: rng.chance(50) ? 2 : 4, default: 0};
        at_j = pc;
        emit(j);
        for (int unsigned q = 0; q < m; q++) emit_nop();
        mem[at_j].target = pc;
      end else if (r < 44) begin
        od_hwl_instr_t c;
        c = '{kind: K_LBCTL, len: 4, op: rng.below(4), default: 0};
        emit(c);
      end else if ((r < 50) && (depth == 0)) begin
        od_hwl_instr_t c;
        int unsigned   s;
        s = rng.below(4);
        c = '{kind: K_CSRW, len: 4, default: 0};
        case (s)
          0: begin
            c.csr   = od_isa_pkg::CSR_ODLBCTL;
            c.value = rng.below(8);
          end
          1: begin
            c.csr   = rng.chance(50) ? od_isa_pkg::CSR_LP0COUNT : od_isa_pkg::CSR_LP1COUNT;
            c.value = rng.below(4);
          end
          default: begin
            c.csr   = rng.chance(50) ? od_isa_pkg::CSR_LP0START : od_isa_pkg::CSR_LP1START;
            c.value = rng.below(MemBytes) & ~1;
          end
        endcase
        emit(c);
      end else begin
        emit_nop();
      end
    end
    // A body does not end with a taken jump (its loop would never count down); sometimes it
    // ends with a write of its own count (the instruction-set page's own-write rule).
    // A body that ends with an inner loop shares that loop's end when nothing follows it.
    if ((depth > 0) && !(last_loop && rng.chance(40))) begin
      od_hwl_instr_t last;
      int unsigned   r;
      r = rng.below(100);
      if (r < 5) begin
        // own count write: count 0 or 1 after the write ends the loop
        last = '{kind: K_CSRW, len: 4, default: 0};
        last.csr   = (enclosing == 0) ? od_isa_pkg::CSR_LP0COUNT : od_isa_pkg::CSR_LP1COUNT;
        last.value = rng.below(2);
        emit(last);
      end else if (r < 9) begin
        // own end write: the same end (still the last instruction) or an address never reached
        last = '{kind: K_CSRW, len: 4, default: 0};
        last.csr   = (enclosing == 0) ? od_isa_pkg::CSR_LP0END : od_isa_pkg::CSR_LP1END;
        last.value = rng.chance(50) ? (pc + 4) : 2;
        emit(last);
      end else if ((r < 14) && (lids_free != 0)) begin
        // a loop setup as the last instruction of the body; its own one-instruction body is the
        // 32-bit instruction that follows the enclosing loop's end
        last = '{kind: K_LPSETUP, len: 4, default: 0};
        last.lid    = lids_free[0] ? 0 : 1;
        last.count  = rng.below(4);
        last.end_pc = pc + 8;
        emit(last);
        tail_nop = 1;
      end else begin
        emit_nop();
      end
    end
  endfunction

  local function void gen_loop(int unsigned depth, bit [1:0] lids_free);
    od_hwl_instr_t l;
    int unsigned   lid;
    int unsigned   at_l;
    int unsigned   counts[7] = '{0, 1, 2, 2, 3, 4, 6};
    lid = (lids_free == 2'b11) ? rng.below(2) : (lids_free[0] ? 0 : 1);
    l = '{kind: K_LPSETUP, len: 4, lid: lid, count: counts[rng.below(7)], default: 0};
    at_l = pc;
    emit(l);
    n_loops++;
    tail_nop = 0;
    if (rng.chance(15)) begin
      emit_nop();  // one-instruction body
    end else begin
      gen_block(depth + 1, lids_free & ~(2'b01 << lid), lid);
    end
    mem[at_l].end_pc = pc;
    if (tail_nop) begin
      od_hwl_instr_t n4;
      n4 = '{kind: K_NOP, len: 4, default: 0};
      emit(n4);
      tail_nop = 0;
    end
  endfunction

  function void generate_prog();
    od_hwl_instr_t h;
    mem.delete();
    pc      = 0;
    n_loops = 0;
    while ((pc < MemBytes - 1024) && (n_loops < 6)) begin
      gen_block(0, 2'b11, 0);
    end
    h = '{kind: K_HALT, len: 4, default: 0};
    emit(h);
  endfunction
endclass
