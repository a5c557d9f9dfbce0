#!/usr/bin/env python3
"""gls_prep.py: prepare the gate-level check (make gls) of a synthesized od_dsp_top netlist.

Reads the netlist's top ports and its TCM macro instances, and the program's per-region images
(elf2img.py: one 32-bit word per line, '@' word indices relative to the region base). Writes into
OUTDIR one $readmemh file per macro with its full contents (program words, zero elsewhere, each
32-bit word as its 39-bit SECDED code word {c[6:0], d} of doc/tcm.rst, ECC, and an ITCM line as
{code word of [63:32], code word of [31:0]}, as the RTL bench's backdoor loads them; zero in the
bits above) and od_gls_load.vh: the port
widths as OD_GLS_W_<port> and the task load_tcms that reads those files into the macro models.

The mapping follows the RTL: od_dsp_top.g_<tcm>[b].u_bank.u_ram is bank b of a TCM; ITCM banks
hold 64-bit lines (bank = line address bit 0), X and Y DTCM banks 32-bit words (bank = word
address bit 0); index = address within the TCM >> 1. od_ram_1p tiles a bank RAM onto macros
g_macro.g_row[r].g_col[c]: row r holds indices r * depth .. (r + 1) * depth - 1, column c the
bits [c * width +: width]. Fails when a TCM's macros do not cover its region exactly.

Usage: gls_prep.py NETLIST IMAGE_PREFIX OUTDIR --region itcm:0x0:8192 --region xdtcm:... ...
"""
import argparse
import os
import re
import sys

TCMS = {'itcm': ('g_itcm', 64), 'xdtcm': ('g_xdtcm', 32), 'ydtcm': ('g_ydtcm', 32)}
NUM_BANKS = 2
TOP = 'od_dsp_top'
BENCH_DUT = 'od_gls_tb.u_dut'

PORT_RE = re.compile(r'^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;')
MACRO_RE = re.compile(r'^\s*(fakeram7_(\d+)x(\d+))\s+(\\\S+|\w+)\s*\(')
INST_RE = re.compile(r'^\\?(g_itcm|g_xdtcm|g_ydtcm)\[(\d+)\]\.u_bank\.u_ram\.g_macro\.'
                     r'g_row\[(\d+)\]\.g_col\[(\d+)\]\.g_cell\.u_macro$')


# (39,32) SECDED of doc/tcm.rst, ECC: data bit j has the j-th weight-3 7-bit column
ECC_COLS = [v for v in range(128) if bin(v).count('1') == 3][:32]


def ecc_word(d):
    """Code word {c[6:0], d[31:0]} of a 32-bit data word."""
    c = 0
    for j in range(32):
        if (d >> j) & 1:
            c ^= ECC_COLS[j]
    return (c << 32) | d


def read_netlist(path):
    """Top ports {name: width} and macro instances [(type, depth, width, name)]."""
    ports = {}
    macros = []
    in_top = False
    with open(path) as f:
        for line in f:
            if line.startswith('module '):
                in_top = line.split()[1].split('(')[0] == TOP
                continue
            if not in_top:
                continue
            if line.startswith('endmodule'):
                break
            m = PORT_RE.match(line)
            if m:
                msb = int(m.group(2)) if m.group(2) else 0
                lsb = int(m.group(3)) if m.group(3) else 0
                ports[m.group(4)] = abs(msb - lsb) + 1
                continue
            m = MACRO_RE.match(line)
            if m:
                macros.append((m.group(1), int(m.group(2)), int(m.group(3)), m.group(4)))
    if not ports:
        sys.exit(f'{path}: no module {TOP}')
    return ports, macros


def read_image(path, words):
    """Region words {index: value} of one elf2img file (a missing file is an empty region)."""
    img = {}
    if not os.path.exists(path):
        return img
    idx = 0
    with open(path) as f:
        for line in f:
            line = line.strip()
            if not line:
                continue
            if line.startswith('@'):
                idx = int(line[1:], 16)
                continue
            if idx >= words:
                sys.exit(f'{path}: word {idx} beyond the region')
            img[idx] = int(line, 16)
            idx += 1
    return img


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument('netlist')
    ap.add_argument('image')
    ap.add_argument('outdir')
    ap.add_argument('--region', action='append', required=True, help='NAME:BASE:BYTES')
    args = ap.parse_args()

    ports, macros = read_netlist(args.netlist)
    os.makedirs(args.outdir, exist_ok=True)
    loads = []
    for spec in args.region:
        name, _, size = spec.split(':')
        gen, data_w = TCMS[name]
        unit_bytes = data_w // 8
        units = int(size, 0) // unit_bytes  # lines (ITCM) or words (DTCM)
        img = read_image(f'{args.image}.{name}.hex', int(size, 0) // 4)

        def unit_value(u, img=img, data_w=data_w):
            if data_w == 32:
                return ecc_word(img.get(u, 0))
            return ecc_word(img.get(2 * u, 0)) | (ecc_word(img.get(2 * u + 1, 0)) << 39)

        covered = {}
        for mtype, depth, width, inst in macros:
            m = INST_RE.match(inst)
            if not m or m.group(1) != gen:
                continue
            bank, row, col = int(m.group(2)), int(m.group(3)), int(m.group(4))
            lines = []
            for a in range(depth):
                index = row * depth + a
                unit = index * NUM_BANKS + bank
                value = unit_value(unit) if unit < units else 0
                tile = (value >> (col * width)) & ((1 << width) - 1)
                lines.append(f'{tile:0{(width + 3) // 4}x}')
                if unit < units and col * width < (39 if data_w == 32 else 78):
                    covered[(unit, col)] = True
            fname = f'{name}_b{bank}_r{row}_c{col}.hex'
            with open(os.path.join(args.outdir, fname), 'w') as f:
                f.write('\n'.join(lines) + '\n')
            loads.append((os.path.abspath(os.path.join(args.outdir, fname)), inst))
        widths = {w for _, _, w, i in macros if gen in i}
        need = -(-(39 if data_w == 32 else 78) // min(widths)) if len(widths) == 1 else 0
        if need == 0 or len(covered) != units * need:
            sys.exit(f'{args.netlist}: the {name} macros do not cover its {units} '
                     f'{"lines" if data_w == 64 else "words"} ({len(covered)} unit-columns)')
        print(f'{name}: {len([1 for _, i in loads if gen in i])} macros, {units} '
              f'{"lines" if data_w == 64 else "words"}, {len(img)} program words')

    with open(os.path.join(args.outdir, 'od_gls_load.vh'), 'w') as f:
        f.write(f'// Written by syn/gls/gls_prep.py from {os.path.abspath(args.netlist)}\n')
        for p in sorted(ports):
            f.write(f'`define OD_GLS_W_{p} {ports[p]}\n')
        f.write('task load_tcms;\n  begin\n')
        for path, inst in loads:
            f.write(f'    $readmemh("{path}", {BENCH_DUT}.{inst} .mem);\n')
        f.write('  end\nendtask\n')


if __name__ == '__main__':
    main()
