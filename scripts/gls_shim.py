#!/usr/bin/env python3
# Netlist shims for gate-level simulation
"""Usage: gls_shim.py [--probes PATH,PATH] [--boxed MODULE=PARAM,PARAM] MODULE OUT_DIR KNOWN NETLIST:PARAMS ...

KNOWN lists the outputs that must never be X out of reset, or '-'. PARAMS is
NAME=VALUE,NAME=VALUE or '-'. PROBES are signals inside the unit that the
testbench reads, as dotted paths below the unit (u_shadow.sh_job_state).
"""
import re
import sys

PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(-?\d+):(-?\d+)\]\s+)?(\S+)\s*;")
HEADER = re.compile(r"^module\s+(\S+?)\s*\(", re.M)
FLOP = re.compile(r"^\s*(\w*(?:DFF|DHL|DLL|SDF)\w*_ASAP7_75t_R)\s+(\S+)\s*\(", re.M)
WIRE = re.compile(r"^\s*(?:wire|reg|input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;", re.M)

# Delay every netlist output and probe by a clock-to-output time, so that a
# testbench sampling on the clock edge sees the value before the edge as in RTL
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


def escape(name):
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else f"\\{name} "


def probe_value(path, text, instance):
    """Return the width of a probed signal and an expression that reads it."""
    wires = {}
    for msb, lsb, name in WIRE.findall(text):
        wires[name.lstrip("\\")] = (int(msb) - int(lsb) + 1) if msb else 1
    if path in wires:
        return wires[path], f"{instance}.{escape(path)}"
    width = 0
    while f"{path}[{width}]" in wires:
        width += 1
    if width == 0:
        return flop_value(path, text, instance)
    bits = ", ".join(f"{instance}.{escape(f'{path}[{bit}]')}" for bit in reversed(range(width)))
    return width, "{" + bits + "}"


def flop_value(path, text, instance):
    """Read a memory that synthesis mapped to flops from the flop outputs."""
    # Read the net on the flop output rather than the cell pin, so the same
    # shim serves a netlist whose cells were written out as logic
    pattern = re.compile(r"^\s*(\w+_ASAP7_75t_R)\s+\\" + re.escape(path) +
                         r"\[(\d+)\]\[(\d+)\]_reg\s*\((.*?)\n\s*\);", re.M | re.S)
    flops = {}
    for cell, word, bit, body in pattern.findall(text):
        pin = "QN" if "QN" in cell else "Q"
        net = dict(PIN.findall(body)).get(pin, "").strip()
        if not net:
            sys.exit(f"[gls] probe {path}[{word}][{bit}]: flop output {pin} is open")
        if net.startswith("\\") and " " not in net:
            net += " "
        flops[(int(word), int(bit))] = ("~" if pin == "QN" else "") + f"{instance}.{net}"
    if not flops:
        sys.exit(f"[gls] probe {path} is neither a wire nor flops of the netlist, keep it in synthesis")
    words = max(w for w, _ in flops) + 1
    width = max(b for _, b in flops) + 1
    if len(flops) != words * width:
        sys.exit(f"[gls] probe {path}: {len(flops)} flops do not fill {words} words of {width} bits")
    values = []
    for word in range(words):
        values.append("{" + ", ".join(flops[(word, bit)] for bit in reversed(range(width))) + "}")
    return (width, words), values


