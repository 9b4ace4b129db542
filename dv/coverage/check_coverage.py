"""Count the merged coverage of rtl/, apply the exclusions and check thresholds and cover bins."""
import argparse
import fnmatch
import re
import subprocess
import sys
from pathlib import Path

RECORD = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY = re.compile(r"^\s*(\w+)\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)$")
PRODUCT_TYPES = ("line", "branch")


class CoverageError(Exception):
    pass


def parse_record(text):
    """Key and value pairs of one data line, split on the file's separators."""
    fields = {}
    for part in text.split("\x01")[1:]:
        key, sep, value = part.partition("\x02")
        if not sep:
            raise CoverageError(f"unparsed field {part!r}")
        fields[key] = value
    for key in ("t", "f", "l"):
        if key not in fields:
            raise CoverageError(f"record without '{key}': {text!r}")
    return fields


def read_data(path):
    records = []
    with open(path, encoding="latin-1") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if line.startswith("#") or not line:
                continue
            match = RECORD.match(line)
            if not match:
                raise CoverageError(f"{path}:{number}: unparsed line")
            try:
                records.append((parse_record(match.group(1)), int(match.group(2))))
            except CoverageError as error:
                raise CoverageError(f"{path}:{number}: {error}") from None
    if not records:
        raise CoverageError(f"{path}: no coverage records")
    return records


def collapse(records):
    """Sum the instances of every source point of rtl/, whatever the testbench and hierarchy."""
    points = {}
    for fields, count in records:
        if not fields["f"].startswith("rtl/"):
            continue
        if fields["t"] not in PRODUCT_TYPES:
            raise CoverageError(f"unexpected point type {fields['t']!r} in {fields['f']}")
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"],
               fields.get("o", ""), fields.get("S", ""))
        if key not in points:
            points[key] = [fields, 0]
        points[key][1] += count
    return points


def read_exclusions(path):
    """Entries: file pattern, line selector and reason, separated by ' | '."""
    entries = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split(" | ")]
        if len(parts) != 3 or not all(parts):
            raise CoverageError(f"{path}:{number}: expected 'file | lines | reason'")
        pattern, selector, reason = parts
        files = sorted(str(p) for p in Path(".").glob(pattern))
        if not files:
            raise CoverageError(f"{path}:{number}: no file matches {pattern}")
        lines = {}
        for name in files:
            if selector == "returns":
                lines[name] = Path(name).read_text(encoding="latin-1").splitlines()
            else:
                lines[name] = select_lines(name, selector, f"{path}:{number}")
        entries.append({"where": f"{path}:{number}", "pattern": pattern, "selector": selector,
                        "reason": reason, "lines": lines, "points": 0})
    return entries


def select_lines(name, selector, where):
    """'all', a range 'first-last', or text in quotes that starts the range and
    optionally '... to <text>' that ends it (the first match after the start).
    The selector 'returns' is handled per point, by returns_in_branch."""
    source = Path(name).read_text(encoding="latin-1").splitlines()
    if selector == "all":
        return set(range(1, len(source) + 1))
    match = re.fullmatch(r"(\d+)(?:-(\d+))?", selector)
    if match:
        first = int(match.group(1))
        last = int(match.group(2) or first)
        if not 1 <= first <= last <= len(source):
            raise CoverageError(f"{where}: lines {selector} outside {name}")
        return set(range(first, last + 1))
    match = re.fullmatch(r'"(.+?)"(?: to "(.+)")?', selector)
    if not match:
        raise CoverageError(f"{where}: unparsed line selector {selector!r}")
    start_text, end_text = match.groups()
    selected = set()
    for index, text in enumerate(source):
        if start_text not in text:
            continue
        if end_text is None:
            selected.add(index + 1)
            continue
        for end in range(index, len(source)):
            if end_text in source[end]:
                selected.update(range(index + 1, end + 2))
                break
        else:
            raise CoverageError(f"{where}: no {end_text!r} after line {index + 1} of {name}")
    if not selected:
        raise CoverageError(f"{where}: {start_text!r} not found in {name}")
    return selected


def point_lines(fields):
    """Source lines of a point: its own line, or the lines that 'S' lists."""
    lines = {int(fields["l"])}
    for part in filter(None, fields.get("S", "").split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


RETURN = re.compile(r"\breturn\b")
BRANCH_KINDS = ("case", "if", "elsif", "else")


def returns_in_branch(fields, source):
    """Line point of a case item or if branch whose statements hold a return."""
    if fields["t"] != "line" or fields.get("o") not in BRANCH_KINDS:
        return False
    return any(RETURN.search(source[line - 1]) for line in point_lines(fields)
               if 1 <= line <= len(source))


def excluded_by(fields, entries):
    for entry in entries:
        lines = entry["lines"].get(fields["f"])
        if not lines:
            continue
        if entry["selector"] == "returns":
            if returns_in_branch(fields, lines):
                return entry
        elif int(fields["l"]) in lines:
            return entry
    return None


def write_data(path, points):
    with open(path, "w", encoding="latin-1") as data:
        data.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            text = "".join(f"\x01{key}\x02{value}" for key, value in fields.items() if key != "h")
            data.write(f"C '{text}\x01h\x02rtl' {count}\n")


def tool_summary(path):
    """verilator_coverage's own count of the written file, for a cross-check."""
    result = subprocess.run(["verilator_coverage", "--report", "summary", str(path)],
                            capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise CoverageError(f"verilator_coverage failed on {path}: {result.stderr.strip()}")
    figures = {}
    for line in result.stdout.splitlines():
        if not line.strip() or line.startswith("Coverage Summary"):
            continue
        match = SUMMARY.match(line)
        if not match:
            raise CoverageError(f"unparsed summary line {line!r}")
        figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))
    for kind in PRODUCT_TYPES:
        if kind not in figures:
            raise CoverageError(f"no {kind} figure in the summary of {path}")
    return figures


