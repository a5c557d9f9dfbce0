#!/usr/bin/env python3
"""spike_cmp.py: compares a commit log of the test bench (design or reference model) with the
commit log of Spike (spike --isa=rv32imfc --log-commits) running the same program.

Under Spike the program runs in supervisor mode at its own (virtual) addresses; machine-mode
boot code comes first (dv/sw/od_spike_boot.S), after Spike's boot ROM. Spike's records carry
the privilege of each instruction: the program's are supervisor (1), the boot code's and
trap handler's machine (3). Compared, instruction by instruction, from the program's first
instruction (address 0) to the last one of the commit log (the tohost store, or the one
retired with it):
  * the PC and the instruction word,
  * the GPR writes: the same registers with the same values (x0 is not compared: the commit
    log omits it),
  * the FPR writes (bits [31:0]) in the same way,
  * fcsr ({frm, fflags}): Spike logs a write of fflags or frm when an FPU instruction raises a
    flag and on a CSR write; where the commit log gives fcsr it equals Spike's fcsr after the
    instruction, and where Spike wrote fflags or frm the commit log gives fcsr,
  * no trap and no extension-state write (xs<csr>) in the commit log (a user-level base or F
    program has neither),
  * no machine-mode instruction between two of the program's, except the one trap that the
    boot code allows: the program's machine-mode write of mstatus (csrrs x0, mstatus, rs1 of
    OD_FP_INIT), illegal in supervisor mode, which the handler skips (FS is already on). At
    that record the commit log must show that instruction with no register write, Spike's
    handler must have read mepc = its PC, and the program must go on at PC + 4.
Spike's run must store 1 (pass) to tohost at the last instruction of the commit log or at the
one before it (the design retires up to two instructions a cycle, and the bench stops in the
cycle of the tohost store, which may carry the next instruction too). Every
line of the Spike log must parse; an unparsed line, an empty log or one shorter than the
commit log fails. Not compared: memory contents and load or store addresses (the commit log
has none), CSRs other than fflags, frm and fcsr, and anything after the commit log ends.
Usage: spike_cmp.py COMMIT_LOG SPIKE_LOG --tohost T   (T: the address of tohost)
"""
import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from qemu_cmp import read_commit  # noqa: E402  (the commit log format is shared)

MASK = 0xFFFFFFFF
LINE_RE = re.compile(r'^core\s+(\d+):\s+(\d)\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)$')
GPR_RE = re.compile(r'^x(\d+)$')
FPR_RE = re.compile(r'^f(\d+)$')
CSR_RE = re.compile(r'^c(\d+)_(\w+)$')
HEX_RE = re.compile(r'^0x[0-9a-f]+$')
PRIV_S = 1
PRIV_M = 3
CSR_FFLAGS = 0x001
CSR_FRM = 0x002
CSR_FCSR = 0x003
# csrrs x0, mstatus, rs1 (any rs1): the machine-mode FS enable of OD_FP_INIT
MSTATUS_SET_MASK = 0xFFF07FFF
MSTATUS_SET = 0x30002073
# csrr t0, mepc: the handler's read of the trapping PC
CSRR_T0_MEPC = 0x341022F3


class SpikeLogError(Exception):
    pass


