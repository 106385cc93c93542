#!/usr/bin/env python3
import contextlib
import hashlib
import io
import os
import re
import shutil
import subprocess
import sys
import tempfile
import traceback
from pathlib import Path

import pnr_report

RUN = "unit_a"
MODULE = "asd_unit"

# SYNTHETIC RUN
# The reports below follow the layout of a finished run of the flow. The figures are chosen
# for the test, and the expected row is worked out from them by hand.
METRICS = """{
  "finish__design__instance__count__macros": 2,
  "finish__design__instance__area__macros": 900,
  "finish__design__instance__utilization": 0.402847,
  "finish__design__instance__utilization__stdcell": 0.25
}
"""

FINAL_LOG = """read_db 6_1_fill.odb
Report metrics stage 6, finish...

==========================================================================
finish report_cell_usage
--------------------------------------------------------------------------
Cell type report:                       Count       Area
  Fill cell                              3725     463.63
  Tap cell                                258       7.52
  Tie cell                                  4       0.17
  Macro                                     2     900.00
  Timing Repair Buffer                    103       7.84
  Sequential cell                          61      22.23
  Multi-Input combinational cell         2417     267.53
  Total                                  6570    1668.92
Report metrics stage 6, finish...

==========================================================================
finish report_design_area
--------------------------------------------------------------------------
Design area 1213 um^2 40% utilization.
Elapsed time: 0:23.49[h:]min:sec. CPU time: user 24.73 sys 1.38 (111%). Peak memory: 422784KB.
"""

CHECKS = """recovery_removal_checks 1
preset_clear_arcs 0
clock clk period 3000.0
constraint_warnings 0
corner WC setup worst 1015.7 total 0.0
corner WC hold worst 107.3 total 0.0
corner BC setup worst 1617.9 total 0.0
corner BC hold worst 52.7 total 0.0
reset_assertion ports 35 reached 33
reset_assertion handshakes 2 reached 2
reset_assertion WC setup worst 335.1
reset_assertion WC hold worst 266.1
reset_assertion BC setup worst 754.8
reset_assertion BC hold worst 128.6
nets 2724 unrouted 0
open_nets 0
"""

ROUTE_LOG = """[INFO DRT-0195] Start 0th optimization iteration.
    Completing 100% with 468 violations.
[INFO DRT-0199]   Number of violations = 754.
[INFO DRT-0195] Start 1st optimization iteration.
    Completing 100% with 69 violations.
[INFO DRT-0199]   Number of violations = {count}.
[INFO DRT-0198] Complete detail routing.
"""

VIOLATION = """violation type: Metal Spacing
\tsrcs: net:data_q[3] net:data_q[4]
\tbbox = (10.1200, 4.3200) - (10.1440, 4.3560) on Layer M2
"""

VIOLATION_COMMENT = """violation type: Cut Spacing
\tsrcs: inst:u_buf_12 obstruction: 
\tcomment: prl
\tbbox = (3.0000, 7.5600) - (3.0180, 7.5960) on Layer V1
"""

# Sources of the run, named from the root of the repository. Synthesis does not read the
# checker, so the stamp leaves it out.
def sources(run):
    return {f"rtl/{run}.f": "rtl/asd_pkg.sv\nrtl/chk/asd_unit_chk.sv\nrtl/asd_unit.sv\n",
            "rtl/asd_pkg.sv": "package asd_pkg;\nendpackage\n",
            "rtl/asd_unit.sv": "module asd_unit;\nendmodule\n",
            "rtl/chk/asd_unit_chk.sv": "module asd_unit_chk;\nendmodule\n"}


def stamp(run, params="", floorplans=None, module=MODULE):
    files = sources(run)
    files.update(floorplans or {})
    lines = [f"line {run} {module} rtl/{run}.f{params}"]
    for name in [f"rtl/{run}.f", "rtl/asd_pkg.sv", "rtl/asd_unit.sv"] + list(floorplans or {}):
        lines.append(f"file {name} {hashlib.sha256(files[name].encode()).hexdigest()}")
    return "\n".join(lines) + "\n"


# A floorplan that takes the ring settings from a shared file, which names a placement script and
# takes its pins from another
RING = {"syn/floorplan/unit_a.mk": "export DIE_AREA = 0 0 60 60\n"
                                   "include $(SYN_DIR)/floorplan/ring.mk\n",
        "syn/floorplan/ring.mk": "export MACRO_PLACEMENT_TCL = $(SYN_DIR)/ring_place.tcl\n"
                                 "export FLOORPLAN_CHANNEL = 10\n"
                                 "include $(SYN_DIR)/floorplan/ring_pins.mk  # pins\n",
        "syn/ring_place.tcl": "puts export\n",
        "syn/floorplan/ring_pins.mk": "export PLACE_PINS_ARGS = -exclude left:*\n"}


LAYOUT = {
    "stamp": "run.txt",
    "metrics": "logs/asap7/{module}/base/6_report.json",
    "final": "logs/asap7/{module}/base/6_report.log",
    "checks": "reports/asap7/{module}/base/6_checks.rpt",
    "drc": "reports/asap7/{module}/base/5_route_drc.rpt",
    "route": "logs/asap7/{module}/base/5_2_route.log",
}

EXPECTED_ROW = [RUN, "2,585", "2", "298", "40.3", "+1.016/+0.000", "+0.107/+0.000",
                "+1.618/+0.000", "+0.053/+0.000", "33/35", "+0.335/+0.266", "+0.755/+0.129",
                "0", "0", "PASS"]

