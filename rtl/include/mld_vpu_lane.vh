// Post-processor lane constants and FP helpers

// Lane result pipeline depth
localparam MLD_VPU_LANE_LAT = 18;

// Lane result kinds
localparam [1:0] MLD_VPU_KIND_RAW = 2'd0;
localparam [1:0] MLD_VPU_KIND_INT = 2'd1;
localparam [1:0] MLD_VPU_KIND_FP = 2'd2;

// Window MAC latency, accepted last tap to pixel result
localparam MLD_VPU_WMAC_LAT = 8;

// Window MAC operations
localparam MLD_VPU_WOP_W = 2;
localparam [1:0] MLD_VPU_WOP_MAC = 2'd0;
localparam [1:0] MLD_VPU_WOP_MAX = 2'd1;
localparam [1:0] MLD_VPU_WOP_AVG = 2'd2;

// FP taps of one pixel chain through a three-stage fused multiply-add
localparam MLD_VPU_FP_TAP_GAP = 3;

// Residual rows fetched ahead of the lanes
localparam MLD_VPU_RES_DEPTH = 4;

// Lane number reported when no lane failed
localparam [7:0] MLD_VPU_NO_LANE = 8'hFF;

// Epilogue constants of pooling tiles
localparam [31:0] MLD_VPU_F32_ONE = 32'h3F80_0000;
localparam [31:0] MLD_VPU_F32_NEG_ZERO = 32'h8000_0000;
localparam [31:0] MLD_VPU_F32_QNAN = 32'h7FC0_0000;

// Lint reports every copy of these functions after the first as hiding it
/* verilator lint_off VARHIDDEN */

// Count leading zeros of a 64-bit word
function automatic [6:0] mld_vpu_lzc64;
  input [63:0] value;
  integer i;
  reg found;
  begin
    mld_vpu_lzc64 = 7'd64;
    found = 1'b0;
    for (i = 63; i >= 0; i = i - 1) begin
      if (value[i] && !found) begin
        mld_vpu_lzc64 = 7'd63 - i[6:0];
        found = 1'b1;
      end
    end
  end
endfunction

// Low bits to drop so that the result keeps p bits and no bit below the subnormal step
function automatic signed [12:0] mld_vpu_drop;
  input [6:0] zeros;
  input signed [12:0] expo;
  input [4:0] prec;
  input [7:0] bias;
  reg signed [12:0] by_prec;
  reg signed [12:0] by_range;
  begin
    by_prec   = 13'sd63 - $signed({6'd0, zeros}) - $signed({8'd0, prec}) + 13'sd1;
    by_range  = 13'sd2 - $signed({5'd0, bias}) - $signed({8'd0, prec}) - expo;
    mld_vpu_drop = (by_prec > by_range) ? by_prec : by_range;
  end
endfunction

// Shift right with round to nearest even
// The drop amount keeps at most 25 significant bits, so the upper bits stay zero
/* verilator lint_off UNUSEDSIGNAL */
function automatic [25:0] mld_vpu_round;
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
    mld_vpu_round = kept[25:0] + {25'd0, round_bit && (sticky || kept[0])};
  end
endfunction
/* verilator lint_on UNUSEDSIGNAL */

// Pack a rounded significand into an output format, saturating unless FP32
function automatic [31:0] mld_vpu_pack;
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
        prec  = 5'd24;
        bias  = 8'd127;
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
    mld_vpu_pack = top | ({19'd0, field} << (prec - 5'd1)) | {6'd0, man};
  end
endfunction

// Widen an output-format element to FP32, exactly
function automatic [31:0] mld_vpu_widen;
  input [15:0] value;
  input [2:0] fmt;
  reg sign;
  reg [4:0] field;
  reg [2:0] man;
  reg [2:0] frac;
  reg [7:0] expo;
  begin
    mld_vpu_widen = {value, 16'd0};
    sign = 1'b0;
    field = 5'd0;
    man = 3'd0;
    frac = 3'd0;
    expo = 8'd0;
    if ((fmt == MLD_OFMT_E4M3) || (fmt == MLD_OFMT_E5M2)) begin
      sign = value[7];
      if (fmt == MLD_OFMT_E4M3) begin
        field = {1'b0, value[6:3]};
        man = value[2:0];
      end else begin
        field = value[6:2];
        man = {value[1:0], 1'b0};
      end
      if ((fmt == MLD_OFMT_E4M3) && (value[6:0] == 7'h7F)) begin
        mld_vpu_widen = MLD_VPU_F32_QNAN;
      end else if ((fmt == MLD_OFMT_E5M2) && (field == 5'd31)) begin
        mld_vpu_widen = (man == 3'd0) ? {sign, 31'h7F80_0000} : MLD_VPU_F32_QNAN;
      end else if (field != 5'd0) begin
        expo = {3'd0, field} + ((fmt == MLD_OFMT_E4M3) ? 8'd120 : 8'd112);
        mld_vpu_widen = {sign, expo, man, 20'd0};
      end else if (man == 3'd0) begin
        mld_vpu_widen = {sign, 31'd0};
      end else begin
        // Normalize a subnormal, whose smallest step is 2^-9 (E4M3) or 2^-16 (E5M2)
        if (man[2]) begin
          frac = {man[1:0], 1'b0};
          expo = (fmt == MLD_OFMT_E4M3) ? 8'd120 : 8'd112;
        end else if (man[1]) begin
          frac = {man[0], 2'd0};
          expo = (fmt == MLD_OFMT_E4M3) ? 8'd119 : 8'd111;
        end else begin
          frac = 3'd0;
          expo = (fmt == MLD_OFMT_E4M3) ? 8'd118 : 8'd110;
        end
        mld_vpu_widen = {sign, expo, frac, 20'd0};
      end
    end
  end
endfunction

/* verilator lint_on VARHIDDEN */
