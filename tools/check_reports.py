#!/usr/bin/env python3
"""Reads the synthesis and static timing reports of one top and prints its figures.

Fails on a missing report or section, a line it does not understand, or a
negative setup slack (the synthesis estimate or setup at the slow corner).
Hold at the fast corner is printed but left to layout's repair, which the
layout check then holds to zero on the routed parasitics.
"""

import argparse
import re
import sys
from pathlib import Path

MEMORY_FLOP_MAX_BITS = 4096
MACRO_RE = re.compile(r"^(fakeram7|fakeregfile)_(\d+)x(\d+)$")
# Synthesis reads a port delay's reference pin as the clock itself, which is
# the same time while the clock has no ideal latency, and warns on each such
# delay. Static timing follows the reference pin in full.
REFERENCE_PIN_RE = re.compile(
    r"^Warning: \[SDC-002\] \S+\.sdc:\d+: set_(input|output)_delay: "
    r"-reference_pin is read as the clock at that pin$")
# A kept register copy that drives an output of the top directly is one net
# with that port, so the netlist names the net after the port. This happens
# only where a unit is its own top (the ingress buffer's copies for the sync
# units) and changes no logic.
KEPT_PORT_NET_RE = re.compile(
    r"^Warning: \[OUT-027\] the kept wire \S+ of \S+ is one net with the port \S+, "
    r"and its name goes( \(\d+ more of its bits too\))?$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def unparsed(path, number, line):
    raise ReportError(f"{path}:{number}: unparsed line: {line!r}")


def parse_log(path):
    """Synthesis log: the notes on cells, area and the estimated slack."""
    figures = {}
    known = re.compile(
        r"^(generated-by: |Note: \[(BASE-0(08|09|10)|FLOW-0(41|42|44|50|51)|PROOF-001)\] )")
    for number, line in enumerate(read_lines(path), 1):
        if match := re.match(
                r"^Note: \[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
                r"the clock of (\d+) ps is (met with|missed by) (-?\d+) ps", line):
            figures["cells"] = int(match[1])
            figures["registers"] = int(match[2])
            figures["area"] = float(match[3])
            figures["period"] = int(match[4])
            margin = int(match[6])
            figures["estimate_slack"] = margin if match[5] == "met with" else -margin
        elif match := re.match(r"^Note: \[FLOW-046\] the latest path runs from (\S+) to (\S+);",
                               line):
            figures["estimate_from"] = match[1]
            figures["estimate_to"] = match[2]
        elif REFERENCE_PIN_RE.match(line) or KEPT_PORT_NET_RE.match(line):
            continue
        elif line.startswith("ERROR") or line.startswith("Warning"):
            raise ReportError(f"{path}:{number}: {line}")
        elif not known.match(line):
            unparsed(path, number, line)
    for key in ("cells", "estimate_slack", "estimate_to"):
        if key not in figures:
            raise ReportError(f"{path}: no FLOW-040 or FLOW-046 note")
    return figures


def parse_results(path):
    figures = {}
    for number, line in enumerate(read_lines(path), 1):
        if line.startswith("# generated-by"):
            continue
        if match := re.match(r"^(cells|registers) (\d+)$", line):
            figures[match[1]] = int(match[2])
        elif match := re.match(r"^(area|worst slack|total negative slack) (-?[\d.]+)$", line):
            figures[match[1]] = float(match[2])
        elif re.match(r"^(cpu [\d.]+ s|peak memory \d+ MB)$", line):
            continue
        elif line.startswith("slacks are by ideal clocks"):
            continue
        else:
            unparsed(path, number, line)
    for key in ("cells", "registers", "area"):
        if key not in figures:
            raise ReportError(f"{path}: no {key} line")
    return figures


def parse_memories(path):
    """Arrays kept as flops: each must stay within the flop limit."""
    memories = []
    pattern = re.compile(r"^(\S+) (\S+): (\d+) x (\d+) = (\d+) bits, .*ports$")
    lines = read_lines(path)
    if not lines or not lines[0].startswith("# generated-by"):
        raise ReportError(f"{path}: no head line")
    for number, line in enumerate(lines[1:], 2):
        match = pattern.match(line)
        if not match:
            unparsed(path, number, line)
        bits = int(match[5])
        if bits != int(match[3]) * int(match[4]):
            raise ReportError(f"{path}:{number}: size does not add up")
        if bits > MEMORY_FLOP_MAX_BITS:
            raise ReportError(f"{path}:{number}: {match[2]} keeps {bits} bits in flops")
        memories.append((match[2], bits))
    return memories


def parse_cells(path):
    """Cell usage of the top: macro count and macro bits."""
    macros = {}
    top_seen = False
    for number, line in enumerate(read_lines(path), 1):
        if re.match(r"^=== \S+ ===$", line):
            if top_seen:
                raise ReportError(f"{path}:{number}: more than one module")
            top_seen = True
        elif not line.strip():
            continue
        elif re.match(r"^\s+\d+\s+- (ports|port bits)$", line):
            continue
        elif re.match(r"^\s+\d+\s+[\d.]+ cells$", line):
            continue
        elif re.match(r"^\s+Chip area for module '\\?\S+': [\d.]+$", line):
            continue
        elif re.match(r"^\s+of which used for sequential elements: [\d.]+ \([\d.]+%\)$", line):
            continue
        elif match := re.match(r"^\s+(\d+)\s+[\d.]+\s+(\S+)$", line):
            if macro := MACRO_RE.match(match[2]):
                macros[match[2]] = (int(match[1]), int(macro[2]) * int(macro[3]))
        else:
            unparsed(path, number, line)
    if not top_seen:
        raise ReportError(f"{path}: no module section")
    return macros


def parse_self_check(path):
    lines = read_lines(path)
    for line in lines:
        if match := re.match(r"^self-check (proved|simulated|open)$", line):
            return match[1]
    raise ReportError(f"{path}: no self-check line")


def parse_sta_summary(path, check, corner):
    figures = {}
    for number, line in enumerate(read_lines(path), 1):
        if match := re.match(r"^(corner|top) (\S+)$", line):
            figures[match[1]] = match[2]
        elif match := re.match(rf"^{check}_(wns|tns) (-?[\d.]+)$", line):
            figures[match[1]] = float(match[2])
        elif match := re.match(r"^max_(slew|capacitance)_violations (\d+)$", line):
            figures[match[1]] = int(match[2])
        else:
            unparsed(path, number, line)
    if (figures.get("corner") != corner
            or not {"wns", "tns", "slew", "capacitance"} <= figures.keys()):
        raise ReportError(f"{path}: incomplete {check} summary at {corner}")
    return figures


def parse_sta_log(path):
    """Timing session log: only the libraries' known warnings may appear."""
    for number, line in enumerate(read_lines(path), 1):
        if re.match(r"^Warning 1212: \S+ line \d+, timing group from output port\.$", line):
            continue
        unparsed(path, number, line)


def parse_constraint_check(path):
    """check_setup: no unclocked register, unconstrained end, loop or clock fault."""
    lines = [line for line in read_lines(path) if line.strip()]
    if lines:
        raise ReportError(f"{path}: constraint check found: {lines[0]}")


def worst_endpoint(path):
    for line in read_lines(path):
        if match := re.match(r"^Endpoint: (\S+)", line):
            return match[1]
    if any("No paths found" in line for line in read_lines(path)):
        return None
    raise ReportError(f"{path}: no path")


def unit_of(name):
    levels = name.split(".")
    units = [level for level in levels[:-1] if level.startswith("u_")]
    return ".".join(units[:2]) if units else "(top)"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("folder", type=Path, help="synthesis folder of one top")
    args = parser.parse_args()
    folder = args.folder
    reports = folder / "reports"
    failures = []

    try:
        log = parse_log(folder / "synth.log")
        results = parse_results(reports / "results.rpt")
        memories = parse_memories(reports / "memories.rpt")
        macros = parse_cells(reports / "cells.rpt")
        self_check = parse_self_check(reports / "self_check.rpt")
        setup = parse_sta_summary(reports / "sta_setup_ss.sum", "setup", "ss")
        hold = parse_sta_summary(reports / "sta_hold_ff.sum", "hold", "ff")
        for corner in ("ss", "ff"):
            parse_sta_log(folder / f"sta_{corner}.log")
            parse_constraint_check(reports / f"sta_constraints_{corner}.txt")
        setup_end = worst_endpoint(reports / "sta_setup_ss.rpt")
        hold_end = worst_endpoint(reports / "sta_hold_ff.rpt")
    except ReportError as error:
        print(f"check_reports: {error}", file=sys.stderr)
        return 1

    if log["cells"] != results["cells"] or log["registers"] != results["registers"]:
        failures.append("cell counts of the log and of the results differ")

    macro_count = sum(count for count, _ in macros.values())
    macro_bits = sum(count * bits for count, bits in macros.values())
    flop_memory_bits = sum(bits for _, bits in memories)

    print(f"top                        {setup['top']}")
    print(f"cells                      {log['cells']}")
    print(f"registers                  {log['registers']}")
    print(f"area                       {log['area']:.1f} um2")
    for name, (count, bits) in sorted(macros.items()):
        print(f"macro {name:<20} {count} x {bits} bits")
    print(f"macros                     {macro_count}, {macro_bits} bits")
    print(f"arrays kept as flops       {len(memories)}, {flop_memory_bits} bits")
    print(f"setup, synthesis estimate  {log['estimate_slack']} ps at {log['period']} ps, "
          f"latest path in {unit_of(log['estimate_to'])} (to {log['estimate_to']})")
    print(f"setup, slow corner (SS)    WNS {setup['wns']:.1f} ps, TNS {setup['tns']:.1f} ps"
          + (f", worst end in {unit_of(setup_end)} ({setup_end})" if setup_end else ""))
    print(f"hold, fast corner (FF)     WNS {hold['wns']:.1f} ps, TNS {hold['tns']:.1f} ps"
          + (f", worst end in {unit_of(hold_end)} ({hold_end})" if hold_end else ""))
    print(f"pins over the slew limit   {setup['slew']} at SS, {hold['slew']} at FF")
    print(f"pins over the load limit   {setup['capacitance']} at SS, {hold['capacitance']} at FF")
    print(f"synthesis self-check       {self_check}")

    if log["estimate_slack"] < 0:
        failures.append(f"synthesis estimate misses the clock by {-log['estimate_slack']} ps")
    if setup["wns"] < 0:
        failures.append(f"setup slack at the slow corner is {setup['wns']:.1f} ps")
    if hold["wns"] < 0:
        print(f"NOTE hold slack at the fast corner is {hold['wns']:.1f} ps before layout, "
              "left to layout's repair")
    for failure in failures:
        print(f"FAIL {failure}")
    if failures:
        return 1
    print("PASS synthesis reports")
    return 0


if __name__ == "__main__":
    sys.exit(main())
