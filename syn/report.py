#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path


def main():
    work, unit = Path(sys.argv[1]), sys.argv[2]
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

    # Numbers in the statistics may be in scientific notation (2.38E+03).
    number = r"[0-9.]+(?:[eE][+-]?[0-9]+)?"
    match = re.search(rf"^\s*({number})\s+(?:{number}|-)\s+cells\s*$", stat_path.read_text(),
                      re.MULTILINE)
    if not match:
        print(f"syn-unit {unit}: no cell count in {stat_path.name} FAIL")
        return 1

    cells = int(float(match.group(1)))
    macros = metrics.get("floorplan__design__instance__count__macros", 0)
    area = metrics.get("floorplan__design__instance__area", 0.0)
    print(f"syn-unit {unit}: worst setup slack {slack / 1000:.3f} ns, TNS {tns / 1000:.3f} ns "
          f"at 3.0 ns, slow corner, floorplan stage")
    print(f"syn-unit {unit}: {cells} cells after synthesis, {macros} macros, "
          f"{area:.1f} um2 instance area")
    if slack < 0:
        print(f"syn-unit {unit}: negative setup slack FAIL")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
