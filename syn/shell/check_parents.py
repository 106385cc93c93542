#!/usr/bin/env python3

import collections
import json
import pathlib
import re
import subprocess
import sys
import tempfile

from gen_shell import module_header

USAGE = "usage: check_parents.py"
ROOT = pathlib.Path(__file__).resolve().parents[2]
SHELLS = ROOT / "syn" / "shell" / "shells.list"
RUNS = ROOT / "syn" / "pnr.list"
CLOCK = "clk"
RESET = "rst_n"


def read_lines(path):
    return [line.split() for line in path.read_text().splitlines()
            if line.strip() and not line.startswith("#")]


def list_files(file_list):
    return [line.strip() for line in (ROOT / file_list).read_text().splitlines()
            if line.strip() and not line.startswith(("#", "+"))]


def synthesize(top, files, black_boxes=(), params=()):
    boxes = " ".join(f"--blackboxed-module {name}" for name in black_boxes)
    settings = " ".join(f"-G {param}" for param in params)
    with tempfile.TemporaryDirectory() as work:
        netlist = pathlib.Path(work) / "netlist.json"
        script = (f"read_slang {' '.join(files)} --top {top} {settings} {boxes}; "
                  f"synth -top {top} -flatten; opt_clean -purge; write_json {netlist}")
        result = subprocess.run(["yosys", "-q", "-p", script], cwd=ROOT, capture_output=True,
                                text=True)
        # The black box of a parameterized shell has the default widths, and yosys resizes the
        # ports of every instance at other parameters to them. Only those bits that the
        # instance's own cones name are read.
        for line in result.stderr.splitlines():
            if not line.startswith("Warning: Resizing cell port"):
                print(line, file=sys.stderr)
        if result.returncode:
            sys.exit(f"check_parents: yosys failed on {top}")
        return json.loads(netlist.read_text())["modules"]


# SHELL CONES
# Maps every output bit of the shell to the input bits in the cone of its register. An output
# that shells.list names as unread is tied low and has no cone.
def shell_cones(module, files, unread, settings=()):
    design = synthesize(module, files, params=settings)[module]
    port_bit = {}
    for name, port in design["ports"].items():
        if port["direction"] == "input" and name not in (CLOCK, RESET):
            for index, bit in enumerate(port["bits"]):
                port_bit[bit] = (name, index)
    driver = {}
    for cell in design["cells"].values():
        for pin, bits in cell["connections"].items():
            if cell["port_directions"][pin] == "output":
                for bit in bits:
                    driver[bit] = cell

    def cone(start):
        found, stack, seen = set(), list(start), set()
        while stack:
            bit = stack.pop()
            if bit in seen or isinstance(bit, str):
                continue
            seen.add(bit)
            if bit in port_bit:
                found.add(port_bit[bit])
                continue
            cell = driver.get(bit)
            if cell is None or "DFF" in cell["type"]:
                continue
            for pin, bits in cell["connections"].items():
                if cell["port_directions"][pin] == "input":
                    stack.extend(bits)
        return found

    cones = {}
    for name, port in design["ports"].items():
        if port["direction"] != "output" or name in unread:
            continue
        for index, bit in enumerate(port["bits"]):
            cell = driver.get(bit)
            if cell is None or "DFF" not in cell["type"]:
                sys.exit(f"check_parents: output {module}.{name}[{index}] is not a register")
            cones[(name, index)] = cone(cell["connections"]["D"])
    reached = set().union(*cones.values())
    unused = set(port_bit.values()) - reached
    if unused:
        sys.exit(f"check_parents: {module} leaves {len(unused)} input bits unused, "
                 f"for example {sorted(unused)[0]}")
    return cones


# SHELL PARAMETERS
# A shell marked "parameters" in shells.list is placed at several parameter sets. The parent is
# read with a single black box of it, at the default widths, so the cones of each instance are
# taken from the shell synthesized at the instance's own parameters.
def declared_parameters(module):
    header = module_header(module, [ROOT / "syn" / "shell" / f"{module}.sv"])
    return re.findall(r"\bparameter\b[^=]*?\b(\w+)\s*=", header)


def instance_parameters(module, cell, declared):
    settings = []
    for name in declared:
        value = cell["parameters"].get(name)
        if value is None:
            continue
        if set(value) - {"0", "1"}:
            sys.exit(f"check_parents: parameter {name} of {module} is not a number: {value}")
        settings.append(f"{name}={int(value, 2)}")
    return tuple(settings)


# PARENT NETS
# Two input bits that the parent drives from one net cancel when they meet in the same output
# bit of the XOR fold, and synthesis then removes the logic behind the net. The parent is read
# with its shells as black boxes, so that the nets at their inputs survive. An output that a
# shell ties low must not be read by the parent.
def read_bits(module):
    bits = set()
    for port in module["ports"].values():
        if port["direction"] == "output":
            bits.update(port["bits"])
    for cell in module["cells"].values():
        for pin, pin_bits in cell["connections"].items():
            if cell["port_directions"][pin] != "output":
                bits.update(pin_bits)
    return bits


def check_run(run, top, file_list, params, shells, cones):
    files = list_files(file_list)
    placed = [module for module in shells if f"syn/shell/{module}.sv" in files]
    design = synthesize(top, files, placed, params)
    read = read_bits(design[top])
    lost = 0
    instances = 0
    for cell_name, cell in design[top]["cells"].items():
        module = cell["type"].lstrip("\\")
        if module not in placed:
            continue
        instances += 1
        settings = ()
        if shells[module][0]:
            settings = instance_parameters(module, cell, shells[module][0])
        if (module, settings) not in cones:
            cones[(module, settings)] = shell_cones(module, files, shells[module][1], settings)
        connections = cell["connections"]
        for name in shells[module][1]:
            if any(bit in read for bit in connections[name]):
                print(f"check_parents {run}: {cell_name} ties {name} low, which the parent reads")
                lost += 1
        kept = set()
        inputs = set()
        for bits in cones[(module, settings)].values():
            count = collections.Counter()
            for name, index in bits:
                if index >= len(connections[name]):
                    sys.exit(f"check_parents {run}: {cell_name}.{name} is wider than the black "
                             f"box of {module}")
                count[connections[name][index]] += 1
            kept.update(net for net, number in count.items() if number % 2)
            inputs.update(count)
        for net in sorted(inputs - kept, key=str):
            if isinstance(net, str):
                continue
            users = [f"{name}[{index}]" for name, bits in connections.items()
                     for index, bit in enumerate(bits) if bit == net]
            print(f"check_parents {run}: {cell_name} cancels the net of {', '.join(users)}")
            lost += 1
    if instances == 0:
        print(f"check_parents {run}: no shell instance found in {top} FAIL")
        return 1
    if lost:
        print(f"check_parents {run}: {lost} nets into {instances} shells lost FAIL")
        return 1
    print(f"check_parents {run}: {instances} shells, every input net kept PASS")
    return 0


def main():
    if sys.argv[1:]:
        sys.exit(USAGE)
    shells = {}
    for module, _, *options in read_lines(SHELLS):
        parameters = options[:1] == ["parameters"]
        unread = options[1:] if parameters else options
        shells[module] = (declared_parameters(module) if parameters else [], unread)
    cones = {}
    failed = 0
    checked = 0
    for run, top, file_list, *params in read_lines(RUNS):
        files = list_files(file_list)
        if not any(f"syn/shell/{module}.sv" in files for module in shells):
            continue
        failed += check_run(run, top, file_list, params, shells, cones)
        checked += 1
    if checked == 0:
        sys.exit("check_parents: no line of syn/pnr.list places a shell FAIL")
    if failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
