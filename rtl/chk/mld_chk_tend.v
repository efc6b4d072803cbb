// Shared tile-end check unit

module mld_chk_tend (
    clk,
    rst_n,
    tend_valid,
    tend_tag,
    tend_int,
    tend_ckind,
    tend_kappa,
    tend_nterm,
    tend_snap,
    tend_res_valid,
    tend_res_tag,
    tend_res,
    tend_recomb,
    tend_magrow
);
  parameter TAG_W = 8;

  // The includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_acc_defs.vh"
  `include "mld_chk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input tend_valid;
  input [TAG_W-1:0] tend_tag;
  input tend_int;
  input [MLD_CHK_CK_W-1:0] tend_ckind;
  input [MLD_CHK_KAPPA_W-1:0] tend_kappa;
  input [MLD_CHK_NTERM_W-1:0] tend_nterm;
  input [MLD_CHK_SNAP_W-1:0] tend_snap;
  output tend_res_valid;
  output [TAG_W-1:0] tend_res_tag;
  output [MLD_CHK_RES_W-1:0] tend_res;
  output [31:0] tend_recomb;
  output [31:0] tend_magrow;

  // Unpack the walked column
  wire [31:0] digit0_in = tend_snap[MLD_CHK_SNAP_DIG0_AT+:32];
  wire [31:0] digit1_in = tend_snap[MLD_CHK_SNAP_DIG1_AT+:32];

  // Register the column as the lane snapshot was registered before
  reg snap_valid_q;
  reg snap_int_q;
  reg [TAG_W-1:0] snap_tag_q;
  reg [MLD_CHK_CK_W-1:0] snap_ckind_q;
  reg [31:0] snap_partial_q[0:3];
  reg [31:0] snap_digit0_q, snap_digit1_q, snap_digit2_q, snap_magrow_q, snap_wcheck_q;
  reg [31:0] snap_wabs_check_q;
  reg [31:0] snap_wsum_q, snap_wabs_q;
  reg [31:0] digit_first, digit_second;
  reg [MLD_CHK_WIDE_W-1:0] snap_wide_q;
  reg snap_nonfinite_row_q;
  reg snap_nonfinite_weight_q;
  reg snap_dbe_q;
  reg [MLD_CHK_KAPPA_W-1:0] snap_kappa_q;
  reg [MLD_CHK_NTERM_W-1:0] snap_nterm_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_valid_q <= 1'b0;
    end else begin
      snap_valid_q <= tend_valid;
    end
  end

  always @(posedge clk) begin : column_register
    integer index;
    snap_tag_q <= tend_tag;
    snap_int_q <= tend_int;
    snap_ckind_q <= tend_ckind;
    for (index = 0; index < 4; index = index + 1) begin
      snap_partial_q[index] <= tend_snap[MLD_CHK_SNAP_PART_AT+index*32+:32];
    end
    snap_digit0_q <= digit0_in;
    snap_digit1_q <= digit1_in;
    snap_digit2_q <= tend_snap[MLD_CHK_SNAP_DIG2_AT+:32];
    snap_magrow_q <= tend_snap[MLD_CHK_SNAP_MAG_AT+:32];
    snap_wcheck_q <= tend_snap[MLD_CHK_SNAP_WCHK_AT+:32];
    snap_wabs_check_q <= tend_snap[MLD_CHK_SNAP_WABSCHK_AT+:32];
    snap_wsum_q <= tend_snap[MLD_CHK_SNAP_WSUM_AT+:32];
    snap_wabs_q <= tend_snap[MLD_CHK_SNAP_WABS_AT+:32];
    snap_wide_q <= tend_snap[MLD_CHK_SNAP_WIDE_AT+:MLD_CHK_WIDE_W];
    snap_nonfinite_row_q <= tend_snap[MLD_CHK_SNAP_NONFINITE_ROW_AT];
    snap_nonfinite_weight_q <= tend_snap[MLD_CHK_SNAP_NONFINITE_WEIGHT_AT];
    snap_dbe_q <= tend_snap[MLD_CHK_SNAP_DBE_AT];
    snap_kappa_q <= tend_kappa;
    snap_nterm_q <= tend_nterm;
    // INT recombines as (r1 << 8) + r0, FP as r0 + r1
    digit_first <= tend_int ? {digit1_in[23:0], 8'd0} : digit0_in;
    digit_second <= tend_int ? digit0_in : digit1_in;
  end

  // Combine partial sums and recombine digits
  wire [31:0] pair_low, pair_high, digit_pair, column_sum, recomb;
  reg [31:0] digit2_c1, digit2_c2;
  reg int_c1, int_c2;

  always @(posedge clk) begin
    digit2_c1 <= snap_int_q ? 32'd0 : snap_digit2_q;
    digit2_c2 <= digit2_c1;
    int_c1 <= snap_int_q;
    int_c2 <= int_c1;
  end

  mld_chk_add u_pair_low (
      .clk    (clk),
      .add_int(snap_int_q),
      .add_a  (snap_partial_q[0]),
      .add_b  (snap_partial_q[1]),
      .add_sum(pair_low)
  );

  mld_chk_add u_pair_high (
      .clk    (clk),
      .add_int(snap_int_q),
      .add_a  (snap_partial_q[2]),
      .add_b  (snap_partial_q[3]),
      .add_sum(pair_high)
  );

  mld_chk_add u_digit_pair (
      .clk    (clk),
      .add_int(snap_int_q),
      .add_a  (digit_first),
      .add_b  (digit_second),
      .add_sum(digit_pair)
  );

  mld_chk_add u_column (
      .clk    (clk),
      .add_int(int_c2),
      .add_a  (pair_low),
      .add_b  (pair_high),
      .add_sum(column_sum)
  );

  mld_chk_add u_recomb (
      .clk    (clk),
      .add_int(int_c2),
      .add_a  (digit_pair),
      .add_b  (digit2_c2),
      .add_sum(recomb)
  );

  // Weight check, started from the snapshot
  wire w_cmp_eval, w_cmp_pass;

  // The column comparator's valid marks the lane result
  /* verilator lint_off UNUSEDSIGNAL */
  wire w_cmp_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  mld_chk_cmp u_weight_cmp (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmp_valid    (snap_valid_q),
      .cmp_x        (snap_wcheck_q),
      .cmp_y        (snap_wsum_q),
      .cmp_mag      (snap_wabs_q),
      .cmp_kappa    (snap_kappa_q),
      .cmp_nterm    (snap_nterm_q),
      .cmp_onesided (1'b0),
      .cmp_res_valid(w_cmp_valid),
      .cmp_eval     (w_cmp_eval),
      .cmp_pass     (w_cmp_pass)
  );

  // Magnitude weight check, against the sum of |b|
  wire wabs_cmp_eval, wabs_cmp_pass;

  // The column comparator's valid marks the lane result
  /* verilator lint_off UNUSEDSIGNAL */
  wire wabs_cmp_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  mld_chk_cmp u_wabs_cmp (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmp_valid    (snap_valid_q),
      .cmp_x        (snap_wabs_check_q),
      .cmp_y        (snap_wabs_q),
      .cmp_mag      (snap_wabs_q),
      .cmp_kappa    (snap_kappa_q),
      .cmp_nterm    (snap_nterm_q),
      .cmp_onesided (1'b0),
      .cmp_res_valid(wabs_cmp_valid),
      .cmp_eval     (wabs_cmp_eval),
      .cmp_pass     (wabs_cmp_pass)
  );

  // Carry the snapshot beside the adders
  localparam SIDE_W = 6 + MLD_CHK_CK_W + MLD_CHK_KAPPA_W + MLD_CHK_NTERM_W + 32;
  localparam CK_AT = 32 + MLD_CHK_KAPPA_W + MLD_CHK_NTERM_W;
  localparam SIDE_STAGES = 4;
  wire [MLD_CHK_WIDE_W-1:0] recomb_wide = {{(MLD_CHK_WIDE_W - 32) {snap_digit1_q[31]}}, snap_digit1_q} * 256 +
      {{(MLD_CHK_WIDE_W - 32) {snap_digit0_q[31]}}, snap_digit0_q};
  wire wide_fail_c0 = (snap_wide_q != recomb_wide);
  wire w_int_fail_c0 = (snap_wcheck_q != snap_wsum_q) || (snap_wabs_check_q != snap_wabs_q);
  wire magrow_good_c0 = (snap_magrow_q[30:23] < MLD_CHK_MAG_EXP_LIM);
  wire wabs_good_c0 = (snap_wabs_q[30:23] < MLD_CHK_MAG_EXP_LIM);
  wire nonfinite_c0 = magrow_good_c0 && (snap_nonfinite_row_q || (snap_nonfinite_weight_q && wabs_good_c0));
  wire [SIDE_W-1:0] side_c0 = {
    snap_valid_q,
    snap_int_q,
    wide_fail_c0,
    w_int_fail_c0,
    nonfinite_c0,
    snap_dbe_q,
    snap_ckind_q,
    snap_kappa_q,
    snap_nterm_q,
    snap_magrow_q
  };
  reg [SIDE_W-1:0] side_q[1:SIDE_STAGES];

  always @(posedge clk or negedge rst_n) begin : side_delay
    integer index;
    if (!rst_n) begin
      for (index = 1; index <= SIDE_STAGES; index = index + 1) begin
        side_q[index] <= {SIDE_W{1'b0}};
      end
    end else begin
      side_q[1] <= side_c0;
      for (index = 2; index <= SIDE_STAGES; index = index + 1) begin
        side_q[index] <= side_q[index-1];
      end
    end
  end

  wire [SIDE_W-1:0] side_c4 = side_q[SIDE_STAGES];
  wire valid_c4 = side_c4[SIDE_W-1];
  wire [MLD_CHK_CK_W-1:0] ckind_c4 = side_c4[CK_AT+:MLD_CHK_CK_W];
  wire [MLD_CHK_KAPPA_W-1:0] kappa_c4 = side_c4[32+MLD_CHK_NTERM_W+:MLD_CHK_KAPPA_W];
  wire [MLD_CHK_NTERM_W-1:0] nterm_c4 = side_c4[32+:MLD_CHK_NTERM_W];
  wire [31:0] magrow_c4 = side_c4[0+:32];
  wire corner_c4 = (ckind_c4 == MLD_CHK_CK_CORNER);

  // Column check against the digits, or the one-sided corner check
  wire col_cmp_valid, col_cmp_eval, col_cmp_pass;

  mld_chk_cmp u_column_cmp (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmp_valid    (valid_c4),
      .cmp_x        (column_sum),
      .cmp_y        (corner_c4 ? magrow_c4 : recomb),
      .cmp_mag      (magrow_c4),
      .cmp_kappa    (kappa_c4),
      .cmp_nterm    (nterm_c4),
      .cmp_onesided (corner_c4),
      .cmp_res_valid(col_cmp_valid),
      .cmp_eval     (col_cmp_eval),
      .cmp_pass     (col_cmp_pass)
  );

  // Hold results until the column comparator finishes
  localparam TAIL = MLD_CHK_CMP_LAT;
  reg [SIDE_W-1:0] side_tail_q[1:TAIL];
  reg [31:0] recomb_tail_q[1:TAIL];
  reg [TAIL:1] int_equal_tail_q;
  reg [4:1] w_eval_q, w_fail_q;

  always @(posedge clk or negedge rst_n) begin : result_tail
    integer stage_index;
    if (!rst_n) begin
      for (stage_index = 1; stage_index <= TAIL; stage_index = stage_index + 1) begin
        side_tail_q[stage_index] <= {SIDE_W{1'b0}};
      end
    end else begin
      side_tail_q[1] <= side_c4;
      for (stage_index = 2; stage_index <= TAIL; stage_index = stage_index + 1) begin
        side_tail_q[stage_index] <= side_tail_q[stage_index-1];
      end
    end
  end

  always @(posedge clk) begin : value_tail
    integer stage_index;
    recomb_tail_q[1] <= recomb;
    for (stage_index = 2; stage_index <= TAIL; stage_index = stage_index + 1) begin
      recomb_tail_q[stage_index] <= recomb_tail_q[stage_index-1];
    end
    int_equal_tail_q <= {int_equal_tail_q[TAIL-1:1], column_sum == recomb};
  end

  // The weight result comes four cycles ahead of the column result
  always @(posedge clk) begin
    w_eval_q <= {w_eval_q[3:1], w_cmp_eval && wabs_cmp_eval};
    w_fail_q <= {w_fail_q[3:1], (w_cmp_eval && !w_cmp_pass) || (wabs_cmp_eval && !wabs_cmp_pass)};
  end

  wire [SIDE_W-1:0] side_done = side_tail_q[TAIL];
  wire int_done = side_done[SIDE_W-2];
  wire [MLD_CHK_CK_W-1:0] ckind_done = side_done[CK_AT+:MLD_CHK_CK_W];
  wire checked_done = int_done ? (ckind_done == MLD_CHK_CK_DIGIT) : (ckind_done != MLD_CHK_CK_NONE);
  wire w_eval_done = w_eval_q[4];
  wire w_fail_done = w_fail_q[4];

  // Carry the column tag beside the whole unit
  reg [TAG_W-1:0] tag_q[1:MLD_CHK_TEND_LAT-1];

  always @(posedge clk) begin : tag_delay
    integer stage_index;
    tag_q[1] <= snap_tag_q;
    for (stage_index = 2; stage_index < MLD_CHK_TEND_LAT; stage_index = stage_index + 1) begin
      tag_q[stage_index] <= tag_q[stage_index-1];
    end
  end

  assign tend_res_valid = col_cmp_valid;
  assign tend_res_tag = tag_q[MLD_CHK_TEND_LAT-1];
  assign tend_res[MLD_CHK_RES_COL_EVAL] = !checked_done || int_done || col_cmp_eval;
  assign tend_res[MLD_CHK_RES_COL_FAIL] = checked_done &&
      (int_done ? !int_equal_tail_q[TAIL] : (col_cmp_eval && !col_cmp_pass));
  assign tend_res[MLD_CHK_RES_W_EVAL] = int_done || w_eval_done;
  assign tend_res[MLD_CHK_RES_W_FAIL] = int_done ? side_done[SIDE_W-4] : w_fail_done;
  assign tend_res[MLD_CHK_RES_WIDE_FAIL] = int_done && (ckind_done == MLD_CHK_CK_DIGIT) && side_done[SIDE_W-3];
  assign tend_res[MLD_CHK_RES_NONFINITE] = !int_done && side_done[SIDE_W-5];
  assign tend_res[MLD_CHK_RES_DBE] = side_done[SIDE_W-6];
  assign tend_magrow = side_done[0+:32];
  assign tend_recomb = recomb_tail_q[TAIL];

endmodule
