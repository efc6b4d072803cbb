// Post-processor FP epilogue

module mld_vpu_lane_fp (
    clk,
    rst_n,
    fp_valid,
    fp_kind,
    fp_ofmt,
    fp_relu,
    fp_raw,
    fp_bias,
    fp_mul,
    fp_int,
    fp_res_en,
    fp_res,
    fp_out_valid,
    fp_out
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_vpu_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input fp_valid;
  input [1:0] fp_kind;
  input [2:0] fp_ofmt;
  input fp_relu;
  input [31:0] fp_raw;
  input [31:0] fp_bias;
  input [31:0] fp_mul;
  input [7:0] fp_int;
  input fp_res_en;
  input [31:0] fp_res;
  output fp_out_valid;
  output [31:0] fp_out;

  localparam RES_ADD = 3;

  // Stage 8, FP add alignment
  wire x_nan = (fp_mul[30:23] == 8'hFF) && (fp_mul[22:0] != 23'd0);
  wire y_nan = (fp_bias[30:23] == 8'hFF) && (fp_bias[22:0] != 23'd0);
  wire x_inf = (fp_mul[30:0] == 31'h7F800000);
  wire y_inf = (fp_bias[30:0] == 31'h7F800000);
  wire x_big = (fp_mul[30:0] >= fp_bias[30:0]);
  wire [31:0] big_op = x_big ? fp_mul : fp_bias;
  wire [31:0] small_op = x_big ? fp_bias : fp_mul;
  wire [7:0] big_exp = (big_op[30:23] == 8'd0) ? 8'd1 : big_op[30:23];
  wire [7:0] small_exp = (small_op[30:23] == 8'd0) ? 8'd1 : small_op[30:23];
  wire [7:0] exp_gap = big_exp - small_exp;
  wire [23:0] small_sig = {small_op[30:23] != 8'd0, small_op[22:0]};
  wire [50:0] small_wide = {small_sig, 27'd0};
  wire [50:0] small_aligned = (exp_gap > 8'd50) ? 51'd0 : (small_wide >> exp_gap);
  wire [50:0] small_lost = (exp_gap > 8'd50) ? small_wide : (small_wide << (8'd51 - exp_gap));
  wire small_sticky = (exp_gap != 8'd0) && (small_lost != 51'd0);

  reg s8_valid;
  reg [1:0] s8_kind;
  reg [2:0] s8_ofmt;
  reg s8_relu;
  reg s8_res_en;
  reg [31:0] s8_res;
  reg [31:0] s8_raw;
  reg [7:0] s8_int;
  reg s8_special;
  reg [31:0] s8_special_value;
  reg s8_sub;
  reg s8_sign;
  reg s8_small_sign;
  reg [50:0] s8_big;
  reg [50:0] s8_small;
  reg signed [12:0] s8_expo;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s8_valid         <= 1'b0;
      s8_kind          <= MLD_VPU_KIND_RAW;
      s8_ofmt          <= 3'd0;
      s8_relu          <= 1'b0;
      s8_res_en        <= 1'b0;
      s8_res           <= 32'd0;
      s8_raw           <= 32'd0;
      s8_int           <= 8'd0;
      s8_special       <= 1'b0;
      s8_special_value <= 32'd0;
      s8_sub           <= 1'b0;
      s8_sign          <= 1'b0;
      s8_small_sign    <= 1'b0;
      s8_big           <= 51'd0;
      s8_small         <= 51'd0;
      s8_expo          <= 13'sd0;
    end else begin
      s8_valid <= fp_valid;
      s8_kind <= fp_kind;
      s8_ofmt <= fp_ofmt;
      s8_relu <= fp_relu;
      s8_res_en <= fp_res_en;
      s8_res <= fp_res;
      s8_raw <= fp_raw;
      s8_int <= fp_int;
      s8_special <= x_nan || y_nan || x_inf || y_inf;
      if (x_nan || y_nan || (x_inf && y_inf && (fp_mul[31] != fp_bias[31]))) begin
        s8_special_value <= 32'h7FC00000;
      end else if (x_inf) begin
        s8_special_value <= fp_mul;
      end else begin
        s8_special_value <= fp_bias;
      end
      s8_sub        <= fp_mul[31] != fp_bias[31];
      s8_sign       <= big_op[31];
      s8_small_sign <= small_op[31];
      s8_big        <= {big_op[30:23] != 8'd0, big_op[22:0], 27'd0};
      s8_small      <= {small_aligned[50:1], small_aligned[0] | small_sticky};
      s8_expo       <= $signed({5'd0, big_exp}) - 13'sd177;
    end
  end

  // Stage 9, add or subtract magnitudes
  wire [51:0] sum_mag = s8_sub ? ({1'b0, s8_big} - {1'b0, s8_small}) : ({1'b0, s8_big} + {1'b0, s8_small});

  reg s9_valid;
  reg [1:0] s9_kind;
  reg [2:0] s9_ofmt;
  reg s9_relu;
  reg s9_res_en;
  reg [31:0] s9_res;
  reg [31:0] s9_raw;
  reg [7:0] s9_int;
  reg s9_special;
  reg [31:0] s9_special_value;
  reg s9_sign;
  reg [63:0] s9_mag;
  reg signed [12:0] s9_expo;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s9_valid         <= 1'b0;
      s9_kind          <= MLD_VPU_KIND_RAW;
      s9_ofmt          <= 3'd0;
      s9_relu          <= 1'b0;
      s9_res_en        <= 1'b0;
      s9_res           <= 32'd0;
      s9_raw           <= 32'd0;
      s9_int           <= 8'd0;
      s9_special       <= 1'b0;
      s9_special_value <= 32'd0;
      s9_sign          <= 1'b0;
      s9_mag           <= 64'd0;
      s9_expo          <= 13'sd0;
    end else begin
      s9_valid <= s8_valid;
      s9_kind <= s8_kind;
      s9_ofmt <= s8_ofmt;
      s9_relu <= s8_relu;
      s9_res_en <= s8_res_en;
      s9_res <= s8_res;
      s9_raw <= s8_raw;
      s9_int <= s8_int;
      s9_special <= s8_special;
      s9_special_value <= s8_special_value;
      // An exact zero sum is +0 unless both addends are negative
      if (sum_mag == 52'd0) begin
        s9_sign <= s8_sign && s8_small_sign;
      end else begin
        s9_sign <= s8_sign;
      end
      s9_mag  <= {12'd0, sum_mag};
      s9_expo <= s8_expo;
    end
  end

  // Stage 10, normalize the sum
  reg s10_valid;
  reg [1:0] s10_kind;
  reg [2:0] s10_ofmt;
  reg s10_relu;
  reg s10_res_en;
  reg [31:0] s10_res;
  reg [31:0] s10_raw;
  reg [7:0] s10_int;
  reg s10_special;
  reg [31:0] s10_special_value;
  reg s10_sign;
  reg [63:0] s10_mag;
  reg signed [12:0] s10_expo;
  reg signed [12:0] s10_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s10_valid         <= 1'b0;
      s10_kind          <= MLD_VPU_KIND_RAW;
      s10_ofmt          <= 3'd0;
      s10_relu          <= 1'b0;
      s10_res_en        <= 1'b0;
      s10_res           <= 32'd0;
      s10_raw           <= 32'd0;
      s10_int           <= 8'd0;
      s10_special       <= 1'b0;
      s10_special_value <= 32'd0;
      s10_sign          <= 1'b0;
      s10_mag           <= 64'd0;
      s10_expo          <= 13'sd0;
      s10_drop          <= 13'sd0;
    end else begin
      s10_valid         <= s9_valid;
      s10_kind          <= s9_kind;
      s10_ofmt          <= s9_ofmt;
      s10_relu          <= s9_relu;
      s10_res_en        <= s9_res_en;
      s10_res           <= s9_res;
      s10_raw           <= s9_raw;
      s10_int           <= s9_int;
      s10_special       <= s9_special;
      s10_special_value <= s9_special_value;
      s10_sign          <= s9_sign;
      s10_mag           <= s9_mag;
      s10_expo          <= s9_expo;
      s10_drop          <= mld_vpu_drop(mld_vpu_lzc64(s9_mag), s9_expo, 5'd24, 8'd127);
    end
  end

  // Stage 11a, round the sum and widen the residual
  wire [25:0] add_sig = mld_vpu_round(s10_mag, s10_drop);
  wire res_wide = (s10_ofmt == MLD_OFMT_INT32) || (s10_ofmt == MLD_OFMT_FP32);

  reg ra_valid;
  reg [1:0] ra_kind;
  reg [2:0] ra_ofmt;
  reg ra_relu;
  reg ra_res_en;
  reg [31:0] ra_raw;
  reg [7:0] ra_int;
  reg [31:0] ra_res;
  reg ra_special;
  reg [31:0] ra_special_value;
  reg ra_zero;
  reg ra_sign;
  reg [25:0] ra_sig;
  reg signed [12:0] ra_expo;
  reg signed [12:0] ra_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_valid         <= 1'b0;
      ra_kind          <= MLD_VPU_KIND_RAW;
      ra_ofmt          <= 3'd0;
      ra_relu          <= 1'b0;
      ra_res_en        <= 1'b0;
      ra_raw           <= 32'd0;
      ra_int           <= 8'd0;
      ra_res           <= 32'd0;
      ra_special       <= 1'b0;
      ra_special_value <= 32'd0;
      ra_zero          <= 1'b0;
      ra_sign          <= 1'b0;
      ra_sig           <= 26'd0;
      ra_expo          <= 13'sd0;
      ra_drop          <= 13'sd0;
    end else begin
      ra_valid         <= s10_valid;
      ra_kind          <= s10_kind;
      ra_ofmt          <= s10_ofmt;
      ra_relu          <= s10_relu;
      ra_res_en        <= s10_res_en;
      ra_raw           <= s10_raw;
      ra_int           <= s10_int;
      ra_res           <= res_wide ? s10_res : mld_vpu_widen(s10_res[15:0], s10_ofmt);
      ra_special       <= s10_special;
      ra_special_value <= s10_special_value;
      ra_zero          <= (s10_mag == 64'd0);
      ra_sign          <= s10_sign;
      ra_sig           <= add_sig;
      ra_expo          <= s10_expo;
      ra_drop          <= s10_drop;
    end
  end

  // Stage 11b, pack the sum
  wire [31:0] add_packed = ra_zero ? {ra_sign, 31'd0} : mld_vpu_pack(
      ra_sign, ra_sig, ra_expo, ra_drop, MLD_OFMT_FP32
  );
  wire [31:0] add_value = ra_special ? ra_special_value : add_packed;

  reg s11_valid;
  reg [1:0] s11_kind;
  reg [2:0] s11_ofmt;
  reg s11_relu;
  reg s11_res_en;
  reg [31:0] s11_raw;
  reg [7:0] s11_int;
  reg [31:0] s11_t;
  reg [31:0] s11_res;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s11_valid  <= 1'b0;
      s11_kind   <= MLD_VPU_KIND_RAW;
      s11_ofmt   <= 3'd0;
      s11_relu   <= 1'b0;
      s11_res_en <= 1'b0;
      s11_raw    <= 32'd0;
      s11_int    <= 8'd0;
      s11_t      <= 32'd0;
      s11_res    <= 32'd0;
    end else begin
      s11_valid  <= ra_valid;
      s11_kind   <= ra_kind;
      s11_ofmt   <= ra_ofmt;
      s11_relu   <= ra_relu;
      s11_res_en <= ra_res_en;
      s11_raw    <= ra_raw;
      s11_int    <= ra_int;
      s11_t      <= add_value;
      s11_res    <= ra_res;
    end
  end

  // Stages 12 to 14, residual add
  wire [31:0] res_sum;

  mld_vpu_fadd u_res_add (
      .clk(clk),
      .fadd_int(s11_ofmt == MLD_OFMT_INT32),
      .fadd_a(((s11_kind == MLD_VPU_KIND_FP) ? s11_t : s11_raw)),
      .fadd_b(s11_res),
      .fadd_sum(res_sum)
  );

  reg [RES_ADD-1:0] rv_valid;
  reg [RES_ADD-1:0] rv_relu;
  reg [RES_ADD-1:0] rv_res_en;
  reg [1:0] rv_kind[0:RES_ADD-1];
  reg [2:0] rv_ofmt[0:RES_ADD-1];
  reg [31:0] rv_raw[0:RES_ADD-1];
  reg [7:0] rv_int[0:RES_ADD-1];
  reg [31:0] rv_t[0:RES_ADD-1];
  integer r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rv_valid  <= {RES_ADD{1'b0}};
      rv_relu   <= {RES_ADD{1'b0}};
      rv_res_en <= {RES_ADD{1'b0}};
      for (r = 0; r < RES_ADD; r = r + 1) begin
        rv_kind[r] <= MLD_VPU_KIND_RAW;
        rv_ofmt[r] <= 3'd0;
        rv_raw[r]  <= 32'd0;
        rv_int[r]  <= 8'd0;
        rv_t[r]    <= 32'd0;
      end
    end else begin
      rv_valid   <= {rv_valid[RES_ADD-2:0], s11_valid};
      rv_relu    <= {rv_relu[RES_ADD-2:0], s11_relu};
      rv_res_en  <= {rv_res_en[RES_ADD-2:0], s11_res_en};
      rv_kind[0] <= s11_kind;
      rv_ofmt[0] <= s11_ofmt;
      rv_raw[0]  <= s11_raw;
      rv_int[0]  <= s11_int;
      rv_t[0]    <= s11_t;
      for (r = 1; r < RES_ADD; r = r + 1) begin
        rv_kind[r] <= rv_kind[r-1];
        rv_ofmt[r] <= rv_ofmt[r-1];
        rv_raw[r]  <= rv_raw[r-1];
        rv_int[r]  <= rv_int[r-1];
        rv_t[r]    <= rv_t[r-1];
      end
    end
  end

  // Apply ReLU after the residual
  wire [31:0] t_value = rv_res_en[RES_ADD-1] ? res_sum : rv_t[RES_ADD-1];
  wire [31:0] raw_value = rv_res_en[RES_ADD-1] ? res_sum : rv_raw[RES_ADD-1];
  wire t_nan = (t_value[30:23] == 8'hFF) && (t_value[22:0] != 23'd0);
  wire [31:0] relu_value = (rv_relu[RES_ADD-1] && t_value[31] && !t_nan) ? 32'd0 : t_value;
  wire s14_valid = rv_valid[RES_ADD-1];
  wire [1:0] s14_kind = rv_kind[RES_ADD-1];
  wire [2:0] s14_ofmt = rv_ofmt[RES_ADD-1];
  wire [7:0] s14_int = rv_int[RES_ADD-1];

  // Stage 15, normalize for the output format
  wire [7:0] t_exp = relu_value[30:23];
  wire [63:0] t_mag = {40'd0, t_exp != 8'd0, relu_value[22:0]};
  wire signed [12:0] t_expo = $signed({5'd0, (t_exp == 8'd0) ? 8'd1 : t_exp}) - 13'sd150;
  reg [4:0] out_prec;
  reg [7:0] out_bias;
  always @* begin
    case (s14_ofmt)
      MLD_OFMT_E4M3: begin
        out_prec = 5'd4;
        out_bias = 8'd7;
      end
      MLD_OFMT_E5M2: begin
        out_prec = 5'd3;
        out_bias = 8'd15;
      end
      default: begin
        out_prec = 5'd8;
        out_bias = 8'd127;
      end
    endcase
  end

  reg s15_valid;
  reg [1:0] s15_kind;
  reg [2:0] s15_ofmt;
  reg [31:0] s15_raw;
  reg [7:0] s15_int;
  reg [31:0] s15_fp;
  reg [63:0] s15_mag;
  reg signed [12:0] s15_expo;
  reg signed [12:0] s15_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s15_valid <= 1'b0;
      s15_kind  <= MLD_VPU_KIND_RAW;
      s15_ofmt  <= 3'd0;
      s15_raw   <= 32'd0;
      s15_int   <= 8'd0;
      s15_fp    <= 32'd0;
      s15_mag   <= 64'd0;
      s15_expo  <= 13'sd0;
      s15_drop  <= 13'sd0;
    end else begin
      s15_valid <= s14_valid;
      s15_kind  <= s14_kind;
      s15_ofmt  <= s14_ofmt;
      s15_raw   <= raw_value;
      s15_int   <= s14_int;
      s15_fp    <= relu_value;
      s15_mag   <= t_mag;
      s15_expo  <= t_expo;
      s15_drop  <= mld_vpu_drop(mld_vpu_lzc64(t_mag), t_expo, out_prec, out_bias);
    end
  end

  // Stage 16, round and pack the output format
  wire [25:0] out_sig = mld_vpu_round(s15_mag, s15_drop);
  wire [31:0] out_packed = mld_vpu_pack(s15_fp[31], out_sig, s15_expo, s15_drop, s15_ofmt);
  wire out_nan = (s15_fp[30:23] == 8'hFF) && (s15_fp[22:0] != 23'd0);
  wire out_inf = (s15_fp[30:0] == 31'h7F800000);
  wire out_zero = (s15_fp[30:0] == 31'd0);
  reg [31:0] fmt_out;
  always @* begin
    case (s15_ofmt)
      MLD_OFMT_E4M3: begin
        if (out_nan) fmt_out = 32'h7F;
        else if (out_inf) fmt_out = {24'd0, s15_fp[31], 7'h7E};
        else if (out_zero) fmt_out = {24'd0, s15_fp[31], 7'h00};
        else fmt_out = out_packed;
      end
      MLD_OFMT_E5M2: begin
        if (out_nan) fmt_out = 32'h7E;
        else if (out_inf) fmt_out = {24'd0, s15_fp[31], 7'h7C};
        else if (out_zero) fmt_out = {24'd0, s15_fp[31], 7'h00};
        else fmt_out = out_packed;
      end
      default: begin
        if (out_nan) fmt_out = 32'h7FC0;
        else if (out_inf) fmt_out = {16'd0, s15_fp[31], 15'h7F80};
        else if (out_zero) fmt_out = {16'd0, s15_fp[31], 15'h0000};
        else fmt_out = out_packed;
      end
    endcase
  end

  reg s16_valid;
  reg [31:0] s16_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s16_valid <= 1'b0;
      s16_out   <= 32'd0;
    end else begin
      s16_valid <= s15_valid;
      case (s15_kind)
        MLD_VPU_KIND_INT: s16_out <= {24'd0, s15_int};
        MLD_VPU_KIND_FP: s16_out <= fmt_out;
        default: s16_out <= s15_raw;
      endcase
    end
  end

  assign fp_out_valid = s16_valid;
  assign fp_out = s16_out;

endmodule
