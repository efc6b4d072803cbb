// Tail run record

module mld_rcv_colrun (
    colrun_tile_in,
    colrun_ofmt,
    colrun_tile
);
  parameter DCOLS = 32;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NARROW_INT = DCOLS - 1;
  localparam [5:0] NARROW_COLS = NARROW_INT[5:0];

  input [MLD_TC_W-1:0] colrun_tile_in;
  input [2:0] colrun_ofmt;
  output reg [MLD_TC_W-1:0] colrun_tile;

  reg [ 5:0] bpos;
  reg [ 5:0] back;
  reg [19:0] image;
  reg [ 2:0] shift;

  // Recompute the dropped column from the record of the narrowed run
  always @* begin
    if ((colrun_ofmt == MLD_OFMT_INT32) || (colrun_ofmt == MLD_OFMT_FP32)) begin
      shift = 3'd7;
    end else if (colrun_ofmt == MLD_OFMT_BF16) begin
      shift = 3'd6;
    end else begin
      shift = 3'd5;
    end

    // Start the run on the 32-bit staging word of the dropped column.
    // The scratchpad masks whole words, so a narrower run would write zeros over its neighbours.
    bpos = {1'b0, colrun_tile_in[MLD_TC_BOFF_LSB+:MLD_TC_BOFF_W]} + NARROW_COLS;
    if (shift == 3'd6) begin
      back = {5'd0, bpos[0]};
    end else if (shift == 3'd5) begin
      back = {4'd0, bpos[1:0]};
    end else begin
      back = 6'd0;
    end

    colrun_tile = colrun_tile_in;
    colrun_tile[MLD_TC_N0_LSB+:MLD_TC_N0_W] = colrun_tile_in[MLD_TC_N0_LSB+:MLD_TC_N0_W] +
        {10'd0, NARROW_COLS - back};
    colrun_tile[MLD_TC_NCOLS_LSB+:MLD_TC_NCOLS_W] = back + 6'd1;

    // Keep the dump of the full run rather than overwrite it with the tail
    colrun_tile[MLD_TC_DUMP] = 1'b0;
    colrun_tile[MLD_TC_BOFF_LSB+:MLD_TC_BOFF_W] = bpos[4:0] - back[4:0];
    if (bpos[5]) begin
      colrun_tile[MLD_TC_BBASE_LSB+:MLD_SPA_W] = colrun_tile_in[MLD_TC_BBASE2_LSB+:MLD_SPA_W];
    end

    // Move to the second staging image past column 31
    image = 20'd0;
    if (({1'b0, colrun_tile_in[MLD_TC_N0_LSB+:5]} + NARROW_COLS) > 6'd31) begin
      image = {11'd0, colrun_tile_in[MLD_TC_MROWS_LSB+:MLD_TC_MROWS_W]} << shift;
      colrun_tile[MLD_TC_SBASE_LSB+:MLD_SPA_W] = colrun_tile_in[MLD_TC_SBASE_LSB+:MLD_SPA_W] + image;
    end
  end

endmodule
