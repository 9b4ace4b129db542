#!/usr/bin/env python3
"""Draw one-line RTL faults for the unit tests and append them to the mutant table."""
import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

UNIT_DIRS = ["common", "ingress", "sync", "fft", "symbuf", "estim", "mmse", "backend", "ctrl", "track"]
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|cnt|flag|first|last|busy|abort|bank|pause|start|done|"
    r"full|empty|level|ptr|_en\b|enable|rst_n|reset|\bST_|\bS_",
    re.IGNORECASE,
)
SKIP_START = re.compile(
    r"^(module|endmodule|end\b|endcase|endfunction|endgenerate|endtask|begin\b|else\s*(begin)?$|"
    r"package|endpackage|import|typedef|parameter|localparam|input|output|inout|genvar|"
    r"for\s*\(|default\s*:\s*(begin)?$|`|always_ff|always_comb|always_latch|initial|function|task|\)\s*;)"
)
DECLARATION = re.compile(r"^(logic|wire|reg|bit|int|integer|byte|shortint|longint|\w+_t|\w+_e)\b")
PARAM_OVERRIDE = re.compile(r"^\.[A-Z][A-Z0-9_]*\s*\(")
CASE_LABEL = re.compile(r"^[\w']+(\s*,\s*[\w']+)*\s*:(?!:)")
GENERATE_IF = re.compile(r"^(end\s+)?(else\s+)?if\s*\((.*)\)\s*begin\s*:")


def strip_comments(lines):
    """Return the lines with comments blanked, keeping the numbering."""
    out, in_block = [], False
    for text in lines:
        result, i = "", 0
        while i < len(text):
            if in_block:
                end = text.find("*/", i)
                if end < 0:
                    i = len(text)
                else:
                    in_block, i = False, end + 2
            elif text.startswith("//", i):
                break
            elif text.startswith("/*", i):
                in_block, i = True, i + 2
            else:
                result += text[i]
                i += 1
        out.append(result)
    return out


def depth_map(text):
    """Nesting depth of round/curly and square brackets before each character."""
    paren, square, depths = 0, 0, []
    for ch in text:
        if ch in ")}":
            paren -= 1
        elif ch == "]":
            square -= 1
        depths.append((paren, square))
        if ch in "({":
            paren += 1
        elif ch == "[":
            square += 1
    return depths


def assignment_at(text):
    """Position of the statement's own <= or =, or -1."""
    depths = depth_map(text)
    for m in re.finditer(r"(?<![<>=!&|^~+\-*/%])(<=|=)(?!=)", text):
        paren, _ = depths[m.start()]
        if paren == 0:
            return m.start() if m.group(1) == "<=" else -m.start() - 2
    return -1


def operators(text, first=0):
    """Yield (name, start, end, replacement) in the fixed order of preference, from position first."""
    depths = depth_map(text)
    assign = assignment_at(text)
    nonblocking = assign if assign >= 0 else None

    def outside(pos):
        return pos >= first and depths[pos][1] == 0

    patterns = [
        ("== to !=", r"(?<![=!<>])==(?!=)", "!="),
        ("!= to ==", r"!=(?!=)", "=="),
        ("< to <=", r"(?<![<])<(?![<=])", "<="),
        ("<= to <", r"(?<![<>=!])<=", "<"),
        ("> to >=", r"(?<![>\-=])>(?![>=])", ">="),
        (">= to >", r"(?<![>])>=", ">"),
        ("+ to -", r"(?<![+])\+(?![+:=])", "-"),
        ("- to +", r"(?<![-])-(?![-:>=])", "+"),
        ("&& to ||", r"&&", "||"),
        ("|| to &&", r"\|\|", "&&"),
        ("& to |", r"(?<![&])&(?![&=])", "|"),
        ("| to &", r"(?<![|])\|(?![|=\-])", "&"),
        ("1'b1 to 1'b0", r"1'b1\b", "1'b0"),
        ("1'b0 to 1'b1", r"1'b0\b", "1'b1"),
        ("'1 to '0", r"(?<![\w'])'1\b", "'0"),
        ("'0 to '1", r"(?<![\w'])'0\b", "'1"),
        ("!x to x", r"!(?!=)", ""),
        ("~x to x", r"~(?![&|^])", ""),
    ]
    for name, pattern, new in patterns:
        for m in re.finditer(pattern, text):
            if not outside(m.start()):
                continue
            if name == "<= to <" and m.start() == nonblocking:
                continue
            if name == "< to <=" and text.startswith("<=", m.start()):
                continue
            if name == "- to +" and text[max(0, m.start() - 1)] == "'":
                continue
            yield name, m.start(), m.end(), new
            break

    # Constant plus one
    for m in re.finditer(r"(?<![\w'$.])(\d+'[sS]?[dD])?(\d+)\b(?!'|\s*\{)", text):
        if outside(m.start()) and not re.match(r"\d+'[bBhHoO]", text[m.start():]):
            prefix = m.group(1) or ""
            yield "constant + 1", m.start(), m.end(), prefix + str(int(m.group(2)) + 1)
            break

    # Register holds its value
    if nonblocking is not None:
        lhs = text[:nonblocking].strip()
        rhs_end = text.rfind(";")
        if re.fullmatch(r"[A-Za-z_][\w.]*(\[[^\]]+\])*", lhs) and rhs_end > nonblocking:
            yield "register holds", nonblocking + 2, rhs_end, " " + lhs


