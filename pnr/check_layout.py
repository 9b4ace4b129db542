#!/usr/bin/env python3
"""Judge one unit's layout and equivalence from the flow's reports, or tabulate several."""
import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
# The requirements' clock, 360 MHz, as a period in ps
CLOCK_PERIOD_MAX = 1e6 / 360
CLOCK_RE = re.compile(r"^create_clock\s+-name\s+(\w+)\s+-period\s+([\d.]+)\s+\[get_ports \{i_clk\}\]$")
CHECK_KEYS = {"setup_ws", "setup_tns", "hold_ws", "hold_tns"}
PORT_RE = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(\S+?)\s*;")
DELAY_RE = re.compile(
    r"^set_(input|output)_delay\s+\S+\s+-clock\s+\[get_clocks \{\w+\}\]\s+-(min|max)\s+-add_delay"
    r"(?:\s+-reference_pin\s+\[get_pins \{[^}]+\}\])?\s+\[get_ports \{(.+)\}\]$"
)
LOAD_RE = re.compile(r"^set_load\s+-pin_load\s+([\d.]+)\s+\[get_ports \{(.+)\}\]$")
DRIVE_RE = re.compile(
    r"^set_driving_cell(?:\s+-library\s+\S+)?\s+-lib_cell\s+(\S+)\s+-pin\s+\{\w+\}"
    r"(?:\s+-input_transition_(?:rise|fall)\s+[\d.]+)*\s+\[get_ports \{(.+)\}\]$"
)


class Fault(Exception):
    pass


def read_lines(path):
    if not path.exists():
        raise Fault(f"missing {path}")
    return path.read_text().splitlines()


def read_checks(path):
    """The lines of the final-report hook, every one of them known."""
    checks = {}
    unrouted = []
    for line in read_lines(path):
        words = line.split()
        if len(words) == 3 and words[0] in CHECK_KEYS and words[1] in CORNERS:
            checks[(words[0], words[1])] = float(words[2])
        elif len(words) == 2 and words[0] in ("signal_nets", "unrouted_nets", "constraint_gaps"):
            checks[words[0]] = int(words[1])
        elif len(words) == 2 and words[0] == "unrouted_net":
            unrouted.append(words[1])
        else:
            raise Fault(f"{path}: unparsed line: {line}")
    needed = [(key, corner) for key in CHECK_KEYS for corner in CORNERS]
    needed += ["signal_nets", "unrouted_nets", "constraint_gaps"]
    for key in needed:
        if key not in checks:
            raise Fault(f"{path}: no {key}")
    return checks, unrouted


def port_bits(netlist, top):
    """Every bit of every port but the clock, from the routed netlist's header."""
    bits = {"input": set(), "output": set()}
    inside = False
    for line in read_lines(netlist):
        if line.startswith(f"module {top}"):
            inside = True
        elif inside and line.startswith("endmodule"):
            break
        elif inside:
            match = PORT_RE.match(line)
            if match:
                direction, high, low, name = match.groups()
                if high is None:
                    bits[direction].add(name)
                else:
                    step = 1 if int(high) >= int(low) else -1
                    for index in range(int(low), int(high) + step, step):
                        bits[direction].add(f"{name}[{index}]")
    if not inside:
        raise Fault(f"{netlist}: no module {top}")
    bits["input"].discard("i_clk")
    return bits


def port_constraints(sdc):
    """Ports that carry a min and a max delay, a load or a driving cell in the routed constraints."""
    found = {(direction, bound): set() for direction in ("input", "output") for bound in ("min", "max")}
    found["load"] = set()
    found["drive"] = set()
    found["clocks"] = []
    for line in read_lines(sdc):
        if line.startswith("create_clock"):
            match = CLOCK_RE.match(line)
            if not match:
                raise Fault(f"{sdc}: unparsed line: {line}")
            found["clocks"].append((match[1], float(match[2])))
        elif line.startswith(("set_input_delay", "set_output_delay")):
            match = DELAY_RE.match(line)
            if not match:
                raise Fault(f"{sdc}: unparsed line: {line}")
            direction, bound, port = match.groups()
            found[(direction, bound)].add(port)
        elif line.startswith("set_load"):
            match = LOAD_RE.match(line)
            if not match:
                raise Fault(f"{sdc}: unparsed line: {line}")
            if float(match[1]) > 0:
                found["load"].add(match[2])
        elif line.startswith("set_driving_cell"):
            match = DRIVE_RE.match(line)
            if not match:
                raise Fault(f"{sdc}: unparsed line: {line}")
            found["drive"].add(match[2])
    return found


