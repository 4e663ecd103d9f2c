#!/usr/bin/env python3
import argparse
import glob
import hashlib
import os
import re
import sys

# CLASSES
# A line is control when it is a condition (if, else if, case, while), or when
# the signal it assigns has a word from CONTROL_WORDS (a line that assigns
# nothing is judged by every name on it). Every other line is data.
CONTROL_WORDS = {
    "state", "fsm", "valid", "ready", "pick", "grant", "hold", "abort", "credit",
    "credits", "busy", "stall", "push", "pop", "enable", "en", "req", "ack",
    "retry", "commit", "fire", "full", "empty", "done", "pending", "block",
    "blocked", "kill", "flush", "alloc", "retire", "free", "timeout", "take",
    "sel", "select", "winner", "last", "resend", "listed", "contained", "drain",
    "fence", "hazard", "hit", "match", "wen", "ren", "go", "start", "stop",
    "idle", "request",
}

# UNITS
# Files of each unit by name prefix, first match wins.
UNIT_PREFIXES = [
    ("mkc_axi_frontend", "frontend"), ("mkc_fe_", "frontend"),
    ("mkc_order_engine", "order_engine"), ("mkc_oe_", "order_engine"),
    ("mkc_wr_tracker", "wr_tracker"), ("mkc_wt_", "wr_tracker"),
    ("mkc_rd_tracker", "rd_tracker"), ("mkc_rt_", "rd_tracker"),
    ("mkc_fabric_port", "fabric_port"), ("mkc_fp_", "fabric_port"),
    ("mkc_containment", "containment"), ("mkc_cu_", "containment"), ("mkc_regs", "regs"),
    ("mkc_secded_", "secded"), ("mkc_fifo", "fifo"),
    ("mkc_skid_buffer", "skid_buffer"), ("mkc_rr_arbiter", "arbiter"),
    ("mkc_find_first", "arbiter"), ("mkc_ram_1r1w", "ram"),
]

# A unit whose own benches have no runs in the test list is checked by the
# top-level runs of the default configuration.
UNIT_BENCHES = {
    "frontend": ["frontend"], "order_engine": ["order_engine"],
    "fabric_port": ["fabric_port"], "regs": ["regs_header"],
    "secded": ["secded"], "fifo": ["fifo"], "skid_buffer": ["skid_buffer"],
    "arbiter": ["arbiter"], "ram": ["ram", "ram_macro"],
}
TOP_BENCH = "top"
TOP_CONFIG = "default"

# Common files that came with the home node are not drawn for the bridge, so its
# draw still gives the candidates its table was drawn from.
BRIDGE_LEFT_OUT = {"mkc_fabric_pkg.sv", "mkc_ram_1rw.sv"}

# HOME UNITS
# Packages are left out. A home row names the runs called home_<unit>_*, and a
# unit without such runs gets an empty test column rather than the top level,
# which is filled in when its bench lands.
HOME_PREFIXES = [
    ("mkc_hn_ingress", "ingress"), ("mkc_hn_refusal_list", "ingress"),
    ("mkc_hn_tag_table", "ingress"),
    ("mkc_hn_pipeline", "pipeline"), ("mkc_hn_hazard_cam", "pipeline"),
    ("mkc_hn_sf_", "pipeline"),
    ("mkc_hn_tracker", "tracker"), ("mkc_hn_home_tracker", "tracker"),
    ("mkc_hn_write_tracker", "tracker"), ("mkc_hn_evict_tracker", "tracker"),
    ("mkc_hn_deadlines", "tracker"),
    ("mkc_hn_snoop", "snoop"), ("mkc_hn_data", "data"), ("mkc_hn_memory", "memory"),
    ("mkc_hn_egress", "egress"), ("mkc_hn_regs", "regs"),
]

