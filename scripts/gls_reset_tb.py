#!/usr/bin/env python3
# Reset testbench for one netlist
"""Usage: gls_reset_tb.py NETLIST MODULE OUT_FILE [IDLE_CYCLES]"""
import re
import sys

PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(-?\d+):(-?\d+)\]\s+)?(\S+)\s*;")
FLOP = re.compile(r"^\s*(\w*(?:DFF|DHL|DLL)\w*_ASAP7_75t_R)\s+(\S+)\s*\(", re.M)
CONTROL = re.compile(r"valid|ready|err|alarm|fatal|done|busy|irq|abort|grant|stall|_dup")


def flop_output(cell):
    return "QN" if re.search(r"QN", cell) else "Q"


def main():
    if len(sys.argv) < 4:
        sys.exit(__doc__)
    path, module, out_path = sys.argv[1:4]
    idle_cycles = int(sys.argv[4]) if len(sys.argv) > 4 else 2000
    text = open(path).read()
    ports = []
    for line in text.splitlines():
        match = PORT.match(line)
        if match:
            direction, msb, _, name = match.groups()
            ports.append((direction, name, int(msb) + 1 if msb is not None else 1))
    names = [name for _, name, _ in ports]
    if "clk" not in names or "rst_n" not in names:
        print(f"[reset] {module}: no clk or rst_n port, nothing to check")
        sys.exit(2)
    flops = FLOP.findall(text)
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    control = [name for name, width in outputs if width == 1 and CONTROL.search(name)]

    lines = [f"// Reset check of {module}, written by scripts/gls_reset_tb.py", "",
             "module gls_reset_tb;", "",
             "  reg clk = 1'b0;", "  reg rst_n = 1'b0;", "  always #1.25 clk = ~clk;", ""]
    for direction, name, width in ports:
        if name in ("clk", "rst_n"):
            continue
        kind = "reg" if direction == "input" else "wire"
        init = f" = {width}'d0" if direction == "input" else ""
        lines.append(f"  {kind} [{width - 1}:0] {name}{init};")
    lines.append("")
    lines.append(f"  {module} dut (")
    lines.append(",\n".join(f"      .{name}({name})" for name in names))
    lines.append("  );")
    lines.append("")

    # Count unknown flops through hierarchical references
    lines += ["  function integer unknown_flops;", "    input dummy;", "    begin",
              "      unknown_flops = 0;"]
    for cell, instance in flops:
        # End an escaped name with a space before the pin
        separator = " ." if instance.startswith("\\") else "."
        lines.append(f"      if (dut.{instance}{separator}{flop_output(cell)} === 1'bx) "
                     "unknown_flops = unknown_flops + 1;")
    lines += ["    end", "  endfunction", ""]

    # Count cycles with an unknown control output after reset
    lines += ["  integer errors = 0;", "  integer cycles = 0;", "  reg checking = 1'b0;", ""]
    lines += ["  always @(posedge clk) begin", "    if (checking) begin",
              "      cycles = cycles + 1;"]
    for name in control:
        lines += [f"      if ({name} === 1'bx) begin",
                  "        errors = errors + 1;",
                  "        if (errors <= 10) begin",
                  f'          $display("ERROR {name} unknown %0d cycles after reset", cycles);',
                  "        end",
                  "      end"]
    lines += ["    end", "  end", ""]

    lines += ["  initial begin", "    integer at_release;",
              f'    $display("[reset] {module}: {len(flops)} flops, '
              f'{len(control)} control outputs watched");',
              "    repeat (4) @(posedge clk);",
              '    $display("[reset] %0d flops unknown after 4 cycles in reset", unknown_flops(0));',
              "    repeat (4) @(posedge clk);",
              "    at_release = unknown_flops(0);",
              '    $display("[reset] %0d flops unknown at release", at_release);',
              "    #0.1 rst_n = 1'b1;",
              "    checking = 1'b1;",
              f"    repeat ({idle_cycles}) @(posedge clk);",
              "    #0.1;",
              f'    $display("[reset] %0d flops unknown after {idle_cycles} idle cycles", '
              "unknown_flops(0));"]
    for name, width in outputs:
        lines.append(f'    if (^{name} === 1\'bx) $display("[reset] output {name} unknown: %b", {name});')
    lines += ["    if (errors == 0 && cycles > 0) $display(\"TEST PASSED\");",
              "    else $display(\"TEST FAILED: %0d unknown control samples\", errors);",
              "    $finish;", "  end", "", "endmodule"]
    with open(out_path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
