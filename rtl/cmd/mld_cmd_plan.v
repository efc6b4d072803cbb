// Job planner

module mld_cmd_plan (
    clk,
    rst_n,
    plan_start,
    plan_tag,
    job_rec0,
    job_rec1,
    plan_abort,
    plan_clear,
    plan_fatal,
    plan_busy,
    plan_done,
    plan_quiet,
    plan_xf_hold,
    plan_tile_hold,
    rcv_fmap,
    cmd_xf_valid,
    dma_xf_ready,
    cmd_xf,
    dma_xf_done_valid,
    dma_xf_done_id,
    dma_xf_done_tag,
    dma_xf_done_dir,
    cmd_tile_valid,
    rcv_tile_ready,
    cmd_tile,
    cmd_a_slices,
    cmd_b_slices,
    cmd_vcfg,
    cmd_ccfg,
    rcv_rel_valid,
    cmd_rel_ready,
    rcv_rel_tag,
    rcv_rel_id,
    sts_fire,
    sts_hold,
    sts_tag,
    sts_done,
    abort_done,
    abort_tag,
    ann_full,
    cmd_st_exp_valid,
    cmd_st_exp_beats,
    cmd_st_exp_id,
    cmd_st_exp_tag,
    cmd_tile_valid_dup,
    cmd_xf_valid_dup,
    cmd_st_exp_valid_dup,
    cmd_issue_tap,
    cmd_issue_state
);

  parameter ROWS = 32;
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;

  // The includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_cmd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PCOLS = DCOLS + 3;
  localparam SPA = MLD_SPA_W;

  input clk;
  input rst_n;
  input plan_start;
  input plan_tag;
  input [MLD_JR_W-1:0] job_rec0;
  input [MLD_JR_W-1:0] job_rec1;
  input [1:0] plan_abort;
  input [1:0] plan_clear;
  input plan_fatal;
  output plan_busy;
  output [1:0] plan_done;
  output [1:0] plan_quiet;
  output [1:0] plan_xf_hold;
  output [1:0] plan_tile_hold;
  input [PCOLS-1:0] rcv_fmap;
  output cmd_xf_valid;
  input dma_xf_ready;
  output [MLD_XF_W-1:0] cmd_xf;
  input dma_xf_done_valid;
  input [5:0] dma_xf_done_id;
  input dma_xf_done_tag;
  input dma_xf_done_dir;
  output cmd_tile_valid;
  input rcv_tile_ready;
  output [MLD_TC_W-1:0] cmd_tile;
  output [4*8-1:0] cmd_a_slices;
  output [8*8-1:0] cmd_b_slices;
  output [2*MLD_VCFG_W-1:0] cmd_vcfg;
  output [2*MLD_CCFG_W-1:0] cmd_ccfg;
  input rcv_rel_valid;
  output cmd_rel_ready;
  input rcv_rel_tag;
  input [MLD_TC_ID_W-1:0] rcv_rel_id;
  input sts_fire;
  input sts_hold;
  input sts_tag;
  input sts_done;
  input abort_done;
  input abort_tag;
  output ann_full;
  output cmd_st_exp_valid;
  output [15:0] cmd_st_exp_beats;
  output [5:0] cmd_st_exp_id;
  output cmd_st_exp_tag;
  output cmd_tile_valid_dup;
  output cmd_xf_valid_dup;
  output cmd_st_exp_valid_dup;
  output [MLD_ISSUE_TAP_W-1:0] cmd_issue_tap;
  output [MLD_ISSUE_STATE_W-1:0] cmd_issue_state;

  wire [MLD_PS_W-1:0] rg_state;
  wire rg_tag;
  wire rg_init;
  wire rg_gemm;
  wire rg_conv;
  wire rg_lane;
  wire rg_pool;
  wire rg_narrow;
  wire rg_wide;
  wire rg_b_resident;
  wire rg_noparam;
  wire rg_dump;
  wire rg_chken;
  wire [1:0] rg_fmta;
  wire [1:0] rg_fmtb;
  wire [1:0] rg_opk;
  wire [1:0] rg_esh_a;
  wire [1:0] rg_esh_b;
  wire [15:0] rg_m;
  wire [15:0] rg_n;
  wire [15:0] rg_k;
  wire [12:0] rg_nkblk;
  wire [12:0] rg_nblk;
  wire [15:0] rg_nslices;
  wire [8:0] rg_mt_rows;
  wire [5:0] rg_width;
  wire [6:0] rg_cg;
  wire [11:0] rg_ih;
  wire [18:0] rg_rowb;
  wire [31:0] rg_plane;
  wire [31:0] rg_rstep;
  wire [11:0] rg_rsh;
  wire [12:0] rg_bspan;
  wire [13:0] rg_iy_first;
  wire [40:0] rg_iy_mem_first;
  wire [39:0] rg_a_mem;
  wire [39:0] rg_b_mem;
  wire [39:0] rg_c_mem;
  wire [39:0] rg_p_mem;
  wire [39:0] rg_d_mem;
  wire [39:0] rg_r_mem;
  wire [SPA-1:0] rg_pbytes;
  wire [SPA-1:0] rg_p_base;
  wire [SPA-1:0] rg_a_start;
  wire [SPA-1:0] rg_b_start;
  wire [2*SPA-1:0] rg_a_base;
  wire [3*SPA-1:0] rg_b_base;
  wire [4*SPA-1:0] rg_s_base;
  wire [SPA-1:0] rg_a_blk_spm;
  wire [39:0] rg_a_blk_mem;
  wire [39:0] rg_b_blk_mem;
  wire [SPA-1:0] rg_b_slice_bytes;
  wire [2*2-1:0] rg_t_osh;
  wire [2*40-1:0] rg_t_cstride;
  wire [2*SPA-1:0] rg_t_doff;
  wire [2*SPA-1:0] rg_t_rofs;
  wire [1:0] rg_t_dump;
  wire [1:0] rg_t_res;
  wire [2*2-1:0] rg_t_smask;
  wire [2*8-1:0] rg_t_nsl;
  wire [1:0] rg_t_win;
  wire [1:0] rg_t_issued;
  wire ld_valid;
  wire [MLD_XF_W-1:0] ld_xf;
  wire ld_a_ok;
  wire ld_b_ok;
  wire ld_b2_ok;
  wire ld_p_ready;
  wire ld_done;
  wire go_tile;
  wire it_active;
  wire it_done;
  wire [15:0] it_aunit;
  wire [15:0] it_gfirst;
  wire it_abuf;
  wire [1:0] it_bfirst;
  wire [1:0] it_bnext;
  wire it_span;
  wire [1:0] it_sidx;
  wire [8:0] it_mrows;
  wire [63:0] it_cols;
  wire [39:0] it_cmem;
  wire [39:0] it_rmem;
  wire [39:0] it_dmem;
  wire [SPA-1:0] it_sbase;
  wire en_ok;
  wire ld_take;
  wire rel_dec_valid;
  wire rel_dec_tag;
  wire rel_dec_abuf;
  wire [2:0] rel_dec_bfirst;
  wire [2:0] rel_dec_bnext;
  wire rel_dec_span;
  wire [1:0] st_any_entry;
  wire [1:0] st_any_wait;

  mld_cmd_plan_region #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB)
  ) u_region (
      .clk(clk),
      .rst_n(rst_n),
      .plan_start(plan_start),
      .plan_tag(plan_tag),
      .job_rec0(job_rec0),
      .job_rec1(job_rec1),
      .plan_abort(plan_abort),
      .plan_fatal(plan_fatal),
      .plan_clear(plan_clear),
      .rcv_fmap(rcv_fmap),
      .streams_done(ld_done && it_done),
      .rg_state(rg_state),
      .rg_tag(rg_tag),
      .rg_init(rg_init),
      .rg_gemm(rg_gemm),
      .rg_conv(rg_conv),
      .rg_lane(rg_lane),
      .rg_pool(rg_pool),
      .rg_narrow(rg_narrow),
      .rg_wide(rg_wide),
      .rg_b_resident(rg_b_resident),
      .rg_noparam(rg_noparam),
      .rg_dump(rg_dump),
      .rg_chken(rg_chken),
      .rg_fmta(rg_fmta),
      .rg_fmtb(rg_fmtb),
      .rg_opk(rg_opk),
      .rg_esh_a(rg_esh_a),
      .rg_esh_b(rg_esh_b),
      .rg_m(rg_m),
      .rg_n(rg_n),
      .rg_k(rg_k),
      .rg_nkblk(rg_nkblk),
      .rg_nblk(rg_nblk),
      .rg_nslices(rg_nslices),
      .rg_mt_rows(rg_mt_rows),
      .rg_width(rg_width),
      .rg_cg(rg_cg),
      .rg_ih(rg_ih),
      .rg_rowb(rg_rowb),
      .rg_plane(rg_plane),
      .rg_rstep(rg_rstep),
      .rg_rsh(rg_rsh),
      .rg_bspan(rg_bspan),
      .rg_iy_first(rg_iy_first),
      .rg_iy_mem_first(rg_iy_mem_first),
      .rg_a_mem(rg_a_mem),
      .rg_b_mem(rg_b_mem),
      .rg_c_mem(rg_c_mem),
      .rg_p_mem(rg_p_mem),
      .rg_d_mem(rg_d_mem),
      .rg_r_mem(rg_r_mem),
      .rg_pbytes(rg_pbytes),
      .rg_p_base(rg_p_base),
      .rg_a_start(rg_a_start),
      .rg_b_start(rg_b_start),
      .rg_a_base(rg_a_base),
      .rg_b_base(rg_b_base),
      .rg_s_base(rg_s_base),
      .rg_a_blk_spm(rg_a_blk_spm),
      .rg_a_blk_mem(rg_a_blk_mem),
      .rg_b_blk_mem(rg_b_blk_mem),
      .rg_b_slice_bytes(rg_b_slice_bytes),
      .rg_t_osh(rg_t_osh),
      .rg_t_cstride(rg_t_cstride),
      .rg_t_doff(rg_t_doff),
      .rg_t_rofs(rg_t_rofs),
      .rg_t_dump(rg_t_dump),
      .rg_t_res(rg_t_res),
      .rg_t_smask(rg_t_smask),
      .rg_t_nsl(rg_t_nsl),
      .rg_t_win(rg_t_win),
      .rg_t_issued(rg_t_issued),
      .cmd_vcfg(cmd_vcfg),
      .cmd_ccfg(cmd_ccfg)
  );

  mld_cmd_plan_load #(
      .ROWS(ROWS)
  ) u_load (
      .clk(clk),
      .rst_n(rst_n),
      .rg_state(rg_state),
      .rg_tag(rg_tag),
      .rg_init(rg_init),
      .rg_gemm(rg_gemm),
      .rg_conv(rg_conv),
      .rg_lane(rg_lane),
      .rg_pool(rg_pool),
      .rg_narrow(rg_narrow),
      .rg_wide(rg_wide),
      .rg_b_resident(rg_b_resident),
      .rg_noparam(rg_noparam),
      .rg_esh_a(rg_esh_a),
      .rg_esh_b(rg_esh_b),
      .rg_m(rg_m),
      .rg_k(rg_k),
      .rg_nkblk(rg_nkblk),
      .rg_nblk(rg_nblk),
      .rg_nslices(rg_nslices),
      .rg_mt_rows(rg_mt_rows),
      .rg_cg(rg_cg),
      .rg_ih(rg_ih),
      .rg_rowb(rg_rowb),
      .rg_plane(rg_plane),
      .rg_rstep(rg_rstep),
      .rg_rsh(rg_rsh),
      .rg_bspan(rg_bspan),
      .rg_iy_first(rg_iy_first),
      .rg_iy_mem_first(rg_iy_mem_first),
      .rg_a_mem(rg_a_mem),
      .rg_b_mem(rg_b_mem),
      .rg_p_mem(rg_p_mem),
      .rg_pbytes(rg_pbytes),
      .rg_p_base(rg_p_base),
      .rg_a_start(rg_a_start),
      .rg_b_start(rg_b_start),
      .rg_a_base(rg_a_base),
      .rg_b_base(rg_b_base),
      .rg_a_blk_spm(rg_a_blk_spm),
      .rg_a_blk_mem(rg_a_blk_mem),
      .rg_b_blk_mem(rg_b_blk_mem),
      .rg_b_slice_bytes(rg_b_slice_bytes),
      .rg_t_smask(rg_t_smask),
      .rg_t_nsl(rg_t_nsl),
      .rg_t_win(rg_t_win),
      .plan_abort(plan_abort),
      .plan_fatal(plan_fatal),
      .plan_clear(plan_clear),
      .it_done(it_done),
      .it_aunit(it_aunit),
      .it_gfirst(it_gfirst),
      .it_abuf(it_abuf),
      .it_bfirst(it_bfirst),
      .it_bnext(it_bnext),
      .it_span(it_span),
      .go_tile(go_tile),
      .rel_dec_valid(rel_dec_valid),
      .rel_dec_tag(rel_dec_tag),
      .rel_dec_abuf(rel_dec_abuf),
      .rel_dec_bfirst(rel_dec_bfirst),
      .rel_dec_bnext(rel_dec_bnext),
      .rel_dec_span(rel_dec_span),
      .ld_valid(ld_valid),
      .ld_xf(ld_xf),
      .ld_take(ld_take),
      .dma_xf_done_valid(dma_xf_done_valid),
      .dma_xf_done_id(dma_xf_done_id),
      .dma_xf_done_tag(dma_xf_done_tag),
      .dma_xf_done_dir(dma_xf_done_dir),
      .ld_a_ok(ld_a_ok),
      .ld_b_ok(ld_b_ok),
      .ld_b2_ok(ld_b2_ok),
      .ld_p_ready(ld_p_ready),
      .ld_done(ld_done),
      .cmd_a_slices(cmd_a_slices),
      .cmd_b_slices(cmd_b_slices)
  );

  mld_cmd_plan_issue u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .rg_state(rg_state),
      .rg_tag(rg_tag),
      .rg_init(rg_init),
      .rg_lane(rg_lane),
      .rg_opk(rg_opk),
      .rg_dump(rg_dump),
      .rg_chken(rg_chken),
      .rg_fmta(rg_fmta),
      .rg_fmtb(rg_fmtb),
      .rg_wide(rg_wide),
      .rg_b_resident(rg_b_resident),
      .rg_m(rg_m),
      .rg_n(rg_n),
      .rg_k(rg_k),
      .rg_nblk(rg_nblk),
      .rg_mt_rows(rg_mt_rows),
      .rg_width(rg_width),
      .rg_iy_first(rg_iy_first),
      .rg_rsh(rg_rsh),
      .rg_a_base(rg_a_base),
      .rg_b_base(rg_b_base),
      .rg_s_base(rg_s_base),
      .rg_a_blk_spm(rg_a_blk_spm),
      .rg_c_mem(rg_c_mem),
      .rg_d_mem(rg_d_mem),
      .rg_r_mem(rg_r_mem),
      .rg_t_osh(rg_t_osh),
      .rg_t_cstride(rg_t_cstride),
      .rg_t_smask(rg_t_smask),
      .plan_abort(plan_abort),
      .plan_fatal(plan_fatal),
      .ld_a_ok(ld_a_ok),
      .ld_b_ok(ld_b_ok),
      .ld_b2_ok(ld_b2_ok),
      .ld_p_ready(ld_p_ready),
      .en_ok(en_ok),
      .cmd_tile_valid(cmd_tile_valid),
      .rcv_tile_ready(rcv_tile_ready),
      .cmd_tile(cmd_tile),
      .go_tile(go_tile),
      .it_active(it_active),
      .it_done(it_done),
      .it_aunit(it_aunit),
      .it_gfirst(it_gfirst),
      .it_abuf(it_abuf),
      .it_bfirst(it_bfirst),
      .it_bnext(it_bnext),
      .it_span(it_span),
      .it_sidx(it_sidx),
      .it_mrows(it_mrows),
      .it_cols(it_cols),
      .it_cmem(it_cmem),
      .it_rmem(it_rmem),
      .it_dmem(it_dmem),
      .it_sbase(it_sbase),
      .cmd_tile_valid_dup(cmd_tile_valid_dup),
      .issue_tap(cmd_issue_tap),
      .issue_state(cmd_issue_state)
  );

  mld_cmd_plan_store u_store (
      .clk(clk),
      .rst_n(rst_n),
      .rg_tag(rg_tag),
      .rg_t_osh(rg_t_osh),
      .rg_t_cstride(rg_t_cstride),
      .rg_t_doff(rg_t_doff),
      .rg_t_rofs(rg_t_rofs),
      .rg_t_dump(rg_t_dump),
      .rg_t_res(rg_t_res),
      .rg_t_smask(rg_t_smask),
      .plan_abort(plan_abort),
      .plan_fatal(plan_fatal),
      .plan_clear(plan_clear),
      .go_tile(go_tile),
      .it_active(it_active),
      .it_abuf(it_abuf),
      .it_bfirst(it_bfirst),
      .it_bnext(it_bnext),
      .it_span(it_span),
      .it_sidx(it_sidx),
      .it_mrows(it_mrows),
      .it_cols(it_cols),
      .it_cmem(it_cmem),
      .it_rmem(it_rmem),
      .it_dmem(it_dmem),
      .it_sbase(it_sbase),
      .en_ok(en_ok),
      .ld_valid(ld_valid),
      .ld_xf(ld_xf),
      .ld_take(ld_take),
      .cmd_xf_valid(cmd_xf_valid),
      .dma_xf_ready(dma_xf_ready),
      .cmd_xf(cmd_xf),
      .dma_xf_done_valid(dma_xf_done_valid),
      .dma_xf_done_id(dma_xf_done_id),
      .dma_xf_done_tag(dma_xf_done_tag),
      .dma_xf_done_dir(dma_xf_done_dir),
      .rcv_rel_valid(rcv_rel_valid),
      .cmd_rel_ready(cmd_rel_ready),
      .rcv_rel_tag(rcv_rel_tag),
      .rcv_rel_id(rcv_rel_id),
      .rel_dec_valid(rel_dec_valid),
      .rel_dec_tag(rel_dec_tag),
      .rel_dec_abuf(rel_dec_abuf),
      .rel_dec_bfirst(rel_dec_bfirst),
      .rel_dec_bnext(rel_dec_bnext),
      .rel_dec_span(rel_dec_span),
      .sts_fire(sts_fire),
      .sts_hold(sts_hold),
      .sts_tag(sts_tag),
      .sts_done(sts_done),
      .abort_done(abort_done),
      .abort_tag(abort_tag),
      .ann_full(ann_full),
      .cmd_st_exp_valid(cmd_st_exp_valid),
      .cmd_st_exp_beats(cmd_st_exp_beats),
      .cmd_st_exp_id(cmd_st_exp_id),
      .cmd_st_exp_tag(cmd_st_exp_tag),
      .st_any_entry(st_any_entry),
      .st_any_wait(st_any_wait),
      .cmd_xf_valid_dup(cmd_xf_valid_dup),
      .cmd_st_exp_valid_dup(cmd_st_exp_valid_dup)
  );

  // Report done and quiet per tag
  assign plan_done = rg_t_issued & ~st_any_entry;
  assign plan_quiet = ~st_any_wait;
  assign plan_xf_hold = {cmd_xf_valid && cmd_xf[MLD_XF_TAG], cmd_xf_valid && !cmd_xf[MLD_XF_TAG]};
  assign plan_tile_hold = {cmd_tile_valid && cmd_tile[MLD_TC_TAG], cmd_tile_valid && !cmd_tile[MLD_TC_TAG]};
  assign plan_busy = rg_state != MLD_PS_IDLE;

endmodule
