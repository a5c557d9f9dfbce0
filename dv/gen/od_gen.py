#!/usr/bin/env python3
"""od_gen.py: constrained-random instruction streams for the Omaha-DSP top-level tests.

A stream is named by a readable seed name PROFILE_N (for example alu_dense_1): the profile
selects the instruction mix, the whole name fixes the random seed (CRC-32 of the name), so a
name always gives the same program. Output is an assembly file for dv/sw/crt0.S (it defines
main, ends with OD_PASS) using the macros of dv/sw/od_dsp_asm.h and od_test.h.

What the streams contain:
  * RV32IM(C) ALU, multiply and divide with dense register dependencies (sources drawn mostly
    from the last few destinations), so that both slot orders and every forwarding distance
    occur; the assembler compresses eligible instructions, mixing 16- and 32-bit code;
  * loads and stores of every width to small windows in X DTCM, Y DTCM and ITCM (aliasing,
    store-to-load forwarding, both banks);
  * forward branches and jumps over short runs, counted loops (backward branches, nested two
    deep, always terminating), calls to leaf functions, indirect jumps;
  * DSP profiles: SIMD ALU, compares, flag logic, static and dynamic predication, BRF,
    address-register loads and stores in every mode (pointers kept inside modulo windows so
    they never leave their buffer), bit-reversed walks, dual X/Y loads, CSR reads of DSP state;
  * exception profiles: illegal encodings, ECALL/EBREAK, misaligned and access-fault loads and
    stores, faulting dual loads, all resumed by od_skip_handler;
  * MAC and hardware-loop instructions when the profile asks for them;
  * F profiles: every RV32F instruction with static and dynamic rounding modes (frm rewritten
    now and then), operands drawn from a pool of special values (signed zeros, infinities,
    quiet and signaling NaNs, subnormals, the range limits, values near 1) and from recent FP
    results (dense FPR dependencies, FMA chains), FLW/FSW and their compressed forms to the
    X DTCM, Y DTCM and ITCM windows and the stack, int/FP moves and conversions, reads of
    fflags/fcsr (the accrued flags are then compared with the model through the destination
    register); fp_mix mixes them with the integer and DSP streams, fp_exc adds F exceptions
    (misaligned and faulting FLW/FSW, reserved rounding modes, a trapping load before FDIV or
    FSQRT), fp_user is user-level.
  * complex MAC and BF16 profile (cmac_bf16_mix): CMAC, CMSU, CMUL and their conjugate forms on
    both accumulator pairs, integer and Q15, on random, extreme (-1, +1 - 2^-15) and dual-loaded
    operands, often followed by EXTRP of the pair or another MAC; BFDOT accumulation chains,
    BFCVT.BF16.S and BFCVT.S.BF16 on packed BF16 operands drawn from a pool of special values
    (signed zeros, infinities, quiet and signaling NaNs, subnormals, the range limits, ties)
    and from the FPRs; every frm; illegal forms (reserved op4, reserved selector, dynamic
    predicates where only static ones are allowed, reserved frm, FS Off) resumed by
    od_skip_handler; mixed with the MAC, SIMD, dual-load and F streams. The other profiles do
    not draw these kinds, so their streams are unchanged.
  * PMP profile (pmp_mix, class GenPmp): episodes that program the PMP entries with random
    modes, addresses and permissions over four data windows (X DTCM, Y DTCM, ITCM data, AXI
    space) and a block of small functions, then run loads, stores, dual loads and
    address-register accesses of every size at and around the region boundaries, and calls
    into the functions, in user or machine mode; every fault is resumed by the stream's own
    handler. Entry 0 stays TOR over the code (R X) and nothing is locked except, in the last
    episode, the entries of that episode. The scoreboard checks every instruction against the
    reference model.
Profiles marked user-level use no CSR other than fflags/frm/fcsr, no extension and no
exception: they also run under QEMU.

Usage: od_gen.py --seed-name alu_dense_1 --cfg npu|sensor -o out.S
       od_gen.py --list   (profiles)
"""
import argparse
import random
import sys
import zlib

# Registers the random instructions may write. Reserved: x0, sp, gp, s5 (an unmapped core-local
# address in exception profiles), s6 (index register of IDXR), s7/s8/s9 (ITCM/X/Y window bases),
# s10/s11 (loop counters), t5/t6 (check macros and the trap handler).
POOL = ['ra', 'tp', 't0', 't1', 't2', 's0', 's1', 'a0', 'a1', 'a2', 'a3', 'a4', 'a5', 'a6',
        'a7', 's2', 's3', 's4', 't3', 't4']

PROFILES = {
    # name: (user-level, weights)
    'alu_dense':    (True,  {'alu': 50, 'alui': 25, 'mul': 10, 'div': 3, 'mem': 6, 'br': 4,
                             'loop': 1, 'call': 1}),
    'mem_alias':    (True,  {'alu': 15, 'alui': 10, 'mul': 2, 'mem': 60, 'br': 6, 'loop': 2,
                             'call': 1}),
    'branch_loops': (True,  {'alu': 25, 'alui': 20, 'mul': 3, 'div': 1, 'mem': 10, 'br': 22,
                             'jal': 4, 'loop': 6, 'call': 4, 'ijmp': 2}),
    'dsp_mix':      (False, {'alu': 12, 'alui': 8, 'mul': 3, 'mem': 8, 'br': 4, 'loop': 2,
                             'simd': 22, 'cmp': 8, 'flog': 4, 'pred': 10, 'brf': 4, 'arls': 10,
                             'dld': 4, 'araddi': 2, 'csr': 2}),
    'dsp_mem':      (False, {'alu': 10, 'alui': 6, 'mem': 16, 'br': 3, 'loop': 2, 'simd': 8,
                             'cmp': 4, 'pred': 6, 'arls': 28, 'dld': 12, 'araddi': 4,
                             'bitrev': 3}),
    'exc_mix':      (False, {'alu': 20, 'alui': 12, 'mul': 3, 'mem': 14, 'br': 4, 'simd': 8,
                             'cmp': 3, 'pred': 4, 'arls': 8, 'dld': 4, 'exc': 10}),
    # for the units still to come
    'mac_mix':      (False, {'alu': 15, 'alui': 10, 'mem': 8, 'simd': 8, 'arls': 10, 'dld': 8,
                             'mac': 25, 'acc': 10, 'pred': 4}),
    'hwloop_mix':   (False, {'alu': 20, 'alui': 10, 'mem': 10, 'simd': 10, 'arls': 6,
                             'hwloop': 3, 'br': 2}),
    'fp_mix':       (False, {'alu': 10, 'alui': 6, 'mul': 2, 'mem': 6, 'br': 3, 'loop': 1,
                             'simd': 5, 'cmp': 2, 'pred': 3, 'arls': 4, 'dld': 2, 'mac': 3,
                             'araddi': 2,
                             'fp': 30, 'fma': 10, 'fpds': 1, 'fpmem': 10, 'fpmv': 8,
                             'fpcsr': 3}),
    'fp_exc':       (False, {'alu': 10, 'alui': 6, 'mem': 6, 'br': 2, 'fp': 25, 'fma': 8,
                             'fpds': 2, 'fpmem': 10, 'fpmv': 8, 'fpcsr': 3, 'exc': 3,
                             'fpexc': 6}),
    'fp_user':      (True,  {'alu': 12, 'alui': 8, 'mul': 2, 'mem': 6, 'br': 4, 'loop': 1,
                             'call': 1, 'fp': 30, 'fma': 12, 'fpds': 1, 'fpmem': 12, 'fpmv': 10,
                             'fpcsr': 3}),
    # complex MAC and BF16 with the MAC, SIMD, dual-load and F streams
    'cmac_bf16_mix': (False, {'alu': 8, 'alui': 5, 'mem': 5, 'br': 2, 'simd': 5, 'arls': 4,
                              'dld': 6, 'mac': 6, 'acc': 6, 'pred': 2, 'fp': 6, 'fma': 3,
                              'fpmv': 6, 'fpcsr': 3, 'cmac': 20, 'bf16': 20, 'cbfexc': 2,
                              'exc': 1}),
    # PMP episodes (GenPmp): random regions, then loads, stores, dual loads, address-register
    # accesses and fetches in user or machine mode
    'pmp_mix':      (False, {'pmp': 1}),
}

