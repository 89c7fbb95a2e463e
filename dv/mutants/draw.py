#!/usr/bin/env python3
"""Draws the mutant lines with shuf and picks each line's fault from the operator list."""

import argparse
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
FOLDERS = ["rtl/fe", "rtl/acq", "rtl/track", "rtl/host", "rtl/common"]
HEADER = ["id", "unit", "file", "line", "class", "old", "new", "test"]
NOTE = "# Deliberate test bugs. Each row is applied only to a copy of rtl/ by run.py, never to the product."

# Random source for shuf: AES-128-CTR over zeros under a fixed key, so every draw is repeatable.
SEED_KEY = "6d696c6f732d676e73732d6d7574616e"
SEED_BYTES = 1 << 20

# Test of each unit: the dv/tests.txt name, which is the dv/tb folder with "_unit" added
UNIT_TESTS = {
    "fe": "fe",
    "capture": "capture",
    "replica": "replica",
    "fft": "fft",
    "peak": "peak",
    "lane": "lane",
    "loop": "loop",
    "verify": "verify",
    "dma": "host",
    "regs": "host",
}
COMMON_TEST_ORDER = ["fe", "lane", "loop", "fft", "host", "verify"]

DECLARATION_WORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "shortint", "longint", "genvar",
    "localparam", "parameter", "typedef", "input", "output", "inout", "import", "module",
    "endmodule", "function", "endfunction", "task", "endtask", "package", "endpackage",
    "signed", "unsigned", "struct", "enum", "union", "var", "const", "automatic",
}
STATEMENT_WORDS = {
    "assign", "if", "else", "end", "begin", "case", "unique", "unique0", "priority", "return",
    "default", "always", "always_ff", "always_comb", "always_latch", "for", "generate",
    "endgenerate", "endcase", "initial", "final", "assert", "assume", "cover",
}
CONTROL_WORDS = {
    "valid", "vld", "ready", "rdy", "state", "count", "cnt", "counter", "ptr", "pointer", "head",
    "tail", "enable", "en", "we", "re", "done", "busy", "error", "err", "flag", "flags", "full",
    "empty", "pop", "push", "req", "ack", "grant", "last", "first", "start", "stall", "fire",
    "irq", "commit", "free", "pending", "active", "go", "hit", "miss", "lock", "locked",
    "overflow", "drop", "skip", "sel", "select", "mode", "load", "clear", "clr", "consume",
    "accept", "ok", "idle", "running", "abort", "aborted", "toggle", "wrap",
}

TOKEN = re.compile(
    r"(?P<bitsel>\[\s*\d+\s*\])"
    r"|(?P<const>\b1'b[01]\b)"
    r"|(?P<fill>(?<![\w'])'[01](?![\w']))"
    r"|(?P<plusone>\+ 1(?![\w'.]))"
    r"|(?P<op>===|!==|==|!=|<<<|>>>|<<=|>>=|<<|>>|<=|>=|&&|\|\||->|\+:|-:|\+\+|--|\+=|-=|"
    r"[<>+\-~!=?:()\[\]{}'])"
)

# Fixed operator order: the first that applies to a line is its fault
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("<=", "<"),
    ("<", "<="),
    (">=", ">"),
    (">", ">="),
    ("&&", "||"),
    ("||", "&&"),
    ("~", ""),
    ("!", ""),
    ("+ 1", "+ 2"),
    ("+", "-"),
    ("-", "+"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("'0", "'1"),
    ("[N]", "[N-1]"),
]


def strip_comment(text):
    out = []
    in_string = False
    index = 0
    while index < len(text):
        char = text[index]
        if char == '"':
            in_string = not in_string
        if not in_string and text.startswith("//", index):
            break
        out.append(" " if in_string and char != '"' else char)
        index += 1
    return "".join(out).rstrip()


def unit_of(path):
    name = os.path.basename(path)[:-3]
    folder = path.split("/")[1]
    if folder == "common":
        return "common"
    if folder == "fe":
        return "fe"
    for unit in ["capture", "replica", "fft", "peak", "lane", "loop", "verify", "dma", "regs"]:
        if name.startswith("mls_" + unit) or name == "mls_acq_" + unit:
            return unit
    return folder


def test_of(path, unit):
    if unit != "common":
        return UNIT_TESTS.get(unit, unit) + "_unit"
    name = os.path.basename(path)
    for test in COMMON_TEST_ORDER:
        script = os.path.join(ROOT, "dv", "tb", test, "run.sh")
        if os.path.exists(script) and name in open(script).read():
            return test + "_unit"
    return "none"


