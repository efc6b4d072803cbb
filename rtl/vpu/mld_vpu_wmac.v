// Post-processor window MAC

module mld_vpu_wmac (
    clk,
    rst_n,
    wm_valid,
    wm_first,
    wm_last,
    wm_fp,
    wm_op,
    wm_abs,
    wm_x,
    wm_w,
    wm_out_valid,
    wm_sum,
    wm_scale,
    wm_nonfinite
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_vpu_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input wm_valid;
  input wm_first;
  input wm_last;
  input wm_fp;
  input [MLD_VPU_WOP_W-1:0] wm_op;
  input wm_abs;
  input [MLD_WOP_W-1:0] wm_x;
  input [MLD_OP_W-1:0] wm_w;
  output wm_out_valid;
  output [31:0] wm_sum;
  output [31:0] wm_scale;
  output wm_nonfinite;

  // Stages from the first product register to the pixel result
  localparam FP_DONE = 3;
  localparam SUM_STAGES = 4;

  // Convert a wide operand that holds an FP8, BF16 or FP32 value to FP32
  // The hidden bit of the normalized significand is implied
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [31:0] wide_to_f32;
    input [MLD_WOP_W-1:0] value;
    reg [23:0] sig;
    reg [8:0] expo;
    reg [4:0] zeros;
    reg signed [10:0] field;
    reg [23:0] norm;
    reg [8:0] lift;
    integer i;
    begin
      sig   = value[MLD_WOP_SIG_LSB+:MLD_WOP_SIG_W];
      expo  = value[MLD_WOP_EXP_LSB+:MLD_EXP_W];
      zeros = 5'd24;
      for (i = 0; i < 24; i = i + 1) begin
        if (sig[i]) begin
          zeros = 5'd23 - i[4:0];
        end
      end
      field = $signed({2'd0, expo}) - 11'sd26 - $signed({6'd0, zeros});
      norm  = sig << zeros;
      lift  = expo - 9'd27;
      if (value[MLD_WOP_NAN]) begin
        wide_to_f32 = MLD_VPU_F32_QNAN;
      end else if (value[MLD_WOP_INF]) begin
        wide_to_f32 = {value[MLD_WOP_SIGN], 31'h7F80_0000};
      end else if (sig == 24'd0) begin
        wide_to_f32 = {value[MLD_WOP_SIGN], 31'd0};
      end else if (field >= 11'sd1) begin
        wide_to_f32 = {value[MLD_WOP_SIGN], field[7:0], norm[22:0]};
      end else begin
        // Below the normal range the value is a multiple of 2^-149
        wide_to_f32 = {value[MLD_WOP_SIGN], 8'd0, sig[22:0] << lift};
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // FP32 value of 1/count, round to nearest even
  function automatic [31:0] recip_f32;
    input [3:0] count;
    begin
      case (count)
        4'd2: recip_f32 = 32'h3F00_0000;
        4'd3: recip_f32 = 32'h3EAA_AAAB;
        4'd4: recip_f32 = 32'h3E80_0000;
        4'd5: recip_f32 = 32'h3E4C_CCCD;
        4'd6: recip_f32 = 32'h3E2A_AAAB;
        4'd7: recip_f32 = 32'h3E12_4925;
        4'd8: recip_f32 = 32'h3E00_0000;
        4'd9: recip_f32 = 32'h3DE3_8E39;
        default: recip_f32 = MLD_VPU_F32_ONE;
      endcase
    end
  endfunction

  // ceil(2^16/count), exact floor quotients for sums up to 9 * 128
  function automatic [16:0] recip_int;
    input [3:0] count;
    begin
      case (count)
        4'd2: recip_int = 17'd32768;
        4'd3: recip_int = 17'd21846;
        4'd4: recip_int = 17'd16384;
        4'd5: recip_int = 17'd13108;
        4'd6: recip_int = 17'd10923;
        4'd7: recip_int = 17'd9363;
        4'd8: recip_int = 17'd8192;
        4'd9: recip_int = 17'd7282;
        default: recip_int = 17'd65536;
      endcase
    end
  endfunction

  // Numeric order of two FP32 values that are not NaN, zeros equal
  function automatic f32_above;
    input [31:0] a;
    input [31:0] b;
    reg [31:0] key_a;
    reg [31:0] key_b;
    begin
      key_a = a[31] ? ~a : {1'b1, a[30:0]};
      key_b = b[31] ? ~b : {1'b1, b[30:0]};
      if ((a[30:0] == 31'd0) && (b[30:0] == 31'd0)) begin
        f32_above = 1'b0;
      end else begin
        f32_above = key_a > key_b;
      end
    end
  endfunction

  // Stage 0, input registers
  reg w0_valid;
  reg w0_first;
  reg w0_last;
  reg w0_fp;
  reg [MLD_VPU_WOP_W-1:0] w0_op;
  reg w0_abs;
  reg [MLD_WOP_W-1:0] w0_x;
  reg [MLD_OP_W-1:0] w0_w;
  wire [MLD_OP_W-1:0] weight_in = wm_w;
  wire [MLD_WOP_W-1:0] data_in = wm_x;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w0_valid <= 1'b0;
      w0_first <= 1'b0;
      w0_last  <= 1'b0;
      w0_fp    <= 1'b0;
      w0_op    <= MLD_VPU_WOP_MAC;
      w0_abs   <= 1'b0;
      w0_x     <= {MLD_WOP_W{1'b0}};
      w0_w     <= {MLD_OP_W{1'b0}};
    end else begin
      w0_valid <= wm_valid;
      if (wm_valid) begin
        w0_first <= wm_first;
        w0_last  <= wm_last;
        w0_fp    <= wm_fp;
        w0_op    <= wm_op;
        w0_abs   <= wm_abs;
        w0_x     <= data_in;
        w0_w     <= weight_in;
      end
    end
  end

  // Unpack both operands
  wire x_skip = w0_x[MLD_WOP_SKIP];
  wire x_nan = w0_x[MLD_WOP_NAN];
  wire x_inf = w0_x[MLD_WOP_INF] && !x_nan;
  wire [23:0] x_sig = w0_x[MLD_WOP_SIG_LSB+:MLD_WOP_SIG_W];
  wire [8:0] x_exp = w0_x[MLD_WOP_EXP_LSB+:MLD_EXP_W];
  wire x_zero = !x_nan && !x_inf && (x_sig == 24'd0);
  wire w_nan = w0_w[MLD_OP_NAN];
  wire w_inf = w0_w[MLD_OP_INF] && !w_nan;
  wire [7:0] w_sig = w0_w[MLD_OP_SIG_LSB+:MLD_OP_SIG_W];
  wire [8:0] w_exp = w0_w[MLD_OP_EXP_LSB+:MLD_EXP_W];
  wire w_zero = !w_nan && !w_inf && (w_sig == 8'd0);
  wire prod_nan = x_nan || w_nan || (x_inf && w_zero) || (x_zero && w_inf);
  wire prod_sign = !w0_abs && (w0_x[MLD_WOP_SIGN] ^ w0_w[MLD_OP_SIGN]);
  wire [31:0] int_prod = $signed(x_sig) * $signed(w_sig);

  // Stage 1, products
  reg p1_valid;
  reg p1_first;
  reg p1_last;
  reg p1_skip;
  reg p1_fp;
  reg [MLD_VPU_WOP_W-1:0] p1_op;
  reg p1_nonfinite;
  reg p1_nan;
  reg p1_inf;
  reg p1_sign;
  reg [9:0] p1_exp;
  reg [31:0] p1_sig;
  reg [31:0] p1_int;
  reg [31:0] p1_f32;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      p1_first <= 1'b0;
      p1_last  <= 1'b0;
      p1_skip  <= 1'b0;
      p1_fp    <= 1'b0;
      p1_op    <= MLD_VPU_WOP_MAC;
    end else begin
      p1_valid <= w0_valid;
      p1_first <= w0_first;
      p1_last  <= w0_valid && w0_last;
      p1_skip  <= x_skip || !w0_valid;
      p1_fp    <= w0_fp;
      p1_op    <= w0_op;
    end
  end

  always @(posedge clk) begin
    p1_nonfinite <= !x_skip && (x_nan || x_inf || w_nan || w_inf);
    p1_nan <= prod_nan;
    p1_inf <= (x_inf || w_inf) && !prod_nan;
    p1_sign <= prod_sign;
    p1_exp <= {1'b0, x_exp} + {1'b0, w_exp};
    p1_sig <= x_sig * {16'd0, w_sig};
    p1_int <= int_prod;
    p1_f32 <= wide_to_f32(w0_x);
  end

  // Stage 2, integer sum, count and running maximum
  reg a2_last;
  reg a2_first;
  reg a2_fp;
  reg [MLD_VPU_WOP_W-1:0] a2_op;
  reg [31:0] a2_int;
  reg [3:0] a2_count;
  reg [31:0] a2_max;
  reg a2_any;
  reg a2_nan;
  reg a2_nonfinite;
  wire tap = p1_valid && !p1_skip;
  wire [31:0] int_base = p1_first ? 32'd0 : a2_int;
  wire [3:0] count_base = p1_first ? 4'd0 : a2_count;
  wire any_base = !p1_first && a2_any;
  wire above = p1_fp ? f32_above(p1_f32, a2_max) : ($signed(p1_int) > $signed(a2_max));
  wire [31:0] max_value = p1_fp ? p1_f32 : p1_int;
  wire max_take = tap && (!any_base || above);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a2_last      <= 1'b0;
      a2_first     <= 1'b0;
      a2_fp        <= 1'b0;
      a2_op        <= MLD_VPU_WOP_MAC;
      a2_int       <= 32'd0;
      a2_count     <= 4'd0;
      a2_max       <= 32'd0;
      a2_any       <= 1'b0;
      a2_nan       <= 1'b0;
      a2_nonfinite <= 1'b0;
    end else begin
      a2_last  <= p1_last;
      a2_first <= p1_first;
      a2_fp    <= p1_fp;
      a2_op    <= p1_op;
      if (p1_valid) begin
        a2_int <= int_base + (tap ? p1_int : 32'd0);
        a2_count <= count_base + {3'd0, tap};
        a2_any <= any_base || tap;
        a2_nan <= (!p1_first && a2_nan) || (tap && p1_fp && p1_nan);
        a2_nonfinite <= (!p1_first && a2_nonfinite) || p1_nonfinite;
        if (max_take) begin
          a2_max <= max_value;
        end else if (p1_first) begin
          a2_max <= 32'd0;
        end
      end
    end
  end

  // FP chain of fused multiply-adds, each tap at least three cycles after the one before
  // Hold each tap's sum as it leaves the adder, because idle slots recirculate stale values.
  reg a2_valid;
  reg [FP_DONE-1:0] fma_live;
  reg [31:0] chain_q;
  wire [31:0] chain_sum;
  wire [31:0] chain_in = a2_first ? 32'd0 : (fma_live[FP_DONE-1] ? chain_sum : chain_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a2_valid <= 1'b0;
      fma_live <= {FP_DONE{1'b0}};
      chain_q  <= 32'd0;
    end else begin
      a2_valid <= p1_valid;
      fma_live <= {fma_live[FP_DONE-2:0], a2_valid};
      if (fma_live[FP_DONE-1]) begin
        chain_q <= chain_sum;
      end
    end
  end

  mld_pea_fma #(
      .L(MLD_VPU_FP_TAP_GAP)
  ) u_fma (
      .clk(clk),
      .fma_int_p1(1'b0),
      .fma_skip_p1(p1_skip),
      .fma_nan_p1(p1_nan),
      .fma_inf_p1(p1_inf),
      .fma_sign_p1(p1_sign),
      .fma_exp_p1(p1_exp),
      .fma_sig_p1(p1_sig),
      .fma_psum_in(chain_in),
      .fma_psum_out(chain_sum)
  );

  // Hold the integer results of a finished pixel
  reg [SUM_STAGES-1:0] h_valid;
  reg [FP_DONE-1:0] fp_last;
  reg [MLD_VPU_WOP_W-1:0] h_op;
  reg h_fp;
  reg [31:0] h_int;
  reg [3:0] h_count;
  reg [31:0] h_max;
  reg h_any;
  reg h_nan;
  reg h_nonfinite;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_valid <= {SUM_STAGES{1'b0}};
      fp_last <= {FP_DONE{1'b0}};
    end else begin
      h_valid <= {h_valid[SUM_STAGES-2:0], a2_last};
      fp_last <= {fp_last[FP_DONE-2:0], a2_last};
    end
  end

  always @(posedge clk) begin
    if (a2_last) begin
      h_op <= a2_op;
      h_fp <= a2_fp;
      h_int <= a2_int;
      h_count <= a2_count;
      h_max <= a2_max;
      h_any <= a2_any;
      h_nan <= a2_nan;
      h_nonfinite <= a2_nonfinite;
    end
  end

  // Quotient of the average, magnitude and sign
  reg [MLD_VPU_WOP_W-1:0] d1_op;
  reg d1_fp;
  reg [31:0] d1_int;
  reg [3:0] d1_count;
  reg [31:0] d1_max;
  reg d1_nonfinite;
  reg [11:0] d1_mag;
  reg d1_neg;
  reg [16:0] d1_recip;
  wire [11:0] h_mag = h_int[31] ? (12'd0 - h_int[11:0]) : h_int[11:0];

  always @(posedge clk) begin
    d1_op <= h_op;
    d1_fp <= h_fp;
    d1_int <= h_int;
    d1_count <= h_count;
    d1_nonfinite <= h_nonfinite;
    d1_mag <= h_mag;
    d1_neg <= h_int[31];
    d1_recip <= recip_int(h_count);
    if (h_fp && h_nan) begin
      d1_max <= MLD_VPU_F32_QNAN;
    end else if (!h_any) begin
      d1_max <= 32'd0;
    end else begin
      d1_max <= h_max;
    end
  end

  reg [MLD_VPU_WOP_W-1:0] d2_op;
  reg d2_fp;
  reg [31:0] d2_int;
  reg [3:0] d2_count;
  reg [31:0] d2_max;
  reg d2_nonfinite;
  reg [4:0] d2_low;
  reg d2_neg;
  reg [11:0] d2_floor;
  /* verilator lint_off UNUSEDSIGNAL */
  // The fraction bits of the scaled sum are below the floor
  wire [28:0] scaled = d1_mag * d1_recip;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    d2_op <= d1_op;
    d2_fp <= d1_fp;
    d2_int <= d1_int;
    d2_count <= d1_count;
    d2_max <= d1_max;
    d2_nonfinite <= d1_nonfinite;
    d2_low <= d1_mag[4:0];
    d2_neg <= d1_neg;
    d2_floor <= scaled[27:16];
  end

  // Round the quotient to nearest even
  reg [MLD_VPU_WOP_W-1:0] d3_op;
  reg d3_fp;
  reg [31:0] d3_int;
  reg [3:0] d3_count;
  reg [31:0] d3_max;
  reg d3_nonfinite;
  reg [31:0] d3_avg;
  wire [4:0] taken = d2_floor[4:0] * {1'b0, d2_count};
  wire [4:0] rest = d2_low - taken;
  wire [5:0] twice = {rest, 1'b0};
  wire up = (twice > {2'd0, d2_count}) || ((twice == {2'd0, d2_count}) && d2_floor[0]);
  wire [11:0] quotient = d2_floor + {11'd0, up};

  always @(posedge clk) begin
    d3_op <= d2_op;
    d3_fp <= d2_fp;
    d3_int <= d2_int;
    d3_count <= d2_count;
    d3_max <= d2_max;
    d3_nonfinite <= d2_nonfinite;
    if (d2_count == 4'd0) begin
      d3_avg <= 32'd0;
    end else if (d2_neg) begin
      d3_avg <= 32'd0 - {20'd0, quotient};
    end else begin
      d3_avg <= {20'd0, quotient};
    end
  end

  // Take the FP sum as the last tap leaves the chain
  reg [31:0] f_sum;
  always @(posedge clk) begin
    if (fp_last[FP_DONE-1]) begin
      f_sum <= chain_sum;
    end
  end

  // Stage 8, pixel result
  reg out_valid;
  reg [31:0] out_sum;
  reg [31:0] out_scale;
  reg out_nonfinite;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid     <= 1'b0;
      out_sum       <= 32'd0;
      out_scale     <= 32'd0;
      out_nonfinite <= 1'b0;
    end else begin
      out_valid <= h_valid[SUM_STAGES-1];
      out_nonfinite <= d3_nonfinite;
      out_scale <= MLD_VPU_F32_ONE;
      if (d3_op == MLD_VPU_WOP_MAX) begin
        out_sum <= d3_max;
      end else if (d3_fp) begin
        out_sum <= f_sum;
        if (d3_op == MLD_VPU_WOP_AVG) begin
          out_scale <= recip_f32(d3_count);
        end
      end else if (d3_op == MLD_VPU_WOP_AVG) begin
        out_sum <= d3_avg;
      end else begin
        out_sum <= d3_int;
      end
    end
  end

  assign wm_out_valid = out_valid;
  assign wm_sum = out_sum;
  assign wm_scale = out_scale;
  assign wm_nonfinite = out_nonfinite;

endmodule
