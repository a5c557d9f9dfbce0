#!/usr/bin/env python3
"""spike_suite.py: runs the Spike comparison of the tests flagged 'qemu' in tests.list (the
user-level base-ISA and F programs and streams, npu configuration).

For each test: runs the program on the reference model alone (ref_npu/simv, commit log
spike/STEM.ref.commit) and compares that log with Spike's (spike/STEM.spike.log, see
spike_cmp.py); with --mode all, also compares the design's commit log written by the suite run
(run/npu/NAME.commit). A missing log or program fails. Prints one line per comparison and
'N passed, N failed'.
Self-check: on the first program whose comparison passed, four planted faults (a GPR value of
the commit log changed, an unparsed line in a Spike log, an empty Spike log, a Spike run that
stops before the tohost store) must each fail the comparison; one that passes is a failure.
Usage: spike_suite.py --mode ref|all --build BUILD --tests "name:stem ..."
"""
import argparse
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))


def compare(commit, slog, tohost, label):
    if not os.path.exists(commit):
        return False, f'{label}: no commit log {commit}'
    p = subprocess.run([sys.executable, os.path.join(HERE, 'spike_cmp.py'), commit, slog,
                        '--tohost', tohost], capture_output=True, text=True)
    out = (p.stdout + p.stderr).strip().splitlines()
    if p.returncode == 0:
        return True, f'{label}: {out[-1] if out else "PASS"}'
    return False, f'{label}: ' + '\n    '.join(out[-12:] if out else ['no output'])


def self_check(commit, slog, tohost, work):
    """Planted faults on copies of one program's logs: each must fail the comparison."""
    os.makedirs(work, exist_ok=True)
    with open(commit) as f:
        clines = f.read().splitlines()
    with open(slog) as f:
        slines = f.read().splitlines()
    faults = []
    mid = [k for k, l in enumerate(clines) if len(l.split()) >= 6 and l.split()[4] != '-']
    bad_commit = list(clines)
    if mid:
        k = mid[len(mid) // 2]
        c = bad_commit[k].split()
        c[5] = f'{int(c[5], 16) ^ 0x10:08x}'
        bad_commit[k] = ' '.join(c)
    faults.append(('GPR value changed in the commit log', bad_commit, slines))
    faults.append(('unparsed line in the Spike log', clines,
                   slines[:len(slines) // 2] + ['core   0: garbage'] + slines[len(slines) // 2:]))
    faults.append(('empty Spike log', clines, []))
    faults.append(('Spike log cut before the tohost store', clines, slines[:len(slines) // 2]))
    detected = 0
    for k, (what, cl, sl) in enumerate(faults):
        cpath = os.path.join(work, f'fault{k}.commit')
        spath = os.path.join(work, f'fault{k}.spike.log')
        with open(cpath, 'w') as f:
            f.write('\n'.join(cl) + ('\n' if cl else ''))
        with open(spath, 'w') as f:
            f.write('\n'.join(sl) + ('\n' if sl else ''))
        ok, _ = compare(cpath, spath, tohost, what)
        if ok:
            print(f'FAIL self-check: {what}: the comparison passed')
        else:
            detected += 1
    print(f'self-check: {detected} of {len(faults)} planted faults detected')
    return detected == len(faults)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument('--mode', choices=('ref', 'all'), required=True)
    ap.add_argument('--build', required=True)
    ap.add_argument('--tests', required=True)
    args = ap.parse_args()
    passed = 0
    failed = 0
    checked = False
    for item in args.tests.split():
        name, stem = item.split(':')
        prog = os.path.join(args.build, 'sw', 'npu', stem)
        slog = os.path.join(args.build, 'spike', f'{stem}.spike.log')
        refc = os.path.join(args.build, 'spike', f'{stem}.ref.commit')
        checks = []
        try:
            sym = open(prog + '.args').read().split()
        except OSError as e:
            sym = None
            checks.append((False, f'{name}: {e}'))
        tohost = None
        for s in sym or []:
            m = re.match(r'\+tohost=([0-9a-fA-F]+)$', s)
            if m:
                tohost = '0x' + m.group(1)
        if sym is not None and tohost is None:
            checks.append((False, f'{name}: no +tohost in {prog}.args'))
        if not os.path.exists(slog):
            checks.append((False, f'{name}: no Spike log {slog}'))
        if not checks:
            cmd = [os.path.join(args.build, 'ref_npu', 'simv'), f'+prog={prog}', f'+name={name}',
                   f'+commit_log={refc}', '+max_cycles=2000000'] + sym
            r = subprocess.run(cmd, capture_output=True, text=True)
            if r.returncode != 0 or 'PASSED' not in r.stdout:
                checks.append((False, f'{name} model: program did not pass on the reference '
                               'model'))
            else:
                checks.append(compare(refc, slog, tohost, f'{name} model vs Spike'))
            if args.mode == 'all':
                dutc = os.path.join(args.build, 'run', 'npu', f'{name}.commit')
                checks.append(compare(dutc, slog, tohost, f'{name} design vs Spike'))
        for ok, msg in checks:
            print(('PASS ' if ok else 'FAIL ') + msg)
            if ok:
                passed += 1
            else:
                failed += 1
        if not checked and checks and all(ok for ok, _ in checks):
            checked = True
            commit = dutc if args.mode == 'all' else refc
            if not self_check(commit, slog, tohost,
                              os.path.join(args.build, 'spike', 'self_check')):
                failed += 1
    if not checked:
        print('FAIL self-check: no program passed, so no planted fault was tried')
        failed += 1
    print(f'{passed} passed, {failed} failed')
    return 1 if failed or passed == 0 else 0


if __name__ == '__main__':
    sys.exit(main())