ALU_RR = ['add', 'sub', 'sll', 'slt', 'sltu', 'xor', 'srl', 'sra', 'or', 'and']
ALU_RI = ['addi', 'slti', 'sltiu', 'xori', 'ori', 'andi']
SHIFT_RI = ['slli', 'srli', 'srai']
MUL = ['mul', 'mulh', 'mulhsu', 'mulhu']
DIV = ['div', 'divu', 'rem', 'remu']
BRANCH = ['beq', 'bne', 'blt', 'bge', 'bltu', 'bgeu']
SIMD_RR = ['add16', 'sub16', 'adds16', 'subs16', 'add8', 'sub8', 'adds8', 'subs8', 'min16',
           'max16', 'min8', 'max8', 'pkll16', 'pkhh16', 'srar16', 'srar', 'bfext', 'bfextu',
           'bfins']
SIMD_UN = ['abs16', 'abs8', 'abs', 'cls', 'cls16', 'unpkl8', 'unpkh8', 'unpkl8u', 'unpkh8u',
           'swap16']
SIMD_SH = ['slli16', 'srai16', 'srari16']
SIMD_IMM = ['srari', 'clipi', 'clipui', 'qnt8', 'qnt16']
CMP_RR = ['cmpeq', 'cmpne', 'cmplt', 'cmpge', 'cmpltu', 'cmpgeu']
CMP_RI = ['cmpeqi', 'cmpnei', 'cmplti', 'cmpgei', 'cmpltui', 'cmpgeui']
FLOG2 = ['fland', 'flor', 'flxor', 'flandn', 'florn']
MAC = ['macd', 'msud', 'muld', 'macs', 'msus', 'muls', 'macxs', 'macl', 'dotss', 'dotuu',
       'dotsu']
# F: operations by operand shape, rounding-mode suffixes, and the operand value pool
FP_RR = ['fadd.s', 'fsub.s', 'fmul.s']
FP_RR_NORM = ['fsgnj.s', 'fsgnjn.s', 'fsgnjx.s', 'fmin.s', 'fmax.s']
FP_CMP = ['feq.s', 'flt.s', 'fle.s']
FP_FMA = ['fmadd.s', 'fmsub.s', 'fnmsub.s', 'fnmadd.s']
FP_RM = ['rne', 'rtz', 'rdn', 'rup', 'rmm', 'dyn', 'dyn']
FP_VALUES = [0x00000000, 0x80000000, 0x3f800000, 0xbf800000, 0x40000000, 0x40400000,
             0x3f000000, 0x7f800000, 0xff800000, 0x7fc00000, 0x7fc12345, 0x7f800001, 0xff800001,
             0x7f7fffff, 0xff7fffff, 0x00800000, 0x80800000, 0x00000001, 0x80000001,
             0x007fffff, 0x3f800001, 0x3f7fffff, 0x33800000, 0x4effffff, 0x4f000000, 0xcf000000,
             0x4f800000, 0x3eaaaaab, 0x00400000, 0x0b800000, 0x5f800000, 0x1f800000]
NUM_FPR = 32
CMAC = ['cmac', 'cmacj', 'cmsu', 'cmsuj', 'cmul', 'cmulj']
# packed complex operands at the extremes of Q15 (real part low)
CMAC_VALUES = [0x80008000, 0x7fff7fff, 0x80007fff, 0x7fff8000, 0x00008000, 0x80000000,
               0x00007fff, 0x7fff0000, 0x00010001, 0xffffffff]
# BF16 values: zeros, +-1, infinities, quiet and signaling NaNs, the largest finite values,
# the smallest normal, subnormals, 1 + 2^-7, 2^-12 (its square is half an ulp of 1.0), 2^-75,
# 2, 2^64, 2^-70
BF16_VALUES = [0x0000, 0x8000, 0x3f80, 0xbf80, 0x7f80, 0xff80, 0x7fc0, 0x7f81, 0xffa0, 0x7f7f,
               0xff7f, 0x0080, 0x0001, 0x807f, 0x3f81, 0x3980, 0x1a00, 0x4000, 0x5f80, 0x1c80]
DYN_PRED = ['PRED_Z', 'PRED_NZ', 'PRED_S', 'PRED_NS', 'PRED_V', 'PRED_NV', 'PRED_P', 'PRED_NP']
AR_LD = {'arlb': 1, 'arlbu': 1, 'arlh': 2, 'arlhu': 2, 'arlw': 4}
AR_ST = {'arsb': 1, 'arsh': 2, 'arsw': 4}
RV_LD = {'lb': 1, 'lbu': 1, 'lh': 2, 'lhu': 2, 'lw': 4}
RV_ST = {'sb': 1, 'sh': 2, 'sw': 4}

# Data windows (bytes) and the modulo buffers inside them (offset, length) that keep address
# registers within the window whatever the update.
WIN = 256
MOD_OFF = 64
MOD_LEN = {'npu': [128, 96, 64], 'sensor': [96, 64, 40]}
# AR roles: 0, 2, 4 in X; 1, 3, 5 in Y; 6 in ITCM; 7 bit-reversed in X
AR_REGION = {0: 'x', 1: 'y', 2: 'x', 3: 'y', 4: 'x', 5: 'y', 6: 'i', 7: 'x'}
BITREV_OFF = 0          # 16 words at the start of the X window, aligned to 64
FP_STACK = 128          # bytes of stack the F profiles reserve for sp-relative FLW/FSW
N_INSTR = {'npu': 2500, 'sensor': 900}


# Interrupt storms (seed names irq_PROFILE_N): the stream of PROFILE_N, run with interrupts on.
# Pins 0..3 are edge sources, 4..7 level sources, with priorities 1..7 drawn from the seed; the
# test bench's storm (od_irq_storm) pulses and holds them at random; one handler for every
# source checks mcause and odlevel and returns; nesting past the shadow-stack depth goes through
# the shipped spill and fill handlers (od_ss_trap_vector on mtvec).
IRQ_PINS = 8
IRQ_EDGE_MASK = 0x0F
IRQ_LEVEL_MASK = 0xF0
IRQ_STORM_MEAN = 60