# A run without block output ports has no reset assertion paths
NO_BLOCK_PORTS = re.sub(r"reset_assertion ports 35 reached 33\n(reset_assertion .*\n)+",
                        "reset_assertion ports 0 reached 0\n"
                        "reset_assertion handshakes 0 reached 0\n", CHECKS)


# The run of the port gates, which has no clear pin and times rst_n to its outputs
GATE_MODULE = pnr_report.PORT_GATE
GATE_LINES = """port_gate outputs 79
port_gate WC setup worst 816.6 reached 79
port_gate WC hold worst 51.9 reached 79
port_gate BC setup worst 858.7 reached 79
port_gate BC hold worst 25.3 reached 79
"""
GATE_CHECKS = NO_BLOCK_PORTS.replace("nets 2724", GATE_LINES + "nets 2724")
GATE_ROW = EXPECTED_ROW[:9] + ["79/79", "+0.817/+0.052", "+0.859/+0.025"] + EXPECTED_ROW[12:]


def complete_run():
    return {"metrics": METRICS, "final": FINAL_LOG, "checks": CHECKS, "drc": "",
            "route": ROUTE_LOG.format(count=0), "stamp": stamp(RUN)}


def gate_run():
    files = complete_run()
    files.update(checks=GATE_CHECKS, stamp=stamp(RUN, module=GATE_MODULE))
    return files


def write_run(home, run, module, files):
    work = home / run
    work.mkdir(parents=True)
    for key, text in files.items():
        if text is None:
            continue
        path = work / LAYOUT[key].format(module=module)
        path.parent.mkdir(parents=True, exist_ok=True)
        path.write_text(text)


# The run list lies in syn/ of a synthetic repository, which holds the sources of every run.
# changes maps a source to its new text, or to None to remove it.
def report(runs, select=None, changes=None, params="", stamp_run=None, module=MODULE):
    with tempfile.TemporaryDirectory() as folder:
        repo = Path(folder)
        home = repo / "pnr"
        home.mkdir()
        lines = ["# <run> <module> <file list>"]
        for run, files in runs:
            lines.append(f"{run} {module} rtl/{run}.f{params}")
            if files is not None:
                write_run(home, run, module, files)
            texts = sources(run)
            texts.update(changes or {})
            for name, text in texts.items():
                if text is not None:
                    (repo / name).parent.mkdir(parents=True, exist_ok=True)
                    (repo / name).write_text(text)
        run_list = repo / "syn" / "pnr.list"
        run_list.parent.mkdir(exist_ok=True)
        run_list.write_text("\n".join(lines) + "\n")
        arguments = ["pnr_report.py", str(home), str(run_list)] + ([select] if select else [])
        if stamp_run:
            arguments = ["pnr_report.py", "--stamp", str(home), str(run_list), stamp_run]
        # The script is called in this process to keep the test short. A crash is returned as
        # its own status and fails every check.
        output = io.StringIO()
        saved = sys.argv
        sys.argv = arguments
        try:
            with contextlib.redirect_stdout(output):
                status = pnr_report.main()
        except Exception:
            status = "crash"
            output.write(traceback.format_exc())
        finally:
            sys.argv = saved
        if stamp_run and (home / stamp_run / "run.txt").exists():
            output.write((home / stamp_run / "run.txt").read_text())
        text = output.getvalue().replace(str(repo.resolve()), "<repo>")
    return status, text


def table_row(output, run):
    for line in output.splitlines():
        cells = re.split(r"\s{2,}", line.strip())
        if cells[0] == run and len(cells) == len(EXPECTED_ROW):
            return cells
    return None


class Checks:
    def __init__(self):
        self.count = 0
        self.failures = 0

    def check(self, condition, message, output=""):
        self.count += 1
        if not condition:
            self.failures += 1
            print(f"FAIL pnr-report self-test: {message}")
            for line in output.splitlines()[-6:]:
                print(f"    {line}")

    def finish(self):
        if self.failures or self.count == 0:
            print(f"pnr-report self-test: {self.failures} of {self.count} checks failed")
            return 1
        print(f"TEST PASSED ({self.count} checks)")
        return 0


def edit(key, old, new, count=1):
    def change(files):
        if files[key].count(old) != count:
            raise RuntimeError(f"'{old}' is not in the synthetic {key} report {count} times")
        files[key] = files[key].replace(old, new)
    return change


def remove(key):
    def change(files):
        files[key] = None
    return change


def replace(key, text):
    def change(files):
        files[key] = text
    return change


def expect_fail(checks, name, change, reason, row=None, base=complete_run, **arguments):
    files = base()
    change(files)
    status, output = report([(RUN, files)], **arguments)
    checks.check(status == 1, f"{name}: exit status {status}, expected 1", output)
    found = table_row(output, RUN)
    checks.check(found is not None and found[-1] == "FAIL", f"{name}: row is not FAIL", output)
    checks.check(re.search(rf"^{RUN}: .*{reason}", output, re.MULTILINE) is not None,
                 f"{name}: no '{reason}' in the output", output)
    checks.check("pnr-report: 1 runs, 1 failed" in output, f"{name}: no failed count", output)
    if row:
        for index, value in row.items():
            checks.check(found is not None and found[index] == value,
                         f"{name}: column {index} is {found and found[index]}, expected {value}",
                         output)


