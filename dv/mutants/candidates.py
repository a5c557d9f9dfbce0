#!/usr/bin/env python3
"""candidates.py: lists the RTL lines a mutant may be drawn from, one per line, sorted.

Output lines: FILE:LINE<TAB>UNIT<TAB>KIND<TAB>TEXT, where UNIT is the folder under rtl/, KIND is
'control' or 'data' (rules below) and TEXT is the line as it is in the file.

A candidate is a line of a statement in a module of rtl/*/*.sv, outside:
  * packages (files *_pkg.sv), comments and blank lines;
  * preprocessor-conditional code (`ifdef / `ifndef ... `endif: the assertion blocks, the macro
    mapping of the RAM wrappers, the simulation model of the clock gate);
  * declarations (nets, variables, parameters, types, imports, struct bodies), module and
    function headers, port lists, instance port and parameter lists;
  * the elaboration-time parameter checks (generate if with $error), functions that only compute
    parameter values, generate loop headers, the reset condition of a register block
    (if (!rst_ni)) and the sinks of unused signals (unused_* = ...);
  * lines that are only structure (begin, end, else, always_ff @(...) begin, endcase, ...);
and its text occurs exactly once in its file, so that a fault can be applied by text.

Kind: the whole statement a line belongs to is classified (a continuation line takes the kind
of its statement). 'control' is logic that decides what happens: FSM next state, valid, ready,
request, grant, enable, stall, kill, flush and similar decisions, pointers and occupancy
counters. Rules, in order:
  1. a condition (if, case selector or item without an assignment): control when the condition
     names a control signal, else data;
  2. an assignment whose target names a control signal: control;
  3. an assignment whose target names a data signal: data;
  4. otherwise: control when the right-hand side is a logic expression (no arithmetic, shift or
     concatenation) of control signals, else data.
A signal name is split at '_' into words (the suffixes _q, _d, _i, _o, _n, _ni dropped); its
last word found in CTRL_WORDS or DATA_WORDS decides (rd_data is data, wr_en control); for a
struct member the member name is looked at before the base (req.valid control, req.addr data).
"""
import os
import re
import sys
from collections import Counter

CTRL_WORDS = {
    'valid', 'vld', 'ready', 'rdy', 'req', 'gnt', 'grant', 'ack', 'en', 'ena', 'enable', 'we',
    'stall', 'kill', 'flush', 'hold', 'busy', 'full', 'empty', 'pop', 'push', 'state', 'fsm',
    'fire', 'take', 'taken', 'done', 'pend', 'pending', 'issue', 'commit', 'retire', 'cancel',
    'redirect', 'hit', 'miss', 'lock', 'arm', 'disarm', 'halt', 'step', 'mispredict', 'replay',
    'credit', 'credits', 'adv', 'accept', 'start', 'stop', 'conflict', 'starve', 'stolen',
    'drain', 'wait', 'block', 'allow', 'elig', 'active', 'irq', 'intr', 'trap', 'squash',
    'bubble', 'cnt', 'count', 'ptr', 'head', 'tail', 'run', 'idle', 'last', 'restore', 'clear',
    'clr', 'inval', 'refill', 'spill', 'lost', 'prio', 'level', 'mode', 'wen', 'ren',
}
DATA_WORDS = {
    'data', 'wdata', 'rdata', 'addr', 'pc', 'result', 'res', 'acc', 'sum', 'prod', 'product',
    'mant', 'man', 'exp', 'sign', 'frac', 'opa', 'opb', 'operand', 'op', 'imm', 'value', 'val',
    'word', 'byte', 'half', 'shift', 'sh', 'mag', 'quot', 'quo', 'rem', 'diff', 'divisor',
    'dividend', 'offset', 'base', 'len', 'tag', 'line', 'lane', 'rnd', 'round', 'sat', 'bits',
    'hi', 'lo', 'be', 'insn', 'instr', 'raw', 'mask', 'cause', 'tval', 'epc', 'rs1', 'rs2',
    'rd_data', 'wd', 'rdat', 'a', 'b', 'x', 'y', 'z', 'target', 'tgt', 'entry', 'ent', 'field',
    'bit', 'fpr', 'gpr', 'reg', 'regs', 'csr', 'mem', 'payload', 'beat', 'strb', 'qnt', 'clip',
}
SUFFIXES = ('_ni', '_q', '_d', '_i', '_o', '_n')
DECL_KW = {
    'logic', 'wire', 'reg', 'bit', 'byte', 'int', 'integer', 'shortint', 'longint', 'localparam',
    'parameter', 'typedef', 'genvar', 'import', 'export', 'input', 'output', 'inout', 'var',
    'static', 'const', 'struct', 'enum', 'union', 'module', 'endmodule', 'package',
    'endpackage', 'interface', 'endinterface', 'function', 'endfunction', 'task', 'endtask',
    'automatic',
}
STMT_KW = {
    'assign', 'if', 'else', 'case', 'casez', 'casex', 'unique', 'unique0', 'priority', 'for',
    'begin', 'end', 'endcase', 'always', 'always_ff', 'always_comb', 'always_latch', 'default',
    'return', 'generate', 'endgenerate', 'initial', 'while', 'foreach', 'repeat', 'assert',
    'assume', 'cover', 'property', 'sequence', 'inside', 'or', 'and', 'not',
}
STRUCT_WORDS = {
    'begin', 'end', 'else', 'endcase', 'generate', 'endgenerate', 'always_comb', 'always_ff',
    'always_latch', 'always', 'endfunction', 'endtask', 'posedge', 'negedge', 'or', 'default',
}
IDENT = re.compile(r"[A-Za-z_][A-Za-z0-9_$]*")
DECL_USER = re.compile(
    r"^\s*[A-Za-z_]\w*(::\w+)?\s*(\[[^\]]*\]\s*)*\s+[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*\s*[;,=]")
