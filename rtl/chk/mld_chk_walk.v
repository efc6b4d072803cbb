// Tile-end column walk

module mld_chk_walk (
    clk,
    rst_n,
    walk_start,
    walk_int,
    walk_kappa,
    walk_nterm,
    walk_ckind,
    walk_slot,
    walk_dump,
    walk_snap,
    walk_busy,
    walk_res,
    walk_col_valid,
    walk_col_index,
    walk_col_dump,
    walk_col_slot,
    walk_col_recomb,
    walk_col_magrow,
    walk_done
);
  parameter PCOLS = 35;

  // The includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_chk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam COL_W = (PCOLS > 1) ? $clog2(PCOLS) : 1;
  localparam TAG_W = 1 + MLD_SLOT_W + COL_W;

  input clk;
  input rst_n;
  input walk_start;
  input walk_int;
  input [MLD_CHK_KAPPA_W-1:0] walk_kappa;
  input [MLD_CHK_NTERM_W-1:0] walk_nterm;
  input [PCOLS*MLD_CHK_CK_W-1:0] walk_ckind;
  input [MLD_SLOT_W-1:0] walk_slot;
  input walk_dump;
  input [PCOLS*MLD_CHK_SNAP_W-1:0] walk_snap;
  output walk_busy;
  output [PCOLS*MLD_CHK_RES_W-1:0] walk_res;
  output walk_col_valid;
  output [COL_W-1:0] walk_col_index;
  output walk_col_dump;
  output [MLD_SLOT_W-1:0] walk_col_slot;
  output [31:0] walk_col_recomb;
  output [31:0] walk_col_magrow;
  output walk_done;

  // Hold the tile's settings for the walk
  reg tile_int_q;
  reg [MLD_CHK_KAPPA_W-1:0] tile_kappa_q;
  reg [MLD_CHK_NTERM_W-1:0] tile_nterm_q;
  reg [PCOLS*MLD_CHK_CK_W-1:0] tile_ckind_q;
  reg [MLD_SLOT_W-1:0] tile_slot_q;
  reg tile_dump_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_int_q   <= 1'b0;
      tile_kappa_q <= {MLD_CHK_KAPPA_W{1'b0}};
      tile_nterm_q <= {MLD_CHK_NTERM_W{1'b0}};
      tile_ckind_q <= {(PCOLS * MLD_CHK_CK_W) {1'b0}};
      tile_slot_q  <= {MLD_SLOT_W{1'b0}};
      tile_dump_q  <= 1'b0;
    end else if (walk_start) begin
      tile_int_q   <= walk_int;
      tile_kappa_q <= walk_kappa;
      tile_nterm_q <= walk_nterm;
      tile_ckind_q <= walk_ckind;
      tile_slot_q  <= walk_slot;
      tile_dump_q  <= walk_dump;
    end
  end

  // Step a one-hot select and its column number over the lanes
  reg [PCOLS-1:0] select_q;
  reg [COL_W-1:0] column_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= {PCOLS{1'b0}};
      column_q <= {COL_W{1'b0}};
    end else if (walk_start) begin
      select_q <= {{(PCOLS - 1) {1'b0}}, 1'b1};
      column_q <= {COL_W{1'b0}};
    end else begin
      select_q <= select_q << 1;
      column_q <= column_q + {{(COL_W - 1) {1'b0}}, 1'b1};
    end
  end

  assign walk_busy = |select_q;

  // Pick the selected lane's snapshot and check kind
  reg [MLD_CHK_SNAP_W-1:0] snap_pick;
  reg [MLD_CHK_CK_W-1:0] ckind_pick;

  always @(*) begin : lane_pick
    integer lane_index;
    snap_pick  = {MLD_CHK_SNAP_W{1'b0}};
    ckind_pick = {MLD_CHK_CK_W{1'b0}};
    for (lane_index = 0; lane_index < PCOLS; lane_index = lane_index + 1) begin
      snap_pick = snap_pick |
          ({MLD_CHK_SNAP_W{select_q[lane_index]}} & walk_snap[lane_index*MLD_CHK_SNAP_W+:MLD_CHK_SNAP_W]);
      ckind_pick = ckind_pick |
          ({MLD_CHK_CK_W{select_q[lane_index]}} & tile_ckind_q[lane_index*MLD_CHK_CK_W+:MLD_CHK_CK_W]);
    end
  end

  // Check one column per cycle
  wire res_valid;
  wire [TAG_W-1:0] res_tag;
  wire [MLD_CHK_RES_W-1:0] res_bits;

  mld_chk_tend #(
      .TAG_W(TAG_W)
  ) u_tend (
      .clk           (clk),
      .rst_n         (rst_n),
      .tend_valid    (walk_busy),
      .tend_tag      ({tile_dump_q, tile_slot_q, column_q}),
      .tend_int      (tile_int_q),
      .tend_ckind    (ckind_pick),
      .tend_kappa    (tile_kappa_q),
      .tend_nterm    (tile_nterm_q),
      .tend_snap     (snap_pick),
      .tend_res_valid(res_valid),
      .tend_res_tag  (res_tag),
      .tend_res      (res_bits),
      .tend_recomb   (walk_col_recomb),
      .tend_magrow   (walk_col_magrow)
  );

  wire [COL_W-1:0] res_column = res_tag[0+:COL_W];

  // Write each result into its column of the tile's result vector
  reg [PCOLS*MLD_CHK_RES_W-1:0] result_q;

  always @(posedge clk or negedge rst_n) begin : result_write
    integer lane_index;
    if (!rst_n) begin
      result_q <= {(PCOLS * MLD_CHK_RES_W) {1'b0}};
    end else begin
      for (lane_index = 0; lane_index < PCOLS; lane_index = lane_index + 1) begin
        if (res_valid && (res_column == lane_index[COL_W-1:0])) begin
          result_q[lane_index*MLD_CHK_RES_W+:MLD_CHK_RES_W] <= res_bits;
        end
      end
    end
  end

  assign walk_res = result_q;
  assign walk_col_valid = res_valid;
  assign walk_col_index = res_column;
  assign walk_col_dump = res_tag[TAG_W-1];
  assign walk_col_slot = res_tag[COL_W+:MLD_SLOT_W];
  assign walk_done = res_valid && (res_column == PCOLS[COL_W-1:0] - 1'b1);

endmodule
