// Column check lane

module mld_chk_lane (
    clk,
    rst_n,
    lane_valid,
    lane_int,
    lane_kind,
    lane_row,
    lane_end,
    lane_end_next,
    lane_value,
    lane_row_mag_good,
    lane_dbe,
    lane_ckind,
    lane_wsum,
    lane_wabs,
    lane_kappa,
    lane_nterm,
    lane_res_valid,
    lane_col_eval,
    lane_col_fail,
    lane_w_eval,
    lane_w_fail,
    lane_wide_fail,
    lane_nonfinite,
    lane_dbe_seen,
    lane_recomb,
    lane_magrow
);
  // The includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_acc_defs.vh"
  `include "mld_chk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input lane_valid;
  input lane_int;
  input [MLD_RK_W-1:0] lane_kind;
  input [MLD_RT_ROW_W-1:0] lane_row;
  input lane_end;
  input lane_end_next;
  input [31:0] lane_value;
  input lane_row_mag_good;
  input lane_dbe;
  input [MLD_CHK_CK_W-1:0] lane_ckind;
  input [31:0] lane_wsum;
  input [31:0] lane_wabs;
  input [MLD_CHK_KAPPA_W-1:0] lane_kappa;
  input [MLD_CHK_NTERM_W-1:0] lane_nterm;
  output lane_res_valid;
  output lane_col_eval;
  output lane_col_fail;
  output lane_w_eval;
  output lane_w_fail;
  output lane_wide_fail;
  output lane_nonfinite;
  output lane_dbe_seen;
  output [31:0] lane_recomb;
  output [31:0] lane_magrow;
  wire is_data = lane_valid && (lane_kind == MLD_RK_DATA);
  wire value_nonfinite = (lane_value[30:23] == MLD_F32_EXP_MAX);

  // Count a non-finite value only on a row whose magnitude column value is finite and below
  // 2^127. Keep the weight check rows apart, because they also need a good weight magnitude sum.
  wire weight_row = (lane_kind == MLD_RK_WCHK) || (lane_kind == MLD_RK_WABS);
  wire nonfinite_row = value_nonfinite && lane_row_mag_good && !weight_row;
  wire nonfinite_weight = value_nonfinite && lane_row_mag_good && weight_row;

  // Running column sum, four partial sums by row index. Updates still in flight when a tile
  // ends come from a tile without check rows and are dropped.
  reg [31:0] partial_q[0:3];
  wire [1:0] part = lane_row[1:0];

  // Register the row value and the partial sum it adds to, so the adder starts from flops.
  // The update of row i - 4 lands in the cycle row i arrives.
  wire fresh = (lane_row[MLD_RT_ROW_W-1:2] == {(MLD_RT_ROW_W - 2) {1'b0}});
  reg [31:0] operand_q;
  reg [31:0] addend_q;
  reg addend_int_q;
  wire [31:0] running_sum;
  reg [2:0] pending_valid_q;
  reg [1:0] pending_part_q[0:2];

  mld_chk_add u_running (
      .clk    (clk),
      .add_int(addend_int_q),
      .add_a  (operand_q),
      .add_b  (addend_q),
      .add_sum(running_sum)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q   <= 3'b000;
      pending_part_q[0] <= 2'd0;
      pending_part_q[1] <= 2'd0;
      pending_part_q[2] <= 2'd0;
    end else begin
      pending_valid_q   <= (lane_valid && lane_end) ? 3'b000 : {pending_valid_q[1:0], is_data};
      pending_part_q[0] <= part;
      pending_part_q[1] <= pending_part_q[0];
      pending_part_q[2] <= pending_part_q[1];
    end
  end

  always @(posedge clk) begin
    operand_q <= fresh ? 32'd0 : partial_q[part];
    addend_q <= lane_value;
    addend_int_q <= lane_int;
  end

  always @(posedge clk) begin
    if (pending_valid_q[2]) begin
      partial_q[pending_part_q[2]] <= running_sum;
    end
  end

  // A tile with fewer than four data rows leaves some partial sums untouched
  reg [3:0] partial_used_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_used_q <= 4'd0;
    end else if (lane_valid && lane_end) begin
      partial_used_q <= 4'd0;
    end else if (pending_valid_q[2]) begin
      partial_used_q[pending_part_q[2]] <= 1'b1;
    end
  end

  // Exact wide sum for location in INT mode, added from the registered row value. The last
  // data row lands at least two cycles before the tile's last check row.
  reg wide_add_q;
  reg wide_first_q;
  reg [MLD_CHK_WIDE_W-1:0] wide_q;
  wire [MLD_CHK_WIDE_W-1:0] value_wide = {{(MLD_CHK_WIDE_W - 32) {addend_q[31]}}, addend_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wide_add_q   <= 1'b0;
      wide_first_q <= 1'b0;
    end else begin
      wide_add_q   <= is_data;
      wide_first_q <= (lane_row == {MLD_RT_ROW_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (wide_add_q) begin
      wide_q <= (wide_first_q ? {MLD_CHK_WIDE_W{1'b0}} : wide_q) + value_wide;
    end
  end

  // Check row values and sticky flags
  reg [31:0] digit0_q, digit1_q, digit2_q, magrow_q, wcheck_q, wabs_check_q;
  reg nonfinite_row_q;
  reg nonfinite_weight_q;
  reg dbe_q;

  always @(posedge clk) begin
    if (lane_valid) begin
      case (lane_kind)
        MLD_RK_DIG0: digit0_q <= lane_value;
        MLD_RK_DIG1: digit1_q <= lane_value;
        MLD_RK_DIG2: digit2_q <= lane_value;
        MLD_RK_MAG:  magrow_q <= lane_value;
        MLD_RK_WCHK: wcheck_q <= lane_value;
        MLD_RK_WABS: wabs_check_q <= lane_value;
        default:     ;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonfinite_row_q <= 1'b0;
      nonfinite_weight_q <= 1'b0;
      dbe_q <= 1'b0;
    end else if (lane_valid) begin
      nonfinite_row_q <= !lane_end && (nonfinite_row_q || nonfinite_row);
      nonfinite_weight_q <= !lane_end && (nonfinite_weight_q || nonfinite_weight);
      dbe_q <= !lane_end && (dbe_q || lane_dbe);
    end
  end

  // Take a snapshot at the tile's last row, so the next tile can start at once
  reg snap_valid_q;
  reg snap_int_q;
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

  // Register the snapshot enable a cycle ahead in four copies, because together they drive
  // about 600 snapshot flops. Each copy is a separate kept register, since the synthesis
  // script keeps only flops whose own net is marked keep.
  wire [3:0] take_q;
  genvar copy;

  generate
    for (copy = 0; copy < 4; copy = copy + 1) begin : g_take
      (* keep = "true" *) reg take_copy_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          take_copy_q <= 1'b0;
        end else begin
          take_copy_q <= lane_end_next;
        end
      end

      assign take_q[copy] = take_copy_q;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_valid_q <= 1'b0;
    end else begin
      snap_valid_q <= take_q[0];
    end
  end

  // Snapshot the partial sums and the tile's settings. The last data row's update is still
  // at the adder output when the tile's last check row arrives, so it is taken from there.
  always @(posedge clk) begin : snapshot_sums
    integer index;
    if (take_q[0]) begin
      snap_int_q   <= lane_int;
      snap_ckind_q <= lane_ckind;
      for (index = 0; index < 4; index = index + 1) begin
        if (pending_valid_q[2] && (pending_part_q[2] == index[1:0])) begin
          snap_partial_q[index] <= running_sum;
        end else begin
          snap_partial_q[index] <= partial_used_q[index] ? partial_q[index] : 32'd0;
        end
      end
    end
  end

  // Snapshot the check row values
  always @(posedge clk) begin
    if (take_q[1]) begin
      snap_digit0_q <= (lane_kind == MLD_RK_DIG0) ? lane_value : digit0_q;
      snap_digit1_q <= (lane_kind == MLD_RK_DIG1) ? lane_value : digit1_q;
      snap_digit2_q <= (lane_kind == MLD_RK_DIG2) ? lane_value : digit2_q;
      snap_magrow_q <= (lane_kind == MLD_RK_MAG) ? lane_value : magrow_q;
      snap_wcheck_q <= (lane_kind == MLD_RK_WCHK) ? lane_value : wcheck_q;
      snap_wabs_check_q <= (lane_kind == MLD_RK_WABS) ? lane_value : wabs_check_q;
    end
  end

  // Snapshot the digit pair and the weight sums
  always @(posedge clk) begin
    if (take_q[2]) begin
      // INT recombines as (r1 << 8) + r0, FP as r0 + r1
      digit_first <= lane_int ? {(lane_kind == MLD_RK_DIG1) ? lane_value[23:0] : digit1_q[23:0], 8'd0} :
          ((lane_kind == MLD_RK_DIG0) ? lane_value : digit0_q);
      digit_second <= lane_int ? ((lane_kind == MLD_RK_DIG0) ? lane_value : digit0_q) :
          ((lane_kind == MLD_RK_DIG1) ? lane_value : digit1_q);
      snap_wsum_q <= lane_wsum;
      snap_wabs_q <= lane_wabs;
    end
  end

  // Snapshot the wide sum, the flags and the threshold factors
  always @(posedge clk) begin
    if (take_q[3]) begin
      snap_wide_q <= wide_q;
      snap_nonfinite_row_q <= nonfinite_row_q || nonfinite_row;
      snap_nonfinite_weight_q <= nonfinite_weight_q || nonfinite_weight;
      snap_dbe_q <= dbe_q || lane_dbe;
      snap_kappa_q <= lane_kappa;
      snap_nterm_q <= lane_nterm;
    end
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

  assign lane_res_valid = col_cmp_valid;
  assign lane_col_eval = !checked_done || int_done || col_cmp_eval;
  assign lane_col_fail = checked_done &&
      (int_done ? !int_equal_tail_q[TAIL] : (col_cmp_eval && !col_cmp_pass));
  assign lane_w_eval = int_done || w_eval_done;
  assign lane_w_fail = int_done ? side_done[SIDE_W-4] : w_fail_done;
  assign lane_wide_fail = int_done && (ckind_done == MLD_CHK_CK_DIGIT) && side_done[SIDE_W-3];
  assign lane_nonfinite = !int_done && side_done[SIDE_W-5];
  assign lane_dbe_seen = side_done[SIDE_W-6];
  assign lane_magrow = side_done[0+:32];
  assign lane_recomb = recomb_tail_q[TAIL];

endmodule