def read_bins(records):
    """Covergroup bins of the testbench, summed over instances, by covergroup.coverpoint.bin."""
    bins = {}
    for fields, count in records:
        if fields["t"] != "covergroup":
            continue
        if "h" not in fields or "page" not in fields:
            raise CoverageError(f"covergroup record without name: {fields}")
        group = fields["page"].partition("/")[2]
        name = f"{group}.{fields['h'].partition('.')[2]}"
        bins[name] = bins.get(name, 0) + count
    return bins


def read_required(path):
    """One pattern a line ('group.point.bin', * allowed), with its reason after ' | '."""
    required = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        pattern, sep, reason = (part.strip() for part in line.partition(" | "))
        if not sep or not pattern or not reason:
            raise CoverageError(f"{path}:{number}: expected 'bin pattern | reason'")
        required.append((f"{path}:{number}", pattern))
    return required


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="merged coverage data file")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--bins", required=True, help="required cover bins")
    parser.add_argument("--out", required=True, help="folder for the counted data and lists")
    parser.add_argument("--min-line", type=float, required=True)
    parser.add_argument("--min-branch", type=float, required=True)
    args = parser.parse_args()
    out = Path(args.out)
    failures = []

    records = read_data(args.data)
    points = collapse(records)
    entries = read_exclusions(args.exclusions)

    counted = []
    excluded = []
    for key in sorted(points):
        fields, count = points[key]
        entry = excluded_by(fields, entries)
        if entry:
            entry["points"] += 1
            excluded.append((fields, count, entry))
        else:
            counted.append((fields, count))
    for entry in entries:
        if entry["points"] == 0:
            failures.append(f"exclusion {entry['where']} ({entry['pattern']} {entry['selector']}) "
                            "matches no coverage point")

    # Own count, then verilator_coverage's on the same points
    write_data(out / "coverage_rtl.dat", counted)
    figures = {}
    for kind in PRODUCT_TYPES:
        total = sum(1 for fields, _ in counted if fields["t"] == kind)
        hit = sum(1 for fields, count in counted if fields["t"] == kind and count > 0)
        figures[kind] = (hit, total)
    tool = tool_summary(out / "coverage_rtl.dat")
    for kind in PRODUCT_TYPES:
        if tool[kind] != figures[kind]:
            failures.append(f"{kind}: counted {figures[kind]}, verilator_coverage {tool[kind]}")

    with open(out / "uncovered.txt", "w") as listing:
        for fields, count in counted:
            if count == 0:
                lines = sorted(point_lines(fields))
                listing.write(f"{fields['f']}:{fields['l']} {fields['t']} {fields.get('o', '')} "
                              f"lines {lines[0]}-{lines[-1]}\n")
    with open(out / "excluded.txt", "w") as listing:
        for fields, count, entry in excluded:
            listing.write(f"{fields['f']}:{fields['l']} {fields['t']} hit {count} "
                          f"by {entry['where']}\n")

    print(f"rtl/ coverage, {len(excluded)} points excluded by {len(entries)} entries:")
    minimum = {"line": args.min_line, "branch": args.min_branch}
    for kind in PRODUCT_TYPES:
        hit, total = figures[kind]
        if total == 0:
            failures.append(f"no {kind} points")
            continue
        percent = 100.0 * hit / total
        print(f"  {kind:7s} {hit:6d} of {total:6d}  {percent:5.1f} %  (minimum {minimum[kind]:.0f} %)")
        if percent < minimum[kind]:
            failures.append(f"{kind} coverage {percent:.1f} % below {minimum[kind]:.0f} %")

    # Cover bins
    bins = read_bins(records)
    required = read_required(args.bins)
    with open(out / "cover_bins.txt", "w") as listing:
        for name in sorted(bins):
            listing.write(f"{bins[name]:10d} {name}\n")
    needed = set()
    for where, pattern in required:
        matched = [name for name in bins if fnmatch.fnmatchcase(name, pattern)]
        if not matched:
            failures.append(f"required bin {pattern} ({where}) is not in the data")
        needed.update(matched)
    missed = sorted(name for name in needed if bins[name] == 0)
    print(f"  cover bins: {sum(1 for n in bins if bins[n] > 0)} of {len(bins)} hit, "
          f"{len(needed) - len(missed)} of {len(needed)} required hit")
    for name in missed:
        failures.append(f"required bin {name} never hit")

    for failure in failures:
        print(f"FAIL {failure}")
    print("coverage " + ("FAILED" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, ValueError) as error:
        print(f"FAIL {error}")
        sys.exit(1)
