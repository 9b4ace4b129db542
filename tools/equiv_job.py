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
    parser.add_argument("--hints", help="stages folder, relative to the folder")
    parser.add_argument("--paired", action="store_true",
                        help="a gate netlist as the reference, compared register by register")
    parser.add_argument("--clock", action="append", required=True)
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--budget", type=int, required=True, help="wall-clock seconds")
    parser.add_argument("--reset", help="NAME=VALUE of the reset, which the proof then starts from")
    parser.add_argument("--reset-cycles", type=int, default=2, help="cycles the reset is held")
    args = parser.parse_args()

    if not args.paired and not args.hints:
        parser.error("a word-level reference needs the stages as hints")
    for relative in (args.reference, args.netlist) + ((args.hints,) if args.hints else ()):
        if "/" not in relative or relative.startswith(("/", "..")):
            parser.error(f"{relative} must lie in a folder below the job's")
        if not (args.folder / relative).exists():
            parser.error(f"{args.folder / relative} is missing")

    if args.paired:
        # Layout resizes and buffers but keeps every register, so the two
        # netlists must match flop for flop
        inputs = [f"input_paths: {quoted([args.reference, args.netlist])}"]
        claims = ["registers: paired", "mode: strict"]
    else:
        boxes = args.reference + ".boxes"
        inputs = [
            "input_paths:",
            f"  - {quoted([args.reference, boxes])}",
            f"  - {quoted([args.netlist, boxes])}",
        ]
        claims = ["mode: replace", "golden_x: free", "coarse_cells: true", f"hints: {quoted([args.hints])}"]
        if args.reset:
            name, _, value = args.reset.partition("=")
            if value not in ("0", "1"):
                parser.error("--reset takes NAME=0 or NAME=1")
            claims += [f"reset: {{{name}: {value}}}", f"reset_cycles: {args.reset_cycles}"]
    lines = inputs + [
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(str(Path(lib).resolve()) for lib in args.lib)}",
        *claims,
        f"clock: {quoted(args.clock)}",
        f"budget_wall_s: {args.budget}",
        "report_json: 'equiv.json'",
    ]
    (args.folder / "job.yaml").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
