#!/usr/bin/env python3
# Mutant line finder and fault picker

import re
import sys
import zlib

UNITS = {
    "bb_lsu": ["bb_lsu.sv", "bb_lsu_s1.sv", "bb_replay_queue.sv", "bb_lr_reservation.sv",
               "bb_store_buffer.sv", "bb_amo_alu.sv"],
    "bb_arrays": ["bb_arrays.sv"],
    "bb_mshr_file": ["bb_mshr_file.sv", "bb_mshr_entry.sv", "bb_mshr_install.sv"],
    "bb_victim_buffer": ["bb_victim_buffer.sv"],
    "bb_fabric_port": ["bb_fabric_port.sv", "bb_credit_counter.sv"],
    "bb_snoop_ctrl": ["bb_snoop_ctrl.sv"],
    "bb_power_ctrl": ["bb_power_ctrl.sv", "bb_apb_regs.sv", "bb_event_counters.sv"],
}

HOME_UNITS = {
    "bb_home_cache_port": ["bb_home_cache_port.sv"],
    "bb_home_io_port": ["bb_home_io_port.sv"],
    "bb_home_table": ["bb_home_table.sv", "bb_home_ack_wait.sv"],
    "bb_home_dir": ["bb_home_dir.sv"],
    "bb_home_engine": ["bb_home_engine.sv", "bb_home_slot.sv", "bb_home_snoop_seq.sv"],
    "bb_home_evict": ["bb_home_evict.sv"],
    "bb_home_mem": ["bb_home_mem.sv"],
    "bb_home_regs": ["bb_home_regs.sv"],
}

BLOCKS = {"l1d": UNITS, "home": HOME_UNITS}

SKIP_FIRST = {"input", "output", "inout", "logic", "bit", "wire", "reg", "int", "integer",
              "localparam", "parameter", "typedef", "import", "module", "endmodule", "genvar",
              "for", "while", "repeat", "always_ff", "always_comb", "always_latch", "always",
              "function", "endfunction", "task", "endtask", "case", "unique", "priority",
              "endcase", "begin", "end", "assert", "assume", "cover", "property", "initial",
              "automatic", "return", "generate", "endgenerate"}

STRONG_CONTROL = re.compile(
    r"valid|ready|_en$|_en_[dq]$|^en_|enable|state|count|cnt|ptr|head|tail|full|empty|busy|"
    r"pending|grant|ack|done|fire|inflight|hit|match|idle|stall|credit")
CONTROL_NAME = re.compile(
    r"valid|ready|state|_en\b|_en_|^en_|enable|count|cnt|ptr|head|tail|full|empty|busy|"
    r"pending|stall|grant|gnt|ack|done|fire|inflight|credit|hit|match|sel|issue|start|idle|"
    r"lock|hold|wait|retry|replay|kill|flush|clear|allow|block|last|first|active|mode|irq|"
    r"err|req$|_req_|accept|take|push|pop|alloc|free|cancel|stop|open|close|go$|less|"
    r"dirty|owned|unique|shared|_ok$|need|win")
DATA_NAME = re.compile(
    r"data|addr|strb|mask|tag|value|result|word|byte|line|way|index|idx|offset|paddr|"
    r"payload|flit|wdata|rdata|prdata|operand|old|new|lanes|difference|sum|set\b|_set|"
    r"opcode|txn|(^|_)id$|_id_|bank|meta|lru|plru|access|flit|_op$|_op_|msg|rsp$|_rsp_")

TOKEN = re.compile(
    r"\s+|\d+'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+|'[01xXzZ]|\d+|[A-Za-z_$][\w$]*(?:::[\w$]+)*|"
    r"<<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~|\+:|-:|\*\*|'|.")
BOOLEAN_OPS = {"==", "!=", "<", "<=", ">", ">=", "&&", "||", "===", "!=="}
OPEN = "([{"
CLOSE = ")]}"


def strip_comments(lines):
    code = []
    in_block = False
    for text in lines:
        out = ""
        i = 0
        while i < len(text):
            if in_block:
                end = text.find("*/", i)
                if end < 0:
                    i = len(text)
                else:
                    in_block = False
                    i = end + 2
            elif text.startswith("/*", i):
                in_block = True
                i += 2
            elif text.startswith("//", i):
                break
            elif text[i] == '"':
                end = text.find('"', i + 1)
                end = len(text) - 1 if end < 0 else end
                out += text[i:end + 1]
                i = end + 1
            else:
                out += text[i]
                i += 1
        code.append(out.rstrip())
    return code


