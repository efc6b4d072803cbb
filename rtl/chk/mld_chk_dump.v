// Checksum dump sequencer

module mld_chk_dump (
    clk,
    rst_n,
    dump_row,
    dump_row_index,
    dump_row_csum,
    dump_row_mag,
    dump_col_valid,
    dump_col_index,
    dump_fp,
    dump_offset,
    dump_csum_at,
    dump_mag_at,
    dump_recomb,
    dump_magrow,
    dump_start,
    dump_slot,
    dump_mrows,
    dump_ncols,
    chk_dump_valid,
    chk_dump_slot,
    chk_dump_index,
    chk_dump_data,
    dump_done
);
  parameter DCOLS = 32;

  // The includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_chk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PCOLS = DCOLS + 3;
  localparam IDX_W = MLD_CHK_DUMP_IDX_W;
  localparam COL_W = (DCOLS > 1) ? $clog2(DCOLS) : 1;
  localparam PCOL_W = $clog2(PCOLS);

  // Keep the lane words in macros from 16 columns up. Below that the three macros are larger
  // than the flops.
  localparam COLUMN_RAM = (DCOLS >= 16);
  localparam COLUMN_RAM_AW = 6;
  localparam COLUMN_RAM_W = 67;

  input clk;
  input rst_n;
  input dump_row;
  input [7:0] dump_row_index;
  input [31:0] dump_row_csum;
  input [31:0] dump_row_mag;
  input dump_col_valid;
  input [PCOL_W-1:0] dump_col_index;
  input dump_fp;
  input [DCOLS*2-1:0] dump_offset;
  input [1:0] dump_csum_at;
  input [1:0] dump_mag_at;
  input [31:0] dump_recomb;
  input [31:0] dump_magrow;
  input dump_start;
  input [MLD_SLOT_W-1:0] dump_slot;
  input [MLD_TC_MROWS_W-1:0] dump_mrows;
  input [MLD_TC_NCOLS_W-1:0] dump_ncols;
  output chk_dump_valid;
  output [MLD_SLOT_W-1:0] chk_dump_slot;
  output [IDX_W-1:0] chk_dump_index;
  output [31:0] chk_dump_data;
  output dump_done;
  // Row words of the checksum and magnitude columns
  reg active_q;
  reg [IDX_W-1:0] index_q;
  reg [IDX_W-1:0] mrows_q;
  reg [IDX_W-1:0] ncols_q;
  reg [MLD_SLOT_W-1:0] slot_q;

  wire [IDX_W-1:0] two_m = {mrows_q[IDX_W-2:0], 1'b0};
  wire in_csum = (index_q < mrows_q);
  wire in_mag = !in_csum && (index_q < two_m);
  // Row words stop below 256, so the high bits of the RAM row stay clear
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IDX_W-1:0] ram_row = in_csum ? index_q : (index_q - mrows_q);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] csum_rdata, mag_rdata;

  mld_ram_sp #(
      .WIDTH(32),
      .DEPTH(256)
  ) u_csum_ram (
      .clk  (clk),
      .ce   (dump_row || (active_q && in_csum)),
      .we   (dump_row),
      .addr (dump_row ? dump_row_index : ram_row[7:0]),
      .wdata(dump_row_csum),
      .rdata(csum_rdata)
  );

  mld_ram_sp #(
      .WIDTH(32),
      .DEPTH(256)
  ) u_mag_ram (
      .clk  (clk),
      .ce   (dump_row || (active_q && in_mag)),
      .we   (dump_row),
      .addr (dump_row ? dump_row_index : ram_row[7:0]),
      .wdata(dump_row_mag),
      .rdata(mag_rdata)
  );

  // Corner and magnitude words of the checksum and magnitude columns
  reg [31:0] corner_q, magrow_csum_q, magrow_mag_q;
  wire [31:0] magrow_word_in = dump_fp ? dump_magrow : 32'd0;
  wire [PCOL_W-1:0] csum_column = DCOLS[PCOL_W-1:0] - 1'b1 + {{(PCOL_W - 2) {1'b0}}, dump_csum_at};
  wire [PCOL_W-1:0] mag_column = DCOLS[PCOL_W-1:0] - 1'b1 + {{(PCOL_W - 2) {1'b0}}, dump_mag_at};

  always @(posedge clk) begin
    if (dump_col_valid && (dump_col_index == csum_column)) begin
      corner_q <= dump_recomb;
      magrow_csum_q <= magrow_word_in;
    end
    if (dump_col_valid && (dump_col_index == mag_column)) begin
      magrow_mag_q <= magrow_word_in;
    end
  end

  // Walk the index
  wire [IDX_W-1:0] column_word = index_q - two_m;

  // Only the low bits address a column once the range is known
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IDX_W-1:0] magrow_word = column_word - ncols_q - 10'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [IDX_W-1:0] last_index = two_m + {ncols_q[IDX_W-2:0], 1'b0} + 10'd2;

  assign dump_done = active_q && (index_q == last_index);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      index_q  <= {IDX_W{1'b0}};
      mrows_q  <= {IDX_W{1'b0}};
      ncols_q  <= {IDX_W{1'b0}};
      slot_q   <= {MLD_SLOT_W{1'b0}};
    end else if (dump_start) begin
      active_q <= 1'b1;
      index_q  <= {IDX_W{1'b0}};
      mrows_q  <= {1'b0, dump_mrows};
      ncols_q  <= {{(IDX_W - MLD_TC_NCOLS_W) {1'b0}}, dump_ncols};
      slot_q   <= dump_slot;
    end else if (active_q) begin
      index_q  <= index_q + 10'd1;
      active_q <= (index_q != last_index);
    end
  end

  // Split the column part of the index into the per-lane words and the three fixed words
  wire in_column = !in_csum && !in_mag;
  wire read_recomb = in_column && (column_word < ncols_q);
  wire read_magrow = in_column && (column_word > ncols_q) &&
      (column_word < {ncols_q[IDX_W-2:0], 1'b0} + 10'd1);
  wire [COL_W-1:0] read_lane = read_recomb ? column_word[COL_W-1:0] : magrow_word[COL_W-1:0];
  wire column_read = active_q && (read_recomb || read_magrow);

  // Per-lane row words in logical order, captured column by column as the walk checks them
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire column_write;
  /* verilator lint_on UNUSEDSIGNAL */
  wire column_in_ram;
  wire [31:0] lane_word;
  wire [63:0] column_rdata;

  generate
    if (COLUMN_RAM) begin : g_column_ram
      reg column_hit;
      reg [COL_W-1:0] column_lane;

      // Find the logical lane of the walked column. An unused lane keeps offset 0 and can sit on
      // the column of a used lane below it, so the lowest matching lane is taken.
      always @(*) begin : column_find
        integer lane_index;
        reg [PCOL_W-1:0] physical;
        column_hit  = 1'b0;
        column_lane = {COL_W{1'b0}};
        for (lane_index = DCOLS - 1; lane_index >= 0; lane_index = lane_index - 1) begin
          physical = lane_index[PCOL_W-1:0] + {{(PCOL_W - 2) {1'b0}}, dump_offset[lane_index*2+:2]};
          if (dump_col_index == physical) begin
            column_hit  = 1'b1;
            column_lane = lane_index[COL_W-1:0];
          end
        end
      end

      // Write at the walk, read during the dump. mld_rcv spaces dumped tiles, so the two never
      // meet and one port serves both.
      assign column_write = dump_col_valid && column_hit;
      wire [COLUMN_RAM_AW-1:0] column_address = {
        {(COLUMN_RAM_AW - COL_W) {1'b0}}, column_write ? column_lane : read_lane
      };
      wire [COLUMN_RAM_W-1:0] column_wdata = {
        {(COLUMN_RAM_W - 64) {1'b0}}, magrow_word_in, dump_recomb
      };
      // The pad bits of the top macro are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [COLUMN_RAM_W-1:0] column_ram_rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      mld_ram_sp #(
          .WIDTH(21),
          .DEPTH(64)
      ) u_column_low (
          .clk  (clk),
          .ce   (column_write || column_read),
          .we   (column_write),
          .addr (column_address),
          .wdata(column_wdata[0+:21]),
          .rdata(column_ram_rdata[0+:21])
      );

      mld_ram_sp #(
          .WIDTH(21),
          .DEPTH(64)
      ) u_column_mid (
          .clk  (clk),
          .ce   (column_write || column_read),
          .we   (column_write),
          .addr (column_address),
          .wdata(column_wdata[21+:21]),
          .rdata(column_ram_rdata[21+:21])
      );

      mld_ram_sp #(
          .WIDTH(25),
          .DEPTH(64)
      ) u_column_high (
          .clk  (clk),
          .ce   (column_write || column_read),
          .we   (column_write),
          .addr (column_address),
          .wdata(column_wdata[42+:25]),
          .rdata(column_ram_rdata[42+:25])
      );

      assign column_in_ram = 1'b1;
      assign column_rdata = column_ram_rdata[63:0];
      assign lane_word = 32'd0;
    end else begin : g_column_flops
      reg [31:0] recomb_q[0:DCOLS-1];
      reg [31:0] magrow_q[0:DCOLS-1];

      always @(posedge clk) begin : column_capture
        integer lane_index;
        reg [PCOL_W-1:0] physical;
        for (lane_index = 0; lane_index < DCOLS; lane_index = lane_index + 1) begin
          physical = lane_index[PCOL_W-1:0] + {{(PCOL_W - 2) {1'b0}}, dump_offset[lane_index*2+:2]};
          if (dump_col_valid && (dump_col_index == physical)) begin
            recomb_q[lane_index] <= dump_recomb;
            magrow_q[lane_index] <= magrow_word_in;
          end
        end
      end

      assign column_write = 1'b0;
      assign column_in_ram = 1'b0;
      assign column_rdata = 64'd0;
      assign lane_word = read_recomb ? recomb_q[read_lane] : magrow_q[read_lane];
    end
  endgenerate

  // Pick the word of the index
  reg [31:0] column_data;
  always @(*) begin
    if (read_recomb || read_magrow) begin
      column_data = lane_word;
    end else if (column_word == ncols_q) begin
      column_data = corner_q;
    end else if (column_word == {ncols_q[IDX_W-2:0], 1'b0} + 10'd1) begin
      column_data = magrow_csum_q;
    end else begin
      column_data = magrow_mag_q;
    end
  end

  // Output one cycle later to meet the RAM read
  wire lane_recomb = column_in_ram && column_read && read_recomb;
  wire lane_magrow = column_in_ram && column_read && read_magrow;
  reg out_valid_q;
  reg [1:0] out_source_q;
  reg [IDX_W-1:0] out_index_q;
  reg [MLD_SLOT_W-1:0] out_slot_q;
  reg [1:0] out_lane_q;
  reg [31:0] out_word_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_source_q <= 2'd0;
      out_index_q  <= {IDX_W{1'b0}};
      out_slot_q   <= {MLD_SLOT_W{1'b0}};
      out_lane_q   <= 2'd0;
    end else begin
      out_valid_q  <= active_q;
      out_source_q <= {in_mag, in_csum};
      out_index_q  <= index_q;
      out_slot_q   <= slot_q;
      out_lane_q   <= {lane_magrow, lane_recomb};
    end
  end

  always @(posedge clk) begin
    out_word_q <= column_data;
  end

  assign chk_dump_valid = out_valid_q;
  assign chk_dump_slot = out_slot_q;
  assign chk_dump_index = out_index_q;
  assign chk_dump_data  = out_source_q[0] ? csum_rdata : (out_source_q[1] ? mag_rdata :
      (out_lane_q[0] ? column_rdata[31:0] : (out_lane_q[1] ? column_rdata[63:32] : out_word_q)));

endmodule
