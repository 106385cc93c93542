#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

# Numbers in the statistics may be in scientific notation (2.38E+03).
NUMBER = r"[0-9.]+(?:[eE][+-]?[0-9]+)?"
STDCELL = re.compile(r"_ASAP7_75t_(?:R|L|SL)$")
RAM_PREFIXES = ("fakeram", "fakeregfile")


class ReportError(Exception):
    pass


def unit_main(work, unit):
    logs = work / "logs" / "asap7" / unit / "base"
    reports = work / "reports" / "asap7" / unit / "base"

    metrics_path = logs / "2_1_floorplan.json"
    stat_path = reports / "synth_stat.txt"
    for path in (metrics_path, stat_path):
        if not path.exists():
            print(f"syn-unit {unit}: {path} missing FAIL")
            return 1

    metrics = json.loads(metrics_path.read_text())
    slack = metrics.get("floorplan__timing__setup__ws")
    tns = metrics.get("floorplan__timing__setup__tns")
    if slack is None or tns is None:
        print(f"syn-unit {unit}: no setup timing in {metrics_path.name} FAIL")
        return 1

    try:
        stat = read_stat(stat_path, unit, [])
    except ReportError as error:
        print(f"syn-unit {unit}: {error} FAIL")
        return 1
    cells = stat["cells"] + stat["rams"]
    macros = metrics.get("floorplan__design__instance__count__macros", 0)
    area = metrics.get("floorplan__design__instance__area", 0.0)
    print(f"syn-unit {unit}: worst setup slack {slack / 1000:.3f} ns, TNS {tns / 1000:.3f} ns "
          f"at 3.0 ns, slow corner, floorplan stage")
    kept = f", {stat['kept']} kept modules counted per instance" if stat["kept"] else ""
    print(f"syn-unit {unit}: {cells} cells after synthesis{kept}, {macros} macros, "
          f"{area:.1f} um2 instance area")
    if slack < 0:
        print(f"syn-unit {unit}: negative setup slack FAIL")
        return 1
    return 0


# SYNTHESIS STATISTICS
TOTALS = ("wires", "wire bits", "public wires", "public wire bits", "ports", "port bits",
          "memories", "memory bits", "processes", "cells", "submodules")
LOCAL_LEGEND = [r"\+-+Local Count, excluding submodules\.",
                r"\|\s+\+-Local Area, excluding submodules\.", r"\|\s+\|"]
WHOLE_LEGEND = [r"\+-+Count including submodules\.", r"\|\s+\+-Area including submodules\.",
                r"\|\s+\|"]


def split_sections(lines, path):
    sections = {}
    name = None
    for line in lines:
        match = re.fullmatch(r"=== (.+) ===", line.strip())
        if match:
            name = match.group(1)
            if name in sections:
                raise ReportError(f"two sections '{name}' in {path.name}")
            sections[name] = []
        elif name is not None:
            sections[name].append(line)
    return sections


# One module's statistics, or the whole-design summary after the tree of the design hierarchy.
def read_section(lines, module, path, units, whole):
    legend = WHOLE_LEGEND if whole else LOCAL_LEGEND
    totals = {}
    types = []
    submodules = {}
    group = None
    chip_area = None
    count = rf"(?:{NUMBER}|-)" if whole else NUMBER
    for line in lines:
        text = line.strip()
        if not text or any(re.fullmatch(pattern, text) for pattern in legend):
            continue
        match = re.fullmatch(rf"({count})\s+({NUMBER}|-)\s+(\S+(?: \S+)*)", text)
        if match and match.group(3) in TOTALS:
            totals[match.group(3)] = 0 if match.group(1) == "-" else int(float(match.group(1)))
            group = match.group(3)
            continue
        if match and match.group(1) != "-" and " " not in match.group(3):
            name, number = match.group(3), int(float(match.group(1)))
            if group == "submodules":
                submodules[name] = number
                continue
            if group != "cells":
                raise ReportError(f"cell {name} outside the cell list in {path.name}")
            # A black-boxed unit has no Liberty view in synthesis, so it has no area here.
            if match.group(2) == "-" and name not in units:
                raise ReportError(f"cell {name} without area in {path.name}")
            area = 0.0 if match.group(2) == "-" else float(match.group(2))
            types.append((name, number, area))
            continue
        top = "top " if whole else ""
        match = re.fullmatch(rf"Chip area for {top}module '\\{re.escape(module)}': ({NUMBER})", text)
        if match:
            chip_area = float(match.group(1))
            continue
        if re.fullmatch(rf"of which used for sequential elements: {NUMBER} \((?:{NUMBER}|-?nan)%\)",
                        text):
            continue
        match = re.fullmatch(r"Area for cell type \\(\S+) is unknown!", text)
        if match and match.group(1) in units:
            continue
        raise ReportError(f"unparsed line in {path.name}: '{text}'")

    if chip_area is None:
        raise ReportError(f"no chip area of {module} in {path.name}")
    if sum(number for _, number, _ in types) != totals.get("cells", 0):
        raise ReportError(f"cell types of {module} in {path.name} do not add up to "
                          f"{totals.get('cells', 0)} cells")
    if sum(submodules.values()) != totals.get("submodules", 0):
        raise ReportError(f"submodules of {module} in {path.name} do not add up to "
                          f"{totals.get('submodules', 0)}")
    return {"totals": totals, "types": types, "submodules": submodules}


