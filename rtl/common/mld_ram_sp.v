// Single-port RAM wrapper

module mld_ram_sp (
    clk,
    ce,
    we,
    addr,
    wdata,
    rdata
);
  parameter WIDTH = 39;
  parameter DEPTH = 2048;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input clk;
  input ce;
  input we;
  input [ADDR_W-1:0] addr;
  input [WIDTH-1:0] wdata;
  output [WIDTH-1:0] rdata;

`ifdef MLD_ASAP7_MACROS

  // Shapes with an ASAP7 fakeram macro
  localparam HAS_MACRO = ((WIDTH == 39) && (DEPTH == 2048)) ||
                         ((WIDTH == 256) && (DEPTH == 256)) ||
                         ((WIDTH == 32) && (DEPTH == 256)) ||
                         ((WIDTH == 34) && (DEPTH == 256)) ||
                         ((WIDTH == 64) && (DEPTH == 128)) ||
                         ((WIDTH == 256) && (DEPTH == 64)) ||
                         ((WIDTH == 21) && (DEPTH == 64)) ||
                         ((WIDTH == 25) && (DEPTH == 64)) ||
                         ((WIDTH == 28) && (DEPTH == 64));

  generate
    if (HAS_MACRO) begin : g_macro
      wire [WIDTH-1:0] macro_rdata;
      reg read_pending_q;
      reg [WIDTH-1:0] hold_q;

      // The macro output is undefined on idle cycles, so keep the last read here
      always @(posedge clk) begin
        read_pending_q <= ce && !we;
        if (read_pending_q) begin
          hold_q <= macro_rdata;
        end
      end

      assign rdata = read_pending_q ? macro_rdata : hold_q;

      if ((WIDTH == 39) && (DEPTH == 2048)) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (macro_rdata)
        );
      end else if ((WIDTH == 256) && (DEPTH == 256)) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (macro_rdata)
        );
      end else if ((WIDTH == 32) && (DEPTH == 256)) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (macro_rdata)
        );
      end else if ((WIDTH == 34) && (DEPTH == 256)) begin : g_256x34
        fakeram7_256x34 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (macro_rdata)
        );
      end else if ((WIDTH == 64) && (DEPTH == 128)) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (macro_rdata)
        );
      end else if ((WIDTH == 256) && (DEPTH == 64)) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (macro_rdata)
        );
      end else if ((WIDTH == 21) && (DEPTH == 64)) begin : g_64x21
        fakeram7_64x21 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (macro_rdata)
        );
      end else if ((WIDTH == 25) && (DEPTH == 64)) begin : g_64x25
        fakeram7_64x25 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (macro_rdata)
        );
      end else begin : g_64x28
        fakeram7_64x28 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata),
            .rd_out (macro_rdata)
        );
      end
    end else begin : g_no_macro
      // Stop elaboration rather than let the flow refuse a large flop array later
      if (WIDTH * DEPTH > 4096) begin : g_missing
        $error("mld_ram_sp: no ASAP7 macro for %0d x %0d", DEPTH, WIDTH);
      end

      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (ce && we) begin
          mem[addr] <= wdata;
        end
        if (ce && !we) begin
          rdata_q <= mem[addr];
        end
      end

      assign rdata = rdata_q;
    end
  endgenerate

`else

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  // Write, or read into the output register
  always @(posedge clk) begin
    if (ce && we) begin
      mem[addr] <= wdata;
    end
    if (ce && !we) begin
      rdata_q <= mem[addr];
    end
  end

  assign rdata = rdata_q;

`endif

endmodule