def probe_lines(probes, text, instance):
    """Rebuild the scopes of the probed signals so the testbench names resolve."""
    tree = {}
    for probe in probes:
        # A probe written as PATH:WORDS is an unpacked array declared [0:WORDS-1].
        # Synthesis flattens it in declaration order, so word 0 is in the high bits.
        path, _, words = probe.partition(":")
        parts = path.split(".")
        if any(not re.fullmatch(r"[A-Za-z_]\w*", part) for part in parts):
            sys.exit(f"[gls] probe {path}: only plain names are supported")
        node = tree
        for part in parts[:-1]:
            node = node.setdefault(part, {})
        node[parts[-1]] = (path, int(words or 0))
    lines = []

    def emit(node, depth):
        indent = "  " * depth
        for name, child in node.items():
            if isinstance(child, dict):
                lines.append(f"{indent}if (1) begin : {name}")
                emit(child, depth + 1)
                lines.append(f"{indent}end")
            else:
                child, array_words = child
                width, value = probe_value(child, text, instance)
                if array_words and not isinstance(width, tuple):
                    if width % array_words:
                        sys.exit(f"[gls] probe {child}: {width} bits do not split into {array_words} words")
                    word_w = width // array_words
                    lines.append(f"{indent}wire [{width - 1}:0] {name}_bits;")
                    lines.append(f"{indent}wire [{word_w - 1}:0] {name} [0:{array_words - 1}];")
                    lines.append(f"{indent}assign #{OUT_DELAY_NS} {name}_bits = {value};")
                    for word in range(array_words):
                        low = (array_words - 1 - word) * word_w
                        lines.append(f"{indent}assign {name}[{word}] = {name}_bits[{low}+:{word_w}];")
                    print(f"[gls] probe {child}: {array_words} words of {word_w} bits")
                elif isinstance(width, tuple):
                    width, words = width
                    lines.append(f"{indent}wire [{width - 1}:0] {name} [0:{words - 1}];")
                    for word, word_value in enumerate(value):
                        lines.append(f"{indent}assign #{OUT_DELAY_NS} {name}[{word}] = {word_value};")
                    print(f"[gls] probe {child}: {words} words of {width} bits from flops")
                else:
                    lines.append(f"{indent}wire [{width - 1}:0] {name};")
                    lines.append(f"{indent}assign #{OUT_DELAY_NS} {name} = {value};")
                    print(f"[gls] probe {child}: {width} bits")

    emit(tree, 1)
    return lines


MACRO = re.compile(r"^  (fakeram7_(\d+)x(\d+)) (\\\S+|\w+)\s*\((.*?)\n  \);\n", re.M | re.S)
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$", re.M)
SLICE = re.compile(r"\.(?:g_macro\.g_\w+|g_tiled\.g_(wide|narrow)\[(\d+)\]\.g_\d+)\.u_macro$")
MACRO_OUTPUTS = ("ce_in", "we_in", "addr_in", "wd_in")


def extract_rams(text, renamed):
    """Move the RAM macros out of a netlist, leaving their pins as ports."""
    rams = []
    extra_ports, declarations = [], []

    def replace(match):
        _, depth, width, instance, body = match.groups()
        depth, width = int(depth), int(width)
        pins = dict(PIN.findall(body))
        if pins.get("clk", "").strip() != "clk":
            sys.exit(f"[gls] {renamed}: macro {instance} is not clocked by clk")
        index = len(rams)
        addr_w = (depth - 1).bit_length()
        for pin, pin_w in (("ce_in", 1), ("we_in", 1), ("addr_in", addr_w), ("wd_in", width)):
            port = f"ram{index}_{pin}"
            extra_ports.append(port)
            declarations.append(f"  output [{pin_w - 1}:0] {port};")
            declarations.append(f"  assign {port} = {pins[pin]};")
        port = f"ram{index}_rd_out"
        extra_ports.append(port)
        declarations.append(f"  input [{width - 1}:0] {port};")
        declarations.append(f"  assign {pins['rd_out']} = {port};")
        rams.append((index, instance.lstrip("\\").strip(), depth, width, addr_w))
        return ""

    text = MACRO.sub(replace, text)
    if not rams:
        sys.exit(f"[gls] {renamed}: no RAM macros to move out")
    header_end = text.index(");", text.index(f"module {renamed}("))
    text = text[:header_end] + ", " + ", ".join(extra_ports) + text[header_end:]
    # Place the new ports last, after every net they name is declared
    body_end = text.rindex("endmodule")
    text = text[:body_end] + "\n".join(declarations) + "\n" + text[body_end:]
    return text, rams


