#!/usr/bin/env python3
"""Write the job file of one equivalence check."""
import argparse
from pathlib import Path


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--folder", type=Path, required=True, help="where the checker runs")
    parser.add_argument("--top", required=True)
    parser.add_argument("--reference", required=True, help="relative to the folder")
    parser.add_argument("--netlist", required=True, help="relative to the folder")
    parser.add_argument("--hints", required=True, help="stages folder, relative to the folder")
    parser.add_argument("--clock", action="append", required=True)
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--budget", type=int, required=True, help="wall-clock seconds")
    args = parser.parse_args()

    for relative in (args.reference, args.netlist, args.hints):
        if "/" not in relative or relative.startswith(("/", "..")):
            parser.error(f"{relative} must lie in a folder below the job's")
        if not (args.folder / relative).exists():
            parser.error(f"{args.folder / relative} is missing")

    boxes = args.reference + ".boxes"
    lines = [
        "input_paths:",
        f"  - {quoted([args.reference, boxes])}",
        f"  - {quoted([args.netlist, boxes])}",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(str(Path(lib).resolve()) for lib in args.lib)}",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        f"clock: {quoted(args.clock)}",
        f"hints: {quoted([args.hints])}",
        f"budget_wall_s: {args.budget}",
        "report_json: 'equiv.json'",
    ]
    (args.folder / "job.yaml").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
