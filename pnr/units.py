#!/usr/bin/env python3
"""Check that the unit list of the layout covers every unit that the top instantiates."""
import argparse
import json
import subprocess
import sys
import tempfile
from pathlib import Path


def instances(scope, found, logic):
    """Unit modules instantiated in a scope and its generate blocks, and any logic of its own."""
    for member in scope.get("members", []):
        kind = member.get("kind")
        if kind == "Instance":
            # A repeated instance names its body by reference, "address name"
            body = member["body"]
            found.add((body["definition"] if isinstance(body, dict) else body).split()[-1])
        elif kind in ("GenerateBlock", "GenerateBlockArray"):
            instances(member, found, logic)
        elif kind == "ProceduralBlock":
            logic.append(member.get("procedureKind", "procedural block"))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--filelist", action="append", required=True)
    parser.add_argument("--units", required=True, help="the units that the layout covers, space-separated")
    args = parser.parse_args()

    with tempfile.TemporaryDirectory() as folder:
        ast = Path(folder) / "top.json"
        command = ["slang", "--top", args.top, "-DSYNTHESIS", "-q", "--ast-json", str(ast),
                   "--ast-json-scope", args.top]
        for filelist in args.filelist:
            command += ["-f", filelist]
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0 or not ast.exists():
            sys.exit(f"elaboration of {args.top} failed:\n{result.stdout}{result.stderr}")
        top = json.loads(ast.read_text())

    found, logic = set(), []
    instances(top["body"], found, logic)
    listed = set(args.units.split())
    faults = [f"unit {unit} of {args.top} is not laid out" for unit in sorted(found - listed)]
    faults += [f"{args.top} holds logic of its own ({kind}) that no unit layout covers" for kind in logic]
    faults += [f"{unit} is laid out but not instantiated by {args.top}" for unit in sorted(listed - found)]
    for fault in faults:
        print(f"FAIL {fault}")
    if not found:
        sys.exit(f"no unit found in {args.top}")
    if not faults:
        print(f"all {len(found)} units of {args.top} are laid out")
    sys.exit(1 if faults else 0)


if __name__ == "__main__":
    main()