# OPERATORS
# Fixed list of (name, pattern, replacement). Index +1 builds its own text. It
# is only applied to a read indexed by a variable that is not a genvar, never to
# the assigned signal or a port connection, because those elaborate out of range
# or drive a signal twice. A + or - inside a part select and a binary operator
# between two constants are left alone, because they only change widths and
# parameters.
OPERATORS = [
    ("== to !=", r"(?<![=!<>])==(?![=?])", "!="),
    ("!= to ==", r"!=(?![=?])", "=="),
    ("&& to ||", r"(?<!&)&&(?!&)", "||"),
    ("|| to &&", r"(?<!\|)\|\|(?!\|)", "&&"),
    ("& to |", r"(?<!&)&(?![&=])", "|"),
    ("| to &", r"(?<!\|)\|(?![|=\-])", "&"),
    ("+ to -", r"(?<!\+)\+(?![+=:])", "-"),
    ("- to +", r"(?<!-)-(?![-=>:])", "+"),
    ("1'b1 to 1'b0", r"(?<![\w'])1'b1(?!\w)", "1'b0"),
    ("1'b0 to 1'b1", r"(?<![\w'])1'b0(?!\w)", "1'b1"),
    ("remove ~", r"~", ""),
    ("remove !", r"!(?!=)", ""),
    ("< to <=", r"(?<![<])<(?![<=\-])", "<="),
    ("<= to <", r"(?<![<>=!])<=(?!=)", "<"),
    ("> to >=", r"(?<![>\-=])>(?![>=])", ">="),
    (">= to >", r"(?<![>=<!])>=", ">"),
    ("'1 to '0", r"(?<![\w')])'1(?!\w)", "'0"),
    ("index +1", r"(?<=[\w\]])\[([^\[\]:]+)\]", None),
]
BINARY = {"== to !=", "!= to ==", "&& to ||", "|| to &&", "& to |", "| to &",
          "+ to -", "- to +", "< to <=", "<= to <", "> to >=", ">= to >"}

# LINES
# Skipped: declarations and their continuation lines, loop headers (loops
# unroll to structure), generate conditions, the reset test of a flop process,
# assertions, system tasks, macros and lines with a tab.
DECL_KEYWORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "shortint",
    "longint", "input", "output", "inout", "parameter", "localparam", "typedef",
    "module", "endmodule", "package", "endpackage", "import", "genvar",
    "function", "endfunction", "task", "endtask", "struct", "enum", "union",
    "interface", "modport", "automatic", "var", "bind",
}
STATEMENT_KEYWORDS = {
    "assign", "return", "if", "else", "begin", "end", "case", "unique",
    "unique0", "priority", "default", "for", "while", "always_ff",
    "always_comb", "always", "initial", "endcase",
}
DECLARATION = re.compile(r"^\s*[A-Za-z_][\w:]*\s+(signed\s+|unsigned\s+)?(\[[^\]]*\]\s*)*"
                         r"[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*(=.*)?[;,]\s*$")
SKIP = re.compile(r"^\s*for\s*\(|^\s*(end\s+)?(else\s+)?if\s*\(\s*!\s*rst_n\s*\)"
                  r"|\bbegin\s*:|\$\w+|\b(assert|assume|cover|property|sequence)\b|`")
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(unique0?\s+|priority\s+)?"
                       r"(if|case[zx]?|while)\b")
LVALUE = re.compile(r"(^|\bbegin|\belse|\)|:|;)\s*(\{[^{}]*\}|[A-Za-z_][\w.]*)\s*$")
CONSTANT = r"([A-Z][A-Z0-9_]*|\d[\w']*)"


def blank(text, in_block):
    """Blanks comments and strings with spaces, keeping every column."""
    out = []
    i = 0
    while i < len(text):
        if in_block:
            end = text.find("*/", i)
            if end < 0:
                out.append(" " * (len(text) - i))
                return "".join(out), True
            out.append(" " * (end + 2 - i))
            i = end + 2
            in_block = False
        elif text.startswith("//", i):
            out.append(" " * (len(text) - i))
            break
        elif text.startswith("/*", i):
            in_block = True
        elif text[i] == '"':
            end = text.find('"', i + 1)
            end = len(text) - 1 if end < 0 else end
            out.append(" " * (end + 1 - i))
            i = end + 1
        else:
            out.append(text[i])
            i += 1
    return "".join(out), in_block


