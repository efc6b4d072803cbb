// Post-processor issue decode

module mld_vpu_issue (
    rcv_iss_valid,
    feed_iss_ready,
    rcv_iss_tile,
    cmd_vcfg,
    cmd_ccfg,
    iss_fire,
    iss_intm,
    iss_relu,
    iss_clip,
    iss_pool,
    iss_avg,
    iss_dw,
    iss_wcheck,
    iss_res,
    iss_streamed,
    iss_need,
    iss_two,
    iss_place,
    iss_ncols,
    iss_mrows,
    iss_sbase,
    iss_rbase,
    iss_gbase,
    iss_res_base,
    iss_bbase,
    iss_fmtb,
    iss_taps,
    iss_ofmt,
    iss_size,
    iss_zp,
    iss_clo,
    iss_chi,
    iss_dump,
    iss_kappa,
    iss_nterm
);
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_vpu_defs.vh"
  `include "mld_chk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPAW = $clog2(SPM_KIB * 1024);

  input rcv_iss_valid;
  input feed_iss_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the fields that shape the output are read
  input [MLD_TC_W-1:0] rcv_iss_tile;
  input [2*MLD_VCFG_W-1:0] cmd_vcfg;
  input [2*MLD_CCFG_W-1:0] cmd_ccfg;
  /* verilator lint_on UNUSEDSIGNAL */
  output iss_fire;
  output iss_intm;
  output iss_relu;
  output iss_clip;
  output iss_pool;
  output iss_avg;
  output iss_dw;
  output iss_wcheck;
  output iss_res;
  output iss_streamed;
  output iss_need;
  output iss_two;
  output [4:0] iss_place;
  output [MLD_TC_NCOLS_W-1:0] iss_ncols;
  output [8:0] iss_mrows;
  output [SPAW-1:0] iss_sbase;
  output [SPAW-1:0] iss_rbase;
  output [SPAW-1:0] iss_gbase;
  output [SPAW-1:0] iss_res_base;
  output [SPAW-1:0] iss_bbase;
  output [MLD_FMT_W-1:0] iss_fmtb;
  output [MLD_WTAP_W-1:0] iss_taps;
  output [2:0] iss_ofmt;
  output [1:0] iss_size;
  output [7:0] iss_zp;
  output [7:0] iss_clo;
  output [7:0] iss_chi;
  output [15:0] iss_dump;
  output [MLD_CHK_KAPPA_W-1:0] iss_kappa;
  output [MLD_CHK_NTERM_W-1:0] iss_nterm;

  assign iss_fire = rcv_iss_valid && feed_iss_ready;

  // Pick the job's configuration by tag
  wire tag = rcv_iss_tile[MLD_TC_TAG];
  wire [MLD_VCFG_W-1:0] vcfg = tag ? cmd_vcfg[MLD_VCFG_W+:MLD_VCFG_W] : cmd_vcfg[0+:MLD_VCFG_W];
  wire [MLD_CCFG_W-1:0] ccfg = tag ? cmd_ccfg[MLD_CCFG_W+:MLD_CCFG_W] : cmd_ccfg[0+:MLD_CCFG_W];

  // Decode the operation and the output format
  wire [1:0] opk = rcv_iss_tile[MLD_TC_OPK_LSB+:MLD_TC_OPK_W];
  assign iss_ofmt = vcfg[MLD_VC_OFMT_LSB+:MLD_VC_OFMT_W];
  assign iss_intm = (rcv_iss_tile[MLD_TC_FMTA_LSB+:MLD_FMT_W] == MLD_FMT_INT8);
  assign iss_pool = (opk == MLD_OPK_POOL);
  assign iss_dw = (opk == MLD_OPK_DW);
  assign iss_need = !iss_pool && (iss_intm ? (iss_ofmt == MLD_OFMT_INT8) :
      ((iss_ofmt == MLD_OFMT_E4M3) || (iss_ofmt == MLD_OFMT_E5M2) || (iss_ofmt == MLD_OFMT_BF16)));
  assign iss_res = vcfg[MLD_VC_RES] && !iss_pool;
  assign iss_size = (iss_ofmt == MLD_OFMT_INT32) || (iss_ofmt == MLD_OFMT_FP32) ? 2'd2 :
      ((iss_ofmt == MLD_OFMT_BF16) ? 2'd1 : 2'd0);
  assign iss_relu = vcfg[MLD_VC_RELU];
  assign iss_clip = vcfg[MLD_VC_CLIP];
  assign iss_zp = vcfg[MLD_VC_ZP_LSB+:8];
  assign iss_clo = vcfg[MLD_VC_CLO_LSB+:8];
  assign iss_chi = vcfg[MLD_VC_CHI_LSB+:8];
  assign iss_avg = ccfg[MLD_CC_AVG];
  assign iss_wcheck = iss_dw && rcv_iss_tile[MLD_TC_CHKEN];
  assign iss_streamed = !(iss_pool || iss_dw);
  assign iss_dump = mld_vpu_dump_lines(rcv_iss_tile);

  // Place the columns
  wire [10:0] group = rcv_iss_tile[MLD_TC_N0_LSB+5+:11];
  assign iss_place = rcv_iss_tile[MLD_TC_N0_LSB+:5];
  assign iss_ncols = rcv_iss_tile[MLD_TC_NCOLS_LSB+:MLD_TC_NCOLS_W];
  assign iss_mrows = rcv_iss_tile[MLD_TC_MROWS_LSB+:MLD_TC_MROWS_W];
  assign iss_two = mld_vpu_two_blocks(iss_place, iss_ncols);

  // Form the scratchpad bases, the parameter group taking 384 bytes
  wire [SPAW-1:0] pbase = vcfg[MLD_VC_PBASE_LSB+:SPAW];
  assign iss_sbase = rcv_iss_tile[MLD_TC_SBASE_LSB+:SPAW];
  assign iss_rbase = iss_sbase + vcfg[MLD_VC_DBASE_LSB+:SPAW];
  assign iss_res_base = iss_sbase + vcfg[MLD_VC_ROFS_LSB+:SPAW];
  assign iss_gbase = pbase + ({{(SPAW - 11) {1'b0}}, group} << 8) + ({{(SPAW - 11) {1'b0}}, group} << 7);
  assign iss_bbase = rcv_iss_tile[MLD_TC_BBASE_LSB+:SPAW];
  assign iss_fmtb = rcv_iss_tile[MLD_TC_FMTB_LSB+:MLD_FMT_W];

  // Count the window taps
  wire [MLD_CC_F_W-1:0] kh = ccfg[MLD_CC_KH_LSB+:MLD_CC_F_W];
  wire [MLD_CC_F_W-1:0] kw = ccfg[MLD_CC_KW_LSB+:MLD_CC_F_W];
  wire [MLD_CC_OW_W-1:0] ow = ccfg[MLD_CC_OW_LSB+:MLD_CC_OW_W];
  assign iss_taps = {1'b0, kh} * {1'b0, kw};

  // Form the identity thresholds, 2T + 2 ceil(OW/4) + 10 and T (2 OW + 2) + OW + 8
  assign iss_kappa = {{(MLD_CHK_KAPPA_W - MLD_WTAP_W - 1) {1'b0}}, iss_taps, 1'b0} +
      {{(MLD_CHK_KAPPA_W - MLD_CC_OW_W + 1) {1'b0}}, ow[MLD_CC_OW_W-1:2], 1'b0} +
      ((ow[1:0] != 2'd0) ? 17'd12 : 17'd10);
  assign iss_nterm = {{(MLD_CHK_NTERM_W - MLD_WTAP_W) {1'b0}}, iss_taps} *
      {{(MLD_CHK_NTERM_W - MLD_CC_OW_W - 1) {1'b0}}, ow, 1'b0} +
      {{(MLD_CHK_NTERM_W - MLD_WTAP_W - 1) {1'b0}}, iss_taps, 1'b0} +
      {{(MLD_CHK_NTERM_W - MLD_CC_OW_W) {1'b0}}, ow} + 21'd8;

endmodule
