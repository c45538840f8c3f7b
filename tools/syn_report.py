#!/usr/bin/env python3
# ============================================================================
# syn_report.py
# Summary of gatesyn reports for each build
# ============================================================================

import collections
import json
import re
import sys
from pathlib import Path

PATH_COUNT = 10

RESULT_KEYS = ("cells", "registers", "area", "worst slack")
ENDPOINT_LINE = re.compile(
    r"^Endpoint (?P<end>\S+), slack (?P<slack>-?[0-9.]+), from (?P<start>\S+)$")
MODULE_LINE = re.compile(r"^Module (?P<module>\S+): period")
ESTIMATE_PATH = re.compile(
    r"^Path from (?P<start>\S+) to (?P<end>\S+): starts at -?[0-9.]+, "
    r"arrives at -?[0-9.]+, is needed at -?[0-9.]+, slack (?P<slack>-?[0-9.]+)$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def body(lines):
    return [line for line in lines if line.strip() and not line.startswith("#")]


def read_results(folder):
    values = {}
    for line in body(read_lines(folder / "results.rpt")):
        for key in RESULT_KEYS:
            if line.startswith(key + " "):
                values[key] = line[len(key):].strip()
    missing = [key for key in RESULT_KEYS if key not in values]
    if missing:
        raise ReportError(f"{folder}/results.rpt lacks {', '.join(missing)}")
    return values


def read_endpoints(folder):
    paths = []
    for line in body(read_lines(folder / "endpoints.rpt")):
        match = ENDPOINT_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{folder}/endpoints.rpt: unparsed line: {line}")
        paths.append((float(match["slack"]), match["start"], match["end"]))
    if not paths:
        raise ReportError(f"{folder}/endpoints.rpt holds no path")
    return paths


def read_estimate(folder):
    """Paths of the first module, which is the whole flattened design."""
    paths = []
    top = None
    module = None
    for line in read_lines(folder / "estimate.rpt"):
        match = MODULE_LINE.match(line)
        if match:
            module = match["module"]
            top = top or module
            continue
        if line.startswith("Path from"):
            match = ESTIMATE_PATH.match(line)
            if not match or module is None:
                raise ReportError(f"{folder}/estimate.rpt: unparsed line: {line}")
            if module == top:
                paths.append((float(match["slack"]), match["start"], match["end"]))
    if not paths:
        raise ReportError(f"{folder}/estimate.rpt holds no path of the top module")
    return sorted(paths)


def read_macros(folder):
    counts = collections.Counter()
    for line in body(read_lines(folder / "macros.rpt")):
        fields = line.split()
        if len(fields) != 2:
            raise ReportError(f"{folder}/macros.rpt: unparsed line: {line}")
        counts[fields[1]] += 1
    return counts


def read_record(folder):
    path = folder / "run.json"
    if not path.is_file():
        raise ReportError(f"missing run record {path}")
    record = json.loads(path.read_text())
    if record.get("end") != "pass" or record.get("exit_code") != 0:
        raise ReportError(f"{path}: run ended as {record.get('end')}")
    return record.get("native", "")


def summarize(folder):
    results = read_results(folder)
    endpoints = read_endpoints(folder)
    estimate = read_estimate(folder)
    macros = read_macros(folder)
    note = read_record(folder)

    print(f"== {folder.name}")
    print(f"   setup slack, layout estimate     {estimate[0][0]:.1f} ps")
    print(f"   setup slack, netlist, no buffers {float(results['worst slack']):.1f} ps")
    print(f"   cells                            {results['cells']}")
    print(f"   registers                        {results['registers']}")
    print(f"   area                             {results['area']} um2")
    print(f"   result                           {note}")
    if macros:
        for name, count in sorted(macros.items()):
            print(f"   macro                            {count:4d} x {name}")
    else:
        print("   macro                            none")

    print("   worst paths, layout estimate (slack ps, start, end)")
    for slack, start, end in estimate[:PATH_COUNT]:
        print(f"   {slack:10.1f}  {start}  ->  {end}")
    print("   worst endpoints, netlist with ideal clock and no buffer trees")
    for slack, start, end in endpoints[:PATH_COUNT]:
        print(f"   {slack:10.1f}  {start}  ->  {end}")
    print()


def main(argv):
    if len(argv) < 2:
        print("usage: syn_report.py BUILD_FOLDER..", file=sys.stderr)
        return 2
    failed = False
    for name in argv[1:]:
        try:
            summarize(Path(name))
        except (ReportError, json.JSONDecodeError) as error:
            print(f"syn_report: {error}", file=sys.stderr)
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
