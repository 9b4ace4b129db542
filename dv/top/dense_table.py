"""Table of the dense-channel runs: PPDUs sent, received, lost and received wrongly per case.

A PPDU is received when a report of reason 0 lands within N/2 of its T0 and no
error names it, lost when none does, and received wrongly when one does and an
error names it. The other columns count received PPDUs with sure soft bits of
the wrong sign (sure) or soft bits left unsaturated (sat), received PPDUs whose
T0 lies more than the usual tolerance from the model's (t0), PPDUs that the
model did not receive (model), and CNT_FALSE_ALARM against the lone STFs sent.
"""
import re
import sys
from pathlib import Path

from dv.model import air, stimulus

REPORT = re.compile(r"^report PPDU (\d+): reason (\d+) .* ltf (\d+) ")
NAMED = re.compile(r"(?:report of|header of|header request of|tap) PPDU (\d+)")
SYMBOL = re.compile(r"^PPDU (\d+) kind \d+ symbol \d+ stream \d+: sure soft bits (\d+) wrong sign, "
                    r"\d+ zero, (\d+) not saturated")
MODEL = re.compile(r"^warning: PPDU (\d+): (?:the model did not acquire it|model reason)")
ERROR = re.compile(r"^ERROR: [^:]+:\d+: (.*)")
FALSE_ALARMS = re.compile(r"^false alarms (\d+)")
SPEED = re.compile(r"^speed: (\d+) cycles in ([\d.]+) s")
COLUMNS = ("sent", "recv", "lost", "wrong", "sure", "sat", "t0", "model", "fa", "lone")


def read_case(build, name):
    """Counts of one run, or a string that says why there are none."""
    folder = build / f"dense_{name}"
    files = [folder / "log", folder / "ppdu.txt", folder / "report.txt",
             build / "results" / f"dense_{name}"]
    if not all(path.exists() for path in files):
        return "not run"
    case = stimulus.load_case(f"dense_sweep.{name}")
    n_fft = air.NUMEROLOGY[case["bw"]].n_fft
    t0s = [int(line.split()[8]) for line in files[1].read_text().splitlines() if line.strip()]
    model_t0 = {int(line.split()[0]): int(line.split()[7])
                for line in files[2].read_text().splitlines() if line.strip()}
    design, reasons, t0_off = {}, {}, set()
    named, sure, sat, model = set(), set(), set(), set()
    other = []
    false_alarms = wall = None
    for line in files[0].read_text(errors="replace").splitlines():
        if match := REPORT.match(line):
            number, reason, ltf = (int(value) for value in match.groups())
            index = min(range(len(t0s)), key=lambda i: abs(t0s[i] - ltf))
            if abs(t0s[index] - ltf) > n_fft // 2:
                other.append(f"report PPDU {number} at {ltf} near no PPDU")
                continue
            design[number] = index
            reasons.setdefault(index, reason)
            if index in model_t0 and abs(ltf - model_t0[index]) > max(2, n_fft // 256):
                t0_off.add(index)
        elif match := ERROR.match(line):
            found = NAMED.search(match.group(1))
            if found:
                named.add(int(found.group(1)))
            elif not match.group(1).startswith("FAIL tb_ane_ofdmrx"):
                other.append(match.group(1))
        elif match := SYMBOL.match(line):
            if int(match.group(2)):
                sure.add(int(match.group(1)))
            if int(match.group(3)):
                sat.add(int(match.group(1)))
        elif match := MODEL.match(line):
            model.add(int(match.group(1)))
        elif match := FALSE_ALARMS.match(line):
            false_alarms = int(match.group(1))
        elif match := SPEED.match(line):
            wall = float(match.group(2))
        elif line.startswith("further errors are counted"):
            other.append("more errors than printed")
    if false_alarms is None or wall is None:
        return "run did not finish"
    good = {index for index, reason in reasons.items() if reason == 0}
    wrong = {design[number] for number in named if number in design} & good
    return {"sent": len(t0s), "recv": sorted(good - wrong),
            "lost": sorted(set(range(len(t0s))) - good), "wrong": sorted(wrong),
            "sure": sorted(sure & good), "sat": sorted(sat & good), "t0": sorted(t0_off & good),
            "model": sorted(model), "fa": false_alarms, "lone": len(case["lone_stfs"]),
            "wall": wall, "run": files[3].read_text().strip(), "other": other}


def main():
    build = Path(sys.argv[1])
    names = sys.argv[2:]
    print(f"{'case':16s}" + "".join(f"{column:>6s}" for column in COLUMNS) + "  wall  run")
    totals = dict.fromkeys(COLUMNS[:4], 0)
    notes, missing = [], []
    for name in names:
        counts = read_case(build, name)
        if isinstance(counts, str):
            missing.append(f"{name}: {counts}")
            continue
        row = [value if isinstance(value, int) else len(value)
               for value in (counts[column] for column in COLUMNS)]
        print(f"{name:16s}" + "".join(f"{value:6d}" for value in row)
              + f"{counts['wall']:6.0f}  {counts['run']}")
        for column, value in zip(COLUMNS[:4], row):
            totals[column] += value
        for column in COLUMNS[2:8]:
            if counts[column]:
                notes.append(f"{name}: {column} {' '.join(map(str, counts[column]))}")
        for message in dict.fromkeys(counts["other"]):
            notes.append(f"{name}: {message}")
    print(f"{'total':16s}" + "".join(f"{value:6d}" for value in totals.values()))
    for line in notes + [f"NOT RUN {name}" for name in missing]:
        print(line)
    if not names:
        print("no case selected")
    return 1 if missing or not names else 0


if __name__ == "__main__":
    sys.exit(main())
