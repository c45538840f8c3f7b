#!/usr/bin/env python3
# ============================================================================
# layout_check.py
# Routing, DRC and slack check of each layout
# ============================================================================

import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")
CLOCK_PERIOD_PS = 3125.0

# Register paths, and the recovery and removal checks of the reset
PATH_GROUPS = ("clk", "asynchronous")

# The clock, and the reset, whose path is false in the SDC
UNTIMED_PORTS = {"clk_i", "rst_ni"}

SUMMARY_KEYS = (
    "design", "cells", "cell_area_um2", "macros", "macro_area_um2",
    "core_area_um2", "core_utilization", "wire_length_um", "unrouted_nets",
    "design_is_routed")

GROUP_LINE = re.compile(r"^(max|min)_delay/(setup|hold) group (?P<group>\S+)$")
ENDPOINT_LINE = re.compile(
    r"^(?P<end>\S+) \(\S+\)\s+(?P<required>-?[0-9.]+)\s+(?P<actual>-?[0-9.]+)\s+"
    r"(?P<slack>-?[0-9.]+)(?: \((?:VIOLATED|MET)\))?$")
HEADER_LINES = (
    re.compile(r"^Required\s+Actual$"),
    re.compile(r"^Endpoint\s+Delay\s+Delay\s+Slack$"),
    re.compile(r"^-+$"))
CLOCK_LINE = re.compile(r"^create_clock .*-period (?P<period>[0-9.]+)")
PORT_DELAY_LINE = re.compile(
    r"^set_(?P<kind>input|output)_delay [0-9.]+ .*-(?P<side>min|max) .*"
    r"\[get_ports \{(?P<port>[^}]+)\}\]$")
PORT_DECLARATION = re.compile(
    r"^\s*(?P<kind>input|output)\s+(?:\[(?P<msb>\d+):(?P<lsb>\d+)\]\s+)?(?P<name>\w+)\s*;")
DRC_LINES = (
    re.compile(r"^violation type: "),
    re.compile(r"^srcs: "),
    re.compile(r"^bbox = "),
    re.compile(r"^congestion information: "),
    re.compile(r"^comment: "))


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


# ----------------------------------------------------------------------------
# Report readers
# ----------------------------------------------------------------------------
def read_worst_slack(path):
    """Worst slack over the path groups of one report_checks -format end."""
    groups = {}
    group = None
    for line in read_lines(path):
        text = line.strip()
        if not text or any(pattern.match(text) for pattern in HEADER_LINES):
            continue
        match = GROUP_LINE.match(text)
        if match:
            group = match["group"]
            continue
        match = ENDPOINT_LINE.match(text)
        if not match or group is None:
            raise ReportError(f"{path}: unparsed line: {text}")
        slack = float(match["slack"])
        groups[group] = min(slack, groups.get(group, slack))
    for name in PATH_GROUPS:
        if name not in groups:
            raise ReportError(f"{path} holds no path of group {name}")
    return min(groups.values()), groups


def read_summary(path):
    values = {}
    for line in read_lines(path):
        fields = line.split()
        if not fields:
            continue
        if len(fields) != 2 or fields[0] not in SUMMARY_KEYS:
            raise ReportError(f"{path}: unparsed line: {line}")
        values[fields[0]] = fields[1]
    missing = [key for key in SUMMARY_KEYS if key not in values]
    if missing:
        raise ReportError(f"{path} lacks {', '.join(missing)}")
    try:
        return {key: (value if key == "design" else float(value))
                for key, value in values.items()}
    except ValueError as error:
        raise ReportError(f"{path}: {error}") from error


def read_drc_count(path):
    count = 0
    for line in read_lines(path):
        text = line.strip()
        if not text:
            continue
        if not any(pattern.match(text) for pattern in DRC_LINES):
            raise ReportError(f"{path}: unparsed line: {text}")
        if text.startswith("violation type: "):
            count += 1
    return count


def read_ports(path):
    """Bit names of the top module's ports in a netlist, by direction."""
    ports = {"input": set(), "output": set()}
    for line in read_lines(path):
        if line.startswith("endmodule"):
            break
        match = PORT_DECLARATION.match(line)
        if not match:
            continue
        if match["msb"] is None:
            ports[match["kind"]].add(match["name"])
            continue
        low, high = sorted((int(match["msb"]), int(match["lsb"])))
        ports[match["kind"]].update(f"{match['name']}[{bit}]" for bit in range(low, high + 1))
    if not ports["input"] or not ports["output"]:
        raise ReportError(f"{path}: no ports found")
    return ports