def candidates(path):
    """Yield (line number, text, kind, operator, new text) for one file."""
    raw = path.read_text().splitlines()
    code = strip_comments(raw)
    in_header = in_sim_only = in_assert = False
    case_stack = []
    for number, text in enumerate(code, start=1):
        stripped = text.strip()
        if not stripped:
            continue

        # Simulation-only regions and assertions
        if re.match(r"`ifn?def\s+SYNTHESIS|`ifndef\s+VERILATOR", stripped):
            in_sim_only = True
        if in_sim_only:
            if stripped.startswith("`endif"):
                in_sim_only = False
            continue
        if re.search(r"\b(assert|assume|cover|property|sequence)\b", stripped):
            in_assert = not stripped.endswith(";")
            continue
        if in_assert:
            in_assert = not stripped.endswith(";")
            continue

        # Module header with its ports
        if re.match(r"^module\b", stripped):
            in_header = True
        if in_header:
            if re.search(r"\)\s*;\s*$", stripped):
                in_header = False
            continue

        # Case on a state
        if re.match(r"^(unique\s+|priority\s+)?case\s*\(", stripped):
            case_stack.append("state" in stripped)
        elif stripped.startswith("endcase") and case_stack:
            case_stack.pop()

        if SKIP_START.match(stripped) or PARAM_OVERRIDE.match(stripped):
            continue
        if DECLARATION.match(stripped) and "=" not in stripped:
            continue
        if re.match(r"^(unique\s+|priority\s+)?case\s*\(", stripped):
            continue
        generate_if = GENERATE_IF.match(stripped)
        if generate_if and not re.search(r"\b[a-z]\w*", generate_if.group(3)):
            continue
        label = CASE_LABEL.match(stripped)
        found = next(operators(stripped, label.end() if label else 0), None)
        if found is None:
            continue
        name, start, end, new = found
        old_line = raw[number - 1].strip()
        new_line = old_line[:start] + new + old_line[end:]
        kind = "control" if any(case_stack) or CONTROL_WORDS.search(stripped) else "data"
        yield number, old_line, kind, name, new_line


def read_filelist(path, root):
    files = []
    for entry in (root / path).read_text().split():
        if entry == "-f":
            continue
        if entry.endswith(".f"):
            files += read_filelist(entry, root)
        elif entry.endswith(".sv"):
            files.append(entry)
    return files


def unit_owners(root):
    """Map each RTL file to the unit test that instantiates its module nearest the testbench top."""
    modules, instances = {}, {}
    for path in root.glob("rtl/**/*.sv"):
        text = "\n".join(strip_comments(path.read_text().splitlines()))
        for name in re.findall(r"^\s*module\s+(\w+)", text, re.M):
            modules[name] = path.relative_to(root).as_posix()
        instances[path.relative_to(root).as_posix()] = set(
            re.findall(r"^\s*(\w+)\s*(?:#\s*\(|\w+\s*\()", text, re.M)
        )
    owners = {}
    for fragment in sorted(root.glob("dv/unit/*/test.mk")):
        unit = fragment.parent.name
        text = fragment.read_text()
        match = re.search(r"SIM_RUN,([^,]+),(\w+),", text)
        if not match or f"test-{unit}:" not in text:
            continue
        filelist, top = match.group(1), match.group(2)
        listed = set(read_filelist(filelist, root))
        tb_text = "\n".join((root / f).read_text() for f in read_filelist(filelist, root) if f.startswith("dv/"))
        frontier = {m for m in re.findall(r"^\s*(\w+)\s*(?:#\s*\(|\w+\s*\()", tb_text, re.M) if m in modules}
        depth, seen = 1, set()
        while frontier:
            next_frontier = set()
            for module in frontier - seen:
                seen.add(module)
                path = modules[module]
                if path not in listed:
                    continue
                best = owners.get(path)
                if best is None or (depth, len(listed)) < best[1:]:
                    owners[path] = (unit, depth, len(listed))
                next_frontier |= {m for m in instances.get(path, ()) if m in modules}
            frontier, depth = next_frontier, depth + 1
    return {path: owner[0] for path, owner in owners.items()}


