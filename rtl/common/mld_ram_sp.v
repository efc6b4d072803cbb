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
    end else if ((WIDTH * DEPTH > 4096) && (DEPTH <= 256)) begin : g_tiled
      // Tile the width with macros of the next depth up: full 256-bit slices, then a
      // remainder of narrow slices when they cost fewer bits than one more wide slice
      localparam MACRO_DEPTH = (DEPTH <= 64) ? 64 : 256;
      localparam MACRO_AW = (DEPTH <= 64) ? 6 : 8;
      localparam WIDE_SLICES = WIDTH / 256;
      localparam REST = WIDTH - WIDE_SLICES * 256;
      localparam NARROW_W = (DEPTH <= 64) ? 28 : 32;
      localparam NARROW_SLICES = (REST == 0) ? 0 : (REST <= 2 * NARROW_W) ? (REST + NARROW_W - 1) / NARROW_W : 0;
      localparam EXTRA_WIDE = ((REST != 0) && (NARROW_SLICES == 0)) ? 1 : 0;
      localparam PADDED_W = (WIDE_SLICES + EXTRA_WIDE) * 256 + NARROW_SLICES * NARROW_W;

      wire [MACRO_AW-1:0] macro_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, addr};
      wire [PADDED_W-1:0] macro_wdata = {{(PADDED_W - WIDTH) {1'b0}}, wdata};
      wire [PADDED_W-1:0] macro_rdata;
      reg read_pending_q;
      reg [WIDTH-1:0] hold_q;

      // The macro outputs are undefined on idle cycles, so keep the last read here
      always @(posedge clk) begin
        read_pending_q <= ce && !we;
        if (read_pending_q) begin
          hold_q <= macro_rdata[WIDTH-1:0];
        end
      end

      assign rdata = read_pending_q ? macro_rdata[WIDTH-1:0] : hold_q;

      genvar slice;
      for (slice = 0; slice < WIDE_SLICES + EXTRA_WIDE; slice = slice + 1) begin : g_wide
        if (MACRO_DEPTH == 64) begin : g_64
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[slice*256+:256]),
              .rd_out (macro_rdata[slice*256+:256])
          );
        end else begin : g_256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[slice*256+:256]),
              .rd_out (macro_rdata[slice*256+:256])
          );
        end
      end

      for (slice = 0; slice < NARROW_SLICES; slice = slice + 1) begin : g_narrow
        localparam BASE = (WIDE_SLICES + EXTRA_WIDE) * 256 + slice * NARROW_W;
        if (MACRO_DEPTH == 64) begin : g_64
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[BASE+:NARROW_W]),
              .rd_out (macro_rdata[BASE+:NARROW_W])
          );
        end else begin : g_256
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[BASE+:NARROW_W]),
              .rd_out (macro_rdata[BASE+:NARROW_W])
          );
        end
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
