#!/usr/bin/env python3
# Fakeram simulation models
"""Usage: gls_fakeram.py OUT_FILE MACRO [MACRO ...], each named fakeram7_<depth>x<width>
or fakeregfile_<depth>x<width>"""
import re
import sys

CORE = """module mld_gls_fakeram (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  parameter WIDTH = 32;
  parameter DEPTH = 256;
  localparam ADDR_W = $clog2(DEPTH);

  input clk;
  input ce_in;
  input we_in;
  input [ADDR_W-1:0] addr_in;
  input [WIDTH-1:0] wd_in;
  output reg [WIDTH-1:0] rd_out;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // Drive X on every cycle without a read, so logic that uses an idle output is seen
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
"""

RAM = """
// Whole word of an mld_ram_sp, where a testbench can write mem
module mld_gls_ram (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  parameter WIDTH = 32;
  parameter DEPTH = 256;
  localparam ADDR_W = $clog2(DEPTH);

  input clk;
  input ce_in;
  input we_in;
  input [ADDR_W-1:0] addr_in;
  input [WIDTH-1:0] wd_in;
  output reg [WIDTH-1:0] rd_out;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
"""

REGFILE = """
// Register file with one write and one read port. The platform model is not
// used, because it does not compile and ORs the write data into the word.
module mld_gls_fakeregfile (wclk, wen_in, waddr_in, wdata_in, wmask_in, rclk, ren_in, raddr_in, rdata_out);
  parameter WIDTH = 46;
  parameter DEPTH = 32;
  localparam ADDR_W = $clog2(DEPTH);

  input wclk;
  input wen_in;
  input [ADDR_W-1:0] waddr_in;
  input [WIDTH-1:0] wdata_in;
  input [WIDTH-1:0] wmask_in;
  input rclk;
  input ren_in;
  input [ADDR_W-1:0] raddr_in;
  output reg [WIDTH-1:0] rdata_out;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // Write the masked bits
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Drive X on every cycle without a read, as for the single-port macros
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule
"""

REGFILE_WRAPPER = """
module {name} (rdata_out, raddr_in, ren_in, wdata_in, waddr_in, wen_in, wmask_in, rclk, wclk);
  output [{data_msb}:0] rdata_out;
  input [{addr_msb}:0] raddr_in;
  input ren_in;
  input [{data_msb}:0] wdata_in;
  input [{addr_msb}:0] waddr_in;
  input wen_in;
  input [{data_msb}:0] wmask_in;
  input rclk;
  input wclk;

  mld_gls_fakeregfile #(
      .WIDTH({width}),
      .DEPTH({depth})
  ) u_regfile (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule
"""

WRAPPER = """
module {name} (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk;
  input ce_in;
  input we_in;
  input [{addr_msb}:0] addr_in;
  input [{data_msb}:0] wd_in;
  output [{data_msb}:0] rd_out;

  mld_gls_fakeram #(
      .WIDTH({width}),
      .DEPTH({depth})
  ) u_ram (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
"""


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__)
    text = ["// Fakeram simulation models, written by scripts/gls_fakeram.py", "", CORE, RAM, REGFILE]
    for name in sys.argv[2:]:
        match = re.fullmatch(r"(fakeram7|fakeregfile)_(\d+)x(\d+)", name)
        if not match:
            sys.exit(f"[gls] {name}: not a fakeram7_<depth>x<width> or fakeregfile_<depth>x<width> macro")
        kind, depth, width = match.group(1), int(match.group(2)), int(match.group(3))
        wrapper = WRAPPER if kind == "fakeram7" else REGFILE_WRAPPER
        text.append(wrapper.format(name=name, depth=depth, width=width,
                                   addr_msb=(depth - 1).bit_length() - 1, data_msb=width - 1))
    with open(sys.argv[1], "w") as handle:
        handle.write("\n".join(text))


if __name__ == "__main__":
    main()
