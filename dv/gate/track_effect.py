"""Design's DATA tones against the model with the update on and with it off, symbol by symbol."""
import argparse
import sys
from pathlib import Path

import numpy as np

from dv.model import rx, stimulus

KIND_DATA = 7


def load_eq(folder):
    """Model and ideal points of every DATA tone: {(index, dsym): {tone: (x, ideal)}}."""
    table = {}
    for line in (folder / "eq.txt").read_text().splitlines():
        fields = line.split()
        if len(fields) != stimulus.EQ_COLUMNS:
            raise ValueError(f"{folder / 'eq.txt'}: unparsed line '{line}'")
        if int(fields[1]) != KIND_DATA:
            continue
        values = np.array(fields[4:], dtype=float)
        table.setdefault((int(fields[0]), int(fields[2])), {})[int(fields[3])] = (
            values[0:8:2] + 1j * values[1:8:2], values[8:16:2] + 1j * values[9:16:2])
    return table


def load_tap(path):
    """DATA tones as the tap showed them: {(index, dsym): {tone: x}}."""
    table = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 11:
            raise ValueError(f"{path}: unparsed line '{line}'")
        values = np.array(fields[3:], dtype=float)
        table.setdefault((int(fields[0]), int(fields[1])), {})[int(fields[2])] = (
            values[0::2] + 1j * values[1::2])
    return table


def without_update(name):
    """The case's DATA tones from the model with the update off: {(index, dsym): {tone: x}}."""
    case = stimulus.load_case(name)
    case["ppdus"] = [dict(spec, track=None, track_during=None) for spec in case["ppdus"]]
    ppdus, truths, _, results, _ = stimulus.generate(case)
    num = stimulus.air.NUMEROLOGY[case["bw"]]
    paired = stimulus.match(results, truths, num)
    table = {}
    for index, (ppdu, result) in enumerate(zip(ppdus, paired)):
        if result is None or result.reason != rx.REASON_OK:
            raise ValueError(f"PPDU {index}: not received by the model without the update")
        scale = stimulus.unit(ppdu.bits_per_tone)
        for symbol in range(ppdu.n_sym):
            x = np.round(result.x[symbol] * scale)
            table[(index, symbol)] = {int(tone): x[:, column] for column, tone in enumerate(num.data)}
    return table


def distance_db(x, reference, ideal):
    error = np.sum(np.abs(x - reference) ** 2)
    return -np.inf if error == 0 else 10.0 * np.log10(error / np.sum(np.abs(ideal) ** 2))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=Path, help="the run's folder, with eq.txt and ppdu.txt")
    parser.add_argument("tap", type=Path, help="the run's +TAP_DUMP file")
    parser.add_argument("--case", required=True, help="the run's case, <set>.<case>")
    args = parser.parse_args(argv)
    try:
        model = load_eq(args.folder)
        design = load_tap(args.tap)
        off = without_update(args.case)
    except (OSError, ValueError) as error:
        print(f"update effect: {error}")
        return 1
    n_ss = {int(line.split()[0]): int(line.split()[2])
            for line in (args.folder / "ppdu.txt").read_text().splitlines() if line.strip()}

    # Symbol 0 is detected with the preamble's weights either way, so the two
    # models must agree there. From symbol 1 on the design must lie nearer
    # the model that runs the update.
    ok = True
    if not model or set(model) != set(off) or set(design) != set(model):
        print(f"update effect: symbols in the model {sorted(model)}, without the update "
              f"{sorted(off)}, on the tap {sorted(design)}")
        return 1
    print("distance in dB to the ideal points' power, per DATA symbol")
    print(f"{'PPDU':>4} {'symbol':>6} {'to model on':>12} {'to model off':>13} {'on to off':>10}")
    for (index, symbol), tones in sorted(model.items()):
        order = sorted(tones)
        if sorted(design[(index, symbol)]) != order:
            print(f"update effect: PPDU {index} symbol {symbol}: tones differ from the model's")
            return 1
        streams = n_ss[index]
        ideal = np.array([tones[t][1][:streams] for t in order])
        on = np.array([tones[t][0][:streams] for t in order])
        shown = np.array([design[(index, symbol)][t][:streams] for t in order])
        without = np.array([off[(index, symbol)][t][:streams] for t in order])
        to_on = distance_db(shown, on, ideal)
        to_off = distance_db(shown, without, ideal)
        apart = distance_db(on, without, ideal)
        print(f"{index:>4} {symbol:>6} {to_on:>12.2f} {to_off:>13.2f} {apart:>10.2f}")
        if symbol == 0 and np.isfinite(apart):
            print(f"update effect: PPDU {index} symbol 0 differs between the models")
            ok = False
        if symbol > 0 and not (np.isfinite(apart) and to_on < to_off):
            print(f"update effect: PPDU {index} symbol {symbol} is not nearer the model "
                  f"with the update")
            ok = False
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