def tokens(text):
    return TOKEN.findall(text)


def balanced(text):
    depth = 0
    for tok in tokens(text):
        if tok in OPEN:
            depth += 1
        elif tok in CLOSE:
            depth -= 1
            if depth < 0:
                return False
    return depth == 0


def depths(toks):
    out = []
    depth = 0
    for tok in toks:
        if tok in CLOSE:
            depth -= 1
        out.append(depth)
        if tok in OPEN:
            depth += 1
    return out


def is_operand_end(tok):
    return bool(re.match(r"[\w$']", tok)) or tok in CLOSE


# Split a line into prefix, mutable expression and suffix
def parse(code):
    body = code.strip()
    indent = code[:len(code) - len(code.lstrip())]
    if not body or re.search(r"\$\w+|^\.|\bassert\b|\bcover\b|\bassume\b", body):
        return None
    m = re.match(r"^((?:end\s+else\s+|else\s+)?if\s*)\((.*)\)(\s*begin(?:\s*:\s*\w+)?)$", body)
    if m and balanced(m.group(2)):
        if re.search(r":\s*g_", m.group(3)) or re.fullmatch(r"\s*!\s*rst_\w*\s*", m.group(2)):
            return None
        return {"kind": "cond", "pre": indent + m.group(1) + "(", "expr": m.group(2),
                "post": ")" + m.group(3), "lhs": ""}
    first = re.match(r"[A-Za-z_]\w*", body)
    if first and first.group(0) in SKIP_FIRST and not body.startswith("assign"):
        return None
    m = re.match(r"^(assign\s+|(?:[\w:']+(?:\s*,\s*[\w:']+)*\s*:\s*)|else\s+)?"
                 r"([A-Za-z_][\w.]*(?:\[[^\]=]*\])*(?:\.[\w]+)*)\s*(<=|=|\|=|&=|\+=|\^=)\s*(.*);$",
                 body)
    if not m or not balanced(m.group(4)) or "begin" in m.group(4) or lhs_name(m.group(2)).startswith("unused"):
        return None
    head = m.group(1) or ""
    kind = "item" if head and head.rstrip().endswith(":") else "stmt"
    if head.startswith("assign"):
        kind = "assign"
    lhs_start = code.index(m.group(2), len(indent) + len(head))
    eq_end = code.index(m.group(3), lhs_start + len(m.group(2))) + len(m.group(3))
    expr_start = eq_end + (len(code) - eq_end - len(code[eq_end:].lstrip()))
    return {"kind": kind, "pre": code[:expr_start], "expr": m.group(4), "post": ";",
            "lhs": m.group(2), "op": m.group(3), "label": head}


def lhs_name(lhs):
    return re.sub(r"\[.*?\]", "", lhs).split(".")[-1] if lhs else ""


def is_boolean(expr):
    toks = [t for t in tokens(expr) if not t.isspace()]
    if not toks:
        return False
    dep = depths(toks)
    if toks[0] in ("!", "|", "&") or (toks[0] == "(" and toks[-1] == ")" and is_boolean(expr.strip()[1:-1])):
        return True
    return any(t in BOOLEAN_OPS and d == 0 for t, d in zip(toks, dep))


def classify(info):
    if info["kind"] == "cond":
        return "control"
    name = lhs_name(info["lhs"]).lower()
    expr = info["expr"].strip()
    flag = re.fullmatch(r"1'b[01]", expr) or (re.fullmatch(r"[\w.]+", expr) and STRONG_CONTROL.search(expr.lower()))
    if is_boolean(expr) or STRONG_CONTROL.search(name) or flag:
        return "control"
    if DATA_NAME.search(name):
        return "data"
    if CONTROL_NAME.search(name):
        return "control"
    return "data" if DATA_NAME.search(info["expr"].lower()) else "control"


def enum_like(info):
    return bool(re.search(r"state|fsm|_e\b", info["lhs"]) or re.search(r"\b[A-Z][A-Z0-9]*_[A-Z0-9_]+\b", info["expr"])
                and not re.search(r"\b[A-Z_]+_W\b", info["expr"]))


