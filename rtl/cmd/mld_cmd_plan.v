// GEMM planner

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
    rcv_rel_valid,
    cmd_rel_ready,
    rcv_rel_tag,
    rcv_rel_id,
    sts_fire,
    sts_tag,
    sts_done,
    abort_done,
    abort_tag,
    ann_full,
    cmd_st_exp_valid,
    cmd_st_exp_beats,
    cmd_st_exp_id,
    cmd_st_exp_tag,
    cmd_plan_state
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
  localparam HALF_BYTES = SPM_KIB * 512;
  localparam SPA = MLD_SPA_W;
  localparam RSH = $clog2(ROWS);
  localparam SPB_INT = 32 / ROWS;
  localparam [7:0] SPB = SPB_INT[7:0];
  localparam SLICE_INT = ROWS * 32;
  localparam NARROW_INT = DCOLS - 1;
  localparam [SPA-1:0] SLICE_BYTES = SLICE_INT[SPA-1:0];
  localparam [SPA-1:0] HALF_SPA = HALF_BYTES[SPA-1:0];
  localparam [5:0] WIDTH_FULL = DCOLS[5:0];
  localparam [5:0] WIDTH_NARROW = NARROW_INT[5:0];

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
  output reg cmd_xf_valid;
  input dma_xf_ready;
  output reg [MLD_XF_W-1:0] cmd_xf;
  input dma_xf_done_valid;
  input [5:0] dma_xf_done_id;
  input dma_xf_done_tag;
  input dma_xf_done_dir;
  output reg cmd_tile_valid;
  input rcv_tile_ready;
  output reg [MLD_TC_W-1:0] cmd_tile;
  output [4*8-1:0] cmd_a_slices;
  output [8*8-1:0] cmd_b_slices;
  output [2*MLD_VCFG_W-1:0] cmd_vcfg;
  input rcv_rel_valid;
  output cmd_rel_ready;
  input rcv_rel_tag;
  // Only the staging index bits of a released tile number are needed
  /* verilator lint_off UNUSEDSIGNAL */
  input [MLD_TC_ID_W-1:0] rcv_rel_id;
  /* verilator lint_on UNUSEDSIGNAL */
  input sts_fire;
  input sts_tag;
  input sts_done;
  input abort_done;
  input abort_tag;
  output ann_full;
  output reg cmd_st_exp_valid;
  output reg [15:0] cmd_st_exp_beats;
  output reg [5:0] cmd_st_exp_id;
  output reg cmd_st_exp_tag;
  output [7:0] cmd_plan_state;

  integer t0;
  integer t1;
  integer t2;
  integer b0;
  integer b1;
  integer e0;
  integer e1;
  integer e2;

  // Job being planned
  reg [MLD_PS_W-1:0] ps;
  reg tag;
  reg [3:0] mtlog;
  reg wide;
  reg narrow;
  reg dump;
  reg [1:0] esh_a;
  reg [1:0] esh_b;
  reg [15:0] m;
  reg [15:0] n;
  reg [15:0] k;
  reg [12:0] nkblk;
  reg [12:0] nblk;
  reg [15:0] nslices;
  reg [15:0] mtiles;
  reg [5:0] width;
  reg [39:0] a_mem_base;
  reg [39:0] b_mem_base;
  reg [39:0] c_mem_base;
  reg [39:0] p_mem;
  reg [39:0] d_mem_base;
  reg [SPA-1:0] pbytes;
  reg raw;
  reg [SPA-1:0] a_size;
  reg [SPA-1:0] b_size;
  reg [SPA-1:0] s_size;
  reg [SPA-1:0] p_base;
  reg [SPA-1:0] b_base[0:2];
  reg [SPA-1:0] a_base[0:1];
  reg [SPA-1:0] s_base[0:3];
  reg [SPA-1:0] a_blk_spm;
  reg [39:0] a_blk_mem;
  reg [39:0] b_blk_mem;
  reg [SPA-1:0] b_slice_bytes;
  reg [2:0] load_phase;
  reg load_rr;

  // Load streams
  reg [15:0] la_mt;
  reg [12:0] la_kb;
  reg [39:0] la_mem;
  reg [39:0] la_mt_mem;
  reg [SPA-1:0] la_spm;
  reg la_done;
  reg [15:0] lb_mt;
  reg [12:0] lb_blk;
  reg [15:0] lb_slice;
  reg [15:0] lb_gseq;
  reg [1:0] lb_buf;
  reg [39:0] lb_mem;
  reg [39:0] lb_blk_mem;
  reg [SPA-1:0] lb_spm;
  reg lb_done;
  reg lp_done;

  // Tile issuer
  reg [15:0] it_mt;
  reg [15:0] it_m0;
  reg [15:0] it_n0;
  reg [15:0] it_gfirst;
  reg [15:0] it_gbase;
  reg [1:0] it_bfirst;
  reg [39:0] it_cblk;
  reg [39:0] it_dmem;
  reg [15:0] it_id;
  reg it_done;

  // Write announcements
  reg [15:0] xf_beats;
  reg [3:0] ann_open;
  reg sts_wait_ann;
  reg sts_wait_tag;
  wire st_fire = cmd_xf_valid && dma_xf_ready && cmd_xf[MLD_XF_DIR];
  wire st_closed = dma_xf_done_valid && dma_xf_done_dir;

  // Per-tag constants for stores and the post-processor
  reg [1:0] t_osh[0:1];
  reg [39:0] t_cstride[0:1];
  reg [SPA-1:0] t_doff[0:1];
  reg t_dump[0:1];
  reg [1:0] t_smask[0:1];
  reg [MLD_VCFG_W-1:0] t_vcfg[0:1];
  reg t_issued[0:1];
  reg t_pready[0:1];
  reg [7:0] t_nsl[0:1];

  // Load buffers per tag, A 0 and 1 at index 0 and 1, B 0 to 2 at index 2 to 4
  reg [7:0] bf_cnt[0:1][0:4];
  reg [1:0] bf_iseq[0:1][0:4];
  reg [1:0] bf_dseq[0:1][0:4];
  reg [2:0] bf_out[0:1][0:4];
  reg [3:0] bf_mask[0:1][0:4];
  reg [7:0] bf_refs[0:1][0:4];
  reg [15:0] bf_occ[0:1][0:4];
  reg bf_alloc[0:1][0:4];
  reg bf_span[0:1][0:4];

  // Staging entries per tag
  reg [1:0] en_state[0:1][0:3];
  reg [2:0] en_pend[0:1][0:3];
  reg [2:0] en_out[0:1][0:3];
  reg en_abuf[0:1][0:3];
  reg [2:0] en_bfirst[0:1][0:3];
  reg [2:0] en_bnext[0:1][0:3];
  reg en_span[0:1][0:3];
  reg [8:0] en_mrows[0:1][0:3];
  reg [63:0] en_cols[0:1][0:3];
  reg [39:0] en_cmem[0:1][0:3];
  reg [39:0] en_dmem[0:1][0:3];
  reg [SPA-1:0] en_sbase[0:1][0:3];


  wire [MLD_JR_W-1:0] srec = plan_tag ? job_rec1 : job_rec0;
  wire [11:0] n_blocks = {1'b0, n[15:5]} + {11'd0, n[4:0] != 5'd0};
  wire [11:0] k_blocks = {1'b0, k[15:5]} + {11'd0, k[4:0] != 5'd0};
  wire [15:0] m_mask = (16'd1 << mtlog) - 16'd1;

  // Count committed columns
  reg [7:0] fmap_count;
  always @(*) begin
    fmap_count = 8'd0;
    for (b0 = 0; b0 < PCOLS; b0 = b0 + 1) fmap_count = fmap_count + {7'd0, rcv_fmap[b0]};
  end

  // Test whether a buffer can take a new occupant
  function buf_free_a;
    input [2:0] bi;
    begin
      buf_free_a = !bf_alloc[tag][bi] ||
          ((it_done || it_mt > bf_occ[tag][bi]) && bf_refs[tag][bi] == 8'd0 && bf_out[tag][bi] == 3'd0);
    end
  endfunction

  function buf_free_b;
    input [2:0] bi;
    begin
      buf_free_b = !bf_alloc[tag][bi+2] ||
          ((it_done || it_gfirst > bf_occ[tag][bi+2]) && bf_refs[tag][bi+2] == 8'd0 &&
           bf_out[tag][bi+2] == 3'd0);
    end
  endfunction

  // Publish slice counts. A buffer whose stripe runs into the next block reports the smaller count.
  // An aborted job reports full buffers, so that its issued tiles can drain through the datapath.
  genvar gt, gb;
  generate
    for (gt = 0; gt < 2; gt = gt + 1) begin : g_pub
      for (gb = 0; gb < 2; gb = gb + 1) begin : g_pub_a
        assign cmd_a_slices[(gt*2+gb)*8+:8] = plan_abort[gt] ? 8'hFF : bf_cnt[gt][gb];
      end
      for (gb = 0; gb < 4; gb = gb + 1) begin : g_pub_b
        if (gb < 3) begin : g_used
          wire [7:0] own = bf_cnt[gt][gb+2];
          localparam [2:0] NEXT3 = (gb == 2) ? 3'd2 : gb + 3;
          localparam [2:0] NEXT2 = (gb == 1) ? 3'd2 : gb + 3;
          wire [2:0] next_index = t_smask[gt] == 2'd3 ? NEXT3 : NEXT2;
          wire [7:0] nxt = bf_cnt[gt][next_index];
          assign cmd_b_slices[(gt*4+gb)*8+:8] = plan_abort[gt] ? 8'hFF : ((bf_span[gt][gb+2] && nxt < own) ? nxt : own);
        end else begin : g_unused
          assign cmd_b_slices[(gt*4+gb)*8+:8] = 8'd0;
        end
      end
      assign cmd_vcfg[gt*MLD_VCFG_W+:MLD_VCFG_W] = t_vcfg[gt];
    end
  endgenerate

  // Choose the next load
  wire [1:0] nbufs_b = wide ? 2'd3 : 2'd2;
  wire la_buf = la_mt[0];
  wire [2:0] la_bi = {2'd0, la_buf};
  wire la_new = la_kb == 13'd0;
  wire la_ok = ps == MLD_PS_RUN && !la_done && bf_out[tag][la_bi] < 3'd4 && (la_new ? buf_free_a(
      la_bi
  ) : 1'b1);
  wire lb_new = lb_slice == 16'd0;
  wire lb_ok = ps == MLD_PS_RUN && !lb_done && bf_out[tag][lb_buf+2] < 3'd4 && (lb_new ? buf_free_b(
      {1'b0, lb_buf}
  ) : 1'b1);
  wire lp_ok = ps == MLD_PS_RUN && !lp_done;
  wire [15:0] la_mrows_full = 16'd1 << mtlog;
  wire [15:0] la_left = m - (la_mt << mtlog);
  wire [15:0] la_mrows = la_left < la_mrows_full ? la_left : la_mrows_full;
  wire [15:0] lb_rows_left = k - (lb_slice << RSH);
  wire [15:0] lb_rows = lb_rows_left < ROWS[15:0] ? lb_rows_left : ROWS[15:0];

  reg pick_a;
  reg pick_b;
  reg pick_p;
  always @(*) begin
    pick_a = 1'b0;
    pick_b = 1'b0;
    pick_p = 1'b0;
    case (load_phase)
      3'd0: pick_b = lb_ok;
      3'd1: pick_a = la_ok;
      3'd2: pick_p = lp_ok;
      default: ;
    endcase

    // Alternate A and B once the first loads are out; raw output has no parameter load
    if (load_phase == 3'd3 || (load_phase == 3'd2 && lp_done)) begin
      if (la_ok && lb_ok) begin
        pick_a = load_rr;
        pick_b = !load_rr;
      end else begin
        pick_a = la_ok;
        pick_b = lb_ok;
      end
    end
  end

  // Choose the next store, lowest entry first
  reg st_hit;
  reg st_tag;
  reg [1:0] st_idx;
  reg [1:0] st_part;
  always @(*) begin
    st_hit  = 1'b0;
    st_tag  = 1'b0;
    st_idx  = 2'd0;
    st_part = 2'd0;
    for (t0 = 1; t0 >= 0; t0 = t0 - 1)
    for (e0 = 3; e0 >= 0; e0 = e0 - 1)
    if (en_state[t0][e0] == MLD_EN_STORE && en_pend[t0][e0] != 3'd0 && !plan_abort[t0] && !plan_fatal) begin
      st_hit = 1'b1;
      st_tag = t0[0];
      st_idx = e0[1:0];
      st_part = en_pend[t0][e0][0] ? MLD_XP_IMG0 : (en_pend[t0][e0][1] ? MLD_XP_IMG1 : MLD_XP_DUMP);
    end
  end

  wire [ 1:0] s_osh = t_osh[st_tag];
  wire [15:0] s_run = 16'd32 << s_osh;
  wire [ 8:0] s_mrows = en_mrows[st_tag][st_idx];
  wire [63:0] s_cols = en_cols[st_tag][st_idx];

  // Expand a column mask into byte strobes
  function [127:0] col_strb;
    input [31:0] cols;
    input [1:0] sh;
    integer c;
    begin
      col_strb = 128'd0;
      for (c = 0; c < 128; c = c + 1) col_strb[c] = cols[(c>>sh)%32] && (c >> sh) < 32;
    end
  endfunction

  reg [MLD_XF_W-1:0] st_xf;
  reg [15:0] st_beats;
  always @(*) begin
    st_xf = {MLD_XF_W{1'b0}};
    st_xf[MLD_XF_TAG] = st_tag;
    st_xf[MLD_XF_DIR] = 1'b1;
    st_xf[MLD_XF_ID_LSB+:6] = {MLD_XK_STORE, st_idx, st_part};
    st_xf[MLD_XF_CNT1_LSB+:16] = 16'd1;
    st_xf[MLD_XF_CNT2_LSB+:16] = 16'd1;
    if (st_part == MLD_XP_DUMP) begin
      st_xf[MLD_XF_RUN_LSB+:16] = 16'd64;
      st_xf[MLD_XF_CNT0_LSB+:16] = MLD_DUMP_BYTES[21:6];
      st_xf[MLD_XF_MBASE_LSB+:40] = en_dmem[st_tag][st_idx];
      st_xf[MLD_XF_MSTR0_LSB+:32] = 32'd64;
      st_xf[MLD_XF_SBASE_LSB+:SPA] = en_sbase[st_tag][st_idx] + t_doff[st_tag];
      st_xf[MLD_XF_SSTR0_LSB+:SPA] = 20'd64;
      st_xf[MLD_XF_STRB_LSB+:128] = {128{1'b1}};
      st_beats = MLD_DUMP_BYTES[20:5];
    end else begin
      st_xf[MLD_XF_RUN_LSB+:16] = s_run;
      st_xf[MLD_XF_CNT0_LSB+:16] = {7'd0, s_mrows};
      st_xf[MLD_XF_MBASE_LSB+:40] = en_cmem[st_tag][st_idx] +
          (st_part == MLD_XP_IMG1 ? t_cstride[st_tag] : 40'd0);
      st_xf[MLD_XF_MSTR0_LSB+:32] = {16'd0, s_run};
      st_xf[MLD_XF_SBASE_LSB+:SPA] = en_sbase[st_tag][st_idx] +
          (st_part == MLD_XP_IMG1 ? ({11'd0, s_mrows} << (5 + s_osh)) : 20'd0);
      st_xf[MLD_XF_SSTR0_LSB+:SPA] = {4'd0, s_run};
      st_xf[MLD_XF_STRB_LSB+:128] =
          col_strb(st_part == MLD_XP_IMG1 ? s_cols[63:32] : s_cols[31:0], s_osh);
      st_beats = {7'd0, s_mrows} << s_osh;
    end
  end

  // Build the load transfer
  reg [MLD_XF_W-1:0] ld_xf;
  always @(*) begin
    ld_xf = {MLD_XF_W{1'b0}};
    ld_xf[MLD_XF_TAG] = tag;
    ld_xf[MLD_XF_DIR] = 1'b0;
    ld_xf[MLD_XF_CNT0_LSB+:16] = 16'd1;
    ld_xf[MLD_XF_CNT1_LSB+:16] = 16'd1;
    ld_xf[MLD_XF_CNT2_LSB+:16] = 16'd1;
    if (pick_a) begin
      ld_xf[MLD_XF_ID_LSB+:6] = {MLD_XK_A, 1'b0, la_buf, bf_iseq[tag][la_bi]};
      ld_xf[MLD_XF_RUN_LSB+:16] = la_mrows << (5 + esh_a);
      ld_xf[MLD_XF_MBASE_LSB+:40] = la_mem;
      ld_xf[MLD_XF_SBASE_LSB+:SPA] = la_spm;
    end else if (pick_b) begin
      ld_xf[MLD_XF_ID_LSB+:6] = {MLD_XK_B, lb_buf, bf_iseq[tag][lb_buf+2]};
      ld_xf[MLD_XF_RUN_LSB+:16] = lb_rows << (5 + esh_b);
      ld_xf[MLD_XF_MBASE_LSB+:40] = lb_mem;
      ld_xf[MLD_XF_SBASE_LSB+:SPA] = lb_spm;
    end else begin
      ld_xf[MLD_XF_ID_LSB+:6] = {MLD_XK_PARAM, 4'd0};
      ld_xf[MLD_XF_RUN_LSB+:16] = pbytes[15:0];
      ld_xf[MLD_XF_MBASE_LSB+:40] = p_mem;
      ld_xf[MLD_XF_SBASE_LSB+:SPA] = p_base;
    end
  end

  wire xf_free = !cmd_xf_valid || dma_xf_ready;
  wire go_store = xf_free && st_hit && ann_open < 4'd7;
  wire go_load = xf_free && !st_hit && (pick_a || pick_b || pick_p) && !plan_abort[tag] && !plan_fatal;

  // Build the next tile
  wire [15:0] it_left = n - it_n0;
  wire [5:0] it_ncols = it_left < {10'd0, width} ? it_left[5:0] : width;
  wire it_span = {2'd0, it_n0[4:0]} + {1'b0, it_ncols} > 7'd32;
  wire [15:0] it_mleft = m - it_m0;
  wire [15:0] it_mfull = 16'd1 << mtlog;
  wire [8:0] it_mrows = it_mleft < it_mfull ? it_mleft[8:0] : it_mfull[8:0];
  wire it_abuf = it_mt[0];
  wire [2:0] it_ai = {2'd0, it_abuf};
  wire [1:0] it_bnext = (it_bfirst + 2'd1 == nbufs_b) ? 2'd0 : it_bfirst + 2'd1;
  wire [1:0] it_bafter = (it_bnext + 2'd1 == nbufs_b) ? 2'd0 : it_bnext + 2'd1;
  wire [1:0] it_sidx = it_id[1:0] & t_smask[tag];
  wire it_a_ok = bf_alloc[tag][it_ai] && bf_occ[tag][it_ai] == it_mt && bf_cnt[tag][it_ai] != 8'd0;
  wire it_b_ok = bf_alloc[tag][it_bfirst+2] && bf_occ[tag][it_bfirst+2] == it_gfirst &&
                 bf_cnt[tag][it_bfirst+2] != 8'd0;
  wire it_b2_ok = !it_span || (bf_alloc[tag][it_bnext+2] && bf_occ[tag][it_bnext+2] == it_gfirst + 16'd1 &&
                               bf_cnt[tag][it_bnext+2] != 8'd0);
  wire it_s_ok = en_state[tag][it_sidx] == MLD_EN_FREE;
  wire it_last_stripe = it_n0 + {10'd0, width} >= n;
  wire it_last = it_last_stripe && it_mt + 16'd1 == mtiles;
  wire tile_free = !cmd_tile_valid || rcv_tile_ready;
  wire go_tile = tile_free && ps == MLD_PS_RUN && !it_done && it_a_ok && it_b_ok && it_b2_ok && it_s_ok &&
                 t_pready[tag] && !plan_abort[tag] && !plan_fatal;
  wire [15:0] it_n0_next = it_n0 + {10'd0, width};
  wire [63:0] it_cols = ((64'd1 << it_ncols) - 64'd1) << it_n0[4:0];

  reg [MLD_TC_W-1:0] tile_rec;
  always @(*) begin
    tile_rec = {MLD_TC_W{1'b0}};
    tile_rec[MLD_TC_TAG] = tag;
    tile_rec[MLD_TC_ID_LSB+:MLD_TC_ID_W] = it_id;
    tile_rec[MLD_TC_FMTA_LSB+:2] = (tag ? job_rec1[MLD_JR_FMTA_LSB+:2] : job_rec0[MLD_JR_FMTA_LSB+:2]);
    tile_rec[MLD_TC_FMTB_LSB+:2] = (tag ? job_rec1[MLD_JR_FMTB_LSB+:2] : job_rec0[MLD_JR_FMTB_LSB+:2]);
    tile_rec[MLD_TC_CHKEN] = !(tag ? job_rec1[MLD_JR_FLAGS_LSB+MLD_JF_NOCHK] :
                                     job_rec0[MLD_JR_FLAGS_LSB+MLD_JF_NOCHK]);
    tile_rec[MLD_TC_DUMP] = dump;
    tile_rec[MLD_TC_LASTT] = it_last;
    tile_rec[MLD_TC_MROWS_LSB+:MLD_TC_MROWS_W] = it_mrows;
    tile_rec[MLD_TC_KLEN_LSB+:MLD_TC_KLEN_W] = k[12:0];
    tile_rec[MLD_TC_NCOLS_LSB+:MLD_TC_NCOLS_W] = it_ncols;
    tile_rec[MLD_TC_ABASE_LSB+:SPA] = a_base[it_abuf];
    tile_rec[MLD_TC_ASTR_LSB+:SPA] = a_blk_spm;
    tile_rec[MLD_TC_BBASE_LSB+:SPA] = b_base[it_bfirst];
    tile_rec[MLD_TC_BBASE2_LSB+:SPA] = b_base[it_bnext];
    tile_rec[MLD_TC_BOFF_LSB+:MLD_TC_BOFF_W] = it_n0[4:0];
    tile_rec[MLD_TC_SBASE_LSB+:SPA] = s_base[it_sidx];
    tile_rec[MLD_TC_ABUF] = it_abuf;
    tile_rec[MLD_TC_BBUF_LSB+:MLD_TC_BBUF_W] = it_bfirst;
    tile_rec[MLD_TC_N0_LSB+:MLD_TC_N0_W] = it_n0;
    tile_rec[MLD_TC_M0_LSB+:MLD_TC_M0_W] = it_m0;
  end

  // Always take releases
  assign cmd_rel_ready = 1'b1;
  wire [1:0] rel_idx = rcv_rel_id[1:0] & t_smask[rcv_rel_tag];

  // Report done and quiet per tag
  reg  [1:0] any_entry;
  reg  [1:0] any_wait;
  always @(*) begin
    for (t1 = 0; t1 < 2; t1 = t1 + 1) begin
      any_entry[t1] = 1'b0;
      any_wait[t1]  = 1'b0;
      for (e1 = 0; e1 < 4; e1 = e1 + 1) begin
        if (en_state[t1][e1] != MLD_EN_FREE) any_entry[t1] = 1'b1;
        if (en_state[t1][e1] == MLD_EN_WAIT) any_wait[t1] = 1'b1;
      end
    end
  end

  assign plan_done[0] = t_issued[0] && !any_entry[0];
  assign plan_done[1] = t_issued[1] && !any_entry[1];
  assign plan_quiet = ~any_wait;
  assign plan_xf_hold = {cmd_xf_valid && cmd_xf[MLD_XF_TAG], cmd_xf_valid && !cmd_xf[MLD_XF_TAG]};
  assign plan_tile_hold = {
    cmd_tile_valid && cmd_tile[MLD_TC_TAG], cmd_tile_valid && !cmd_tile[MLD_TC_TAG]
  };
  assign plan_busy = ps != MLD_PS_IDLE;
  assign cmd_plan_state = {it_done, la_done, lb_done, lp_done, tag, 1'b0, ps};

  // Track open stores per tag and forget those of an aborted job
  reg [3:0] ann_tag_open[0:1];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ann_tag_open[0] <= 4'd0;
      ann_tag_open[1] <= 4'd0;
    end else begin
      if (plan_clear[0] || (abort_done && !abort_tag)) ann_tag_open[0] <= 4'd0;
      else
        ann_tag_open[0] <= ann_tag_open[0] + {3'd0, st_fire && !cmd_xf[MLD_XF_TAG]} -
            {3'd0, st_closed && !dma_xf_done_tag};
      if (plan_clear[1] || (abort_done && abort_tag)) ann_tag_open[1] <= 4'd0;
      else
        ann_tag_open[1] <= ann_tag_open[1] + {3'd0, st_fire && cmd_xf[MLD_XF_TAG]} -
            {3'd0, st_closed && dma_xf_done_tag};
    end
  end

  // Announce every write to the store beat check when the DMA takes it, in that order. A status
  // write that meets a store waits one cycle. Stores dropped by an abort never complete, so
  // they are no longer counted once the abort is done.
  wire sts_ann = (sts_fire || sts_wait_ann) && !st_fire;
  // Hold a status write until no store is open, because mld_dma sends it ahead of queued stores
  assign ann_full = ann_open != 4'd0 || sts_wait_ann || (cmd_xf_valid && cmd_xf[MLD_XF_DIR]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_st_exp_valid <= 1'b0;
      cmd_st_exp_beats <= 16'd0;
      cmd_st_exp_id <= 6'd0;
      cmd_st_exp_tag <= 1'b0;
      ann_open <= 4'd0;
      sts_wait_ann <= 1'b0;
      sts_wait_tag <= 1'b0;
    end else begin
      cmd_st_exp_valid <= st_fire || sts_ann;
      if (st_fire) begin
        cmd_st_exp_beats <= xf_beats;
        cmd_st_exp_id <= cmd_xf[MLD_XF_ID_LSB+:6];
        cmd_st_exp_tag <= cmd_xf[MLD_XF_TAG];
      end else if (sts_ann) begin
        cmd_st_exp_beats <= 16'd1;
        cmd_st_exp_id <= MLD_XID_STATUS;
        cmd_st_exp_tag <= sts_wait_ann ? sts_wait_tag : sts_tag;
      end
      if (sts_fire && st_fire) begin
        sts_wait_ann <= 1'b1;
        sts_wait_tag <= sts_tag;
      end else if (sts_ann) begin
        sts_wait_ann <= 1'b0;
      end
      ann_open <= ann_open + {3'd0, st_fire} + {3'd0, sts_fire} - {3'd0, st_closed} - {3'd0, sts_done} -
          ((plan_clear[0] || (abort_done && !abort_tag) ? ann_tag_open[0] : 4'd0) +
           (plan_clear[1] || (abort_done && abort_tag) ? ann_tag_open[1] : 4'd0));
    end
  end

  // Decode load completions
  wire dn_load = dma_xf_done_valid && !dma_xf_done_dir;
  wire dn_store = dma_xf_done_valid && dma_xf_done_dir;
  wire [1:0] dn_kind = dma_xf_done_id[5:4];
  wire [2:0] dn_buf = dn_kind == MLD_XK_A ? {2'd0, dma_xf_done_id[2]} : {1'b0, dma_xf_done_id[3:2]} + 3'd2;
  wire [1:0] dn_seq = dma_xf_done_id[1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ps <= MLD_PS_IDLE;
      tag <= 1'b0;
      mtlog <= 4'd0;
      wide <= 1'b0;
      narrow <= 1'b0;
      dump <= 1'b0;
      esh_a <= 2'd0;
      esh_b <= 2'd0;
      m <= 16'd0;
      n <= 16'd0;
      k <= 16'd0;
      nkblk <= 13'd0;
      nblk <= 13'd0;
      nslices <= 16'd0;
      mtiles <= 16'd0;
      width <= 6'd0;
      a_mem_base <= 40'd0;
      b_mem_base <= 40'd0;
      c_mem_base <= 40'd0;
      p_mem <= 40'd0;
      d_mem_base <= 40'd0;
      pbytes <= {SPA{1'b0}};
      raw <= 1'b0;
      a_size <= {SPA{1'b0}};
      b_size <= {SPA{1'b0}};
      s_size <= {SPA{1'b0}};
      p_base <= {SPA{1'b0}};
      a_blk_spm <= {SPA{1'b0}};
      a_blk_mem <= 40'd0;
      b_blk_mem <= 40'd0;
      b_slice_bytes <= {SPA{1'b0}};
      load_phase <= 3'd0;
      load_rr <= 1'b0;
      la_mt <= 16'd0;
      la_kb <= 13'd0;
      la_mem <= 40'd0;
      la_mt_mem <= 40'd0;
      la_spm <= {SPA{1'b0}};
      la_done <= 1'b1;
      lb_mt <= 16'd0;
      lb_blk <= 13'd0;
      lb_slice <= 16'd0;
      lb_gseq <= 16'd0;
      lb_buf <= 2'd0;
      lb_mem <= 40'd0;
      lb_blk_mem <= 40'd0;
      lb_spm <= {SPA{1'b0}};
      lb_done <= 1'b1;
      lp_done <= 1'b1;
      it_mt <= 16'd0;
      it_m0 <= 16'd0;
      it_n0 <= 16'd0;
      it_gfirst <= 16'd0;
      it_gbase <= 16'd0;
      it_bfirst <= 2'd0;
      it_cblk <= 40'd0;
      it_dmem <= 40'd0;
      it_id <= 16'd0;
      it_done <= 1'b1;
      cmd_xf_valid <= 1'b0;
      cmd_xf <= {MLD_XF_W{1'b0}};
      cmd_tile_valid <= 1'b0;
      cmd_tile <= {MLD_TC_W{1'b0}};
      xf_beats <= 16'd0;
      for (b1 = 0; b1 < 3; b1 = b1 + 1) b_base[b1] <= {SPA{1'b0}};
      for (b1 = 0; b1 < 2; b1 = b1 + 1) a_base[b1] <= {SPA{1'b0}};
      for (b1 = 0; b1 < 4; b1 = b1 + 1) s_base[b1] <= {SPA{1'b0}};
      for (t2 = 0; t2 < 2; t2 = t2 + 1) begin
        t_osh[t2] <= 2'd0;
        t_cstride[t2] <= 40'd0;
        t_doff[t2] <= {SPA{1'b0}};
        t_dump[t2] <= 1'b0;
        t_smask[t2] <= 2'd0;
        t_vcfg[t2] <= {MLD_VCFG_W{1'b0}};
        t_issued[t2] <= 1'b0;
        t_pready[t2] <= 1'b0;
        t_nsl[t2] <= 8'd0;
        for (b1 = 0; b1 < 5; b1 = b1 + 1) begin
          bf_cnt[t2][b1]   <= 8'd0;
          bf_iseq[t2][b1]  <= 2'd0;
          bf_dseq[t2][b1]  <= 2'd0;
          bf_out[t2][b1]   <= 3'd0;
          bf_mask[t2][b1]  <= 4'd0;
          bf_refs[t2][b1]  <= 8'd0;
          bf_occ[t2][b1]   <= 16'd0;
          bf_alloc[t2][b1] <= 1'b0;
          bf_span[t2][b1]  <= 1'b0;
        end
        for (e2 = 0; e2 < 4; e2 = e2 + 1) begin
          en_state[t2][e2] <= MLD_EN_FREE;
          en_pend[t2][e2] <= 3'd0;
          en_out[t2][e2] <= 3'd0;
          en_abuf[t2][e2] <= 1'b0;
          en_bfirst[t2][e2] <= 3'd0;
          en_bnext[t2][e2] <= 3'd0;
          en_span[t2][e2] <= 1'b0;
          en_mrows[t2][e2] <= 9'd0;
          en_cols[t2][e2] <= 64'd0;
          en_cmem[t2][e2] <= 40'd0;
          en_dmem[t2][e2] <= 40'd0;
          en_sbase[t2][e2] <= {SPA{1'b0}};
        end
      end
    end else begin
      if (cmd_xf_valid && dma_xf_ready) cmd_xf_valid <= 1'b0;
      if (cmd_tile_valid && rcv_tile_ready) cmd_tile_valid <= 1'b0;

      // Step the sequencer
      case (ps)
        MLD_PS_IDLE: begin
          if (plan_start) begin
            ps <= MLD_PS_SETUP;
            tag <= plan_tag;
            mtlog <= srec[MLD_JR_MTLOG_LSB+:4];
            wide <= srec[MLD_JR_WIDE];
            narrow <= fmap_count == 8'd2;
            dump <= srec[MLD_JR_FLAGS_LSB+MLD_JF_DUMP];
            esh_a <= {1'b0, srec[MLD_JR_FMTA_LSB+:2] == MLD_FMT_BF16};
            esh_b <= {1'b0, srec[MLD_JR_FMTB_LSB+:2] == MLD_FMT_BF16};
            m <= srec[MLD_JR_M_LSB+:16];
            n <= srec[MLD_JR_N_LSB+:16];
            k <= srec[MLD_JR_K_LSB+:16];
            a_mem_base <= srec[MLD_JR_A_LSB+:40];
            b_mem_base <= srec[MLD_JR_B_LSB+:40];
            c_mem_base <= srec[MLD_JR_C_LSB+:40];
            p_mem <= srec[MLD_JR_P_LSB+:40];
            d_mem_base <= srec[MLD_JR_D_LSB+:40];
            t_issued[plan_tag] <= 1'b0;
            t_pready[plan_tag] <= 1'b0;
            raw <= srec[MLD_JR_OFMT_LSB+:3] == MLD_OFMT_INT32 || srec[MLD_JR_OFMT_LSB+:3] == MLD_OFMT_FP32;
            t_osh[plan_tag] <= srec[MLD_JR_OFMT_LSB+:3] == MLD_OFMT_BF16 ? 2'd1 :
                ((srec[MLD_JR_OFMT_LSB+:3] == MLD_OFMT_INT32 || srec[MLD_JR_OFMT_LSB+:3] == MLD_OFMT_FP32) ?
                 2'd2 : 2'd0);
            t_dump[plan_tag] <= srec[MLD_JR_FLAGS_LSB+MLD_JF_DUMP];
            t_smask[plan_tag] <= srec[MLD_JR_WIDE] ? 2'd3 : 2'd1;
          end
        end

        MLD_PS_SETUP: begin
          // Size the job's regions
          nkblk <= {2'b0, k[15:5]} + {12'd0, k[4:0] != 5'd0};
          nblk <= {2'b0, n[15:5]} + {12'd0, n[4:0] != 5'd0};
          nslices <= (k >> RSH) + {15'd0, (k & (ROWS[15:0] - 16'd1)) != 16'd0};
          mtiles <= (m >> mtlog) + {15'd0, (m & m_mask) != 16'd0};
          width <= narrow ? WIDTH_NARROW : WIDTH_FULL;
          pbytes <= raw ? {SPA{1'b0}} : {n_blocks, 8'd0} + {1'b0, n_blocks, 7'd0};
          a_blk_spm <= (20'd32 << mtlog) << esh_a;
          a_blk_mem <= {19'd0, m, 5'd0} << esh_a;
          b_blk_mem <= {19'd0, k, 5'd0} << esh_b;
          b_slice_bytes <= SLICE_BYTES << esh_b;
          a_size <= ({3'd0, k_blocks, 5'd0} << mtlog) << esh_a;
          b_size <= ({3'd0, k_blocks, 5'd0} << 5) << esh_b;
          s_size <= ((20'd64 << mtlog) << t_osh[tag]) + (dump ? MLD_DUMP_BYTES[SPA-1:0] : {SPA{1'b0}});
          t_cstride[tag] <= {19'd0, m, 5'd0} << t_osh[tag];
          t_doff[tag] <= (20'd64 << mtlog) << t_osh[tag];
          p_base <= tag ? HALF_SPA : {SPA{1'b0}};
          ps <= MLD_PS_BASE;
        end

        MLD_PS_BASE: begin
          // Place parameters, B buffers, A buffers and staging
          b_base[0] <= p_base + pbytes;
          b_base[1] <= p_base + pbytes + b_size;
          b_base[2] <= p_base + pbytes + (b_size << 1);
          a_base[0] <= p_base + pbytes + (wide ? b_size + (b_size << 1) : (b_size << 1));
          a_base[1] <= p_base + pbytes + (wide ? b_size + (b_size << 1) : (b_size << 1)) + a_size;
          s_base[0] <= p_base + pbytes + (wide ? b_size + (b_size << 1) : (b_size << 1)) + (a_size << 1);
          s_base[1] <= p_base + pbytes + (wide ? b_size + (b_size << 1) : (b_size << 1)) + (a_size << 1) +
              s_size;
          s_base[2] <= p_base + pbytes + (wide ? b_size + (b_size << 1) : (b_size << 1)) + (a_size << 1) +
              (s_size << 1);
          s_base[3] <= p_base + pbytes + (wide ? b_size + (b_size << 1) : (b_size << 1)) + (a_size << 1) +
              s_size + (s_size << 1);
          t_vcfg[tag] <= {
            {MLD_SPA_W{1'b0}},
            1'b0,
            t_doff[tag],
            p_base,
            (tag ? job_rec1[MLD_JR_ZP_LSB+:24] : job_rec0[MLD_JR_ZP_LSB+:24]),
            (tag ? job_rec1[MLD_JR_FLAGS_LSB+MLD_JF_CLIP] : job_rec0[MLD_JR_FLAGS_LSB+MLD_JF_CLIP]),
            (tag ? job_rec1[MLD_JR_FLAGS_LSB+MLD_JF_RELU] : job_rec0[MLD_JR_FLAGS_LSB+MLD_JF_RELU]),
            (tag ? job_rec1[MLD_JR_OFMT_LSB+:3] : job_rec0[MLD_JR_OFMT_LSB+:3])
          };
          t_nsl[tag] <= nslices[7:0];
          load_phase <= 3'd0;
          load_rr <= 1'b0;
          la_mt <= 16'd0;
          la_kb <= 13'd0;
          la_mem <= a_mem_base;
          la_mt_mem <= a_mem_base;
          la_done <= 1'b0;
          lb_mt <= 16'd0;
          lb_blk <= 13'd0;
          lb_slice <= 16'd0;
          lb_gseq <= 16'd0;
          lb_buf <= 2'd0;
          lb_mem <= b_mem_base;
          lb_blk_mem <= b_mem_base;
          lb_done <= 1'b0;
          lp_done <= raw;
          t_pready[tag] <= raw;
          it_mt <= 16'd0;
          it_m0 <= 16'd0;
          it_n0 <= 16'd0;
          it_gfirst <= 16'd0;
          it_gbase <= 16'd0;
          it_bfirst <= 2'd0;
          it_cblk <= c_mem_base;
          it_dmem <= d_mem_base;
          it_id <= 16'd0;
          it_done <= 1'b0;
          ps <= MLD_PS_RUN;
        end

        default: begin
          if (plan_abort[tag] || plan_fatal) begin
            ps <= MLD_PS_IDLE;
            la_done <= 1'b1;
            lb_done <= 1'b1;
            lp_done <= 1'b1;
            it_done <= 1'b1;
          end else if (it_done && la_done && lb_done && lp_done) begin
            ps <= MLD_PS_IDLE;
            t_issued[tag] <= 1'b1;
          end
        end
      endcase

      // Issue a store or a load
      if (go_store) begin
        cmd_xf_valid <= 1'b1;
        cmd_xf <= st_xf;
        en_pend[st_tag][st_idx][st_part] <= 1'b0;
        en_out[st_tag][st_idx][st_part] <= 1'b1;
        xf_beats <= st_beats;
      end else if (go_load) begin
        cmd_xf_valid <= 1'b1;
        cmd_xf <= ld_xf;
        if (load_phase < 3'd3) load_phase <= load_phase + 3'd1;
        if (pick_a) begin
          load_rr <= 1'b0;
          bf_iseq[tag][la_bi] <= bf_iseq[tag][la_bi] + 2'd1;
          if (la_new) begin
            bf_alloc[tag][la_bi] <= 1'b1;
            bf_occ[tag][la_bi]   <= la_mt;
            bf_cnt[tag][la_bi]   <= 8'd0;
          end
          if (la_kb + 13'd1 == nkblk) begin
            la_kb <= 13'd0;
            la_mt <= la_mt + 16'd1;
            la_mem <= la_mt_mem + ({24'd0, la_mrows_full} << (5 + esh_a));
            la_mt_mem <= la_mt_mem + ({24'd0, la_mrows_full} << (5 + esh_a));
            la_spm <= a_base[~la_buf];
            if (la_mt + 16'd1 == mtiles) la_done <= 1'b1;
          end else begin
            la_kb  <= la_kb + 13'd1;
            la_mem <= la_mem + a_blk_mem;
            la_spm <= la_spm + a_blk_spm;
          end
        end
        if (pick_b) begin
          load_rr <= 1'b1;
          bf_iseq[tag][lb_buf+2] <= bf_iseq[tag][lb_buf+2] + 2'd1;
          if (lb_new) begin
            bf_alloc[tag][lb_buf+2] <= 1'b1;
            bf_occ[tag][lb_buf+2]   <= lb_gseq;
            bf_cnt[tag][lb_buf+2]   <= 8'd0;
            bf_span[tag][lb_buf+2]  <= narrow && {3'd0, lb_blk} + 16'd1 < {3'd0, nblk};
          end
          if (lb_slice + 16'd1 == nslices) begin
            lb_slice <= 16'd0;
            lb_gseq  <= lb_gseq + 16'd1;
            lb_buf   <= (lb_buf + 2'd1 == nbufs_b) ? 2'd0 : lb_buf + 2'd1;
            lb_spm   <= b_base[(lb_buf+2'd1==nbufs_b)?2'd0 : lb_buf+2'd1];
            if (lb_blk + 13'd1 == nblk) begin
              lb_blk <= 13'd0;
              lb_mem <= b_mem_base;
              lb_blk_mem <= b_mem_base;
              lb_mt <= lb_mt + 16'd1;
              if (lb_mt + 16'd1 == mtiles) lb_done <= 1'b1;
            end else begin
              lb_blk <= lb_blk + 13'd1;
              lb_mem <= lb_blk_mem + b_blk_mem;
              lb_blk_mem <= lb_blk_mem + b_blk_mem;
            end
          end else begin
            lb_slice <= lb_slice + 16'd1;
            lb_mem   <= lb_mem + {20'd0, b_slice_bytes};
            lb_spm   <= lb_spm + b_slice_bytes;
          end
        end
        if (pick_p) lp_done <= 1'b1;
      end

      // Start the first A and B loads at their buffers
      if (ps == MLD_PS_BASE) begin
        la_spm <= p_base + pbytes + (wide ? b_size + (b_size << 1) : (b_size << 1));
        lb_spm <= p_base + pbytes;
      end

      // Issue a tile
      if (go_tile) begin
        cmd_tile_valid <= 1'b1;
        cmd_tile <= tile_rec;
        en_state[tag][it_sidx] <= MLD_EN_WAIT;
        en_pend[tag][it_sidx] <= 3'd0;
        en_out[tag][it_sidx] <= 3'd0;
        en_abuf[tag][it_sidx] <= it_abuf;
        en_bfirst[tag][it_sidx] <= {1'b0, it_bfirst} + 3'd2;
        en_bnext[tag][it_sidx] <= {1'b0, it_bnext} + 3'd2;
        en_span[tag][it_sidx] <= it_span;
        en_mrows[tag][it_sidx] <= it_mrows;
        en_cols[tag][it_sidx] <= it_cols;
        en_cmem[tag][it_sidx] <= it_cblk + ({24'd0, it_m0} << (5 + t_osh[tag]));
        en_dmem[tag][it_sidx] <= it_dmem;
        en_sbase[tag][it_sidx] <= s_base[it_sidx];
        it_id <= it_id + 16'd1;
        it_dmem <= it_dmem + {15'd0, MLD_DUMP_BYTES};
        if (it_last_stripe) begin
          it_n0 <= 16'd0;
          it_mt <= it_mt + 16'd1;
          it_m0 <= it_m0 + (16'd1 << mtlog);
          it_gbase <= it_gbase + {3'd0, nblk};
          it_gfirst <= it_gbase + {3'd0, nblk};
          it_bfirst <= it_span ? it_bafter : it_bnext;
          it_cblk <= c_mem_base;
          if (it_last) it_done <= 1'b1;
        end else begin
          it_n0 <= it_n0_next;
          if (it_n0[15:5] != it_n0_next[15:5]) begin
            it_gfirst <= it_gfirst + 16'd1;
            it_bfirst <= it_bnext;
            it_cblk   <= it_cblk + t_cstride[tag];
          end
        end
      end

      // Queue the store of a released tile unless its job is aborted
      if (rcv_rel_valid && en_state[rcv_rel_tag][rel_idx] == MLD_EN_WAIT) begin
        if (plan_abort[rcv_rel_tag] || plan_fatal) begin
          en_state[rcv_rel_tag][rel_idx] <= MLD_EN_FREE;
        end else begin
          en_state[rcv_rel_tag][rel_idx] <= MLD_EN_STORE;
          en_pend[rcv_rel_tag][rel_idx] <= {
            t_dump[rcv_rel_tag], en_span[rcv_rel_tag][rel_idx], 1'b1
          };
        end
      end

      // Count references; an issue and a release can meet on one buffer
      for (t2 = 0; t2 < 2; t2 = t2 + 1)
      for (b1 = 0; b1 < 5; b1 = b1 + 1)
      bf_refs[t2][b1] <= bf_refs[t2][b1] +
              ((go_tile && tag == t2[0] && (b1 == {31'd0, it_abuf} || b1 == {30'd0, it_bfirst} + 2 ||
                (it_span && b1 == {30'd0, it_bnext} + 2))) ? 8'd1 : 8'd0) -
              ((rcv_rel_valid && rcv_rel_tag == t2[0] && en_state[t2][rel_idx] == MLD_EN_WAIT &&
                (b1 == {31'd0, en_abuf[t2][rel_idx]} || b1 == {29'd0, en_bfirst[t2][rel_idx]} ||
                 (en_span[t2][rel_idx] && b1 == {29'd0, en_bnext[t2][rel_idx]}))) ? 8'd1 : 8'd0);

      // Close acknowledged stores
      if (dn_store && dma_xf_done_id[5:4] == MLD_XK_STORE) begin
        en_out[dma_xf_done_tag][dma_xf_done_id[3:2]][dma_xf_done_id[1:0]] <= 1'b0;
      end
      for (t2 = 0; t2 < 2; t2 = t2 + 1)
      for (e2 = 0; e2 < 4; e2 = e2 + 1)
      if (en_state[t2][e2] == MLD_EN_STORE && en_pend[t2][e2] == 3'd0 &&
              (en_out[t2][e2] == 3'd0 || plan_abort[t2]) && !(go_store && st_tag == t2[0] && st_idx == e2[1:0]))
        en_state[t2][e2] <= MLD_EN_FREE;
      // An aborted job gets no more releases, so drop its entries at once
      for (t2 = 0; t2 < 2; t2 = t2 + 1)
      if (plan_abort[t2])
        for (e2 = 0; e2 < 4; e2 = e2 + 1) begin
          en_state[t2][e2] <= MLD_EN_FREE;
          en_pend[t2][e2]  <= 3'd0;
        end

      // Count loaded slices in issue order
      for (t2 = 0; t2 < 2; t2 = t2 + 1) begin
        for (b1 = 0; b1 < 5; b1 = b1 + 1) begin
          if (dn_load && dma_xf_done_tag == t2[0] && dn_kind != MLD_XK_PARAM && dn_buf == b1[2:0] &&
              dn_seq != bf_dseq[t2][b1])
            bf_mask[t2][b1][dn_seq] <= 1'b1;
          if (bf_mask[t2][b1][bf_dseq[t2][b1]] ||
              (dn_load && dma_xf_done_tag == t2[0] && dn_kind != MLD_XK_PARAM && dn_buf == b1[2:0] &&
               dn_seq == bf_dseq[t2][b1])) begin
            bf_mask[t2][b1][bf_dseq[t2][b1]] <= 1'b0;
            bf_dseq[t2][b1] <= bf_dseq[t2][b1] + 2'd1;
            if (b1 < 2)
              bf_cnt[t2][b1] <= (bf_cnt[t2][b1] + SPB > t_nsl[t2]) ? t_nsl[t2] : bf_cnt[t2][b1] + SPB;
            else bf_cnt[t2][b1] <= bf_cnt[t2][b1] + 8'd1;
          end
        end
        if (dn_load && dma_xf_done_tag == t2[0] && dn_kind == MLD_XK_PARAM) t_pready[t2] <= 1'b1;
      end

      // Track outstanding loads per buffer
      for (t2 = 0; t2 < 2; t2 = t2 + 1)
      for (b1 = 0; b1 < 5; b1 = b1 + 1)
      bf_out[t2][b1] <= bf_out[t2][b1] +
              ((go_load && tag == t2[0] && ((pick_a && b1 == {31'd0, la_buf}) ||
                                          (pick_b && b1 == {30'd0, lb_buf} + 2))) ? 3'd1 : 3'd0) -
              ((bf_mask[t2][b1][bf_dseq[t2][b1]] ||
                (dn_load && dma_xf_done_tag == t2[0] && dn_kind != MLD_XK_PARAM && dn_buf == b1[2:0] &&
                 dn_seq == bf_dseq[t2][b1])) ? 3'd1 : 3'd0);

      // Forget a retired job
      for (t2 = 0; t2 < 2; t2 = t2 + 1) begin
        if (plan_clear[t2]) begin
          t_issued[t2] <= 1'b0;
          t_pready[t2] <= 1'b0;
          for (b1 = 0; b1 < 5; b1 = b1 + 1) begin
            bf_cnt[t2][b1]   <= 8'd0;
            bf_iseq[t2][b1]  <= 2'd0;
            bf_dseq[t2][b1]  <= 2'd0;
            bf_out[t2][b1]   <= 3'd0;
            bf_mask[t2][b1]  <= 4'd0;
            bf_refs[t2][b1]  <= 8'd0;
            bf_alloc[t2][b1] <= 1'b0;
            bf_span[t2][b1]  <= 1'b0;
          end
          for (e2 = 0; e2 < 4; e2 = e2 + 1) begin
            en_state[t2][e2] <= MLD_EN_FREE;
            en_pend[t2][e2]  <= 3'd0;
            en_out[t2][e2]   <= 3'd0;
          end
        end
      end
    end
  end

endmodule
