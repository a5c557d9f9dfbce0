#!/usr/bin/env python3
"""summary.py: collects the .result files of a suite run and prints the verdict.

Every expected result file must exist (a test that did not run fails). A failing test that is
listed in the known-failures file (--known; lines 'name config reason', '#' comments) is
reported as KNOWN with its reason and does not fail the run; the same list is the suite's part
of doc/known_issues.rst. A listed test that passes is reported as FIXED so that its line can be
removed. Prints the failures, then the final line 'N passed, N failed' (known failures are
counted separately on the line before); exits 1 when anything unlisted failed or nothing passed.
Usage: summary.py [--known FILE] RESULT_FILE...
"""
import os
import sys


def read_known(path):
    known = {}
    with open(path) as f:
        for lineno, line in enumerate(f, 1):
            line = line.split('#', 1)[0].strip()
            if not line:
                continue
            parts = line.split(None, 2)
            if len(parts) < 3:
                sys.exit(f'{path}:{lineno}: expected "name config reason"')
            known[(parts[0], parts[1])] = parts[2]
    return known


def main():
    args = sys.argv[1:]
    known = {}
    if len(args) >= 2 and args[0] == '--known':
        known = read_known(args[1])
        args = args[2:]
    passed = 0
    failed = []
    known_failed = []
    fixed = []
    for path in args:
        cfg = os.path.basename(os.path.dirname(path))
        name = os.path.basename(path)[:-len('.result')] if path.endswith('.result') else path
        try:
            line = open(path).read().strip()
        except OSError:
            line = f'FAIL {name} {cfg}: no result (the test did not run)'
        if line.startswith('PASS '):
            passed += 1
            if (name, cfg) in known:
                fixed.append(f'FIXED {name} {cfg}: passes; remove it from the known failures')
        elif (name, cfg) in known:
            known_failed.append(f'KNOWN {line or name} [{known[(name, cfg)]}]')
        else:
            failed.append(line or f'FAIL {path}: empty result')
    for f in known_failed + fixed + failed:
        print(f)
    print(f'{len(known_failed)} known failures (doc/known_issues.rst)')
    print(f'{passed} passed, {len(failed)} failed')
    sys.exit(1 if failed or passed == 0 else 0)


if __name__ == '__main__':
    main()
