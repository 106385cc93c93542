#!/usr/bin/env python3
import hashlib
import json
import math
import re
import sys
from pathlib import Path

import synth_files

NUMBER = r"-?[0-9]+(?:\.[0-9]+)?(?:[eE][+-]?[0-9]+)?"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
CLOCK = "clk"
CLOCK_PERIOD = 3000.0  # ps, 333 MHz
# OpenSTA gives a check with no timed path an infinite slack (1e30 s, written in picoseconds), so
# a worst slack of a second or more means that nothing was timed.
UNTIMED_SLACK = 1e12
# Physical-only cells and the RAM macros are left out of the cell count and area.
UNCOUNTED_CELLS = ("Fill cell", "Tap cell", "Antenna cell", "Macro")
# The output gates of the top level, whose run times rst_n to every output
PORT_GATE = "asd_port_gate"


class ReportError(Exception):
    pass


def read_runs(list_path):
    runs = []
    for line in list_path.read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if len(fields) < 3:
            raise ReportError(f"line '{line}' of {list_path.name} has no module or file list")
        runs.append((fields[0], fields[1], fields))
    return runs


# RUN STAMP
# A layout writes the line of the run list it is made from into its folder before it starts, with
# a digest of its file list, of each file that its synthesis reads, of its floorplan and of every
# file the floorplan includes, so that the folder of an older layout (of other RTL, parameters or
# floorplan) is not read as the present one. File lists name their files from the root of the repository,
# the folder above the run list's own.
STAMP = "run.txt"
INCLUDE = re.compile(r"\s*(?:-include|sinclude|include)\s+([^#]*)")
SYN_DIR = re.compile(r"\$[({]SYN_DIR[)}]/")
SYN_DIR_FILE = re.compile(r"\$[({]SYN_DIR[)}]/([^\s$]+)")


# The flow reads a floorplan from its own folder, so an include must name its file from
# $(SYN_DIR) to be found in the repository. A script that a floorplan names from $(SYN_DIR), such
# as its macro placement or power grid, is part of the layout too.
def floorplan_files(repo, name, seen=None):
    seen = [] if seen is None else seen
    if name in seen:
        return seen
    seen.append(name)
    path = repo / name
    if not path.is_file():
        raise ReportError(f"floorplan {name} missing")
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0]
        match = INCLUDE.match(line)
        if not match:
            for script in SYN_DIR_FILE.findall(line):
                script = "syn/" + script
                if ".." in Path(script).parts or not (repo / script).is_file():
                    raise ReportError(f"file {script} named by {name} missing")
                if script not in seen:
                    seen.append(script)
            continue
        for word in match.group(1).split():
            included = SYN_DIR.sub("syn/", word, count=1)
            if not SYN_DIR.match(word) or "$" in included or ".." in Path(included).parts:
                raise ReportError(f"include {word} of {name} is not a file under $(SYN_DIR)")
            floorplan_files(repo, included, seen)
    return seen


def stamp_sources(repo, run, fields):
    file_list = repo / fields[2]
    if not file_list.is_file():
        raise ReportError(f"file list {fields[2]} missing")
    sources = synth_files.synthesized(file_list)
    floorplan = f"syn/floorplan/{run}.mk"
    floorplans = floorplan_files(repo, floorplan) if (repo / floorplan).is_file() else []
    return sources, [fields[2]] + sources + floorplans


def stamp_lines(repo, run, fields, names=None):
    lines = ["line " + " ".join(fields)]
    for name in names or stamp_sources(repo, run, fields)[1]:
        path = repo / name
        if not path.is_file():
            raise ReportError(f"source {name} missing")
        lines.append(f"file {name} {hashlib.sha256(path.read_bytes()).hexdigest()}")
    return lines


def read_stamp(path):
    lines = path.read_text().splitlines()
    if not lines or not lines[0].startswith("line "):
        raise ReportError(f"{path.name} does not begin with the line of its run")
    digests = {}
    for text in lines[1:]:
        match = re.fullmatch(r"file (\S+) ([0-9a-f]{64})", text)
        if not match:
            raise ReportError(f"unparsed line in {path.name}: '{text}'")
        digests[match.group(1)] = match.group(2)
    return lines[0], digests


