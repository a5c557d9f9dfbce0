#!/usr/bin/env python3
"""objcache.py BASE_OBJ ROW_OBJ: reuses compiled objects of the unmutated bench in a row's bench.

Both folders are Verilator output folders of the same bench, verilated with the same flags, the
row's from a copy of the design with one line changed. For every object (or precompiled header)
of BASE_OBJ that has a dependency file (.d, written by the compiler), the object is copied into
ROW_OBJ when the row has every file it was compiled from with the same content: its source and
every header the compiler read (paths relative to the object folder are looked up in each tree,
absolute paths are the same file). The copy is dated now, so make takes it as up to date; every
other object is compiled as usual. This is what a compiler cache does, keyed on content: a
reused object is the one the compiler would produce. Prints the number of objects reused.
"""
import filecmp
import os
import shutil
import sys


def deps_of(dfile):
    """Targets and prerequisites of a make dependency file written by gcc -MMD."""
    with open(dfile) as f:
        text = f.read().replace('\\\n', ' ')
    targets, deps = [], []
    for line in text.split('\n'):
        if ':' not in line:
            continue
        head, _, tail = line.partition(': ')
        if not tail and head.endswith(':'):
            head = head[:-1]
        targets += head.split()
        deps += tail.split()
    return targets, deps


def same(base_dir, row_dir, path):
    """True when the file named in a dependency file has the same content in both trees."""
    if os.path.isabs(path):
        return os.path.isfile(path)
    a = os.path.join(base_dir, path)
    b = os.path.join(row_dir, path)
    return os.path.isfile(a) and os.path.isfile(b) and filecmp.cmp(a, b, shallow=False)


def main():
    base_dir, row_dir = sys.argv[1], sys.argv[2]
    reused = 0
    for name in sorted(os.listdir(base_dir)):
        if not name.endswith('.d') or name.endswith('__ver.d'):
            continue  # __ver.d: Verilator's own list of the design sources
        targets, deps = deps_of(os.path.join(base_dir, name))
        if not targets or not deps:
            continue
        if not all(os.path.isfile(os.path.join(base_dir, t)) for t in targets):
            continue
        if not all(same(base_dir, row_dir, d) for d in deps):
            continue
        for t in targets:
            dst = os.path.join(row_dir, t)
            shutil.copyfile(os.path.join(base_dir, t), dst)
            os.utime(dst, None)
        shutil.copyfile(os.path.join(base_dir, name), os.path.join(row_dir, name))
        reused += 1
    print(f'objcache: {reused} objects reused')


if __name__ == '__main__':
    main()
