#!/usr/bin/env python3
# Netlist shims for gate-level simulation
"""Usage: gls_shim.py MODULE OUT_DIR KNOWN NETLIST:PARAMS [NETLIST:PARAMS ...]

KNOWN lists the outputs that must never be X out of reset, or '-'. PARAMS is
NAME=VALUE,NAME=VALUE or '-'.
"""
import re
import sys

PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(-?\d+):(-?\d+)\]\s+)?(\S+)\s*;")
HEADER = re.compile(r"^module\s+(\S+?)\s*\(", re.M)
FLOP = re.compile(r"^\s*(\w*(?:DFF|DHL|DLL|SDF)\w*_ASAP7_75t_R)\s+(\S+)\s*\(", re.M)

# Delay every netlist output by a clock-to-output time, so that a testbench
# sampling on the clock edge sees the value before the edge as it does in RTL
OUT_DELAY_NS = "0.01"


def read_netlist(path, module):
    text = open(path).read()
    names = HEADER.findall(text)
    if names != [module]:
        sys.exit(f"[gls] {path}: expected one module {module}, found {names}")
    if re.search(r"^\s*initial\b", text, re.M):
        sys.exit(f"[gls] {path}: netlist holds an initial block")
    if re.search(r"^\s*reg\b[^;]*=", text, re.M):
        sys.exit(f"[gls] {path}: netlist holds a register initial value")
    generic = re.findall(r"^\s*\\?\$_\w+", text, re.M)
    if generic:
        sys.exit(f"[gls] {path}: {len(generic)} unmapped generic cells")
    ports = []
    for line in text.splitlines():
        match = PORT.match(line)
        if match:
            direction, msb, lsb, name = match.groups()
            if lsb is not None and int(lsb) != 0:
                sys.exit(f"[gls] {path}: port {name} does not start at bit 0")
            width = int(msb) + 1 if msb is not None else 1
            ports.append((direction, name, width))
    flops = len(FLOP.findall(text))
    return text, ports, flops


def main():
    if len(sys.argv) < 5:
        sys.exit(__doc__)
    module, out_dir = sys.argv[1], sys.argv[2]
    known = [] if sys.argv[3] == "-" else sys.argv[3].split(",")
    sets = []
    for index, spec in enumerate(sys.argv[4:]):
        path, params = spec.split(":", 1)
        values = [] if params == "-" else [tuple(p.split("=", 1)) for p in params.split(",")]
        text, ports, flops = read_netlist(path, module)
        renamed = f"{module}__gl{index}"
        text = HEADER.sub(f"module {renamed}(", text, count=1)
        with open(f"{out_dir}/{renamed}.v", "w") as handle:
            handle.write(text)
        sets.append((renamed, values, ports, flops))
        print(f"[gls] {renamed}: {params}, {len(ports)} ports, {flops} flops")

    # Every set must have the same parameter names and ports
    names = [name for name, _ in sets[0][1]]
    port_names = [(d, n) for d, n, _ in sets[0][2]]
    for renamed, values, ports, _ in sets[1:]:
        if [name for name, _ in values] != names:
            sys.exit(f"[gls] {renamed}: parameter names differ from the first set")
        if [(d, n) for d, n, _ in ports] != port_names:
            sys.exit(f"[gls] {renamed}: ports differ from the first set")

    lines = [f"// Netlist shim for {module}, written by scripts/gls_shim.py", "",
             f"module {module} ({', '.join(n for _, n in port_names)});"]

    # Leave every parameter unset by default, so a testbench that relies on an
    # RTL default stops rather than run a netlist of other parameters
    for name in names:
        lines.append(f"  parameter {name} = -1;")
    select = "-1"
    for index in reversed(range(len(sets))):
        terms = " && ".join(f"({name} == {value})" for name, value in sets[index][1]) or "1"
        select = f"({terms}) ? {index} : {select}"
    lines.append(f"  localparam SET = {select};")
    lines.append("")

    # Declare ports at the widths of the chosen set
    for position, (direction, name) in enumerate(port_names):
        widths = [ports[position][2] for _, _, ports, _ in sets]
        if len(set(widths)) == 1:
            width = str(widths[0])
        else:
            width = "1"
            for index in reversed(range(len(sets))):
                width = f"(SET == {index}) ? {widths[index]} : {width}"
            lines.append(f"  localparam W_{name} = {width};")
            width = f"W_{name}"
        lines.append(f"  {direction} [{width}-1:0] {name};")
    lines.append("")

    lines.append("  generate")
    for index, (renamed, values, ports, flops) in enumerate(sets):
        keyword = "if" if index == 0 else "else if"
        lines.append(f"    {keyword} (SET == {index}) begin : g_set{index}")
        for direction, name, width in ports:
            if direction == "output":
                lines.append(f"      wire [{width - 1}:0] {name}_netlist;")
                lines.append(f"      assign #{OUT_DELAY_NS} {name} = {name}_netlist;")
        connections = []
        for direction, name, _ in ports:
            signal = f"{name}_netlist" if direction == "output" else name
            connections.append(f"        .{name}({signal})")
        lines.append(f"      {renamed} u_netlist (")
        lines.append(",\n".join(connections))
        lines.append("      );")
        lines.append("      initial begin")
        lines.append(f'        $display("[gls] %m: netlist {renamed}, {flops} flops");')
        lines.append("      end")
        lines.append("    end")
    lines.append("    else begin : g_missing")
    lines.append("      initial begin")
    lines.append(f'        $display("[gls] %m: no {module} netlist for these parameters");')
    lines.append("        $fatal(1);")
    lines.append("      end")
    lines.append("    end")
    lines.append("  endgenerate")
    lines.append("")

    # Watch the control outputs from the first clock edge out of reset. The
    # testbenches compare them with ==, which lets an X pass.
    missing = [name for name in known if ("output", name) not in port_names]
    if missing:
        sys.exit(f"[gls] {module}: watched outputs {missing} are not outputs")
    if known:
        if ("input", "clk") not in port_names or ("input", "rst_n") not in port_names:
            sys.exit(f"[gls] {module}: watched outputs need clk and rst_n inputs")
        watched = ", ".join(known)
        formats = " ".join(f"{name} %b" for name in known)
        lines += [
            "  integer unknown_samples = 0;",
            "",
            "  always @(posedge clk) begin",
            f"    if (rst_n === 1'b1 && ^{{{watched}}} === 1'bx) begin",
            "      unknown_samples = unknown_samples + 1;",
            "      if (unknown_samples <= 10) begin",
            f'        $display("[gls] ERROR %m: unknown output at %0t: {formats}", $time, {watched});',
            "      end",
            "    end",
            "  end",
            "",
        ]
    lines.append("endmodule")
    with open(f"{out_dir}/{module}_shim.v", "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