def keyword_declaration(code):
    first = code.split()[0].rstrip(";,(")
    return first in DECL_KEYWORDS or first.split("::")[-1].endswith("_t")


def is_declaration(code):
    if keyword_declaration(code):
        return True
    if code.split()[0] in STATEMENT_KEYWORDS:
        return False
    return DECLARATION.match(code) is not None


def unbracketed(text):
    """Drops every balanced [...] so a select reads as its plain name."""
    previous = None
    while previous != text:
        previous = text
        text = re.sub(r"\[[^\[\]]*\]", "", text)
    return text


def assigned(code, position):
    """The signal written by an assignment whose operator starts at position."""
    match = LVALUE.search(unbracketed(code[:position]))
    return match.group(2) if match else None


def range_spans(code):
    """Spans of brackets holding a colon (part selects and ranges)."""
    spans = []
    stack = []
    for i, char in enumerate(code):
        if char == "[":
            stack.append(i)
        elif char == "]" and stack:
            start = stack.pop()
            if ":" in code[start:i]:
                spans.append((start, i))
    return spans


def constant_operands(code, start, end):
    left = re.search(CONSTANT + r"\s*$", code[:start])
    right = re.match(r"\s*" + CONSTANT, code[end:])
    return left is not None and right is not None


def assignment(code):
    """Position and target of the first assignment on the line, if any."""
    for match in re.finditer(r"(?<![=!<>])=(?!=)|<=", code):
        target = assigned(code, match.start())
        if target or match.group() == "=":
            return match.start(), target
    return None, None


def fixed_index(inner, genvars):
    names = set(re.findall(r"[A-Za-z_]\w*", inner))
    return names & genvars or all(re.fullmatch(CONSTANT, name) for name in names)


def sites(code, genvars):
    """Yields (operator index, start, end, new text) for every operator site."""
    spans = range_spans(code)
    written, _ = assignment(code)
    port = re.match(r"^\s*\.\w+\s*\(", code) is not None
    for index, (name, pattern, replacement) in enumerate(OPERATORS):
        for match in re.finditer(pattern, code):
            start, end = match.span()
            if name in ("+ to -", "- to +") and any(a < start < b for a, b in spans):
                continue
            if name == "<= to <" and assigned(code, start):
                continue
            if name in BINARY and constant_operands(code, start, end):
                continue
            if replacement is None and (port or fixed_index(match.group(1), genvars)
                                        or written is not None and start < written):
                continue
            if replacement is None:
                inner = match.group(1).strip()
                inner = inner if re.fullmatch(r"\w+", inner) else f"({inner})"
                yield index, start, end, f"[{inner} + 1]"
            else:
                yield index, start, end, replacement


def words_of(text):
    return {word for name in re.findall(r"[A-Za-z_]\w*", text)
            for word in name.lower().split("_")}


def classify(code):
    if CONDITION.match(code):
        return "control"
    target = None
    port = re.match(r"^\s*\.(\w+)\s*\(", code)
    if port:
        target = port.group(1)
    else:
        _, target = assignment(code)
    words = words_of(target if target else code)
    return "control" if words & CONTROL_WORDS else "data"


def unit_of(path, prefixes):
    name = os.path.basename(path)
    for prefix, unit in prefixes:
        if name.startswith(prefix):
            return unit
    return None


