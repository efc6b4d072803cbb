#!/usr/bin/env python3
"""Compare the register header and the RTL constants with the register map of the specification."""
import os
import re
import subprocess
import sys
import tempfile

errors = 0


def fail(msg):
    global errors
    errors += 1
    print("ERROR: " + msg)


def rst_rows(text, title):
    """Rows of the first list-table after a section title, as lists of cells."""
    sec = text.split("\n" + title + "\n")[1]
    rows, cur = [], None
    for line in sec.splitlines():
        if line.startswith("   * - "):
            cur = [line[7:].strip()]
            rows.append(cur)
        elif line.startswith("     - ") and cur is not None:
            cur.append(line[7:].strip())
        elif line and not line.startswith(" ") and rows:
            break
    return rows[1:]


spec = open("doc/interface.rst").read()
header = open("sw/mld_regs.h").read()
vh = open("rtl/include/mld_cmd_defs.vh").read()
hdefs = {m.group(1): int(m.group(2), 0) for m in re.finditer(r"#define\s+(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\b", header)}
vdefs = {m.group(1): int(m.group(2), 16) for m in re.finditer(r"localparam \[11:0\] (\w+)\s*= 12'h([0-9A-Fa-f]+);", vh)}

print("[regs] register map")
regs = rst_rows(spec, "Registers\n---------")
for off, name, access, reset, _desc in regs:
    name = name.strip("`")
    off = int(off, 16)
    key = "MLD_REG_" + name
    if hdefs.get(key) != off:
        fail("%s is 0x%x in the header, 0x%x in the specification" % (key, hdefs.get(key, -1), off))
    if vdefs.get(key) != off:
        fail("%s is 0x%x in the RTL, 0x%x in the specification" % (key, vdefs.get(key, -1), off))
print("[regs] %d registers compared" % len(regs))

print("[regs] error codes")
codes = rst_rows(spec, "Error codes\n-----------")
count = 0
for code, name, _desc in codes:
    names = [n.strip() for n in name.split(",")]
    values = [int(c.strip(), 16) for c in code.split(",")]
    for n, v in zip(names, values):
        n = "NONE" if n == "none" else n
        key = "MLD_ERR_" + n
        count += 1
        if hdefs.get(key) != v:
            fail("%s is %s in the header, 0x%02x in the specification" % (key, hdefs.get(key), v))
print("[regs] %d error codes compared" % count)

print("[regs] error codes of the header and the RTL")
vcodes = {m.group(1): int(m.group(2), 16) for m in
          re.finditer(r"localparam \[7:0\] (MLD_ERR_\w+)\s*= 8'h([0-9A-Fa-f]+);", open("rtl/include/mld_defs.vh").read())}
for key, v in vcodes.items():
    hkey = key.replace("RD_SLV", "RD_SLVERR").replace("RD_DEC", "RD_DECERR").replace("WR_SLV", "WR_SLVERR")
    hkey = hkey.replace("WR_DEC", "WR_DECERR")
    if hdefs.get(hkey) != v:
        fail("%s is 0x%02x in the RTL, %s in the header" % (key, v, hdefs.get(hkey)))
print("[regs] %d RTL error codes compared" % len(vcodes))

print("[regs] opcodes and descriptor words")
ops = rst_rows(spec, "Descriptor\n----------")
opcode_row = [r for r in ops if r[0] == "0" and r[1] == "7:0"]
if len(opcode_row) != 1:
    fail("no opcode row in the descriptor table")
else:
    named = dict((int(v, 16), n.strip()) for v, n in re.findall(r"(0x[0-9A-Fa-f]+) ([A-Za-z ]+?)(?:,|$)", opcode_row[0][2]))
    hnames = {"GEMM": "GEMM", "convolution": "CONV", "depthwise convolution": "DWCONV", "max pooling": "MAXPOOL",
              "average pooling": "AVGPOOL"}
    vops = {m.group(1): int(m.group(2), 16) for m in
            re.finditer(r"localparam \[7:0\] MLD_OP_(\w+)\s*= 8'h([0-9A-Fa-f]+);", vh)}
    rtl_name = {"DWCONV": "DW"}
    for v, n in named.items():
        key = hnames.get(n)
        if key is None or hdefs.get("MLD_OP_" + key) != v:
            fail("opcode 0x%02x (%s) differs in the header" % (v, n))
        elif vops.get(rtl_name.get(key, key)) != v:
            fail("opcode 0x%02x (%s) differs in the RTL" % (v, n))
    if len(named) != 5:
        fail("%d opcodes in the specification, expected 5" % len(named))
    print("[regs] %d opcodes compared" % len(named))
