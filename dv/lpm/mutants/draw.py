#!/usr/bin/env python3
# ============================================================================
# draw.py
# Draws RTL lines and faults for the mutant table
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

# Packages, the core and the build tops hold no unit logic
EXCLUDED = {"aks_lpm.sv", "aks_lpm_single.sv", "aks_lpm_vrf.sv"}

# Units are drawn from the files that the shipped builds compile
FILE_LISTS = ("rtl/lpm/aks_lpm_single.f", "rtl/lpm/aks_lpm_vrf.f")
ROOT_PREFIX = "${AKS_ROOT}/"

# ----------------------------------------------------------------------------
# Candidate lines
# ----------------------------------------------------------------------------
SKIP_START = re.compile(
    r"^\s*(//|`|import\b|module\b|endmodule\b|input\b|output\b|inout\b|parameter\b|"
    r"localparam\b|logic\b|bit\b|int\b|typedef\b|genvar\b|for\b|\.|\)|\(|"
    r"assert\b|assume\b|cover\b|\$)")
# Reset values and default assignments of a constant alone
CONSTANT_ONLY = re.compile(r"^\s*(?:assign\s+)?[\w.\[\]+:\-]+\s*(<=|=)\s*('0|'1|\d*'[bdh][0-9a-fA-F_]+|\d+)\s*;$")
ASSERTION = re.compile(r"`AKS_ASSERT|\b(assert|assume|cover)\b")
GENERATE_BRANCH = re.compile(r"begin\s*:\s*g_\w+")
SKIP_ANYWHERE = re.compile(r"rst_n|\$display|\$error|\$fatal|\$info|\$warning")

# Assignment targets and conditions that steer the logic rather than carry data
CONTROL_NAME = re.compile(
    r"valid|ready|state|ptr|count|credit|level|full|empty|busy|enable|_en\b|_we\b|"
    r"_re\b|\bwe\b|\bre\b|req|grant|take|push|pop|done|last|hazard|stall|flush|"
    r"select|_sel|head|tail|pending|issue|alloc|free|retire|epoch|seq|err|status|irq|"
    r"start|stop|hold|lock|phase|mode|fire|hit|move|load|advance|_ok\b", re.IGNORECASE)
LOGIC_OPERATOR = re.compile(r"&&|\|\||!(?!=)")
CONDITION = re.compile(r"^\s*(end\s+else\s+if|else\s+if|if|case|unique\s+case|priority\s+case)\b")
ASSIGN_TARGET = re.compile(r"^\s*(?:assign\s+)?([A-Za-z_][\w.]*)[^=<>!]*?(<=|=)(?!=)")


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def macro_lines(lines):
    """Line numbers inside macro-only regions."""
    hidden = set()
    depth = 0
    in_ifdef = False
    for number, text in enumerate(lines, start=1):
        code = strip_comment(text)
        if in_ifdef:
            hidden.add(number)
            if re.search(r"`(else|endif)\b", code):
                in_ifdef = False
            continue
        if re.search(r"`ifdef\s+AKS_ASAP7_MACROS", code):
            in_ifdef = True
            hidden.add(number)
            continue
        if depth == 0 and re.search(r"begin\s*:\s*g_macro\b", code):
            depth = 1
            hidden.add(number)
            continue
        if depth > 0:
            hidden.add(number)
            depth += len(re.findall(r"\bbegin\b", code))
            depth -= len(re.findall(r"\bend\b", code))
            if depth <= 0:
                depth = 0
    return hidden


def function_lines(lines):
    """Line numbers inside constant functions."""
    hidden = set()
    inside = False
    for number, text in enumerate(lines, start=1):
        code = strip_comment(text)
        if re.match(r"^\s*function\b", code):
            inside = True
        if inside:
            hidden.add(number)
        if re.match(r"^\s*endfunction\b", code):
            inside = False
    return hidden


def assertion_lines(lines):
    """Line numbers of assertions, with the lines that continue them."""
    hidden = set()
    depth = 0
    for number, text in enumerate(lines, start=1):
        code = strip_comment(text)
        if depth == 0 and not ASSERTION.search(code):
            continue
        hidden.add(number)
        depth += code.count("(") - code.count(")")
        depth = max(depth, 0)
    return hidden


def classify(code):
    if CONDITION.match(code) or LOGIC_OPERATOR.search(code):
        return "control"
    match = ASSIGN_TARGET.match(code)
    if match and CONTROL_NAME.search(match.group(1)):
        return "control"
    return "data"


# ----------------------------------------------------------------------------
# Fault operators, in a fixed order
# ----------------------------------------------------------------------------
def statement_assignment_end(code):
    match = re.match(r"^\s*(?:assign\s+)?[\w.\[\]:+\-' ]+?\s*(<=|=)(?!=)", code)
    return match.end() if match else 0


def comparison_sites(code, operator):
    first = statement_assignment_end(code)
    sites = []
    for match in re.finditer(re.escape(operator), code):
        start = match.start()
        before = code[start - 1] if start > 0 else " "
        after = code[match.end()] if match.end() < len(code) else " "
        if operator in ("<", ">"):
            if before in "<>-=!" or after in "<>=":
                continue
        if operator in ("<=", ">="):
            if before in "<>" or after in "<>=":
                continue
            if operator == "<=" and match.end() == first:
                continue
        sites.append((start, match.end()))
    return sites


def plain_sites(code, pattern):
    return [(m.start(), m.end()) for m in re.finditer(pattern, code)]


