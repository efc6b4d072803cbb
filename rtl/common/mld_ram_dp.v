// One-write one-read RAM wrapper

module mld_ram_dp (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);
  parameter WIDTH = 46;
  parameter DEPTH = 32;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input clk;
  input wr_en;
  input [ADDR_W-1:0] wr_addr;
  input [WIDTH-1:0] wr_data;
  input rd_en;
  input [ADDR_W-1:0] rd_addr;
  output [WIDTH-1:0] rd_data;

`ifdef MLD_ASAP7_MACROS

  // Pick the shallowest register file that holds DEPTH words
  localparam SLICE_W = (DEPTH <= 32) ? 46 : 64;
  localparam MACRO_AW = (DEPTH <= 32) ? 5 : (DEPTH <= 64) ? 6 : 7;
  localparam SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;
  localparam PADDED_W = SLICES * SLICE_W;

  wire [MACRO_AW-1:0] macro_wr_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, wr_addr};
  wire [MACRO_AW-1:0] macro_rd_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, rd_addr};
  wire [PADDED_W-1:0] macro_wr_data = {{(PADDED_W - WIDTH) {1'b0}}, wr_data};
  wire [PADDED_W-1:0] macro_rd_data;

  // The macro output is undefined in a cycle that follows no read, and the wrapper does not hold it
  assign rd_data = macro_rd_data[WIDTH-1:0];

  genvar slice;
  generate
    if (DEPTH > 128) begin : g_missing
      $error("mld_ram_dp: no ASAP7 register file for %0d words", DEPTH);
    end else if (DEPTH <= 32) begin : g_32x46
      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (macro_wr_addr),
            .wdata_in (macro_wr_data[slice*SLICE_W+:SLICE_W]),
            .wmask_in ({SLICE_W{1'b1}}),
            .ren_in   (rd_en),
            .raddr_in (macro_rd_addr),
            .rdata_out(macro_rd_data[slice*SLICE_W+:SLICE_W])
        );
      end
    end else if (DEPTH <= 64) begin : g_64x64
      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (macro_wr_addr),
            .wdata_in (macro_wr_data[slice*SLICE_W+:SLICE_W]),
            .wmask_in ({SLICE_W{1'b1}}),
            .ren_in   (rd_en),
            .raddr_in (macro_rd_addr),
            .rdata_out(macro_rd_data[slice*SLICE_W+:SLICE_W])
        );
      end
    end else begin : g_128x64
      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (macro_wr_addr),
            .wdata_in (macro_wr_data[slice*SLICE_W+:SLICE_W]),
            .wmask_in ({SLICE_W{1'b1}}),
            .ren_in   (rd_en),
            .raddr_in (macro_rd_addr),
            .rdata_out(macro_rd_data[slice*SLICE_W+:SLICE_W])
        );
      end
    end
  endgenerate

`else

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_q;

  // Write, and read into the output register
  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
    if (rd_en) begin
      rd_data_q <= mem[rd_addr];
    end
  end

  assign rd_data = rd_data_q;

`endif

endmodule
