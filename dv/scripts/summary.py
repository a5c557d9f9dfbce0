#!/usr/bin/env python3
"""summary.py: collects the .result files of a suite run and prints the verdict.

Every expected result file must exist (a test that did not run fails). Prints the failures,
then the final line 'N passed, N failed'; exits 1 when anything failed.
Usage: summary.py RESULT_FILE...
"""
import sys


def main():
    passed = 0
    failed = []
    for path in sys.argv[1:]:
        try:
            line = open(path).read().strip()
        except OSError:
            failed.append(f'FAIL {path}: no result (the test did not run)')
            continue
        if line.startswith('PASS '):
            passed += 1
        else:
            failed.append(line or f'FAIL {path}: empty result')
    for f in failed:
        print(f)
    print(f'{passed} passed, {len(failed)} failed')
    sys.exit(1 if failed or passed == 0 else 0)


if __name__ == '__main__':
    main()
