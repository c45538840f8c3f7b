#!/usr/bin/env python3
# ============================================================================
# mutants_draw.py
# Draws RTL lines and faults for a block's mutant table
# ============================================================================

import argparse
import csv
import fnmatch
import hashlib
import re
import subprocess
import sys
import tempfile
import tomllib
from pathlib import Path

COLUMNS = ["id", "file", "line", "old", "new", "unit", "test", "class"]
ROOT_PREFIX = "${AKS_ROOT}/"
SETTINGS_NAME = "draw.toml"
SOURCE_SIZE = 1 << 20

USAGE = """\
A block's settings are read from dv/BLOCK/mutants/draw.toml:

  prefix   = "E"                          row names, E01 upward
  sources  = ["rtl/ecmp/aks_ecmp.f"]      file lists (.f) or globs
  excluded = ["*_pkg.sv", "aks_ecmp.sv"]  file names never drawn
  control  = ["member", "bucket"]         extra control-name patterns
  skip_checkers = false                   also draw assertion-only code
                                          (default true)

A block without the file gets one with these defaults at its first draw:
the first letter of the block, every file list in rtl/BLOCK, the packages
and the tops that the file lists are named after, and no extra control
names. The first draw of a new block is then one command:

  dv/common/mutants_draw.py ecmp --seed N
"""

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

# Conditions, logic operators and assignments to these names steer the logic.
# A block adds its own names in its settings.
CONDITION = re.compile(r"^\s*(end\s+else\s+if|else\s+if|if|case|unique\s+case|priority\s+case)\b")
LOGIC_OPERATOR = re.compile(r"&&|\|\||!(?!=)")
TARGET = re.compile(r"^\s*(?:assign\s+)?([A-Za-z_][\w.]*)[^=<>!]*?(<=|=)(?!=)")
CONTROL_NAMES = [
    "valid", "ready", "state", "ptr", "count", "credit", "level", "full", "empty", "busy",
    "enable", r"_en\b", r"_we\b", r"_re\b", r"\bwe\b", r"\bre\b", "req", "grant", "take", "push",
    "pop", "done", "last", "hazard", "stall", "hold", "select", "_sel", "head", "tail", "pending",
    "issue", "free", "seq", "err", "status", "irq", "start", "fire", "hit", "load", "advance",
    r"_ok\b"
]


def code_of(text):
    return text.split("//", 1)[0].rstrip()


def hidden_lines(lines, skip_checkers):
    """Lines of assertions and assertion-only code, of the macro-only build
    and of functions."""
    hidden = set()
    depth = 0
    macro = False
    checker = 0
    generate = 0
    function = False
    for number, text in enumerate(lines, start=1):
        code = code_of(text)
        if macro:
            hidden.add(number)
            if re.search(r"`(else|endif)\b", code):
                macro = False
            continue
        # Code under `ifndef AKS_ASSERT_OFF is not synthesized, so a fault in
        # it is no fault of the design
        if checker > 0:
            hidden.add(number)
            checker += len(re.findall(r"`ifn?def\b", code)) - len(re.findall(r"`endif\b", code))
            continue
        if skip_checkers and re.search(r"`ifndef\s+AKS_ASSERT_OFF", code):
            checker = 1
            hidden.add(number)
            continue
        if re.search(r"`ifdef\s+AKS_ASAP7_MACROS", code):
            macro = True
            hidden.add(number)
            continue
        if generate == 0 and re.search(r"begin\s*:\s*g_macro\b", code):
            generate = 1
            hidden.add(number)
            continue
        if generate > 0:
            hidden.add(number)
            generate += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            generate = max(generate, 0)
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


