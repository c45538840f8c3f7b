#!/usr/bin/env python3
# ============================================================================
# draw.py
# Draws Aksu-ACL RTL lines and faults for mutants
# ============================================================================

import argparse
import csv
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

COLUMNS = ["id", "file", "line", "old", "new", "unit", "test", "class"]
ID_PREFIX = "A"
RTL_DIR = "rtl/acl"

# The package and the top hold no unit logic
EXCLUDED = {"aks_acl_pkg.sv", "aks_acl.sv"}

# ----------------------------------------------------------------------------
# Line filters
# ----------------------------------------------------------------------------
DECLARATION = re.compile(
    r"^\s*(`|import\b|module\b|endmodule\b|input\b|output\b|inout\b|parameter\b|localparam\b|"
    r"logic\b|bit\b|int\b|integer\b|typedef\b|genvar\b|for\b|function\b|endfunction\b|"
    r"task\b|endtask\b|\.|\(|\)|\$)")
ASSERTION = re.compile(r"`AKS_ASSERT|\b(assert|assume|cover)\b")
LABELED_BLOCK = re.compile(r"begin\s*:\s*g_\w+")
RESET_OR_REPORT = re.compile(r"rst_n|\$display|\$error|\$fatal|\$info|\$warning")
CONSTANT_LOAD = re.compile(
    r"^\s*(?:assign\s+)?[\w.\[\]+:\-]+\s*(<=|=)\s*('0|'1|\d*'[bdh][0-9a-fA-F_]+|\d+)\s*;$")

# Lines that steer the logic: conditions, logic operators, and assignments to
# handshake, state, pointer, count, enable and select names
CONDITION = re.compile(r"^\s*(end\s+else\s+if|else\s+if|if|case|unique\s+case|priority\s+case)\b")
LOGIC_OPERATOR = re.compile(r"&&|\|\||!(?!=)")
TARGET = re.compile(r"^\s*(?:assign\s+)?([A-Za-z_][\w.]*)[^=<>!]*?(<=|=)(?!=)")
CONTROL_NAME = re.compile(
    r"valid|ready|state|ptr|count|credit|level|full|empty|busy|enable|_en\b|_we\b|_re\b|"
    r"\bwe\b|\bre\b|req|grant|take|taken|push|pop|done|last|hazard|stall|hold|select|_sel|"
    r"head|tail|pending|issue|force|free|seq|err|status|irq|start|sweep|fire|hit|"
    r"forward|bypass|load|advance|bubble|idle|_ok\b", re.IGNORECASE)


def code_of(text):
    return text.split("//", 1)[0].rstrip()


def hidden_lines(lines):
    """Lines of assertions, of the macro-only build and of functions."""
    hidden = set()
    depth = 0
    macro = False
    function = False
    for number, text in enumerate(lines, start=1):
        code = code_of(text)
        if macro:
            hidden.add(number)
            if re.search(r"`(else|endif)\b", code):
                macro = False
            continue
        if re.search(r"`ifdef\s+AKS_ASAP7_MACROS", code):
            macro = True
            hidden.add(number)
            continue
        if re.match(r"^\s*function\b", code):
            function = True
        if function:
            hidden.add(number)
            if re.match(r"^\s*endfunction\b", code):
                function = False
            continue
        if depth == 0 and not ASSERTION.search(code):
            continue
        hidden.add(number)
        depth = max(depth + code.count("(") - code.count(")"), 0)
    return hidden


def kind_of(code):
    if CONDITION.match(code) or LOGIC_OPERATOR.search(code):
        return "control"
    target = TARGET.match(code)
    if target and CONTROL_NAME.search(target.group(1)):
        return "control"
    return "data"


# ----------------------------------------------------------------------------
# Fault operators, in a fixed order
# ----------------------------------------------------------------------------
def assignment_end(code):
    match = re.match(r"^\s*(?:assign\s+)?[\w.\[\]:+\-' ]+?\s*(<=|=)(?!=)", code)
    return match.end() if match else 0


def relation_sites(code, operator):
    """Places of a relational operator, leaving out shifts, arrows and the
    nonblocking assignment."""
    target_end = assignment_end(code)
    sites = []
    for match in re.finditer(re.escape(operator), code):
        before = code[match.start() - 1] if match.start() > 0 else " "
        after = code[match.end()] if match.end() < len(code) else " "
        if operator in ("<", ">") and (before in "<>-=!" or after in "<>="):
            continue
        if operator in ("<=", ">=") and (before in "<>" or after in "<>="):
            continue
        if operator == "<=" and match.end() == target_end:
            continue
        sites.append((match.start(), match.end()))
    return sites


def pattern_sites(code, pattern):
    return [(match.start(), match.end()) for match in re.finditer(pattern, code)]


