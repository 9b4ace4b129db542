"""EVM per block of data symbols of two runs of one channel, with and without midambles."""
import argparse
import sys
from pathlib import Path


def blocks(folder):
    """(first, last) symbol to the design's, the model's, the model's within 16 bits and the
    model's with the preamble's weights."""
    rows = {}
    for line in (Path(folder) / "blocks.txt").read_text().splitlines():
        first, last, *values = line.split()
        if len(values) != 4:
            raise ValueError(f"{folder}/blocks.txt: {line}")
        rows[int(first), int(last)] = values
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

    print("EVM in dB per block of 32 data symbols, with midambles and on the same channel "
          "with M = 0. The model's tones are also given within the tap's 16 bits, as the "
          "design's are.")
    print(f"{'':10} {'with midambles':>29}   {'M = 0':>29}   {'preamble weights':>16}")
    print(f"{'symbols':>10} {'model':>9} {'16 bits':>9} {'design':>9}   {'model':>9} {'16 bits':>9} "
          f"{'design':>9}   {'model':>16}")
    for first, last in sorted(used):
        design, model, model_16, kept = used[first, last]
        design_0, model_0, model_16_0, _ = unused[first, last]
        print(f"{first:>4} to {last:<3} {model:>9} {model_16:>9} {design:>9}   {model_0:>9} "
              f"{model_16_0:>9} {design_0:>9}   {kept:>16}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