def classify(types, path, units):
    stat = {"cells": 0, "area": 0.0, "rams": 0, "ram_area": 0.0, "children": {}}
    for name, count, area in types:
        if STDCELL.search(name):
            stat["cells"] += count
            stat["area"] += area
        elif name.startswith(RAM_PREFIXES):
            stat["rams"] += count
            stat["ram_area"] += area
        elif name in units:
            stat["children"][name] = stat["children"].get(name, 0) + count
        else:
            raise ReportError(f"cell {name} in {path.name} is neither an ASAP7 cell, a RAM "
                              f"macro nor a unit")
    return stat


# A hierarchical netlist lists each kept module once. Its cells are counted once per instance,
# and the sum must match the whole-design summary that Yosys prints after the modules.
def read_hierarchy(sections, unit, path, units):
    summary = sections.pop("design hierarchy")
    modules = {name: read_section(lines, name, path, units, False)
               for name, lines in sections.items()}
    if unit not in modules:
        raise ReportError(f"no statistics of {unit} in {path.name}")

    legends = [index for index, line in enumerate(summary)
               if re.fullmatch(WHOLE_LEGEND[0], line.strip())]
    if len(legends) != 2:
        raise ReportError(f"design hierarchy in {path.name} is not a tree and a summary")
    tree = summary[legends[0] + 1:legends[1]]
    whole = read_section(summary[legends[1]:], unit, path, units, True)
    for line in tree:
        text = line.strip()
        if text and not any(re.fullmatch(pattern, text) for pattern in WHOLE_LEGEND) \
                and not re.fullmatch(rf"{NUMBER}\s+{NUMBER}\s+\S+", text):
            raise ReportError(f"unparsed line in {path.name}: '{text}'")

    instances = {}

    def visit(name, count, depth):
        if name not in modules:
            raise ReportError(f"submodule {name} without statistics in {path.name}")
        if depth > len(modules):
            raise ReportError(f"submodule loop through {name} in {path.name}")
        instances[name] = instances.get(name, 0) + count
        for child, number in modules[name]["submodules"].items():
            visit(child, count * number, depth + 1)

    visit(unit, 1, 0)
    unused = sorted(set(modules) - set(instances))
    if unused:
        raise ReportError(f"modules {' '.join(unused)} outside {unit} in {path.name}")

    counted = {}
    for name, count in instances.items():
        for cell, number, _ in modules[name]["types"]:
            counted[cell] = counted.get(cell, 0) + count * number
    listed = {cell: number for cell, number, _ in whole["types"]}
    if counted != listed:
        raise ReportError(f"cells of the kept modules times their instances do not match the "
                          f"design hierarchy summary in {path.name}")
    stat = classify(whole["types"], path, units)
    stat["kept"] = len(modules) - 1
    return stat


def read_stat(path, unit, units):
    if not path.exists():
        raise ReportError(f"{path} missing")
    sections = split_sections(path.read_text().splitlines(), path)
    if "design hierarchy" in sections:
        return read_hierarchy(sections, unit, path, units)
    if list(sections) != [unit]:
        raise ReportError(f"no statistics of {unit} alone in {path.name}")
    section = read_section(sections[unit], unit, path, units, False)
    if "cells" not in section["totals"]:
        raise ReportError(f"no cell total in {path.name}")
    if section["submodules"]:
        raise ReportError(f"submodules without a design hierarchy in {path.name}")
    stat = classify(section["types"], path, units)
    stat["kept"] = 0
    return stat


# FLOORPLAN TIMING
def read_timing(metrics_path, report_path):
    if not metrics_path.exists():
        raise ReportError(f"{metrics_path} missing")
    metrics = json.loads(metrics_path.read_text())
    slack = metrics.get("floorplan__timing__setup__ws")
    tns = metrics.get("floorplan__timing__setup__tns")
    if slack is None or tns is None:
        raise ReportError(f"no setup timing in {metrics_path.name}")

    if not report_path.exists():
        raise ReportError(f"{report_path} missing")
    text = report_path.read_text()
    match = re.search(r"report_checks -path_delay max\n-+\n(.*?)\n={10,}", text, re.DOTALL)
    if not match:
        raise ReportError(f"no maximum-delay path in {report_path.name}")
    section = match.group(1)
    start = re.search(r"^Startpoint: (.+)$", section, re.MULTILINE)
    end = re.search(r"^Endpoint: (.+)$", section, re.MULTILINE)
    path_slack = re.search(rf"^\s*(-?{NUMBER})\s+slack \((?:MET|VIOLATED)\)$", section,
                           re.MULTILINE)
    if not (start and end and path_slack):
        raise ReportError(f"unparsed maximum-delay path in {report_path.name}")
    return {"slack": slack / 1000, "tns": tns / 1000, "from": start.group(1),
            "to": end.group(1), "path_slack": float(path_slack.group(1)) / 1000}


