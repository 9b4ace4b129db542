"""Pilot tracker's share of the design's EVM, from the debug tap of one top-level run."""
import argparse
import sys
from pathlib import Path

import numpy as np

from dv.unit.tracker.study import fit_phase_slope

KIND_DATA = 7


def load_eq(case_dir):
    """Model and ideal points of every DATA tone: {(index, dsym): {tone: (x, ideal)}}."""
    table = {}
    for line in (case_dir / "eq.txt").read_text().split("\n"):
        fields = line.split()
        if len(fields) != 20 or int(fields[1]) != KIND_DATA:
            continue
        values = np.array(fields[4:], dtype=float)
        x = values[0:8:2] + 1j * values[1:8:2]
        ideal = values[8:16:2] + 1j * values[9:16:2]
        table.setdefault((int(fields[0]), int(fields[2])), {})[int(fields[3])] = (x, ideal)
    return table


def load_tap(path):
    """Design's DATA tones as the tap showed them: {(index, dsym): {tone: x}}."""
    table = {}
    for line in path.read_text().split("\n"):
        fields = line.split()
        if not fields:
            continue
        if len(fields) != 11:
            raise ValueError(f"{path}: unparsed line '{line}'")
        values = np.array(fields[3:], dtype=float)
        table.setdefault((int(fields[0]), int(fields[1])), {})[int(fields[2])] = (
            values[0::2] + 1j * values[1::2])
    return table


def streams(case_dir):
    return {int(line.split()[0]): int(line.split()[2])
            for line in (case_dir / "ppdu.txt").read_text().split("\n") if line.strip()}


def evm_db(error, ideal):
    return 10.0 * np.log10(error / ideal)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case_dir", type=Path, help="the run's folder, with eq.txt and ppdu.txt")
    parser.add_argument("tap", type=Path, help="the run's +TAP_DUMP file")
    args = parser.parse_args(argv)

    model = load_eq(args.case_dir)
    design = load_tap(args.tap)
    n_ss = streams(args.case_dir)

    # Error powers: design and model, as tracked and after the data-aided fit
    sums = {key: 0.0 for key in ("design", "design_fit", "model", "model_fit", "ideal")}
    symbols = 0
    for (index, dsym), tones in sorted(model.items()):
        shown = design.get((index, dsym))
        if shown is None:
            print(f"PPDU {index} symbol {dsym}: not on the tap", file=sys.stderr)
            return 1
        if sorted(shown) != sorted(tones):
            print(f"PPDU {index} symbol {dsym}: {len(shown)} tones on the tap, "
                  f"{len(tones)} in the model", file=sys.stderr)
            return 1
        order = sorted(tones)
        present = n_ss[index]
        ideal = np.array([tones[t][1][:present] for t in order]).T
        x_model = np.array([tones[t][0][:present] for t in order]).T
        x_design = np.array([shown[t][:present] for t in order]).T
        k = np.array(order)
        for name, x in (("design", x_design), ("model", x_model)):
            sums[name] += np.sum(np.abs(x - ideal) ** 2)
            angle = fit_phase_slope(x, ideal, k)
            sums[name + "_fit"] += np.sum(np.abs(x * np.exp(-1j * angle)[None, :] - ideal) ** 2)
        sums["ideal"] += np.sum(np.abs(ideal) ** 2)
        symbols += 1
    if symbols == 0 or sums["ideal"] == 0.0:
        print("no DATA symbol to measure", file=sys.stderr)
        return 1
    extra = sorted(set(design) - set(model))
    if extra:
        print(f"{len(extra)} symbols on the tap that the model does not have", file=sys.stderr)
        return 1

    evm = {name: evm_db(value, sums["ideal"]) for name, value in sums.items() if name != "ideal"}
    print(f"{symbols} DATA symbols")
    print(f"design: EVM tracked {evm['design']:.2f} dB, after the data-aided fit "
          f"{evm['design_fit']:.2f} dB, tracker share {evm['design'] - evm['design_fit']:.3f} dB")
    print(f"model: EVM tracked {evm['model']:.2f} dB, after the data-aided fit "
          f"{evm['model_fit']:.2f} dB, tracker share {evm['model'] - evm['model_fit']:.3f} dB")
    print(f"design tracked against the model after the fit: "
          f"{evm['design'] - evm['model_fit']:.3f} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