INSTANCE = re.compile(r"^\s*([A-Za-z_]\w*)\s*(#\s*\(|[A-Za-z_]\w*\s*\()")


def words(name):
    """The words of a signal name, its direction and register suffix dropped."""
    n = name.lower()
    for s in SUFFIXES:
        if n.endswith(s) and len(n) > len(s):
            n = n[:-len(s)]
            break
    return [w for w in n.split('_') if w]


def name_kind(name):
    """'control', 'data' or None for one name: its last word found in a list decides (the head
    noun of a name comes last: rd_data is data, wr_en is control)."""
    for w in reversed(words(name)):
        if w in CTRL_WORDS:
            return 'control'
        if w in DATA_WORDS:
            return 'data'
    return None


def names_kind(names):
    """'control' when one of the names is a control name, else 'data' when one is a data name,
    else None."""
    kinds = [name_kind(n) for n in names]
    if 'control' in kinds:
        return 'control'
    if 'data' in kinds:
        return 'data'
    return None


def idents(text):
    """Identifiers of an expression, keywords, casts and sized literals excluded."""
    text = re.sub(r"\d+'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+", ' ', text)
    text = re.sub(r"'[01xXzZ]", ' ', text)
    out = []
    for m in IDENT.finditer(text):
        w = m.group(0)
        if w in STMT_KW or w in DECL_KW or w.startswith('$'):
            continue
        out.append(w)
    return out


def classify(stmt):
    """Kind of one statement (the text from its first line to its end, comments removed)."""
    s = stmt.strip()
    s = re.sub(r"^(unique0?|priority)\s+", '', s)
    cond = None
    m = re.match(r"^(end\s+)?(else\s+)?if\s*\((.*)$", s)
    if m:
        rest = m.group(3)
        depth = 1
        i = 0
        while i < len(rest) and depth:
            if rest[i] == '(':
                depth += 1
            elif rest[i] == ')':
                depth -= 1
            i += 1
        cond = rest[:i - 1]
        s = rest[i:].strip()
    elif re.match(r"^case[zx]?\s*\(", s):
        cond = s
        s = ''
    else:
        # a case item label: LABEL[, LABEL]: statement
        m = re.match(r"^([A-Za-z_0-9',\s{}\[\]:.-]+?)\s*:\s*(?!=)(.*)$", s)
        if m and not re.search(r"[<>!=]=|[^<>=!]=[^=]", m.group(1)):
            s = m.group(2).strip()
            m2 = re.match(r"^if\s*\((.*)$", s)
            if m2:
                return classify(s)
    m = re.match(r"^(assign\s+)?([A-Za-z_][\w.\[\]:+\-*' ]*?)\s*(<=|=)(?!=)\s*(.*)$", s)
    if not m:
        if cond is not None and names_kind(idents(cond)) == 'control':
            return 'control'
        return 'data'
    # the target: its last field first (req.valid is control, req.addr data), then the base
    lhs_names = idents(re.sub(r"\[.*?\]", ' ', m.group(2)))
    rhs = m.group(4)
    if cond is not None and names_kind(idents(cond)) == 'control':
        return 'control'
    for n in reversed(lhs_names):
        k = name_kind(n)
        if k:
            return k
    logic_only = not re.search(r"[+*{}]|<<|>>|(?<![!=<>])-", rhs)
    rhs_names = idents(re.sub(r"\[[^\[\]]*\]", ' ', rhs))
    if logic_only and names_kind(rhs_names) == 'control':
        return 'control'
    return 'data'


