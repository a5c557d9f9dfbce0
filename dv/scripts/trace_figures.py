#!/usr/bin/env python3
"""trace_figures.py: the first-release figures with the trace on (doc/testplan.rst, Instruction
trace). For each pair BASE:TRACED of test names, reads RUNDIR/BASE.log and RUNDIR/TRACED.log and
compares the figures the programs stored (the RESULT lines, in order): they must be equal, since
the encoder never holds the core outside the stall mode (doc/trace.rst). Prints the TRACE line
of the traced run (bytes per traced instruction). Fails when a log, a figure or a TRACE line is
missing, or when a figure differs.

Usage: trace_figures.py RUNDIR BASE:TRACED [BASE:TRACED ...]
"""
import re
import sys

RESULT = re.compile(r'^RESULT \S+ \S+ #(\d+) = (-?\d+)')


def figures(path):
    vals = []
    trace = None
    passed = False
    with open(path) as f:
        for line in f:
            m = RESULT.match(line)
            if m:
                vals.append(int(m.group(2)))
            if line.startswith('TRACE ') and ' bytes ' in line:
                trace = line.strip()
            if line.startswith('TEST ') and ' PASSED ' in line:
                passed = True
    return vals, trace, passed


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__)
    rundir = sys.argv[1]
    fail = False
    for pair in sys.argv[2:]:
        base, traced = pair.split(':')
        try:
            b, _, bpass = figures(f'{rundir}/{base}.log')
            t, tline, tpass = figures(f'{rundir}/{traced}.log')
        except OSError as e:
            print(f'FAIL {pair}: {e}')
            fail = True
            continue
        if not b or len(b) != len(t):
            print(f'FAIL {pair}: figures {b} without trace, {t} with trace')
            fail = True
        elif b != t:
            print(f'FAIL {pair}: figures differ: {b} without trace, {t} with trace')
            fail = True
        else:
            print(f'OK   {pair}: figures {b} equal with and without trace')
        if not bpass or not tpass:
            print(f'FAIL {pair}: a run did not pass ({base} {bpass}, {traced} {tpass})')
            fail = True
        print(f'     {tline}' if tline else f'FAIL {traced}: no TRACE line')
        fail = fail or tline is None
    sys.exit(1 if fail else 0)


if __name__ == '__main__':
    main()