def kind_of(code, control_name):
    if CONDITION.match(code) or LOGIC_OPERATOR.search(code):
        return "control"
    target = TARGET.match(code)
    if target and control_name.search(target.group(1)):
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
    ("eq_to_ne",         lambda c: pattern_sites(c, r"(?<![=!<>])==(?!=)"), lambda s: "!="),
    ("ne_to_eq",         lambda c: pattern_sites(c, r"!=(?!=)"),            lambda s: "=="),
    ("and_to_or",        lambda c: pattern_sites(c, r"&&"),                 lambda s: "||"),
    ("or_to_and",        lambda c: pattern_sites(c, r"\|\|"),               lambda s: "&&"),
    ("lt_to_le",         lambda c: relation_sites(c, "<"),                  lambda s: "<="),
    ("gt_to_ge",         lambda c: relation_sites(c, ">"),                  lambda s: ">="),
    ("le_to_lt",         lambda c: relation_sites(c, "<="),                 lambda s: "<"),
    ("ge_to_gt",         lambda c: relation_sites(c, ">="),                 lambda s: ">"),
    ("plus_to_minus",    lambda c: pattern_sites(c, r"(?<=\s)\+(?=\s)"),    lambda s: "-"),
    ("minus_to_plus",    lambda c: pattern_sites(c, r"(?<=\s)-(?=\s)"),     lambda s: "+"),
    ("bitand_to_bitor",  lambda c: pattern_sites(c, r"(?<=\s)&(?=\s)"),     lambda s: "|"),
    ("bitor_to_bitand",  lambda c: pattern_sites(c, r"(?<=\s)\|(?=\s)"),    lambda s: "&"),
    ("xor_to_or",        lambda c: pattern_sites(c, r"(?<=\s)\^(?=\s)"),    lambda s: "|"),
    ("drop_not",         lambda c: pattern_sites(c, r"!(?!=)"),             lambda s: ""),
    ("one_to_zero",      lambda c: pattern_sites(c, r"1'b1"),               lambda s: "1'b0"),
    ("zero_to_one",      lambda c: pattern_sites(c, r"1'b0"),               lambda s: "1'b1"),
    ("fill_zero_to_one", lambda c: pattern_sites(c, r"(?<![\w'])'0\b"),     lambda s: "'1"),
    ("fill_one_to_zero", lambda c: pattern_sites(c, r"(?<![\w'])'1\b"),     lambda s: "'0"),
    ("negate_condition", condition_sites,                                   lambda s: "(!" + s + ")"),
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
# Settings
# ----------------------------------------------------------------------------
def default_settings(root, block):
    lists = sorted((root / "rtl" / block).glob("*.f"))
    return {
        "prefix": block[0].upper(),
        "sources": [path.relative_to(root).as_posix() for path in lists],
        "excluded": ["*_pkg.sv"] + [path.stem + ".sv" for path in lists],
        "control": [],
    }


def settings_text(block, settings):
    def strings(values):
        return "[" + ", ".join(f'"{value}"' for value in values) + "]"

    return "\n".join([
        "# " + "=" * 76,
        f"# {SETTINGS_NAME}",
        f"# Mutant draw settings of {block}",
        "# " + "=" * 76,
        "",
        f'prefix   = "{settings["prefix"]}"',
        f"sources  = {strings(settings['sources'])}",
        f"excluded = {strings(settings['excluded'])}",
        f"control  = {strings(settings['control'])}",
        "",
    ])


def read_settings(path):
    with path.open("rb") as handle:
        settings = tomllib.load(handle)
    missing = {"prefix", "sources", "excluded", "control"} - settings.keys()
    if missing:
        raise SystemExit(f"mutants_draw.py: {path} has no {', '.join(sorted(missing))}")
    return settings


# ----------------------------------------------------------------------------
# Candidates and the draw
# ----------------------------------------------------------------------------
def unit_files(root, settings):
    """RTL sources named by the settings, file lists read as the tools read them."""
    found = set()
    for pattern in settings["sources"]:
        matches = sorted(root.glob(pattern))
        if not matches:
            raise SystemExit(f"mutants_draw.py: no file matches {pattern} under {root}")
        for path in matches:
            if path.suffix != ".f":
                found.add(path)
                continue
            for row in path.read_text().splitlines():
                row = row.strip()
                if row.startswith(ROOT_PREFIX) and row.endswith(".sv"):
                    found.add(root / row[len(ROOT_PREFIX):])
    return sorted(path for path in found
                  if not any(fnmatch.fnmatch(path.name, name) for name in settings["excluded"]))