def tokens(code):
    """Operator tokens of a line that a fault may touch, as (kind, text, start, end)."""
    found = []
    paren_stack = []
    bracket_stack = []
    groups = []
    for match in TOKEN.finditer(code):
        kind = match.lastgroup
        text = match.group()
        if text == "(":
            paren_stack.append(match.start())
        elif text == ")" and paren_stack:
            groups.append((paren_stack.pop(), match.end()))
        elif text == "[":
            bracket_stack.append(match.start())
        elif text == "]" and bracket_stack:
            groups.append((bracket_stack.pop(), match.end()))
        found.append((kind, text, match.start(), match.end()))

    # Widths are left alone: part-selects, parameter indices, casts and replication counts.
    masked = []
    for start, end in groups:
        inner = code[start:end]
        after = code[end:end + 1]
        if inner.startswith("[") and (":" in inner or not re.search(r"[a-z]", inner)):
            masked.append((start, end))
        elif inner.startswith("(") and after in ("'", "{"):
            masked.append((start, end))
    return [
        token for token in found
        if token[0] == "bitsel" or not any(start <= token[2] < end for start, end in masked)
    ]


def pick_fault(code):
    """Returns the mutated line and the operator pair, or None when no operator applies."""
    words = re.findall(r"[A-Za-z_]\w*", code)
    nonblocking = bool(words) and words[0] not in STATEMENT_WORDS and not code.lstrip().startswith(".")
    depth = 0
    skip_first_assign = nonblocking
    usable = []
    for kind, text, start, end in tokens(code):
        if text in ("(", "["):
            depth += 1
        elif text in (")", "]"):
            depth -= 1
        if skip_first_assign and depth == 0 and text in ("<=", "="):
            skip_first_assign = False
            continue
        if text == "!" and re.match(r"\s*\w*rst_n\b", code[end:]):
            continue
        usable.append((kind, text, start, end))

    for old, new in OPERATORS:
        for kind, text, start, end in usable:
            if old == "[N]":
                if kind == "bitsel":
                    value = int(text.strip("[] "))
                    if value > 0:
                        return code[:start] + "[" + str(value - 1) + "]" + code[end:], old, new
                continue
            if text == old:
                return code[:start] + new + code[end:], old, new
    return None


def target_name(stripped):
    port = re.match(r"\.(\w+)\s*\(", stripped)
    if port:
        return port.group(1)
    body = re.sub(r"^assign\s+", "", stripped)
    body = re.sub(r"^[\w',\s]+:\s+(?=\S)", "", body)
    match = re.match(r"([\w.\[\]\s:+\-]*?)\s*<?=(?!=)", body)
    if not match:
        return ""
    path = re.sub(r"\[[^\]]*\]", "", match.group(1))
    return path.split(".")[-1].strip()


def classify(code, operator):
    """Control: a condition, a control-named target or a fault on a decision operator."""
    stripped = code.strip()
    if re.match(r"(end\s+)?(else\s+)?(if|unique\s+case|priority\s+case|case|unique\s+if)\b", stripped):
        return "control"
    if any(part in CONTROL_WORDS for part in target_name(stripped).lower().split("_")):
        return "control"
    if operator in ("==", "!=", "<=", "<", ">=", ">", "&&", "||", "!"):
        return "control"
    return "data"


def candidates(path):
    """Statement lines of a file that an operator can change: (line, class, old, new)."""
    rows = []
    lines = open(os.path.join(ROOT, path)).read().split("\n")
    skip_until_semicolon = False
    paren_block = 0
    assertion_depth = 0
    directive_depth = 0
    for number, raw in enumerate(lines, 1):
        code = strip_comment(raw)
        stripped = code.strip()
        if not stripped:
            continue

        # ASSERTION BLOCKS
        if stripped.startswith("`ifndef SYNTHESIS"):
            assertion_depth = directive_depth + 1
        if stripped.startswith(("`ifdef", "`ifndef")):
            directive_depth += 1
            continue
        if stripped.startswith("`endif"):
            if assertion_depth == directive_depth:
                assertion_depth = 0
            directive_depth -= 1
            continue
        if stripped.startswith("`"):
            continue
        if assertion_depth:
            continue

        # HEADERS, PARAMETER OVERRIDES AND DECLARATIONS
        if paren_block:
            paren_block += code.count("(") - code.count(")")
            continue
        if skip_until_semicolon:
            skip_until_semicolon = ";" not in code
            continue
        words = re.findall(r"[A-Za-z_]\w*", stripped)
        first = words[0] if words else ""
        if first in ("module", "function", "task") or re.search(r"#\s*\($", stripped):
            if first == "module" or "#(" in stripped.replace(" ", ""):
                paren_block = max(code.count("(") - code.count(")"), 0)
                if first == "module" and paren_block == 0 and ";" not in code:
                    skip_until_semicolon = True
            if first in ("function", "task"):
                skip_until_semicolon = ";" not in code
            continue
        if first in DECLARATION_WORDS:
            skip_until_semicolon = ";" not in code
            continue
        if re.match(r"[A-Za-z_][\w:]*\s+(\[[^\]]*\]\s*)*[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*[,;=]", stripped) \
                and first not in STATEMENT_WORDS:
            skip_until_semicolon = ";" not in code
            continue
        if re.match(r"[A-Za-z_]\w*\s+[A-Za-z_]\w*\s*\($", stripped) and first not in STATEMENT_WORDS:
            continue
        if re.fullmatch(r"(end|begin|endcase|end\s+else(\s+begin)?|else(\s+begin)?|endgenerate|generate)"
                        r"(\s*:\s*\w+)?", stripped):
            continue
        if first == "for":
            continue

        # Lint sinks for unused inputs drive nothing.
        if target_name(stripped).startswith("unused"):
            continue

        fault = pick_fault(code)
        if fault is None:
            continue
        mutated, operator, _ = fault
        indent = len(code) - len(code.lstrip())
        old = raw.strip()
        new = mutated[indent:] + raw.rstrip()[len(code):]
        rows.append((number, classify(code, operator), old, new.strip()))
    return rows


