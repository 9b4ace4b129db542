#!/usr/bin/env python3
"""Copy the RTL and apply one row of the mutant table to the copy."""
import argparse
import shutil
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv/mutants"))
from run import apply, read_table  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--id", required=True)
    parser.add_argument("--copy", type=Path, required=True)
    args = parser.parse_args()

    rows = [row for row in read_table(ROOT / "dv/mutants/mutants.tsv") if row["id"] == args.id]
    if len(rows) != 1:
        sys.exit(f"mutant {args.id} is not in the table")
    row = rows[0]

    shutil.rmtree(args.copy, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", args.copy / "rtl")
    note = apply(args.copy, row)
    if note == "line gone":
        sys.exit(f"mutant {args.id}: line gone from {row['file']}")

    # The copy must differ from the RTL on exactly the row's line
    original = (ROOT / row["file"]).read_text().split("\n")
    changed = (args.copy / row["file"]).read_text().split("\n")
    differences = [i for i, (a, b) in enumerate(zip(original, changed)) if a != b]
    if len(differences) != 1 or changed[differences[0]].strip() != row["new"]:
        sys.exit(f"mutant {args.id}: the copy does not carry the row's new text")
    print(f"mutant {args.id} applied to {row['file']} line {differences[0] + 1} {note}".rstrip())


if __name__ == "__main__":
    main()