def parse_line(line, lineno, path):
    """One commit record: priv, pc, raw, gpr {n: v}, fpr {'fN': v}, csr {num: v}, mem."""
    m = LINE_RE.match(line)
    if not m:
        raise SpikeLogError(f'{path}:{lineno}: unparsed line: {line.rstrip()}')
    toks = m.group(5).split()
    rec = {'priv': int(m.group(2)), 'pc': int(m.group(3), 16), 'raw': int(m.group(4), 16),
           'gpr': {}, 'fpr': {}, 'csr': {}, 'mem': []}
    i = 0
    while i < len(toks):
        t = toks[i]
        if t == 'mem':
            if i + 1 >= len(toks) or not HEX_RE.match(toks[i + 1]):
                raise SpikeLogError(f'{path}:{lineno}: unparsed memory access: {line.rstrip()}')
            addr = int(toks[i + 1], 16)
            val = None
            i += 2
            if i < len(toks) and HEX_RE.match(toks[i]):
                val = int(toks[i], 16)
                i += 1
            rec['mem'].append((addr, val))
            continue
        if i + 1 >= len(toks) or not HEX_RE.match(toks[i + 1]):
            raise SpikeLogError(f'{path}:{lineno}: unparsed write "{t}": {line.rstrip()}')
        val = int(toks[i + 1], 16)
        g = GPR_RE.match(t)
        f = FPR_RE.match(t)
        c = CSR_RE.match(t)
        if g:
            if int(g.group(1)) != 0:
                rec['gpr'][int(g.group(1))] = val & MASK
        elif f:
            rec['fpr']['f' + f.group(1)] = val & MASK
        elif c:
            rec['csr'][int(c.group(1))] = val & MASK
        else:
            raise SpikeLogError(f'{path}:{lineno}: unknown register "{t}": {line.rstrip()}')
        i += 2
    return rec


def read_spike(path):
    """The program's records, from its first instruction (supervisor mode, address 0) on. Each
    carries the machine-mode records that ran right before it ('mmode')."""
    allrecs = []
    with open(path, errors='replace') as f:
        for lineno, line in enumerate(f, 1):
            if line.strip():
                allrecs.append(parse_line(line, lineno, path))
    if not allrecs:
        raise SpikeLogError(f'{path}: empty log')
    recs = []
    pending = []
    for r in allrecs:
        if r['priv'] == PRIV_M:
            pending.append(r)
            continue
        if r['priv'] != PRIV_S:
            raise SpikeLogError(f'{path}: record at {r["pc"]:08x} in privilege {r["priv"]}')
        r['mmode'] = pending if recs else []
        pending = []
        recs.append(r)
    if not recs:
        raise SpikeLogError(f'{path}: no instruction of the program (boot code only)')
    if recs[0]['pc'] != 0:
        raise SpikeLogError(f'{path}: the program starts at {recs[0]["pc"]:08x}, not at 0')
    return recs


def skipped_mstatus_write(r, s):
    """r: commit-log record; s: Spike's next program record. True when r is the machine-mode
    mstatus write that Spike's handler skipped (see the module text)."""
    raw = int(r['raw'], 16)
    if (raw & MSTATUS_SET_MASK) != MSTATUS_SET or r['trap'] or r['writes']:
        return False
    if s['pc'] != (r['pc'] + 4) & MASK:
        return False
    return any(m['raw'] == CSRR_T0_MEPC and m['gpr'].get(5) == r['pc'] for m in s['mmode'])


