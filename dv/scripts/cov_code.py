#!/usr/bin/env python3
"""cov_code.py: code and functional coverage verdict of a suite run (make coverage).

Collects the coverage file (NAME.cov.dat) of every passing test of the run folders (a test
passes when its NAME.result starts with PASS), merges them with verilator_coverage into one
file, and reports:
  - line and branch coverage of the design files (rtl/ only), per file and in total, after the
    exclusions of dv/coverage/exclusions.tsv; fails below --min percent of lines or branches;
  - the functional cover points: every covergroup bin (od_coverage, od_irq_coverage) must be
    hit; cover points that doc/testplan.rst names and that no covergroup samples are listed.
Lines: a source line is hit when a line point of Verilator (a block of statements) that holds
it has a count above zero in any instance of any configuration. Branches: each if/else leg and
case item (Verilator branch points) is one branch, summed over instances and configurations.

Exclusions (TSV, '#' comments): FILE  WHERE  REASON
  FILE   a design file path or a glob (rtl/*/*.sv)
  WHERE  N or N-M (line numbers), /REGEX/ (every line whose text matches),
         ifndef:MACRO (every line between `ifndef MACRO and its `else or `endif),
         function:NAME (the lines of function NAME, from its header to endfunction)
  REASON why the lines cannot be reached in a shipped configuration (required)
An excluded line takes its line points and its branch points out of both counts. A line whose
FILE is the word covergroup excludes the covergroup bins that WHERE (a name pattern) matches.

Usage: cov_code.py --run DIR... [--merged OUT.dat] [--exclusions TSV] [--testplan RST]
                   [--min 90] [--holes]
"""
import argparse
import collections
import fnmatch
import glob
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import cov_report  # noqa: E402  (covergroup bin counts of a coverage file)

LINE_RE = re.compile(rb"^C '(.*)' (\d+)$")


def parse_points(path):
    """Yields (fields, count) of every coverage point of a Verilator coverage file."""
    with open(path, 'rb') as f:
        for raw in f:
            m = LINE_RE.match(raw.rstrip(b'\n'))
            if not m:
                continue
            fields = {}
            for item in m.group(1).split(b'\x01'):
                if b'\x02' in item:
                    k, v = item.split(b'\x02', 1)
                    fields[k.decode()] = v.decode(errors='replace')
            yield fields, int(m.group(2))


def line_set(spec, default):
    """Lines of an S field ('12-14,17'), or the point's own line."""
    lines = set()
    for part in (spec or '').split(','):
        part = part.strip()
        if not part:
            continue
        if '-' in part:
            a, b = part.split('-', 1)
            lines.update(range(int(a), int(b) + 1))
        else:
            lines.add(int(part))
    return lines or {default}


def read_exclusions(path, files):
    """Returns {file: {line: reason}} and the list of entries that matched nothing."""
    excl = collections.defaultdict(dict)
    stale = []
    if not path:
        return excl, stale
    with open(path) as f:
        for lineno, raw in enumerate(f, 1):
            text = raw.rstrip('\n')
            if not text.strip() or text.lstrip().startswith('#'):
                continue
            cols = text.split('\t')
            if len(cols) < 3 or not cols[2].strip():
                sys.exit(f'{path}:{lineno}: expected FILE<TAB>WHERE<TAB>REASON')
            pattern, where, reason = cols[0].strip(), cols[1].strip(), cols[2].strip()
            if pattern == 'covergroup':
                continue
            hit = False
            for fname in files:
                if not fnmatch.fnmatch(fname, pattern):
                    continue
                for ln in where_lines(fname, where, f'{path}:{lineno}'):
                    excl[fname].setdefault(ln, reason)
                    hit = True
            if not hit:
                stale.append(f'{path}:{lineno}: {pattern} {where}')
    return excl, stale


