#!/usr/bin/env python3
"""qemu_cmp.py: compares a commit log of the test bench (design or reference model) with the
per-instruction CPU-state log of QEMU user mode (qemu-riscv32 -one-insn-per-tb -d nochain,cpu).

QEMU prints the PC and all 32 GPRs before each instruction; the difference between two
consecutive states is the effect of the first instruction. Compared, instruction by
instruction, from the first one to the last one of the commit log (the tohost store):
  * the PC sequence (same instruction executed at the same address),
  * every GPR write of the commit log: QEMU's state after the instruction holds that value,
  * every GPR QEMU saw change: the commit log wrote it, with that value.
Not compared: x2 before crt0 sets it (QEMU starts with its own stack pointer), memory contents,
CSRs, and anything after the tohost store (the exit system call).
Usage: qemu_cmp.py COMMIT_LOG QEMU_LOG
"""
import re
import sys

PC_RE = re.compile(r'^\s*pc\s+([0-9a-fA-F]+)')
REG_RE = re.compile(r'x(\d+)/\w+\s+([0-9a-fA-F]+)')


def read_qemu(path):
    states = []
    pc = None
    regs = {}
    with open(path, errors='replace') as f:
        for line in f:
            m = PC_RE.match(line)
            if m:
                if pc is not None and len(regs) == 32:
                    states.append((pc, regs))
                pc = int(m.group(1), 16)
                regs = {}
                continue
            for r, v in REG_RE.findall(line):
                regs[int(r)] = int(v, 16)
    if pc is not None and len(regs) == 32:
        states.append((pc, regs))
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
                if c[k] != '-':
                    writes[int(c[k])] = int(c[k + 1], 16)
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
        changed = {k for k in range(1, 32) if before[k] != after[k]}
        if 2 in r['writes']:
            sp_set = True
        for k, v in r['writes'].items():
            if after[k] != v:
                msgs.append(f'x{k}: QEMU {after[k]:08x}, log {v:08x}')
        for k in sorted(changed - set(r['writes'])):
            msgs.append(f'x{k}: QEMU wrote {after[k]:08x}, log has no write')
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
    print(f'PASS: {n} instructions compared (PC and GPR writes)')
    return 0


if __name__ == '__main__':
    sys.exit(main())
