// Tile checker

module mld_chk (
    clk,
    rst_n,
    rcv_iss_valid,
    feed_iss_ready,
    rcv_iss_slot,
    rcv_iss_tile,
    rcv_iss_role,
    acc_fin_valid,
    acc_fin_tag,
    acc_fin_data,
    acc_fin_dbe,
    cse_wsum_valid,
    cse_wsum_slot,
    cse_wsum,
    cse_wabs,
    cse_nonfinite,
    chk_vrd_valid,
    chk_vrd_slot,
    chk_vrd_class,
    chk_vrd_role_fail,
    chk_vrd_obs_fail,
    chk_vrd_obs_eval,
    chk_vrd_first_row,
    chk_vrd_exc_count,
    chk_kappa,
    chk_nterm,
    chk_dump_valid,
    chk_dump_slot,
    chk_dump_index,
    chk_dump_data,
    chk_dump_busy,
    chk_vrd_valid_dup,
    chk_slot_tap,
    chk_slot_state
);
  parameter ROWS = 32;
  parameter DCOLS = 32;

  // The includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_acc_defs.vh"
  `include "mld_chk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PCOLS = DCOLS + 3;
  localparam DATA_W = PCOLS * 32;
  localparam WSUM_W = (DCOLS + 2) * 32;
  localparam ROLE_W = PCOLS * MLD_ROLE_W;
  localparam CHAIN = (DCOLS + 3) / 4;
  localparam ROW_LAT = 2 * CHAIN + 5 + MLD_CHK_CMP_LAT;
  localparam COL_LAT = 5 + MLD_CHK_CMP_LAT;
  localparam ALIGN = ROW_LAT - COL_LAT;
  localparam PASS_SHIFT = $clog2(ROWS);
  localparam RANK_W = 6;
  localparam LANE_RES_W = 7;
  localparam SIDE_W = 5 + MLD_SLOT_W + MLD_RT_ROW_W;

  input clk;
  input rst_n;
  input rcv_iss_valid;
  input feed_iss_ready;
  input [MLD_SLOT_W-1:0] rcv_iss_slot;
  input [MLD_TC_W-1:0] rcv_iss_tile;
  input [ROLE_W-1:0] rcv_iss_role;
  input acc_fin_valid;
  input [MLD_RT_W-1:0] acc_fin_tag;
  input [DATA_W-1:0] acc_fin_data;
  input [PCOLS-1:0] acc_fin_dbe;
  input cse_wsum_valid;
  input [MLD_SLOT_W-1:0] cse_wsum_slot;
  input [WSUM_W-1:0] cse_wsum;
  input [WSUM_W-1:0] cse_wabs;
  input cse_nonfinite;
  output chk_vrd_valid;
  output [MLD_SLOT_W-1:0] chk_vrd_slot;
  output [MLD_VC_W-1:0] chk_vrd_class;
  output [PCOLS-1:0] chk_vrd_role_fail;
  output [PCOLS-1:0] chk_vrd_obs_fail;
  output [PCOLS-1:0] chk_vrd_obs_eval;
  output [MLD_CHK_FIRST_ROW_W-1:0] chk_vrd_first_row;
  output [MLD_CHK_EXC_W-1:0] chk_vrd_exc_count;
  output [MLD_CHK_REG_W-1:0] chk_kappa;
  output [MLD_CHK_REG_W-1:0] chk_nterm;
  output chk_dump_valid;
  output [MLD_SLOT_W-1:0] chk_dump_slot;
  output [MLD_CHK_DUMP_IDX_W-1:0] chk_dump_index;
  output [31:0] chk_dump_data;
  output chk_dump_busy;
  output chk_vrd_valid_dup;
  output [MLD_SLOT_TAP_W-1:0] chk_slot_tap;
  output [MLD_SLOT_STATE_W-1:0] chk_slot_state;
  genvar lane;

  // Capture the tile on the issue handshake. Depthwise and pooling tiles never reach the
  // array, so they send no rows, take no plan and get no verdict.
  wire [MLD_TC_OPK_W-1:0] issue_opk = rcv_iss_tile[MLD_TC_OPK_LSB+:MLD_TC_OPK_W];
  wire issue_window = (issue_opk == MLD_OPK_DW) || (issue_opk == MLD_OPK_POOL);
  wire issue = rcv_iss_valid && feed_iss_ready && !issue_window;
  reg tile_fp_q[0:MLD_SLOTS-1];
  reg tile_chken_q[0:MLD_SLOTS-1];
  reg tile_dump_q[0:MLD_SLOTS-1];
  reg [MLD_TC_MROWS_W-1:0] tile_mrows_q[0:MLD_SLOTS-1];
  reg [MLD_TC_KLEN_W-1:0] tile_klen_q[0:MLD_SLOTS-1];
  reg [MLD_TC_NCOLS_W-1:0] tile_ncols_q[0:MLD_SLOTS-1];

  always @(posedge clk or negedge rst_n) begin : tile_capture
    integer slot_index;
    if (!rst_n) begin
      for (slot_index = 0; slot_index < MLD_SLOTS; slot_index = slot_index + 1) begin
        tile_fp_q[slot_index] <= 1'b0;
        tile_chken_q[slot_index] <= 1'b0;
        tile_dump_q[slot_index] <= 1'b0;
        tile_mrows_q[slot_index] <= {MLD_TC_MROWS_W{1'b0}};
        tile_klen_q[slot_index] <= {MLD_TC_KLEN_W{1'b0}};
        tile_ncols_q[slot_index] <= {MLD_TC_NCOLS_W{1'b0}};
      end
    end else if (issue) begin
      tile_fp_q[rcv_iss_slot] <= (rcv_iss_tile[MLD_TC_FMTA_LSB+:MLD_FMT_W] != MLD_FMT_INT8);
      tile_chken_q[rcv_iss_slot] <= rcv_iss_tile[MLD_TC_CHKEN];
      tile_dump_q[rcv_iss_slot] <= rcv_iss_tile[MLD_TC_DUMP];
      tile_mrows_q[rcv_iss_slot] <= rcv_iss_tile[MLD_TC_MROWS_LSB+:MLD_TC_MROWS_W];
      tile_klen_q[rcv_iss_slot] <= rcv_iss_tile[MLD_TC_KLEN_LSB+:MLD_TC_KLEN_W];
      tile_ncols_q[rcv_iss_slot] <= rcv_iss_tile[MLD_TC_NCOLS_LSB+:MLD_TC_NCOLS_W];
    end
  end

  // Derive the per-column plan one cycle after capture
  reg derive_valid_q;
  reg [MLD_SLOT_W-1:0] derive_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derive_valid_q <= 1'b0;
      derive_slot_q  <= {MLD_SLOT_W{1'b0}};
    end else begin
      derive_valid_q <= issue;
      derive_slot_q  <= rcv_iss_slot;
    end
  end

  // Rank the data and active columns of the map one cycle after capture
  reg [ROLE_W-1:0] derive_role_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derive_role_q <= {ROLE_W{1'b0}};
    end else if (issue) begin
      derive_role_q <= rcv_iss_role;
    end
  end

  reg [RANK_W-1:0] data_rank, active_rank;
  reg [PCOLS*RANK_W-1:0] derive_rank, derive_active;
  reg [MLD_ROLE_W-1:0] rank_role;

  always @(*) begin : column_rank
    integer lane_index;
    data_rank   = {RANK_W{1'b0}};
    active_rank = {RANK_W{1'b0}};
    for (lane_index = 0; lane_index < PCOLS; lane_index = lane_index + 1) begin
      rank_role = derive_role_q[lane_index*MLD_ROLE_W+:MLD_ROLE_W];
      derive_rank[lane_index*RANK_W+:RANK_W] = data_rank;
      derive_active[lane_index*RANK_W+:RANK_W] = active_rank;
      if (rank_role == MLD_ROLE_DATA) begin
        data_rank = data_rank + 1'b1;
      end
      if (rank_role != MLD_ROLE_OFF) begin
        active_rank = active_rank + 1'b1;
      end
    end
  end

  // Place the magnitude column a cycle ahead of the plan, because the row flags read it on
  // acc_fin_valid, as the tile end row does
  reg [1:0] derive_mag_at;

  always @(*) begin : magnitude_place
    integer lane_index;
    derive_mag_at = 2'd0;
    for (lane_index = DCOLS - 1; lane_index < PCOLS; lane_index = lane_index + 1) begin
      if (derive_role_q[lane_index*MLD_ROLE_W+:MLD_ROLE_W] == MLD_ROLE_MAG) begin
        derive_mag_at = lane_index[1:0] - DCOLS[1:0] + 2'd1;
      end
    end
  end

  // Register the ranks, then derive the plan from them
  reg plan_valid_q;
  reg [MLD_SLOT_W-1:0] plan_slot_q;
  reg [ROLE_W-1:0] plan_role_q;
  reg [PCOLS*RANK_W-1:0] plan_rank_q;
  reg [PCOLS*RANK_W-1:0] plan_active_q;
  reg [RANK_W-1:0] plan_total_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid_q  <= 1'b0;
      plan_slot_q   <= {MLD_SLOT_W{1'b0}};
      plan_role_q   <= {ROLE_W{1'b0}};
      plan_rank_q   <= {(PCOLS * RANK_W) {1'b0}};
      plan_active_q <= {(PCOLS * RANK_W) {1'b0}};
      plan_total_q  <= {RANK_W{1'b0}};
    end else begin
      plan_valid_q <= derive_valid_q;
      if (derive_valid_q) begin
        plan_slot_q   <= derive_slot_q;
        plan_role_q   <= derive_role_q;
        plan_rank_q   <= derive_rank;
        plan_active_q <= derive_active;
        plan_total_q  <= active_rank;
      end
    end
  end

  wire [ROLE_W-1:0] derive_role = plan_role_q;
  reg [PCOLS-1:0] plan_is_role, plan_is_obs;
  reg [PCOLS*MLD_CHK_CK_W-1:0] plan_ckind;
  reg [PCOLS*3-1:0] plan_wsel;
  reg [DCOLS*2-1:0] plan_offset;
  reg [DCOLS-1:0] plan_lane_used;
  reg [1:0] plan_csum_at;
  reg [RANK_W-1:0] active_total, old_width;
  reg [RANK_W-1:0] rank_of[0:PCOLS-1];
  reg [RANK_W-1:0] active_of[0:PCOLS-1];
  reg [MLD_ROLE_W-1:0] role_of;
  reg [2:0] witness_sel;

  always @(*) begin : column_plan
    integer lane_index;
    integer stage_index;
    for (lane_index = 0; lane_index < PCOLS; lane_index = lane_index + 1) begin
      rank_of[lane_index]   = plan_rank_q[lane_index*RANK_W+:RANK_W];
      active_of[lane_index] = plan_active_q[lane_index*RANK_W+:RANK_W];
    end
    active_total = plan_total_q;

    // A witness keeps the logical column it had before the map shifted it out
    old_width = (active_total - 6'd2 < DCOLS[RANK_W-1:0]) ? (active_total - 6'd2) : DCOLS[RANK_W-1:0];

    plan_csum_at = 2'd0;
    for (lane_index = 0; lane_index < PCOLS; lane_index = lane_index + 1) begin
      role_of = derive_role[lane_index*MLD_ROLE_W+:MLD_ROLE_W];
      plan_is_role[lane_index] = (role_of == MLD_ROLE_DATA) || (role_of == MLD_ROLE_CSUM) ||
          (role_of == MLD_ROLE_MAG);
      plan_is_obs[lane_index] = (role_of == MLD_ROLE_MIR) || (role_of == MLD_ROLE_WIT);
      if (active_of[lane_index] < old_width) begin
        witness_sel = lane_index[2:0] - active_of[lane_index][2:0];
      end else if (active_of[lane_index] == old_width) begin
        witness_sel = 3'd3;
      end else begin
        witness_sel = 3'd4;
      end
      case (role_of)
        MLD_ROLE_DATA: begin
          plan_wsel[lane_index*3+:3] = lane_index[2:0] - rank_of[lane_index][2:0];
          plan_ckind[lane_index*MLD_CHK_CK_W+:MLD_CHK_CK_W] = MLD_CHK_CK_DIGIT;
        end
        MLD_ROLE_CSUM: begin
          plan_wsel[lane_index*3+:3] = 3'd3;
          plan_ckind[lane_index*MLD_CHK_CK_W+:MLD_CHK_CK_W] = MLD_CHK_CK_DIGIT;
        end
        MLD_ROLE_MAG, MLD_ROLE_MIR: begin
          plan_wsel[lane_index*3+:3] = 3'd4;
          plan_ckind[lane_index*MLD_CHK_CK_W+:MLD_CHK_CK_W] = MLD_CHK_CK_CORNER;
        end
        MLD_ROLE_WIT: begin
          plan_wsel[lane_index*3+:3] = witness_sel;
          plan_ckind[lane_index*MLD_CHK_CK_W+:MLD_CHK_CK_W] =
              (witness_sel == 3'd4) ? MLD_CHK_CK_CORNER : MLD_CHK_CK_DIGIT;
        end
        default: begin
          plan_wsel[lane_index*3+:3] = 3'd0;
          plan_ckind[lane_index*MLD_CHK_CK_W+:MLD_CHK_CK_W] = MLD_CHK_CK_NONE;
        end
      endcase
      if ((lane_index >= DCOLS - 1) && (role_of == MLD_ROLE_CSUM)) begin
        plan_csum_at = lane_index[1:0] - DCOLS[1:0] + 2'd1;
      end
    end

    // Logical data lane j sits at physical j, j+1 or j+2
    for (lane_index = 0; lane_index < DCOLS; lane_index = lane_index + 1) begin
      plan_offset[lane_index*2+:2] = 2'd0;
      plan_lane_used[lane_index]   = 1'b0;
      for (stage_index = 2; stage_index >= 0; stage_index = stage_index - 1) begin
        if ((derive_role[(lane_index+stage_index)*MLD_ROLE_W+:MLD_ROLE_W] == MLD_ROLE_DATA) &&
            (rank_of[lane_index+stage_index] == lane_index[RANK_W-1:0])) begin
          plan_offset[lane_index*2+:2] = stage_index[1:0];
          plan_lane_used[lane_index]   = 1'b1;
        end
      end
    end
  end

  // Kappa and the base of n from K and M_t
  wire [MLD_TC_KLEN_W-1:0] derive_klen = tile_klen_q[derive_slot_q];
  wire [MLD_TC_MROWS_W-1:0] derive_mrows = tile_mrows_q[derive_slot_q];
  wire [15:0] pass_count = ({3'd0, derive_klen} + ROWS[15:0] - 16'd1) >> PASS_SHIFT;
  wire [15:0] depth = (derive_mrows > 9'd32) ? {7'd0, derive_mrows} : 16'd32;
  wire [MLD_CHK_KAPPA_W-1:0] base_count = {
    ({1'b0, 3'd0, derive_klen} + {1'b0, pass_count}) << 2
  } + {1'b0, ((depth + 16'd3) >> 2) << 1} + 17'd8;
  wire [MLD_CHK_KAPPA_W-1:0] kappa_value = base_count + (base_count >> 4) + 17'd1;

  // Take the factors of K * (D + 3) straight from the issued tile
  localparam PRODUCT_W = MLD_TC_KLEN_W + MLD_CHK_SPAN_W;
  wire [MLD_TC_MROWS_W-1:0] issue_mrows = rcv_iss_tile[MLD_TC_MROWS_LSB+:MLD_TC_MROWS_W];
  reg  [ MLD_TC_KLEN_W-1:0] factor_klen_q;
  reg  [MLD_CHK_SPAN_W-1:0] factor_span_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      factor_klen_q <= {MLD_TC_KLEN_W{1'b0}};
      factor_span_q <= {MLD_CHK_SPAN_W{1'b0}};
    end else if (issue) begin
      factor_klen_q <= rcv_iss_tile[MLD_TC_KLEN_LSB+:MLD_TC_KLEN_W];
      factor_span_q <= ((issue_mrows > 9'd32) ? issue_mrows : 9'd32) + 9'd3;
    end
  end

  // Multiply in the plan cycle, add the base one cycle later
  reg nterm_valid_q;
  reg [MLD_SLOT_W-1:0] nterm_slot_q;
  reg [PRODUCT_W-1:0] nterm_product_q;
  reg [MLD_CHK_KAPPA_W-1:0] nterm_base_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nterm_valid_q <= 1'b0;
      nterm_slot_q <= {MLD_SLOT_W{1'b0}};
      nterm_product_q <= {PRODUCT_W{1'b0}};
      nterm_base_q <= {MLD_CHK_KAPPA_W{1'b0}};
    end else begin
      nterm_valid_q <= derive_valid_q;
      if (derive_valid_q) begin
        nterm_slot_q <= derive_slot_q;
        nterm_product_q <= factor_klen_q * factor_span_q;
        nterm_base_q <= base_count;
      end
    end
  end

  // Halve the product rounding up
  wire [MLD_CHK_NTERM_W-1:0] nterm_value = {{(MLD_CHK_NTERM_W - MLD_CHK_KAPPA_W) {1'b0}}, nterm_base_q} +
      nterm_product_q[PRODUCT_W-1:1] + {{(MLD_CHK_NTERM_W - 1) {1'b0}}, nterm_product_q[0]};

  reg [PCOLS-1:0] plan_is_role_q[0:MLD_SLOTS-1];
  reg [PCOLS-1:0] plan_is_obs_q[0:MLD_SLOTS-1];
  reg [PCOLS*MLD_CHK_CK_W-1:0] plan_ckind_q[0:MLD_SLOTS-1];
  reg [PCOLS*3-1:0] plan_wsel_q[0:MLD_SLOTS-1];
  reg [DCOLS*2-1:0] plan_offset_q[0:MLD_SLOTS-1];
  reg [DCOLS-1:0] plan_lane_used_q[0:MLD_SLOTS-1];
  reg [1:0] plan_csum_at_q[0:MLD_SLOTS-1];
  reg [1:0] plan_mag_at_q[0:MLD_SLOTS-1];
  reg [MLD_CHK_KAPPA_W-1:0] plan_kappa_q[0:MLD_SLOTS-1];
  reg [MLD_CHK_NTERM_W-1:0] plan_nterm_q[0:MLD_SLOTS-1];
  reg [MLD_RT_ROW_W-1:0] plan_end_row_q[0:MLD_SLOTS-1];

  wire derive_fp = tile_fp_q[derive_slot_q];
  wire [MLD_RT_ROW_W-1:0] derive_checks = derive_fp ? MLD_CHK_NCHK_FP : MLD_CHK_NCHK_INT;
  wire [MLD_RT_ROW_W-1:0] derive_end_row = tile_chken_q[derive_slot_q] ?
      (derive_mrows + derive_checks - 9'd1) : (derive_mrows - 9'd1);

  always @(posedge clk or negedge rst_n) begin : plan_store
    integer slot_index;
    if (!rst_n) begin
      for (slot_index = 0; slot_index < MLD_SLOTS; slot_index = slot_index + 1) begin
        plan_is_role_q[slot_index] <= {PCOLS{1'b0}};
        plan_is_obs_q[slot_index] <= {PCOLS{1'b0}};
        plan_ckind_q[slot_index] <= {(PCOLS * MLD_CHK_CK_W) {1'b0}};
        plan_wsel_q[slot_index] <= {(PCOLS * 3) {1'b0}};
        plan_offset_q[slot_index] <= {(DCOLS * 2) {1'b0}};
        plan_lane_used_q[slot_index] <= {DCOLS{1'b0}};
        plan_csum_at_q[slot_index] <= 2'd0;
        plan_mag_at_q[slot_index] <= 2'd0;
        plan_kappa_q[slot_index] <= {MLD_CHK_KAPPA_W{1'b0}};
        plan_end_row_q[slot_index] <= {MLD_RT_ROW_W{1'b0}};
      end
    end else begin
      if (plan_valid_q) begin
        plan_is_role_q[plan_slot_q] <= plan_is_role;
        plan_is_obs_q[plan_slot_q] <= plan_is_obs;
        plan_ckind_q[plan_slot_q] <= plan_ckind;
        plan_wsel_q[plan_slot_q] <= plan_wsel;
        plan_offset_q[plan_slot_q] <= plan_offset;
        plan_lane_used_q[plan_slot_q] <= plan_lane_used;
        plan_csum_at_q[plan_slot_q] <= plan_csum_at;
      end
      if (derive_valid_q) begin
        plan_kappa_q[derive_slot_q]   <= kappa_value;
        plan_end_row_q[derive_slot_q] <= derive_end_row;
        plan_mag_at_q[derive_slot_q]  <= derive_mag_at;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : nterm_store
    integer slot_index;
    if (!rst_n) begin
      for (slot_index = 0; slot_index < MLD_SLOTS; slot_index = slot_index + 1) begin
        plan_nterm_q[slot_index] <= {MLD_CHK_NTERM_W{1'b0}};
      end
    end else if (nterm_valid_q) begin
      plan_nterm_q[nterm_slot_q] <= nterm_value;
    end
  end

  // Weight sums from the encoder
  reg [WSUM_W-1:0] wsum_q[0:MLD_SLOTS-1];
  reg [WSUM_W-1:0] wabs_q[0:MLD_SLOTS-1];
  reg nonfinite_q[0:MLD_SLOTS-1];

  always @(posedge clk or negedge rst_n) begin : weight_flags
    integer slot_index;
    if (!rst_n) begin
      for (slot_index = 0; slot_index < MLD_SLOTS; slot_index = slot_index + 1) begin
        nonfinite_q[slot_index] <= 1'b0;
      end
    end else if (cse_wsum_valid) begin
      nonfinite_q[cse_wsum_slot] <= cse_nonfinite;
    end
  end

  always @(posedge clk) begin
    if (cse_wsum_valid) begin
      wsum_q[cse_wsum_slot] <= cse_wsum;
      wabs_q[cse_wsum_slot] <= cse_wabs;
    end
  end

  // Register the finished row
  reg valid_r0;

  // The tile's format decides the mode, so the pass flags of the tag go unused
  /* verilator lint_off UNUSEDSIGNAL */
  reg [MLD_RT_W-1:0] tag_r0;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [DATA_W-1:0] data_r0;
  reg [PCOLS-1:0] dbe_r0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r0 <= 1'b0;
      tag_r0   <= {MLD_RT_W{1'b0}};
    end else begin
      valid_r0 <= acc_fin_valid;
      tag_r0   <= acc_fin_tag;
    end
  end

  always @(posedge clk) begin
    data_r0 <= acc_fin_data;
    dbe_r0  <= acc_fin_dbe;
  end

  // Find the tile's last row on the way in, so the lanes get their snapshot enable from a flop
  wire [MLD_SLOT_W-1:0] fin_slot = acc_fin_tag[MLD_RT_SLOT_LSB+:MLD_SLOT_W];
  wire end_next = acc_fin_valid &&
      (acc_fin_tag[MLD_RT_ROW_LSB+:MLD_RT_ROW_W] == plan_end_row_q[fin_slot]);
  reg end_r0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_r0 <= 1'b0;
    end else begin
      end_r0 <= end_next;
    end
  end

  // Flag the rows whose magnitude column value is finite and below 2^127
  wire [1:0] fin_mag_at = plan_mag_at_q[fin_slot];
  wire [7:0] fin_mag_exp = acc_fin_data[(DCOLS-1+{30'd0, fin_mag_at})*32+23+:8];
  reg row_mag_good_r0;

  always @(posedge clk) begin
    row_mag_good_r0 <= (fin_mag_exp < MLD_CHK_MAG_EXP_LIM);
  end

  wire [MLD_SLOT_W-1:0] slot_r0 = tag_r0[MLD_RT_SLOT_LSB+:MLD_SLOT_W];
  wire [MLD_RK_W-1:0] kind_r0 = tag_r0[MLD_RT_KIND_LSB+:MLD_RK_W];
  wire [MLD_RT_ROW_W-1:0] row_r0 = tag_r0[MLD_RT_ROW_LSB+:MLD_RT_ROW_W];
  wire fp_r0 = tile_fp_q[slot_r0];
  wire chken_r0 = tile_chken_q[slot_r0];
  wire [DCOLS*2-1:0] offset_r0 = plan_offset_q[slot_r0];
  wire [DCOLS-1:0] lane_used_r0 = plan_lane_used_q[slot_r0];
  wire [31:0] csum_r0 = data_r0[(DCOLS-1+{30'd0, plan_csum_at_q[slot_r0]})*32+:32];
  wire [31:0] mag_r0 = data_r0[(DCOLS-1+{30'd0, plan_mag_at_q[slot_r0]})*32+:32];
  wire [MLD_CHK_KAPPA_W-1:0] kappa_r0 = plan_kappa_q[slot_r0];
  wire [MLD_CHK_NTERM_W-1:0] nterm_r0 = plan_nterm_q[slot_r0];
  wire [PCOLS*3-1:0] wsel_r0 = plan_wsel_q[slot_r0];
  wire [PCOLS*MLD_CHK_CK_W-1:0] ckind_r0 = plan_ckind_q[slot_r0];
  wire [WSUM_W-1:0] wsum_r0 = wsum_q[slot_r0];
  wire [WSUM_W-1:0] wabs_r0 = wabs_q[slot_r0];
  // The magnitude weight check row carries sums of |b|, which the checksum lane does not sum
  wire row_check_r0 = valid_r0 && chken_r0 && (kind_r0 != MLD_RK_MAG) && (kind_r0 != MLD_RK_WABS);

  // Gather logical data lanes
  reg [DCOLS*32-1:0] logical_r0;
  always @(*) begin : gather_lanes
    integer lane_index;
    for (lane_index = 0; lane_index < DCOLS; lane_index = lane_index + 1) begin
      logical_r0[lane_index*32+:32] = lane_used_r0[lane_index] ?
          data_r0[(lane_index + {30'd0, offset_r0[lane_index*2+:2]})*32+:32] : 32'd0;
    end
  end

  // Row checks
  wire [SIDE_W-1:0] row_side_r0 = {
    valid_r0, row_check_r0, end_r0, chken_r0, fp_r0, slot_r0, row_r0
  };
  wire [SIDE_W-1:0] row_res_side;
  wire row_res_eval, row_res_fail;

  mld_chk_row #(
      .DCOLS (DCOLS),
      .SIDE_W(SIDE_W)
  ) u_row (
      .clk         (clk),
      .rst_n       (rst_n),
      .row_int_in  (!fp_r0),
      .row_lanes_in(logical_r0),
      .row_csum_in (csum_r0),
      .row_mag_in  (mag_r0),
      .row_kappa_in(kappa_r0),
      .row_nterm_in(nterm_r0),
      .row_side_in (row_side_r0),
      .row_res_side(row_res_side),
      .row_res_eval(row_res_eval),
      .row_res_fail(row_res_fail)
  );

  // Column checks, one lane per physical column
  wire [PCOLS*LANE_RES_W-1:0] lane_res;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PCOLS-1:0] lane_res_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DATA_W-1:0] lane_recomb;
  wire [DATA_W-1:0] lane_magrow;

  generate
    for (lane = 0; lane < PCOLS; lane = lane + 1) begin : g_lane
      localparam AT0_OK = (lane < DCOLS);
      localparam AT1_OK = (lane >= 1) && (lane < DCOLS + 1);
      localparam AT2_OK = (lane >= 2) && (lane < DCOLS + 2);
      localparam integer AT0 = AT0_OK ? lane : 0;
      localparam integer AT1 = AT1_OK ? lane - 1 : 0;
      localparam integer AT2 = AT2_OK ? lane - 2 : 0;
      reg [31:0] wsum_sel, wabs_sel;

      // Pick the weight sum of the column's logical column
      always @(*) begin
        case (wsel_r0[lane*3+:3])
          3'd3: begin
            wsum_sel = wsum_r0[DCOLS*32+:32];
            wabs_sel = wabs_r0[DCOLS*32+:32];
          end
          3'd4: begin
            wsum_sel = wsum_r0[(DCOLS+1)*32+:32];
            wabs_sel = wabs_r0[(DCOLS+1)*32+:32];
          end
          3'd1: begin
            wsum_sel = AT1_OK ? wsum_r0[AT1*32+:32] : 32'd0;
            wabs_sel = AT1_OK ? wabs_r0[AT1*32+:32] : 32'd0;
          end
          3'd2: begin
            wsum_sel = AT2_OK ? wsum_r0[AT2*32+:32] : 32'd0;
            wabs_sel = AT2_OK ? wabs_r0[AT2*32+:32] : 32'd0;
          end
          default: begin
            wsum_sel = AT0_OK ? wsum_r0[AT0*32+:32] : 32'd0;
            wabs_sel = AT0_OK ? wabs_r0[AT0*32+:32] : 32'd0;
          end
        endcase
      end

      mld_chk_lane u_lane (
          .clk              (clk),
          .rst_n            (rst_n),
          .lane_valid       (valid_r0),
          .lane_int         (!fp_r0),
          .lane_kind        (kind_r0),
          .lane_row         (row_r0),
          .lane_end         (end_r0),
          .lane_end_next    (end_next),
          .lane_value       (data_r0[lane*32+:32]),
          .lane_row_mag_good(row_mag_good_r0),
          .lane_dbe         (dbe_r0[lane]),
          .lane_ckind       (ckind_r0[lane*MLD_CHK_CK_W+:MLD_CHK_CK_W]),
          .lane_wsum        (wsum_sel),
          .lane_wabs        (wabs_sel),
          .lane_kappa       (kappa_r0),
          .lane_nterm       (nterm_r0),
          .lane_res_valid   (lane_res_valid[lane]),
          .lane_col_eval    (lane_res[lane*LANE_RES_W+0]),
          .lane_col_fail    (lane_res[lane*LANE_RES_W+1]),
          .lane_w_eval      (lane_res[lane*LANE_RES_W+2]),
          .lane_w_fail      (lane_res[lane*LANE_RES_W+3]),
          .lane_wide_fail   (lane_res[lane*LANE_RES_W+4]),
          .lane_nonfinite   (lane_res[lane*LANE_RES_W+5]),
          .lane_dbe_seen    (lane_res[lane*LANE_RES_W+6]),
          .lane_recomb      (lane_recomb[lane*32+:32]),
          .lane_magrow      (lane_magrow[lane*32+:32])
      );
    end
  endgenerate

  // Slot of each tile end, timed to the lane results
  reg [COL_LAT:1] end_valid_q;
  reg [MLD_SLOT_W-1:0] end_slot_q[1:COL_LAT];

  always @(posedge clk or negedge rst_n) begin : end_delay
    integer stage_index;
    if (!rst_n) begin
      end_valid_q <= {COL_LAT{1'b0}};
      for (stage_index = 1; stage_index <= COL_LAT; stage_index = stage_index + 1) begin
        end_slot_q[stage_index] <= {MLD_SLOT_W{1'b0}};
      end
    end else begin
      end_valid_q   <= {end_valid_q[COL_LAT-1:1], end_r0};
      end_slot_q[1] <= slot_r0;
      for (stage_index = 2; stage_index <= COL_LAT; stage_index = stage_index + 1) begin
        end_slot_q[stage_index] <= end_slot_q[stage_index-1];
      end
    end
  end

  // Hold lane results until the tile's last row check is done
  reg [PCOLS*LANE_RES_W-1:0] align_q[1:ALIGN];

  always @(posedge clk or negedge rst_n) begin : result_align
    integer stage_index;
    if (!rst_n) begin
      for (stage_index = 1; stage_index <= ALIGN; stage_index = stage_index + 1) begin
        align_q[stage_index] <= {(PCOLS * LANE_RES_W) {1'b0}};
      end
    end else begin
      align_q[1] <= lane_res;
      for (stage_index = 2; stage_index <= ALIGN; stage_index = stage_index + 1) begin
        align_q[stage_index] <= align_q[stage_index-1];
      end
    end
  end

  wire [PCOLS*LANE_RES_W-1:0] lane_res_v = align_q[ALIGN];

  // Accumulate row check results per tile
  wire res_valid = row_res_side[SIDE_W-1];
  wire res_check = row_res_side[SIDE_W-2];
  wire res_end = row_res_side[SIDE_W-3];
  wire res_chken = row_res_side[SIDE_W-4];
  wire res_fp = row_res_side[SIDE_W-5];
  wire [MLD_SLOT_W-1:0] res_slot = row_res_side[MLD_RT_ROW_W+:MLD_SLOT_W];
  wire [MLD_RT_ROW_W-1:0] res_row = row_res_side[0+:MLD_RT_ROW_W];
  wire row_failed = res_valid && res_check && row_res_eval && row_res_fail;
  wire row_exception = res_valid && res_check && !row_res_eval;

  reg row_fail_q;
  reg [MLD_CHK_FIRST_ROW_W-1:0] first_row_q;
  reg [MLD_CHK_EXC_W-1:0] row_exc_q;

  wire row_fail_now = row_fail_q || row_failed;
  wire [MLD_CHK_FIRST_ROW_W-1:0] first_row_now = (!row_fail_q && row_failed) ? res_row : first_row_q;
  wire [MLD_CHK_EXC_W-1:0] row_exc_now = row_exc_q + {{(MLD_CHK_EXC_W - 1) {1'b0}}, row_exception &&
      (row_exc_q != {MLD_CHK_EXC_W{1'b1}})};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_fail_q  <= 1'b0;
      first_row_q <= MLD_CHK_NO_ROW;
      row_exc_q   <= {MLD_CHK_EXC_W{1'b0}};
    end else if (res_valid) begin
      row_fail_q  <= !res_end && row_fail_now;
      first_row_q <= res_end ? MLD_CHK_NO_ROW : first_row_now;
      row_exc_q   <= res_end ? {MLD_CHK_EXC_W{1'b0}} : row_exc_now;
    end
  end

  // Form the verdict at the tile's last row check
  wire [PCOLS-1:0] is_role_v = plan_is_role_q[res_slot];
  wire [PCOLS-1:0] is_obs_v = plan_is_obs_q[res_slot];
  reg [PCOLS-1:0] col_eval_v, w_eval_v, fail32_v, wide_fail_v, nonfinite_v;
  reg [PCOLS-1:0] role_fail_v, obs_fail_v, obs_eval_v;
  reg [RANK_W-1:0] role_fail_count;
  reg [MLD_CHK_EXC_W+1:0] col_exc_count;
  reg [MLD_CHK_EXC_W+1:0] exc_total;
  reg [MLD_VC_W-1:0] class_v;

  always @(*) begin : verdict_form
    integer lane_index;
    // A non-finite result with finite operands and good magnitudes comes from a fault
    for (lane_index = 0; lane_index < PCOLS; lane_index = lane_index + 1) begin
      col_eval_v[lane_index] = lane_res_v[lane_index*LANE_RES_W+0];
      w_eval_v[lane_index] = lane_res_v[lane_index*LANE_RES_W+2];
      wide_fail_v[lane_index] = lane_res_v[lane_index*LANE_RES_W+4];
      nonfinite_v[lane_index] = lane_res_v[lane_index*LANE_RES_W+5] && res_fp &&
          !nonfinite_q[res_slot];
      fail32_v[lane_index] = lane_res_v[lane_index*LANE_RES_W+1] ||
          lane_res_v[lane_index*LANE_RES_W+3] || lane_res_v[lane_index*LANE_RES_W+6] ||
          nonfinite_v[lane_index];
    end

    // Fall back to the 40-bit sums when only row checks fail
    for (lane_index = 0; lane_index < PCOLS; lane_index = lane_index + 1) begin
      role_fail_v[lane_index] = is_role_v[lane_index] && (fail32_v[lane_index] ||
          (row_fail_now && !(|(is_role_v & fail32_v)) && wide_fail_v[lane_index]));
      obs_fail_v[lane_index] = is_obs_v[lane_index] && (fail32_v[lane_index] || wide_fail_v[lane_index]);
      obs_eval_v[lane_index] = is_obs_v[lane_index] && (obs_fail_v[lane_index] ||
          (col_eval_v[lane_index] && w_eval_v[lane_index]));
    end

    role_fail_count = {RANK_W{1'b0}};
    col_exc_count   = {(MLD_CHK_EXC_W + 2) {1'b0}};
    for (lane_index = 0; lane_index < PCOLS; lane_index = lane_index + 1) begin
      role_fail_count = role_fail_count + {{(RANK_W - 1) {1'b0}}, role_fail_v[lane_index]};
      col_exc_count = col_exc_count +
          {{(MLD_CHK_EXC_W + 1) {1'b0}}, is_role_v[lane_index] && !col_eval_v[lane_index]} +
          {{(MLD_CHK_EXC_W + 1) {1'b0}}, is_role_v[lane_index] && !w_eval_v[lane_index]};
    end
    exc_total = {2'b00, row_exc_now} + col_exc_count;

    if (role_fail_count > 6'd2) begin
      class_v = MLD_VC_UNLOC;
    end else if (role_fail_count != 6'd0) begin
      class_v = MLD_VC_LOCATED;
    end else if (row_fail_now) begin
      class_v = MLD_VC_UNLOC;
    end else if (exc_total != {(MLD_CHK_EXC_W + 2) {1'b0}}) begin
      class_v = MLD_VC_DATAEXC;
    end else begin
      class_v = MLD_VC_PASS;
    end
  end

  wire verdict = res_valid && res_end;

  reg vrd_valid_q;
  reg [MLD_SLOT_W-1:0] vrd_slot_q;
  reg [MLD_VC_W-1:0] vrd_class_q;
  reg [PCOLS-1:0] vrd_role_fail_q, vrd_obs_fail_q, vrd_obs_eval_q;
  reg [MLD_CHK_FIRST_ROW_W-1:0] vrd_first_row_q;
  reg [MLD_CHK_EXC_W-1:0] vrd_exc_q;
  reg [MLD_CHK_REG_W-1:0] kappa_q, nterm_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vrd_valid_q <= 1'b0;
      vrd_slot_q <= {MLD_SLOT_W{1'b0}};
      vrd_class_q <= MLD_VC_PASS;
      vrd_role_fail_q <= {PCOLS{1'b0}};
      vrd_obs_fail_q <= {PCOLS{1'b0}};
      vrd_obs_eval_q <= {PCOLS{1'b0}};
      vrd_first_row_q <= MLD_CHK_NO_ROW;
      vrd_exc_q <= {MLD_CHK_EXC_W{1'b0}};
      kappa_q <= {MLD_CHK_REG_W{1'b0}};
      nterm_q <= {MLD_CHK_REG_W{1'b0}};
    end else begin
      vrd_valid_q <= verdict;
      if (verdict) begin
        vrd_slot_q <= res_slot;
        if (res_chken) begin
          vrd_class_q <= class_v;
          vrd_role_fail_q <= role_fail_v;
          vrd_obs_fail_q <= obs_fail_v;
          vrd_obs_eval_q <= obs_eval_v;
          vrd_first_row_q <= first_row_now;
          vrd_exc_q <= (exc_total > {2'b00, {MLD_CHK_EXC_W{1'b1}}}) ? {MLD_CHK_EXC_W{1'b1}} :
              exc_total[MLD_CHK_EXC_W-1:0];
        end else begin
          vrd_class_q <= MLD_VC_PASS;
          vrd_role_fail_q <= {PCOLS{1'b0}};
          vrd_obs_fail_q <= {PCOLS{1'b0}};
          vrd_obs_eval_q <= {PCOLS{1'b0}};
          vrd_first_row_q <= MLD_CHK_NO_ROW;
          vrd_exc_q <= {MLD_CHK_EXC_W{1'b0}};
        end
        if (res_chken && res_fp) begin
          kappa_q <= {{(MLD_CHK_REG_W - MLD_CHK_KAPPA_W) {1'b0}}, plan_kappa_q[res_slot]};
          nterm_q <= {{(MLD_CHK_REG_W - MLD_CHK_NTERM_W) {1'b0}}, plan_nterm_q[res_slot]};
        end
      end
    end
  end

  assign chk_vrd_valid = vrd_valid_q;
  assign chk_vrd_slot = vrd_slot_q;
  assign chk_vrd_class = vrd_class_q;
  assign chk_vrd_role_fail = vrd_role_fail_q;
  assign chk_vrd_obs_fail = vrd_obs_fail_q;
  assign chk_vrd_obs_eval = vrd_obs_eval_q;
  assign chk_vrd_first_row = vrd_first_row_q;
  assign chk_vrd_exc_count = vrd_exc_q;
  assign chk_kappa = kappa_q;
  assign chk_nterm = nterm_q;

  // Checksum dump
  wire dump_done;
  wire dump_row = valid_r0 && tile_dump_q[slot_r0] && chken_r0 && (kind_r0 == MLD_RK_DATA);
  wire dump_start = end_valid_q[COL_LAT] && tile_dump_q[end_slot_q[COL_LAT]] &&
      tile_chken_q[end_slot_q[COL_LAT]];

  mld_chk_dump #(
      .DCOLS(DCOLS)
  ) u_dump (
      .clk           (clk),
      .rst_n         (rst_n),
      .dump_row      (dump_row),
      .dump_row_index(row_r0[7:0]),
      .dump_row_csum (csum_r0),
      .dump_row_mag  (mag_r0),
      .dump_start    (dump_start),
      .dump_slot     (end_slot_q[COL_LAT]),
      .dump_fp       (tile_fp_q[end_slot_q[COL_LAT]]),
      .dump_mrows    (tile_mrows_q[end_slot_q[COL_LAT]]),
      .dump_ncols    (tile_ncols_q[end_slot_q[COL_LAT]]),
      .dump_offset   (plan_offset_q[end_slot_q[COL_LAT]]),
      .dump_csum_at  (plan_csum_at_q[end_slot_q[COL_LAT]]),
      .dump_mag_at   (plan_mag_at_q[end_slot_q[COL_LAT]]),
      .dump_recomb   (lane_recomb),
      .dump_magrow   (lane_magrow),
      .chk_dump_valid(chk_dump_valid),
      .chk_dump_slot (chk_dump_slot),
      .chk_dump_index(chk_dump_index),
      .chk_dump_data (chk_dump_data),
      .dump_done     (dump_done)
  );

  // Hold off the next dumped tile until this dump is out
  // A tile with few passes delivers its rows faster than its dump is read from the
  // single-port RAMs, so mld_rcv issues no dumped tile while another is between issue and dump end.
  wire dump_issue = issue && rcv_iss_tile[MLD_TC_DUMP] && rcv_iss_tile[MLD_TC_CHKEN];
  reg  dump_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dump_busy_q <= 1'b0;
    end else if (dump_issue) begin
      dump_busy_q <= 1'b1;
    end else if (dump_done) begin
      dump_busy_q <= 1'b0;
    end
  end

  assign chk_dump_busy = dump_busy_q;

  // Duplicate verdict valid for mld_saf
  // Keep the duplicate inverted, because synthesis merges two flops with the same input and reset.
  (* keep *)
  reg vrd_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vrd_valid_dup_n_q <= 1'b1;
    end else begin
      vrd_valid_dup_n_q <= !(res_valid && res_end);
    end
  end

  assign chk_vrd_valid_dup = !vrd_valid_dup_n_q;

  // Slot sequencing inputs and state for the mld_saf shadow
  localparam SLOT_ROW_W = 31 + MLD_RT_ROW_W;
  reg [MLD_SLOTS*SLOT_ROW_W-1:0] slot_table;
  always @* begin : slot_table_pack
    integer slot_index;
    for (slot_index = 0; slot_index < MLD_SLOTS; slot_index = slot_index + 1) begin
      slot_table[slot_index*SLOT_ROW_W+:SLOT_ROW_W] = {
        tile_fp_q[slot_index],
        tile_chken_q[slot_index],
        tile_dump_q[slot_index],
        tile_mrows_q[slot_index],
        tile_klen_q[slot_index],
        tile_ncols_q[slot_index],
        plan_end_row_q[slot_index]
      };
    end
  end

  assign chk_slot_tap = {
    issue,
    rcv_iss_slot,
    verdict,
    res_slot,
    rcv_iss_tile[MLD_TC_FMTA_LSB+:MLD_FMT_W],
    rcv_iss_tile[MLD_TC_CHKEN],
    rcv_iss_tile[MLD_TC_DUMP],
    rcv_iss_tile[MLD_TC_MROWS_LSB+:MLD_TC_MROWS_W],
    rcv_iss_tile[MLD_TC_KLEN_LSB+:MLD_TC_KLEN_W],
    rcv_iss_tile[MLD_TC_NCOLS_LSB+:MLD_TC_NCOLS_W]
  };
  assign chk_slot_state = {
    derive_valid_q,
    derive_slot_q,
    plan_valid_q,
    plan_slot_q,
    nterm_valid_q,
    nterm_slot_q,
    vrd_valid_q,
    vrd_slot_q,
    slot_table
  };

endmodule