def negate_condition_sites(code):
    match = re.match(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\(", code)
    if not match:
        return []
    start = match.end() - 1
    depth = 0
    for index in range(start, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return [(start, index + 1)]
    return []


OPERATORS = [
    ("eq_to_ne", lambda c: plain_sites(c, r"(?<![=!<>])==(?!=)"), lambda s: "!="),
    ("ne_to_eq", lambda c: plain_sites(c, r"!=(?!=)"), lambda s: "=="),
    ("and_to_or", lambda c: plain_sites(c, r"&&"), lambda s: "||"),
    ("or_to_and", lambda c: plain_sites(c, r"\|\|"), lambda s: "&&"),
    ("lt_to_le", lambda c: comparison_sites(c, "<"), lambda s: "<="),
    ("gt_to_ge", lambda c: comparison_sites(c, ">"), lambda s: ">="),
    ("le_to_lt", lambda c: comparison_sites(c, "<="), lambda s: "<"),
    ("ge_to_gt", lambda c: comparison_sites(c, ">="), lambda s: ">"),
    ("plus_to_minus", lambda c: plain_sites(c, r"(?<=\s)\+(?=\s)"), lambda s: "-"),
    ("minus_to_plus", lambda c: plain_sites(c, r"(?<=\s)-(?=\s)"), lambda s: "+"),
    ("bitand_to_bitor", lambda c: plain_sites(c, r"(?<=\s)&(?=\s)"), lambda s: "|"),
    ("bitor_to_bitand", lambda c: plain_sites(c, r"(?<=\s)\|(?=\s)"), lambda s: "&"),
    ("xor_to_or", lambda c: plain_sites(c, r"(?<=\s)\^(?=\s)"), lambda s: "|"),
    ("drop_not", lambda c: plain_sites(c, r"!(?!=)"), lambda s: ""),
    ("one_to_zero", lambda c: plain_sites(c, r"1'b1"), lambda s: "1'b0"),
    ("zero_to_one", lambda c: plain_sites(c, r"1'b0"), lambda s: "1'b1"),
    ("fill_zero_to_one", lambda c: plain_sites(c, r"(?<![\w'])'0\b"), lambda s: "'1"),
    ("fill_one_to_zero", lambda c: plain_sites(c, r"(?<![\w'])'1\b"), lambda s: "'0"),
    ("negate_condition", negate_condition_sites, lambda s: "(!" + s + ")"),
]


def faults(code):
    found = []
    for name, sites, replace in OPERATORS:
        for start, end in sites(code):
            new = code[:start] + replace(code[start:end]) + code[end:]
            if new != code:
                found.append((name, new))
    return found


def digest(seed, *parts):
    text = ":".join([str(seed)] + [str(part) for part in parts])
    return int.from_bytes(hashlib.sha256(text.encode()).digest()[:8], "big")


# ----------------------------------------------------------------------------
# Drawing
# ----------------------------------------------------------------------------
def unit_files(root):
    """RTL sources of the shipped builds, as their file lists name them"""
    names = set()
    for listing in FILE_LISTS:
        for row in (root / listing).read_text().splitlines():
            row = row.strip()
            if row.startswith(ROOT_PREFIX) and row.endswith(".sv"):
                names.add(row[len(ROOT_PREFIX):])
    return sorted(root / name for name in names)


def candidates(root, taken):
    found = {"control": [], "data": []}
    units = [path for path in unit_files(root)
             if path.name not in EXCLUDED and not path.name.endswith("_pkg.sv")]
    for path in units:
        lines = path.read_text().splitlines()
        hidden = macro_lines(lines) | function_lines(lines) | assertion_lines(lines)
        relative = path.relative_to(root).as_posix()
        for number, text in enumerate(lines, start=1):
            code = strip_comment(text)
            if number in hidden or not code.strip():
                continue
            if SKIP_START.match(code) or SKIP_ANYWHERE.search(code):
                continue
            if CONSTANT_ONLY.match(code) or GENERATE_BRANCH.search(code):
                continue
            if (relative, number) in taken or not faults(code):
                continue
            found[classify(code)].append(f"{relative}:{number}")
    return found


def random_source(seed, size=1 << 20):
    stream = bytearray()
    block = 0
    while len(stream) < size:
        stream += hashlib.sha256(f"{seed}:{block}".encode()).digest()
        block += 1
    handle = tempfile.NamedTemporaryFile(prefix="aks_mutants_", delete=False)
    handle.write(bytes(stream))
    handle.close()
    return Path(handle.name)


def shuf(lines, count, source):
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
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
    parser = argparse.ArgumentParser(description="Draw mutant lines and faults.")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--root", type=Path, default=Path(__file__).resolve().parents[3])
    parser.add_argument("--table", type=Path)
    args = parser.parse_args()

    if args.count % 2:
        raise SystemExit("draw.py: --count must be even, half control and half data")
    root = args.root.resolve()
    table = args.table or root / "dv" / "lpm" / "mutants" / "mutants.csv"
    rows = read_table(table)
    taken = {(row["file"], int(row["line"])) for row in rows}

    pool = candidates(root, taken)
    half = args.count // 2
    for kind, lines in pool.items():
        if len(lines) < half:
            raise SystemExit(f"draw.py: only {len(lines)} {kind} lines to draw {half} from")

    source = random_source(args.seed)
    try:
        drawn = [(kind, spot) for kind in ("control", "data") for spot in shuf(pool[kind], half, source)]
    finally:
        source.unlink()

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    added = []
    for kind, spot in drawn:
        relative, number = spot.rsplit(":", 1)
        text = (root / relative).read_text().splitlines()[int(number) - 1]
        code = strip_comment(text)
        options = faults(code)
        _, new = options[digest(args.seed, relative, number) % len(options)]
        added.append({
            "id": f"M{next_id:02d}",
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
        handle.write(f"seed {args.seed} count {args.count} first M{int(added[0]['id'][1:]):02d}\n")

    print(f"draw.py: added {len(added)} rows to {table} with seed {args.seed}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
