#!/usr/bin/env python3
# Netlist preparation for the joined timing of mld_top
"""Usage:
  time_top.py hash MODULE            print a hash of the RTL files that MODULE elaborates
  time_top.py link OUT UNIT_DIR ROW  write the timer netlists of one unit row of syn/gls/top_units.txt
  time_top.py reset NETLIST UNITS    move the unit resets of the mld_top netlist onto the port rst_n_tree
"""
import hashlib
import pathlib
import re
import sys

RTL = pathlib.Path("rtl")
INSTANCE = re.compile(r"^\s*(mld_\w+)\s*(?:#\s*\(.*?\)\s*)?\w+\s*\(", re.M | re.S)
HEADER = re.compile(r"^module\s+(\S+?)\s*\(", re.M)


def module_files():
    files = {}
    for path in sorted(RTL.rglob("*.v")):
        for name in HEADER.findall(path.read_text()):
            files[name] = path
    return files


def rtl_hash(top):
    """Hash every file that the module elaborates, with the include files."""
    files = module_files()
    seen = set()
    stack = [top]
    while stack:
        name = stack.pop()
        if name in seen:
            continue
        if name not in files:
            sys.exit(f"[time] no RTL file holds module {name}")
        seen.add(name)
        text = re.sub(r"//[^\n]*", "", files[name].read_text())
        stack += [child for child in INSTANCE.findall(text) if child in files]
    digest = hashlib.sha1()
    paths = sorted({files[name] for name in seen} | set(RTL.glob("include/*.vh")))
    for path in paths:
        digest.update(str(path).encode())
        digest.update(path.read_bytes())
    print(f"{digest.hexdigest()} {len(seen)} modules")


def set_value(text, name):
    """Read one parameter of a black-box instance as an integer."""
    match = re.search(r"\." + re.escape(name) + r"\(([^)]*)\)", text)
    if not match:
        return None
    value = match.group(1).strip()
    based = re.fullmatch(r"(?:\d+)?'s?([bdh])([0-9a-fA-F_]+)", value)
    if based:
        return int(based.group(2).replace("_", ""), {"b": 2, "d": 10, "h": 16}[based.group(1)])
    if re.fullmatch(r"-?\d+", value):
        return int(value)
    sys.exit(f"[time] parameter {name} has value {value}, which is not an integer")


def link(out, unit_dir, row):
    """Write one netlist per module, with every black-box instance bound to the netlist of its parameter set."""
    fields = row.split()
    modules, default_sets = fields[1], fields[2]
    out = pathlib.Path(out)
    unit_dir = pathlib.Path(unit_dir)
    boxed = {}
    written = []
    for entry in modules.split(","):
        is_boxed = entry.startswith("+")
        entry = entry.lstrip("+")
        module, _, sets = entry.partition(":")
        sets = (sets or default_sets).replace("/", ",").split(";")
        if is_boxed:
            boxed[module] = []
        for index, params in enumerate(sets):
            source = unit_dir / f"{module}_{index}.v"
            if not source.is_file():
                sys.exit(f"[time] {source} missing")
            text = source.read_text()
            if HEADER.findall(text) != [module]:
                sys.exit(f"[time] {source}: expected one module {module}")
            name = module
            if is_boxed:
                name = f"{module}__set{index}"
                text = HEADER.sub(f"module {name}(", text, count=1)
                values = {} if params == "-" else {k: int(v) for k, v in (p.split("=") for p in params.split(","))}
                boxed[module].append((name, values))
            target = out / f"{name}.v"
            target.write_text(text)
            written.append(target)

    # Bind every black-box instance of the first module to its set
    if boxed:
        first = written[0]
        text = first.read_text()
        for module, sets in boxed.items():
            # Take an instance with or without a parameter block
            block = re.compile(r"^(\s*)" + re.escape(module) + r"\s+(?:#\(\s*\n(.*?)\n\s*\)\s*)?(\S+)\s*\(",
                               re.M | re.S)

            def bind(match):
                values = match.group(2) or ""
                chosen = [name for name, wanted in sets
                          if all(set_value(values, key) == value for key, value in wanted.items())]
                if len(chosen) != 1:
                    sys.exit(f"[time] instance {match.group(3)} of {module} matches {len(chosen)} parameter sets")
                return f"{match.group(1)}{chosen[0]} {match.group(3)} ("

            text, count = block.subn(bind, text)
            if re.search(r"^\s*" + re.escape(module) + r"\b", text, re.M):
                sys.exit(f"[time] an instance of {module} in {first} was not bound")
            print(f"[time] {first.name}: {count} instances of {module} bound to {len(sets)} netlists")
        first.write_text(text)
    for path in written:
        print(path)


def reset(netlist, units):
    """Feed the unit resets from a port, and bring the synchronizer output out on another."""
    path = pathlib.Path(netlist)
    text = path.read_text()
    connections = re.findall(r"\.rst_n\(([^()]*)\)", text)
    if len(connections) != len(units.split(",")):
        sys.exit(f"[time] {len(connections)} rst_n pins in {netlist}, expected one per unit ({units})")
    nets = {net.strip() for net in connections}
    if len(nets) != 1:
        sys.exit(f"[time] the unit resets come from {len(nets)} nets: {sorted(nets)}")
    net = nets.pop()
    text = re.sub(r"\.rst_n\([^()]*\)", ".rst_n(rst_n_tree)", text)
    if HEADER.findall(text) != ["mld_top"]:
        sys.exit(f"[time] {netlist}: expected one module mld_top")
    text = HEADER.sub("module mld_top(rst_n_tree, rst_n_sync_out, ", text, count=1)
    declarations = f"  input rst_n_tree;\n  wire rst_n_tree;\n  output rst_n_sync_out;\n  wire rst_n_sync_out;\n" \
                   f"  assign rst_n_sync_out = {net};\n"
    text = re.sub(r"(^module mld_top\([^;]*;\n)", lambda match: match.group(1) + declarations, text, count=1, flags=re.M)
    path.write_text(text)
    print(f"[time] unit resets moved from {net} to rst_n_tree")


if __name__ == "__main__":
    if len(sys.argv) == 3 and sys.argv[1] == "hash":
        rtl_hash(sys.argv[2])
    elif len(sys.argv) == 5 and sys.argv[1] == "link":
        link(*sys.argv[2:])
    elif len(sys.argv) == 4 and sys.argv[1] == "reset":
        reset(*sys.argv[2:])
    else:
        sys.exit(__doc__)