def judge(work):
    unit = work.name
    results = work / "results/asap7" / unit / "base"
    reports = work / "reports/asap7" / unit / "base"
    logs = work / "logs/asap7" / unit / "base"
    faults = []

    route = json.loads("\n".join(read_lines(logs / "5_2_route.json")))
    final = json.loads("\n".join(read_lines(logs / "6_report.json")))
    for key in ("detailedroute__route__drc_errors", "detailedroute__antenna__violating__nets"):
        if key not in route:
            raise Fault(f"{logs / '5_2_route.json'}: no {key}")
    drc_lines = [line for line in read_lines(reports / "5_route_drc.rpt") if line.strip()]
    drc = route["detailedroute__route__drc_errors"]
    if drc or drc_lines:
        faults.append(f"{drc} router DRC violations")
    if route["detailedroute__antenna__violating__nets"]:
        faults.append(f"{route['detailedroute__antenna__violating__nets']} nets with antenna violations")

    checks, unrouted = read_checks(reports / "6_checks.rpt")
    if checks["unrouted_nets"]:
        faults.append(f"{checks['unrouted_nets']} unrouted nets, such as {' '.join(unrouted[:3])}")
    if checks["constraint_gaps"]:
        faults.append("ports without delays or unconstrained endpoints (flow.log, check_setup)")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            slack = checks[(f"{check}_ws", corner)]
            if slack < 0:
                faults.append(f"{check} slack {slack} ps at {corner}")

    bits = port_bits(results / "6_final.v", unit)
    constraints = port_constraints(results / "6_final.sdc")
    if len(constraints["clocks"]) != 1:
        faults.append(f"{len(constraints['clocks'])} clocks on i_clk in the routed constraints, not one")
    for name, period in constraints["clocks"]:
        if period > CLOCK_PERIOD_MAX:
            faults.append(f"clock {name} of {period} ps is slower than 360 MHz")
    for direction in ("input", "output"):
        for bound in ("min", "max"):
            missing = bits[direction] - constraints[(direction, bound)]
            if missing:
                faults.append(f"{len(missing)} {direction}s without a {bound} delay, such as {sorted(missing)[0]}")
    for direction, key, name in (("input", "drive", "driving cell"), ("output", "load", "load")):
        missing = bits[direction] - constraints[key]
        if missing:
            faults.append(f"{len(missing)} {direction}s without a {name}, such as {sorted(missing)[0]}")

    verdicts = []
    for proof in ("rtl", "layout"):
        exit_file = work / "equiv" / proof / "exit_code"
        code = read_lines(exit_file)[0].strip() if exit_file.exists() else "missing"
        verdicts.append({"0": "equivalent", "1": "not equivalent", "2": "no answer"}.get(code, f"not run ({code})"))
        if code != "0":
            faults.append(f"equivalence, {proof} proof: {verdicts[-1]}")
    verdict = "equivalent" if verdicts == ["equivalent", "equivalent"] else " / ".join(verdicts)

    metrics = {}
    for key, name in (
        ("finish__design__instance__area", "area"),
        ("finish__design__instance__utilization", "utilization"),
        ("finish__design__instance__count__stdcell", "cells"),
        ("finish__design__instance__count__macros", "macros"),
    ):
        if key not in final:
            raise Fault(f"{logs / '6_report.json'}: no {key}")
        metrics[name] = final[key]
    metrics["cells"] -= final.get("finish__design__instance__count__class:tap_cell", 0)
    return {
        "unit": unit,
        **metrics,
        "setup_wc": checks[("setup_ws", "WC")],
        "setup_bc": checks[("setup_ws", "BC")],
        "hold_wc": checks[("hold_ws", "WC")],
        "hold_bc": checks[("hold_ws", "BC")],
        "drc": drc,
        "equivalence": verdict,
        "faults": faults,
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", action="store_true", help="print a table of the units, fail if any fails")
    parser.add_argument("work", type=Path, nargs="+", help="the layout folder of a unit")
    args = parser.parse_args()

    failed = False
    rows = []
    for work in args.work:
        try:
            result = judge(work)
        except (Fault, ValueError, json.JSONDecodeError) as error:
            result = {"unit": work.name, "faults": [str(error)]}
        (work / "result.json").parent.mkdir(parents=True, exist_ok=True)
        (work / "result.json").write_text(json.dumps(result, indent=1) + "\n")
        failed |= bool(result["faults"])
        rows.append(result)

    if args.table:
        print(f"{'unit':16} {'area um2':>10} {'util':>5} {'cells':>8} {'macros':>6} "
              f"{'setup WC':>9} {'setup BC':>9} {'hold WC':>8} {'hold BC':>8} {'DRC':>4}  equivalence  verdict")
        for row in rows:
            if "area" not in row:
                print(f"{row['unit']:16} FAIL {row['faults'][0]}")
                continue
            print(f"{row['unit']:16} {row['area']:10.0f} {row['utilization']:5.2f} {row['cells']:8d} "
                  f"{row['macros']:6d} {row['setup_wc']:9.1f} {row['setup_bc']:9.1f} {row['hold_wc']:8.1f} "
                  f"{row['hold_bc']:8.1f} {row['drc']:4d}  "
                  f"{row['equivalence']:12} {'FAIL ' + '; '.join(row['faults']) if row['faults'] else 'pass'}")
    else:
        for row in rows:
            for fault in row["faults"]:
                print(f"FAIL {row['unit']}: {fault}")
            if not row["faults"]:
                print(f"PASS {row['unit']}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
