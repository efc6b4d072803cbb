#!/usr/bin/env python3
# Cell-free netlists for Verilator
"""Usage: gls_flatten.py OUT NETLIST LIBERTY [LIBERTY ...]
       gls_flatten.py --check DIR LIBERTY [LIBERTY ...]

Replaces every ASAP7 cell instance of NETLIST by the logic of its liberty
functions, as assign statements and one always block per flop, and writes
the result to OUT. Macro instances and all other lines are kept. With
--check, writes a chain of flops as a netlist into DIR, replaces its cells
the same way and checks in Verilator that a pulse moves one stage per clock.
"""
import os
import re
import subprocess
import sys

from gls_cell_models import CHAIN_STAGES, CHAIN_TB

CELL = re.compile(r"^  (\w+_ASAP7_75t_R) (\\\S+|\w+)\s*\((.*?)\n  \);\n", re.M | re.S)
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$", re.M)
GROUP = re.compile(r"^\s*(cell|pin|ff|latch|bus|bundle)\s*\(\s*\"?([^)\"]*)\"?\s*\)\s*\{")
ATTR = re.compile(r"^\s*(\w+)\s*:\s*\"?([^\";]*)\"?\s*;")
CONST = {"1'h0": 0, "1'b0": 0, "1'h1": 1, "1'b1": 1}
TOKEN = re.compile(r"\s*(?:([A-Za-z_]\w*)|([01])|(.))")


class Cell:
    def __init__(self, name):
        self.name = name
        self.outputs = {}
        self.inputs = []
        self.ff = None
        self.latch = None


def read_liberty(paths):
    """Collect pin functions and flop groups of every cell."""
    cells = {}
    for path in paths:
        stack = []
        pin = None
        with open(path) as handle:
            for line in handle:
                group = GROUP.match(line)
                if group:
                    kind, name = group.groups()
                    if kind == "cell":
                        cells[name] = Cell(name)
                    elif kind == "pin" and stack and stack[-1][0] == "cell":
                        pin = {"name": name}
                    elif kind in ("ff", "latch") and stack and stack[-1][0] == "cell":
                        variables = [v.strip() for v in name.split(",")]
                        setattr(cells[stack[-1][1]], kind, {"vars": variables})
                    stack.append((kind, name))
                    depth_change = line.count("{") - 1 - line.count("}")
                    if depth_change:
                        stack.extend([("other", "")] * depth_change)
                    continue
                attr = ATTR.match(line)
                if attr and len(stack) >= 2 and stack[-2][0] == "cell":
                    key, value = attr.groups()
                    owner = cells[stack[-2][1]]
                    if stack[-1][0] == "pin":
                        pin[key] = value.strip()
                    elif stack[-1][0] in ("ff", "latch"):
                        getattr(owner, stack[-1][0])[key] = value.strip()
                opens = line.count("{")
                closes = line.count("}")
                stack.extend([("other", "")] * opens)
                for _ in range(closes):
                    kind, name = stack.pop()
                    if kind == "pin" and pin is not None:
                        owner = cells[stack[-1][1]]
                        if pin.get("direction") == "output":
                            owner.outputs[pin["name"]] = pin.get("function")
                        elif pin.get("direction") == "input":
                            owner.inputs.append(pin["name"])
                        pin = None
    return cells


