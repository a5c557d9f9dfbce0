#!/usr/bin/env python3
"""run_test.py: runs one top-level test and writes its verdict.

Runs the simulation with the program's image and symbol plusargs, a fixed seed for the random
initial state (derived from the test and configuration names), and the test's own plusargs.
Writes OUT/NAME.log and OUT/NAME.result ('PASS name cfg' or 'FAIL name cfg: reason'). A test
passes only when the simulator exits with 0 and prints 'TEST name cfg PASSED'; anything else
(crash, timeout, missing file) is a failure. Always exits 0 so that make carries on; the summary
(summary.py) decides.
"""
import argparse
import os
import subprocess
import zlib


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument('--sim', required=True)
    ap.add_argument('--name', required=True)
    ap.add_argument('--cfg', required=True)
    ap.add_argument('--prog', required=True, help='program prefix (PREFIX.elf, PREFIX.args, ...)')
    ap.add_argument('--max-cycles', type=int, required=True)
    ap.add_argument('--out', required=True)
    ap.add_argument('--timeout', type=int, default=600, help='wall-clock limit in seconds')
    ap.add_argument('plusargs', nargs='*')
    args = ap.parse_args()

    os.makedirs(args.out, exist_ok=True)
    log = os.path.join(args.out, f'{args.name}.log')
    result = os.path.join(args.out, f'{args.name}.result')
    seed = zlib.crc32(f'{args.name}/{args.cfg}'.encode()) & 0x7fffffff
    sym_args = []
    try:
        with open(f'{args.prog}.args') as f:
            sym_args = f.read().split()
    except OSError as e:
        with open(result, 'w') as f:
            f.write(f'FAIL {args.name} {args.cfg}: no symbol file ({e})\n')
        return
    cmd = [args.sim, f'+prog={args.prog}', f'+name={args.name}',
           f'+max_cycles={args.max_cycles}', '+verilator+rand+reset+2',
           f'+verilator+seed+{seed}',
           f'+verilator+coverage+file+{os.path.join(args.out, args.name + ".cov.dat")}']
    cmd += sym_args + args.plusargs
    verdict = None
    with open(log, 'w') as lf:
        lf.write(' '.join(cmd) + '\n')
        lf.flush()
        try:
            rc = subprocess.run(cmd, stdout=lf, stderr=subprocess.STDOUT,
                                timeout=args.timeout).returncode
        except subprocess.TimeoutExpired:
            rc = None
            verdict = f'FAIL {args.name} {args.cfg}: wall-clock timeout after {args.timeout} s'
        except OSError as e:
            rc = None
            verdict = f'FAIL {args.name} {args.cfg}: cannot run simulator ({e})'
    if verdict is None:
        text = open(log, errors='replace').read()
        passed_line = f'TEST {args.name} {args.cfg} PASSED' in text
        if rc == 0 and passed_line:
            verdict = f'PASS {args.name} {args.cfg}'
        else:
            reason = f'exit code {rc}'
            for line in text.splitlines():
                if line.startswith(f'TEST {args.name} {args.cfg} FAILED'):
                    reason = line.split('FAILED', 1)[1].strip()
                    break
            verdict = f'FAIL {args.name} {args.cfg}: {reason}'
    with open(result, 'w') as f:
        f.write(verdict + '\n')
    print(verdict)


if __name__ == '__main__':
    main()
