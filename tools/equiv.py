#!/usr/bin/env python3
# ============================================================================
# equiv.py
# Equivalence of a gate netlist against the RTL with eqcheck
# ============================================================================

import argparse
import json
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

PASS_VERDICT = "EQUIVALENT"

# Time left to eqcheck beyond its own budget before the run is stopped
WALL_GRACE_S = 300


class EquivError(Exception):
    pass


def parse_args(argv):
    parser = argparse.ArgumentParser(description="Prove a gate netlist equal to the RTL.")
    parser.add_argument("--top", required=True)
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--stages", required=True)
    parser.add_argument("--cell-lib", action="append", default=[])
    parser.add_argument("--macro", action="append", default=[], help="NAME=LIBERTY")
    parser.add_argument("--ignore-cell", action="append", default=[])
    parser.add_argument("--clock", required=True)
    parser.add_argument("--wall", type=int, required=True)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("run_dir")
    return parser.parse_args(argv)


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


# ----------------------------------------------------------------------------
# Reference
# ----------------------------------------------------------------------------
def write_reference(args, macros, run_dir):
    """The RTL as one flat module, with the macros as boxes"""
    command = ["gatesyn", "ref", "--top", args.top, "-o", str(run_dir / "in" / "ref.v"),
               "--findings", str(run_dir / "ref.findings")]

    # The cell libraries are read so that cells placed by name in the RTL,
    # such as the clock gate of aks_clock_gate, are modelled and not boxed
    for liberty in args.cell_lib:
        command += ["--lib", liberty]
    for name, liberty in macros:
        command += ["--lib", liberty, "--blackbox", name]
    for define in args.define:
        command += ["-D", define]
    command += ["-f", args.file_list]
    with open(run_dir / "ref.log", "w") as log:
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        raise EquivError(f"reference not written (exit {result.returncode}), see {run_dir / 'ref.log'}")

    # Under golden_x: free an x of the RTL can only fail the check, never pass
    # it, so the findings are not read but for a stop
    for line in (run_dir / "ref.findings").read_text().splitlines():
        if line.startswith("stop"):
            raise EquivError(f"reference refused: {line}")


# ----------------------------------------------------------------------------
# Job
# ----------------------------------------------------------------------------
def write_job(args, macros, run_dir):
    """Inputs lie one folder below the run folder, as real files"""
    inputs = run_dir / "in"
    shutil.copyfile(args.netlist, inputs / "net.v")
    shutil.copytree(args.stages, inputs / "stages")
    libraries = [str(Path(lib).resolve()) for lib in args.cell_lib] + \
        [str(Path(lib).resolve()) for _, lib in macros]

    # The platform's flip-flops with asynchronous reset hold the complement of
    # their data, so the reset synchronizer has no partner of equal polarity
    # and the rule against pulses on clears cannot be met. It is turned off,
    # and plain controls (clocks through buffers and clock gates, clears from
    # one input or synchronizer) are required of the netlist in its place.
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(libraries)}",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        "controls: plain",
        "control_rule: off",
        f"clock: ['{args.clock}']",
        "hints: ['in/stages']",
        f"budget_wall_s: {args.wall}",
        f"threads: {args.threads}",
        "report_json: 'report.json'",
        "log_file: 'eqcheck.log'",
    ]
    # Only layout cells that the netlist holds are named, so that the claim
    # lists exactly what was dropped
    text = (inputs / "net.v").read_text()
    present = [cell for cell in args.ignore_cell if re.search(rf"^\s*{re.escape(cell)}\s", text, re.MULTILINE)]
    if present:
        lines.append(f"ignored_cells: {quoted(present)}")
    (run_dir / "job.yaml").write_text("\n".join(lines) + "\n")


# ----------------------------------------------------------------------------
# Check
# ----------------------------------------------------------------------------
def run_check(args, run_dir):
    """Only exit 0 with an equivalent verdict passes"""
    try:
        with open(run_dir / "eqcheck.out", "w") as out:
            result = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=run_dir, stdout=out,
                                    stderr=subprocess.STDOUT, timeout=args.wall + WALL_GRACE_S)
    except subprocess.TimeoutExpired:
        raise EquivError(f"stopped after {args.wall + WALL_GRACE_S} s")
    report_path = run_dir / "report.json"
    if not report_path.is_file():
        raise EquivError(f"no report (exit {result.returncode})")
    report = json.loads(report_path.read_text())
    verdict = report.get("verdict")
    wall = report.get("resources", {}).get("wall_s") or 0
    counted = report.get("counted", {})
    print(f"{args.top}: {verdict}, exit {result.returncode}, {wall:.0f} s, "
          f"outputs {counted.get('outputs_compared')}, box pins {counted.get('box_pins_compared')}, "
          f"registers {counted.get('stores')}")
    for assumption in report.get("assumes", []):
        print(f"  assumes: {assumption}")
    if result.returncode != 0 or verdict != PASS_VERDICT:
        raise EquivError(f"{verdict} (exit {result.returncode}): {report.get('why', '')}")


def main(argv):
    args = parse_args(argv)
    macros = []
    for item in args.macro:
        name, _, liberty = item.partition("=")
        if not liberty:
            print(f"equiv: macro {item} has no Liberty file", file=sys.stderr)
            return 2
        macros.append((name, liberty))

    # Started clean, so that no earlier report is read
    run_dir = Path(args.run_dir).resolve()
    if run_dir.exists():
        shutil.rmtree(run_dir)
    (run_dir / "in").mkdir(parents=True)
    try:
        for path in [args.netlist, args.file_list] + args.cell_lib + [lib for _, lib in macros]:
            if not os.path.isfile(path):
                raise EquivError(f"missing input {path}")
        if not os.path.isdir(args.stages):
            raise EquivError(f"missing stages folder {args.stages}")
        write_reference(args, macros, run_dir)
        write_job(args, macros, run_dir)
        run_check(args, run_dir)
    except (EquivError, json.JSONDecodeError) as error:
        print(f"equiv: {args.top}: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