def parse_function(text):
    """Parse a liberty function into a tree of ('or'|'xor'|'and', a, b), ('not', a), names and 0/1."""
    tokens = []
    for name, const, other in TOKEN.findall(text):
        if name:
            tokens.append(("name", name))
        elif const:
            tokens.append(("const", int(const)))
        elif other.strip():
            tokens.append(("op", other))
    position = [0]

    def peek():
        return tokens[position[0]] if position[0] < len(tokens) else ("end", None)

    def take():
        token = peek()
        position[0] += 1
        return token

    def primary():
        kind, value = take()
        if kind == "op" and value == "!":
            node = ("not", primary())
        elif kind == "op" and value == "(":
            node = disjunction()
            if take() != ("op", ")"):
                raise ValueError(f"unbalanced parenthesis in {text!r}")
        elif kind in ("name", "const"):
            node = value
        else:
            raise ValueError(f"unexpected {value!r} in {text!r}")
        while peek() == ("op", "'"):
            take()
            node = ("not", node)
        return node

    def exclusive():
        node = primary()
        while peek() == ("op", "^"):
            take()
            node = ("xor", node, primary())
        return node

    def conjunction():
        node = exclusive()
        while True:
            kind, value = peek()
            if kind == "op" and value in "*&":
                take()
            elif not (kind in ("name", "const") or (kind == "op" and value in "(!")):
                return node
            node = ("and", node, exclusive())

    def disjunction():
        node = conjunction()
        while peek()[0] == "op" and peek()[1] in "+|":
            take()
            node = ("or", node, conjunction())
        return node

    tree = disjunction()
    if peek()[0] != "end":
        raise ValueError(f"trailing text in {text!r}")
    return tree


def evaluate(tree, nets):
    """Fold a tree over constant pins: returns 0, 1 or None."""
    if isinstance(tree, int):
        return tree
    if isinstance(tree, str):
        return CONST.get(nets.get(tree))
    values = [evaluate(node, nets) for node in tree[1:]]
    if tree[0] == "not":
        return None if values[0] is None else 1 - values[0]
    a, b = values
    if tree[0] == "and":
        return 0 if 0 in values else (1 if values == [1, 1] else None)
    if tree[0] == "or":
        return 1 if 1 in values else (0 if values == [0, 0] else None)
    return None if None in values else a ^ b


def verilog(tree, nets):
    if isinstance(tree, int):
        return f"1'b{tree}"
    if isinstance(tree, str):
        return nets[tree]
    if tree[0] == "not":
        return f"~{verilog(tree[1], nets)}"
    operator = {"and": "&", "or": "|", "xor": "^"}[tree[0]]
    return f"({verilog(tree[1], nets)} {operator} {verilog(tree[2], nets)})"


def edge(tree, nets, what):
    """Return the event of an active-high clock or asynchronous control, or None when it is tied off."""
    value = evaluate(tree, nets)
    if value == 0:
        return None
    if value == 1:
        raise ValueError(f"{what} is tied active")
    if isinstance(tree, str):
        return f"posedge {bare(nets[tree])}"
    if tree[0] == "not" and isinstance(tree[1], str):
        return f"negedge {bare(nets[tree[1]])}"
    raise ValueError(f"{what} {tree} is not a single pin")


def bare(net):
    return net[1:-1] if net.startswith("(") else net


def escape(name):
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else f"\\{name} "


def net_name(text):
    """Trim a pin connection, keeping the space that ends an escaped name."""
    net = text.strip()
    return net + " " if net.startswith("\\") and " " not in net else net