# Candidate lines of one unit file
def candidates(path):
    with open(path) as f:
        raw = f.read().split("\n")
    code = strip_comments(raw)
    for number, text in enumerate(code, 1):
        info = parse(text)
        if info and faults(code, number, info, classify(info)):
            yield number, classify(info), raw[number - 1].strip()


def replace_first(expr, old, new):
    toks = tokens(expr)
    for i, tok in enumerate(toks):
        if tok == old:
            toks[i] = new
            return "".join(toks)
    return None


def literal_plus_one(tok):
    m = re.match(r"(\d+)'([sS]?)([bdhBDH])([0-9a-fA-F_]+)$", tok)
    if m:
        width, signed, base, digits = int(m.group(1)), m.group(2), m.group(3).lower(), m.group(4)
        if width == 1:
            return None
        value = int(digits.replace("_", ""), {"b": 2, "d": 10, "h": 16}[base])
        value = value + 1 if value + 1 < 2 ** width else value - 1
        text = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
        return f"{width}'{signed}{base}{text}"
    if re.match(r"\d+$", tok):
        return str(int(tok) + 1)
    return None


def off_by_one(expr):
    toks = tokens(expr)
    dep_bracket = 0
    for i, tok in enumerate(toks):
        if tok == "[":
            dep_bracket += 1
        elif tok == "]":
            dep_bracket -= 1
        elif dep_bracket == 0:
            new = literal_plus_one(tok)
            if new is not None:
                toks[i] = new
                return "".join(toks)
    return None


def invert_literal(expr):
    swap = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}
    toks = tokens(expr)
    for i, tok in enumerate(toks):
        if tok in swap:
            toks[i] = swap[tok]
            return "".join(toks)
    return None


def binary_positions(toks, op):
    out = []
    prev = ""
    for i, tok in enumerate(toks):
        if tok.isspace():
            continue
        if tok == op and is_operand_end(prev):
            out.append(i)
        prev = tok
    return out


def drop_term(expr):
    toks = tokens(expr)
    dep = depths(toks)
    for op in ("||", "|", "+"):
        for pos in binary_positions(toks, op):
            level = dep[pos]
            end = pos + 1
            while end < len(toks):
                tok = toks[end]
                if dep[end] < level or (dep[end] == level and tok in (op, ",", "?", ":", "||", "&&")):
                    break
                end += 1
            start = pos
            while start > 0 and toks[start - 1].isspace():
                start -= 1
            left = "".join(toks[:start])
            if re.search(r"[?:]", "".join(t for t, d in zip(toks[:pos], dep[:pos]) if d == level)):
                continue
            return left + "".join(toks[end:])
    return None


def swap_mux(expr):
    toks = tokens(expr)
    dep = depths(toks)
    for q, tok in enumerate(toks):
        if tok != "?":
            continue
        level, nested, colon = dep[q], 0, None
        for i in range(q + 1, len(toks)):
            if dep[i] < level:
                break
            if dep[i] == level and toks[i] == "?":
                nested += 1
            elif dep[i] == level and toks[i] == ":":
                if nested == 0:
                    colon = i
                    break
                nested -= 1
        if colon is None:
            continue
        end = colon + 1
        while end < len(toks) and not (dep[end] < level or (dep[end] == level and toks[end] == ",")):
            end += 1
        true_arm = "".join(toks[q + 1:colon]).strip()
        false_arm = "".join(toks[colon + 1:end]).strip()
        if "?" in false_arm:
            continue
        return "".join(toks[:q + 1]) + " " + false_arm + " : " + true_arm + "".join(toks[end:])
    return None


def lt_le(expr):
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    toks = tokens(expr)
    for i, tok in enumerate(toks):
        if tok in swap:
            toks[i] = swap[tok]
            return "".join(toks)
    return None


def neighbour_outcome(code, number, info):
    for other in (number + 1, number - 1):
        if 1 <= other <= len(code):
            near = parse(code[other - 1])
            if near and near["kind"] == "item" and near["lhs"] == info["lhs"] and near["expr"] != info["expr"]:
                return near["expr"]
    return None