def candidates(root, settings, taken):
    """Lines with at least one fault whose text occurs once in its file, so
    that a row still finds its line after edits above it."""
    control_name = re.compile("|".join(CONTROL_NAMES + settings["control"]), re.IGNORECASE)
    pool = {"control": [], "data": []}
    for path in unit_files(root, settings):
        lines = path.read_text().splitlines()
        hidden = hidden_lines(lines, settings.get("skip_checkers", True))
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
            pool[kind_of(code, control_name)].append(f"{relative}:{number}")
    return pool


def shuf(lines, count, label):
    """shuf with a random source made from the label alone."""
    with tempfile.NamedTemporaryFile(prefix="aks_mutants_") as source:
        source.write(hashlib.shake_256(label.encode()).digest(SOURCE_SIZE))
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
            raise SystemExit(f"mutants_draw.py: {path} does not have the columns {','.join(COLUMNS)}")
        return list(reader)


def main():
    repository = Path(__file__).resolve().parents[2]
    parser = argparse.ArgumentParser(
        description="Draw mutant lines and faults into a block's table.",
        epilog=USAGE,
        formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("block", help="block name, as in rtl/BLOCK and dv/BLOCK")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, default=30, help="rows to add, half of each class")
    parser.add_argument("--class", dest="kind", choices=["control", "data"],
                        help="draw every row from this class, to replace rows of it that left")
    parser.add_argument("--root", type=Path, default=repository,
                        help="tree whose RTL is drawn from (default: this repository)")
    parser.add_argument("--table", type=Path,
                        help="table to add to (default: dv/BLOCK/mutants/mutants.csv)")
    args = parser.parse_args()

    if args.count <= 0 or (args.kind is None and args.count % 2):
        raise SystemExit("mutants_draw.py: --count must be even, half control and half data, "
                         "unless --class is given")
    root = args.root.resolve()
    folder = repository / "dv" / args.block / "mutants"
    settings_path = folder / SETTINGS_NAME
    new_settings = not settings_path.is_file()
    if new_settings:
        settings = default_settings(root, args.block)
        if not settings["sources"]:
            raise SystemExit(f"mutants_draw.py: no {settings_path} and no file list in rtl/{args.block}")
    else:
        settings = read_settings(settings_path)

    table = args.table or folder / "mutants.csv"
    rows = read_table(table)
    taken = {(row["file"], int(row["line"])) for row in rows}

    pool = candidates(root, settings, taken)
    if args.kind:
        wanted = {args.kind: args.count}
    else:
        wanted = {"control": args.count // 2, "data": args.count // 2}
    for kind, count in wanted.items():
        if len(pool[kind]) < count:
            raise SystemExit(f"mutants_draw.py: only {len(pool[kind])} {kind} lines to draw {count} from")

    prefix = settings["prefix"]
    next_id = 1 + max((int(row["id"][len(prefix):]) for row in rows), default=0)
    added = []
    for kind, count in wanted.items():
        for spot in shuf(pool[kind], count, f"aks_{args.block}_mutants:{args.seed}:{kind}"):
            relative, number = spot.rsplit(":", 1)
            code = code_of((root / relative).read_text().splitlines()[int(number) - 1])
            options = faults(code)
            _, new = options[pick(args.seed, relative, number) % len(options)]
            added.append({
                "id": f"{prefix}{next_id:02d}",
                "file": relative,
                "line": number,
                "old": code.strip(),
                "new": new.strip(),
                "unit": Path(relative).stem,
                "test": "",
                "class": kind,
            })
            next_id += 1

    # The defaults are written beside the table, so that the draw can be repeated
    if new_settings:
        folder.mkdir(parents=True, exist_ok=True)
        settings_path.write_text(settings_text(args.block, settings))
        print(f"mutants_draw.py: wrote the default settings to {settings_path}")
    table.parent.mkdir(parents=True, exist_ok=True)
    with table.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows + added)
    with (table.parent / "draws.txt").open("a") as handle:
        kind = f" class {args.kind}" if args.kind else ""
        handle.write(f"seed {args.seed} count {args.count}{kind} first {added[0]['id']}\n")

    print(f"mutants_draw.py: added {len(added)} rows to {table} with seed {args.seed}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