class Gen:
    def __init__(self, name, cfg):
        self.name = name
        self.cfg = cfg
        self.irq = name.startswith('irq_')
        if self.irq:
            name = name[len('irq_'):]
        prof = name.rsplit('_', 1)[0]
        if prof not in PROFILES:
            sys.exit(f'unknown profile {prof} (from seed name {name}); see --list')
        self.prof = prof
        self.user, weights = PROFILES[prof]
        self.kinds = list(weights)
        self.weights = [weights[k] for k in self.kinds]
        self.rng = random.Random(zlib.crc32(name.encode()))
        self.out = []
        self.recent = []
        self.label_n = 0
        self.pending = []          # (label, instructions left before it is placed)
        self.loop_depth = 0
        self.leaves = 0
        self.dsp = not self.user
        self.exc = 'exc' in weights
        self.lens = MOD_LEN[cfg]
        self.fp = 'fp' in weights
        self.frecent = []

    # ---- helpers ---------------------------------------------------------------------------
    def emit(self, s):
        self.out.append('  ' + s)
        self.tick()

    def raw(self, s):
        self.out.append(s)

    def label(self):
        self.label_n += 1
        return f'.Lg{self.label_n}'

    def tick(self):
        keep = []
        for lab, n in self.pending:
            if n <= 1:
                self.out.append(f'{lab}:')
            else:
                keep.append((lab, n - 1))
        self.pending = keep

    def flush_labels(self):
        for lab, _ in self.pending:
            self.out.append(f'{lab}:')
        self.pending = []

    def dst(self):
        r = self.rng.choice(POOL)
        self.recent.append(r)
        self.recent = self.recent[-4:]
        return r

    def src(self):
        # dense dependencies: mostly one of the last few destinations
        if self.recent and self.rng.random() < 0.65:
            return self.rng.choice(self.recent)
        if self.rng.random() < 0.05:
            return 'zero'
        return self.rng.choice(POOL)

    def imm12(self):
        return self.rng.choice([0, 1, -1, 2047, -2048, self.rng.randint(-2048, 2047)])

    def value(self):
        return self.rng.choice([0, 1, -1, 0x7fffffff, 0x80000000, 0x7fff, 0x8000, 0xffff,
                                0x7f7f7f7f, 0x80808080, self.rng.getrandbits(32),
                                self.rng.getrandbits(32), self.rng.randint(-300, 300)])

    # ---- instruction kinds -----------------------------------------------------------------
    def g_alu(self):
        self.emit(f'{self.rng.choice(ALU_RR)} {self.dst()}, {self.src()}, {self.src()}')

    def g_alui(self):
        r = self.rng.random()
        if r < 0.55:
            self.emit(f'{self.rng.choice(ALU_RI)} {self.dst()}, {self.src()}, {self.imm12()}')
        elif r < 0.8:
            self.emit(f'{self.rng.choice(SHIFT_RI)} {self.dst()}, {self.src()}, '
                      f'{self.rng.randint(0, 31)}')
        elif r < 0.9:
            self.emit(f'lui {self.dst()}, {self.rng.getrandbits(20)}')
        elif r < 0.95:
            self.emit(f'auipc {self.dst()}, {self.rng.getrandbits(8)}')
        else:
            self.emit(f'li {self.dst()}, {self.value()}')

    def g_mul(self):
        self.emit(f'{self.rng.choice(MUL)} {self.dst()}, {self.src()}, {self.src()}')

    def g_div(self):
        self.emit(f'{self.rng.choice(DIV)} {self.dst()}, {self.src()}, {self.src()}')

    def mem_addr(self, size, misalign=False):
        base = self.rng.choice(['s8', 's8', 's9', 's9', 's7'])
        span = 64 if self.rng.random() < 0.7 else WIN   # small span: aliasing
        off = self.rng.randrange(0, span - 4 + 1, size)
        if misalign and size > 1:
            off += self.rng.randrange(1, size)
        return off, base

    def g_mem(self):
        if self.rng.random() < 0.5:
            op = self.rng.choice(list(RV_LD))
            off, base = self.mem_addr(RV_LD[op])
            self.emit(f'{op} {self.dst()}, {off}({base})')
        else:
            op = self.rng.choice(list(RV_ST))
            off, base = self.mem_addr(RV_ST[op])
            self.emit(f'{op} {self.src()}, {off}({base})')

    def g_br(self):
        lab = self.label()
        op = self.rng.choice(BRANCH)
        self.emit(f'{op} {self.src()}, {self.src()}, {lab}')
        self.pending.append((lab, self.rng.randint(1, 4)))

    def g_jal(self):
        lab = self.label()
        self.emit(f'j {lab}')
        self.pending.append((lab, self.rng.randint(1, 3)))

    def g_call(self):
        self.leaves += 1
        self.emit(f'call .Lleaf{self.rng.randrange(4)}')

    def g_ijmp(self):
        # one unit: no branch target may fall between the address and the jump
        r = self.rng.choice(['t0', 't1', 't2'])
        self.emit(f'la {r}, .Lleaf{self.rng.randrange(4)}\n  jalr ra, 0({r})')

    def g_loop(self):
        if self.loop_depth >= 2 or self.pending:
            self.g_alu()
            return
        cnt = 's10' if self.loop_depth == 0 else 's11'
        lab = self.label()
        self.loop_depth += 1
        self.emit(f'li {cnt}, {self.rng.randint(2, 5 if self.loop_depth == 1 else 3)}')
        self.raw(f'{lab}:')
        for _ in range(self.rng.randint(3, 14)):
            self.one()
        self.flush_labels()
        self.emit(f'addi {cnt}, {cnt}, -1')
        self.emit(f'bnez {cnt}, {lab}')
        self.loop_depth -= 1

    # ---- DSP extension -----------------------------------------------------------------------
    def pred(self, dyn_ok=True):
        r = self.rng.random()
        if r < 0.55:
            return ''
        if r < 0.8 or not dyn_ok:
            f = self.rng.randrange(8)
            return f', {self.rng.choice(["PRED_F", "PRED_NF"])}({f})'
        return f', {self.rng.choice(DYN_PRED)}'

    def g_simd(self):
        r = self.rng.random()
        d = self.dst()
        if r < 0.6:
            self.emit(f'{self.rng.choice(SIMD_RR)} {d}, {self.src()}, {self.src()}')
        elif r < 0.8:
            self.emit(f'{self.rng.choice(SIMD_UN)} {d}, {self.src()}')
        elif r < 0.9:
            self.emit(f'{self.rng.choice(SIMD_SH)} {d}, {self.src()}, {self.rng.randint(0, 15)}')
        else:
            self.emit(f'{self.rng.choice(SIMD_IMM)} {d}, {self.src()}, {self.rng.randint(0, 31)}')

    def g_cmp(self):
        f = self.rng.randrange(8)
        if self.rng.random() < 0.6:
            self.emit(f'{self.rng.choice(CMP_RR)} {f}, {self.src()}, {self.src()}'
                      f'{self.pred(False)}')
        else:
            self.emit(f'{self.rng.choice(CMP_RI)} {f}, {self.src()}, {self.rng.randint(-16, 15)}'
                      f'{self.pred(False)}')

    def g_flog(self):
        r = self.rng.random()
        fd = self.rng.randrange(8)
        if r < 0.7:
            self.emit(f'{self.rng.choice(FLOG2)} {fd}, {self.rng.randrange(8)}, '
                      f'{self.rng.randrange(8)}')
        elif r < 0.8:
            self.emit(f'flset {fd}')
        elif r < 0.9:
            self.emit(f'flclr {fd}')
        else:
            self.emit(f'flmov {fd}, {self.rng.randrange(8)}')

    def g_pred(self):
        # a predicated SIMD or RV-style operation, often right after the compare that sets it
        if self.rng.random() < 0.4:
            self.g_cmp()
        d = self.dst()
        p = self.pred()
        if not p:
            p = f', PRED_F({self.rng.randrange(8)})'
        self.emit(f'{self.rng.choice(SIMD_RR)} {d}, {self.src()}, {self.src()}{p}')

    def g_brf(self):
        lab = self.label()
        rt = self.src()
        p = self.pred()
        self.emit(f'brf {rt}, {lab}{p}')
        self.pending.append((lab, self.rng.randint(1, 4)))

    def ar_pick(self, dual=False):
        return self.rng.choice([0, 1, 2, 3, 4, 5, 6, 7] if not dual else [0, 1, 2, 3, 4, 5])

    def g_arls(self):
        ar = self.rng.choice([0, 1, 2, 3, 4, 5, 6])
        load = self.rng.random() < 0.6
        op = self.rng.choice(list(AR_LD if load else AR_ST))
        size = (AR_LD if load else AR_ST)[op]
        mode = self.rng.choice(['AM_POSTM', 'AM_POSTI', 'AM_PREM', 'AM_PREI', 'AM_IDXR',
                                'AM_IDXI'])
        reg = self.dst() if load else self.src()
        p = self.pred(dyn_ok=load)
        if mode == 'AM_IDXR':
            self.emit(f'{op}.x {reg}, {ar}, s6{p}')
            return
        if mode in ('AM_POSTM', 'AM_PREM'):
            off = 0
        elif mode == 'AM_IDXI':
            off = self.rng.randrange(max(-32, -60 // size), min(31, 60 // size) + 1)
        else:
            # pointer steps stay multiples of 4 so word accesses remain aligned
            lim = min(31, 32 // size)
            step = 4 // size
            off = self.rng.randrange(-lim, lim + 1)
            off -= off % step
        self.emit(f'{op} {reg}, {ar}, {mode}, {off}{p}')

    def g_dld(self):
        x = self.rng.choice([0, 2, 4])
        y = self.rng.choice([1, 3, 5])
        rx = self.dst()
        ry = self.dst()
        while ry == rx:
            ry = self.rng.choice(POOL)
        p = self.pred()
        self.emit(f'dld {rx}, {ry}, {x}, {y}{p}')

    def g_araddi(self):
        ar = self.rng.choice([0, 1, 2, 3, 4, 5, 6])
        self.emit(f'araddi {ar}, {self.rng.randrange(-10, 11) * 4}')

    def g_bitrev(self):
        # a short bit-reversed walk from the buffer start, emitted as one unit: fewer than N
        # steps, so the reverse carry never runs into the bits below the word size
        seq = ['arwr 7, ARSEL_A, s8']
        for _ in range(self.rng.randint(1, 6)):
            op = self.rng.choice(['arlw', 'arlw', 'arsw'])
            reg = self.dst() if op == 'arlw' else self.src()
            seq.append(f'{op} {reg}, 7, AM_POSTM')
        self.emit('\n  '.join(seq))

    def g_csr(self):
        c = self.rng.choice(['CSR_ODFLAGS', 'CSR_ODGPRSAT', 'CSR_AR_A(0)', 'CSR_AR_A(3)',
                             'CSR_ODARMODE', 'minstret', 'mcycle', 'CSR_MHPMCOUNTER3 + 2'])
        self.emit(f'csrr {self.dst()}, {c}')

    def g_idx(self):
        self.emit(f'li s6, {self.rng.randrange(-32, 33, 4)}')

    # ---- exceptions --------------------------------------------------------------------------
    def g_exc(self):
        k = self.rng.randrange(9)
        if k == 6:
            # misaligned IDXR access, as one unit with the index set around it
            self.emit(f'li s6, 2\n  arlw.x {self.dst()}, {self.rng.choice([0, 1])}, s6\n'
                      f'  li s6, {self.rng.randrange(-32, 33, 4)}')
            return
        if k == 0:
            self.emit(self.rng.choice(['.word 0xffffffff', '.word 0x06c5c50b',
                                       '.word 0x40c5850b', '.word 0x00f5d50b', '.half 0x0000',
                                       'csrr t3, 0x7ff', 'csrw mhartid, zero']))
        elif k == 1:
            self.emit(self.rng.choice(['ecall', 'ebreak', 'c.ebreak']))
        elif k in (2, 3):
            op = self.rng.choice(['lh', 'lhu', 'lw', 'sh', 'sw'])
            size = {'lh': 2, 'lhu': 2, 'lw': 4, 'sh': 2, 'sw': 4}[op]
            off, base = self.mem_addr(size, misalign=True)
            r = self.dst() if op[0] == 'l' else self.src()
            self.emit(f'{op} {r}, {off}({base})')
        elif k == 4:
            op = self.rng.choice(['lw', 'lbu', 'sw', 'sb'])
            r = self.dst() if op[0] == 'l' else self.src()
            self.emit(f'{op} {r}, {self.rng.randrange(0, 256, 4)}(s5)')
        elif k == 5:
            # dual load with the X and Y pointers swapped: access fault
            self.emit(f'dld {self.dst()}, {self.dst()}, 1, 0')
        elif k == 7:
            self.emit(f'cmpeq {self.rng.randrange(8)}, {self.src()}, {self.src()}, PRED_Z')
        else:
            self.emit(f'dld {self.dst()}, {self.dst()}, 2, 2')

    # ---- units still to come (MAC, hardware loops, FP) ---------------------------------------
    def g_mac(self):
        op = self.rng.choice(MAC)
        acc = self.rng.choice([0, 2]) if op in ('macd', 'msud', 'muld') else self.rng.randrange(4)
        frac = '.f' if op[:3] != 'dot' and self.rng.random() < 0.4 else ''
        self.emit(f'{op}{frac} {acc}, {self.src()}, {self.src()}{self.pred()}')

    def g_acc(self):
        r = self.rng.random()
        s = self.rng.randrange(4)
        if r < 0.4:
            self.emit(f'extr {self.dst()}, {s}, {self.rng.randint(0, 31)}, '
                      f'{self.rng.randrange(3)}, {self.rng.randrange(2)}')
        elif r < 0.55:
            self.emit(f'extrh {self.dst()}, {s}, 16, {self.rng.randrange(3)}, 1')
        elif r < 0.65:
            self.emit(f'extrp {self.dst()}, {self.rng.choice([0, 2])}, 16, 1, 1')
        elif r < 0.8:
            self.emit(f'accwl {s}, {self.src()}')
        elif r < 0.9:
            self.emit(f'accclr {s}')
        else:
            self.emit(f'accmv {s}, {self.rng.randrange(4)}')

    def g_hwloop(self):
        if self.loop_depth >= 2 or self.pending:
            self.g_alu()
            return
        # LPSETUPI for short bodies is used by directed tests; here LPSETUP takes the count from
        # a register, and its end offset reaches 4094 bytes whatever the body becomes
        lid = 1 - self.loop_depth
        cnt = 's10' if self.loop_depth == 0 else 's11'
        end = self.label()
        self.loop_depth += 1
        self.emit(f'li {cnt}, {self.rng.randint(0, 6)}\n  lpsetup {lid}, {cnt}, {end}')
        for _ in range(self.rng.randint(2, 10)):
            k = self.rng.choice(['alu', 'alui', 'simd', 'mem', 'hwloop'])
            getattr(self, 'g_' + k)()
        self.flush_labels()
        self.emit('nop')
        self.raw(f'{end}:')
        self.loop_depth -= 1

    # ---- complex MAC and BF16 -----------------------------------------------------------------
    def g_cmac(self):
        r = self.rng.random()
        p = self.rng.randrange(2)
        op = self.rng.choice(CMAC) + ('.f' if self.rng.random() < 0.5 else '')
        if r < 0.15:
            # an extreme operand
            d = self.dst()
            self.emit(f'li {d}, 0x{self.rng.choice(CMAC_VALUES):08x}\n'
                      f'  {op} {p}, {d}, {self.src()}{self.pred()}')
        elif r < 0.35:
            # operands of a dual load, the complex MAC right behind it
            rx = self.dst()
            ry = self.dst()
            while ry == rx:
                ry = self.rng.choice(POOL)
            self.emit(f'dld {rx}, {ry}, {self.rng.choice([0, 2, 4])}, '
                      f'{self.rng.choice([1, 3, 5])}\n  {op} {p}, {rx}, {ry}{self.pred()}')
        else:
            self.emit(f'{op} {p}, {self.src()}, {self.src()}{self.pred()}')
        r = self.rng.random()
        if r < 0.2:
            self.emit(f'extrp {self.dst()}, {2 * p}, {self.rng.randint(0, 31)}, '
                      f'{self.rng.randrange(3)}, {self.rng.randrange(2)}')
        elif r < 0.3:
            self.emit(f'macd {2 * p}, {self.src()}, {self.src()}')

    def bf16val(self):
        # a special value of the pool, or a moderate one (products and sums then stay finite
        # most of the time, and NaN results do not take over the accumulation chains)
        if self.rng.random() < 0.25:
            return self.rng.choice(BF16_VALUES)
        return ((self.rng.getrandbits(1) << 15) | (self.rng.randint(100, 154) << 7) |
                self.rng.getrandbits(7))

    def bf16pair(self):
        d = self.dst()
        v = (self.bf16val() << 16) | self.bf16val()
        self.emit(f'li {d}, 0x{v:08x}')
        return d

    def g_bf16(self):
        r = self.rng.random()
        if r < 0.5:
            # fd often the last FP destination (accumulation chains); operands often fresh
            # packed BF16 values
            a = self.bf16pair() if self.rng.random() < 0.6 else self.src()
            b = self.bf16pair() if self.rng.random() < 0.4 else self.src()
            fd = self.fsrc() if self.rng.random() < 0.4 else self.fdst()
            self.frecent = (self.frecent + [fd])[-4:]
            if self.rng.random() < 0.3:
                # a moderate fd, so that chains restart from finite values
                d = self.dst()
                v = ((self.rng.getrandbits(1) << 31) | (self.rng.randint(100, 154) << 23) |
                     self.rng.getrandbits(23))
                self.emit(f'li {d}, 0x{v:08x}\n  fmv.w.x {fd}, {d}')
            self.emit(f'bfdot {fd}, {a}, {b}{self.pred(dyn_ok=False)}')
        elif r < 0.7:
            self.emit(f'bfcvt.bf16.s {self.dst()}, {self.fsrc()}, {self.fsrc()}{self.pred()}')
        elif r < 0.85:
            a = self.bf16pair() if self.rng.random() < 0.3 else self.src()
            self.emit(f'bfcvt.s.bf16 {self.fdst()}, {a}, {self.rng.randrange(2)}'
                      f'{self.pred(dyn_ok=False)}')
        else:
            # a moderate single through a GPR, so that chains restart from finite values
            v = self.fpval()
            d = self.dst()
            self.emit(f'li {d}, 0x{v:08x}\n  fmv.w.x {self.fdst()}, {d}')

    def g_cbfexc(self):
        # illegal complex MAC and BF16 forms, resumed after the instruction by od_skip_handler
        k = self.rng.randrange(6)
        if k == 0:
            self.emit(f'od_mac {self.rng.choice([14, 15])}, {self.rng.randrange(2)}, '
                      f'{self.rng.randrange(4)}, {self.src()}, {self.src()}, 0')
        elif k == 1:
            self.emit(f'bfcvt.s.bf16 {self.fdst()}, {self.src()}, {self.rng.randint(2, 31)}')
        elif k == 2:
            self.emit(f'bfdot {self.fdst()}, {self.src()}, {self.src()}, '
                      f'{self.rng.choice(DYN_PRED)}')
        elif k == 3:
            self.emit(f'bfcvt.s.bf16 {self.fdst()}, {self.src()}, {self.rng.randrange(2)}, '
                      f'{self.rng.choice(DYN_PRED)}')
        elif k == 4:
            self.emit(f'fsrmi {self.rng.randrange(5, 8)}\n  bfdot {self.fdst()}, {self.src()}, '
                      f'{self.src()}\n  bfcvt.bf16.s {self.dst()}, {self.fsrc()}, {self.fsrc()}'
                      f'\n  fsrmi {self.rng.randrange(5)}')
        else:
            # FS Off, then Dirty again (t0 is a pool register)
            self.emit(f'li t0, 0x6000\n  csrc mstatus, t0\n  bfdot {self.fdst()}, {self.src()}, '
                      f'{self.src()}\n  bfcvt.s.bf16 {self.fdst()}, {self.src()}, 1\n'
                      f'  li t0, 0x6000\n  csrs mstatus, t0')

    # ---- F extension -------------------------------------------------------------------------
    def fdst(self):
        r = f'f{self.rng.randrange(NUM_FPR)}'
        self.frecent.append(r)
        self.frecent = self.frecent[-4:]
        return r

    def fsrc(self):
        # dense dependencies: mostly one of the last few FP destinations
        if self.frecent and self.rng.random() < 0.6:
            return self.rng.choice(self.frecent)
        return f'f{self.rng.randrange(NUM_FPR)}'

    def rm(self):
        return self.rng.choice(FP_RM)

    def fpval(self):
        # a special value of the pool, or a finite value of moderate magnitude (so that results
        # stay away from NaN most of the time and every flag keeps being raised)
        if self.rng.random() < 0.4:
            return self.rng.choice(FP_VALUES)
        return ((self.rng.getrandbits(1) << 31) | (self.rng.randint(100, 154) << 23) |
                self.rng.getrandbits(23))

    def g_fp(self):
        r = self.rng.random()
        if r < 0.35:
            op = self.rng.choice(FP_RR)
            self.emit(f'{op} {self.fdst()}, {self.fsrc()}, {self.fsrc()}, {self.rm()}')
        elif r < 0.55:
            op = self.rng.choice(FP_RR_NORM)
            self.emit(f'{op} {self.fdst()}, {self.fsrc()}, {self.fsrc()}')
        elif r < 0.7:
            op = self.rng.choice(FP_CMP)
            self.emit(f'{op} {self.dst()}, {self.fsrc()}, {self.fsrc()}')
        elif r < 0.8:
            self.emit(f'fclass.s {self.dst()}, {self.fsrc()}')
        elif r < 0.9:
            op = self.rng.choice(['fcvt.w.s', 'fcvt.wu.s'])
            self.emit(f'{op} {self.dst()}, {self.fsrc()}, {self.rm()}')
        else:
            op = self.rng.choice(['fcvt.s.w', 'fcvt.s.wu'])
            self.emit(f'{op} {self.fdst()}, {self.src()}, {self.rm()}')

    def g_fma(self):
        # often a chain: the addend or a multiplicand is the previous FMA result
        op = self.rng.choice(FP_FMA)
        a, b, c = self.fsrc(), self.fsrc(), self.fsrc()
        self.emit(f'{op} {self.fdst()}, {a}, {b}, {c}, {self.rm()}')

    def g_fpds(self):
        if self.rng.random() < 0.5:
            self.emit(f'fdiv.s {self.fdst()}, {self.fsrc()}, {self.fsrc()}, {self.rm()}')
        else:
            self.emit(f'fsqrt.s {self.fdst()}, {self.fsrc()}, {self.rm()}')

    def g_fpmem(self):
        r = self.rng.random()
        load = self.rng.random() < 0.55
        if r < 0.25:
            # stack window: compressible to C.FLWSP / C.FSWSP
            off = self.rng.randrange(0, FP_STACK, 4)
            base = 'sp'
        elif r < 0.4:
            # s0/s1 point at the X and Y windows here: compressible to C.FLW / C.FSW
            off = self.rng.randrange(0, 64, 4)
            base = self.rng.choice(['s0', 's1'])
            reg = f'f{self.rng.randrange(8, 16)}'
            win = 'gx' if base == 's0' else 'gy'
            if load:
                self.frecent = (self.frecent + [reg])[-4:]
                self.emit(f'la {base}, {win}\n  flw {reg}, {off}({base})')
            else:
                self.emit(f'la {base}, {win}\n  fsw {reg}, {off}({base})')
            return
        else:
            off, base = self.mem_addr(4)
        if load:
            self.emit(f'flw {self.fdst()}, {off}({base})')
        else:
            self.emit(f'fsw {self.fsrc()}, {off}({base})')

    def g_fpmv(self):
        r = self.rng.random()
        if r < 0.3:
            self.emit(f'fmv.x.w {self.dst()}, {self.fsrc()}')
        elif r < 0.5:
            self.emit(f'fmv.w.x {self.fdst()}, {self.src()}')
        else:
            # a special or a moderate value through a GPR
            v = self.fpval()
            d = self.dst()
            self.emit(f'li {d}, 0x{v:08x}\n  fmv.w.x {self.fdst()}, {d}')

    def g_fpexc(self):
        # F exceptions, resumed after the faulting instruction by od_skip_handler
        k = self.rng.randrange(6)
        if k == 0:
            off, base = self.mem_addr(4, misalign=True)
            self.emit(f'flw {self.fdst()}, {off}({base})')
        elif k == 1:
            off, base = self.mem_addr(4, misalign=True)
            self.emit(f'fsw {self.fsrc()}, {off}({base})')
        elif k == 2:
            op = self.rng.choice(['flw', 'fsw'])
            f = self.fdst() if op == 'flw' else self.fsrc()
            self.emit(f'{op} {f}, {self.rng.randrange(0, 256, 4)}(s5)')
        elif k == 3:
            # reserved static rounding mode on add, sub, mul or div
            f7 = self.rng.choice([0x00, 0x04, 0x08, 0x0c])
            self.emit(f'.insn r 0x53, {self.rng.choice([5, 6])}, {f7}, {self.fdst()}, '
                      f'{self.fsrc()}, {self.fsrc()}')
        elif k == 4:
            # DYN while frm holds a reserved value, then a valid frm again
            self.emit(f'fsrmi {self.rng.randrange(5, 8)}\n  fmadd.s {self.fdst()}, '
                      f'{self.fsrc()}, {self.fsrc()}, {self.fsrc()}, dyn\n'
                      f'  fsrmi {self.rng.randrange(5)}')
        else:
            # a trapping load right before a divide or square root (cancel and replay)
            off, base = self.mem_addr(4, misalign=True)
            ds = self.rng.choice(['fdiv.s', 'fsqrt.s'])
            ops = f'{self.fsrc()}, {self.fsrc()}' if ds == 'fdiv.s' else self.fsrc()
            self.emit(f'lw {self.dst()}, {off}({base})\n  {ds} {self.fdst()}, {ops}')

    def g_fpcsr(self):
        r = self.rng.random()
        if r < 0.3:
            self.emit(f'frflags {self.dst()}')
        elif r < 0.45:
            self.emit(f'frcsr {self.dst()}')
        elif r < 0.65:
            self.emit('csrwi fflags, 0')
        elif r < 0.8:
            self.emit(f'fsrmi {self.rng.randrange(5)}')
        else:
            self.emit(f'fsflags {self.dst()}, {self.src()}')

    # ---- program ------------------------------------------------------------------------------
    def one(self):
        k = self.rng.choices(self.kinds, self.weights)[0]
        if k in ('loop', 'hwloop') and self.loop_depth >= 2:
            k = 'alu'
        getattr(self, 'g_' + k)()

    def prologue(self):
        ar_lines = []
        if self.dsp:
            ar_lines.append('  OD_DSP_INIT')
            if 'mac' in self.kinds:
                ar_lines.append('  OD_MAC_INIT')
            if 'hwloop' in self.kinds:
                ar_lines.append('  OD_LOOP_INIT')
            for ar, reg in AR_REGION.items():
                base = {'x': 'gx', 'y': 'gy', 'i': 'gi'}[reg]
                if ar == 7:
                    ar_lines += [f'  la t0, {base} + {BITREV_OFF}', f'  arwr 7, ARSEL_A, t0',
                                 '  li t0, 32', '  arwr 7, ARSEL_M, t0', '  li t0, 0x80',
                                 '  csrw CSR_ODARMODE, t0']
                    continue
                ln = self.rng.choice(self.lens) if reg != 'i' else 40
                start = self.rng.randrange(0, ln, 4)
                step = self.rng.choice([4, 8, -4, 12, -8])
                ar_lines += [f'  la t0, {base} + {MOD_OFF}', f'  arwr {ar}, ARSEL_B, t0',
                             f'  la t0, {base} + {MOD_OFF + start}', f'  arwr {ar}, ARSEL_A, t0',
                             f'  li t0, {ln}', f'  arwr {ar}, ARSEL_L, t0',
                             f'  li t0, {step}', f'  arwr {ar}, ARSEL_M, t0']
        lines = [
            f'/* generated by dv/gen/od_gen.py --seed-name {self.name} --cfg {self.cfg}; */',
            f'/* profile {self.prof}: regenerate rather than edit */',
            '#include "od_irq.h"' if self.irq else '#include "od_test.h"',
            '  .text',
            '  .globl main',
            'main:',
        ]
        if self.exc and not self.irq:
            lines.append('  OD_TRAP_INIT od_skip_handler')
        if self.exc:
            lines.append('  li s5, 0x00044000')  # core-local offsets 0x4000.., not mapped
        lines += ['  la s7, gi', '  la s8, gx', '  la s9, gy', '  li s6, 0'] + ar_lines
        if self.fp:
            # FS on, fcsr and every FPR cleared, then every FPR given a value of the pool and the
            # stack window written (the design resets neither the FPRs nor memory)
            lines += ['  OD_FP_INIT', f'  addi sp, sp, -{FP_STACK}']
            for k in range(0, FP_STACK, 4):
                lines.append(f'  sw zero, {k}(sp)')
            for k in range(NUM_FPR):
                v = self.fpval()
                lines += [f'  li t0, 0x{v:08x}', f'  fmv.w.x f{k}, t0']
            lines.append(f'  fsrmi {self.rng.randrange(5)}')
        for r in POOL:
            lines.append(f'  li {r}, {self.value()}')
        if self.irq:
            lines += self.irq_prologue()
        return lines

    # after the datapath state is set up (a spill reads it); its own draws, so that the stream
    # is the one of PROFILE_N
    def irq_prologue(self):
        rng = random.Random(zlib.crc32(self.name.encode()))
        lines = ['  OD_TRAP_INIT od_ss_trap_vector']
        if not self.dsp:
            lines.append('  OD_DSP_INIT')
        lines += ['  OD_MAC_INIT', '  OD_LOOP_INIT', '  vtab_use od_irq_vtab']
        for pin in range(IRQ_PINS):
            edge = ' | OD_IRQ_CTRL_EDGE' if (IRQ_EDGE_MASK >> pin) & 1 else ''
            prio = rng.randint(1, 7)
            lines.append(f'  irq_src {pin}, {prio}, 0{edge}')
        lines += ['  irq_on OD_MIE_MEIE',
                  f'  irq_cmd IRQC_EMASK, 0x{IRQ_EDGE_MASK:x}',
                  f'  irq_cmd IRQC_LMASK, 0x{IRQ_LEVEL_MASK:x}',
                  f'  irq_cmd IRQC_STORM, {IRQ_STORM_MEAN}']
        return lines

    def irq_epilogue(self):
        return [
            # mcause is the source's code, or 24 when an overflow trap preempted this handler
            # before the check (the trap writes mcause; the entry taken after the spill saves and
            # restores that value)
            '', '  .balign 8', 'od_irq_storm_handler:', '  hsave',
            '  csrr t0, mcause', '  li t1, OD_EXC_SS_OVERFLOW', '  beq t0, t1, 2f',
            '  bgez t0, 1f',
            '  andi t1, t0, 0x7f', '  addi t1, t1, -OD_IRQ_CAUSE_BASE',
            f'  li t2, {IRQ_PINS}', '  bgeu t1, t2, 1f',
            '2:',
            '  csrr t2, CSR_ODLEVEL', '  beqz t2, 1f',
            '  la t3, od_irq_storm_count', '  lw t4, 0(t3)', '  addi t4, t4, 1',
            '  sw t4, 0(t3)', '  hrestore', '  mret',
            '1:', '  OD_FAIL(90)',
            '  .globl od_trap_other', 'od_trap_other:',
            '  j od_skip_handler' if self.exc else '  OD_FAIL(91)',
            '  IRQ_VTAB od_irq_vtab, od_irq_storm_handler',
            '  .pushsection .bss', '  .balign 4', 'od_irq_storm_count:', '  .space 4',
            '  .popsection']

    def epilogue(self):
        self.flush_labels()
        lines = []
        if self.irq:
            lines += ['  irq_cmd IRQC_STORM, 0', '  irq_cmd IRQC_LOWALL, 0', '  irq_off']
        if self.fp:
            lines.append(f'  addi sp, sp, {FP_STACK}')
        lines += ['  OD_PASS', '']
        # leaf functions: no ra/sp writes, return through ra
        for k in range(4):
            lines.append(f'.Lleaf{k}:')
            for _ in range(self.rng.randint(1, 4)):
                d = self.rng.choice([r for r in POOL if r != 'ra'])
                s1 = self.rng.choice(POOL)
                lines.append(f'  {self.rng.choice(ALU_RR)} {d}, {s1}, {self.rng.choice(POOL)}')
            lines.append('  ret')
        if self.exc:
            lines.append('  OD_SKIP_HANDLER')
        if self.irq:
            lines += self.irq_epilogue()
        fill = lambda: ', '.join(f'0x{self.rng.getrandbits(32):08x}' for _ in range(8))
        lines += ['', '  .data', '  .balign 64', 'gx:']
        lines += [f'  .word {fill()}' for _ in range(WIN // 32)]
        lines += ['', '  .section .ydata, "aw", @progbits', '  .balign 64', 'gy:']
        lines += [f'  .word {fill()}' for _ in range(WIN // 32)]
        lines += ['', '  .section .idata, "aw", @progbits', '  .balign 64', 'gi:']
        lines += [f'  .word {fill()}' for _ in range(WIN // 32)]
        return lines

    def generate(self):
        head = self.prologue()
        for _ in range(N_INSTR[self.cfg]):
            self.one()
            if self.dsp and self.rng.random() < 0.01:
                self.g_idx()
        tail = self.epilogue()
        text = '\n'.join(head + self.out + tail) + '\n'
        return text


# PMP profile: windows (name, section) of WIN bytes; AXI window at a fixed address
PMP_ENTRIES = {'npu': 8, 'sensor': 4}
PMP_AXI = 0x80000000
PMP_EPISODES = {'npu': 40, 'sensor': 16}
PMP_LD = {'lb': 1, 'lbu': 1, 'lh': 2, 'lhu': 2, 'lw': 4}
PMP_ST = {'sb': 1, 'sh': 2, 'sw': 4}


class GenPmp:
    """PMP stream: per episode, M mode programs entries 1..N-1, then a burst of accesses runs
    in U (70 %) or M. Addresses are symbolic (window label + offset) so that the program does
    not depend on the link map; the region bounds are computed by the assembler where they
    can be (TOR, NA4) and at run time for NAPOT masks."""

    WINDOWS = ['gx', 'gy', 'gi', 'ga', 'gf']   # gf: functions (fetch only, never stored to)

    def __init__(self, name, cfg, rng):
        self.name = name
        self.cfg = cfg
        self.rng = rng
        self.n = PMP_ENTRIES[cfg]
        self.out = []
        self.lab = 0

    def e(self, s):
        self.out.append('  ' + s)

    def label(self):
        self.lab += 1
        return f'.Lp{self.lab}'

    def la(self, reg, win, off):
        if win == 'ga':
            self.e(f'li {reg}, {PMP_AXI + off:#x}')
        else:
            self.e(f'la {reg}, {win} + {off}')

    def region(self, i, prev):
        """Programs entry i; returns (window, lo, hi) in window offsets or None."""
        r = self.rng
        win = r.choice(['gx', 'gx', 'gy', 'gi', 'ga', 'gf'])
        mode = r.choice(['OFF', 'TOR', 'TOR', 'NA4', 'NAPOT', 'NAPOT', 'NAPOT', 'BIG'])
        perm = r.randrange(8)
        span = 64 if win == 'gf' else WIN
        if mode == 'BIG':
            # large NAPOT: 2^32 or the whole space (pmpaddr 0x1FFFFFFF / all ones)
            self.e(f'li t0, {r.choice([0x1FFFFFFF, 0xFFFFFFFF]):#x}')
            self.e(f'csrw pmpaddr{i}, t0')
            return perm | 0x18, None
        if mode == 'TOR':
            lo_off = r.randrange(0, span + 1, 4)
            hi_off = r.randrange(0, span + 1, 4)
            if r.random() < 0.7:
                lo_off, hi_off = min(lo_off, hi_off), max(lo_off, hi_off)
            self.la('t0', win, lo_off)
            self.e('srli t0, t0, 2')
            self.e(f'csrw pmpaddr{i - 1}, t0')
            self.la('t0', win, hi_off)
            self.e('srli t0, t0, 2')
            self.e(f'csrw pmpaddr{i}, t0')
            return perm | 0x08, (win, lo_off, hi_off)
        if mode == 'NA4':
            off = r.randrange(0, span, 4)
            self.la('t0', win, off)
            self.e('srli t0, t0, 2')
            self.e(f'csrw pmpaddr{i}, t0')
            return perm | 0x10, (win, off, off + 4)
        if mode == 'NAPOT':
            size = r.choice([8, 16, 32, 64, 128, 256]) if span == WIN else r.choice([8, 16, 32, 64])
            off = r.randrange(0, span, size)
            self.la('t0', win, off)
            self.e('srli t0, t0, 2')
            if size > 8:
                self.e(f'ori t0, t0, {(size >> 3) - 1}')
            self.e(f'csrw pmpaddr{i}, t0')
            return perm | 0x18, (win, off, off + size)
        self.la('t0', win, r.randrange(0, span, 4))
        self.e('srli t0, t0, 2')
        self.e(f'csrw pmpaddr{i}, t0')
        return perm, None

    def access(self, bounds):
        r = self.rng
        k = r.random()
        if k < 0.12:
            # call into one of the functions (fetch check); a fault resumes at ra
            self.e(f'jal ra, gf + {16 * r.randrange(4)}')
            return
        if k < 0.22:
            # dual load: a0 (X) in gx, a1 (Y) in gy, no pointer step (m = 0)
            offx = r.randrange(0, WIN, 4) if r.random() < 0.9 else r.randrange(0, WIN, 2)
            offy = r.randrange(0, WIN, 4) if r.random() < 0.9 else r.randrange(0, WIN, 2)
            self.e(f'la t0, gx + {offx}')
            self.e('arwr 0, ARSEL_A, t0')
            self.e(f'la t0, gy + {offy}')
            self.e('arwr 1, ARSEL_A, t0')
            self.e(f'dld t1, t2, 0, 1')
            return
        store = r.random() < 0.45
        op = r.choice(list(PMP_ST if store else PMP_LD))
        size = (PMP_ST if store else PMP_LD)[op]
        cands = [b for b in bounds if b is not None and b[0] != 'gf']
        if cands and r.random() < 0.7:
            win, lo, hi = r.choice(cands)
            off = r.choice([lo - size, lo, hi - size, hi, lo - 1, hi - 1, lo + 1])
        else:
            win = r.choice(['gx', 'gy', 'gi', 'ga'])
            off = r.randrange(0, WIN)
        off = max(0, min(WIN - 4, off))
        if r.random() < 0.9:
            off -= off % size
        if r.random() < 0.15:
            # address-register form (indexed immediate from the window base in a2)
            self.la('a2', win, 0)
            self.e('arwr 2, ARSEL_A, a2')
            if off % size == 0 and off // size <= 31:
                ar_op = {'lb': 'arlb', 'lbu': 'arlbu', 'lh': 'arlh', 'lhu': 'arlhu', 'lw': 'arlw',
                         'sb': 'arsb', 'sh': 'arsh', 'sw': 'arsw'}[op]
                reg = 't3' if store else 't4'
                self.e(f'{ar_op} {reg}, 2, AM_IDXI, {off // size}')
                return
        self.la('a3', win, 0)
        if store:
            self.e(f'{op} t3, {off}(a3)')
        else:
            self.e(f'{op} t4, {off}(a3)')

    def episode(self, last):
        r = self.rng
        bounds = []
        cfg = [0x0D] + [0] * (self.n - 1)   # entry 0: TOR R X over the code
        for i in range(1, self.n):
            b, rg = self.region(i, bounds)
            cfg[i] = b
            bounds.append(rg)
        # entry 0 keeps its top; a TOR entry 1 rewrote pmpaddr0
        self.e('la t0, code_end')
        self.e('srli t0, t0, 2')
        self.e('csrw pmpaddr0, t0')
        if bounds and bounds[0] is not None and (cfg[1] & 0x18) == 0x08:
            cfg[1] &= ~0x18    # entry 1 TOR would start at code_end: make it OFF
        if last:
            # locks only on window regions: a locked 2^32 or whole-space entry without W would
            # deny the final store to tohost, and so could a NAPOT entry whose pmpaddr a TOR
            # entry above it replaced with a word address (its trailing ones may reach far)
            for i in range(1, self.n):
                above_tor = i + 1 < self.n and (cfg[i + 1] & 0x18) == 0x08
                napot = (cfg[i] & 0x18) == 0x18
                if bounds[i - 1] is not None and not (napot and above_tor) and \
                        r.random() < 0.5:
                    cfg[i] |= 0x80
        for k in range(0, self.n, 4):
            v = 0
            for j in range(4):
                v |= cfg[k + j] << (8 * j)
            self.e(f'li t0, {v:#x}')
            self.e(f'csrw pmpcfg{k // 4}, t0')
        self.e(f'li t3, {r.getrandbits(32):#x}')
        user = r.random() < 0.7
        lab = self.label()
        if user:
            self.e('li t0, 0x1800')
            self.e('csrc mstatus, t0')
            self.e(f'la t0, {lab}')
            self.e('csrw mepc, t0')
            self.e('mret')
        self.out.append(f'{lab}:')
        for _ in range(r.randint(8, 24)):
            self.access(bounds)
        if user:
            self.e('ecall')

    def generate(self):
        head = [
            f'/* generated by dv/gen/od_gen.py --seed-name {self.name} --cfg {self.cfg}; */',
            '/* profile pmp_mix: regenerate rather than edit */',
            '#include "od_test.h"',
            '  .option norvc',
            '  .text',
            '  .globl main',
            'main:',
            '  OD_DSP_INIT',
            '  la t0, pmp_stream_handler',
            '  csrw mtvec, t0',
            '  li t0, 0',
            '  arwr 0, ARSEL_M, t0',
            '  arwr 1, ARSEL_M, t0',
            f'  li a3, {PMP_AXI:#x}',
            '  li t3, 0',
        ]
        # AXI window: initialized so that every byte the stream reads is defined
        head += [f'  li t0, {self.rng.getrandbits(32):#x}', f'  li t1, {WIN // 4}', '1:',
                 '  sw t0, 0(a3)', '  slli t2, t0, 7', '  xor t0, t0, t2', '  srli t2, t0, 9',
                 '  xor t0, t0, t2', '  addi a3, a3, 4', '  addi t1, t1, -1', '  bnez t1, 1b']
        for ep in range(PMP_EPISODES[self.cfg]):
            self.episode(ep == PMP_EPISODES[self.cfg] - 1)
        tail = [
            '  OD_PASS',
            '',
            '/* faults resume after the instruction (all 32-bit), a fetch fault at ra; ECALL from',
            '   user mode returns to machine mode after the ECALL */',
            '  .balign 4',
            'pmp_stream_handler:',
            '  csrw mscratch, t6',
            '  csrr t6, mcause',
            '  addi t6, t6, -1',
            '  bnez t6, 1f',
            '  csrw mepc, ra',
            '  j 3f',
            '1:',
            '  addi t6, t6, 1 - 8',
            '  bnez t6, 2f',
            '  li t6, 0x1800',
            '  csrs mstatus, t6',
            '2:',
            '  csrr t6, mepc',
            '  addi t6, t6, 4',
            '  csrw mepc, t6',
            '3:',
            '  csrr t6, mscratch',
            '  mret',
            '  .balign 16',
            'code_end:',
        ]
        fill = lambda: ', '.join(f'0x{self.rng.getrandbits(32):08x}' for _ in range(8))
        data = ['', '  .data', '  .balign 256', 'gx:']
        data += [f'  .word {fill()}' for _ in range(WIN // 32)]
        data += ['', '  .section .ydata, "aw", @progbits', '  .balign 256', 'gy:']
        data += [f'  .word {fill()}' for _ in range(WIN // 32)]
        data += ['', '  .section .idata, "aw", @progbits', '  .balign 256', 'gi:']
        data += [f'  .word {fill()}' for _ in range(WIN // 32)]
        data += ['  .balign 64', 'gf:']
        for k in range(4):
            data += [f'  addi t{4 + (k & 1)}, t{4 + (k & 1)}, {k + 1}', '  ret', '  nop', '  nop']
        return '\n'.join(head + self.out + tail + data) + '\n'


def main():
    ap = argparse.ArgumentParser(description='Omaha-DSP random instruction streams')
    ap.add_argument('--seed-name', help='PROFILE_N, e.g. alu_dense_1')
    ap.add_argument('--cfg', choices=('npu', 'sensor'), default='npu')
    ap.add_argument('-o', '--output')
    ap.add_argument('--list', action='store_true', help='list the profiles')
    args = ap.parse_args()
    if args.list:
        for p, (user, w) in PROFILES.items():
            print(f'{p:14} {"user-level" if user else "machine   "} {" ".join(w)}')
        return
    if not args.seed_name or not args.output:
        ap.error('--seed-name and -o are required')
    prof = args.seed_name.rsplit('_', 1)[0]
    if prof == 'pmp_mix':
        text = GenPmp(args.seed_name, args.cfg,
                      random.Random(zlib.crc32(args.seed_name.encode()))).generate()
    else:
        text = Gen(args.seed_name, args.cfg).generate()
    with open(args.output, 'w') as f:
        f.write(text)


if __name__ == '__main__':
    main()
