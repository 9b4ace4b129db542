"""EVM per block of data symbols of two runs of one channel, with and without midambles."""
import argparse
import sys
from pathlib import Path


def blocks(folder):
    """(first, last) symbol to (design, model, model with the preamble's weights)."""
    rows = {}
    for line in (Path(folder) / "blocks.txt").read_text().splitlines():
        first, last, design, model, kept = line.split()
        rows[int(first), int(last)] = (design, model, kept)
    return rows


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("with_midambles", help="run folder of the case with midambles")
    parser.add_argument("without", help="run folder of the same channel with M = 0")
    args = parser.parse_args(argv)
    try:
        used, unused = blocks(args.with_midambles), blocks(args.without)
    except (OSError, ValueError) as error:
        print(f"block EVM: {error}")
        return 1
    if not used or sorted(used) != sorted(unused):
        print(f"block EVM: blocks {sorted(used)} with midambles, {sorted(unused)} without")
        return 1

    print("EVM in dB per block of 32 data symbols, with midambles and on the same channel with M = 0")
    print(f"{'symbols':>10} {'model':>8} {'model M=0':>10} {'design':>8} {'design M=0':>11}"
          f" {'model, preamble weights':>24}")
    for first, last in sorted(used):
        design, model, kept = used[first, last]
        design_unused, model_unused, _ = unused[first, last]
        print(f"{first:>4} to {last:<3} {model:>8} {model_unused:>10} "
              f"{design:>8} {design_unused:>11} {kept:>24}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