def strip_comments(line, in_block):
    """Code of a line without // and /* */ comments; returns (code, still_in_block)."""
    out = ''
    i = 0
    while i < len(line):
        if in_block:
            j = line.find('*/', i)
            if j < 0:
                return out, True
            i = j + 2
            in_block = False
            continue
        if line.startswith('//', i):
            break
        if line.startswith('/*', i):
            in_block = True
            i += 2
            continue
        if line[i] == '"':
            j = line.find('"', i + 1)
            j = len(line) if j < 0 else j + 1
            out += line[i:j]
            i = j
            continue
        out += line[i]
        i += 1
    return out, in_block


def structural(code):
    """True for a line that holds only structure (no expression to fault)."""
    c = re.sub(r":\s*[A-Za-z_]\w*", ' ', code)  # block labels
    c = re.sub(r"@\s*\(.*\)", ' ', c)  # event controls
    toks = re.findall(r"[A-Za-z_]\w*|\S", c)
    return all(t in STRUCT_WORDS for t in toks)


def scan(path):
    """Candidates of one file: list of (line number, text, kind)."""
    with open(path) as f:
        lines = f.read().split('\n')
    counts = Counter(lines)
    # functions that only compute parameters (called in a localparam or parameter value)
    whole = '\n'.join(lines)
    const_funcs = set()
    for fm in re.finditer(r"\bfunction\s+automatic\s+[^;(]*?\b(\w+)\s*\(", whole):
        name = fm.group(1)
        if re.search(r"\b(localparam|parameter)\b[^;]*\b" + name + r"\s*\(", whole):
            const_funcs.add(name)
    in_const_func = False
    # parameter checks: the generate if (possibly over several lines) above each $error
    check_lines = set()
    for i, t in enumerate(lines):
        if re.search(r"\$(error|fatal)\b", t):
            j = i - 1
            while j >= 0 and i - j <= 20:
                u = lines[j].split('//')[0].strip()
                if not u or u.endswith(';') or u.startswith('`') or re.match(r"^end\b", u):
                    break
                check_lines.add(j + 1)
                if re.match(r"^\s*(end\s+else\s+)?(else\s+)?if\s*\(", lines[j]):
                    break
                j -= 1
    res = []
    in_block = False
    pp_depth = 0
    skip_until_semi = False  # declaration, typedef, import: up to its ';'
    paren_skip = 0  # module header / instance / function header: up to ');' at depth 0
    paren_mode = False
    in_module = False
    brace_skip = 0  # struct or enum body of a typedef, up to its closing brace
    stmt_lines = []  # (number, text) of the statement being collected
    stmt_code = ''

    def flush_stmt():
        nonlocal stmt_lines, stmt_code
        if stmt_lines and not re.search(r"begin\s*:\s*g_check", stmt_code) and \
                not any(n in check_lines for n, _ in stmt_lines):
            k = classify(stmt_code)
            for n, t in stmt_lines:
                if counts[t] == 1:
                    res.append((n, t, k))
        stmt_lines = []
        stmt_code = ''

    for num, text in enumerate(lines, 1):
        code, in_block = strip_comments(text, in_block)
        c = code.strip()
        if re.match(r"^`(ifdef|ifndef)\b", c):
            pp_depth += 1
            continue
        if re.match(r"^`endif\b", c):
            pp_depth = max(0, pp_depth - 1)
            continue
        if pp_depth or not c or c.startswith('`'):
            continue
        if paren_mode:
            paren_skip += c.count('(') + c.count('[') - c.count(')') - c.count(']')
            if paren_skip <= 0 and c.endswith(');'):
                paren_mode = False
            continue
        if skip_until_semi:
            if c.endswith(';') or c.endswith(';)'):
                skip_until_semi = False
            continue
        first = IDENT.match(c)
        first = first.group(0) if first else ''
        if in_const_func:
            if first == 'endfunction':
                in_const_func = False
            continue
        if first == 'function':
            fm = re.match(r"function\s+automatic\s+[^;(]*?\b(\w+)\s*\(", c)
            if fm and fm.group(1) in const_funcs:
                flush_stmt()
                in_const_func = True
                continue
        if first in ('module', 'function', 'task', 'interface') or (
                first == 'automatic'):
            if first == 'module':
                in_module = True
            flush_stmt()
            if first in ('function', 'task'):
                # header up to the ');' or ';' that closes it
                if not re.search(r"\)\s*;\s*$|^\s*(function|task)\b[^(]*;\s*$", c):
                    paren_mode = True
                    paren_skip = c.count('(') - c.count(')')
                continue
            paren_mode = not c.endswith(';') or c.count('(') > c.count(')')
            paren_skip = c.count('(') - c.count(')')
            if first == 'module':
                # the header ends with the ';' after the port list: a ');' at depth 0
                paren_mode = not (c.endswith(');') and paren_skip <= 0)
            continue
        if not in_module:
            continue
        if first in ('endmodule', 'endfunction', 'endtask'):
            flush_stmt()
            continue
        if brace_skip:
            brace_skip += c.count('{') - c.count('}')
            continue
        if first == 'typedef' and '{' in c:
            flush_stmt()
            brace_skip = c.count('{') - c.count('}')
            continue
        if first in DECL_KW or (first and first not in STMT_KW and DECL_USER.match(c)
                                and not re.match(r"^\s*\w+\s*(<=|=)", c)):
            flush_stmt()
            if not c.endswith(';'):
                skip_until_semi = True
            continue
        if (first and first not in STMT_KW and INSTANCE.match(c)
                and not re.match(r"^\s*\w+\s*(\[.*\])?\s*(<=|=)", c)):
            flush_stmt()
            paren_mode = True
            paren_skip = c.count('(') + c.count('[') - c.count(')') - c.count(']')
            if paren_skip <= 0 and c.endswith(';'):
                paren_mode = False
            continue
        if '$error' in c or '$fatal' in c or '$warning' in c or '$info' in c or \
           '$display' in c or re.search(r"begin\s*:\s*g_check", c):
            flush_stmt()
            continue
        if re.match(r"^(end\s+)?(else\s+)?if\s*\(\s*!\s*rst\w*\s*\)", c) or \
           re.match(r"^(assign\s+)?unused\w*\s*=", c) or \
           re.match(r"^for\s*\(\s*genvar\b", c):
            flush_stmt()
            continue
        if structural(c):
            flush_stmt()
            continue
        if not stmt_lines:
            stmt_code = ''
        stmt_lines.append((num, text))
        stmt_code += ' ' + c
        # a statement ends at ';', at a 'begin', or with a complete if/for/case header
        if c.endswith(';') or re.search(r"\bbegin(\s*:\s*\w+)?$", c) or \
           re.match(r"^(unique0?\s+|priority\s+)?case[zx]?\s*\(.*\)$", c):
            flush_stmt()
    flush_stmt()
    return res


def main():
    root = sys.argv[1] if len(sys.argv) > 1 else 'rtl'
    files = []
    for unit in sorted(os.listdir(root)):
        d = os.path.join(root, unit)
        if not os.path.isdir(d):
            continue
        for f in sorted(os.listdir(d)):
            if f.endswith('.sv') and not f.endswith('_pkg.sv'):
                files.append((unit, os.path.join(d, f)))
    for unit, path in files:
        for num, text, kind in scan(path):
            print(f"{path}:{num}\t{unit}\t{kind}\t{text}")


if __name__ == '__main__':
    main()
