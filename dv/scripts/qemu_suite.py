#!/usr/bin/env python3
"""qemu_suite.py: runs the QEMU comparison of the tests flagged 'qemu' in tests.list.

For each test (npu configuration): runs the program on the reference model alone
(ref_npu/simv, commit log qemu/STEM.ref.commit) and compares it with QEMU's log; with
--mode all, also compares the design's commit log written by the suite run
(run/npu/NAME.commit). Prints one line per comparison and 'N passed, N failed'.
Usage: qemu_suite.py --mode ref|all --build BUILD --tests "name:stem ..."
"""
import argparse
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))


def compare(commit, qlog, label):
    if not os.path.exists(commit):
        return False, f'{label}: no commit log {commit}'
    p = subprocess.run([sys.executable, os.path.join(HERE, 'qemu_cmp.py'), commit, qlog],
                       capture_output=True, text=True)
    out = p.stdout.strip().splitlines()
    if p.returncode == 0:
        return True, f'{label}: {out[-1] if out else "PASS"}'
    return False, f'{label}: ' + '\n    '.join(out[-12:])


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument('--mode', choices=('ref', 'all'), required=True)
    ap.add_argument('--build', required=True)
    ap.add_argument('--tests', required=True)
    args = ap.parse_args()
    passed = 0
    failed = 0
    for item in args.tests.split():
        name, stem = item.split(':')
        prog = os.path.join(args.build, 'sw', 'npu', stem)
        qlog = os.path.join(args.build, 'qemu', f'{stem}.qemu.log')
        refc = os.path.join(args.build, 'qemu', f'{stem}.ref.commit')
        sym = open(prog + '.args').read().split()
        cmd = [os.path.join(args.build, 'ref_npu', 'simv'), f'+prog={prog}', f'+name={name}',
               f'+commit_log={refc}', '+max_cycles=2000000'] + sym
        r = subprocess.run(cmd, capture_output=True, text=True)
        checks = []
        if r.returncode != 0 or 'PASSED' not in r.stdout:
            checks.append((False, f'{name} model: program did not pass on the reference model'))
        else:
            checks.append(compare(refc, qlog, f'{name} model vs QEMU'))
        if args.mode == 'all':
            dutc = os.path.join(args.build, 'run', 'npu', f'{name}.commit')
            checks.append(compare(dutc, qlog, f'{name} design vs QEMU'))
        for ok, msg in checks:
            print(('PASS ' if ok else 'FAIL ') + msg)
            if ok:
                passed += 1
            else:
                failed += 1
    print(f'{passed} passed, {failed} failed')
    return 1 if failed or passed == 0 else 0


if __name__ == '__main__':
    sys.exit(main())
