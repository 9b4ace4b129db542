"""Tap EVM of several runs of one channel with the decision-directed update set differently."""
import argparse
import sys
from pathlib import Path

# Requirement figures
BENEFIT_BOTH_DB = 10.0
BENEFIT_UPDATE_DB = 6.0
STATIC_WORSE_DB = 0.2

# The design may lose this much more than the model against the update off
EVM_MARGIN_DB = 0.5


def figures(folder, keys):
    """The figures of the run's evm.txt; a missing one is an error."""
    path = Path(folder) / "evm.txt"
    values = {}
    for line in path.read_text().splitlines():
        key, value = line.split()
        if value != "-":
            values[key] = float(value)
    for key in keys:
        if key not in values:
            raise ValueError(f"{path}: no {key}")
    return values


def benefit(both, update, none):
    keys = ("design_tail", "model_tail")
    runs = {"M = 32 and update": figures(both, keys), "update alone": figures(update, keys),
            "no tracking": figures(none, keys)}
    print("EVM in dB over the last 32 data symbols")
    print(f"{'run':>20} {'design':>8} {'model':>8}")
    for name, values in runs.items():
        print(f"{name:>20} {values['design_tail']:>8.2f} {values['model_tail']:>8.2f}")
    ok = True
    base = runs["no tracking"]["design_tail"]
    for name, needed in (("M = 32 and update", BENEFIT_BOTH_DB),
                         ("update alone", BENEFIT_UPDATE_DB)):
        gain = base - runs[name]["design_tail"]
        verdict = "meets" if gain >= needed else "misses"
        print(f"{name}: {gain:.2f} dB better than no tracking in the design, "
              f"{verdict} the {needed:.0f} dB target")
        ok = ok and gain >= needed
    return ok


def static(on, off):
    keys = ("design", "model")
    runs = {"on": figures(on, keys), "off": figures(off, keys)}
    print("EVM in dB over every data symbol, update on and off")
    print(f"{'update':>8} {'design':>8} {'model':>8}")
    for name, values in runs.items():
        print(f"{name:>8} {values['design']:>8.2f} {values['model']:>8.2f}")
    ok = True
    for side in ("design", "model"):
        worse = runs["on"][side] - runs["off"][side]
        verdict = "within" if worse <= STATIC_WORSE_DB else "above"
        print(f"{side}: the update on is {worse:.2f} dB worse than off, {verdict} "
              f"{STATIC_WORSE_DB} dB")
        ok = ok and worse <= STATIC_WORSE_DB
    return ok


def near_off(on, off):
    """The update at the smallest MU against the update off on the same samples."""
    keys = ("design", "model")
    runs = {"on": figures(on, keys), "off": figures(off, keys)}
    print("EVM in dB over every data symbol, update at the smallest MU and off")
    print(f"{'update':>8} {'design':>8} {'model':>8}")
    for name, values in runs.items():
        print(f"{name:>8} {values['design']:>8.2f} {values['model']:>8.2f}")
    model_worse = runs["on"]["model"] - runs["off"]["model"]
    design_worse = runs["on"]["design"] - runs["off"]["design"]
    limit = model_worse + EVM_MARGIN_DB
    verdict = "within" if design_worse <= limit else "above"
    print(f"the update on is {design_worse:.2f} dB worse than off in the design and "
          f"{model_worse:.2f} dB in the model, {verdict} the limit of {limit:.2f} dB")
    return design_worse <= limit


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("kind", choices=("benefit", "static", "near_off"))
    parser.add_argument("folders", nargs="+", help="run folders: both, update, none; or on, off")
    args = parser.parse_args(argv)
    try:
        if args.kind == "benefit" and len(args.folders) == 3:
            ok = benefit(*args.folders)
        elif args.kind == "static" and len(args.folders) == 2:
            ok = static(*args.folders)
        elif args.kind == "near_off" and len(args.folders) == 2:
            ok = near_off(*args.folders)
        else:
            parser.error("benefit takes three folders, static and near_off two")
    except (OSError, ValueError) as error:
        print(f"track compare: {error}")
        return 1
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
