"""Table of the dense-channel runs: PPDUs sent, received, lost and received wrongly per case."""
import re
import sys
from pathlib import Path

from dv.model import air, stimulus
from dv.tests.cases import dense_sweep

REPORT = re.compile(r"^report PPDU (\d+): reason (\d+) .* ltf (\d+) ")
NAMED = re.compile(r"(?:report of|header of|header request of|tap) PPDU (\d+)")
SURE = re.compile(r"^PPDU (\d+) kind \d+ symbol \d+ stream \d+: sure soft bits (\d+) wrong sign")
UNPAIRED = re.compile(r"^warning: PPDU (\d+): the model did not acquire it")
FALSE_ALARMS = re.compile(r"^false alarms (\d+)")
SPEED = re.compile(r"^speed: (\d+) cycles in ([\d.]+) s")
COLUMNS = "sent recv lost wrong sure model fa lone wall"


def read_case(folder, case):
    """Counts of one run, or None with the reason when its files are incomplete."""
    log, table = folder / "log", folder / "ppdu.txt"
    if not log.exists() or not table.exists():
        return None, "no log or ppdu.txt"
    n_fft = air.NUMEROLOGY[case["bw"]].n_fft
    t0s = [int(line.split()[8]) for line in table.read_text().splitlines() if line.strip()]
    design = {}          # design PPDU number -> case PPDU
    received = {}        # case PPDU -> reason
    named, sure, unpaired = set(), set(), set()
    false_alarms = wall = None
    capped = False
    for line in log.read_text(errors="replace").splitlines():
        if match := REPORT.match(line):
            number, reason, ltf = (int(value) for value in match.groups())
            index = min(range(len(t0s)), key=lambda i: abs(t0s[i] - ltf))
            if abs(t0s[index] - ltf) <= n_fft // 2:
                design[number] = index
                received.setdefault(index, reason)
        elif line.startswith("ERROR") and (match := NAMED.search(line)):
            named.add(int(match.group(1)))
        elif match := SURE.match(line):
            if int(match.group(2)):
                sure.add(int(match.group(1)))
        elif match := UNPAIRED.match(line):
            unpaired.add(int(match.group(1)))
        elif match := FALSE_ALARMS.match(line):
            false_alarms = int(match.group(1))
        elif match := SPEED.match(line):
            wall = float(match.group(2))
        elif line.startswith("further errors are counted"):
            capped = True
    if false_alarms is None or wall is None:
        return None, "run did not finish"
    good = {index for index, reason in received.items() if reason == 0}
    wrong = {design[number] for number in named if number in design} & good
    lost = set(range(len(t0s))) - good
    return {"sent": len(t0s), "recv": len(good - wrong), "lost": sorted(lost),
            "wrong": sorted(wrong), "sure": sorted(sure & good), "model": sorted(unpaired),
            "fa": false_alarms, "lone": len(case["lone_stfs"]), "wall": wall,
            "capped": capped}, ""


def main():
    build = Path(sys.argv[1])
    names = sys.argv[2:]
    print(f"{'case':24s} " + " ".join(f"{column:>5s}" for column in COLUMNS.split()))
    totals = dict.fromkeys(("sent", "recv", "lost", "wrong"), 0)
    missing, notes = [], []
    for name in names:
        case = stimulus.load_case(f"dense_sweep.{name}")
        counts, reason = read_case(build / f"dense_{name}", case)
        if counts is None:
            missing.append(f"{name} ({reason})")
            continue
        row = [counts["sent"], counts["recv"], len(counts["lost"]), len(counts["wrong"]),
               len(counts["sure"]), len(counts["model"]), counts["fa"], counts["lone"]]
        print(f"{name:24s} " + " ".join(f"{value:5d}" for value in row)
              + f" {counts['wall']:5.0f}" + (" (errors capped)" if counts["capped"] else ""))
        for key in totals:
            totals[key] += counts[key] if key in ("sent", "recv") else len(counts[key])
        for key in ("lost", "wrong", "sure", "model"):
            if counts[key]:
                notes.append(f"{name}: {key} PPDUs {counts[key]}")
    print(f"{'total':24s} " + " ".join(f"{totals[key]:5d}" for key in totals))
    for note in notes:
        print(note)
    for name in missing:
        print(f"NOT RUN {name}")
    if not names:
        print("no case selected")
    return 1 if missing or not names else 0


if __name__ == "__main__":
    sys.exit(main())
