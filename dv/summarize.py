"""Summarize test verdicts; known failing tests are listed and do not fail the run."""
import sys
from pathlib import Path

results = Path(sys.argv[1])
known = {}
for line in Path(sys.argv[2]).read_text().splitlines():
    line = line.strip()
    if line and not line.startswith("#"):
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()
tests = sys.argv[3:]

passed, failed, known_failed = [], [], []
for name in tests:
    verdict_file = results / name
    verdict = verdict_file.read_text().strip() if verdict_file.exists() else "missing"
    if verdict == "pass":
        passed.append(name)
    elif name in known:
        known_failed.append(name)
    else:
        failed.append(f"{name} ({verdict})")

for name in known_failed:
    print(f"KNOWN ISSUE {name}: {known[name]}")
for name in failed:
    print(f"FAILED {name}")
if not tests:
    print("no tests were run")
    sys.exit(1)
print(f"{len(known_failed)} known issues")
print(f"{len(passed)} passed, {len(failed)} failed")
sys.exit(1 if failed else 0)
