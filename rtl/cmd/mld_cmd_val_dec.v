// Descriptor decode and field checks

module mld_cmd_val_dec (
    val_dsc,
    val_crc_ok,
    dec_job,
    dec_crc_bad,
    dec_op_bad,
    dec_fmt_bad,
    dec_flag_bad,
    dec_zero_bad,
    dec_kern_bad,
    dec_stride_bad,
    dec_dil_bad,
    dec_pad_bad,
    dec_lim_bad,
    dec_align_bad,
    dec_rsv_bad,
    dec_win,
    dec_conv,
    dec_pool,
    dec_dump,
    dec_res,
    dec_raw,
    dec_esh_a,
    dec_esh_b,
    dec_osh,
    dec_nblk,
    dec_nkblk,
    dec_m,
    dec_n,
    dec_k,
    dec_h,
    dec_w,
    dec_sh,
    dec_sw,
    dec_span_h,
    dec_num_h,
    dec_num_w,
    dec_cg,
    dec_bb,
    dec_pbytes
);

  parameter SPM_KIB = 512;

  // The includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_cmd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HALF_BYTES = SPM_KIB * 512;
  localparam NMAX = SPM_KIB * 8;
  localparam MIN_STAGE = 2 * (2 * MLD_MT_MIN * 32 * 4);
  localparam KMAX_BYTES = ((HALF_BYTES - (NMAX / 32) * 384 - MIN_STAGE) / 80) / 32 * 32;
  localparam [18:0] KMAX_SIZED = KMAX_BYTES[18:0];
  localparam [15:0] NMAX_SIZED = NMAX[15:0];
  localparam [15:0] HW_MAX = MLD_WIN_HW_MAX[15:0];
  localparam [15:0] C_MAX = MLD_WIN_C_MAX[15:0];
  localparam [3:0] K_CONV = MLD_WIN_K_CONV[3:0];
  localparam [3:0] K_LANE = MLD_WIN_K_LANE[3:0];
  localparam [3:0] F_MAX = MLD_WIN_F_MAX[3:0];

  input [MLD_DSC_W-1:0] val_dsc;
  input val_crc_ok;
  output reg [MLD_JR_W-1:0] dec_job;
  output dec_crc_bad;
  output dec_op_bad;
  output dec_fmt_bad;
  output dec_flag_bad;
  output dec_zero_bad;
  output dec_kern_bad;
  output dec_stride_bad;
  output dec_dil_bad;
  output dec_pad_bad;
  output dec_lim_bad;
  output dec_align_bad;
  output dec_rsv_bad;
  output dec_win;
  output dec_conv;
  output dec_pool;
  output dec_dump;
  output dec_res;
  output dec_raw;
  output [1:0] dec_esh_a;
  output [1:0] dec_esh_b;
  output [1:0] dec_osh;
  output [12:0] dec_nblk;
  output [12:0] dec_nkblk;
  output [15:0] dec_m;
  output [15:0] dec_n;
  output [15:0] dec_k;
  output [15:0] dec_h;
  output [15:0] dec_w;
  output [3:0] dec_sh;
  output [3:0] dec_sw;
  output [7:0] dec_span_h;
  output [15:0] dec_num_h;
  output [15:0] dec_num_w;
  output [6:0] dec_cg;
  output [24:0] dec_bb;
  output [24:0] dec_pbytes;

  // Descriptor words
  wire [31:0] w0 = val_dsc[MLD_DW_CTRL*32+:32];
  wire [31:0] w1 = val_dsc[MLD_DW_DIMS*32+:32];
  wire [31:0] w2 = val_dsc[MLD_DW_K*32+:32];
  wire [31:0] w20 = val_dsc[MLD_DW_QUANT*32+:32];
  wire [31:0] w22 = val_dsc[MLD_DW_IMAP*32+:32];
  wire [31:0] w23 = val_dsc[MLD_DW_CHAN*32+:32];
  wire [31:0] w24 = val_dsc[MLD_DW_KERN*32+:32];
  wire [31:0] w25 = val_dsc[MLD_DW_PAD*32+:32];
  wire [23:0] w27_hi = val_dsc[(MLD_DW_RES+1)*32+8+:24];

  function [39:0] dsc_addr;
    input [MLD_DSC_W-1:0] d;
    input integer w;
    begin
      dsc_addr = {d[(w+1)*32+:8], d[w*32+:32]};
    end
  endfunction

  // Decode the opcode
  wire [7:0] d_op = w0[7:0];
  wire d_gemm = d_op == MLD_OP_GEMM;
  wire d_conv = d_op == MLD_OP_CONV;
  wire d_dw = d_op == MLD_OP_DW;
  wire d_pool = d_op == MLD_OP_MAXPOOL || d_op == MLD_OP_AVGPOOL;
  wire d_win = d_conv || d_dw || d_pool;
  wire [1:0] d_opk = d_conv ? MLD_OPK_CONV : (d_dw ? MLD_OPK_DW : (d_pool ? MLD_OPK_POOL : MLD_OPK_GEMM));

  // Find nonzero reserved fields
  reg rsv_bad;
  integer w;
  always @(*) begin
    rsv_bad = (w0 & MLD_DF_RSV_MASK) != 32'd0 || w20[31:24] != 8'd0 || w27_hi != 24'd0;
    for (w = MLD_DW_A + 1; w <= MLD_DW_WLIMIT + 1; w = w + 2)
    if (val_dsc[w*32+8+:24] != 24'd0) rsv_bad = 1'b1;
    for (w = MLD_DW_RSV_FIRST; w <= MLD_DW_RSV_LAST; w = w + 1)
    if (val_dsc[w*32+:32] != 32'd0) rsv_bad = 1'b1;
    if (d_win) begin
      if (w1 != 32'd0 || w2 != 32'd0 || w24[31:24] != 8'd0) rsv_bad = 1'b1;
      if (!d_conv && w23[31:16] != 16'd0) rsv_bad = 1'b1;
      if (d_pool && val_dsc[MLD_DW_B*32+:40] != 40'd0) rsv_bad = 1'b1;
    end else begin
      if (w2[31:16] != 16'd0 || w22 != 32'd0 || w23 != 32'd0 || w24 != 32'd0 || w25 != 32'd0) rsv_bad = 1'b1;
    end
  end

  // Output size in bytes as a shift
  function [1:0] out_shift;
    input [2:0] f;
    begin
      case (f)
        MLD_OFMT_BF16: out_shift = 2'd1;
        MLD_OFMT_INT32, MLD_OFMT_FP32: out_shift = 2'd2;
        default: out_shift = 2'd0;
      endcase
    end
  endfunction

  // Addresses of the descriptor
  wire [39:0] d_a = dsc_addr(val_dsc, MLD_DW_A);
  wire [39:0] d_b = dsc_addr(val_dsc, MLD_DW_B);
  wire [39:0] d_c = dsc_addr(val_dsc, MLD_DW_C);
  wire [39:0] d_p = dsc_addr(val_dsc, MLD_DW_PARAM);
  wire [39:0] d_s = dsc_addr(val_dsc, MLD_DW_STATUS);
  wire [39:0] d_d = dsc_addr(val_dsc, MLD_DW_DUMP);
  wire [39:0] d_r = dsc_addr(val_dsc, MLD_DW_RES);
  wire [39:0] d_wb = dsc_addr(val_dsc, MLD_DW_WBASE);
  wire [39:0] d_wl = dsc_addr(val_dsc, MLD_DW_WLIMIT);

  // Fields of the raw descriptor
  wire [1:0] d_fa = w0[MLD_DF_FMTA_LSB+:2];
  wire [1:0] d_fb = w0[MLD_DF_FMTB_LSB+:2];
  wire [2:0] d_of = w0[MLD_DF_OFMT_LSB+:3];
  wire [1:0] d_osh = out_shift(d_of);
  wire d_int = d_fa == MLD_FMT_INT8;
  wire d_out_int = d_of == MLD_OFMT_INT8 || d_of == MLD_OFMT_INT32;
  wire d_raw = d_of == MLD_OFMT_INT32 || d_of == MLD_OFMT_FP32;
  wire d_dump = w0[MLD_DF_DUMP];
  wire d_res = w0[MLD_DF_RES];
  wire d_noparam = d_raw || d_pool;
  wire d_wide = d_fa == MLD_FMT_BF16 || d_fb == MLD_FMT_BF16;

  // Window geometry of the raw descriptor
  wire [15:0] d_h = w22[15:0];
  wire [15:0] d_w = w22[31:16];
  wire [15:0] d_c_in = w23[15:0];
  wire [15:0] d_co = w23[31:16];
  wire [3:0] d_kh = w24[MLD_DK_KH_LSB+:4];
  wire [3:0] d_kw = w24[MLD_DK_KW_LSB+:4];
  wire [3:0] d_sh = w24[MLD_DK_SH_LSB+:4];
  wire [3:0] d_sw = w24[MLD_DK_SW_LSB+:4];
  wire [3:0] d_dh = w24[MLD_DK_DH_LSB+:4];
  wire [3:0] d_dw_f = w24[MLD_DK_DW_LSB+:4];
  wire [7:0] d_pt = w25[MLD_DP_PT_LSB+:8];
  wire [7:0] d_pb = w25[MLD_DP_PB_LSB+:8];
  wire [7:0] d_pl = w25[MLD_DP_PL_LSB+:8];
  wire [7:0] d_pr = w25[MLD_DP_PR_LSB+:8];
  wire [11:0] d_cg = {1'b0, d_c_in[15:5]} + {11'd0, d_c_in[4:0] != 5'd0};
  wire [7:0] d_taps = d_kh * d_kw;
  wire [7:0] d_span_h = {4'd0, d_dh} * ({4'd0, d_kh} - 8'd1) + 8'd1;
  wire [7:0] d_span_w = {4'd0, d_dw_f} * ({4'd0, d_kw} - 8'd1) + 8'd1;
  wire [16:0] d_ext_h = {1'b0, d_h} + {9'd0, d_pt} + {9'd0, d_pb};
  wire [16:0] d_ext_w = {1'b0, d_w} + {9'd0, d_pl} + {9'd0, d_pr};
  wire [19:0] d_kgroups = d_taps * d_cg;
  wire [24:0] d_kconv = {d_kgroups, 5'd0};
  wire [15:0] d_n_win = d_conv ? d_co : d_c_in;
  wire [15:0] d_k_win = d_conv ? d_kconv[15:0] : {8'd0, d_taps};

  // GEMM sizes, or the window job's GEMM view
  wire [15:0] d_k = d_win ? d_k_win : w2[15:0];
  wire [15:0] d_n = d_win ? d_n_win : w1[31:16];
  wire [12:0] d_nkblk = {1'b0, d_k[15:5]} + {12'd0, d_k[4:0] != 5'd0};
  wire [12:0] d_nblk = {2'b0, d_n[15:5]} + {12'd0, d_n[4:0] != 5'd0};
  wire [18:0] d_ke = d_wide ? {d_nkblk, 6'd0} : {1'b0, d_nkblk, 5'd0};
  wire [25:0] d_kconv_e = d_wide ? {d_kconv, 1'b0} : {1'b0, d_kconv};

  // Checks that need no arithmetic
  wire d_crc_bad = !val_crc_ok;
  wire d_op_bad = !(d_gemm || d_win);
  wire d_fmt_bad = d_of > MLD_OFMT_FP32 || d_int != (d_fb == MLD_FMT_INT8) || d_int != d_out_int ||
                   (d_pool && (d_fb != d_fa || d_of != {1'b0, d_fa}));
  // Window tiles bypass mld_chk, so depthwise and pooling jobs have no checksum dump
  wire d_flag_bad = (w0[MLD_DF_CLIP] && d_of != MLD_OFMT_INT8) || (w0[MLD_DF_RELU] && d_raw) ||
                    (d_dump && w0[MLD_DF_NOCHK]) || (d_dump && (d_dw || d_pool)) ||
                    (d_pool && (w0[MLD_DF_RELU] || w0[MLD_DF_CLIP] || d_res));
  wire d_zero_bad = d_win ? (d_h == 16'd0 || d_w == 16'd0 || d_c_in == 16'd0 || (d_conv && d_co == 16'd0)) :
                    (w1[15:0] == 16'd0 || w1[31:16] == 16'd0 || w2[15:0] == 16'd0);
  wire [3:0] d_kmax = d_conv ? K_CONV : K_LANE;
  wire d_kern_bad = d_win && (d_kh == 4'd0 || d_kw == 4'd0 || d_kh > d_kmax || d_kw > d_kmax);
  wire d_stride_bad = d_win && (d_sh == 4'd0 || d_sw == 4'd0 || d_sh > F_MAX || d_sw > F_MAX);
  wire d_dil_bad = d_win && (d_dh == 4'd0 || d_dw_f == 4'd0 || d_dh > F_MAX || d_dw_f > F_MAX);
  wire d_pad_bad = d_win && (d_pt > {4'd0, F_MAX} || d_pb > {4'd0, F_MAX} || d_pl > {4'd0, F_MAX} ||
                             d_pr > {4'd0, F_MAX} || d_ext_h < {9'd0, d_span_h} || d_ext_w < {9'd0, d_span_w});
  wire d_lim_gemm = d_ke > KMAX_SIZED || w1[31:16] > NMAX_SIZED;
  wire d_lim_win = d_h > HW_MAX || d_w > HW_MAX || d_c_in > C_MAX || (d_conv && d_co > NMAX_SIZED) ||
                   (d_conv && d_kconv_e > {7'd0, KMAX_SIZED});
  wire d_align_bad = d_a[4:0] != 5'd0 || (!d_pool && d_b[4:0] != 5'd0) || d_c[4:0] != 5'd0 ||
                     (!d_noparam && d_p[4:0] != 5'd0) || d_s[4:0] != 5'd0 || (d_dump && d_d[4:0] != 5'd0) ||
                     (d_res && d_r[4:0] != 5'd0);

  // Collect the fields kept with the job
  always @(*) begin
    dec_job = {MLD_JR_W{1'b0}};
    dec_job[MLD_JR_A_LSB+:40] = d_a;
    dec_job[MLD_JR_B_LSB+:40] = d_b;
    dec_job[MLD_JR_C_LSB+:40] = d_c;
    dec_job[MLD_JR_P_LSB+:40] = d_p;
    dec_job[MLD_JR_S_LSB+:40] = d_s;
    dec_job[MLD_JR_D_LSB+:40] = d_d;
    dec_job[MLD_JR_WB_LSB+:40] = d_wb;
    dec_job[MLD_JR_WL_LSB+:40] = d_wl;
    dec_job[MLD_JR_M_LSB+:16] = w1[15:0];
    dec_job[MLD_JR_N_LSB+:16] = d_n;
    dec_job[MLD_JR_K_LSB+:16] = d_k;
    dec_job[MLD_JR_FMTA_LSB+:2] = d_fa;
    dec_job[MLD_JR_FMTB_LSB+:2] = d_fb;
    dec_job[MLD_JR_OFMT_LSB+:3] = d_of;
    dec_job[MLD_JR_FLAGS_LSB+MLD_JF_IRQ] = w0[MLD_DF_IRQ];
    dec_job[MLD_JR_FLAGS_LSB+MLD_JF_BARRIER] = w0[MLD_DF_BARRIER];
    dec_job[MLD_JR_FLAGS_LSB+MLD_JF_NOCHK] = w0[MLD_DF_NOCHK];
    dec_job[MLD_JR_FLAGS_LSB+MLD_JF_DUMP] = w0[MLD_DF_DUMP];
    dec_job[MLD_JR_FLAGS_LSB+MLD_JF_RELU] = w0[MLD_DF_RELU];
    dec_job[MLD_JR_FLAGS_LSB+MLD_JF_CLIP] = w0[MLD_DF_CLIP];
    dec_job[MLD_JR_ZP_LSB+:24] = w20[23:0];
    dec_job[MLD_JR_COOKIE_LSB+:32] = val_dsc[MLD_DW_COOKIE*32+:32];
    dec_job[MLD_JR_WDOG_LSB+:32] = val_dsc[MLD_DW_WDOG*32+:32];
    dec_job[MLD_JR_OPK_LSB+:2] = d_opk;
    dec_job[MLD_JR_AVG] = d_op == MLD_OP_AVGPOOL;
    dec_job[MLD_JR_RES] = d_res;
    dec_job[MLD_JR_R_LSB+:40] = d_r;
    dec_job[MLD_JR_H_LSB+:MLD_JR_HW_W] = d_h[11:0];
    dec_job[MLD_JR_IW_LSB+:MLD_JR_HW_W] = d_w[11:0];
    dec_job[MLD_JR_KH_LSB+:MLD_JR_F_W] = d_kh[2:0];
    dec_job[MLD_JR_KW_LSB+:MLD_JR_F_W] = d_kw[2:0];
    dec_job[MLD_JR_SH_LSB+:MLD_JR_F_W] = d_sh[2:0];
    dec_job[MLD_JR_SW_LSB+:MLD_JR_F_W] = d_sw[2:0];
    dec_job[MLD_JR_DH_LSB+:MLD_JR_F_W] = d_dh[2:0];
    dec_job[MLD_JR_DW_LSB+:MLD_JR_F_W] = d_dw_f[2:0];
    dec_job[MLD_JR_PT_LSB+:MLD_JR_F_W] = d_pt[2:0];
    dec_job[MLD_JR_PL_LSB+:MLD_JR_F_W] = d_pl[2:0];
    dec_job[MLD_JR_CG_LSB+:MLD_JR_CG_W] = d_cg[6:0];
    dec_job[MLD_JR_CLAST_LSB+:MLD_JR_CLAST_W] = !d_win ? 6'd0 : (d_c_in[4:0] == 5'd0 ? 6'd32 : {1'b0, d_c_in[4:0]});
  end

  assign dec_crc_bad = d_crc_bad;
  assign dec_op_bad = d_op_bad;
  assign dec_fmt_bad = d_fmt_bad;
  assign dec_flag_bad = d_flag_bad;
  assign dec_zero_bad = d_zero_bad;
  assign dec_kern_bad = d_kern_bad;
  assign dec_stride_bad = d_stride_bad;
  assign dec_dil_bad = d_dil_bad;
  assign dec_pad_bad = d_pad_bad;
  assign dec_lim_bad = d_win ? d_lim_win : d_lim_gemm;
  assign dec_align_bad = d_align_bad;
  assign dec_rsv_bad = rsv_bad;
  assign dec_win = d_win;
  assign dec_conv = d_conv;
  assign dec_pool = d_pool;
  assign dec_dump = d_dump;
  assign dec_res = d_res;
  assign dec_raw = d_raw;
  assign dec_esh_a = {1'b0, d_fa == MLD_FMT_BF16};
  assign dec_esh_b = {1'b0, d_fb == MLD_FMT_BF16};
  assign dec_osh = d_osh;
  assign dec_nblk = d_nblk;
  assign dec_nkblk = d_nkblk;
  assign dec_m = w1[15:0];
  assign dec_n = d_n;
  assign dec_k = d_k;
  assign dec_h = d_h;
  assign dec_w = d_w;
  assign dec_sh = d_sh;
  assign dec_sw = d_sw;
  assign dec_span_h = d_span_h;
  assign dec_num_h = d_ext_h[15:0] - {8'd0, d_span_h};
  assign dec_num_w = d_ext_w[15:0] - {8'd0, d_span_w};
  assign dec_cg = d_cg[6:0];
  assign dec_bb = d_pool ? 25'd0 : (d_dw ? ({4'd0, d_k, 5'd0} << (d_fb == MLD_FMT_BF16)) :
                                    ({2'd0, d_nkblk, 10'd0} << (d_fb == MLD_FMT_BF16)));
  assign dec_pbytes = d_noparam ? 25'd0 : {4'd0, d_nblk, 8'd0} + {5'd0, d_nblk, 7'd0};

endmodule
