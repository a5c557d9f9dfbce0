#!/usr/bin/env python3
"""ref_suite.py: runs every program of tests.list on the reference model alone (tb_ref_only),
in each configuration of the test, and checks that it reaches its tohost store with a pass.
This checks the programs and the model before and independently of the design; timing limits
(+result_min/max) are not checked because the model does not count cycles.
Usage: ref_suite.py --build BUILD --list tests.list
"""
import argparse
import os
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import dv_tests  # noqa: E402


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument('--build', required=True)
    ap.add_argument('--list', required=True)
    args = ap.parse_args()
    passed = 0
    failed = 0
    for t in dv_tests.parse(args.list):
        stem = dv_tests.prog_stem(t['prog'])
        for c in t['cfgs']:
            prog = os.path.join(args.build, 'sw', c, stem)
            try:
                sym = open(prog + '.args').read().split()
            except OSError:
                print(f'FAIL {t["name"]} {c}: program not built')
                failed += 1
                continue
            cmd = [os.path.join(args.build, f'ref_{c}', 'simv'), f'+prog={prog}',
                   f'+name={t["name"]}', f'+max_cycles={t["max_cycles"]}'] + sym
            r = subprocess.run(cmd, capture_output=True, text=True)
            line = [x for x in r.stdout.splitlines() if x.startswith('TEST ')]
            if r.returncode == 0 and line and 'PASSED' in line[-1]:
                passed += 1
                print(f'PASS {t["name"]} {c}')
            else:
                failed += 1
                print(f'FAIL {t["name"]} {c}: {line[-1] if line else r.stdout[-300:]}')
    print(f'{passed} passed, {failed} failed')
    return 1 if failed or passed == 0 else 0


if __name__ == '__main__':
    sys.exit(main())
