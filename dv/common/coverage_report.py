#!/usr/bin/env python3
# ============================================================================
# coverage_report.py
# Line, branch and cover-point report from merged coverage
# ============================================================================
import argparse
import fnmatch
import pathlib
import re
import sys
from collections import defaultdict

HEADER = "# SystemC::Coverage-3"
POINT_RE = re.compile(r"^C '(.*)' (\d+)$")
COVER_RE = re.compile(r"\b(\w+_c)\s*:\s*cover\s+property\b")
CONDITIONAL_RE = re.compile(r"^\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)")
FUNCTION_RE = re.compile(r"^\s*function\b.*?\b(\w+)\s*\(")
ENDFUNCTION_RE = re.compile(r"^\s*endfunction\b")
DECISION_KINDS = ("if", "elsif", "else", "case")


class ReportError(Exception):
    pass


# ----------------------------------------------------------------------------
# Coverage database
# ----------------------------------------------------------------------------
def parse_line_set(text, where):
    lines = set()
    if not text:
        return lines
    for part in text.split(","):
        bounds = part.split("-")
        if len(bounds) > 2 or not all(b.isdigit() for b in bounds):
            raise ReportError(f"{where}: cannot read line list '{text}'")
        first, last = int(bounds[0]), int(bounds[-1])
        lines.update(range(first, last + 1))
    return lines


def read_database(path):
    points = []
    try:
        text = pathlib.Path(path).read_text(encoding="utf-8", errors="strict")
    except (OSError, UnicodeDecodeError) as error:
        raise ReportError(f"cannot read {path}: {error}") from error
    rows = text.splitlines()
    if not rows or rows[0] != HEADER:
        raise ReportError(f"{path}: first line is not '{HEADER}'")
    for number, row in enumerate(rows[1:], start=2):
        match = POINT_RE.match(row)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{row[:80]}'")
        fields = match.group(1).split("\x01")
        if fields[0] != "":
            raise ReportError(f"{path}:{number}: point does not start with a key")
        keys = {}
        for field in fields[1:]:
            if "\x02" not in field:
                raise ReportError(f"{path}:{number}: key without value '{field}'")
            key, value = field.split("\x02", 1)
            keys[key] = value
        for key in ("f", "l", "t"):
            if key not in keys:
                raise ReportError(f"{path}:{number}: point has no '{key}' key")
        if not keys["l"].isdigit():
            raise ReportError(f"{path}:{number}: line '{keys['l']}' is not a number")
        keys["where"] = f"{path}:{number}"
        keys["count"] = int(match.group(2))
        points.append(keys)
    return points


# ----------------------------------------------------------------------------
# Waivers
# ----------------------------------------------------------------------------
class Waiver:
    def __init__(self, number, pattern, kind, argument, reason):
        self.number = number
        self.pattern = pattern
        self.kind = kind
        self.argument = argument
        self.reason = reason
        self.used = 0

    def describe(self):
        return f"{self.pattern} {self.kind} {self.argument}"


def read_waivers(path):
    waivers = []
    try:
        rows = pathlib.Path(path).read_text(encoding="utf-8").splitlines()
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error}") from error
    for number, row in enumerate(rows, start=1):
        if not row.strip() or row.lstrip().startswith("#"):
            continue
        parts = [part.strip() for part in row.split("|")]
        if len(parts) != 3:
            raise ReportError(f"{path}:{number}: expected 'files | kind argument | reason'")
        pattern, selector, reason = parts
        kind, _, argument = selector.partition(" ")
        argument = argument.strip()
        if kind not in ("region", "function", "text"):
            raise ReportError(f"{path}:{number}: unknown waiver kind '{kind}'")
        if not argument:
            raise ReportError(f"{path}:{number}: waiver has no argument")
        if len(reason.split()) < 4:
            raise ReportError(f"{path}:{number}: waiver has no written reason")
        waivers.append(Waiver(number, pattern, kind, argument, reason))
    return waivers