# RUN TIME AND MEMORY
def read_runtime(logs, boxed):
    stages = {"synth": ("1_1_yosys_canonicalize", "1_2_yosys", "1_synth"),
              "floorplan": ("2_1_floorplan",), "model": ("generate_abstract",) if boxed else ()}
    minutes = {}
    peak = 0
    for stage, steps in stages.items():
        minutes[stage] = 0.0
        for step in steps:
            path = logs / f"{step}.log"
            if not path.exists():
                raise ReportError(f"{path} missing")
            match = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec\..*"
                              r"Peak memory: (\d+)KB\.", path.read_text())
            if not match:
                raise ReportError(f"no elapsed time or peak memory in {path.name}")
            hours, mins, secs, memory = match.groups()
            minutes[stage] += int(hours or 0) * 60 + int(mins) + float(secs) / 60
            peak = max(peak, int(memory))
    return minutes, peak / 1024 / 1024


def read_run(home, unit, units, boxed):
    if not (home / unit).is_dir():
        raise ReportError("not run")
    base = Path("asap7") / unit / "base"
    results = home / unit / "results" / base
    if boxed:
        for view in (f"{unit}_WC.lib", f"{unit}.lef"):
            if not (results / view).exists():
                raise ReportError(f"model {view} missing")
    run = read_stat(home / unit / "reports" / base / "synth_stat.txt", unit, units)
    run.update(read_timing(home / unit / "logs" / base / "2_1_floorplan.json",
                           home / unit / "reports" / base / "2_floorplan_final.rpt"))
    run["minutes"], run["peak"] = read_runtime(home / unit / "logs" / base, boxed)
    return run


def read_units(path):
    units = []
    boxed = set()
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields and not fields[0].startswith("#"):
            units.append(fields[0])
            boxed.update(field for field in fields[2:] if not field.startswith("+"))
    if not units:
        raise ReportError(f"no units in {path}")
    return units, boxed


def row(name, instances, cells, area, rams, ram_area, slack, minutes, peak):
    times = " ".join(f"{minutes[stage]:>6.1f}" for stage in ("synth", "floorplan", "model"))
    return (f"{name:<14} {instances:>5} {cells:>11,} {area:>10,.0f} {rams:>5} {ram_area:>10,.0f} "
            f"{slack:>+7.3f} {times} {peak:>6.2f}")


def synth_main(home, units_path, only):
    units, boxed = read_units(units_path)
    top = units[-1]
    names = [only] if only else units
    if only and only not in units:
        print(f"synth {only}: not a line of {units_path} FAIL")
        return 1

    runs = {}
    failed = 0
    for name in names:
        try:
            runs[name] = read_run(home, name, units, name in boxed)
        except ReportError as error:
            print(f"synth {name}: {error} FAIL")
            failed += 1

    print(f"{'unit':<14} {'inst':>5} {'cells':>11} {'cell um2':>10} {'RAMs':>5} {'RAM um2':>10} "
          f"{'WNS ns':>7} {'synth':>6} {'fplan':>6} {'model':>6} {'GB':>6}")
    instances = {}
    if not only and not failed:
        instances[top] = 1
        for name in reversed(units):
            for child, count in runs[name]["children"].items():
                instances[child] = instances.get(child, 0) + instances.get(name, 0) * count
    for name in names:
        if name in runs:
            run = runs[name]
            print(row(name, instances.get(name, "-"), run["cells"], run["area"], run["rams"],
                      run["ram_area"], run["slack"], run["minutes"], run["peak"]))
    if failed:
        return 1

    for name in names:
        run = runs[name]
        print(f"synth {name}: worst setup path {run['from']} to {run['to']}, "
              f"{run['path_slack']:+.3f} ns, TNS {run['tns']:+.3f} ns")
    if only:
        return 0

    unused = [name for name in units if instances.get(name, 0) == 0]
    if unused:
        print(f"synth: {' '.join(unused)} not instantiated under {top} FAIL")
        return 1
    total = {key: sum(instances[name] * runs[name][key] for name in units)
             for key in ("cells", "area", "rams", "ram_area")}
    print(row("whole design", "", total["cells"], total["area"], total["rams"],
              total["ram_area"], min(run["slack"] for run in runs.values()),
              {stage: sum(run["minutes"][stage] for run in runs.values())
               for stage in ("synth", "floorplan", "model")},
              max(run["peak"] for run in runs.values())))

    negative = [name for name in units if runs[name]["slack"] < 0]
    if negative:
        print(f"synth: negative setup slack in {' '.join(negative)} FAIL")
        return 1
    print("synth: PASS")
    return 0


if __name__ == "__main__":
    if len(sys.argv) in (4, 5) and sys.argv[1] == "--synth":
        only = sys.argv[4] if len(sys.argv) == 5 else None
        sys.exit(synth_main(Path(sys.argv[2]), Path(sys.argv[3]), only))
    if len(sys.argv) != 3:
        print("usage: report.py <work> <unit> | report.py --synth <home> <units list> [unit]")
        sys.exit(1)
    sys.exit(unit_main(Path(sys.argv[1]), sys.argv[2]))
