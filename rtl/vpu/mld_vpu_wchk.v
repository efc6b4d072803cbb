// Depthwise identity and weight check of one lane

module mld_vpu_wchk (
    clk,
    rst_n,
    wc_valid,
    wc_kind,
    wc_part,
    wc_fp,
    wc_value,
    wc_nonfinite,
    wc_row_end,
    wc_kappa,
    wc_nterm,
    wc_tapsum,
    wc_res_valid,
    wc_id_fail,
    wc_ones_fail,
    wc_dexc
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_vpu_lane.vh"
  `include "mld_acc_defs.vh"
  `include "mld_chk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input wc_valid;
  input [MLD_WK_W-1:0] wc_kind;
  input [1:0] wc_part;
  input wc_fp;
  input [31:0] wc_value;
  input wc_nonfinite;
  input wc_row_end;
  input [MLD_CHK_KAPPA_W-1:0] wc_kappa;
  input [MLD_CHK_NTERM_W-1:0] wc_nterm;
  input [31:0] wc_tapsum;
  output wc_res_valid;
  output wc_id_fail;
  output wc_ones_fail;
  output wc_dexc;

  localparam PARTS = 4;
  localparam UPDATE = 3;

  // Start a partial sum over again after every row end
  reg [PARTS-1:0] fresh_q;
  reg [31:0] part_q[0:PARTS-1];
  reg [PARTS-1:0] part_nf_q;
  reg [UPDATE-1:0] upd_valid;
  reg [1:0] upd_part[0:UPDATE-1];
  reg [UPDATE-1:0] upd_nf;
  wire data = wc_valid && (wc_kind == MLD_WK_DATA);
  wire [31:0] part_sum;
  wire part_fresh = fresh_q[wc_part];
  integer p;
  integer q;
  integer k;

  mld_vpu_fadd u_part (
      .clk(clk),
      .fadd_int(!wc_fp),
      .fadd_a(part_fresh ? 32'd0 : part_q[wc_part]),
      .fadd_b(wc_value),
      .fadd_sum(part_sum)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= {PARTS{1'b1}};
      part_nf_q <= {PARTS{1'b0}};
      upd_valid <= {UPDATE{1'b0}};
      upd_nf <= {UPDATE{1'b0}};
      for (p = 0; p < PARTS; p = p + 1) begin
        part_q[p] <= 32'd0;
      end
      for (p = 0; p < UPDATE; p = p + 1) begin
        upd_part[p] <= 2'd0;
      end
    end else begin
      upd_valid   <= {upd_valid[UPDATE-2:0], data};
      upd_part[0] <= wc_part;
      for (p = 1; p < UPDATE; p = p + 1) begin
        upd_part[p] <= upd_part[p-1];
      end
      upd_nf <= {upd_nf[UPDATE-2:0], wc_nonfinite || (!part_fresh && part_nf_q[wc_part])};
      if (upd_valid[UPDATE-1]) begin
        part_q[upd_part[UPDATE-1]] <= part_sum;
        part_nf_q[upd_part[UPDATE-1]] <= upd_nf[UPDATE-1];
      end
      if (wc_row_end) begin
        fresh_q <= {PARTS{1'b1}};
      end else if (data) begin
        fresh_q[wc_part] <= 1'b0;
      end
    end
  end

  // Hold the check pixel results of the row
  reg [31:0] right_q;
  reg [31:0] mag_q;
  reg [31:0] ones_q;
  reg [31:0] tapsum_q;
  reg [MLD_CHK_KAPPA_W-1:0] kappa_q;
  reg [MLD_CHK_NTERM_W-1:0] nterm_q;
  reg fp_q;
  reg [PARTS-1:0] unused_q;
  reg [1:0] end_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_q <= 2'd0;
    end else begin
      end_q <= {end_q[0], wc_row_end};
    end
  end

  always @(posedge clk) begin
    if (wc_valid && (wc_kind == MLD_WK_WSUM)) begin
      right_q <= wc_value;
    end
    if (wc_valid && (wc_kind == MLD_WK_WABS)) begin
      mag_q <= wc_value;
    end
    if (wc_row_end) begin
      ones_q   <= wc_value;
      tapsum_q <= wc_tapsum;
      kappa_q  <= wc_kappa;
      nterm_q  <= wc_nterm;
      fp_q     <= wc_fp;
      unused_q <= fresh_q;
    end
  end

  // Take the row two cycles after its end, when the last partial update has landed
  reg c0_valid;
  reg c0_fp;
  reg c0_nf;
  reg [31:0] c0_part[0:PARTS-1];
  reg [31:0] c0_right;
  reg [31:0] c0_mag;
  reg c0_ones_fail;
  reg [MLD_CHK_KAPPA_W-1:0] c0_kappa;
  reg [MLD_CHK_NTERM_W-1:0] c0_nterm;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c0_valid <= 1'b0;
    end else begin
      c0_valid <= end_q[1];
    end
  end

  always @(posedge clk) begin
    c0_fp <= fp_q;
    c0_nf <= |(part_nf_q & ~unused_q);
    for (q = 0; q < PARTS; q = q + 1) begin
      c0_part[q] <= unused_q[q] ? 32'd0 : part_q[q];
    end
    c0_right <= right_q;
    c0_mag <= mag_q;
    c0_ones_fail <= (ones_q != tapsum_q);
    c0_kappa <= kappa_q;
    c0_nterm <= nterm_q;
  end

  // Combine the partial sums as (S0 + S1) + (S2 + S3)
  wire [31:0] pair_low;
  wire [31:0] pair_high;
  wire [31:0] left_sum;

  mld_vpu_fadd u_pair_low (
      .clk(clk),
      .fadd_int(!c0_fp),
      .fadd_a(c0_part[0]),
      .fadd_b(c0_part[1]),
      .fadd_sum(pair_low)
  );

  mld_vpu_fadd u_pair_high (
      .clk(clk),
      .fadd_int(!c0_fp),
      .fadd_a(c0_part[2]),
      .fadd_b(c0_part[3]),
      .fadd_sum(pair_high)
  );

  reg [2:0] cp_fp;

  always @(posedge clk) begin
    cp_fp <= {cp_fp[1:0], c0_fp};
  end

  mld_vpu_fadd u_left (
      .clk(clk),
      .fadd_int(!cp_fp[2]),
      .fadd_a(pair_low),
      .fadd_b(pair_high),
      .fadd_sum(left_sum)
  );

  // Carry the row beside the adders
  localparam COMBINE = 6;
  reg [COMBINE-1:0] cv_valid;
  reg [COMBINE-1:0] cv_fp;
  reg [COMBINE-1:0] cv_nf;
  reg [COMBINE-1:0] cv_ones_fail;
  reg [31:0] cv_right[0:COMBINE-1];
  reg [31:0] cv_mag[0:COMBINE-1];
  reg [MLD_CHK_KAPPA_W-1:0] cv_kappa[0:COMBINE-1];
  reg [MLD_CHK_NTERM_W-1:0] cv_nterm[0:COMBINE-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cv_valid <= {COMBINE{1'b0}};
    end else begin
      cv_valid <= {cv_valid[COMBINE-2:0], c0_valid};
    end
  end

  always @(posedge clk) begin
    cv_fp <= {cv_fp[COMBINE-2:0], c0_fp};
    cv_nf <= {cv_nf[COMBINE-2:0], c0_nf};
    cv_ones_fail <= {cv_ones_fail[COMBINE-2:0], c0_ones_fail};
    cv_right[0] <= c0_right;
    cv_mag[0] <= c0_mag;
    cv_kappa[0] <= c0_kappa;
    cv_nterm[0] <= c0_nterm;
    for (k = 1; k < COMBINE; k = k + 1) begin
      cv_right[k] <= cv_right[k-1];
      cv_mag[k]   <= cv_mag[k-1];
      cv_kappa[k] <= cv_kappa[k-1];
      cv_nterm[k] <= cv_nterm[k-1];
    end
  end

  // Compare both sides, exactly for INT and within the threshold for FP
  wire cmp_valid;
  wire cmp_eval;
  wire cmp_pass;

  mld_chk_cmp u_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .cmp_valid(cv_valid[COMBINE-1]),
      .cmp_x(left_sum),
      .cmp_y(cv_right[COMBINE-1]),
      .cmp_mag(cv_mag[COMBINE-1]),
      .cmp_kappa(cv_kappa[COMBINE-1]),
      .cmp_nterm(cv_nterm[COMBINE-1]),
      .cmp_onesided(1'b0),
      .cmp_res_valid(cmp_valid),
      .cmp_eval(cmp_eval),
      .cmp_pass(cmp_pass)
  );

  reg [MLD_CHK_CMP_LAT-1:0] k_fp;
  reg [MLD_CHK_CMP_LAT-1:0] k_nf;
  reg [MLD_CHK_CMP_LAT-1:0] k_ones_fail;
  reg [MLD_CHK_CMP_LAT-1:0] k_int_fail;

  always @(posedge clk) begin
    k_fp <= {k_fp[MLD_CHK_CMP_LAT-2:0], cv_fp[COMBINE-1]};
    k_nf <= {k_nf[MLD_CHK_CMP_LAT-2:0], cv_nf[COMBINE-1]};
    k_ones_fail <= {k_ones_fail[MLD_CHK_CMP_LAT-2:0], cv_ones_fail[COMBINE-1]};
    k_int_fail <= {k_int_fail[MLD_CHK_CMP_LAT-2:0], left_sum != cv_right[COMBINE-1]};
  end

  wire fp_row = k_fp[MLD_CHK_CMP_LAT-1];
  wire not_evaluable = fp_row && (!cmp_eval || k_nf[MLD_CHK_CMP_LAT-1]);

  assign wc_res_valid = cmp_valid;
  assign wc_id_fail = fp_row ? (!not_evaluable && !cmp_pass) : k_int_fail[MLD_CHK_CMP_LAT-1];
  assign wc_ones_fail = k_ones_fail[MLD_CHK_CMP_LAT-1];
  assign wc_dexc = not_evaluable;

endmodule
