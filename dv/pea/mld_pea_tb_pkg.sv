// Array testbench helpers

package mld_pea_tb_pkg;

  `include "mld_defs.vh"

  localparam int FMT_INT8 = 0;
  localparam int FMT_E4M3 = 1;
  localparam int FMT_E5M2 = 2;
  localparam int FMT_BF16 = 3;
  localparam int FMT_FP32 = 4;
  localparam int FMT_INT16 = 5;

  typedef logic [MLD_OP_W-1:0] op_t;
  typedef logic [MLD_WOP_W-1:0] wop_t;

  // Pack a narrow operand
  function automatic op_t narrow(bit skip, bit is_nan, bit is_inf, bit sign, int exp, int sig);
    op_t op;
    op = '0;
    op[MLD_OP_SKIP] = skip;
    op[MLD_OP_NAN] = is_nan;
    op[MLD_OP_INF] = is_inf;
    op[MLD_OP_SIGN] = sign;
    op[MLD_OP_EXP_LSB+:MLD_EXP_W] = exp[MLD_EXP_W-1:0];
    op[MLD_OP_SIG_LSB+:MLD_OP_SIG_W] = sig[7:0];
    return op;
  endfunction

  // Unpack a stored element into the narrow operand, value sig * 2^(exp - 160)
  function automatic op_t unpack_narrow(int fmt, int bits, bit skip);
    int e;
    int m;
    bit s;
    case (fmt)
      FMT_INT8: return narrow(skip, 0, 0, 0, 0, bits & 8'hFF);
      FMT_E4M3: begin
        s = bits[7];
        e = (bits >> 3) & 4'hF;
        m = bits & 3'h7;
        if (e == 15 && m == 7) return narrow(skip, 1, 0, s, 0, 0);
        if (e == 0) return narrow(skip, 0, 0, s, 147, m << 4);
        return narrow(skip, 0, 0, s, e + 146, (8 + m) << 4);
      end
      FMT_E5M2: begin
        s = bits[7];
        e = (bits >> 2) & 5'h1F;
        m = bits & 2'h3;
        if (e == 31) return narrow(skip, m != 0, m == 0, s, 0, 0);
        if (e == 0) return narrow(skip, 0, 0, s, 139, m << 5);
        return narrow(skip, 0, 0, s, e + 138, (4 + m) << 5);
      end
      default: begin
        s = bits[15];
        e = (bits >> 7) & 8'hFF;
        m = bits & 7'h7F;
        if (e == 255) return narrow(skip, m != 0, m == 0, s, 0, 0);
        if (e == 0) return narrow(skip, 0, 0, s, 27, m);
        return narrow(skip, 0, 0, s, e + 26, 128 + m);
      end
    endcase
  endfunction

  // Pack a wide weight
  function automatic wop_t wide(bit skip, bit is_nan, bit is_inf, bit sign, int exp, int sig);
    wop_t w;
    w = '0;
    w[MLD_WOP_SKIP] = skip;
    w[MLD_WOP_NAN] = is_nan;
    w[MLD_WOP_INF] = is_inf;
    w[MLD_WOP_SIGN] = sign;
    w[MLD_WOP_EXP_LSB+:MLD_EXP_W] = exp[MLD_EXP_W-1:0];
    w[MLD_WOP_SIG_LSB+:MLD_WOP_SIG_W] = sig[23:0];
    return w;
  endfunction

  // Unpack FP32 or INT16 into the wide weight, value sig * 2^(exp - 176)
  function automatic wop_t unpack_wide(int fmt, int bits, bit skip);
    int e;
    int m;
    if (fmt == FMT_INT16) return wide(skip, 0, 0, 0, 0, {{16{bits[15]}}, bits[15:0]});
    e = (bits >> 23) & 8'hFF;
    m = bits & 23'h7FFFFF;
    if (e == 255) return wide(skip, m != 0, m == 0, bits[31], 0, 0);
    if (e == 0) return wide(skip, 0, 0, bits[31], 27, m);
    return wide(skip, 0, 0, bits[31], e + 26, (1 << 23) + m);
  endfunction

  // Widen a narrow operand the way a wide column does
  function automatic wop_t widen(op_t op, bit int_mode);
    logic [7:0] sig;
    sig = op[MLD_OP_SIG_LSB+:MLD_OP_SIG_W];
    return {op[MLD_OP_W-1:MLD_OP_EXP_LSB], int_mode ? {{16{sig[7]}}, sig} : {sig, 16'd0}};
  endfunction

  // Convert an INT weight to the sign and magnitude form held in the load pipeline
  function automatic op_t pe_narrow_weight(op_t op, bit int_mode);
    logic [7:0] sig;
    sig = op[MLD_OP_SIG_LSB+:MLD_OP_SIG_W];
    if (!int_mode) return op;
    return narrow(op[MLD_OP_SKIP], 0, 0, sig[7], 0, sig[7] ? -sig : sig);
  endfunction

  function automatic wop_t pe_wide_weight(wop_t w, bit int_mode);
    logic [23:0] sig;
    sig = w[MLD_WOP_SIG_LSB+:MLD_WOP_SIG_W];
    if (!int_mode) return w;
    return wide(w[MLD_WOP_SKIP], 0, 0, sig[23], 0, sig[23] ? -sig : sig);
  endfunction

endpackage
