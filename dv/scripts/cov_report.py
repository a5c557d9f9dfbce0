#!/usr/bin/env python3
"""cov_report.py: functional coverage summary of the top-level covergroups (od_coverage).

Reads Verilator coverage data files (the per-test files of a suite run, or a file merged with
verilator_coverage --write), adds the counts of each covergroup bin over all files and prints,
per coverpoint and cross, the bins hit out of the bins defined, then every bin never hit.
Usage: cov_report.py FILE.dat...
"""
import collections
import re
import sys

LINE_RE = re.compile(rb"^C '(.*)' (\d+)$")


def parse(path, counts):
    with open(path, 'rb') as f:
        for line in f:
            m = LINE_RE.match(line.rstrip(b'\n'))
            if not m:
                continue
            fields = {}
            for item in m.group(1).split(b'\x01'):
                if b'\x02' in item:
                    k, v = item.split(b'\x02', 1)
                    fields[k.decode()] = v.decode(errors='replace')
            if fields.get('t') != 'covergroup':
                continue
            h = fields.get('h', '')
            counts[h] += int(m.group(2))


def main():
    if len(sys.argv) < 2:
        sys.exit(__doc__)
    counts = collections.Counter()
    for p in sys.argv[1:]:
        parse(p, counts)
    if not counts:
        print('no covergroup data found')
        return 1
    groups = collections.defaultdict(list)
    for h, n in counts.items():
        parts = h.split('.')
        cg = parts[0].replace('__vlAnonCG_', '')
        point = parts[1] if len(parts) > 2 else ''
        groups[(cg, point)].append(('.'.join(parts[2:]), n))
    total = 0
    hit = 0
    missed = []
    for (cg, point), bins in sorted(groups.items()):
        h = sum(1 for _, n in bins if n > 0)
        total += len(bins)
        hit += h
        print(f'{cg + "." + point:40} {h:4d} / {len(bins):4d} bins hit')
        missed += [f'{cg}.{point}.{b}' for b, n in sorted(bins) if n == 0]
    print(f'{"all":40} {hit:4d} / {total:4d} bins hit ({100.0 * hit / total:.1f}%)')
    if missed:
        print('bins never hit:')
        for m in missed:
            print('  ' + m)
    return 0


if __name__ == '__main__':
    sys.exit(main())