def changed_lines(root, relative, since):
    """Line numbers of the file that differ from its text at commit since."""
    result = subprocess.run(
        ["git", "-C", str(root), "diff", "--no-ext-diff", "--unified=0", since, "--", relative],
        capture_output=True, text=True, check=True,
    )
    numbers = set()
    for m in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
        start, count = int(m.group(1)), int(m.group(2) or 1)
        numbers.update(range(start, start + count))
    return numbers


def seeded_bytes(seed, size=1 << 20):
    """SHA-256 of the seed and a counter, block after block."""
    blocks = (hashlib.sha256(f"{seed}:{n}".encode()).digest() for n in range(size // 32))
    return b"".join(blocks)


def shuffled(keys, seed, source):
    # A constant source (yes) makes shuf deal the sorted list out in a nearly
    # fixed interleave, so lines late in the sorted order are never reached.
    # Draws after the midamble one therefore use the hashed stream.
    if source == "yes":
        command = f"shuf --random-source=<(yes {seed})"
        result = subprocess.run(["bash", "-c", command], input="\n".join(keys) + "\n",
                                capture_output=True, text=True, check=True)
        return result.stdout.split()
    with tempfile.NamedTemporaryFile() as stream:
        stream.write(seeded_bytes(seed))
        stream.flush()
        result = subprocess.run(["shuf", f"--random-source={stream.name}"], input="\n".join(keys) + "\n",
                                capture_output=True, text=True, check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", nargs="*", help="unit tests to draw from (default: in_ci.txt)")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    parser.add_argument("--seed", default="1")
    parser.add_argument("--source", choices=["yes", "sha256"], default="yes",
                        help="random bytes for shuf: the seed repeated (earlier draws) or a hash stream of it")
    parser.add_argument("--drop", nargs="*", default=[], help="ids that do not build or whose line is gone")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--since", help="draw only from lines added or changed since this commit")
    parser.add_argument("--files", nargs="*", help="draw only from these RTL files (paths from the top)")
    parser.add_argument("--match", help="draw only from lines whose text matches this regular expression")
    parser.add_argument("--list", action="store_true", help="print the candidate pool and stop")
    args = parser.parse_args()

    root = Path(__file__).resolve().parents[2]
    table = root / args.table
    units = args.units
    if units is None:
        units = (root / "dv/mutants/in_ci.txt").read_text().split()

    rows = []
    if table.exists():
        lines = table.read_text().splitlines()
        rows = [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:] if line.strip()]
    rows = [row for row in rows if row["id"] not in args.drop]
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1

    # Candidate pool
    owners = unit_owners(root)
    pool = {}
    for folder in UNIT_DIRS:
        for path in sorted((root / "rtl" / folder).glob("*.sv")):
            relative = path.relative_to(root).as_posix()
            if relative.endswith("_pkg.sv") or owners.get(relative) not in units:
                continue
            if args.files and relative not in args.files:
                continue
            fresh = changed_lines(root, relative, args.since) if args.since else None
            for number, old, kind, name, new in candidates(path):
                if (relative, str(number)) in taken or (fresh is not None and number not in fresh):
                    continue
                if args.match and not re.search(args.match, old):
                    continue
                key = f"{relative}:{number}"
                pool[key] = dict(unit=owners[relative], file=relative, line=str(number),
                                 kind=kind, operator=name, old=old, new=new,
                                 test=f"test-{owners[relative]}")
    if args.list:
        for key, row in pool.items():
            print("\t".join([row["unit"], key, row["kind"], row["operator"], row["old"], row["new"]]))
        return 0

    # Spread each kind across the units: at most ceil(K / units) per unit
    order = shuffled(sorted(pool), args.seed, args.source)
    for kind, wanted in (("control", args.control), ("data", args.data)):
        present = sorted({row["unit"] for row in pool.values() if row["kind"] == kind})
        if not wanted or not present:
            continue
        cap, per_unit, drawn = -(-wanted // len(present)), {}, 0
        for key in order:
            row = pool[key]
            if row["kind"] != kind or per_unit.get(row["unit"], 0) >= cap:
                continue
            per_unit[row["unit"]] = per_unit.get(row["unit"], 0) + 1
            rows.append(dict(row, id=str(next_id)))
            next_id += 1
            drawn += 1
            if drawn == wanted:
                break
        if drawn < wanted:
            print(f"only {drawn} {kind} lines for {wanted} wanted", file=sys.stderr)

    with table.open("w") as out:
        out.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            out.write("\t".join(row[c].replace("\t", " ") for c in COLUMNS) + "\n")
    print(f"{len(rows)} rows in {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
