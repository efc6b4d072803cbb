// Simulation models of the ASAP7 fakeram macros

module mld_gls_fakeram (clk, ce_in, we_in, addr_in, wd_in, rd_out);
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

module fakeram7_2048x39 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk;
  input ce_in;
  input we_in;
  input [10:0] addr_in;
  input [38:0] wd_in;
  output [38:0] rd_out;

  mld_gls_fakeram #(.WIDTH(39), .DEPTH(2048)) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_256x256 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk;
  input ce_in;
  input we_in;
  input [7:0] addr_in;
  input [255:0] wd_in;
  output [255:0] rd_out;

  mld_gls_fakeram #(.WIDTH(256), .DEPTH(256)) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_256x32 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk;
  input ce_in;
  input we_in;
  input [7:0] addr_in;
  input [31:0] wd_in;
  output [31:0] rd_out;

  mld_gls_fakeram #(.WIDTH(32), .DEPTH(256)) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_256x34 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk;
  input ce_in;
  input we_in;
  input [7:0] addr_in;
  input [33:0] wd_in;
  output [33:0] rd_out;

  mld_gls_fakeram #(.WIDTH(34), .DEPTH(256)) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_128x64 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk;
  input ce_in;
  input we_in;
  input [6:0] addr_in;
  input [63:0] wd_in;
  output [63:0] rd_out;

  mld_gls_fakeram #(.WIDTH(64), .DEPTH(128)) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_64x256 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk;
  input ce_in;
  input we_in;
  input [5:0] addr_in;
  input [255:0] wd_in;
  output [255:0] rd_out;

  mld_gls_fakeram #(.WIDTH(256), .DEPTH(64)) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_64x21 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk;
  input ce_in;
  input we_in;
  input [5:0] addr_in;
  input [20:0] wd_in;
  output [20:0] rd_out;

  mld_gls_fakeram #(.WIDTH(21), .DEPTH(64)) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_64x25 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk;
  input ce_in;
  input we_in;
  input [5:0] addr_in;
  input [24:0] wd_in;
  output [24:0] rd_out;

  mld_gls_fakeram #(.WIDTH(25), .DEPTH(64)) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_64x28 (clk, ce_in, we_in, addr_in, wd_in, rd_out);
  input clk;
  input ce_in;
  input we_in;
  input [5:0] addr_in;
  input [27:0] wd_in;
  output [27:0] rd_out;

  mld_gls_fakeram #(.WIDTH(28), .DEPTH(64)) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule
