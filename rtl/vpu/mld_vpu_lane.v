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
    lane_out_valid,
    lane_out
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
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
  output lane_out_valid;
  output [31:0] lane_out;

  // Result kinds carried down the pipeline
  localparam [1:0] KIND_RAW = 2'd0;
  localparam [1:0] KIND_INT = 2'd1;
  localparam [1:0] KIND_FP = 2'd2;

  // Precision and bias of the formats
  localparam [4:0] P_FP32 = 5'd24;
  localparam [7:0] B_FP32 = 8'd127;

  // Count leading zeros of a 64-bit word
  function automatic [6:0] lead_zeros;
    input [63:0] value;
    integer i;
    reg found;
    begin
      lead_zeros = 7'd64;
      found = 1'b0;
      for (i = 63; i >= 0; i = i - 1) begin
        if (value[i] && !found) begin
          lead_zeros = 7'd63 - i[6:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  // Low bits to drop so that the result keeps p bits and no bit below the subnormal step
  function automatic signed [12:0] drop_bits;
    input [6:0] zeros;
    input signed [12:0] expo;
    input [4:0] prec;
    input [7:0] bias;
    reg signed [12:0] by_prec;
    reg signed [12:0] by_range;
    begin
      by_prec   = 13'sd63 - $signed({6'd0, zeros}) - $signed({8'd0, prec}) + 13'sd1;
      by_range  = 13'sd2 - $signed({5'd0, bias}) - $signed({8'd0, prec}) - expo;
      drop_bits = (by_prec > by_range) ? by_prec : by_range;
    end
  endfunction

  // Shift right with round to nearest even
  /* verilator lint_off UNUSEDSIGNAL */
  // The drop amount keeps at most 25 significant bits, so the upper bits stay zero
  function automatic [25:0] round_sig;
    input [63:0] value;
    input signed [12:0] drop;
    reg [63:0] kept;
    reg [63:0] below;
    reg round_bit;
    reg sticky;
    reg [6:0] amount;
    reg signed [12:0] negated;
    reg [6:0] index;
    begin
      negated = -drop;
      amount  = 7'd0;
      below   = 64'd0;
      if (drop <= 0) begin
        amount = negated[6:0];
        kept = value << amount;
        round_bit = 1'b0;
        sticky = 1'b0;
      end else if (drop > 64) begin
        kept = 64'd0;
        round_bit = 1'b0;
        sticky = |value;
      end else begin
        amount = drop[6:0];
        kept = (amount == 7'd64) ? 64'd0 : (value >> amount);
        index = amount - 7'd1;
        round_bit = value[index[5:0]];
        below = (amount == 7'd1) ? 64'd0 : (value << (7'd65 - amount));
        sticky = |below;
      end
      round_sig = kept[25:0] + {25'd0, round_bit && (sticky || kept[0])};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pack a rounded significand into a format, saturating unless fp32
  function automatic [31:0] pack_fp;
    input sign;
    input [25:0] sig;
    input signed [12:0] expo;
    input signed [12:0] drop;
    input [2:0] fmt;
    reg [4:0] prec;
    reg [7:0] bias;
    reg [3:0] ebits;
    reg [25:0] value;
    reg signed [12:0] field;
    reg [25:0] man;
    reg over;
    reg [31:0] top;
    begin
      case (fmt)
        MLD_OFMT_E4M3: begin
          prec  = 5'd4;
          bias  = 8'd7;
          ebits = 4'd4;
        end
        MLD_OFMT_E5M2: begin
          prec  = 5'd3;
          bias  = 8'd15;
          ebits = 4'd5;
        end
        MLD_OFMT_BF16: begin
          prec  = 5'd8;
          bias  = 8'd127;
          ebits = 4'd8;
        end
        default: begin
          prec  = P_FP32;
          bias  = B_FP32;
          ebits = 4'd8;
        end
      endcase
      value = sig;
      field = expo + drop + $signed({8'd0, prec}) - 13'sd1 + $signed({5'd0, bias});
      if (value[prec]) begin
        value = value >> 1;
        field = field + 13'sd1;
      end
      if (!value[prec-5'd1]) begin
        field = 13'sd0;
      end
      man = value & ((26'd1 << (prec - 5'd1)) - 26'd1);
      case (fmt)
        MLD_OFMT_E4M3: over = (field > 13'sd15) || ((field == 13'sd15) && (man == 26'd7));
        MLD_OFMT_E5M2: over = (field > 13'sd30);
        default:       over = (field > 13'sd254);
      endcase
      if (over) begin
        if (fmt == MLD_OFMT_FP32) begin
          field = 13'sd255;
          man   = 26'd0;
        end else if (fmt == MLD_OFMT_E4M3) begin
          field = 13'sd15;
          man   = 26'd6;
        end else begin
          field = (fmt == MLD_OFMT_E5M2) ? 13'sd30 : 13'sd254;
          man   = (26'd1 << (prec - 5'd1)) - 26'd1;
        end
      end
      top = {31'd0, sign} << (ebits + prec - 4'd1);
      pack_fp = top | ({19'd0, field} << (prec - 5'd1)) | {6'd0, man};
    end
  endfunction

  // Stage 1, input registers
  reg s1_valid;
  reg [1:0] s1_kind;
  reg [2:0] s1_ofmt;
  reg s1_relu;
  reg s1_clip;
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
      s1_kind  <= KIND_RAW;
      s1_ofmt  <= 3'd0;
      s1_relu  <= 1'b0;
      s1_clip  <= 1'b0;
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
          s1_kind <= KIND_INT;
        end else if (!lane_intm && ((lane_ofmt == MLD_OFMT_E4M3) || (lane_ofmt == MLD_OFMT_E5M2) ||
                                    (lane_ofmt == MLD_OFMT_BF16))) begin
          s1_kind <= KIND_FP;
        end else begin
          s1_kind <= KIND_RAW;
        end
        s1_ofmt  <= lane_ofmt;
        s1_relu  <= lane_relu;
        s1_clip  <= lane_clip;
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
      s2_kind  <= KIND_RAW;
      s2_ofmt  <= 3'd0;
      s2_relu  <= 1'b0;
      s2_clip  <= 1'b0;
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
      s2_zp    <= s1_zp;
      s2_clo   <= s1_clo;
      s2_chi   <= s1_chi;
      s2_raw   <= s1_acc;
      s2_bias  <= s1_bias;
      s2_shift <= s1_shift;
      if (s1_kind == KIND_FP) begin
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
      mv_relu  <= 3'd0;
      mv_clip  <= 3'd0;
      mv_sign  <= 3'd0;
      mv_nan   <= 3'd0;
      mv_inf   <= 3'd0;
      mv_zero  <= 3'd0;
      for (m = 0; m < 3; m = m + 1) begin
        mv_kind[m]  <= KIND_RAW;
        mv_ofmt[m]  <= 3'd0;
        mv_zp[m]    <= 8'd0;
        mv_clo[m]   <= 8'd0;
        mv_chi[m]   <= 8'd0;
        mv_raw[m]   <= 32'd0;
        mv_bias[m]  <= 32'd0;
        mv_shift[m] <= 6'd0;
        mv_expo[m]  <= 13'sd0;
      end
    end else begin
      mv_valid <= {mv_valid[1:0], s2_valid};
      mv_relu <= {mv_relu[1:0], s2_relu};
      mv_clip <= {mv_clip[1:0], s2_clip};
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
  wire signed [12:0] mul_drop = drop_bits(lead_zeros(s5_prod), mv_expo[2], P_FP32, B_FP32);

  reg s6_valid;
  reg [1:0] s6_kind;
  reg [2:0] s6_ofmt;
  reg s6_relu;
  reg s6_clip;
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
      s6_valid <= 1'b0;
      s6_kind  <= KIND_RAW;
      s6_ofmt  <= 3'd0;
      s6_relu  <= 1'b0;
      s6_clip  <= 1'b0;
      s6_zp    <= 8'd0;
      s6_clo   <= 8'd0;
      s6_chi   <= 8'd0;
      s6_raw   <= 32'd0;
      s6_bias  <= 32'd0;
      s6_q     <= 64'd0;
      s6_up    <= 1'b0;
      s6_prod  <= 64'd0;
      s6_drop  <= 13'sd0;
      s6_expo  <= 13'sd0;
      s6_sign  <= 1'b0;
      s6_nan   <= 1'b0;
      s6_inf   <= 1'b0;
      s6_zero  <= 1'b0;
    end else begin
      s6_valid <= c5_valid;
      s6_kind  <= c5_kind;
      s6_ofmt  <= mv_ofmt[2];
      s6_relu  <= mv_relu[2];
      s6_clip  <= mv_clip[2];
      s6_zp    <= mv_zp[2];
      s6_clo   <= mv_clo[2];
      s6_chi   <= mv_chi[2];
      s6_raw   <= mv_raw[2];
      s6_bias  <= mv_bias[2];
      s6_q     <= shifted;
      s6_up    <= int_round && (int_sticky || shifted[0]);
      s6_prod  <= s5_prod;
      s6_drop  <= mul_drop;
      s6_expo  <= mv_expo[2];
      s6_sign  <= mv_sign[2];
      s6_nan   <= mv_nan[2];
      s6_inf   <= mv_inf[2];
      s6_zero  <= mv_zero[2];
    end
  end

  // Stage 7, integer rounding and FP product rounding
  wire [63:0] int_rounded = s6_q + {63'd0, s6_up};
  wire int_big = !int_rounded[63] && (int_rounded[62:15] != 48'd0);
  wire int_small = int_rounded[63] && (int_rounded[62:15] != {48{1'b1}});
  wire [15:0] int_sat16 = int_big ? 16'h7FFF : (int_small ? 16'h8000 : int_rounded[15:0]);
  wire [25:0] mul_sig = round_sig(s6_prod, s6_drop);
  wire [31:0] mul_packed = pack_fp(s6_sign, mul_sig, s6_expo, s6_drop, MLD_OFMT_FP32);
  reg [31:0] mul_value;
  always @* begin
    if (s6_nan) begin
      mul_value = 32'h7FC00000;
    end else if (s6_inf) begin
      mul_value = {s6_sign, 31'h7F800000};
    end else if (s6_zero) begin
      mul_value = {s6_sign, 31'd0};
    end else begin
      mul_value = mul_packed;
    end
  end

  reg s7_valid;
  reg [1:0] s7_kind;
  reg [2:0] s7_ofmt;
  reg s7_relu;
  reg s7_clip;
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
      s7_kind  <= KIND_RAW;
      s7_ofmt  <= 3'd0;
      s7_relu  <= 1'b0;
      s7_clip  <= 1'b0;
      s7_zp    <= 8'd0;
      s7_clo   <= 8'd0;
      s7_chi   <= 8'd0;
      s7_raw   <= 32'd0;
      s7_bias  <= 32'd0;
      s7_int   <= 16'd0;
      s7_mul   <= 32'd0;
    end else begin
      s7_valid <= s6_valid;
      s7_kind  <= s6_kind;
      s7_ofmt  <= s6_ofmt;
      s7_relu  <= s6_relu;
      s7_clip  <= s6_clip;
      s7_zp    <= s6_zp;
      s7_clo   <= s6_clo;
      s7_chi   <= s6_chi;
      s7_raw   <= s6_raw;
      s7_bias  <= s6_bias;
      s7_int   <= int_sat16;
      s7_mul   <= mul_value;
    end
  end

  // Stage 8, zero point, saturation, ReLU and clip, and FP add alignment
  wire signed [16:0] int_zp = $signed({s7_int[15], s7_int}) + $signed({{9{s7_zp[7]}}, s7_zp});
  reg signed  [ 7:0] int_out;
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

  wire x_nan = (s7_mul[30:23] == 8'hFF) && (s7_mul[22:0] != 23'd0);
  wire y_nan = (s7_bias[30:23] == 8'hFF) && (s7_bias[22:0] != 23'd0);
  wire x_inf = (s7_mul[30:0] == 31'h7F800000);
  wire y_inf = (s7_bias[30:0] == 31'h7F800000);
  wire x_big = (s7_mul[30:0] >= s7_bias[30:0]);
  wire [31:0] big_op = x_big ? s7_mul : s7_bias;
  wire [31:0] small_op = x_big ? s7_bias : s7_mul;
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
      s8_kind          <= KIND_RAW;
      s8_ofmt          <= 3'd0;
      s8_relu          <= 1'b0;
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
      s8_valid <= s7_valid;
      s8_kind <= s7_kind;
      s8_ofmt <= s7_ofmt;
      s8_relu <= s7_relu;
      s8_raw <= s7_raw;
      s8_int <= int_out;
      s8_special <= x_nan || y_nan || x_inf || y_inf;
      if (x_nan || y_nan || (x_inf && y_inf && (s7_mul[31] != s7_bias[31]))) begin
        s8_special_value <= 32'h7FC00000;
      end else if (x_inf) begin
        s8_special_value <= s7_mul;
      end else begin
        s8_special_value <= s7_bias;
      end
      s8_sub        <= s7_mul[31] != s7_bias[31];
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
      s9_kind          <= KIND_RAW;
      s9_ofmt          <= 3'd0;
      s9_relu          <= 1'b0;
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
      s10_kind          <= KIND_RAW;
      s10_ofmt          <= 3'd0;
      s10_relu          <= 1'b0;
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
      s10_raw           <= s9_raw;
      s10_int           <= s9_int;
      s10_special       <= s9_special;
      s10_special_value <= s9_special_value;
      s10_sign          <= s9_sign;
      s10_mag           <= s9_mag;
      s10_expo          <= s9_expo;
      s10_drop          <= drop_bits(lead_zeros(s9_mag), s9_expo, P_FP32, B_FP32);
    end
  end

  // Stage 11, round the sum and apply ReLU
  wire [25:0] add_sig = round_sig(s10_mag, s10_drop);
  wire [31:0] add_packed = (s10_mag == 64'd0) ? {s10_sign, 31'd0} : pack_fp(
      s10_sign, add_sig, s10_expo, s10_drop, MLD_OFMT_FP32
  );
  wire [31:0] add_value = s10_special ? s10_special_value : add_packed;
  wire add_nan = (add_value[30:23] == 8'hFF) && (add_value[22:0] != 23'd0);
  wire [31:0] relu_value = (s10_relu && add_value[31] && !add_nan) ? 32'd0 : add_value;

  reg s11_valid;
  reg [1:0] s11_kind;
  reg [2:0] s11_ofmt;
  reg [31:0] s11_raw;
  reg [7:0] s11_int;
  reg [31:0] s11_fp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s11_valid <= 1'b0;
      s11_kind  <= KIND_RAW;
      s11_ofmt  <= 3'd0;
      s11_raw   <= 32'd0;
      s11_int   <= 8'd0;
      s11_fp    <= 32'd0;
    end else begin
      s11_valid <= s10_valid;
      s11_kind  <= s10_kind;
      s11_ofmt  <= s10_ofmt;
      s11_raw   <= s10_raw;
      s11_int   <= s10_int;
      s11_fp    <= relu_value;
    end
  end

  // Stage 12, normalize for the output format
  wire [7:0] t_exp = s11_fp[30:23];
  wire [63:0] t_mag = {40'd0, t_exp != 8'd0, s11_fp[22:0]};
  wire signed [12:0] t_expo = $signed({5'd0, (t_exp == 8'd0) ? 8'd1 : t_exp}) - 13'sd150;
  reg [4:0] out_prec;
  reg [7:0] out_bias;
  always @* begin
    case (s11_ofmt)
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

  reg s12_valid;
  reg [1:0] s12_kind;
  reg [2:0] s12_ofmt;
  reg [31:0] s12_raw;
  reg [7:0] s12_int;
  reg [31:0] s12_fp;
  reg [63:0] s12_mag;
  reg signed [12:0] s12_expo;
  reg signed [12:0] s12_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s12_valid <= 1'b0;
      s12_kind  <= KIND_RAW;
      s12_ofmt  <= 3'd0;
      s12_raw   <= 32'd0;
      s12_int   <= 8'd0;
      s12_fp    <= 32'd0;
      s12_mag   <= 64'd0;
      s12_expo  <= 13'sd0;
      s12_drop  <= 13'sd0;
    end else begin
      s12_valid <= s11_valid;
      s12_kind  <= s11_kind;
      s12_ofmt  <= s11_ofmt;
      s12_raw   <= s11_raw;
      s12_int   <= s11_int;
      s12_fp    <= s11_fp;
      s12_mag   <= t_mag;
      s12_expo  <= t_expo;
      s12_drop  <= drop_bits(lead_zeros(t_mag), t_expo, out_prec, out_bias);
    end
  end

  // Stage 13, round and pack the output format
  wire [25:0] out_sig = round_sig(s12_mag, s12_drop);
  wire [31:0] out_packed = pack_fp(s12_fp[31], out_sig, s12_expo, s12_drop, s12_ofmt);
  wire out_nan = (s12_fp[30:23] == 8'hFF) && (s12_fp[22:0] != 23'd0);
  wire out_inf = (s12_fp[30:0] == 31'h7F800000);
  wire out_zero = (s12_fp[30:0] == 31'd0);
  reg [31:0] fp_out;
  always @* begin
    case (s12_ofmt)
      MLD_OFMT_E4M3: begin
        if (out_nan) fp_out = 32'h7F;
        else if (out_inf) fp_out = {24'd0, s12_fp[31], 7'h7E};
        else if (out_zero) fp_out = {24'd0, s12_fp[31], 7'h00};
        else fp_out = out_packed;
      end
      MLD_OFMT_E5M2: begin
        if (out_nan) fp_out = 32'h7E;
        else if (out_inf) fp_out = {24'd0, s12_fp[31], 7'h7C};
        else if (out_zero) fp_out = {24'd0, s12_fp[31], 7'h00};
        else fp_out = out_packed;
      end
      default: begin
        if (out_nan) fp_out = 32'h7FC0;
        else if (out_inf) fp_out = {16'd0, s12_fp[31], 15'h7F80};
        else if (out_zero) fp_out = {16'd0, s12_fp[31], 15'h0000};
        else fp_out = out_packed;
      end
    endcase
  end

  reg s13_valid;
  reg [31:0] s13_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s13_valid <= 1'b0;
      s13_out   <= 32'd0;
    end else begin
      s13_valid <= s12_valid;
      case (s12_kind)
        KIND_INT: s13_out <= {24'd0, s12_int};
        KIND_FP:  s13_out <= fp_out;
        default:  s13_out <= s12_raw;
      endcase
    end
  end

  assign lane_out_valid = s13_valid;
  assign lane_out = s13_out;

endmodule