def compare(recs, spike):
    errors = 0
    frm = 0
    fflags = 0
    fp_values = 0
    skipped = 0
    j = 0
    for i, r in enumerate(recs):
        if j >= len(spike):
            print(f'FAIL: Spike ran {len(spike)} program instructions, the commit log has more')
            return errors + 1, fp_values, skipped, j
        s = spike[j]
        msgs = []
        if s['pc'] != r['pc'] and skipped_mstatus_write(r, s):
            skipped += 1
            s['mmode'] = []  # the handler's records belong to the skipped write
            continue
        j += 1
        if s['mmode']:
            msgs.append(f'{len(s["mmode"])} machine-mode instructions (a trap) in Spike before '
                        f'this one, at {s["mmode"][0]["pc"]:08x}')
        if r['trap']:
            msgs.append('trapped on the core (no trap expected in a base or F program)')
        if s['pc'] != r['pc']:
            msgs.append(f'pc: Spike {s["pc"]:08x}, log {r["pc"]:08x}')
        raw = int(r['raw'], 16)
        raw = raw & 0xFFFF if (raw & 3) != 3 else raw
        if s['raw'] != raw:
            msgs.append(f'instruction: Spike {s["raw"]:08x}, log {r["raw"]}')
        for kind in ('gpr', 'fpr'):
            want = s[kind]
            got = {k: v for k, v in r['writes'].items()
                   if (isinstance(k, int) if kind == 'gpr'
                       else isinstance(k, str) and k.startswith('f') and k != 'fcsr')}
            for k in sorted(set(want) | set(got), key=str):
                name = f'x{k}' if kind == 'gpr' else k
                if k not in got:
                    msgs.append(f'{name}: Spike wrote {want[k]:08x}, log has no write')
                elif k not in want:
                    msgs.append(f'{name}: log wrote {got[k]:08x}, Spike has no write')
                elif got[k] != want[k]:
                    msgs.append(f'{name}: Spike {want[k]:08x}, log {got[k]:08x}')
                if kind == 'fpr' and k in got:
                    fp_values += 1
        fp_csr = False
        if CSR_FCSR in s['csr']:
            frm = (s['csr'][CSR_FCSR] >> 5) & 7
            fflags = s['csr'][CSR_FCSR] & 0x1F
            fp_csr = True
        if CSR_FFLAGS in s['csr']:
            fflags = s['csr'][CSR_FFLAGS] & 0x1F
            fp_csr = True
        if CSR_FRM in s['csr']:
            frm = s['csr'][CSR_FRM] & 7
            fp_csr = True
        fcsr = (frm << 5) | fflags
        if 'fcsr' in r['writes']:
            fp_values += 1
            if r['writes']['fcsr'] != fcsr:
                msgs.append(f'fcsr: Spike {fcsr:02x}, log {r["writes"]["fcsr"]:02x}')
        elif fp_csr:
            msgs.append(f'fcsr: Spike wrote {fcsr:02x}, log does not give fcsr')
        for k, v in r['writes'].items():
            if isinstance(k, str) and k.startswith('xs'):
                msgs.append(f'{k}: extension-state write {v:08x} (a base or F program has none)')
        if msgs:
            errors += 1
            print(f'MISMATCH at instruction {i} (pc {r["pc"]:08x}, raw {r["raw"]}):')
            for m in msgs:
                print('  ' + m)
            if errors >= 5:
                break
    return errors, fp_values, skipped, j


def main():
    ap = argparse.ArgumentParser(description=__doc__.split('\n')[0])
    ap.add_argument('commit')
    ap.add_argument('spike')
    ap.add_argument('--tohost', type=lambda s: int(s, 0), required=True)
    args = ap.parse_args()
    try:
        recs = read_commit(args.commit)
    except (OSError, ValueError, IndexError) as e:
        print(f'FAIL: {args.commit}: {e}')
        return 1
    if not recs:
        print(f'FAIL: empty commit log {args.commit}')
        return 1
    try:
        spike = read_spike(args.spike)
    except (OSError, SpikeLogError) as e:
        print(f'FAIL: {e}')
        return 1
    errors, fp_values, skipped, used = compare(recs, spike)
    end = None
    for k, s in enumerate(spike):
        if any(addr == args.tohost and val is not None for addr, val in s['mem']):
            end = (k, [val for addr, val in s['mem'] if addr == args.tohost][0])
            break
    if end is None:
        print(f'FAIL: {args.spike}: Spike never stored to tohost')
        errors += 1
    elif end[1] != 1:
        print(f'FAIL: {args.spike}: Spike stored {end[1]:08x} to tohost (a failure)')
        errors += 1
    elif not end[0] <= used - 1 <= end[0] + 1:
        print(f'FAIL: Spike stored tohost at its program instruction {end[0]}, the commit log '
              f'ends at {used - 1} (expected there or at the instruction retired with it)')
        errors += 1
    if errors:
        print(f'FAIL: {errors} mismatches in {len(recs)} instructions')
        return 1
    print(f'PASS: {len(recs)} instructions compared (PC, instruction, GPR, FPR and fcsr '
          f'writes; {fp_values} FPR/fcsr values; {skipped} machine-mode mstatus write skipped)')
    return 0


if __name__ == '__main__':
    sys.exit(main())