# OPEN NETS
# report_parasitic_annotation on a finished layout of asd_llr_lane, as it is and with one
# instance moved 20 um off its wires. Unused inputs and dummy clock loads have no network.
ANNOTATION = """Found 11 unannotated drivers.
 gain_above[0]
 gain_above[1]
 gain_above[2]
 gain_above[3]
 gain_above[4]
 gain_above[5]
 gain_above[6]
 gain_above[7]
 clkload0/Y
 clkload1/Y
 clkload2/Y
Found 0 partially unannotated drivers.
"""
ANNOTATION_MOVED = ANNOTATION.replace("Found 0 partially unannotated drivers.\n", """\
Found 3 partially unannotated drivers.
 _2680_/Y
  _2751_/A
 _2750_/Y
  _2751_/B
 _2751_/Y
  _2752_/C
  _2942_/A
""")
OPEN_DRIVERS = """source [lindex $argv 0]
proc has_loads { name } { return [expr { $name in [lrange $::argv 1 end] }] }
if { [catch { asd_open_drivers [read stdin] has_loads } result] } {
  puts "error: $result"
  exit 2
}
puts "open [join $result { }]"
"""


def open_drivers(checks, name, text, expected, loaded=()):
    with tempfile.TemporaryDirectory() as folder:
        script = Path(folder) / "open_drivers.tcl"
        script.write_text(OPEN_DRIVERS)
        try:
            result = subprocess.run(["tclsh", str(script), str(ROOT / "syn" / "pnr_open_nets.tcl"),
                                     *loaded], input=text, capture_output=True, text=True,
                                    timeout=60)
            output = result.stdout + result.stderr
        except (OSError, subprocess.TimeoutExpired) as error:
            output = f"tclsh: {error}"
    lines = output.splitlines()
    checks.check(lines[-1:] == [expected], f"open net check, {name}: expected '{expected}'",
                 output)


def open_net_cases(checks):
    open_drivers(checks, "clean layout", ANNOTATION, "open ")
    open_drivers(checks, "moved instance", ANNOTATION_MOVED, "open _2680_/Y _2750_/Y _2751_/Y")
    open_drivers(checks, "driver with loads and no network", ANNOTATION, "open clkload1/Y",
                 loaded=["clkload1/Y"])
    open_drivers(checks, "count unlike the list", ANNOTATION.replace("Found 11", "Found 10"),
                 "error: report_parasitic_annotation counts 10 unannotated drivers and lists 11")
    open_drivers(checks, "no partial count",
                 ANNOTATION.replace("Found 0 partially unannotated drivers.\n", ""),
                 "error: report_parasitic_annotation gave no count of partial drivers")
    open_drivers(checks, "stray line", ANNOTATION + "Warning: 2 nets not extracted\n",
                 "error: unparsed line of report_parasitic_annotation: "
                 "'Warning: 2 nets not extracted'")


# RECIPES
# The recipes of the Makefile that start the flow are run in a synthetic repository against a
# flow that records the sources it is given and does nothing else. The layout must be given the
# sources of its stamp, and every other recipe the same files. A recipe that fails after the flow
# (a report of the missing results) is expected here, and one that fails before it leaves no
# record.
ROOT = Path(__file__).resolve().parent.parent
RECORDING_FLOW = ".DEFAULT:\n\t@mkdir -p $(WORK_HOME)\n" \
                 "\t@printf '%s\\n' $(SYN_VERILOG_FILES) > $(WORK_HOME)/sources.txt\n"
RECIPE_FILE_LIST = ("+define+ASD_SIM\n# package first\nrtl/asd_pkg.sv\n\n"
                    "rtl/chk/asd_unit_chk.sv\n  dv/bind/asd_unit_bind.sv\n"
                    "rtl/sim_models/asd_ram_model.sv\nrtl/asd_unit.sv\n")
RECIPES = {
    "pnr-unit": (["pnr-unit", f"UNIT={RUN}"], f"build/pnr/{RUN}"),
    "pnr-retime": (["pnr-retime", f"UNIT={RUN}"], f"build/pnr/{RUN}"),
    "pnr-floorplan": (["pnr-floorplan", f"UNIT={RUN}"], f"build/floorplan/{RUN}"),
    "syn-unit": (["syn-unit", f"UNIT={MODULE}", f"FILES=rtl/{RUN}.f"], f"build/syn/{MODULE}"),
    "synth-unit": (["synth-unit", f"UNIT={MODULE}"], f"build/synth/{MODULE}"),
    "gate-netlist": (["gate-netlist", f"UNIT={MODULE}"], f"build/gate/{MODULE}"),
}