def units():
    files = []
    for folder in FOLDERS:
        for name in sorted(os.listdir(os.path.join(ROOT, folder))):
            path = folder + "/" + name
            if not name.endswith(".sv") or name.endswith("_pkg.sv"):
                continue
            if "Generated by" in open(os.path.join(ROOT, path)).readline():
                continue
            files.append(path)
    return files


def quotas(sizes, total):
    """Largest remainder over line counts, at least one for a unit over 200 lines."""
    whole = sum(sizes.values())
    shares = {unit: total * size / whole for unit, size in sizes.items()}
    result = {unit: max(int(share), 1 if sizes[unit] > 200 else 0) for unit, share in shares.items()}
    order = sorted(sizes, key=lambda unit: (-(shares[unit] - int(shares[unit])), unit))
    index = 0
    while sum(result.values()) < total:
        result[order[index % len(order)]] += 1
        index += 1
    while sum(result.values()) > total:
        unit = max(result, key=lambda name: (result[name] - shares[name], name))
        result[unit] -= 1
    return result


def shuffle(lines, seed_path):
    result = subprocess.run(["shuf", "--random-source=" + seed_path], input="\n".join(lines) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def make_seed(path):
    with open(path, "wb") as handle:
        subprocess.run(["openssl", "enc", "-aes-128-ctr", "-nosalt", "-K", SEED_KEY, "-iv", "0" * 32],
                       input=bytes(SEED_BYTES), stdout=handle, check=True)


def changed_lines(base):
    """Lines of each RTL file added or changed since commit base, whitespace changes left out."""
    diff = subprocess.run(["git", "-C", ROOT, "diff", "-w", "-U0", base, "--", *FOLDERS],
                          capture_output=True, text=True, check=True).stdout
    changed = {}
    path = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and path:
            match = re.search(r"\+(\d+)(?:,(\d+))?", line)
            first, count = int(match.group(1)), int(match.group(2) or 1)
            changed.setdefault(path, set()).update(range(first, first + count))
    return changed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--append", action="store_true", help="add rows to an existing table")
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    parser.add_argument("--changed-since", metavar="COMMIT",
                        help="draw only from lines added or changed since COMMIT")
    args = parser.parse_args()
    changed = changed_lines(args.changed_since) if args.changed_since else None

    existing = []
    if os.path.exists(args.table):
        if not args.append and not args.list:
            sys.exit(f"{args.table} exists; later draws only add rows, so pass --append")
        existing = [line.rstrip("\n").split("\t") for line in open(args.table)
                    if line.strip() and not line.startswith("#")][1:]
    taken = {(row[2], row[5]) for row in existing}

    # CANDIDATES
    pool = []
    sizes = {}
    for path in units():
        unit = unit_of(path)
        text = open(os.path.join(ROOT, path)).read()
        sizes[unit] = sizes.get(unit, 0) + sum(1 for line in text.splitlines() if line.strip())
        for number, kind, old, new in candidates(path):
            if changed is not None and number not in changed.get(path, ()):
                continue
            if (path, old) not in taken:
                pool.append((unit, path, number, kind, old, new))
    if args.list:
        for row in pool:
            print("\t".join(str(field) for field in row))
        return 0

    # DRAW
    limit = {"control": args.control, "data": args.data}
    left = quotas(sizes, args.control + args.data)
    keys = [f"{unit}\t{path}\t{number}" for unit, path, number, _, _, _ in pool]
    by_key = dict(zip(keys, pool))
    with tempfile.TemporaryDirectory() as folder:
        seed = os.path.join(folder, "seed")
        make_seed(seed)
        order = shuffle(sorted(keys), seed)
    drawn = []
    for respect_units in (True, False):
        for key in order:
            row = by_key[key]
            if row in drawn or limit[row[3]] == 0:
                continue
            if respect_units and left[row[0]] == 0:
                continue
            drawn.append(row)
            limit[row[3]] -= 1
            left[row[0]] -= 1

    # TABLE
    first_id = 1 + max([int(row[0][1:]) for row in existing], default=0)
    new_rows = []
    for offset, (unit, path, number, kind, old, new) in enumerate(sorted(drawn, key=lambda r: (r[1], r[2]))):
        new_rows.append([f"M{first_id + offset:02d}", unit, path, str(number), kind, old, new,
                         test_of(path, unit)])
    fresh = not os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if fresh:
            handle.write(NOTE + "\n" + "\t".join(HEADER) + "\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    for row in new_rows:
        print("\t".join(row))
    print(f"drew {len(new_rows)} rows into {os.path.relpath(args.table, ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