def read_port_delays(path):
    delays = {}
    for line in read_lines(path):
        match = PORT_DELAY_LINE.match(line.strip())
        if match:
            delays.setdefault((match["kind"], match["port"]), set()).add(match["side"])
    return delays


def missing_port_delays(netlist, sdc):
    delays = read_port_delays(sdc)
    missing = []
    for kind, names in read_ports(netlist).items():
        for name in sorted(names):
            if name.split("[")[0] in UNTIMED_PORTS:
                continue
            if delays.get((kind, name), set()) != {"min", "max"}:
                missing.append(name)
    return missing


def read_clock_period(path):
    periods = []
    for line in read_lines(path):
        match = CLOCK_LINE.match(line.strip())
        if match:
            periods.append(float(match["period"]))
    if len(periods) != 1:
        raise ReportError(f"{path}: expected one clock, found {len(periods)}")
    return periods[0]


# ----------------------------------------------------------------------------
# One layout
# ----------------------------------------------------------------------------
def check(folder):
    top = folder.name
    reports = folder / "reports" / PLATFORM / top / VARIANT
    results = folder / "results" / PLATFORM / top / VARIANT
    failures = []

    summary = read_summary(reports / "6_layout_summary.rpt")
    if summary["design"] != top:
        raise ReportError(f"{reports}/6_layout_summary.rpt is of {summary['design']}")
    period = read_clock_period(results / "6_final.sdc")
    unbounded = missing_port_delays(results / "6_final.v", results / "6_final.sdc")
    route_drc = read_drc_count(reports / "5_route_drc.rpt")
    final_drc = read_drc_count(reports / "6_layout_drc.rpt")
    slacks = {}
    for corner in CORNERS:
        slacks[corner] = (
            read_worst_slack(reports / f"6_layout_setup_{corner}.rpt"),
            read_worst_slack(reports / f"6_layout_hold_{corner}.rpt"))

    print(f"== {top}")
    print(f"   clock period                 {period:.1f} ps")
    print(f"   ports without min and max    {len(unbounded):9d}")
    for corner in CORNERS:
        (setup, setup_groups), (hold, hold_groups) = slacks[corner]
        print(f"   setup slack {corner}               {setup:9.1f} ps"
              f"   ({', '.join(f'{name} {value:.1f}' for name, value in sorted(setup_groups.items()))})")
        print(f"   hold slack {corner}                {hold:9.1f} ps"
              f"   ({', '.join(f'{name} {value:.1f}' for name, value in sorted(hold_groups.items()))})")
    print(f"   standard cells               {summary['cells']:9.0f}")
    print(f"   standard-cell area           {summary['cell_area_um2']:9.1f} um2")
    print(f"   macros                       {summary['macros']:9.0f}")
    print(f"   macro area                   {summary['macro_area_um2']:9.1f} um2")
    print(f"   core area                    {summary['core_area_um2']:9.1f} um2")
    print(f"   core utilization             {100 * summary['core_utilization']:9.1f} %")
    print(f"   routed wire length           {summary['wire_length_um']:9.0f} um")
    print(f"   unrouted nets                {summary['unrouted_nets']:9.0f}")
    print(f"   DRC violations, router       {route_drc:9d}")
    print(f"   DRC violations, final check  {final_drc:9d}")

    if period != CLOCK_PERIOD_PS:
        failures.append(f"clock period {period} ps, not {CLOCK_PERIOD_PS} ps")
    if unbounded:
        failures.append(f"ports without a min and a max delay: {', '.join(unbounded[:8])}")
    if summary["unrouted_nets"] != 0 or summary["design_is_routed"] != 1:
        failures.append(f"{summary['unrouted_nets']:.0f} nets unrouted")
    if route_drc or final_drc:
        failures.append(f"DRC violations: router {route_drc}, final check {final_drc}")
    for corner in CORNERS:
        (setup, _), (hold, _) = slacks[corner]
        if setup < 0:
            failures.append(f"setup slack {setup:.1f} ps at {corner}")
        if hold < 0:
            failures.append(f"hold slack {hold:.1f} ps at {corner}")

    print(f"   result                       {'FAIL' if failures else 'PASS'}")
    for failure in failures:
        print(f"   fails: {failure}")
    print()
    return not failures


def main(argv):
    if len(argv) < 2:
        print("usage: layout_check.py RUN_FOLDER..", file=sys.stderr)
        return 2
    passed = True
    for name in argv[1:]:
        try:
            passed = check(Path(name)) and passed
        except ReportError as error:
            print(f"layout_check: {error}", file=sys.stderr)
            passed = False
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