def test_runs(root):
    # Known failures are left out, because every named run must pass unmutated.
    known = set()
    with open(os.path.join(root, "dv/known_failures.list")) as handle:
        for line in handle:
            fields = line.split()
            if fields and not fields[0].startswith("#"):
                known.add(fields[0])
    by_bench = {}
    by_name = []
    top = []
    with open(os.path.join(root, "dv/tests.list")) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) < 4 or fields[0].startswith("#") or fields[0] in known:
                continue
            run, bench, config = fields[:3]
            by_name.append(run)
            by_bench.setdefault(bench, []).append(run)
            if bench == TOP_BENCH and config == TOP_CONFIG:
                top.append(run)
    return by_bench, by_name, top


def drawn_lines(table):
    numbered, texts = set(), set()
    if os.path.exists(table):
        with open(table) as handle:
            for row in handle:
                fields = row.rstrip("\n").split("\t")
                if len(fields) >= 6 and fields[0] != "id":
                    numbered.add((fields[1], fields[2]))
                    texts.add((fields[1], fields[5]))
    return numbered, texts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--table", required=True)
    parser.add_argument("--units", default="")
    parser.add_argument("--block", default="bridge", choices=["bridge", "home"])
    args = parser.parse_args()

    home = args.block == "home"
    prefixes = HOME_PREFIXES if home else UNIT_PREFIXES
    wanted = set(filter(None, args.units.split(",")))
    unknown = wanted - {unit for _, unit in prefixes}
    if unknown:
        sys.exit(f"unknown unit: {', '.join(sorted(unknown))}")
    by_bench, by_name, top = test_runs(args.root)
    numbered, texts = drawn_lines(args.table)
    if home:
        files = [path for path in sorted(glob.glob(os.path.join(args.root, "rtl/home/mkc_hn_*.sv")))
                 if not path.endswith("_pkg.sv")]
    else:
        files = sorted(glob.glob(os.path.join(args.root, "rtl/units/*.sv"))) + \
            sorted(glob.glob(os.path.join(args.root, "rtl/common/*.sv")))
        files = [path for path in files if os.path.basename(path) not in BRIDGE_LEFT_OUT]

    for path in files:
        unit = unit_of(path, prefixes)
        if unit is None:
            sys.exit(f"no unit for {path}")
        if wanted and unit not in wanted:
            continue
        relative = os.path.relpath(path, args.root)
        if home:
            runs = [run for run in by_name if run.startswith(f"home_{unit}_")]
        else:
            runs = [run for bench in UNIT_BENCHES.get(unit, []) for run in by_bench.get(bench, [])]
            runs = runs or top
            if not runs:
                sys.exit(f"no test runs for unit {unit}")

        in_block = False
        in_declaration = False
        with open(path) as handle:
            lines = handle.read().split("\n")
        genvars = set(re.findall(r"\bgenvar\s+(\w+)", "\n".join(lines)))
        for number, text in enumerate(lines, start=1):
            code, in_block = blank(text, in_block)
            if not code.strip():
                continue

            # declaration continuation
            stripped = code.rstrip()
            if in_declaration:
                in_declaration = not (";" in code or stripped.endswith(","))
                continue
            if keyword_declaration(code) and code.split()[0] not in ("module", "function", "task"):
                in_declaration = not (";" in code or stripped.endswith((",", "(", ")")))

            if "\t" in text or SKIP.search(code) or is_declaration(code):
                continue
            if (relative, str(number)) in numbered or (relative, text) in texts:
                continue
            found = list(sites(code, genvars))
            if not found:
                continue

            # operator draw
            # Drawn by a hash of the seed, file and line, so a row does not depend
            # on which other lines are in the tree or the table.
            operators = sorted({site[0] for site in found})
            digest = hashlib.sha256(f"{args.seed}:{relative}:{number}".encode()).digest()
            chosen = operators[int.from_bytes(digest[:8], "big") % len(operators)]
            _, start, end, replacement = next(site for site in found if site[0] == chosen)
            new = text[:start] + replacement + text[end:]

            print("\t".join([relative, str(number), classify(code), OPERATORS[chosen][0],
                             text, new, unit, ",".join(runs)]))


if __name__ == "__main__":
    main()