def where_lines(fname, where, ctx):
    try:
        src = open(fname, errors='replace').read().split('\n')
    except OSError:
        return []
    m = re.fullmatch(r'(\d+)(?:-(\d+))?', where)
    if m:
        a = int(m.group(1))
        b = int(m.group(2) or a)
        return list(range(a, b + 1))
    if len(where) > 2 and where.startswith('/') and where.endswith('/'):
        rx = re.compile(where[1:-1])
        return [i + 1 for i, t in enumerate(src) if rx.search(t)]
    if where.startswith('ifndef:'):
        macro = where.split(':', 1)[1]
        out = []
        depth = 0  # nesting inside the excluded region
        inside = False
        for i, t in enumerate(src):
            s = t.strip()
            if not inside:
                if re.match(r'`ifndef\s+' + re.escape(macro) + r'\b', s):
                    inside, depth = True, 0
                continue
            if re.match(r'`if(n?def)\b', s):
                depth += 1
            elif re.match(r'`(else|elsif|endif)\b', s) and depth == 0:
                inside = False
                continue
            elif s.startswith('`endif'):
                depth -= 1
            out.append(i + 1)
        return out
    if where.startswith('function:'):
        name = where.split(':', 1)[1]
        out = []
        inside = False
        for i, t in enumerate(src):
            if not inside and re.search(r'\bfunction\b.*\b' + re.escape(name) + r'\s*\(', t):
                inside = True
            if inside:
                out.append(i + 1)
                if re.search(r'\bendfunction\b', t):
                    inside = False
        return out
    sys.exit(f'{ctx}: WHERE must be N, N-M, /REGEX/, ifndef:MACRO or function:NAME, '
             f'not {where!r}')


def merge(dats, out):
    tool = 'verilator_coverage'
    try:
        r = subprocess.run([tool, '--write', out] + dats, capture_output=True, text=True)
    except OSError as e:
        sys.exit(f'coverage: cannot run {tool} ({e})')
    if r.returncode != 0 or not os.path.exists(out):
        sys.exit(f'coverage: {tool} --write failed:\n{r.stdout}{r.stderr}')


def pct(h, t):
    return 100.0 * h / t if t else 100.0


def code_coverage(merged, excl_path, minimum, holes):
    lines = collections.defaultdict(lambda: collections.defaultdict(int))  # file -> line -> max
    branches = collections.defaultdict(lambda: collections.defaultdict(int))  # file -> key -> sum
    for fields, n in parse_points(merged):
        fname = fields.get('f', '')
        if not fname.startswith('rtl/'):
            continue
        kind = fields.get('t')
        ln = int(fields.get('l', '0'))
        if kind == 'line':
            for x in line_set(fields.get('S'), ln):
                lines[fname][x] = max(lines[fname][x], n)
        elif kind == 'branch':
            key = (ln, int(fields.get('n', '0')), fields.get('o', ''))
            branches[fname][key] += n
    files = sorted(set(lines) | set(branches))
    if not files:
        print('coverage: no line or branch points of rtl/ files (bench built without '
              '--coverage-line?)')
        return False
    excl, stale = read_exclusions(excl_path, files)
    tot = [0, 0, 0, 0, 0, 0]  # lines hit, total, excluded; branches hit, total, excluded
    rows = []
    hole_text = []
    for fname in files:
        ex = excl.get(fname, {})
        lh = lt = lx = bh = bt = bx = 0
        missed_l = []
        missed_b = []
        for ln, n in sorted(lines[fname].items()):
            if ln in ex:
                lx += 1
                continue
            lt += 1
            if n > 0:
                lh += 1
            else:
                missed_l.append(ln)
        for key, n in sorted(branches[fname].items()):
            if key[0] in ex:
                bx += 1
                continue
            bt += 1
            if n > 0:
                bh += 1
            else:
                missed_b.append(key)
        rows.append((fname, lh, lt, lx, bh, bt, bx))
        for i, v in enumerate((lh, lt, lx, bh, bt, bx)):
            tot[i] += v
        if holes and (missed_l or missed_b):
            hole_text.append(f'{fname}: lines {compress(missed_l)}')
            if missed_b:
                hole_text.append('    branches ' + ' '.join(f'{k[0]}:{k[2]}' for k in missed_b))
    print(f'{"file":44} {"lines":>15} {"%":>6} {"excl":>5} {"branches":>13} {"%":>6} {"excl":>5}')
    for fname, lh, lt, lx, bh, bt, bx in rows:
        print(f'{fname:44} {lh:7d} / {lt:5d} {pct(lh, lt):6.1f} {lx:5d} {bh:5d} / {bt:5d} '
              f'{pct(bh, bt):6.1f} {bx:5d}')
    lp = pct(tot[0], tot[1])
    bp = pct(tot[3], tot[4])
    print(f'{"total":44} {tot[0]:7d} / {tot[1]:5d} {lp:6.1f} {tot[2]:5d} {tot[3]:5d} / '
          f'{tot[4]:5d} {bp:6.1f} {tot[5]:5d}')
    for s in stale:
        print(f'warning: exclusion matches no instrumented file: {s}')
    if hole_text:
        print('lines and branches never hit:')
        for t in hole_text:
            print('  ' + t)
    ok = lp >= minimum and bp >= minimum
    print(f'code coverage: lines {lp:.1f}%, branches {bp:.1f}% (limit {minimum:.0f}%): '
          f'{"PASS" if ok else "FAIL"}')
    return ok