def expand(cell, instance, pins, trees, ties):
    """Write the logic of one cell instance."""
    nets = {}
    for pin in cell.inputs:
        net = net_name(pins.get(pin, ""))
        if not net:
            raise ValueError(f"input {pin} of {instance} is open")
        nets[pin] = ties.get(net, net if net in CONST else f"({net})")
    lines = []
    state = cell.ff or cell.latch
    if state:
        name = instance.lstrip("\\").strip()
        variables = state["vars"]
        reg = escape(f"{name}.{variables[0]}")
        nets[variables[0]] = reg
        if len(variables) > 1:
            nets[variables[1]] = f"~{reg}"
        lines.append(f"  reg {reg};")
    if cell.ff:
        clock = edge(trees(cell.ff["clocked_on"]), nets, "clock")
        data = verilog(trees(cell.ff["next_state"]), nets)
        clear = trees(cell.ff["clear"]) if "clear" in cell.ff else 0
        preset = trees(cell.ff["preset"]) if "preset" in cell.ff else 0
        clear_edge = edge(clear, nets, "clear")
        preset_edge = edge(preset, nets, "preset")
        events = [clock]
        if clear_edge and preset_edge:
            # Retrigger when one control is released under the other, as liberty
            # gives the state of whichever stays active
            first = cell.ff.get("clear_preset_var1", "L")
            if first not in ("L", "H"):
                raise ValueError(f"{instance}: clear_preset_var1 {first} is not modelled")
            winner, loser, win_value, lose_value = (clear, preset, 0, 1) if first == "L" else (preset, clear, 1, 0)
            lone = escape(f"{instance.lstrip(chr(92)).strip()}.lone")
            lines.append(f"  wire {lone};")
            lines.append(f"  assign {lone} = ~{verilog(winner, nets)} & {verilog(loser, nets)};")
            events += [edge(winner, nets, "clear"), f"posedge {lone}"]
            body = [f"if ({verilog(winner, nets)}) {reg} <= 1'b{win_value};",
                    f"else if ({lone}) {reg} <= 1'b{lose_value};"]
        elif clear_edge or preset_edge:
            control, value, event = (clear, 0, clear_edge) if clear_edge else (preset, 1, preset_edge)
            events.append(event)
            body = [f"if ({verilog(control, nets)}) {reg} <= 1'b{value};"]
        else:
            body = []
        body.append(f"{'else ' if body else ''}{reg} <= {data};")
        lines.append(f"  always @({', '.join(events)})")
        lines += [f"    {line}" for line in body]
    elif cell.latch:
        raise ValueError(f"{instance}: latch cell {cell.name} is not modelled")
    for pin, function in cell.outputs.items():
        net = net_name(pins.get(pin, ""))
        if not net:
            continue
        if function is None:
            raise ValueError(f"output {pin} of {cell.name} has no function")
        lines.append(f"  assign {net} = {verilog(trees(function), nets)};")
    return lines


def chain_netlist(stages):
    """A flop chain in the form Yosys writes netlists, reset flops alternating with plain ones."""
    lines = ["module gls_chain(clk, rst_n, d, q);", "  input clk;", "  wire clk;", "  input rst_n;",
             "  wire rst_n;", "  input d;", "  wire d;", f"  output [{stages}:0] q;", f"  wire [{stages}:0] q;",
             "  wire tie_hi;"]
    lines += [f"  wire qn{i};" for i in range(stages)]
    lines += ["  TIEHIx1_ASAP7_75t_R tie (", "    .H(tie_hi)", "  );"]
    for i in range(stages):
        if i % 2 == 0:
            lines += [f"  DFFASRHQNx1_ASAP7_75t_R \\stage[{i}]_reg  (", "    .CLK(clk),", f"    .D(q[{i}]),",
                      f"    .QN(qn{i}),", "    .RESETN(rst_n),", "    .SETN(tie_hi)", "  );"]
        else:
            lines += [f"  DFFHQNx1_ASAP7_75t_R \\stage[{i}]_reg  (", "    .CLK(clk),", f"    .D(q[{i}]),",
                      f"    .QN(qn{i})", "  );"]
        lines += [f"  INVx1_ASAP7_75t_R inv{i} (", f"    .A(qn{i}),", f"    .Y(q[{i + 1}])", "  );"]
    lines += ["  assign q[0] = d;", "endmodule", ""]
    return "\n".join(lines)


