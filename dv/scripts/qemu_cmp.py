#!/usr/bin/env python3
"""qemu_cmp.py: compares a commit log of the test bench (design or reference model) with the
per-instruction CPU-state log of QEMU user mode
(qemu-riscv32 -one-insn-per-tb -d nochain,cpu,fpu).

QEMU prints the PC, all 32 GPRs, fcsr and all 32 FPRs before each instruction; the difference
between two consecutive states is the effect of the first instruction. Compared, instruction
by instruction, from the first one to the last one of the commit log (the tohost store):
  * the PC sequence (same instruction executed at the same address),
  * every GPR write of the commit log: QEMU's state after the instruction holds that value,
  * every GPR QEMU saw change: the commit log wrote it, with that value,
  * the same two checks for the FPRs (bits [31:0]; QEMU keeps single-precision values
    NaN-boxed in 64 bits, the upper half is not compared),
  * fcsr ({frm, fflags}): where the commit log gives it (FPU instructions and CSR writes of
    fflags, frm, fcsr), QEMU's fcsr after the instruction equals it; where QEMU's fcsr changed,
    the commit log gives it,
  * no extension-state write (xs<csr>: loop setup, ARWR, LBCTL) in the commit log: QEMU has no
    such state, so one is a mismatch.
Not compared: x2 before crt0 sets it (QEMU starts with its own stack pointer), memory contents,
other CSRs, and anything after the tohost store (the exit system call). A QEMU log without the
fcsr and FPR lines (no 'fpu' logging) compares GPRs and PCs only and says so.
Usage: qemu_cmp.py COMMIT_LOG QEMU_LOG
"""
import re
import sys

PC_RE = re.compile(r'^\s*pc\s+([0-9a-fA-F]+)')
REG_RE = re.compile(r'\bx(\d+)/\w+\s+([0-9a-fA-F]+)')
FREG_RE = re.compile(r'\bf(\d+)/\w+\s+([0-9a-fA-F]+)')
FCSR_RE = re.compile(r'^\s*fcsr\s+([0-9a-fA-F]+)')
FP_KEYS = ['f%d' % k for k in range(32)] + ['fcsr']


def read_qemu(path):
    """One state per instruction: (pc, {0..31: gpr, 'f0'..'f31': fpr[31:0], 'fcsr': v})."""
    states = []
    pc = None
    regs = {}

    def close():
        if pc is not None and sum(1 for k in regs if isinstance(k, int)) == 32:
            states.append((pc, regs))

    with open(path, errors='replace') as f:
        for line in f:
            m = PC_RE.match(line)
            if m:
                close()
                pc = int(m.group(1), 16)
                regs = {}
                continue
            m = FCSR_RE.match(line)
            if m:
                regs['fcsr'] = int(m.group(1), 16)
                continue
            for r, v in REG_RE.findall(line):
                regs[int(r)] = int(v, 16)
            for r, v in FREG_RE.findall(line):
                regs['f' + r] = int(v, 16) & 0xFFFFFFFF
    close()
    return states


def read_commit(path):
    recs = []
    with open(path) as f:
        for line in f:
            c = line.split()
            if len(c) < 6:
                continue
            writes = {}
            for k in range(4, len(c) - 1, 2):
                if c[k] == '-':
                    continue
                key = int(c[k]) if c[k].isdigit() else c[k]
                writes[key] = int(c[k + 1], 16)
            recs.append({'seq': int(c[0]), 'pc': int(c[1], 16), 'raw': c[2],
                         'trap': c[3] == '1', 'writes': writes})
    return recs


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    recs = read_commit(sys.argv[1])
    states = read_qemu(sys.argv[2])
    if not recs:
        print('FAIL: empty commit log')
        return 1
    if len(states) < len(recs) + 1:
        print(f'FAIL: QEMU executed {len(states)} instructions, the commit log has {len(recs)}')
        # still compare the common part to show the first difference
    errors = 0
    sp_set = False
    has_fp = all(k in st[1] for st in states[:1] for k in FP_KEYS)
    fp_writes = 0
    n = min(len(recs), len(states) - 1)
    for i in range(n):
        r = recs[i]
        pc, before = states[i]
        _, after = states[i + 1]
        msgs = []
        if r['trap']:
            msgs.append('trapped on the core (no trap expected in a user-level program)')
        if pc != r['pc']:
            msgs.append(f'pc: QEMU {pc:08x}, log {r["pc"]:08x}')
        keys = list(range(1, 32)) + (FP_KEYS if has_fp else [])
        changed = {k for k in keys if before.get(k) != after.get(k)}
        if 2 in r['writes']:
            sp_set = True
        for k, v in r['writes'].items():
            if isinstance(k, str) and k.startswith('xs'):
                msgs.append(f'{k}: extension-state write {v:08x} (QEMU has no such state; '
                            'a user-level program must not write it)')
                continue
            if not isinstance(k, int):
                if not has_fp:
                    msgs.append(f'{k}: the QEMU log has no FP state (run it with -d fpu)')
                    continue
                fp_writes += 1
            name = f'x{k}' if isinstance(k, int) else k
            if after.get(k) != v:
                msgs.append(f'{name}: QEMU {after.get(k, 0):08x}, log {v:08x}')
        for k in sorted(changed - set(r['writes']), key=str):
            name = f'x{k}' if isinstance(k, int) else k
            msgs.append(f'{name}: QEMU wrote {after[k]:08x}, log has no write')
        if msgs:
            errors += 1
            print(f'MISMATCH at instruction {i} (pc {r["pc"]:08x}, raw {r["raw"]}):')
            for m in msgs:
                print('  ' + m)
            if errors >= 5:
                break
    if errors or len(states) < len(recs) + 1:
        print(f'FAIL: {errors} mismatching instructions in {n} compared')
        return 1
    if not sp_set:
        print('note: the log never wrote sp')
    what = 'PC, GPR, FPR and fcsr writes' if has_fp else 'PC and GPR writes; no FP state in the log'
    print(f'PASS: {n} instructions compared ({what}; {fp_writes} FPR/fcsr values)')
    return 0


if __name__ == '__main__':
    sys.exit(main())