def ram_lines(rams):
    """Rebuild the RAM instances of the RTL as whole-word models, so a testbench
    that writes their contents (u_ram.mem) reaches the data the netlist reads."""
    groups = {}
    for index, instance, depth, width, addr_w in rams:
        match = SLICE.search(instance)
        if not match:
            sys.exit(f"[gls] macro {instance} is not inside an mld_ram_sp")
        order = (1 if match.group(1) == "narrow" else 0, int(match.group(2) or 0))
        groups.setdefault(instance[:match.start()], []).append((order, index, depth, width, addr_w))
    lines = ["  // RAM contents, rebuilt from the macro pins of the netlist"]
    patterns = {}
    for path, slices in groups.items():
        slices.sort()
        _, first, depth, _, addr_w = slices[0]
        if any(s[2] != depth for s in slices):
            sys.exit(f"[gls] {path}: macros of different depths")
        width = sum(s[3] for s in slices)
        indices = tuple(int(i) for i in re.findall(r"\[(\d+)\]", path))
        pattern = re.sub(r"\[\d+\]", "[]", path)
        patterns.setdefault(pattern, []).append((indices, path, slices, width, depth, addr_w))
    tree = {}
    for number, (pattern, members) in enumerate(patterns.items()):
        shapes = {(m[3], m[4]) for m in members}
        if len(shapes) != 1:
            sys.exit(f"[gls] RAMs at {pattern} differ in shape")
        width, depth = shapes.pop()
        addr_w = members[0][5]
        dims = [max(m[0][d] for m in members) + 1 for d in range(len(members[0][0]))]
        total = 1
        for dim in dims:
            total *= dim
        if total != len(members):
            sys.exit(f"[gls] RAMs at {pattern} do not fill their index ranges")
        ranges = "".join(f"[0:{dim - 1}]" for dim in dims)
        name = f"ram_p{number}"
        lines += [f"  wire {name}_ce {ranges};", f"  wire {name}_we {ranges};",
                  f"  wire [{addr_w - 1}:0] {name}_addr {ranges};",
                  f"  wire [{width - 1}:0] {name}_wd {ranges};", f"  wire [{width - 1}:0] {name}_rd {ranges};"]
        for indices, path, slices, _, _, _ in members:
            element = "".join(f"[{i}]" for i in indices)
            head = f"ram{slices[0][1]}"
            wd = ", ".join(f"ram{s[1]}_wd_in" for s in reversed(slices))
            rd = ", ".join(f"ram{s[1]}_rd_out" for s in reversed(slices))
            lines += [f"  assign {name}_ce{element} = {head}_ce_in;",
                      f"  assign {name}_we{element} = {head}_we_in;",
                      f"  assign {name}_addr{element} = {head}_addr_in;",
                      f"  assign {name}_wd{element} = {{{wd}}};",
                      f"  assign {{{rd}}} = {name}_rd{element};"]
            # Stop when the slices of one word are not driven alike
            for _, other, _, _, _ in slices[1:]:
                lines += ["  always @(posedge clk) begin",
                          f"    if (rst_n && ({head}_ce_in != ram{other}_ce_in || ({head}_ce_in &&",
                          f"        ({head}_we_in != ram{other}_we_in || {head}_addr_in != ram{other}_addr_in)))) begin",
                          f'      $display("[gls] ERROR macros of {path} driven apart at %0t", $time);',
                          "      $fatal(1);",
                          "    end",
                          "  end"]
        node = tree
        parts = pattern.split(".")
        for depth_index, part in enumerate(parts[:-1]):
            node = node.setdefault(part, {})
        node[parts[-1]] = (name, width, depth, len(dims))
    lines.append("")

    def emit(node, level, depth):
        indent = "  " * (depth + 1)
        for part, child in node.items():
            indexed = part.endswith("[]")
            label = part[:-2] if indexed else part
            if isinstance(child, dict):
                if indexed:
                    dim = ram_dim(child, level)
                    lines.append(f"{indent}for (genvar v{level} = 0; v{level} < {dim}; v{level} = v{level} + 1) "
                                 f"begin : {label}")
                    emit(child, level + 1, depth + 1)
                else:
                    lines.append(f"{indent}if (1) begin : {label}")
                    emit(child, level, depth + 1)
                lines.append(f"{indent}end")
            else:
                name, width, ram_depth, _ = child
                element = "".join(f"[v{i}]" for i in range(level))
                lines.extend([f"{indent}mld_gls_ram #(",
                          f"{indent}    .WIDTH({width}),",
                          f"{indent}    .DEPTH({ram_depth})",
                          f"{indent}) {label} (",
                          f"{indent}    .clk  (clk),",
                          f"{indent}    .ce_in  ({name}_ce{element}),",
                          f"{indent}    .we_in  ({name}_we{element}),",
                          f"{indent}    .addr_in({name}_addr{element}),",
                          f"{indent}    .wd_in  ({name}_wd{element}),",
                          f"{indent}    .rd_out ({name}_rd{element})",
                          f"{indent});"])

    def ram_dim(node, level):
        # Size a loop from the index ranges of the RAMs below it
        sizes = set()
        for pattern, members in patterns.items():
            for indices, path, _, _, _, _ in members:
                sizes.add(indices[level] + 1 if level < len(indices) else 0)
        return max(sizes)

    emit(tree, 0, 0)
    lines.append("")
    return lines