def region_lines(source, macro):
    """Lines inside `ifndef MACRO ... `else/`endif, and inside `ifdef MACRO's `else."""
    inside = set()
    stack = []
    for number, text in enumerate(source, start=1):
        match = CONDITIONAL_RE.match(text)
        if match:
            directive, name = match.groups()
            if directive in ("ifdef", "ifndef"):
                stack.append([directive, name, directive == "ifndef" and name == macro])
                if directive == "ifdef" and name == macro:
                    stack[-1][2] = False
            elif directive in ("elsif", "else") and stack:
                top = stack[-1]
                top[2] = top[1] == macro and top[0] == "ifdef" and directive == "else"
            elif directive == "endif" and stack:
                stack.pop()
            continue
        if any(entry[2] for entry in stack):
            inside.add(number)
    return inside


def function_lines(source, name):
    inside = set()
    active = False
    for number, text in enumerate(source, start=1):
        match = FUNCTION_RE.match(text)
        if match and match.group(1) == name:
            active = True
        if active:
            inside.add(number)
            if ENDFUNCTION_RE.match(text):
                active = False
    return inside


def waived_lines(waiver, name, source):
    if not fnmatch.fnmatch(name, waiver.pattern):
        return set()
    if waiver.kind == "region":
        return region_lines(source, waiver.argument)
    if waiver.kind == "function":
        return function_lines(source, waiver.argument)
    return {n for n, text in enumerate(source, start=1) if text.strip() == waiver.argument}


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Coverage report per RTL file")
    parser.add_argument("--data", required=True, help="merged coverage database")
    parser.add_argument("--rtl", required=True, nargs="+", help="RTL folders")
    parser.add_argument("--files", required=True, nargs="+", help="RTL file lists of the builds")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--cover", required=True, nargs="+", help="sources of the cover points")
    parser.add_argument("--limit", type=float, default=90.0)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    failures = []
    out = []
    try:
        points = read_database(args.data)
        waivers = read_waivers(args.waivers)
        folders = [pathlib.Path(folder).resolve() for folder in args.rtl]

        # RTL files that the builds compile, packages and headers included
        expected = set()
        for listing in args.files:
            for row in pathlib.Path(listing).read_text(encoding="utf-8").splitlines():
                name = row.strip().split("/")[-1]
                if name.endswith(".sv"):
                    expected.add(name)
        if not expected:
            raise ReportError("the RTL file lists name no file")

        sources = {}
        for name in sorted(expected):
            found = [folder / name for folder in folders if (folder / name).is_file()]
            if len(found) != 1:
                raise ReportError(f"{name} is in {len(found)} of the RTL folders")
            path = found[0]
            try:
                sources[name] = path.read_text(encoding="utf-8").splitlines()
            except OSError as error:
                raise ReportError(f"cannot read {path}: {error}") from error

        # Lines and decisions of every RTL file, joined over instances and builds
        line_hits = defaultdict(lambda: defaultdict(int))
        branch_hits = defaultdict(lambda: defaultdict(int))
        user_hits = defaultdict(int)
        cover_files = {pathlib.Path(cover).resolve() for cover in args.cover}
        for point in points:
            name = point["f"].split("/")[-1]
            kind = point["t"]
            if kind == "user":
                if pathlib.Path(point["f"]).resolve() in cover_files:
                    user_hits[point.get("o", "")] += point["count"]
                continue
            if kind not in ("line", "branch"):
                continue
            if pathlib.Path(point["f"]).resolve().parent not in folders:
                continue
            if name not in sources:
                raise ReportError(f"{point['where']}: {name} is not in the RTL file lists")
            line = int(point["l"])
            if line > len(sources[name]):
                raise ReportError(f"{point['where']}: {name} has no line {line}")
            covered = parse_line_set(point.get("S", ""), point["where"]) or {line}
            for number in covered:
                line_hits[name][number] += point["count"]
            if kind == "branch" or point.get("o") in DECISION_KINDS:
                key = (line, point.get("n", ""), point.get("o", ""))
                branch_hits[name][key] += point["count"]

        # Waivers
        waived = {}
        for name, source in sources.items():
            lines = set()
            for waiver in waivers:
                matched = waived_lines(waiver, name, source)
                hits = matched & (set(line_hits[name]) | {key[0] for key in branch_hits[name]})
                waiver.used += len(hits)
                lines |= matched
            waived[name] = lines
        for waiver in waivers:
            if waiver.used == 0:
                failures.append(f"waiver on line {waiver.number} ({waiver.describe()}) matches no point")

        # Per file
        out.append(f"{'File':<26}{'Lines':>16}{'%':>8}{'Branches':>16}{'%':>8}{'Waived':>8}")
        total = [0, 0, 0, 0, 0]
        missed = []
        for name in sorted(sources):
            lines = {n: c for n, c in line_hits[name].items() if n not in waived[name]}
            branches = {k: c for k, c in branch_hits[name].items() if k[0] not in waived[name]}
            waived_count = (len(line_hits[name]) - len(lines)) + (len(branch_hits[name]) - len(branches))
            if not line_hits[name] and not branch_hits[name]:
                if any(re.match(r"^\s*always", text) for text in sources[name]):
                    failures.append(f"{name}: procedural code but no coverage points")
                out.append(f"{name:<26}{'no procedural code':>56}")
                continue
            line_hit = sum(1 for count in lines.values() if count)
            branch_hit = sum(1 for count in branches.values() if count)
            out.append(
                f"{name:<26}{line_hit:>7} of {len(lines):<5}{percent(line_hit, len(lines)):>8.1f}"
                f"{branch_hit:>7} of {len(branches):<5}{percent(branch_hit, len(branches)):>8.1f}"
                f"{waived_count:>8}")
            total[0] += line_hit
            total[1] += len(lines)
            total[2] += branch_hit
            total[3] += len(branches)
            total[4] += waived_count
            missed += [f"{name}:{n} line" for n, c in sorted(lines.items()) if not c]
            missed += [f"{name}:{k[0]} {k[2]}" for k, c in sorted(branches.items()) if not c]
        line_percent = percent(total[0], total[1])
        branch_percent = percent(total[2], total[3])
        out.append(
            f"{'Total':<26}{total[0]:>7} of {total[1]:<5}{line_percent:>8.1f}"
            f"{total[2]:>7} of {total[3]:<5}{branch_percent:>8.1f}{total[4]:>8}")
        if total[1] == 0 or total[3] == 0:
            failures.append("the database holds no RTL line or branch")
        if line_percent < args.limit:
            failures.append(f"line coverage {line_percent:.1f}% is under {args.limit:.0f}%")
        if branch_percent < args.limit:
            failures.append(f"branch coverage {branch_percent:.1f}% is under {args.limit:.0f}%")

        # Cover points of the test plan
        names = []
        for cover in args.cover:
            names += COVER_RE.findall(pathlib.Path(cover).read_text(encoding="utf-8"))
        if not names:
            raise ReportError("no cover point found in the cover sources")
        out.append("")
        out.append(f"{'Cover point':<34}{'Hits':>10}")
        for name in names:
            if name not in user_hits:
                out.append(f"{name:<34}{'missing':>10}")
                failures.append(f"cover point {name} is not in the database")
            else:
                out.append(f"{name:<34}{user_hits[name]:>10}")
                if user_hits[name] == 0:
                    failures.append(f"cover point {name} was never hit")

        out.append("")
        out.append(f"Missed ({len(missed)}):")
        out += [f"  {item}" for item in missed]
    except (ReportError, OSError) as error:
        failures.append(str(error))

    out.append("")
    out += [f"FAIL {failure}" for failure in failures]
    out.append("coverage " + ("FAILED" if failures else "PASSED"))
    pathlib.Path(args.out).write_text("\n".join(out) + "\n", encoding="utf-8")
    summary = [row for row in out if not row.startswith("  ")]
    print("\n".join(summary))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
