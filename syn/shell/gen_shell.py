#!/usr/bin/env python3
"""Write a port shell of a module, for synthesizing and laying out its parent without it.

The shell has the module's ports at their widths. Every input bit reaches an output through
the XOR fold and register of asd_shell_fold, so that the parent keeps every register and gate
that feeds the module and is driven from a register.

A module that its parent places at several parameter sets is marked "parameters" in
shells.list. Its shell sizes the fold from the $bits of its ports, so that every instance has
the port widths of its own parameters and not those of the defaults.

An output that the parent never reads is named after the file list (and the mark) in
shells.list. It is tied low and kept out of the fold, because the parent's synthesis removes
the register of an unread output and with it the gates behind every input bit folded into that
register.

usage: gen_shell.py [--check]
Writes syn/shell/<module>.sv for every line of syn/shell/shells.list, or with --check fails
when a written shell differs from the one in the repository.
"""

import json
import pathlib
import re
import subprocess
import sys
import tempfile

CLOCK = "clk"
RESET = "rst_n"


def list_files(file_list):
    return [
        line.strip()
        for line in pathlib.Path(file_list).read_text().splitlines()
        if line.strip() and not line.startswith(("#", "+"))
    ]


def read_ports(module, files):
    with tempfile.TemporaryDirectory() as work:
        netlist = pathlib.Path(work) / "ports.json"
        script = f"read_slang {' '.join(files)} --top {module}; write_json {netlist}"
        subprocess.run(["yosys", "-q", "-p", script], check=True)
        design = json.loads(netlist.read_text())
    ports = design["modules"][module]["ports"]
    return [(name, port["direction"], len(port["bits"])) for name, port in ports.items()]


def module_header(module, files):
    """Text of the module's header, from 'module' to the ';' after its port list."""
    pattern = re.compile(rf"^module\s+{module}\b", re.M)
    for name in files:
        text = pathlib.Path(name).read_text()
        found = pattern.search(text)
        if found:
            break
    else:
        sys.exit(f"gen_shell: no file of the list holds module {module}")
    depth = 0
    index = found.end()
    seen_ports = False
    while index < len(text):
        if text.startswith("//", index):
            index = text.index("\n", index)
            continue
        char = text[index]
        if char == "(":
            depth += 1
        elif char == ")":
            depth -= 1
        elif char == ";" and depth == 0 and seen_ports:
            return text[found.start():index + 1]
        if char == ")" and depth == 0:
            rest = text[index + 1:].lstrip()
            seen_ports = rest.startswith(";")
        index += 1
    sys.exit(f"gen_shell: the header of {module} has no end")


def write_shell(module, file_list, files, ports, parameters=False, unread=()):
    names = [name for name, _, _ in ports]
    if any(direction not in ("input", "output") for _, direction, _ in ports):
        sys.exit(f"gen_shell: {module} has a port that is neither input nor output")
    if CLOCK not in names:
        sys.exit(f"gen_shell: {module} has no {CLOCK}, and a shell without a register can close "
                 "a combinational loop in its parent")
    all_outputs = [name for name, direction, _ in ports if direction == "output"]
    for name in unread:
        if name not in all_outputs:
            sys.exit(f"gen_shell: {name} is not an output of {module}")
    inputs = [(name, width) for name, direction, width in ports
              if direction == "input" and name not in (CLOCK, RESET)]
    outputs = [(name, width) for name, direction, width in ports
               if direction == "output" and name not in unread]
    if not inputs or not outputs:
        sys.exit(f"gen_shell: {module} needs data inputs and outputs")
    reset = RESET in names

    # WIDTHS
    if parameters:
        in_w = "IN_W"
        out_w = "OUT_W"
        widths = [
            f"  localparam int IN_W = $bits({{{', '.join(name for name, _ in inputs)}}});",
            f"  localparam int OUT_W = $bits({{{', '.join(name for name, _ in outputs)}}});",
            "",
            "  logic [IN_W-1:0] in_bits;",
            "  logic [OUT_W-1:0] out_bits;",
        ]
    else:
        in_w = sum(width for _, width in inputs)
        out_w = sum(width for _, width in outputs)
        widths = [
            f"  logic [{in_w - 1}:0] in_bits;",
            f"  logic [{out_w - 1}:0] out_bits;",
        ]

    lines = [
        f"// Port shell of {module}, written by syn/shell/gen_shell.py from {file_list}.",
        "/* verilator lint_off UNUSEDPARAM */",
        module_header(module, files),
        "  /* verilator lint_on UNUSEDPARAM */",
        "",
        *widths,
        "",
        f"  assign in_bits = {{>>{{{', '.join(name for name, _ in inputs)}}}}};",
        f"  assign {{>>{{{', '.join(name for name, _ in outputs)}}}}} = out_bits;",
        *(f"  assign {name} = '0;  // not read by the parent" for name in unread),
        "",
        "  asd_shell_fold #(",
        f"      .IN_W ({in_w}),",
        f"      .OUT_W({out_w}),",
        f"      .RESET(1'b{int(reset)})",
        "  ) u_fold (",
        f"      .clk     ({CLOCK}),",
        f"      .rst_n   ({RESET if reset else chr(39) + '1'}),",
        "      .in_bits (in_bits),",
        "      .out_bits(out_bits)",
        "  );",
        "",
        "endmodule",
        "",
    ]
    formatted = subprocess.run(["verible-verilog-format", "-"], input="\n".join(lines),
                               capture_output=True, text=True, check=True)
    return formatted.stdout


SHELLS = pathlib.Path(__file__).with_name("shells.list")


def main():
    check = sys.argv[1:] == ["--check"]
    if sys.argv[1:] not in ([], ["--check"]):
        sys.exit(__doc__.strip().splitlines()[-3])
    failed = 0
    for line in SHELLS.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        module, file_list, *options = line.split()
        parameters = options[:1] == ["parameters"]
        unread = options[1:] if parameters else options
        output = SHELLS.with_name(f"{module}.sv")
        files = list_files(file_list)
        text = write_shell(module, file_list, files, read_ports(module, files),
                           parameters=parameters, unread=unread)
        if not check:
            output.write_text(text)
            print(f"gen_shell {module}: {output}")
        elif not output.exists() or output.read_text() != text:
            print(f"gen_shell {module}: {output} differs from the ports in {file_list} FAIL")
            failed += 1
        else:
            print(f"gen_shell {module}: PASS")
    if failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
