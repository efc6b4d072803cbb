// Depthwise identity walk over the lanes

module mld_vpu_wwalk (
    clk,
    rst_n,
    ww_row_fire,
    ww_hold,
    ww_valid,
    ww_kind,
    ww_part,
    ww_row_end,
    ww_fp,
    ww_kappa,
    ww_nterm,
    ww_slot,
    ww_ncols,
    ww_fresh,
    ww_write,
    ww_load_right,
    ww_load_mag,
    ww_load_ones,
    ww_snap,
    ww_unused,
    ww_shift,
    ww_head_part,
    ww_head_right,
    ww_head_mag,
    ww_head_ones,
    ww_head_nf,
    ww_done,
    ww_done_slot,
    ww_fail,
    ww_lane,
    ww_dexc
);
  parameter DCOLS = 32;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_vpu_lane.vh"
  `include "mld_chk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PARTS = 4;
  localparam UPDATE = 3;
  localparam SNAP = 2;
  localparam COMBINE = 6;
  localparam HOLD = DCOLS + SNAP + COMBINE;
  localparam HOLD_W = $clog2(HOLD + 1);
  localparam LANE_W = (DCOLS > 1) ? $clog2(DCOLS) : 1;

  input clk;
  input rst_n;
  input ww_row_fire;
  output ww_hold;
  input ww_valid;
  input [MLD_WK_W-1:0] ww_kind;
  input [1:0] ww_part;
  input ww_row_end;
  input ww_fp;
  input [MLD_CHK_KAPPA_W-1:0] ww_kappa;
  input [MLD_CHK_NTERM_W-1:0] ww_nterm;
  input [MLD_SLOT_W-1:0] ww_slot;
  input [MLD_TC_NCOLS_W-1:0] ww_ncols;
  output [PARTS-1:0] ww_fresh;
  output [PARTS-1:0] ww_write;
  output ww_load_right;
  output ww_load_mag;
  output ww_load_ones;
  output ww_snap;
  output [PARTS-1:0] ww_unused;
  output ww_shift;
  input [PARTS*32-1:0] ww_head_part;
  input [31:0] ww_head_right;
  input [31:0] ww_head_mag;
  input ww_head_ones;
  input ww_head_nf;
  output ww_done;
  output [MLD_SLOT_W-1:0] ww_done_slot;
  output ww_fail;
  output [7:0] ww_lane;
  output ww_dexc;

  // Hold the next row's check taps until the walk has read the last lane's check results
  reg [HOLD_W-1:0] hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= {HOLD_W{1'b0}};
    end else if (ww_row_fire) begin
      hold_q <= HOLD[HOLD_W-1:0] - 1'b1;
    end else if (hold_q != {HOLD_W{1'b0}}) begin
      hold_q <= hold_q - 1'b1;
    end
  end

  assign ww_hold = (hold_q != {HOLD_W{1'b0}});

  // Track which partial sums the row has reached
  wire data = ww_valid && (ww_kind == MLD_WK_DATA);
  reg [PARTS-1:0] fresh_q;
  reg [UPDATE-2:0] upd_valid;
  reg [1:0] upd_part[0:UPDATE-2];
  reg [PARTS-1:0] write_q;
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q   <= {PARTS{1'b1}};
      upd_valid <= {(UPDATE - 1) {1'b0}};
      write_q   <= {PARTS{1'b0}};
      for (s = 0; s < UPDATE - 1; s = s + 1) begin
        upd_part[s] <= 2'd0;
      end
    end else begin
      if (ww_row_end) begin
        fresh_q <= {PARTS{1'b1}};
      end else if (data) begin
        fresh_q[ww_part] <= 1'b0;
      end
      upd_valid   <= {upd_valid[UPDATE-3:0], data};
      upd_part[0] <= ww_part;
      for (s = 1; s < UPDATE - 1; s = s + 1) begin
        upd_part[s] <= upd_part[s-1];
      end
      write_q <= upd_valid[UPDATE-2] ? (4'b0001 << upd_part[UPDATE-2]) : {PARTS{1'b0}};
    end
  end

  assign ww_fresh = fresh_q;
  assign ww_write = write_q;
  assign ww_load_right = ww_valid && (ww_kind == MLD_WK_WSUM);
  assign ww_load_mag = ww_valid && (ww_kind == MLD_WK_WABS);
  assign ww_load_ones = ww_valid && (ww_kind == MLD_WK_ONES);

  // Keep the row's settings for the walk
  reg row_fp_q;
  reg [MLD_CHK_KAPPA_W-1:0] row_kappa_q;
  reg [MLD_CHK_NTERM_W-1:0] row_nterm_q;
  reg [MLD_SLOT_W-1:0] row_slot_q;
  reg [MLD_TC_NCOLS_W-1:0] row_ncols_q;
  reg [PARTS-1:0] row_unused_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_fp_q <= 1'b0;
      row_kappa_q <= {MLD_CHK_KAPPA_W{1'b0}};
      row_nterm_q <= {MLD_CHK_NTERM_W{1'b0}};
      row_slot_q <= {MLD_SLOT_W{1'b0}};
      row_ncols_q <= {MLD_TC_NCOLS_W{1'b0}};
      row_unused_q <= {PARTS{1'b0}};
    end else if (ww_row_end) begin
      row_fp_q <= ww_fp;
      row_kappa_q <= ww_kappa;
      row_nterm_q <= ww_nterm;
      row_slot_q <= ww_slot;
      row_ncols_q <= ww_ncols;
      row_unused_q <= fresh_q;
    end
  end

  assign ww_unused = row_unused_q;

  // Take the snapshot once the row's last partial update has landed
  reg [SNAP-1:0] end_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_q <= {SNAP{1'b0}};
    end else begin
      end_q <= {end_q[SNAP-2:0], ww_row_end};
    end
  end

  wire snap = end_q[SNAP-1];
  assign ww_snap = snap;

  // Step through the lanes as the chain brings them to lane 0
  reg front_busy_q;
  reg [LANE_W-1:0] front_lane_q;
  wire front_last = (front_lane_q == DCOLS[LANE_W-1:0] - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_busy_q <= 1'b0;
      front_lane_q <= {LANE_W{1'b0}};
    end else if (snap) begin
      front_busy_q <= 1'b1;
      front_lane_q <= {LANE_W{1'b0}};
    end else if (front_busy_q) begin
      front_busy_q <= !front_last;
      front_lane_q <= front_last ? {LANE_W{1'b0}} : front_lane_q + 1'b1;
    end
  end

  wire front_used = ({{(MLD_TC_NCOLS_W - LANE_W) {1'b0}}, front_lane_q} < row_ncols_q);

  // Combine the partial sums as (S0 + S1) + (S2 + S3), a partial the row never reached as zero
  wire [31:0] part_in[0:PARTS-1];
  wire [31:0] pair_low;
  wire [31:0] pair_high;
  wire [31:0] left_sum;

  genvar g;
  generate
    for (g = 0; g < PARTS; g = g + 1) begin : g_part
      assign part_in[g] = ww_head_part[g*32+:32] & {32{!row_unused_q[g]}};
    end
  endgenerate

  mld_vpu_fadd u_pair_low (
      .clk(clk),
      .fadd_int(!row_fp_q),
      .fadd_a(part_in[0]),
      .fadd_b(part_in[1]),
      .fadd_sum(pair_low)
  );

  mld_vpu_fadd u_pair_high (
      .clk(clk),
      .fadd_int(!row_fp_q),
      .fadd_a(part_in[2]),
      .fadd_b(part_in[3]),
      .fadd_sum(pair_high)
  );

  mld_vpu_fadd u_left (
      .clk(clk),
      .fadd_int(!row_fp_q),
      .fadd_a(pair_low),
      .fadd_b(pair_high),
      .fadd_sum(left_sum)
  );

  // Carry each lane's place beside the adders
  reg [COMBINE-1:0] tag_valid;
  reg [COMBINE-1:0] tag_last;
  reg [COMBINE-1:0] tag_used;
  reg [MLD_SLOT_W-1:0] tag_slot[0:COMBINE-1];
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid <= {COMBINE{1'b0}};
      tag_last  <= {COMBINE{1'b0}};
      tag_used  <= {COMBINE{1'b0}};
      for (k = 0; k < COMBINE; k = k + 1) begin
        tag_slot[k] <= {MLD_SLOT_W{1'b0}};
      end
    end else begin
      tag_valid   <= {tag_valid[COMBINE-2:0], front_busy_q};
      tag_last    <= {tag_last[COMBINE-2:0], front_busy_q && front_last};
      tag_used    <= {tag_used[COMBINE-2:0], front_used};
      tag_slot[0] <= row_slot_q;
      for (k = 1; k < COMBINE; k = k + 1) begin
        tag_slot[k] <= tag_slot[k-1];
      end
    end
  end

  wire mid_valid = tag_valid[COMBINE-1];
  wire mid_last = tag_last[COMBINE-1];

  // Shift the check results one lane on after each comparison, so the next lane meets its left side
  assign ww_shift = mid_valid && !mid_last;

  // Compare both sides, exactly for INT and within the threshold for FP
  wire cmp_valid;
  wire cmp_eval;
  wire cmp_pass;

  mld_chk_cmp u_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .cmp_valid(mid_valid),
      .cmp_x(left_sum),
      .cmp_y(ww_head_right),
      .cmp_mag(ww_head_mag),
      .cmp_kappa(row_kappa_q),
      .cmp_nterm(row_nterm_q),
      .cmp_onesided(1'b0),
      .cmp_res_valid(cmp_valid),
      .cmp_eval(cmp_eval),
      .cmp_pass(cmp_pass)
  );

  reg [MLD_CHK_CMP_LAT-1:0] res_fp;
  reg [MLD_CHK_CMP_LAT-1:0] res_nf;
  reg [MLD_CHK_CMP_LAT-1:0] res_ones;
  reg [MLD_CHK_CMP_LAT-1:0] res_int_fail;
  reg [MLD_CHK_CMP_LAT-1:0] res_used;
  reg [MLD_SLOT_W-1:0] res_slot[0:MLD_CHK_CMP_LAT-1];
  integer r;

  always @(posedge clk) begin
    res_fp <= {res_fp[MLD_CHK_CMP_LAT-2:0], row_fp_q};
    res_nf <= {res_nf[MLD_CHK_CMP_LAT-2:0], ww_head_nf};
    res_ones <= {res_ones[MLD_CHK_CMP_LAT-2:0], ww_head_ones};
    res_int_fail <= {res_int_fail[MLD_CHK_CMP_LAT-2:0], left_sum != ww_head_right};
    res_used <= {res_used[MLD_CHK_CMP_LAT-2:0], tag_used[COMBINE-1]};
    res_slot[0] <= tag_slot[COMBINE-1];
    for (r = 1; r < MLD_CHK_CMP_LAT; r = r + 1) begin
      res_slot[r] <= res_slot[r-1];
    end
  end

  // Judge one lane
  wire lane_fp = res_fp[MLD_CHK_CMP_LAT-1];
  wire lane_used = res_used[MLD_CHK_CMP_LAT-1];
  wire not_evaluable = lane_fp && (!cmp_eval || res_nf[MLD_CHK_CMP_LAT-1]);
  wire id_fail = lane_fp ? (!not_evaluable && !cmp_pass) : res_int_fail[MLD_CHK_CMP_LAT-1];
  wire ones_fail = res_ones[MLD_CHK_CMP_LAT-1];
  wire lane_fail = lane_used && (id_fail || ones_fail);
  wire lane_dexc = lane_used && not_evaluable;

  // Collect the row's verdict, the first failing lane of the walk being the lowest
  reg [LANE_W-1:0] res_lane_q;
  reg row_fail_q;
  reg row_dexc_q;
  reg [7:0] row_lane_q;
  reg done_q;
  reg [MLD_SLOT_W-1:0] done_slot_q;
  reg fail_q;
  reg dexc_q;
  reg [7:0] lane_q;
  wire res_last = (res_lane_q == DCOLS[LANE_W-1:0] - 1'b1);
  wire [7:0] res_lane = {{(8 - LANE_W) {1'b0}}, res_lane_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_lane_q <= {LANE_W{1'b0}};
      row_fail_q <= 1'b0;
      row_dexc_q <= 1'b0;
      row_lane_q <= MLD_VPU_NO_LANE;
      done_q <= 1'b0;
      done_slot_q <= {MLD_SLOT_W{1'b0}};
      fail_q <= 1'b0;
      dexc_q <= 1'b0;
      lane_q <= MLD_VPU_NO_LANE;
    end else begin
      done_q <= cmp_valid && res_last;
      if (cmp_valid && res_last) begin
        res_lane_q <= {LANE_W{1'b0}};
        row_fail_q <= 1'b0;
        row_dexc_q <= 1'b0;
        row_lane_q <= MLD_VPU_NO_LANE;
        done_slot_q <= res_slot[MLD_CHK_CMP_LAT-1];
        fail_q <= row_fail_q || lane_fail;
        dexc_q <= row_dexc_q || lane_dexc;
        lane_q <= row_fail_q ? row_lane_q : (lane_fail ? res_lane : MLD_VPU_NO_LANE);
      end else if (cmp_valid) begin
        res_lane_q <= res_lane_q + 1'b1;
        row_fail_q <= row_fail_q || lane_fail;
        row_dexc_q <= row_dexc_q || lane_dexc;
        if (lane_fail && !row_fail_q) begin
          row_lane_q <= res_lane;
        end
      end
    end
  end

  assign ww_done = done_q;
  assign ww_done_slot = done_slot_q;
  assign ww_fail = fail_q;
  assign ww_lane = lane_q;
  assign ww_dexc = dexc_q;

endmodule