def recipe_sources(checks):
    with tempfile.TemporaryDirectory() as folder:
        base = Path(folder).resolve()
        repo, flow, tools = base / "repo", base / "flow", base / "bin"
        texts = sources(RUN)
        texts.update(RING)
        texts[f"rtl/{RUN}.f"] = RECIPE_FILE_LIST
        texts.update({"syn/pnr.list": f"{RUN} {MODULE} rtl/{RUN}.f\n",
                      "syn/units.list": f"{MODULE} rtl/{RUN}.f\n",
                      "dv/gate/units.list": f"{MODULE} rtl/{RUN}.f\n"})
        for name, text in texts.items():
            (repo / name).parent.mkdir(parents=True, exist_ok=True)
            (repo / name).write_text(text)
        for name in ("pnr_report.py", "synth_files.py"):
            shutil.copy(ROOT / "syn" / name, repo / "syn" / name)
        flow.mkdir()
        (flow / "Makefile").write_text(RECORDING_FLOW)
        # pnr-floorplan reads the floorplan back with OpenROAD, which is not under test here.
        tools.mkdir()
        (tools / "openroad").write_text("#!/bin/sh\nexit 0\n")
        (tools / "openroad").chmod(0o755)
        environment = {key: value for key, value in os.environ.items()
                       if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
        environment.update(FLOW_HOME=str(flow), PATH=f"{tools}:{environment.get('PATH', '')}")

        expected = [str(repo / name) for name in ("rtl/asd_pkg.sv", "rtl/asd_unit.sv")]
        stamped = None
        for recipe, (arguments, work) in RECIPES.items():
            if recipe == "pnr-retime":
                layout = repo / work
                for name in (f"results/asap7/{MODULE}/base/6_final.spef",
                             f"reports/asap7/{MODULE}/base/6_checks.rpt"):
                    (layout / name).parent.mkdir(parents=True, exist_ok=True)
                    (layout / name).write_text("")
            record = repo / work / "sources.txt"
            try:
                result = subprocess.run(["make", "-f", str(ROOT / "Makefile"), "-C", str(repo),
                                         "JOBS=1", "BUILD_JOBS=1"] + arguments,
                                        env=environment, capture_output=True, text=True,
                                        timeout=120)
                output = result.stdout + result.stderr
            except (OSError, subprocess.TimeoutExpired) as error:
                output = f"{recipe}: {error}"
            given = record.read_text().split() if record.is_file() else None
            checks.check(given == expected,
                         f"{recipe} gave the flow {given}, expected {expected}", output)
            if recipe == "pnr-unit":
                stamp_path = repo / work / "run.txt"
                text = stamp_path.read_text() if stamp_path.is_file() else ""
                stamped = [str(repo / line.split()[1]) for line in text.splitlines()
                           if line.startswith("file ") and line.split()[1] != f"rtl/{RUN}.f"
                           and line.split()[1] not in RING]
                checks.check(given is not None and given == stamped,
                             f"pnr-unit gave the flow {given}, its stamp lists {stamped}", text)
                checks.check(len(text.splitlines()) == 4 + len(RING),
                             "stamp of pnr-unit without its floorplan files", text)


# PORT GATE
def port_gate_cases(checks):
    status, output = report([(RUN, gate_run())], module=GATE_MODULE)
    checks.check(status == 0 and table_row(output, RUN) == GATE_ROW,
                 f"port gate run: exit status {status}, row {table_row(output, RUN)}", output)

    def gate_fail(name, change, reason, row=None):
        expect_fail(checks, f"port gate run, {name}", change, reason, row=row, base=gate_run,
                    module=GATE_MODULE)

    gate_fail("no port gate section", replace("checks", NO_BLOCK_PORTS), "no port gate section")
    for line in GATE_LINES.splitlines()[1:]:
        corner, check = line.split()[1:3]
        gate_fail(f"no {corner} {check} line", edit("checks", line + "\n", ""),
                  f"no port gate {check} slack at {corner}")
    gate_fail("no outputs", edit("checks", "port_gate outputs 79", "port_gate outputs 0"),
              "no port gate outputs")
    gate_fail("two output counts",
              edit("checks", "port_gate outputs 79", "port_gate outputs 79\nport_gate outputs 79"),
              "two port gate output counts")
    gate_fail("two lines for one corner",
              edit("checks", "nets 2724", "port_gate WC hold worst 51.9 reached 79\nnets 2724"),
              "two port gate lines for WC hold")
    gate_fail("more outputs reached than there are",
              edit("checks", "BC setup worst 858.7 reached 79", "BC setup worst 858.7 reached 80"),
              "80 of 79 port gate outputs reached")
    gate_fail("path without its output",
              edit("checks", "nets 2724", "port_gate_path WC setup -3.2\nnets 2724"),
              "unparsed line")

    # An output that the fall of rst_n does not reach, as when a bit is tied off
    gate_fail("output not reached",
              edit("checks", "WC hold worst 51.9 reached 79", "WC hold worst 51.9 reached 78"),
              "78 of 79 port gate outputs reached from rst_n for hold at WC", row={9: "78/79"})
    columns = {"WC": 10, "BC": 11}
    for line in GATE_LINES.splitlines()[1:]:
        corner, check = line.split()[1:3]
        failing = (f"port_gate {corner} {check} worst -12.6 reached 79\n"
                   f"port_gate_path {corner} {check} -12.6 out[3]")
        values = GATE_ROW[columns[corner]].split("/")
        values[0 if check == "setup" else 1] = "-0.013"
        gate_fail(f"negative {check} slack at {corner}", edit("checks", line, failing),
                  f"negative port gate {check} slack at {corner}",
                  row={columns[corner]: "/".join(values)})
    files = gate_run()
    files["checks"] = GATE_CHECKS.replace("port_gate BC setup worst 858.7 reached 79",
                                          "port_gate BC setup worst -4.1 reached 79\n"
                                          "port_gate_path BC setup -4.1 out[77]")
    status, output = report([(RUN, files)], module=GATE_MODULE)
    checks.check(re.search(r"^unit_a: BC port gate setup -0.004 ns from rst_n to out\[77\]$",
                           output, re.MULTILINE) is not None,
                 "failing port gate path not listed", output)
    gate_fail("slack that rounds to -0.0",
              edit("checks", "BC hold worst 25.3", "BC hold worst -0.0"),
              "negative port gate hold slack at BC", row={11: "+0.859/-0.000"})
    untimed = "1000000000000000019884624838656.0"
    gate_fail("setup not timed at WC",
              edit("checks", "WC setup worst 816.6", f"WC setup worst {untimed}"),
              "no timed port gate setup path at WC")

    expect_fail(checks, "port gate section in the run of a unit",
                replace("checks", CHECKS.replace("nets 2724", GATE_LINES + "nets 2724")),
                f"port gate section in 6_checks.rpt of a run of {MODULE}")


def main():
    checks = Checks()

    # COMPLETE RUNS
    status, output = report([(RUN, complete_run())])
    checks.check(status == 0, f"complete run: exit status {status}, expected 0", output)
    checks.check(table_row(output, RUN) == EXPECTED_ROW,
                 f"complete run: row {table_row(output, RUN)}", output)
    checks.check("pnr-report: 1 runs, 0 failed" in output, "complete run: no count", output)

    files = complete_run()
    files["metrics"] = METRICS.replace('count__macros": 2', 'count__macros": 0')
    files["final"] = FINAL_LOG.replace("  Macro                                     2     900.00\n",
                                       "").replace("6570    1668.92", "6568     768.92")
    status, output = report([(RUN, files)], select=RUN)
    expected = EXPECTED_ROW[:2] + ["0"] + EXPECTED_ROW[3:]
    checks.check(status == 0 and table_row(output, RUN) == expected,
                 f"run without macros: exit status {status}, row {table_row(output, RUN)}",
                 output)

    files = complete_run()
    files["checks"] = NO_BLOCK_PORTS
    status, output = report([(RUN, files)])
    expected = EXPECTED_ROW[:9] + ["0/0", "-", "-"] + EXPECTED_ROW[12:]
    checks.check(status == 0 and table_row(output, RUN) == expected,
                 f"run without block output ports: exit status {status}, "
                 f"row {table_row(output, RUN)}", output)

    status, output = report([(RUN, complete_run()), ("unit_b", None)])
    checks.check(status == 1, "a run that is missing beside a complete one passes", output)
    checks.check(table_row(output, RUN) == EXPECTED_ROW, "complete run beside a missing one",
                 output)
    checks.check(re.search(r"^unit_b: not run", output, re.MULTILINE) is not None,
                 "missing run not named", output)
    checks.check("pnr-report: 2 runs, 1 failed" in output, "two runs: no count", output)

    status, output = report([(RUN, complete_run())],
                            changes={"rtl/chk/asd_unit_chk.sv": "module asd_unit_chk;\n\nendmodule\n"})
    checks.check(status == 0 and table_row(output, RUN) == EXPECTED_ROW,
                 f"checker changed after the layout: exit status {status}", output)

    # RUN STAMP
    status, output = report([], stamp_run=RUN)
    checks.check(status == 1 and "no run unit_a" in output, "stamp of a run not in the list", output)
    status, output = report([(RUN, None)], stamp_run=RUN, params=" W=18")
    checks.check(status == 0 and output == "<repo>/rtl/asd_pkg.sv <repo>/rtl/asd_unit.sv\n"
                 + stamp(RUN, " W=18"), f"stamp written by the script: exit status {status}",
                 output)
    status, output = report([(RUN, None)], stamp_run=RUN, changes={"rtl/asd_unit.sv": None})
    checks.check(status == 1 and "source rtl/asd_unit.sv missing" in output,
                 f"stamp of a run without its source: exit status {status}", output)
    expect_fail(checks, "source changed after the layout", lambda files: None,
                r"laid out from other sources \(rtl/asd_unit.sv\)", row={14: "FAIL"},
                changes={"rtl/asd_unit.sv": "module asd_unit;\n  logic spare;\nendmodule\n"})
    expect_fail(checks, "parameters given after the layout", lambda files: None,
                "laid out from the line 'unit_a asd_unit rtl/unit_a.f'", params=" W=18")
    expect_fail(checks, "file added to the file list", lambda files: None,
                r"laid out from other sources \(rtl/asd_extra.sv, rtl/unit_a.f\)",
                changes={"rtl/unit_a.f": "rtl/asd_pkg.sv\nrtl/asd_extra.sv\nrtl/asd_unit.sv\n",
                         "rtl/asd_extra.sv": "module asd_extra;\nendmodule\n"})
    expect_fail(checks, "floorplan given after the layout", lambda files: None,
                r"laid out from other sources \(syn/floorplan/unit_a.mk\)",
                changes={"syn/floorplan/unit_a.mk": "export DIE_AREA = 0 0 60 60\n"})

    # INCLUDED FLOORPLAN FILES
    status, output = report([(RUN, None)], stamp_run=RUN, changes=RING)
    checks.check(status == 0 and output.endswith(stamp(RUN, floorplans=RING)),
                 f"stamp of a floorplan with includes: exit status {status}", output)
    files = complete_run()
    files["stamp"] = stamp(RUN, floorplans=RING)
    status, output = report([(RUN, files)], changes=RING)
    checks.check(status == 0 and table_row(output, RUN) == EXPECTED_ROW,
                 f"floorplan with includes unchanged: exit status {status}", output)
    for name in ("syn/floorplan/ring.mk", "syn/ring_place.tcl", "syn/floorplan/ring_pins.mk"):
        changed = dict(RING)
        changed[name] = RING[name].replace("export", "export FLOORPLAN_SPACING = 2\nexport", 1)
        expect_fail(checks, f"{name} changed after the layout",
                    replace("stamp", stamp(RUN, floorplans=RING)),
                    rf"laid out from other sources \({name}\)", changes=changed)
    expect_fail(checks, "included floorplan file removed",
                replace("stamp", stamp(RUN, floorplans=RING)),
                "floorplan syn/floorplan/ring_pins.mk missing",
                changes=dict(RING, **{"syn/floorplan/ring_pins.mk": None}))
    expect_fail(checks, "script named by a floorplan removed",
                replace("stamp", stamp(RUN, floorplans=RING)),
                "file syn/ring_place.tcl named by syn/floorplan/ring.mk missing",
                changes=dict(RING, **{"syn/ring_place.tcl": None}))
    expect_fail(checks, "include from the flow's folder",
                replace("stamp", stamp(RUN, floorplans=RING)),
                r"include ring.mk of syn/floorplan/unit_a.mk is not a file under \$\(SYN_DIR\)",
                changes=dict(RING, **{"syn/floorplan/unit_a.mk": "include ring.mk\n"}))

    expect_fail(checks, "file list removed after the layout", lambda files: None,
                "file list rtl/unit_a.f missing", changes={"rtl/unit_a.f": None})
    expect_fail(checks, "stray line in the stamp",
                edit("stamp", "file rtl/asd_pkg.sv", "source rtl/asd_pkg.sv"),
                "unparsed line in run.txt")

    # MISSING REPORTS
    for key in LAYOUT:
        expect_fail(checks, f"no {key} report", remove(key), "missing")
    status, output = report([(RUN, None)])
    checks.check(status == 1 and re.search(rf"^{RUN}: not run", output, re.MULTILINE),
                 "missing run folder", output)

    # REMOVED SECTIONS
    section = FINAL_LOG[FINAL_LOG.index("Cell type report:"):FINAL_LOG.index("  Total")]
    expect_fail(checks, "no cell type report", edit("final", section, ""), "0 cell type reports")
    expect_fail(checks, "cell type report cut before its total",
                replace("final", FINAL_LOG[:FINAL_LOG.index("  Total")]), "no total")
    expect_fail(checks, "two cell type reports", edit("final", section, section * 2),
                "2 cell type reports")
    expect_fail(checks, "no recovery and removal line",
                edit("checks", "recovery_removal_checks 1\n", ""), "recovery and removal")
    expect_fail(checks, "recovery and removal disabled",
                edit("checks", "recovery_removal_checks 1", "recovery_removal_checks 0"),
                "recovery and removal")
    expect_fail(checks, "no preset and clear arc line",
                edit("checks", "preset_clear_arcs 0\n", ""), "no preset and clear arc setting")
    expect_fail(checks, "corner timing with the clear arcs",
                edit("checks", "preset_clear_arcs 0", "preset_clear_arcs 1"),
                "corner timing with the preset and clear arcs enabled")
    expect_fail(checks, "no reset assertion section",
                replace("checks", re.sub(r"reset_assertion .*\n", "", CHECKS)),
                "no reset assertion count")
    for line in CHECKS.splitlines():
        match = re.match(r"reset_assertion (WC|BC) (\S+) ", line)
        if match:
            expect_fail(checks, f"no reset assertion {match.group(1)} {match.group(2)} line",
                        edit("checks", line + "\n", ""),
                        f"no reset assertion {match.group(2)} slack at {match.group(1)}")
    for line in CHECKS.splitlines():
        match = re.match(r"corner (\S+) (\S+) ", line)
        if match:
            expect_fail(checks, f"no {match.group(1)} {match.group(2)} line",
                        edit("checks", line + "\n", ""),
                        f"no {match.group(2)} slack at {match.group(1)}")
    expect_fail(checks, "no net count", edit("checks", "nets 2724 unrouted 0\n", ""),
                "no net count")
    expect_fail(checks, "no open net count", edit("checks", "open_nets 0\n", ""),
                "no open net count")
    expect_fail(checks, "no clock line", edit("checks", "clock clk period 3000.0\n", ""),
                "no clock clk")
    expect_fail(checks, "no constraint check", edit("checks", "constraint_warnings 0\n", ""),
                "no constraint check")
    expect_fail(checks, "no signal nets", edit("checks", "nets 2724", "nets 0"),
                "no signal nets")
    for name in ("finish__design__instance__utilization\"",
                 "finish__design__instance__count__macros\""):
        key = name.rstrip('"')
        expect_fail(checks, f"no {key}", edit("metrics", name, 'x' + name), f"no {key}")
    expect_fail(checks, "no violation count in the route log",
                edit("route", "[INFO DRT-0199]", "[INFO DRT-0000]", count=2),
                "no violation count")

    # UNPARSED LINES
    expect_fail(checks, "stray line in the checks report",
                edit("checks", "nets 2724", "worst slack 12.0\nnets 2724"), "unparsed line")
    expect_fail(checks, "unknown corner", edit("checks", "nets 2724",
                "corner TC setup worst 800.0 total 0.0\nnets 2724"), "unparsed line")
    expect_fail(checks, "slack that is not a number",
                edit("checks", "worst 107.3", "worst 107.3.1"), "unparsed line")
    expect_fail(checks, "slack given as inf", edit("checks", "worst 52.7", "worst inf"),
                "unparsed line")
    expect_fail(checks, "reset assertion count without a reached count",
                edit("checks", "ports 35 reached 33", "ports 35"), "unparsed line")
    expect_fail(checks, "reset assertion slack given as inf",
                edit("checks", "reset_assertion BC hold worst 128.6",
                     "reset_assertion BC hold worst inf"), "unparsed line")
    expect_fail(checks, "reset assertion path without its port",
                edit("checks", "nets 2724", "reset_path WC hold -3.2 u_reg/RESETN\nnets 2724"),
                "unparsed line")
    expect_fail(checks, "stray line in the cell type report",
                edit("final", "  Tie cell", "  Tie cell (new)  four\n  Tie cell"),
                "unparsed line in the cell type report")
    expect_fail(checks, "stray line in the DRC report",
                replace("drc", VIOLATION + "\tcongestion: 4\n"), "unparsed line in 5_route_drc")
    expect_fail(checks, "metrics that are not JSON", edit("metrics", "}\n", ""), "not JSON")
    expect_fail(checks, "utilization that is not a number",
                edit("metrics", "utilization\": 0.402847", "utilization\": \"N/A\""),
                "not a number")

    # INCONSISTENT REPORTS
    expect_fail(checks, "cell types that do not add up",
                edit("final", "6570    1668.92", "6571    1668.92"), "add up to 6570, not 6571")
    expect_fail(checks, "macro count that differs from the metrics",
                edit("metrics", 'count__macros": 2', 'count__macros": 3'), "number of macros")
    expect_fail(checks, "two lines for one corner",
                edit("checks", "nets 2724", "corner WC hold worst 107.3 total 0.0\nnets 2724"),
                "two lines for WC hold")
    expect_fail(checks, "two reset assertion counts",
                edit("checks", "reset_assertion ports 35 reached 33",
                     "reset_assertion ports 35 reached 33\nreset_assertion ports 35 reached 33"),
                "two reset assertion counts")
    expect_fail(checks, "two reset assertion lines for one corner",
                edit("checks", "nets 2724", "reset_assertion WC setup worst 335.1\nnets 2724"),
                "two reset assertion lines for WC setup")
    expect_fail(checks, "no reset assertion handshake count",
                edit("checks", "reset_assertion handshakes 2 reached 2\n", ""),
                "no reset assertion handshake count")
    expect_fail(checks, "two reset assertion handshake counts",
                edit("checks", "reset_assertion handshakes 2 reached 2",
                     "reset_assertion handshakes 2 reached 2\nreset_assertion handshakes 2 reached 2"),
                "two reset assertion handshake counts")
    expect_fail(checks, "more handshake ports than block output ports",
                replace("checks", NO_BLOCK_PORTS.replace("handshakes 0 reached 0",
                                                         "handshakes 1 reached 0")),
                "1 handshake ports of 0 block output ports")
    # A handshake port whose flop lost its clear, beside other ports that are reached
    expect_fail(checks, "handshake port not reached from rst_n",
                edit("checks", "handshakes 2 reached 2", "handshakes 2 reached 1"),
                "1 of 2 handshake ports reached from rst_n")
    expect_fail(checks, "more block output ports reached than there are",
                edit("checks", "ports 35 reached 33", "ports 35 reached 36"),
                "36 of 35 block output ports reached")
    expect_fail(checks, "reset assertion slack without block output ports",
                replace("checks", NO_BLOCK_PORTS.replace(
                    "nets 2724", "reset_assertion WC setup worst 335.1\nnets 2724")),
                "reset assertion slack without block output ports")
    nets = "nets 2724 unrouted 0"
    expect_fail(checks, "two net counts", edit("checks", nets, f"{nets}\n{nets}"),
                "two net counts")
    expect_fail(checks, "two open net counts",
                edit("checks", "open_nets 0", "open_nets 0\nopen_nets 0"), "two open net counts")
    expect_fail(checks, "two lines for the clock",
                edit("checks", "clock clk period 3000.0", "clock clk period 3000.0\n"
                     "clock clk period 3000.0"), "two lines for clock clk")
    expect_fail(checks, "two constraint warning counts",
                edit("checks", "constraint_warnings 0", "constraint_warnings 0\n"
                     "constraint_warnings 0"), "two constraint warning counts")
    expect_fail(checks, "constraint warnings that do not add up",
                edit("checks", "constraint_warnings 0", "constraint 1 unconstrained endpoint\n"
                     "constraint_warnings 0"), "add up to 1, not 0")
    expect_fail(checks, "empty DRC report beside a count of 3",
                edit("route", "= 0.", "= 3."), "lists 0 violations and 5_2_route.log 3")
    expect_fail(checks, "DRC report of 2 beside a count of 0",
                replace("drc", VIOLATION + VIOLATION_COMMENT),
                "lists 2 violations and 5_2_route.log 0")

    # FAILING RUNS
    expect_fail(checks, "DRC violations", lambda files: files.update(
        drc=VIOLATION + VIOLATION_COMMENT + VIOLATION, route=ROUTE_LOG.format(count=3)),
        "3 DRC violations", row={12: "3", 13: "0"})
    expect_fail(checks, "unrouted net", edit("checks", "unrouted 0", "unrouted 1"),
                "1 unrouted nets", row={12: "0", 13: "1"})
    expect_fail(checks, "open nets", edit("checks", "open_nets 0", "open_nets 3"),
                "3 open nets", row={12: "0", 13: "0"})
    columns = {("WC", "setup"): 5, ("WC", "hold"): 6, ("BC", "setup"): 7, ("BC", "hold"): 8}
    for (corner, check), column in columns.items():
        line = next(line for line in CHECKS.splitlines()
                    if line.startswith(f"corner {corner} {check} "))
        failing = (f"corner {corner} {check} worst -12.6 total -40.0\n"
                   f"path {corner} {check} -12.6 {check} data_q[3]$_DFF_P_/Q out_data[3]")
        expect_fail(checks, f"negative {check} slack at {corner}", edit("checks", line, failing),
                    f"negative {check} slack at {corner}", row={column: "-0.013/-0.040"})
    # Block output ports that no path from rst_n reaches, as when the clear arcs are not enabled
    expect_fail(checks, "block output ports and none reached from rst_n",
                replace("checks", re.sub(r"reset_assertion (WC|BC) .*\n", "", CHECKS).replace(
                    "ports 35 reached 33", "ports 35 reached 0")),
                "none of 35 block output ports reached from rst_n through a clear pin")
    columns = {"WC": 10, "BC": 11}
    for corner, column in columns.items():
        for check in ("setup", "hold"):
            line = next(line for line in CHECKS.splitlines()
                        if line.startswith(f"reset_assertion {corner} {check} "))
            failing = (f"reset_assertion {corner} {check} worst -12.6\n"
                       f"reset_path {corner} {check} -12.6 u_regs/pready_q_reg/RESETN "
                       f"s_apb_pready")
            other = "+0.335" if corner == "WC" else "+0.755"
            if check == "hold":
                value = f"{other}/-0.013"
            else:
                value = "-0.013/" + ("+0.266" if corner == "WC" else "+0.129")
            expect_fail(checks, f"negative reset assertion {check} slack at {corner}",
                        edit("checks", line, failing),
                        f"negative reset assertion {check} slack at {corner}",
                        row={column: value})
    files = complete_run()
    files["checks"] = CHECKS.replace("reset_assertion WC hold worst 266.1",
                                     "reset_assertion WC hold worst -12.6\n"
                                     "reset_path WC hold -12.6 u_regs/irq_q_reg/RESETN irq")
    status, output = report([(RUN, files)])
    checks.check(re.search(r"^unit_a: WC reset assertion hold -0.013 ns through "
                           r"u_regs/irq_q_reg/RESETN to irq$", output, re.MULTILINE) is not None,
                 "failing reset assertion path not listed", output)
    expect_fail(checks, "reset assertion slack that rounds to -0.0",
                edit("checks", "reset_assertion BC hold worst 128.6",
                     "reset_assertion BC hold worst -0.0"),
                "negative reset assertion hold slack at BC", row={11: "+0.755/-0.000"})
    untimed_reset = "1000000019043269116898905829602460421849088.0"
    expect_fail(checks, "reset assertion setup not timed at WC",
                edit("checks", "reset_assertion WC setup worst 335.1",
                     f"reset_assertion WC setup worst {untimed_reset}"),
                "no timed reset assertion setup path at WC")
    # A check with no timed path, here hold at BC with every hold path false, as OpenSTA writes it
    untimed = "1000000019043269116898905829602460421849088.0"
    expect_fail(checks, "hold not timed at BC",
                edit("checks", "corner BC hold worst 52.7", f"corner BC hold worst {untimed}"),
                "no timed hold path at BC")
    expect_fail(checks, "setup not timed at WC",
                edit("checks", "corner WC setup worst 1015.7", f"corner WC setup worst {untimed}"),
                "no timed setup path at WC")
    expect_fail(checks, "output without an output delay",
                edit("checks", "constraint_warnings 0",
                     "constraint 1 output port missing set_output_delay\n"
                     "constraint 1 unconstrained endpoint\nconstraint_warnings 2"),
                "2 constraint warnings \\(1 output port missing set_output_delay, "
                "1 unconstrained endpoint\\)")
    expect_fail(checks, "input with a maximum delay and no minimum",
                edit("checks", "constraint_warnings 0",
                     "constraint 1 ports without a minimum and a maximum delay\n"
                     "constraint_warnings 1"),
                "1 constraint warnings \\(1 ports without a minimum and a maximum delay\\)")
    expect_fail(checks, "false path from the reset",
                edit("checks", "constraint_warnings 0",
                     "constraint 1 timing exceptions\nconstraint_warnings 1"),
                "1 constraint warnings \\(1 timing exceptions\\)")
    expect_fail(checks, "register without a clock",
                edit("checks", "constraint_warnings 0",
                     "constraint 3 unclocked register/latch pins\nconstraint_warnings 3"),
                "3 constraint warnings")
    expect_fail(checks, "clock at 4.0 ns",
                edit("checks", "clock clk period 3000.0", "clock clk period 4000.0"),
                "clock clk at 4000.0 ps, not 3000.0 ps")
    expect_fail(checks, "second clock",
                edit("checks", "clock clk period 3000.0",
                     "clock clk period 3000.0\nclock clk_slow period 6000.0"),
                "clock clk_slow besides clk")
    expect_fail(checks, "slack that rounds to -0.0",
                edit("checks", "corner BC hold worst 52.7 total 0.0",
                     "corner BC hold worst -0.0 total -0.0"),
                "negative hold slack at BC", row={8: "-0.000/-0.000"})

    port_gate_cases(checks)
    open_net_cases(checks)
    recipe_sources(checks)

    return checks.finish()


if __name__ == "__main__":
    sys.exit(main())