def check(out_dir, libs):
    """Run the flop chain of gls_cell_models.py on cells written as logic."""
    os.makedirs(out_dir, exist_ok=True)
    netlist = os.path.join(out_dir, "gls_chain.v")
    flat = os.path.join(out_dir, "gls_chain.flat.v")
    with open(netlist, "w") as handle:
        handle.write(chain_netlist(CHAIN_STAGES))
    write_flat(flat, netlist, read_liberty(libs))

    # Swap the generated stages of the chain testbench for the netlist
    tb_text = CHAIN_TB.replace("STAGES", str(CHAIN_STAGES))
    start = tb_text.index("  genvar i;")
    end = tb_text.index("endgenerate") + len("endgenerate")
    tb_text = tb_text[:start] + "  gls_chain u_chain (.clk(clk), .rst_n(rst_n), .d(d), .q(q));" + tb_text[end:]
    tb_text = tb_text.replace("  assign q[0] = d;\n", "")
    tb = os.path.join(out_dir, "gls_chain_tb.v")
    with open(tb, "w") as handle:
        handle.write(tb_text)
    verilator = os.environ.get("VERILATOR", "verilator")
    build = [verilator, "--binary", "--timing", "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique",
             "--Mdir", os.path.join(out_dir, "vl"), "--top-module", "gls_chain_tb", tb, flat]
    with open(os.path.join(out_dir, "build.log"), "w") as handle:
        if subprocess.run(build, stdout=handle, stderr=subprocess.STDOUT).returncode != 0:
            sys.exit(f"[flatten] chain check does not build, see {out_dir}/build.log")
    run = subprocess.run([os.path.join(out_dir, "vl", "Vgls_chain_tb"), "+verilator+rand+reset+2",
                          "+verilator+seed+1"], capture_output=True, text=True)
    result = run.stdout + run.stderr
    with open(os.path.join(out_dir, "chain.log"), "w") as handle:
        handle.write(result)
    print("".join(f"[flatten] {line[len('[cells] '):]}\n" for line in result.splitlines()
                  if line.startswith("[cells]")), end="")
    if not re.search(r"^TEST PASSED", result, re.M):
        sys.exit("[flatten] chain check failed")


def main():
    if len(sys.argv) < 4:
        sys.exit(__doc__)
    if sys.argv[1] == "--check":
        check(sys.argv[2], sys.argv[3:])
        return
    out, netlist, libs = sys.argv[1], sys.argv[2], sys.argv[3:]
    write_flat(out, netlist, read_liberty(libs))


def write_flat(out, netlist, cells):
    parsed = {}

    def trees(text):
        if text not in parsed:
            parsed[text] = parse_function(text)
        return parsed[text]

    counts = {"cells": 0, "flops": 0}
    text = open(netlist).read()

    # Find the tie cell nets first, so that a flop control tied off through
    # one drops out of its sensitivity list
    ties = {}
    for cell_name, instance, body in CELL.findall(text):
        cell = cells.get(cell_name)
        if cell and not cell.inputs and cell.ff is None and cell.latch is None:
            for pin, net in PIN.findall(body):
                if cell.outputs.get(pin) in ("0", "1") and net.strip():
                    ties[net_name(net)] = f"1'b{cell.outputs[pin]}"

    def replace(match):
        cell_name, instance, body = match.groups()
        if cell_name not in cells:
            sys.exit(f"[flatten] {netlist}: no liberty cell {cell_name}")
        cell = cells[cell_name]
        if cell.latch is None and cell.ff is None and not cell.outputs:
            sys.exit(f"[flatten] {netlist}: cell {cell_name} has no function")
        pins = dict(PIN.findall(body))
        try:
            lines = expand(cell, instance, pins, trees, ties)
        except ValueError as error:
            sys.exit(f"[flatten] {netlist}: {cell_name} {instance}: {error}")
        counts["cells"] += 1
        counts["flops"] += cell.ff is not None
        return "\n".join(lines) + "\n"

    text = CELL.sub(replace, text)
    left = re.findall(r"^\s*(\w+_ASAP7_75t_R)\s", text, re.M)
    if left:
        sys.exit(f"[flatten] {netlist}: {len(left)} cell instances not replaced, such as {left[0]}")
    with open(out, "w") as handle:
        handle.write(f"// Written by scripts/gls_flatten.py from {netlist}\n")
        handle.write(text)
    print(f"[flatten] {netlist}: {counts['cells']} cells written as logic, {counts['flops']} of them flops")


if __name__ == "__main__":
    main()
