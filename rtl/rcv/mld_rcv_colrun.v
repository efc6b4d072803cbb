// One-column run record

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
  reg [19:0] image;
  reg [ 2:0] shift;

  // Recompute the dropped column from the record of the narrowed run
  always @* begin
    colrun_tile = colrun_tile_in;
    bpos = {1'b0, colrun_tile_in[MLD_TC_BOFF_LSB+:MLD_TC_BOFF_W]} + NARROW_COLS;
    colrun_tile[MLD_TC_N0_LSB+:MLD_TC_N0_W] = colrun_tile_in[MLD_TC_N0_LSB+:MLD_TC_N0_W] +
        {10'd0, NARROW_COLS};
    colrun_tile[MLD_TC_NCOLS_LSB+:MLD_TC_NCOLS_W] = 6'd1;

    // Keep the dump of the full run rather than overwrite it with one column
    colrun_tile[MLD_TC_DUMP] = 1'b0;
    colrun_tile[MLD_TC_BOFF_LSB+:MLD_TC_BOFF_W] = bpos[4:0];
    if (bpos[5]) begin
      colrun_tile[MLD_TC_BBASE_LSB+:MLD_SPA_W] = colrun_tile_in[MLD_TC_BBASE2_LSB+:MLD_SPA_W];
    end

    // Move to the second staging image past column 31
    shift = 3'd5;
    image = 20'd0;
    if (({1'b0, colrun_tile_in[MLD_TC_N0_LSB+:5]} + NARROW_COLS) > 6'd31) begin
      if ((colrun_ofmt == MLD_OFMT_INT32) || (colrun_ofmt == MLD_OFMT_FP32)) begin
        shift = 3'd7;
      end else if (colrun_ofmt == MLD_OFMT_BF16) begin
        shift = 3'd6;
      end
      image = {11'd0, colrun_tile_in[MLD_TC_MROWS_LSB+:MLD_TC_MROWS_W]} << shift;
      colrun_tile[MLD_TC_SBASE_LSB+:MLD_SPA_W] = colrun_tile_in[MLD_TC_SBASE_LSB+:MLD_SPA_W] + image;
    end
  end

endmodule