def condition_sites(code):
    match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\(", code)
    if not match:
        return []
    depth = 0
    for index in range(match.end() - 1, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return [(match.end() - 1, index + 1)]
    return []


OPERATORS = [
    ("eq_to_ne", lambda c: pattern_sites(c, r"(?<![=!<>])==(?!=)"), lambda s: "!="),
    ("ne_to_eq", lambda c: pattern_sites(c, r"!=(?!=)"), lambda s: "=="),
    ("and_to_or", lambda c: pattern_sites(c, r"&&"), lambda s: "||"),
    ("or_to_and", lambda c: pattern_sites(c, r"\|\|"), lambda s: "&&"),
    ("lt_to_le", lambda c: relation_sites(c, "<"), lambda s: "<="),
    ("gt_to_ge", lambda c: relation_sites(c, ">"), lambda s: ">="),
    ("le_to_lt", lambda c: relation_sites(c, "<="), lambda s: "<"),
    ("ge_to_gt", lambda c: relation_sites(c, ">="), lambda s: ">"),
    ("plus_to_minus", lambda c: pattern_sites(c, r"(?<=\s)\+(?=\s)"), lambda s: "-"),
    ("minus_to_plus", lambda c: pattern_sites(c, r"(?<=\s)-(?=\s)"), lambda s: "+"),
    ("bitand_to_bitor", lambda c: pattern_sites(c, r"(?<=\s)&(?=\s)"), lambda s: "|"),
    ("bitor_to_bitand", lambda c: pattern_sites(c, r"(?<=\s)\|(?=\s)"), lambda s: "&"),
    ("xor_to_or", lambda c: pattern_sites(c, r"(?<=\s)\^(?=\s)"), lambda s: "|"),
    ("drop_not", lambda c: pattern_sites(c, r"!(?!=)"), lambda s: ""),
    ("one_to_zero", lambda c: pattern_sites(c, r"1'b1"), lambda s: "1'b0"),
    ("zero_to_one", lambda c: pattern_sites(c, r"1'b0"), lambda s: "1'b1"),
    ("fill_zero_to_one", lambda c: pattern_sites(c, r"(?<![\w'])'0\b"), lambda s: "'1"),
    ("fill_one_to_zero", lambda c: pattern_sites(c, r"(?<![\w'])'1\b"), lambda s: "'0"),
    ("negate_condition", condition_sites, lambda s: "(!" + s + ")"),
]


def faults(code):
    found = []
    for name, sites, replace in OPERATORS:
        for start, end in sites(code):
            new = code[:start] + replace(code[start:end]) + code[end:]
            if new != code:
                found.append((name, new))
    return found


def pick(seed, *parts):
    text = ":".join(str(part) for part in (seed,) + parts)
    return int.from_bytes(hashlib.sha256(text.encode()).digest()[:8], "big")


# ----------------------------------------------------------------------------
# Candidates and the draw
# ----------------------------------------------------------------------------
def candidates(root, taken):
    """Lines with at least one fault whose text occurs once in its file, so
    that a row still finds its line after edits above it."""
    pool = {"control": [], "data": []}
    for path in sorted((root / RTL_DIR).glob("aks_acl_*.sv")):
        if path.name in EXCLUDED:
            continue
        lines = path.read_text().splitlines()
        hidden = hidden_lines(lines)
        stripped = [code_of(text).strip() for text in lines]
        relative = path.relative_to(root).as_posix()
        for number, text in enumerate(lines, start=1):
            code = code_of(text)
            if number in hidden or not code.strip() or (relative, number) in taken:
                continue
            if DECLARATION.match(code) or RESET_OR_REPORT.search(code):
                continue
            if CONSTANT_LOAD.match(code) or LABELED_BLOCK.search(code):
                continue
            if stripped.count(code.strip()) != 1 or not faults(code):
                continue
            pool[kind_of(code)].append(f"{relative}:{number}")
    return pool


def shuf(lines, count, seed):
    """shuf with a random source made from the seed alone."""
    with tempfile.NamedTemporaryFile(prefix="aks_acl_mutants_") as source:
        source.write(hashlib.shake_256(f"aks_acl_mutants:{seed}".encode()).digest(1 << 20))
        source.flush()
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source.name}"],
            input="\n".join(lines) + "\n",
            capture_output=True,
            text=True,
            check=True)
    return [line for line in result.stdout.splitlines() if line]


def read_table(path):
    if not path.is_file():
        return []
    with path.open(newline="") as handle:
        reader = csv.DictReader(handle)
        if reader.fieldnames != COLUMNS:
            raise SystemExit(f"draw.py: {path} does not have the columns {','.join(COLUMNS)}")
        return list(reader)


def main():
    parser = argparse.ArgumentParser(description="Draw Aksu-ACL mutant lines and faults.")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--root", type=Path, default=Path(__file__).resolve().parents[3])
    parser.add_argument("--table", type=Path)
    args = parser.parse_args()

    if args.count <= 0 or args.count % 2:
        raise SystemExit("draw.py: --count must be even, half control and half data")
    root = args.root.resolve()
    table = args.table or root / "dv" / "acl" / "mutants" / "mutants.csv"
    rows = read_table(table)
    taken = {(row["file"], int(row["line"])) for row in rows}

    pool = candidates(root, taken)
    half = args.count // 2
    for kind, spots in pool.items():
        if len(spots) < half:
            raise SystemExit(f"draw.py: only {len(spots)} {kind} lines to draw {half} from")

    next_id = 1 + max((int(row["id"][len(ID_PREFIX):]) for row in rows), default=0)
    added = []
    for kind in ("control", "data"):
        for spot in shuf(pool[kind], half, f"{args.seed}:{kind}"):
            relative, number = spot.rsplit(":", 1)
            code = code_of((root / relative).read_text().splitlines()[int(number) - 1])
            options = faults(code)
            _, new = options[pick(args.seed, relative, number) % len(options)]
            added.append({
                "id": f"{ID_PREFIX}{next_id:02d}",
                "file": relative,
                "line": number,
                "old": code.strip(),
                "new": new.strip(),
                "unit": Path(relative).stem,
                "test": "",
                "class": kind,
            })
            next_id += 1

    with table.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows + added)
    with (table.parent / "draws.txt").open("a") as handle:
        handle.write(f"seed {args.seed} count {args.count} first {added[0]['id']}\n")

    print(f"draw.py: added {len(added)} rows to {table} with seed {args.seed}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
