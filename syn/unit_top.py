#!/usr/bin/env python3
"""Write a flat-port top around one unit, and flop stubs for its black boxes."""

import argparse
import os
import re
import sys

PORT_DIR = re.compile(r"^\s*(input|output)\b")
PORT_IF = re.compile(r"^\s*(tpz_\w+_if)\.(\w+)\s+(\w+)\s*,?\s*$")
IMPORT = re.compile(r"^\s*import\s+(\w+)::\*;", re.M)
IF_SIGNAL = re.compile(r"^\s*(\w+(?:\s*\[[^\]]+\])*)\s+(\w+)\s*(\[[^\]]+\])?\s*;")
MODPORT = re.compile(r"modport\s+(\w+)\s*\((.*?)\);", re.S)


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def find_module(root, name):
    for folder, _, files in os.walk(os.path.join(root, "rtl")):
        if name + ".sv" in files:
            return os.path.join(folder, name + ".sv")
    sys.exit(f"unit_top.py: no file for module {name}")


def read_header(path, name):
    """Imports, parameter block text and port lines of a module."""
    text = strip_comments(open(path).read())
    match = re.search(r"\bmodule\s+" + name + r"\b(.*?)\)\s*;", text, re.S)
    if not match:
        sys.exit(f"unit_top.py: no header for {name} in {path}")
    header = match.group(1)
    imports = IMPORT.findall(header)

    # Ports follow the parameter block when there is one
    params = ""
    param_match = re.search(r"#\s*\((.*?)\)\s*\(", header, re.S)
    if param_match:
        params = param_match.group(1)
        ports_text = header[param_match.end():]
    else:
        ports_text = header[header.index("(") + 1:]

    plain = []
    interfaces = []
    for line in ports_text.splitlines():
        if_match = PORT_IF.match(line)
        if if_match:
            interfaces.append(if_match.groups())
        elif PORT_DIR.match(line):
            declaration = line.strip().rstrip(",")
            plain.append((declaration, re.findall(r"(\w+)\s*$", declaration)[0]))
    return imports, params, plain, interfaces


def read_interface(root, if_type):
    text = strip_comments(open(os.path.join(root, "rtl", "if", if_type + ".sv")).read())
    signals = {}
    for line in text.splitlines():
        if "modport" in line or "import" in line or "interface" in line:
            continue
        match = IF_SIGNAL.match(line)
        if match:
            signals[match.group(2)] = (match.group(1), match.group(3))
    modports = {}
    for name, body in MODPORT.findall(text):
        modports[name] = re.findall(r"(input|output)\s+(\w+)", body)
    return signals, modports


def flat_top(root, unit):
    imports, _, plain, interfaces = read_header(find_module(root, unit), unit)
    ports = [declaration for declaration, _ in plain]
    body = []
    connections = [f"      .{name}({name})" for _, name in plain]

    for if_type, modport, instance in interfaces:
        signals, modports = read_interface(root, if_type)
        body.append(f"  {if_type} {instance} ();")
        for direction, signal in modports[modport]:
            data_type, unpacked = signals[signal]
            flat = f"{instance}_{signal}"
            if unpacked is None:
                ports.append(f"{direction} {data_type} {flat}")
                if direction == "input":
                    body.append(f"  assign {instance}.{signal} = {flat};")
                else:
                    body.append(f"  assign {flat} = {instance}.{signal};")
                continue

            # Unpacked arrays travel as one packed vector
            depth = unpacked.strip("[] ")
            width = f"$bits({data_type})"
            ports.append(f"{direction} logic [{depth}*{width}-1:0] {flat}")
            body.append(f"  for (genvar i = 0; i < {depth}; i++) begin : g_{flat}")
            if direction == "input":
                body.append(f"    assign {instance}.{signal}[i] = {flat}[i*{width}+:{width}];")
            else:
                body.append(f"    assign {flat}[i*{width}+:{width}] = {instance}.{signal}[i];")
            body.append("  end")
        connections.append(f"      .{instance}({instance}.{modport})")

    lines = [f"// Flat-port top of {unit} for unit synthesis, written by syn/unit_top.py"]
    lines.append(f"module {unit}_flat")
    lines += [f"  import {package}::*;" for package in imports]
    lines.append("(")
    lines.append(",\n".join("    " + port for port in ports))
    lines.append(");")
    lines.append("")
    lines += body
    lines.append("")
    lines.append(f"  {unit} u_unit (")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def flop_stub(root, module):
    """Same ports, every input ends in a flop and every output starts at one."""
    imports, params, plain, interfaces = read_header(find_module(root, module), module)
    if interfaces:
        sys.exit(f"unit_top.py: {module} has interface ports and cannot be stubbed")
    inputs = [name for declaration, name in plain
              if declaration.startswith("input") and name != "clk"]
    outputs = [name for declaration, name in plain if declaration.startswith("output")]

    lines = [f"// Flop stub of {module} for unit synthesis, written by syn/unit_top.py"]
    lines.append(f"module {module}")
    lines += [f"  import {package}::*;" for package in imports]
    if params.strip():
        lines.append("#(")
        lines.append(params.rstrip())
        lines.append(") (")
    else:
        lines.append("(")
    lines.append(",\n".join("    " + declaration for declaration, _ in plain))
    lines.append(");")
    lines.append("")
    lines.append(f"  localparam int unsigned InW = $bits({{{', '.join(inputs)}}});")
    lines.append(f"  localparam int unsigned OutW = $bits({{{', '.join(outputs)}}});")
    lines.append("")
    lines.append("  logic [InW-1:0] in_q;")
    lines.append("  logic [OutW-1:0] out_q;")
    lines.append("  logic [OutW-1:0] fold;")
    lines.append("")
    lines.append("  always_comb begin")
    lines.append("    fold = out_q;")
    lines.append("    for (int i = 0; i < InW; i++) begin")
    lines.append("      fold[i%OutW] ^= in_q[i];")
    lines.append("    end")
    lines.append("  end")
    lines.append("")
    lines.append("  always_ff @(posedge clk) begin")
    lines.append(f"    in_q  <= {{{', '.join(inputs)}}};")
    lines.append("    out_q <= fold;")
    lines.append("  end")
    lines.append("")
    lines.append(f"  assign {{{', '.join(outputs)}}} = out_q;")
    lines.append("")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("root", help="RTL root")
    parser.add_argument("unit", help="unit module, for example tpz_rdo")
    parser.add_argument("output", help="file to write")
    parser.add_argument("--stub", action="append", default=[],
                        help="module to replace by a flop stub")
    args = parser.parse_args()

    text = flat_top(args.root, args.unit)
    for module in args.stub:
        text += "\n" + flop_stub(args.root, module)
    with open(args.output, "w") as handle:
        handle.write(text)


if __name__ == "__main__":
    main()