def keep_parameters(text, boxed):
    """Drop the parameters that synthesis wrote on a black box beyond those its
    shim selects by, as they include the local parameters of the module."""
    for spec in boxed:
        name, _, kept = spec.partition("=")
        kept = set(kept.split(","))
        block = re.compile(r"^(  " + re.escape(name) + r" #\()\n(.*?)\n(  \) )", re.M | re.S)

        def strip(match):
            lines = [line.strip().rstrip(",") for line in match.group(2).splitlines()]
            lines = [line for line in lines if re.match(r"\.(\w+)\(", line).group(1) in kept]
            return match.group(1) + "\n" + ",\n".join(f"    {line}" for line in lines) + "\n" + match.group(3)

        text, count = block.subn(strip, text)
        print(f"[gls] {count} instances of {name} kept as black boxes, parameters {','.join(sorted(kept))}")
    return text


def main():
    probes = []
    boxed = []
    while len(sys.argv) > 2 and sys.argv[1] in ("--probes", "--boxed"):
        if sys.argv[1] == "--probes":
            probes = [p for p in sys.argv[2].split(",") if p and p != "-"]
        else:
            boxed.append(sys.argv[2])
        del sys.argv[1:3]
    # Move the RAM macros into the shim when the testbench writes RAM contents
    move_rams = "rams" in probes
    probes = [p for p in probes if p != "rams"]
    if len(sys.argv) < 5:
        sys.exit(__doc__)
    module, out_dir = sys.argv[1], sys.argv[2]
    known = [] if sys.argv[3] == "-" else sys.argv[3].split(",")
    sets = []
    texts = []
    for index, spec in enumerate(sys.argv[4:]):
        path, params = spec.split(":", 1)
        values = [] if params == "-" else [tuple(p.split("=", 1)) for p in params.split(",")]
        text, ports, flops = read_netlist(path, module)
        text = keep_parameters(text, boxed)
        renamed = f"{module}__gl{index}"
        text = HEADER.sub(f"module {renamed}(", text, count=1)
        with open(f"{out_dir}/{renamed}.v", "w") as handle:
            handle.write(text)
        rams = []
        if move_rams:
            if index > 0:
                sys.exit(f"[gls] {module}: moving RAMs needs exactly one parameter set")
            moved, rams = extract_rams(text, renamed)
            with open(f"{out_dir}/{renamed}.rams.v", "w") as handle:
                handle.write(moved)
            print(f"[gls] {renamed}: {len(rams)} RAM macros moved into the shim for Verilator")
        sets.append((renamed, values, ports, flops))
        texts.append(text)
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

    for index, _, depth, width, addr_w in rams:
        lines += [f"  wire ram{index}_ce_in;", f"  wire ram{index}_we_in;",
                  f"  wire [{addr_w - 1}:0] ram{index}_addr_in;", f"  wire [{width - 1}:0] ram{index}_wd_in;",
                  f"  wire [{width - 1}:0] ram{index}_rd_out;"]
    if rams:
        lines += ram_lines(rams)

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
        for ram in rams:
            for pin in MACRO_OUTPUTS + ("rd_out",):
                connections.append(f"        .ram{ram[0]}_{pin}(ram{ram[0]}_{pin})")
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

    # Read the probed signals from the netlist of the only set
    if probes:
        if len(sets) != 1:
            sys.exit(f"[gls] {module}: probes need exactly one parameter set")
        lines.append("  // Signals the testbench reads inside the unit")
        lines += probe_lines(probes, texts[0], "g_set0.u_netlist")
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
