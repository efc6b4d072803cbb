// Post-processor lane

module mld_vpu_lane (
    clk,
    rst_n,
    lane_valid,
    lane_intm,
    lane_ofmt,
    lane_relu,
    lane_clip,
    lane_zp,
    lane_clo,
    lane_chi,
    lane_acc,
    lane_bias,
    lane_scale,
    lane_shift,
    lane_res_en,
    lane_res,
    lane_out_valid,
    lane_out
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_vpu_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input lane_valid;
  input lane_intm;
  input [2:0] lane_ofmt;
  input lane_relu;
  input lane_clip;
  input [7:0] lane_zp;
  input [7:0] lane_clo;
  input [7:0] lane_chi;
  input [31:0] lane_acc;
  input [31:0] lane_bias;
  input [31:0] lane_scale;
  input [5:0] lane_shift;
  input lane_res_en;
  input [31:0] lane_res;
  output lane_out_valid;
  output [31:0] lane_out;

  // Stage 1, input registers
  reg s1_valid;
  reg [1:0] s1_kind;
  reg [2:0] s1_ofmt;
  reg s1_relu;
  reg s1_clip;
  reg s1_res_en;
  reg [31:0] s1_res;
  reg [7:0] s1_zp;
  reg [7:0] s1_clo;
  reg [7:0] s1_chi;
  reg [31:0] s1_acc;
  reg [31:0] s1_bias;
  reg [31:0] s1_scale;
  reg [5:0] s1_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_kind  <= MLD_VPU_KIND_RAW;
      s1_ofmt  <= 3'd0;
      s1_relu  <= 1'b0;
      s1_clip  <= 1'b0;
      s1_res_en <= 1'b0;
      s1_res <= 32'd0;
      s1_zp    <= 8'd0;
      s1_clo   <= 8'd0;
      s1_chi   <= 8'd0;
      s1_acc   <= 32'd0;
      s1_bias  <= 32'd0;
      s1_scale <= 32'd0;
      s1_shift <= 6'd0;
    end else begin
      s1_valid <= lane_valid;
      if (lane_valid) begin
        if (lane_intm && (lane_ofmt == MLD_OFMT_INT8)) begin
          s1_kind <= MLD_VPU_KIND_INT;
        end else if (!lane_intm && ((lane_ofmt == MLD_OFMT_E4M3) || (lane_ofmt == MLD_OFMT_E5M2) ||
                                    (lane_ofmt == MLD_OFMT_BF16))) begin
          s1_kind <= MLD_VPU_KIND_FP;
        end else begin
          s1_kind <= MLD_VPU_KIND_RAW;
        end
        s1_ofmt  <= lane_ofmt;
        s1_relu  <= lane_relu;
        s1_clip  <= lane_clip;
        s1_res_en <= lane_res_en;
        s1_res <= lane_res;
        s1_zp    <= lane_zp;
        s1_clo   <= lane_clo;
        s1_chi   <= lane_chi;
        s1_acc   <= lane_acc;
        s1_bias  <= lane_bias;
        s1_scale <= lane_scale;
        s1_shift <= lane_shift;
      end
    end
  end

  // Unpack the FP operands of the scale multiply
  wire a_sign = s1_acc[31];
  wire [7:0] a_exp = s1_acc[30:23];
  wire b_sign = s1_scale[31];
  wire [7:0] b_exp = s1_scale[30:23];
  wire a_nan = (a_exp == 8'hFF) && (s1_acc[22:0] != 23'd0);
  wire b_nan = (b_exp == 8'hFF) && (s1_scale[22:0] != 23'd0);
  wire a_inf = (a_exp == 8'hFF) && (s1_acc[22:0] == 23'd0);
  wire b_inf = (b_exp == 8'hFF) && (s1_scale[22:0] == 23'd0);
  wire a_zero = (s1_acc[30:0] == 31'd0);
  wire b_zero = (s1_scale[30:0] == 31'd0);
  wire [23:0] a_sig = {a_exp != 8'd0, s1_acc[22:0]};
  wire [23:0] b_sig = {b_exp != 8'd0, s1_scale[22:0]};
  wire signed [12:0] a_e = $signed({5'd0, (a_exp == 8'd0) ? 8'd1 : a_exp}) - 13'sd150;
  wire signed [12:0] b_e = $signed({5'd0, (b_exp == 8'd0) ? 8'd1 : b_exp}) - 13'sd150;
  wire [31:0] int_sum = s1_acc + s1_bias;

  // Stage 2, multiplier operands
  reg s2_valid;
  reg [1:0] s2_kind;
  reg [2:0] s2_ofmt;
  reg s2_relu;
  reg s2_clip;
  reg s2_res_en;
  reg [31:0] s2_res;
  reg [7:0] s2_zp;
  reg [7:0] s2_clo;
  reg [7:0] s2_chi;
  reg [31:0] s2_raw;
  reg [31:0] s2_bias;
  reg [5:0] s2_shift;
  reg [31:0] s2_mul_a;
  reg [31:0] s2_mul_b;
  reg s2_sign;
  reg signed [12:0] s2_expo;
  reg s2_nan;
  reg s2_inf;
  reg s2_zero;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_kind  <= MLD_VPU_KIND_RAW;
      s2_ofmt  <= 3'd0;
      s2_relu  <= 1'b0;
      s2_clip  <= 1'b0;
      s2_res_en <= 1'b0;
      s2_res <= 32'd0;
      s2_zp    <= 8'd0;
      s2_clo   <= 8'd0;
      s2_chi   <= 8'd0;
      s2_raw   <= 32'd0;
      s2_bias  <= 32'd0;
      s2_shift <= 6'd0;
      s2_mul_a <= 32'd0;
      s2_mul_b <= 32'd0;
      s2_sign  <= 1'b0;
      s2_expo  <= 13'sd0;
      s2_nan   <= 1'b0;
      s2_inf   <= 1'b0;
      s2_zero  <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s2_kind  <= s1_kind;
      s2_ofmt  <= s1_ofmt;
      s2_relu  <= s1_relu;
      s2_clip  <= s1_clip;
      s2_res_en <= s1_res_en;
      s2_res <= s1_res;
      s2_zp    <= s1_zp;
      s2_clo   <= s1_clo;
      s2_chi   <= s1_chi;
      s2_raw   <= s1_acc;
      s2_bias  <= s1_bias;
      s2_shift <= s1_shift;
      if (s1_kind == MLD_VPU_KIND_FP) begin
        s2_mul_a <= {8'd0, a_sig};
        s2_mul_b <= {8'd0, b_sig};
      end else begin
        s2_mul_a <= int_sum;
        s2_mul_b <= s1_scale;
      end
      s2_sign <= a_sign ^ b_sign;
      s2_expo <= a_e + b_e;
      s2_nan  <= a_nan || b_nan || (a_inf && b_zero) || (a_zero && b_inf);
      s2_inf  <= a_inf || b_inf;
      s2_zero <= a_zero || b_zero;
    end
  end

  // Stages 3 to 5, signed 32 by 32 multiply in 16-bit pieces
  reg signed [31:0] s3_hh;
  reg signed [32:0] s3_hl;
  reg signed [32:0] s3_lh;
  reg [31:0] s3_ll;
  reg signed [33:0] s4_mid;
  reg [63:0] s4_base;
  reg [63:0] s5_prod;

  always @(posedge clk) begin
    s3_hh   <= $signed(s2_mul_a[31:16]) * $signed(s2_mul_b[31:16]);
    s3_hl   <= $signed(s2_mul_a[31:16]) * $signed({1'b0, s2_mul_b[15:0]});
    s3_lh   <= $signed({1'b0, s2_mul_a[15:0]}) * $signed(s2_mul_b[31:16]);
    s3_ll   <= s2_mul_a[15:0] * s2_mul_b[15:0];
    s4_mid  <= {s3_hl[32], s3_hl} + {s3_lh[32], s3_lh};
    s4_base <= {s3_hh, s3_ll};
    s5_prod <= s4_base + {{14{s4_mid[33]}}, s4_mid, 16'd0};
  end

  // Control beside the multiplier
  reg [2:0] mv_valid;
  reg [1:0] mv_kind[0:2];
  reg [2:0] mv_ofmt[0:2];
  reg [2:0] mv_relu;
  reg [2:0] mv_clip;
  reg [2:0] mv_res_en;
  reg [31:0] mv_res[0:2];
  reg [7:0] mv_zp[0:2];
  reg [7:0] mv_clo[0:2];
  reg [7:0] mv_chi[0:2];
  reg [31:0] mv_raw[0:2];
  reg [31:0] mv_bias[0:2];
  reg [5:0] mv_shift[0:2];
  reg [2:0] mv_sign;
  reg signed [12:0] mv_expo[0:2];
  reg [2:0] mv_nan;
  reg [2:0] mv_inf;
  reg [2:0] mv_zero;
  integer m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mv_valid <= 3'd0;
      mv_relu <= 3'd0;
      mv_clip <= 3'd0;
      mv_res_en <= 3'd0;
      mv_sign <= 3'd0;
      mv_nan <= 3'd0;
      mv_inf <= 3'd0;
      mv_zero <= 3'd0;
      for (m = 0; m < 3; m = m + 1) begin
        mv_kind[m]  <= MLD_VPU_KIND_RAW;
        mv_ofmt[m]  <= 3'd0;
        mv_zp[m]    <= 8'd0;
        mv_clo[m]   <= 8'd0;
        mv_chi[m]   <= 8'd0;
        mv_res[m]   <= 32'd0;
        mv_raw[m]   <= 32'd0;
        mv_bias[m]  <= 32'd0;
        mv_shift[m] <= 6'd0;
        mv_expo[m]  <= 13'sd0;
      end
    end else begin
      mv_valid <= {mv_valid[1:0], s2_valid};
      mv_relu <= {mv_relu[1:0], s2_relu};
      mv_clip <= {mv_clip[1:0], s2_clip};
      mv_res_en <= {mv_res_en[1:0], s2_res_en};
      mv_res[0] <= s2_res;
      mv_sign <= {mv_sign[1:0], s2_sign};
      mv_nan <= {mv_nan[1:0], s2_nan};
      mv_inf <= {mv_inf[1:0], s2_inf};
      mv_zero <= {mv_zero[1:0], s2_zero};
      mv_kind[0] <= s2_kind;
      mv_ofmt[0] <= s2_ofmt;
      mv_zp[0] <= s2_zp;
      mv_clo[0] <= s2_clo;
      mv_chi[0] <= s2_chi;
      mv_raw[0] <= s2_raw;
      mv_bias[0] <= s2_bias;
      mv_shift[0] <= s2_shift;
      mv_expo[0] <= s2_expo;
      for (m = 1; m < 3; m = m + 1) begin
        mv_kind[m]  <= mv_kind[m-1];
        mv_ofmt[m]  <= mv_ofmt[m-1];
        mv_zp[m]    <= mv_zp[m-1];
        mv_clo[m]   <= mv_clo[m-1];
        mv_chi[m]   <= mv_chi[m-1];
        mv_res[m]   <= mv_res[m-1];
        mv_raw[m]   <= mv_raw[m-1];
        mv_bias[m]  <= mv_bias[m-1];
        mv_shift[m] <= mv_shift[m-1];
        mv_expo[m]  <= mv_expo[m-1];
      end
    end
  end

  wire c5_valid = mv_valid[2];
  wire [1:0] c5_kind = mv_kind[2];

  // Stage 6, integer shift split and FP product normalization
  wire [5:0] c5_shift = mv_shift[2];
  wire [63:0] shifted = $signed(s5_prod) >>> c5_shift;
  wire [63:0] low_mask = (64'd1 << c5_shift) - 64'd1;
  wire [63:0] half_bit = (c5_shift == 6'd0) ? 64'd0 : (64'd1 << (c5_shift - 6'd1));
  wire int_round = ((s5_prod & half_bit) != 64'd0);
  wire int_sticky = ((s5_prod & low_mask & ~half_bit) != 64'd0);
  wire signed [12:0] mul_drop = mld_vpu_drop(mld_vpu_lzc64(s5_prod), mv_expo[2], 5'd24, 8'd127);

  reg s6_valid;
  reg [1:0] s6_kind;
  reg [2:0] s6_ofmt;
  reg s6_relu;
  reg s6_clip;
  reg s6_res_en;
  reg [31:0] s6_res;
  reg [7:0] s6_zp;
  reg [7:0] s6_clo;
  reg [7:0] s6_chi;
  reg [31:0] s6_raw;
  reg [31:0] s6_bias;
  reg [63:0] s6_q;
  reg s6_up;
  reg [63:0] s6_prod;
  reg signed [12:0] s6_drop;
  reg signed [12:0] s6_expo;
  reg s6_sign;
  reg s6_nan;
  reg s6_inf;
  reg s6_zero;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_valid  <= 1'b0;
      s6_kind   <= MLD_VPU_KIND_RAW;
      s6_ofmt   <= 3'd0;
      s6_relu   <= 1'b0;
      s6_clip   <= 1'b0;
      s6_res_en <= 1'b0;
      s6_res    <= 32'd0;
      s6_zp     <= 8'd0;
      s6_clo    <= 8'd0;
      s6_chi    <= 8'd0;
      s6_raw    <= 32'd0;
      s6_bias   <= 32'd0;
      s6_q      <= 64'd0;
      s6_up     <= 1'b0;
      s6_prod   <= 64'd0;
      s6_drop   <= 13'sd0;
      s6_expo   <= 13'sd0;
      s6_sign   <= 1'b0;
      s6_nan    <= 1'b0;
      s6_inf    <= 1'b0;
      s6_zero   <= 1'b0;
    end else begin
      s6_valid  <= c5_valid;
      s6_kind   <= c5_kind;
      s6_ofmt   <= mv_ofmt[2];
      s6_relu   <= mv_relu[2];
      s6_clip   <= mv_clip[2];
      s6_res_en <= mv_res_en[2];
      s6_res    <= mv_res[2];
      s6_zp     <= mv_zp[2];
      s6_clo    <= mv_clo[2];
      s6_chi    <= mv_chi[2];
      s6_raw    <= mv_raw[2];
      s6_bias   <= mv_bias[2];
      s6_q      <= shifted;
      s6_up     <= int_round && (int_sticky || shifted[0]);
      s6_prod   <= s5_prod;
      s6_drop   <= mul_drop;
      s6_expo   <= mv_expo[2];
      s6_sign   <= mv_sign[2];
      s6_nan    <= mv_nan[2];
      s6_inf    <= mv_inf[2];
      s6_zero   <= mv_zero[2];
    end
  end

  // Stage 7a, integer saturation and FP product rounding
  wire [63:0] int_rounded = s6_q + {63'd0, s6_up};
  wire int_big = !int_rounded[63] && (int_rounded[62:15] != 48'd0);
  wire int_small = int_rounded[63] && (int_rounded[62:15] != {48{1'b1}});
  wire [15:0] int_sat16 = int_big ? 16'h7FFF : (int_small ? 16'h8000 : int_rounded[15:0]);
  wire [25:0] mul_sig = mld_vpu_round(s6_prod, s6_drop);

  reg rn_valid;
  reg [1:0] rn_kind;
  reg [2:0] rn_ofmt;
  reg rn_relu;
  reg rn_clip;
  reg rn_res_en;
  reg [31:0] rn_res;
  reg [7:0] rn_zp;
  reg [7:0] rn_clo;
  reg [7:0] rn_chi;
  reg [31:0] rn_raw;
  reg [31:0] rn_bias;
  reg [15:0] rn_int;
  reg [25:0] rn_sig;
  reg signed [12:0] rn_drop;
  reg signed [12:0] rn_expo;
  reg rn_sign;
  reg rn_nan;
  reg rn_inf;
  reg rn_zero;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rn_valid  <= 1'b0;
      rn_kind   <= MLD_VPU_KIND_RAW;
      rn_ofmt   <= 3'd0;
      rn_relu   <= 1'b0;
      rn_clip   <= 1'b0;
      rn_res_en <= 1'b0;
      rn_res    <= 32'd0;
      rn_zp     <= 8'd0;
      rn_clo    <= 8'd0;
      rn_chi    <= 8'd0;
      rn_raw    <= 32'd0;
      rn_bias   <= 32'd0;
      rn_int    <= 16'd0;
      rn_sig    <= 26'd0;
      rn_drop   <= 13'sd0;
      rn_expo   <= 13'sd0;
      rn_sign   <= 1'b0;
      rn_nan    <= 1'b0;
      rn_inf    <= 1'b0;
      rn_zero   <= 1'b0;
    end else begin
      rn_valid  <= s6_valid;
      rn_kind   <= s6_kind;
      rn_ofmt   <= s6_ofmt;
      rn_relu   <= s6_relu;
      rn_clip   <= s6_clip;
      rn_res_en <= s6_res_en;
      rn_res    <= s6_res;
      rn_zp     <= s6_zp;
      rn_clo    <= s6_clo;
      rn_chi    <= s6_chi;
      rn_raw    <= s6_raw;
      rn_bias   <= s6_bias;
      rn_int    <= int_sat16;
      rn_sig    <= mul_sig;
      rn_drop   <= s6_drop;
      rn_expo   <= s6_expo;
      rn_sign   <= s6_sign;
      rn_nan    <= s6_nan;
      rn_inf    <= s6_inf;
      rn_zero   <= s6_zero;
    end
  end

  // Stage 7b, pack the FP product
  wire [31:0] mul_packed = mld_vpu_pack(rn_sign, rn_sig, rn_expo, rn_drop, MLD_OFMT_FP32);
  reg  [31:0] mul_value;
  always @* begin
    if (rn_nan) begin
      mul_value = 32'h7FC00000;
    end else if (rn_inf) begin
      mul_value = {rn_sign, 31'h7F800000};
    end else if (rn_zero) begin
      mul_value = {rn_sign, 31'd0};
    end else begin
      mul_value = mul_packed;
    end
  end

  reg s7_valid;
  reg [1:0] s7_kind;
  reg [2:0] s7_ofmt;
  reg s7_relu;
  reg s7_clip;
  reg s7_res_en;
  reg [31:0] s7_res;
  reg [7:0] s7_zp;
  reg [7:0] s7_clo;
  reg [7:0] s7_chi;
  reg [31:0] s7_raw;
  reg [31:0] s7_bias;
  reg [15:0] s7_int;
  reg [31:0] s7_mul;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s7_valid <= 1'b0;
      s7_kind  <= MLD_VPU_KIND_RAW;
      s7_ofmt  <= 3'd0;
      s7_relu  <= 1'b0;
      s7_clip  <= 1'b0;
      s7_res_en <= 1'b0;
      s7_res <= 32'd0;
      s7_zp    <= 8'd0;
      s7_clo   <= 8'd0;
      s7_chi   <= 8'd0;
      s7_raw   <= 32'd0;
      s7_bias  <= 32'd0;
      s7_int   <= 16'd0;
      s7_mul   <= 32'd0;
    end else begin
      s7_valid <= rn_valid;
      s7_kind  <= rn_kind;
      s7_ofmt  <= rn_ofmt;
      s7_relu  <= rn_relu;
      s7_clip  <= rn_clip;
      s7_res_en <= rn_res_en;
      s7_res <= rn_res;
      s7_zp    <= rn_zp;
      s7_clo   <= rn_clo;
      s7_chi   <= rn_chi;
      s7_raw   <= rn_raw;
      s7_bias  <= rn_bias;
      s7_int   <= rn_int;
      s7_mul   <= mul_value;
    end
  end

  // Stage 8, zero point or residual, saturation, ReLU and clip
  wire [7:0] int_addend = s7_res_en ? s7_res[7:0] : s7_zp;
  wire signed [16:0] int_zp = $signed(
      {s7_int[15], s7_int}
  ) + $signed(
      {{9{int_addend[7]}}, int_addend}
  );
  reg signed [7:0] int_out;
  always @* begin
    if (int_zp > 17'sd127) begin
      int_out = 8'sd127;
    end else if (int_zp < -17'sd128) begin
      int_out = -8'sd128;
    end else begin
      int_out = int_zp[7:0];
    end
    if (s7_relu && (int_out < $signed(s7_zp))) begin
      int_out = $signed(s7_zp);
    end
    if (s7_clip) begin
      if (int_out < $signed(s7_clo)) begin
        int_out = $signed(s7_clo);
      end
      if (int_out > $signed(s7_chi)) begin
        int_out = $signed(s7_chi);
      end
    end
  end

  // FP bias add, residual add and output conversion
  mld_vpu_lane_fp u_fp (
      .clk(clk),
      .rst_n(rst_n),
      .fp_valid(s7_valid),
      .fp_kind(s7_kind),
      .fp_ofmt(s7_ofmt),
      .fp_relu(s7_relu),
      .fp_raw(s7_raw),
      .fp_bias(s7_bias),
      .fp_mul(s7_mul),
      .fp_int(int_out),
      .fp_res_en(s7_res_en),
      .fp_res(s7_res),
      .fp_out_valid(lane_out_valid),
      .fp_out(lane_out)
  );

endmodule