def stale_sources(path, repo, run, fields):
    line, digests = read_stamp(path)
    present = stamp_lines(repo, run, fields)
    if line != present[0]:
        return f"laid out from the line '{line[5:]}'"
    current = dict(text.split()[1:] for text in present[1:])
    changed = sorted(name for name in set(digests) | set(current)
                     if digests.get(name) != current.get(name))
    if changed:
        more = f" and {len(changed) - 3} more" if len(changed) > 3 else ""
        return f"laid out from other sources ({', '.join(changed[:3])}{more})"
    return None


# CORNER TIMING, RESET ASSERTION, UNROUTED AND OPEN NETS
def read_checks(path):
    checks = {"slack": {}, "paths": [], "nets": None, "unrouted": None, "open": None, "clocks": {},
              "constraints": [], "constraint_warnings": None, "reset_ports": None,
              "reset_reached": None, "reset_handshakes": None, "reset_handshakes_reached": None,
              "reset_slack": {}, "reset_paths": [], "gate_outputs": None, "gate_slack": {},
              "gate_reached": {}, "gate_paths": []}
    recovery_removal = None
    preset_clear = None
    corner = "|".join(CORNERS)
    for line in path.read_text().splitlines():
        text = line.strip()
        if not text:
            continue
        match = re.fullmatch(r"recovery_removal_checks ([01])", text)
        if match:
            recovery_removal = match.group(1) == "1"
            continue
        match = re.fullmatch(r"preset_clear_arcs ([01])", text)
        if match:
            preset_clear = match.group(1) == "1"
            continue
        match = re.fullmatch(rf"clock (\S+) period ({NUMBER})", text)
        if match:
            if match.group(1) in checks["clocks"]:
                raise ReportError(f"two lines for clock {match.group(1)} in {path.name}")
            checks["clocks"][match.group(1)] = float(match.group(2))
            continue
        match = re.fullmatch(r"constraint ([0-9]+) (\S.*)", text)
        if match:
            checks["constraints"].append((int(match.group(1)), match.group(2)))
            continue
        match = re.fullmatch(r"constraint_warnings ([0-9]+)", text)
        if match:
            if checks["constraint_warnings"] is not None:
                raise ReportError(f"two constraint warning counts in {path.name}")
            checks["constraint_warnings"] = int(match.group(1))
            continue
        match = re.fullmatch(rf"corner ({corner}) (setup|hold) worst ({NUMBER}) total ({NUMBER})",
                             text)
        if match:
            key = (match.group(1), match.group(2))
            if key in checks["slack"]:
                raise ReportError(f"two lines for {key[0]} {key[1]} in {path.name}")
            checks["slack"][key] = (float(match.group(3)), float(match.group(4)))
            continue
        match = re.fullmatch(rf"path ({corner}) (setup|hold) ({NUMBER}) (\S+) (\S+) (\S+)", text)
        if match:
            checks["paths"].append({
                "corner": match.group(1), "check": match.group(2), "slack": float(match.group(3)),
                "role": match.group(4).replace("_", " "), "start": match.group(5),
                "end": match.group(6)})
            continue
        match = re.fullmatch(r"reset_assertion ports ([0-9]+) reached ([0-9]+)", text)
        if match:
            if checks["reset_ports"] is not None:
                raise ReportError(f"two reset assertion counts in {path.name}")
            checks["reset_ports"] = int(match.group(1))
            checks["reset_reached"] = int(match.group(2))
            continue
        match = re.fullmatch(r"reset_assertion handshakes ([0-9]+) reached ([0-9]+)", text)
        if match:
            if checks["reset_handshakes"] is not None:
                raise ReportError(f"two reset assertion handshake counts in {path.name}")
            checks["reset_handshakes"] = int(match.group(1))
            checks["reset_handshakes_reached"] = int(match.group(2))
            continue
        match = re.fullmatch(rf"reset_assertion ({corner}) (setup|hold) worst ({NUMBER})", text)
        if match:
            key = (match.group(1), match.group(2))
            if key in checks["reset_slack"]:
                raise ReportError(f"two reset assertion lines for {key[0]} {key[1]} in {path.name}")
            checks["reset_slack"][key] = float(match.group(3))
            continue
        match = re.fullmatch(rf"reset_path ({corner}) (setup|hold) ({NUMBER}) (\S+) (\S+)", text)
        if match:
            checks["reset_paths"].append({
                "corner": match.group(1), "check": match.group(2), "slack": float(match.group(3)),
                "clear": match.group(4), "end": match.group(5)})
            continue
        match = re.fullmatch(r"port_gate outputs ([0-9]+)", text)
        if match:
            if checks["gate_outputs"] is not None:
                raise ReportError(f"two port gate output counts in {path.name}")
            checks["gate_outputs"] = int(match.group(1))
            continue
        match = re.fullmatch(rf"port_gate ({corner}) (setup|hold) worst ({NUMBER}) reached ([0-9]+)",
                             text)
        if match:
            key = (match.group(1), match.group(2))
            if key in checks["gate_slack"]:
                raise ReportError(f"two port gate lines for {key[0]} {key[1]} in {path.name}")
            checks["gate_slack"][key] = float(match.group(3))
            checks["gate_reached"][key] = int(match.group(4))
            continue
        match = re.fullmatch(rf"port_gate_path ({corner}) (setup|hold) ({NUMBER}) (\S+)", text)
        if match:
            checks["gate_paths"].append({
                "corner": match.group(1), "check": match.group(2), "slack": float(match.group(3)),
                "end": match.group(4)})
            continue
        match = re.fullmatch(r"nets ([0-9]+) unrouted ([0-9]+)", text)
        if match:
            if checks["nets"] is not None:
                raise ReportError(f"two net counts in {path.name}")
            checks["nets"] = int(match.group(1))
            checks["unrouted"] = int(match.group(2))
            continue
        match = re.fullmatch(r"open_nets ([0-9]+)", text)
        if match:
            if checks["open"] is not None:
                raise ReportError(f"two open net counts in {path.name}")
            checks["open"] = int(match.group(1))
            continue
        raise ReportError(f"unparsed line in {path.name}: '{text}'")

    if recovery_removal is not True:
        raise ReportError(f"recovery and removal checks are not enabled in {path.name}")
    if preset_clear is None:
        raise ReportError(f"no preset and clear arc setting in {path.name}")
    if preset_clear:
        raise ReportError(f"corner timing with the preset and clear arcs enabled in {path.name}")
    if CLOCK not in checks["clocks"]:
        raise ReportError(f"no clock {CLOCK} in {path.name}")
    if checks["constraint_warnings"] is None:
        raise ReportError(f"no constraint check in {path.name}")
    listed = sum(count for count, _ in checks["constraints"])
    if listed != checks["constraint_warnings"]:
        raise ReportError(f"constraint warnings in {path.name} add up to {listed}, "
                          f"not {checks['constraint_warnings']}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in checks["slack"]:
                raise ReportError(f"no {check} slack at {corner} in {path.name}")
            if abs(checks["slack"][(corner, check)][0]) >= UNTIMED_SLACK:
                raise ReportError(f"no timed {check} path at {corner} in {path.name}")
    read_reset_assertion(checks, path)
    if checks["nets"] is None:
        raise ReportError(f"no net count in {path.name}")
    if checks["nets"] == 0:
        raise ReportError(f"no signal nets in {path.name}")
    if checks["open"] is None:
        raise ReportError(f"no open net count in {path.name}")
    return checks


# RESET ASSERTION
# The paths from rst_n through the clear pins to the block's output ports are timed only where
# the run has such ports. A port count without one reached means that the clear arcs were not
# timed at all.
def read_reset_assertion(checks, path):
    ports, reached = checks["reset_ports"], checks["reset_reached"]
    if ports is None:
        raise ReportError(f"no reset assertion count in {path.name}")
    if reached > ports:
        raise ReportError(f"{reached} of {ports} block output ports reached from rst_n in "
                          f"{path.name}")
    handshakes, handshakes_reached = checks["reset_handshakes"], checks["reset_handshakes_reached"]
    if handshakes is None:
        raise ReportError(f"no reset assertion handshake count in {path.name}")
    if handshakes > ports:
        raise ReportError(f"{handshakes} handshake ports of {ports} block output ports in "
                          f"{path.name}")
    if handshakes_reached != handshakes:
        raise ReportError(f"{handshakes_reached} of {handshakes} handshake ports reached from rst_n "
                          f"in {path.name}")
    if ports == 0:
        if checks["reset_slack"] or checks["reset_paths"]:
            raise ReportError(f"reset assertion slack without block output ports in {path.name}")
        return
    if reached == 0:
        raise ReportError(f"none of {ports} block output ports reached from rst_n through a "
                          f"clear pin in {path.name}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in checks["reset_slack"]:
                raise ReportError(f"no reset assertion {check} slack at {corner} in {path.name}")
            if abs(checks["reset_slack"][(corner, check)]) >= UNTIMED_SLACK:
                raise ReportError(f"no timed reset assertion {check} path at {corner} in "
                                  f"{path.name}")


# PORT GATE
# The run of the port gates must time the fall of rst_n to each of its outputs at every corner,
# and no other run writes the section.
def read_port_gate(checks, module, path):
    lines = checks["gate_outputs"] is not None or checks["gate_slack"] or checks["gate_paths"]
    if module != PORT_GATE:
        if lines:
            raise ReportError(f"port gate section in {path.name} of a run of {module}")
        return
    outputs = checks["gate_outputs"]
    if outputs is None:
        raise ReportError(f"no port gate section in {path.name}")
    if outputs == 0:
        raise ReportError(f"no port gate outputs in {path.name}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in checks["gate_slack"]:
                raise ReportError(f"no port gate {check} slack at {corner} in {path.name}")
            if checks["gate_reached"][(corner, check)] > outputs:
                raise ReportError(f"{checks['gate_reached'][(corner, check)]} of {outputs} port "
                                  f"gate outputs reached in {path.name}")


def port_gate_failures(checks):
    failures = []
    outputs = checks["gate_outputs"]
    for corner in CORNERS:
        for check in CHECKS:
            reached = checks["gate_reached"][(corner, check)]
            worst = checks["gate_slack"][(corner, check)]
            if reached < outputs:
                failures.append(f"{reached} of {outputs} port gate outputs reached from rst_n "
                                f"for {check} at {corner}")
            if abs(worst) >= UNTIMED_SLACK:
                failures.append(f"no timed port gate {check} path at {corner}")
            elif math.copysign(1.0, worst) < 0:
                failures.append(f"negative port gate {check} slack at {corner}")
    return failures


# CELL USAGE
# The final report lists the cells by type, with a count and an area per line, up to Total.
def read_cell_usage(path):
    lines = path.read_text().splitlines()
    starts = [index for index, line in enumerate(lines) if line.startswith("Cell type report:")]
    if len(starts) != 1:
        raise ReportError(f"{len(starts)} cell type reports in {path.name}, expected one")
    usage = {}
    for line in lines[starts[0] + 1:]:
        text = line.strip()
        match = re.fullmatch(rf"(\S+(?: \S+)*)\s+([0-9]+)\s+({NUMBER})", text)
        if not match:
            raise ReportError(f"unparsed line in the cell type report of {path.name}: '{text}'")
        usage[match.group(1)] = (int(match.group(2)), float(match.group(3)))
        if match.group(1) == "Total":
            break
    if "Total" not in usage:
        raise ReportError(f"no total in the cell type report of {path.name}")
    parts = sum(count for name, (count, _) in usage.items() if name != "Total")
    if parts != usage["Total"][0]:
        raise ReportError(f"cell types in {path.name} add up to {parts}, not {usage['Total'][0]}")
    return usage


# DETAILED ROUTE VIOLATIONS
# Each violation opens with its type, followed by the shapes it involves.
DRC_DETAIL = (r"srcs:.*", r"comment:.*", r"congestion information:.*",
              rf"bbox = \( ?{NUMBER}, {NUMBER} ?\) - \( ?{NUMBER}, {NUMBER} ?\) on Layer \S+")


def read_drc(path, log_path):
    count = 0
    for line in path.read_text().splitlines():
        text = line.strip()
        if not text:
            continue
        if text.startswith("violation type:"):
            count += 1
        elif not any(re.fullmatch(pattern, text) for pattern in DRC_DETAIL):
            raise ReportError(f"unparsed line in {path.name}: '{text}'")

    # The report is empty when the router ends clean, so its count is compared with the log.
    logged = re.findall(r"\[INFO DRT-0199\]\s+Number of violations = ([0-9]+)\.",
                        log_path.read_text())
    if not logged:
        raise ReportError(f"no violation count in {log_path.name}")
    if int(logged[-1]) != count:
        raise ReportError(f"{path.name} lists {count} violations and {log_path.name} "
                          f"{logged[-1]}")
    return count


def run_figures(home, repo, run, fields):
    module = fields[1]
    work = home / run
    if not work.is_dir():
        raise ReportError(f"not run, {work} missing")
    logs = work / "logs" / "asap7" / module / "base"
    reports = work / "reports" / "asap7" / module / "base"
    paths = {
        "metrics": logs / "6_report.json",
        "final": logs / "6_report.log",
        "checks": reports / "6_checks.rpt",
        "drc": reports / "5_route_drc.rpt",
        "route": logs / "5_2_route.log",
        "stamp": work / STAMP,
    }
    for path in paths.values():
        if not path.exists():
            raise ReportError(f"{path} missing")

    try:
        metrics = json.loads(paths["metrics"].read_text())
    except ValueError as error:
        raise ReportError(f"{paths['metrics'].name} is not JSON: {error}")
    names = {"utilization": "finish__design__instance__utilization",
             "macros": "finish__design__instance__count__macros"}
    values = {}
    for key, name in names.items():
        if name not in metrics:
            raise ReportError(f"no {name} in {paths['metrics'].name}")
        try:
            values[key] = float(metrics[name])
        except (TypeError, ValueError):
            raise ReportError(f"{name} in {paths['metrics'].name} is not a number: "
                              f"'{metrics[name]}'")

    usage = read_cell_usage(paths["final"])
    uncounted = [usage.get(name, (0, 0.0)) for name in UNCOUNTED_CELLS]
    cells = usage["Total"][0] - sum(count for count, _ in uncounted)
    area = usage["Total"][1] - sum(area for _, area in uncounted)
    macros = int(values["macros"])
    if usage.get("Macro", (0, 0.0))[0] != macros:
        raise ReportError(f"{paths['final'].name} and {paths['metrics'].name} differ in the "
                          f"number of macros")
    checks = read_checks(paths["checks"])
    read_port_gate(checks, module, paths["checks"])
    drc = read_drc(paths["drc"], paths["route"])

    figures = {"cells": cells, "macros": macros, "area": area,
               "utilization": 100.0 * values["utilization"], "drc": drc,
               "unrouted": checks["unrouted"], "nets": checks["nets"],
               "slack": checks["slack"], "paths": checks["paths"],
               "reset_ports": checks["reset_ports"], "reset_reached": checks["reset_reached"],
               "reset_slack": checks["reset_slack"], "reset_paths": checks["reset_paths"],
               "gate_paths": checks["gate_paths"]}
    failures = []
    # The reset columns of the port gate run give its paths from rst_n to the outputs
    if module == PORT_GATE:
        figures.update(reset_ports=checks["gate_outputs"],
                       reset_reached=min(checks["gate_reached"].values()),
                       reset_slack=checks["gate_slack"])
        failures += port_gate_failures(checks)
    if drc:
        failures.append(f"{drc} DRC violations")
    if checks["unrouted"]:
        failures.append(f"{checks['unrouted']} unrouted nets")
    if checks["open"]:
        failures.append(f"{checks['open']} open nets")
    for name, period in checks["clocks"].items():
        if name == CLOCK and period != CLOCK_PERIOD:
            failures.append(f"clock {name} at {period:.1f} ps, not {CLOCK_PERIOD:.1f} ps")
        elif name != CLOCK:
            failures.append(f"clock {name} besides {CLOCK}")
    if checks["constraint_warnings"]:
        kinds = ", ".join(f"{count} {kind}" for count, kind in checks["constraints"])
        failures.append(f"{checks['constraint_warnings']} constraint warnings ({kinds})")
    # The slack is printed to 0.1 ps, so a slack just below zero reads as -0.0 and is kept
    # negative by its sign.
    for (corner, check), (worst, _) in checks["slack"].items():
        if math.copysign(1.0, worst) < 0:
            failures.append(f"negative {check} slack at {corner}")
    for (corner, check), worst in checks["reset_slack"].items():
        if math.copysign(1.0, worst) < 0:
            failures.append(f"negative reset assertion {check} slack at {corner}")
    stale = stale_sources(paths["stamp"], repo, run, fields)
    if stale:
        failures.append(stale)
    figures["failures"] = failures
    return figures


def ns(picoseconds):
    return f"{picoseconds / 1000:+.3f}"


def write_stamp(home, repo, list_path, runs, run):
    try:
        fields = next(fields for name, _, fields in runs if name == run)
        sources, names = stamp_sources(repo, run, fields)
        text = "\n".join(stamp_lines(repo, run, fields, names)) + "\n"
    except StopIteration:
        print(f"pnr-report: no run {run} in {list_path} FAIL")
        return 1
    except ReportError as error:
        print(f"pnr-report {run}: {error} FAIL")
        return 1
    (home / run).mkdir(parents=True, exist_ok=True)
    (home / run / STAMP).write_text(text)
    # The layout is given exactly the sources of its stamp.
    print(" ".join(str(repo / name) for name in sources))
    return 0


def main():
    stamp = len(sys.argv) > 1 and sys.argv[1] == "--stamp"
    arguments = sys.argv[2:] if stamp else sys.argv[1:]
    if len(arguments) not in (2, 3) or (stamp and len(arguments) != 3):
        print("usage: pnr_report.py [--stamp] <pnr folder> <run list> [run]")
        return 1
    home, list_path = Path(arguments[0]), Path(arguments[1])
    repo = list_path.resolve().parent.parent
    try:
        runs = read_runs(list_path)
    except ReportError as error:
        print(f"pnr-report: {error} FAIL")
        return 1
    if stamp:
        return write_stamp(home, repo, list_path, runs, arguments[2])
    if len(arguments) == 3:
        runs = [entry for entry in runs if entry[0] == arguments[2]]
        if not runs:
            print(f"pnr-report: no run {arguments[2]} in {list_path} FAIL")
            return 1

    columns = ["Run", "Cells", "Macros", "Area (um2)", "Util (%)"]
    for corner in CORNERS:
        columns += [f"{corner} setup WS/TNS (ns)", f"{corner} hold WS/TNS (ns)"]
    columns += ["Reset ports reached"]
    for corner in CORNERS:
        columns.append(f"{corner} reset setup/hold WS (ns)")
    columns += ["DRC", "Unrouted", "Result"]
    rows = []
    failed = 0
    details = []
    for run, _, fields in runs:
        try:
            figures = run_figures(home, repo, run, fields)
        except ReportError as error:
            rows.append([run] + ["-"] * (len(columns) - 2) + ["FAIL"])
            details.append(f"{run}: {error}")
            failed += 1
            continue
        row = [run, f"{figures['cells']:,}", str(figures["macros"]), f"{figures['area']:,.0f}",
               f"{figures['utilization']:.1f}"]
        for corner in CORNERS:
            for check in CHECKS:
                worst, total = figures["slack"][(corner, check)]
                row.append(f"{ns(worst)}/{ns(total)}")
        row.append(f"{figures['reset_reached']}/{figures['reset_ports']}")
        for corner in CORNERS:
            if figures["reset_ports"]:
                row.append("/".join(ns(figures["reset_slack"][(corner, check)])
                                    for check in CHECKS))
            else:
                row.append("-")
        row += [str(figures["drc"]), str(figures["unrouted"])]
        row.append("FAIL" if figures["failures"] else "PASS")
        rows.append(row)
        if figures["failures"]:
            failed += 1
            details.append(f"{run}: {', '.join(figures['failures'])}")
        for path in figures["paths"]:
            details.append(f"{run}: {path['corner']} {path['role']} {ns(path['slack'])} ns from "
                           f"{path['start']} to {path['end']}")
        for path in figures["reset_paths"]:
            details.append(f"{run}: {path['corner']} reset assertion {path['check']} "
                           f"{ns(path['slack'])} ns through {path['clear']} to {path['end']}")
        for path in figures["gate_paths"]:
            details.append(f"{run}: {path['corner']} port gate {path['check']} "
                           f"{ns(path['slack'])} ns from rst_n to {path['end']}")

    widths = [max(len(column), *(len(row[index]) for row in rows))
              for index, column in enumerate(columns)]
    print("  ".join(column.ljust(width) for column, width in zip(columns, widths)))
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)))
    for line in details:
        print(line)
    print(f"pnr-report: {len(rows)} runs, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
