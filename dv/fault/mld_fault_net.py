"""PE netlist and stuck-at fault simulation"""
import re

import numpy as np
from kyupy import verilog, techlib
from kyupy.logic_sim import LogicSim

# Yosys internal gates as kyupy primitives
YOSYS_CELLS = techlib.TechLib(r"""
$_BUF_   input(A)     output(Y) Y=BUF1(A) ;
$_NOT_   input(A)     output(Y) Y=INV1(A) ;
$_AND_   input(A,B)   output(Y) Y=AND2(A,B) ;
$_NAND_  input(A,B)   output(Y) Y=NAND2(A,B) ;
$_OR_    input(A,B)   output(Y) Y=OR2(A,B) ;
$_NOR_   input(A,B)   output(Y) Y=NOR2(A,B) ;
$_XOR_   input(A,B)   output(Y) Y=XOR2(A,B) ;
$_XNOR_  input(A,B)   output(Y) Y=XNOR2(A,B) ;
$_MUX_   input(A,B,S) output(Y) Y=MUX21(A,B,S) ;
$_DFF_P_ input(C,D)   output(Q) Q=DFF(D,C) ;
""")

# Input value that makes a gate input decide its output, and the output it forces
CONTROLLING = {"AND2": (0, 0), "NAND2": (0, 1), "OR2": (1, 1), "NOR2": (1, 0)}


class Fault:
    def __init__(self, line, value, site, members):
        self.line = line
        self.value = value
        self.site = site
        self.members = members

    def __repr__(self):
        return "%s stuck-at-%d" % (self.site, self.value)

    def covers(self, line, value):
        return (line, value) in self.members


class PeNetlist:
    def __init__(self, path, clock="clk"):
        text = open(path).read()
        # Drop the signed qualifier, which the kyupy grammar does not take
        text = re.sub(r"\bwire\s+signed\b", "wire", text)
        self.circuit = verilog.parse(text, tlib=YOSYS_CELLS)
        self.circuit.resolve_tlib_cells(YOSYS_CELLS)

        # Remove alias nets that nothing reads, because kyupy never schedules a stem with an unread branch
        keep = set(self.circuit.io_nodes)
        for node in list(self.circuit.nodes):
            if node.circuit is not None and node not in keep and not any(node.outs):
                self.circuit.remove_dangling_nodes(node, keep=keep)
        self.clock = clock
        self.ports = {}
        for index, node in enumerate(self.circuit.io_nodes):
            match = re.match(r"^(.*?)(?:\[(\d+)\])?$", node.name)
            name, bit = match.group(1), int(match.group(2) or 0)
            self.ports.setdefault(name, {})[bit] = index
        self.cells = dict(self.circuit.stats)
        probe = LogicSim(self.circuit, sims=8, m=2)
        self.computed = set(int(x) for x in probe.ops[:, 1])

    def port_bits(self, name):
        bits = self.ports[name]
        return [bits[i] for i in range(len(bits))]

    # Line names for reports
    def site(self, line):
        driver, reader = line.driver, line.reader
        if driver.kind == "__fork__":
            net = driver.name
            if len(driver.outs) > 1:
                return "%s -> %s.%d" % (net, reader.name, line.reader_pin)
            return net
        if reader.kind == "__fork__":
            return reader.name
        return "%s -> %s.%d" % (driver.name, reader.name, line.reader_pin)

    # Collapse equivalent stuck-at faults on every simulated line
    def fault_list(self):
        computed = self.computed
        circuit = self.circuit
        clock_lines = set()
        clock_node = circuit.io_nodes[self.ports[self.clock][0]]
        stack = [clock_node]
        while stack:
            node = stack.pop()
            for line in node.outs:
                if line is None:
                    continue
                clock_lines.add(line.index)
                if line.reader.kind == "__fork__":
                    stack.append(line.reader)

        parent = {}

        def find(key):
            while parent.get(key, key) != key:
                parent[key] = parent.get(parent[key], parent[key])
                key = parent[key]
            return key

        def union(first, second):
            a, b = find(first), find(second)
            if a != b:
                parent[max(a, b)] = min(a, b)

        for node in circuit.nodes:
            ins = [line for line in node.ins if line is not None]
            outs = [line for line in node.outs if line is not None]
            if not outs:
                continue
            out = outs[0].index
            if node.kind == "__fork__" and len(outs) == 1 and ins:
                for value in (0, 1):
                    union((ins[0].index, value), (out, value))
            elif node.kind in ("BUF1", "DFF") and ins:
                for value in (0, 1):
                    union((ins[0].index, value), (out, value))
            elif node.kind == "INV1" and ins:
                for value in (0, 1):
                    union((ins[0].index, value), (out, 1 - value))
            elif node.kind in CONTROLLING:
                in_value, out_value = CONTROLLING[node.kind]
                for line in ins:
                    union((line.index, in_value), (out, out_value))

        classes = {}
        for line in circuit.lines:
            if line.index in clock_lines or line.index not in computed:
                continue
            for value in (0, 1):
                classes.setdefault(find((line.index, value)), []).append((line.index, value))
        faults = []
        for key in sorted(classes):
            line, value = key
            if line in clock_lines or line not in computed:
                line, value = classes[key][0]
            faults.append(Fault(line, value, self.site(circuit.lines[line]), classes[key]))
        return faults


class FaultSim:
    """Good machine in slot 0, one fault in every further slot"""

    def __init__(self, netlist, faults):
        self.netlist = netlist
        self.faults = faults
        self.slots = len(faults) + 1
        self.sim = LogicSim(netlist.circuit, sims=self.slots, m=2)
        self.nbytes = self.sim.c.shape[-1]
        self.masks = {}
        for slot, fault in enumerate(faults, start=1):
            keep, force = self.masks.setdefault(
                fault.line, (np.full(self.nbytes, 255, np.uint8), np.zeros(self.nbytes, np.uint8)))
            bit = np.uint8(1 << (slot % 8))
            keep[slot // 8] &= ~bit
            if fault.value:
                force[slot // 8] |= bit

    def _inject(self, line, values):
        mask = self.masks.get(line)
        if mask is not None:
            np.bitwise_and(values, mask[0], out=values)
            np.bitwise_or(values, mask[1], out=values)

    def run(self, stimulus, inputs, output, progress=None):
        sim = self.sim
        width = len(output)
        cycles = stimulus.shape[0]
        result = np.zeros((cycles, self.slots), dtype=np.uint64)
        weights = (np.uint64(1) << np.arange(width, dtype=np.uint64))[:, None]
        for cycle in range(cycles):
            sim.s[0, inputs, 0, :] = np.where(stimulus[cycle], 255, 0).astype(np.uint8)[:, None]
            sim.s_to_c()
            sim.c_prop(inject_cb=self._inject)
            sim.c_to_s()
            bits = np.unpackbits(sim.s[1, output, 0, :], axis=-1, bitorder="little")[:, :self.slots]
            result[cycle] = (bits.astype(np.uint64) * weights).sum(axis=0)
            sim.s_ppo_to_ppi()
            if progress and (cycle + 1) % progress == 0:
                print("  [sim] cycle %d of %d" % (cycle + 1, cycles), flush=True)
        return result