vwords = {m.group(1): int(m.group(2)) for m in re.finditer(r"localparam (MLD_DW_\w+)\s*= (\d+);", vh)}
for rkey, hkey in (("MLD_DW_IMAP", "MLD_DW_IMAP"), ("MLD_DW_CHAN", "MLD_DW_CHAN"), ("MLD_DW_KERN", "MLD_DW_KERNEL"),
                   ("MLD_DW_PAD", "MLD_DW_PAD"), ("MLD_DW_RES", "MLD_DW_RES_LO"), ("MLD_DW_RSV_FIRST", "MLD_DW_RSV_FIRST"),
                   ("MLD_DW_RSV_LAST", "MLD_DW_RSV_LAST")):
    if vwords.get(rkey) != hdefs.get(hkey):
        fail("%s is %s in the RTL, %s is %s in the header" % (rkey, vwords.get(rkey), hkey, hdefs.get(hkey)))
vmask = re.search(r"MLD_DF_RSV_MASK = 32'h([0-9A-Fa-f_]+);", vh)
if not vmask or int(vmask.group(1).replace("_", ""), 16) != hdefs.get("MLD_D0_RSV_MASK"):
    fail("word 0 reserved mask differs between the RTL and the header")

print("[regs] fixed values and layouts")
for key, want in (("MLD_ID_VALUE", 0x4D4C4430), ("MLD_VERSION_VALUE", 0x00010000),
                  ("MLD_WDOG_DEFAULT_RESET", 0x00100000), ("MLD_DESC_BYTES", 128), ("MLD_STATUS_BYTES", 32),
                  ("MLD_DW_CRC", 31), ("MLD_DW_COOKIE", 21), ("MLD_DW_WIN_LIMIT_LO", 18), ("MLD_D0_BARRIER", 1 << 17),
                  ("MLD_D0_DUMP", 1 << 19), ("MLD_D0_CLIP", 1 << 21), ("MLD_D0_RES", 1 << 22), ("MLD_S0_DONE", 1 << 8),
                  ("MLD_DW_IMAP", 22), ("MLD_DW_KERNEL", 24), ("MLD_DW_RES_HI", 27), ("MLD_DW_RSV_FIRST", 28)):
    if hdefs.get(key) != want:
        fail("%s is %s, expected 0x%x" % (key, hdefs.get(key), want))

# Every mask with a shift must be one contiguous field starting at the shift
for key, mask in hdefs.items():
    if key.endswith("_MASK") and key[:-5] + "_SHIFT" in hdefs:
        sh = hdefs[key[:-5] + "_SHIFT"]
        field = mask >> sh
        if mask & ((1 << sh) - 1) or field & (field + 1):
            fail("%s is not a field at bit %d" % (key, sh))

print("[regs] compile the header")
with tempfile.TemporaryDirectory() as tmp:
    src = os.path.join(tmp, "t.c")
    with open(src, "w") as f:
        f.write('#include <stdio.h>\n#include "mld_regs.h"\nint main(void) {\n')
        for _off, name, *_rest in regs:
            f.write('  printf("%%s %%u\\n", "%s", (unsigned)MLD_REG_%s);\n' % (name.strip("`"), name.strip("`")))
        f.write("  return 0;\n}\n")
    exe = os.path.join(tmp, "t")
    r = subprocess.run(["gcc", "-std=c99", "-Wall", "-Wextra", "-Werror", "-Isw", "-o", exe, src],
                       capture_output=True, text=True)
    if r.returncode:
        fail("header does not compile: " + r.stderr)
    else:
        out = subprocess.run([exe], capture_output=True, text=True).stdout.split()
        got = dict(zip(out[0::2], (int(v) for v in out[1::2])))
        for off, name, *_rest in regs:
            if got.get(name.strip("`")) != int(off, 16):
                fail("compiled offset of %s differs" % name)

print("[regs] %d errors" % errors)
if errors:
    sys.exit(1)
print("TEST PASSED")
