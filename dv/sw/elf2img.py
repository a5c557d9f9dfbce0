#!/usr/bin/env python3
"""elf2img.py: convert a test program (ELF32 RISC-V) into per-region memory images.

For each region given with --region NAME:BASE:BYTES, writes OUT.NAME.hex in $readmemh format:
one 32-bit little-endian word per line, '@' records with the word index relative to the region
base, only the words that allocated sections with contents cover (the loader zero-fills the
rest). Fails if an allocated section with contents lies outside every region.

Usage: elf2img.py prog.elf OUT --region itcm:0x0:65536 --region xdtcm:0x20000:65536 ...
"""
import argparse
import struct
import sys

SHT_PROGBITS = 1
SHT_INIT_ARRAY = 14
SHT_FINI_ARRAY = 15
SHF_ALLOC = 0x2


def read_sections(path):
    """Yield (name, addr, bytes) of every allocated section that has contents."""
    with open(path, 'rb') as f:
        data = f.read()
    if data[:4] != b'\x7fELF' or data[4] != 1 or data[5] != 1:
        raise SystemExit(f'{path}: not a little-endian ELF32 file')
    (e_shoff,) = struct.unpack_from('<I', data, 0x20)
    e_shentsize, e_shnum, e_shstrndx = struct.unpack_from('<HHH', data, 0x2E)
    shdrs = []
    for i in range(e_shnum):
        shdrs.append(struct.unpack_from('<IIIIIIIIII', data, e_shoff + i * e_shentsize))
    strtab_off = shdrs[e_shstrndx][4]

    def name_of(off):
        end = data.index(b'\0', strtab_off + off)
        return data[strtab_off + off:end].decode()

    for sh in shdrs:
        sh_name, sh_type, sh_flags, sh_addr, sh_offset, sh_size = sh[:6]
        if not sh_flags & SHF_ALLOC or sh_size == 0:
            continue
        if sh_type not in (SHT_PROGBITS, SHT_INIT_ARRAY, SHT_FINI_ARRAY):
            continue
        yield name_of(sh_name), sh_addr, data[sh_offset:sh_offset + sh_size]


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument('elf')
    ap.add_argument('out')
    ap.add_argument('--region', action='append', required=True,
                    help='NAME:BASE:BYTES, e.g. itcm:0x0:65536')
    args = ap.parse_args()

    regions = []
    for spec in args.region:
        name, base, size = spec.split(':')
        regions.append((name, int(base, 0), int(size, 0)))
    words = {name: {} for name, _, _ in regions}

    for sname, addr, blob in read_sections(args.elf):
        for name, base, size in regions:
            if base <= addr and addr + len(blob) <= base + size:
                img = words[name]
                for i, byte in enumerate(blob):
                    a = addr + i - base
                    w = img.setdefault(a >> 2, [0, 0, 0, 0])
                    w[a & 3] = byte
                break
        else:
            sys.exit(f'{args.elf}: section {sname} at 0x{addr:08x} (+{len(blob)}) '
                     'is outside every region')

    for name, _, _ in regions:
        img = words[name]
        with open(f'{args.out}.{name}.hex', 'w') as f:
            expect = None
            for idx in sorted(img):
                if idx != expect:
                    f.write(f'@{idx:x}\n')
                b = img[idx]
                f.write(f'{b[3]:02x}{b[2]:02x}{b[1]:02x}{b[0]:02x}\n')
                expect = idx + 1


if __name__ == '__main__':
    main()