# Applicable faults of one line, in a fixed order
# A line sticks at 0 or 1 only when no other fault applies, because a stuck line is killed
# by almost any test and says little about the testbench.
def faults(code, number, info, cls):
    expr = info["expr"]
    out = []
    boolean = info["kind"] == "cond" or is_boolean(expr)
    simple = re.fullmatch(r"!\s*([\w.]+(?:\[[^\]]*\])*)", expr.strip())
    if simple:
        out.append(("negate", simple.group(1)))
    elif boolean:
        out.append(("negate", f"!({expr})"))
    for name, old, new in (("and-or", "&&", "||"), ("or-and", "||", "&&"), ("eq-ne", "==", "!="),
                           ("ne-eq", "!=", "==")):
        text = replace_first(expr, old, new)
        if text:
            out.append((name, text))
            break
    for name, func in (("lt-le", lt_le), ("off-by-one", off_by_one), ("invert-bit", invert_literal),
                       ("drop-term", drop_term), ("swap-mux", swap_mux)):
        if name == "lt-le" and info["kind"] != "cond" and not boolean:
            continue
        text = func(expr)
        if text and text != expr:
            out.append((name, text))
    if info["kind"] == "item":
        text = neighbour_outcome(code, number, info)
        if text:
            out.append(("case-outcome", text))
    out = [(name, text) for name, text in out if norm(text) != norm(expr)]
    if out:
        return out
    if info["kind"] == "cond":
        out.append(("stuck-0", "1'b0"))
        out.append(("stuck-1", "1'b1"))
    elif not enum_like(info) and info["op"] in ("=", "<="):
        if cls == "data" and not out:
            out.append(("invert-bit", f"({expr}) ^ 1'b1"))
        out.append(("stuck-0", "'0"))
        if cls == "control":
            out.append(("stuck-1", "'1"))
    return [(name, text) for name, text in out if norm(text) != norm(expr)]


def norm(expr):
    text = re.sub(r"\s+", "", expr)
    return {"1'b0": "'0", "1'b1": "'1", "0": "'0"}.get(text, text)


def fault(path, number):
    with open(path) as f:
        raw = f.read().split("\n")
    code = strip_comments(raw)
    info = parse(code[number - 1])
    if not info:
        return None
    cls = classify(info)
    options = faults(code, number, info, cls)
    if not options:
        return None
    name, expr = options[zlib.crc32(f"{path}:{number}".encode()) % len(options)]
    line = raw[number - 1]
    comment = line[len(code[number - 1]):]
    new = info["pre"] + expr + info["post"] + comment
    return name, line.strip(), new.strip()


# Conditions of the blocks around one line, innermost last
def blocks(path, number):
    with open(path) as f:
        code = strip_comments(f.read().split("\n"))
    stack = []
    for text in code[:number - 1]:
        body = text.strip()
        m = re.match(r"^(end\s+)?(else\s+)?(?:if\s*\((.*)\))?.*\bbegin\b", body)
        if m:
            cond = m.group(3) or ""
            if m.group(1):
                previous = stack.pop() if stack else ""
                cond = f"else {previous}" if m.group(2) and not cond else cond
            stack.append(cond)
        elif re.match(r"^end\b", body) and stack:
            stack.pop()
    return stack


def main():
    if len(sys.argv) in (2, 3) and sys.argv[1] == "list":
        block = sys.argv[2] if len(sys.argv) == 3 else "l1d"
        if block not in BLOCKS:
            sys.exit(f"lines: unknown block {block}")
        for unit, files in BLOCKS[block].items():
            for name in files:
                path = f"rtl/{name}"
                for number, cls, text in candidates(path):
                    print(f"{unit}\t{path}\t{number}\t{cls}\t{text}")
    elif len(sys.argv) == 4 and sys.argv[1] == "fault":
        picked = fault(sys.argv[2], int(sys.argv[3]))
        if not picked:
            sys.exit(f"lines: no fault applies to {sys.argv[2]}:{sys.argv[3]}")
        print("\t".join(picked))
    elif len(sys.argv) == 4 and sys.argv[1] == "blocks":
        for cond in blocks(sys.argv[2], int(sys.argv[3])):
            print(cond)
    else:
        sys.exit("usage: lines.py list [l1d|home] | lines.py fault FILE LINE | lines.py blocks FILE LINE")


if __name__ == "__main__":
    main()