def compress(nums):
    out = []
    for n in nums:
        if out and n == out[-1][1] + 1:
            out[-1][1] = n
        else:
            out.append([n, n])
    return ','.join(str(a) if a == b else f'{a}-{b}' for a, b in out)


def plan_points(path):
    """Cover point names (``cg_...``) that the test plan mentions."""
    if not path:
        return []
    text = open(path).read()
    return sorted(set(re.findall(r'``(cg_[A-Za-z0-9_.*]+)``', text)))


def read_bin_exclusions(path):
    """Covergroup bin patterns excluded by the exclusion file, with their reasons."""
    out = []
    if not path:
        return out
    with open(path) as f:
        for raw in f:
            cols = raw.rstrip('\n').split('\t')
            if len(cols) >= 3 and cols[0].strip() == 'covergroup':
                out.append((cols[1].strip(), cols[2].strip()))
    return out


def functional_coverage(merged, plan, excl_path):
    counts = collections.Counter()
    cov_report.parse(merged, counts)
    if not counts:
        print('functional coverage: no covergroup data')
        return False
    bins = {}
    for h, n in counts.items():
        parts = h.split('.')
        name = '.'.join([parts[0].replace('__vlAnonCG_', '')] + parts[1:])
        bins[name] = bins.get(name, 0) + n
    excluded = {}
    for pat, reason in read_bin_exclusions(excl_path):
        matched = [b for b in bins if fnmatch.fnmatch(b, pat)]
        if not matched:
            print(f'warning: covergroup exclusion matches no bin: {pat}')
        for b in matched:
            excluded[b] = reason
    for b in sorted(excluded):
        print(f'  excluded: {b} ({excluded[b]})')
    # a cover point the plan names must exist as a bin (excluded or not)
    unsampled = [p for p in plan_points(plan)
                 if not any(fnmatch.fnmatch(b, p) or b.startswith(p + '.') for b in bins)]
    bins = {b: n for b, n in bins.items() if b not in excluded}
    missed = sorted(b for b, n in bins.items() if n == 0)
    hit = len(bins) - len(missed)
    print(f'functional coverage: {hit} / {len(bins)} covergroup bins hit '
          f'({len(excluded)} excluded)')
    for b in missed:
        print(f'  never hit: {b}')
    for p in unsampled:
        print(f'  named in the test plan, sampled by no covergroup: {p}')
    ok = not missed and not unsampled
    print(f'functional coverage: {"PASS" if ok else "FAIL"}')
    return ok


def main():
    ap = argparse.ArgumentParser(description=__doc__.split('\n')[0])
    ap.add_argument('--run', nargs='+', required=True, help='suite run folders (run/npu ...)')
    ap.add_argument('--merged', default='coverage.dat', help='merged coverage file to write')
    ap.add_argument('--exclusions', help='exclusion file (TSV)')
    ap.add_argument('--testplan', help='test plan whose cover points must be sampled')
    ap.add_argument('--min', type=float, default=90.0, help='line and branch limit, percent')
    ap.add_argument('--holes', action='store_true', help='list the lines and branches never hit')
    args = ap.parse_args()
    dats = []
    missing = []
    for d in args.run:
        for res in sorted(glob.glob(os.path.join(d, '*.result'))):
            name = res[:-len('.result')]
            if not open(res).read().startswith('PASS'):
                continue
            if os.path.exists(name + '.cov.dat'):
                dats.append(name + '.cov.dat')
            else:
                missing.append(name)
    for m in missing:
        print(f'coverage: passing test without a coverage file: {m}')
    if not dats:
        print('coverage: no coverage file of a passing test in ' + ' '.join(args.run))
        return 1
    print(f'coverage: {len(dats)} passing test runs merged into {args.merged}')
    os.makedirs(os.path.dirname(os.path.abspath(args.merged)), exist_ok=True)
    merge(dats, args.merged)
    ok = code_coverage(args.merged, args.exclusions, args.min, args.holes)
    ok = functional_coverage(args.merged, args.testplan, args.exclusions) and ok and not missing
    return 0 if ok else 1


if __name__ == '__main__':
    sys.exit(main())
