// Planner loads and buffer readiness

module mld_cmd_plan_load (
    clk,
    rst_n,
    rg_state,
    rg_tag,
    rg_init,
    rg_gemm,
    rg_conv,
    rg_lane,
    rg_pool,
    rg_narrow,
    rg_wide,
    rg_b_resident,
    rg_noparam,
    rg_esh_a,
    rg_esh_b,
    rg_m,
    rg_k,
    rg_nkblk,
    rg_nblk,
    rg_nslices,
    rg_mt_rows,
    rg_cg,
    rg_ih,
    rg_rowb,
    rg_plane,
    rg_rstep,
    rg_rsh,
    rg_bspan,
    rg_iy_first,
    rg_iy_mem_first,
    rg_a_mem,
    rg_b_mem,
    rg_p_mem,
    rg_pbytes,
    rg_p_base,
    rg_a_start,
    rg_b_start,
    rg_a_base,
    rg_b_base,
    rg_a_blk_spm,
    rg_a_blk_mem,
    rg_b_blk_mem,
    rg_b_slice_bytes,
    rg_t_smask,
    rg_t_nsl,
    rg_t_win,
    plan_abort,
    plan_fatal,
    plan_clear,
    it_done,
    it_aunit,
    it_gfirst,
    it_abuf,
    it_bfirst,
    it_bnext,
    it_span,
    go_tile,
    rel_dec_valid,
    rel_dec_tag,
    rel_dec_abuf,
    rel_dec_bfirst,
    rel_dec_bnext,
    rel_dec_span,
    ld_valid,
    ld_xf,
    ld_take,
    dma_xf_done_valid,
    dma_xf_done_id,
    dma_xf_done_tag,
    dma_xf_done_dir,
    ld_a_ok,
    ld_b_ok,
    ld_b2_ok,
    ld_p_ready,
    ld_done,
    cmd_a_slices,
    cmd_b_slices
);

  parameter ROWS = 32;

  // The includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_cmd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPA = MLD_SPA_W;
  localparam RSH = $clog2(ROWS);
  localparam SPB_INT = 32 / ROWS;
  localparam [7:0] SPB = SPB_INT[7:0];

  input clk;
  input rst_n;
  input [MLD_PS_W-1:0] rg_state;
  input rg_tag;
  input rg_init;
  input rg_gemm;
  input rg_conv;
  input rg_lane;
  input rg_pool;
  input rg_narrow;
  input rg_wide;
  input rg_b_resident;
  input rg_noparam;
  input [1:0] rg_esh_a;
  input [1:0] rg_esh_b;
  input [15:0] rg_m;
  input [15:0] rg_k;
  input [12:0] rg_nkblk;
  input [12:0] rg_nblk;
  input [15:0] rg_nslices;
  input [8:0] rg_mt_rows;
  input [6:0] rg_cg;
  input [11:0] rg_ih;
  input [18:0] rg_rowb;
  input [31:0] rg_plane;
  input [31:0] rg_rstep;
  input [11:0] rg_rsh;
  input [12:0] rg_bspan;
  input [13:0] rg_iy_first;
  input [40:0] rg_iy_mem_first;
  input [39:0] rg_a_mem;
  input [39:0] rg_b_mem;
  input [39:0] rg_p_mem;
  // A parameter block is at most 24 KiB, so one run of 16 bits holds it
  /* verilator lint_off UNUSEDSIGNAL */
  input [SPA-1:0] rg_pbytes;
  /* verilator lint_on UNUSEDSIGNAL */
  input [SPA-1:0] rg_p_base;
  input [SPA-1:0] rg_a_start;
  input [SPA-1:0] rg_b_start;
  input [2*SPA-1:0] rg_a_base;
  input [3*SPA-1:0] rg_b_base;
  input [SPA-1:0] rg_a_blk_spm;
  input [39:0] rg_a_blk_mem;
  input [39:0] rg_b_blk_mem;
  input [SPA-1:0] rg_b_slice_bytes;
  input [2*2-1:0] rg_t_smask;
  input [2*8-1:0] rg_t_nsl;
  input [1:0] rg_t_win;
  input [1:0] plan_abort;
  input plan_fatal;
  input [1:0] plan_clear;
  input it_done;
  input [15:0] it_aunit;
  input [15:0] it_gfirst;
  input it_abuf;
  input [1:0] it_bfirst;
  input [1:0] it_bnext;
  input it_span;
  input go_tile;
  input rel_dec_valid;
  input rel_dec_tag;
  input rel_dec_abuf;
  input [2:0] rel_dec_bfirst;
  input [2:0] rel_dec_bnext;
  input rel_dec_span;
  output ld_valid;
  output reg [MLD_XF_W-1:0] ld_xf;
  input ld_take;
  input dma_xf_done_valid;
  input [5:0] dma_xf_done_id;
  input dma_xf_done_tag;
  input dma_xf_done_dir;
  output ld_a_ok;
  output ld_b_ok;
  output ld_b2_ok;
  output ld_p_ready;
  output ld_done;
  output [4*8-1:0] cmd_a_slices;
  output [8*8-1:0] cmd_b_slices;

  integer t2;
  integer b1;

  wire ps_run = rg_state == MLD_PS_RUN;
  wire [SPA-1:0] a_base[0:1];
  wire [SPA-1:0] b_base[0:2];
  assign a_base[0] = rg_a_base[0+:SPA];
  assign a_base[1] = rg_a_base[SPA+:SPA];
  assign b_base[0] = rg_b_base[0+:SPA];
  assign b_base[1] = rg_b_base[SPA+:SPA];
  assign b_base[2] = rg_b_base[2*SPA+:SPA];

  // Load streams
  reg [2:0] load_phase;
  reg load_rr;
  reg [15:0] la_unit;
  reg [12:0] la_part;
  reg [6:0] la_grp;
  reg [15:0] la_m0;
  reg [39:0] la_mem;
  reg [39:0] la_mt_mem;
  reg [39:0] la_grp_mem;
  reg [13:0] la_iy0;
  reg [40:0] la_iy_mem;
  reg [SPA-1:0] la_spm;
  reg la_done;
  reg [15:0] lb_m0;
  reg [12:0] lb_blk;
  reg [15:0] lb_slice;
  reg [15:0] lb_gseq;
  reg [1:0] lb_buf;
  reg [39:0] lb_mem;
  reg [39:0] lb_blk_mem;
  reg [SPA-1:0] lb_spm;
  reg lb_done;
  reg lp_done;
  reg t_pready[0:1];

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

  // Test whether a buffer can take a new occupant
  function buf_free_a;
    input [2:0] bi;
    begin
      buf_free_a = !bf_alloc[rg_tag][bi] ||
          ((it_done || it_aunit > bf_occ[rg_tag][bi]) && bf_refs[rg_tag][bi] == 8'd0 &&
           bf_out[rg_tag][bi] == 3'd0);
    end
  endfunction

  function buf_free_b;
    input [2:0] bi;
    begin
      buf_free_b = !bf_alloc[rg_tag][bi+2] ||
          ((it_done || it_gfirst > bf_occ[rg_tag][bi+2]) && bf_refs[rg_tag][bi+2] == 8'd0 &&
           bf_out[rg_tag][bi+2] == 3'd0);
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
          wire [2:0] next_index = rg_t_smask[gt*2+:2] == 2'd3 ? NEXT3 : NEXT2;
          wire [7:0] nxt = bf_cnt[gt][next_index];
          assign cmd_b_slices[(gt*4+gb)*8+:8] = plan_abort[gt] ? 8'hFF : ((bf_span[gt][gb+2] && nxt < own) ? nxt : own);
        end else begin : g_unused
          assign cmd_b_slices[(gt*4+gb)*8+:8] = 8'd0;
        end
      end
    end
  endgenerate

  // Band rows of the next A unit, clipped to the input
  wire la_above = la_iy0[13];
  wire [13:0] la_iy_end = la_iy0 + {1'b0, rg_bspan} - 14'd1;
  wire [11:0] la_iylo = la_above ? 12'd0 : la_iy0[11:0];
  wire [11:0] la_iyhi = (!la_iy_end[13] && la_iy_end[12:0] >= {1'b0, rg_ih}) ? rg_ih - 12'd1 : la_iy_end[11:0];
  // Load row 0 alone for a band wholly in the padding, which no tap reads,
  // because the clipped range is empty and its row count would wrap.
  wire la_empty = la_iy_end[13] || (!la_above && la_iy0[12:0] >= {1'b0, rg_ih});
  wire [11:0] la_nrows = la_empty ? 12'd1 : la_iyhi - la_iylo + 12'd1;
  wire [39:0] la_band_mem = rg_a_mem + la_grp_mem + ((la_above || la_empty) ? 40'd0 : la_iy_mem[39:0]);
  wire la_pixel_runs = rg_rowb[18:16] != 3'd0;

  // Choose the next load
  wire [1:0] nbufs_b = rg_wide ? 2'd3 : 2'd2;
  wire la_buf = la_unit[0];
  wire [2:0] la_bi = {2'd0, la_buf};
  wire la_new = la_part == 13'd0;
  wire [12:0] la_parts = rg_gemm ? rg_nkblk : (rg_conv ? {6'd0, rg_cg} : 13'd1);
  wire la_unit_end = la_part + 13'd1 == la_parts;
  wire la_grp_end = !rg_lane || la_grp + 7'd1 == rg_cg;
  wire la_last = la_m0 + {7'd0, rg_mt_rows} >= rg_m;
  wire la_ok = ps_run && !la_done && bf_out[rg_tag][la_bi] < 3'd4 && (la_new ? buf_free_a(la_bi) : 1'b1);
  wire lb_new = lb_slice == 16'd0;
  wire lb_ok = ps_run && !lb_done && bf_out[rg_tag][lb_buf+2] < 3'd4 && (lb_new ? buf_free_b(
      {1'b0, lb_buf}
  ) : 1'b1);
  wire lp_ok = ps_run && !lp_done;
  wire [15:0] la_mrows_full = {7'd0, rg_mt_rows};
  wire [15:0] la_left = rg_m - la_m0;
  wire [15:0] la_mrows = la_left < la_mrows_full ? la_left : la_mrows_full;
  wire [15:0] lb_rows_left = rg_k - (lb_slice << RSH);
  wire [15:0] lb_rows = rg_lane ? rg_k : (lb_rows_left < ROWS[15:0] ? lb_rows_left : ROWS[15:0]);
  wire lb_last = lb_m0 + {7'd0, rg_mt_rows} >= rg_m;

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

  // Pooling has no weights, so its first load is the band
  wire skip_b = ps_run && load_phase == 3'd0 && lb_done;

  assign ld_valid = (pick_a || pick_b || pick_p) && !plan_abort[rg_tag] && !plan_fatal;
  wire go_load = ld_valid && ld_take;

  // Build the load transfer
  always @(*) begin
    ld_xf = {MLD_XF_W{1'b0}};
    ld_xf[MLD_XF_TAG] = rg_tag;
    ld_xf[MLD_XF_DIR] = 1'b0;
    ld_xf[MLD_XF_CNT0_LSB+:16] = 16'd1;
    ld_xf[MLD_XF_CNT1_LSB+:16] = 16'd1;
    ld_xf[MLD_XF_CNT2_LSB+:16] = 16'd1;
    if (pick_a) begin
      ld_xf[MLD_XF_ID_LSB+:6] = {MLD_XK_A, 1'b0, la_buf, bf_iseq[rg_tag][la_bi]};
      ld_xf[MLD_XF_SBASE_LSB+:SPA] = la_spm;
      if (rg_gemm) begin
        ld_xf[MLD_XF_RUN_LSB+:16]   = la_mrows << (5 + rg_esh_a);
        ld_xf[MLD_XF_MBASE_LSB+:40] = la_mem;
      end else if (la_pixel_runs) begin
        // A row of 64 KiB or more is sent pixel by pixel
        ld_xf[MLD_XF_RUN_LSB+:16] = 16'd32 << rg_esh_a;
        ld_xf[MLD_XF_CNT0_LSB+:16] = {2'd0, rg_rowb[18:5]} >> rg_esh_a;
        ld_xf[MLD_XF_CNT1_LSB+:16] = {4'd0, la_nrows};
        ld_xf[MLD_XF_MBASE_LSB+:40] = la_band_mem;
        ld_xf[MLD_XF_MSTR0_LSB+:32] = 32'd32 << rg_esh_a;
        ld_xf[MLD_XF_MSTR1_LSB+:32] = {13'd0, rg_rowb};
        ld_xf[MLD_XF_SSTR0_LSB+:SPA] = 20'd32 << rg_esh_a;
        ld_xf[MLD_XF_SSTR1_LSB+:SPA] = {1'b0, rg_rowb};
      end else begin
        ld_xf[MLD_XF_RUN_LSB+:16] = rg_rowb[15:0];
        ld_xf[MLD_XF_CNT0_LSB+:16] = {4'd0, la_nrows};
        ld_xf[MLD_XF_MBASE_LSB+:40] = la_band_mem;
        ld_xf[MLD_XF_MSTR0_LSB+:32] = {13'd0, rg_rowb};
        ld_xf[MLD_XF_SSTR0_LSB+:SPA] = {1'b0, rg_rowb};
      end
    end else if (pick_b) begin
      ld_xf[MLD_XF_ID_LSB+:6] = {MLD_XK_B, lb_buf, bf_iseq[rg_tag][lb_buf+2]};
      ld_xf[MLD_XF_RUN_LSB+:16] = lb_rows << (5 + rg_esh_b);
      ld_xf[MLD_XF_MBASE_LSB+:40] = lb_mem;
      ld_xf[MLD_XF_SBASE_LSB+:SPA] = lb_spm;
    end else begin
      ld_xf[MLD_XF_ID_LSB+:6] = {MLD_XK_PARAM, 4'd0};
      ld_xf[MLD_XF_RUN_LSB+:16] = rg_pbytes[15:0];
      ld_xf[MLD_XF_MBASE_LSB+:40] = rg_p_mem;
      ld_xf[MLD_XF_SBASE_LSB+:SPA] = rg_p_base;
    end
  end

  // Check the buffers of the next tile
  wire [2:0] it_ai = {2'd0, it_abuf};
  assign ld_a_ok = bf_alloc[rg_tag][it_ai] && bf_occ[rg_tag][it_ai] == it_aunit && bf_cnt[rg_tag][it_ai] != 8'd0;
  assign ld_b_ok = rg_pool || (bf_alloc[rg_tag][it_bfirst+2] && bf_occ[rg_tag][it_bfirst+2] == it_gfirst &&
                               bf_cnt[rg_tag][it_bfirst+2] != 8'd0);
  assign ld_b2_ok = !it_span || (bf_alloc[rg_tag][it_bnext+2] && bf_occ[rg_tag][it_bnext+2] == it_gfirst + 16'd1 &&
                                 bf_cnt[rg_tag][it_bnext+2] != 8'd0);
  assign ld_p_ready = t_pready[rg_tag];
  assign ld_done = la_done && lb_done && lp_done;

  // Decode load completions; residual loads are the staging side's
  wire dn_load = dma_xf_done_valid && !dma_xf_done_dir;
  wire [1:0] dn_kind = dma_xf_done_id[5:4];
  wire dn_param = dn_kind == MLD_XK_PARAM && dma_xf_done_id[3:0] == 4'd0;
  wire dn_buffer = dn_kind == MLD_XK_A || dn_kind == MLD_XK_B;
  wire [2:0] dn_buf = dn_kind == MLD_XK_A ? {2'd0, dma_xf_done_id[2]} : {1'b0, dma_xf_done_id[3:2]} + 3'd2;
  wire [1:0] dn_seq = dma_xf_done_id[1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_phase <= 3'd0;
      load_rr <= 1'b0;
      la_unit <= 16'd0;
      la_part <= 13'd0;
      la_grp <= 7'd0;
      la_m0 <= 16'd0;
      la_mem <= 40'd0;
      la_mt_mem <= 40'd0;
      la_grp_mem <= 40'd0;
      la_iy0 <= 14'd0;
      la_iy_mem <= 41'd0;
      la_spm <= {SPA{1'b0}};
      la_done <= 1'b1;
      lb_m0 <= 16'd0;
      lb_blk <= 13'd0;
      lb_slice <= 16'd0;
      lb_gseq <= 16'd0;
      lb_buf <= 2'd0;
      lb_mem <= 40'd0;
      lb_blk_mem <= 40'd0;
      lb_spm <= {SPA{1'b0}};
      lb_done <= 1'b1;
      lp_done <= 1'b1;
      for (t2 = 0; t2 < 2; t2 = t2 + 1) begin
        t_pready[t2] <= 1'b0;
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
      end
    end else begin
      // Start the streams of a new job at their buffers
      if (rg_init) begin
        load_phase <= 3'd0;
        load_rr <= 1'b0;
        la_unit <= 16'd0;
        la_part <= 13'd0;
        la_grp <= 7'd0;
        la_m0 <= 16'd0;
        la_mem <= rg_a_mem;
        la_mt_mem <= rg_a_mem;
        la_grp_mem <= 40'd0;
        la_iy0 <= rg_iy_first;
        la_iy_mem <= rg_iy_mem_first;
        la_spm <= rg_a_start;
        la_done <= 1'b0;
        lb_m0 <= 16'd0;
        lb_blk <= 13'd0;
        lb_slice <= 16'd0;
        lb_gseq <= 16'd0;
        lb_buf <= 2'd0;
        lb_mem <= rg_b_mem;
        lb_blk_mem <= rg_b_mem;
        lb_spm <= rg_b_start;
        lb_done <= rg_pool;
        lp_done <= rg_noparam;
        t_pready[rg_tag] <= rg_noparam;
      end

      // Stop the streams of an aborted job
      if (ps_run && (plan_abort[rg_tag] || plan_fatal)) begin
        la_done <= 1'b1;
        lb_done <= 1'b1;
        lp_done <= 1'b1;
      end

      if (skip_b) load_phase <= 3'd1;

      // Advance the stream that was sent
      if (go_load) begin
        if (load_phase < 3'd3) load_phase <= load_phase + 3'd1;
        if (pick_a) begin
          load_rr <= 1'b0;
          bf_iseq[rg_tag][la_bi] <= bf_iseq[rg_tag][la_bi] + 2'd1;
          if (la_new) begin
            bf_alloc[rg_tag][la_bi] <= 1'b1;
            bf_occ[rg_tag][la_bi]   <= la_unit;
            bf_cnt[rg_tag][la_bi]   <= 8'd0;
          end
          if (la_unit_end) begin
            la_part <= 13'd0;
            la_unit <= la_unit + 16'd1;
            la_spm  <= a_base[~la_buf];
            if (rg_gemm) begin
              la_mem <= la_mt_mem + ({24'd0, la_mrows_full} << (5 + rg_esh_a));
              la_mt_mem <= la_mt_mem + ({24'd0, la_mrows_full} << (5 + rg_esh_a));
            end
            if (la_grp_end) begin
              la_grp <= 7'd0;
              la_grp_mem <= 40'd0;
              la_m0 <= la_m0 + {7'd0, rg_mt_rows};
              la_iy0 <= la_iy0 + {2'd0, rg_rsh};
              la_iy_mem <= la_iy_mem + {9'd0, rg_rstep};
              if (la_last) la_done <= 1'b1;
            end else begin
              la_grp <= la_grp + 7'd1;
              la_grp_mem <= la_grp_mem + {8'd0, rg_plane};
            end
          end else begin
            la_part <= la_part + 13'd1;
            if (rg_gemm) begin
              la_mem <= la_mem + rg_a_blk_mem;
            end else begin
              la_grp_mem <= la_grp_mem + {8'd0, rg_plane};
            end
            la_spm <= la_spm + rg_a_blk_spm;
          end
        end
        if (pick_b) begin
          load_rr <= 1'b1;
          bf_iseq[rg_tag][lb_buf+2] <= bf_iseq[rg_tag][lb_buf+2] + 2'd1;
          if (lb_new) begin
            bf_alloc[rg_tag][lb_buf+2] <= 1'b1;
            bf_occ[rg_tag][lb_buf+2]   <= lb_gseq;
            bf_cnt[rg_tag][lb_buf+2]   <= 8'd0;
            bf_span[rg_tag][lb_buf+2]  <= !rg_lane && rg_narrow && {3'd0, lb_blk} + 16'd1 < {3'd0, rg_nblk};
          end
          if (lb_slice + 16'd1 == rg_nslices) begin
            lb_slice <= 16'd0;
            lb_gseq  <= lb_gseq + 16'd1;
            lb_buf   <= (lb_buf + 2'd1 == nbufs_b) ? 2'd0 : lb_buf + 2'd1;
            lb_spm   <= b_base[(lb_buf+2'd1==nbufs_b)?2'd0 : lb_buf+2'd1];
            if (lb_blk + 13'd1 == rg_nblk) begin
              lb_blk <= 13'd0;
              lb_mem <= rg_b_mem;
              lb_blk_mem <= rg_b_mem;
              lb_m0 <= lb_m0 + {7'd0, rg_mt_rows};
              if (lb_last || rg_b_resident) lb_done <= 1'b1;
            end else begin
              lb_blk <= lb_blk + 13'd1;
              lb_mem <= lb_blk_mem + rg_b_blk_mem;
              lb_blk_mem <= lb_blk_mem + rg_b_blk_mem;
            end
          end else begin
            lb_slice <= lb_slice + 16'd1;
            lb_mem   <= lb_mem + {20'd0, rg_b_slice_bytes};
            lb_spm   <= lb_spm + rg_b_slice_bytes;
          end
        end
        if (pick_p) lp_done <= 1'b1;
      end

      // Count references; an issue and a release can meet on one buffer
      for (t2 = 0; t2 < 2; t2 = t2 + 1)
      for (b1 = 0; b1 < 5; b1 = b1 + 1)
      bf_refs[t2][b1] <= bf_refs[t2][b1] +
              ((go_tile && rg_tag == t2[0] && (b1 == {31'd0, it_abuf} || b1 == {30'd0, it_bfirst} + 2 ||
                (it_span && b1 == {30'd0, it_bnext} + 2))) ? 8'd1 : 8'd0) -
              ((rel_dec_valid && rel_dec_tag == t2[0] &&
                (b1 == {31'd0, rel_dec_abuf} || b1 == {29'd0, rel_dec_bfirst} ||
                 (rel_dec_span && b1 == {29'd0, rel_dec_bnext}))) ? 8'd1 : 8'd0);

      // Count loaded slices in issue order; a window band counts one channel group
      for (t2 = 0; t2 < 2; t2 = t2 + 1) begin
        for (b1 = 0; b1 < 5; b1 = b1 + 1) begin
          if (dn_load && dma_xf_done_tag == t2[0] && dn_buffer && dn_buf == b1[2:0] &&
              dn_seq != bf_dseq[t2][b1])
            bf_mask[t2][b1][dn_seq] <= 1'b1;
          if (bf_mask[t2][b1][bf_dseq[t2][b1]] ||
              (dn_load && dma_xf_done_tag == t2[0] && dn_buffer && dn_buf == b1[2:0] &&
               dn_seq == bf_dseq[t2][b1])) begin
            bf_mask[t2][b1][bf_dseq[t2][b1]] <= 1'b0;
            bf_dseq[t2][b1] <= bf_dseq[t2][b1] + 2'd1;
            if (b1 < 2 && !rg_t_win[t2])
              bf_cnt[t2][b1] <= (bf_cnt[t2][b1] + SPB > rg_t_nsl[t2*8+:8]) ? rg_t_nsl[t2*8+:8] :
                  bf_cnt[t2][b1] + SPB;
            else bf_cnt[t2][b1] <= bf_cnt[t2][b1] + 8'd1;
          end
        end
        if (dn_load && dma_xf_done_tag == t2[0] && dn_param) t_pready[t2] <= 1'b1;
      end

      // Track outstanding loads per buffer
      for (t2 = 0; t2 < 2; t2 = t2 + 1)
      for (b1 = 0; b1 < 5; b1 = b1 + 1)
      bf_out[t2][b1] <= bf_out[t2][b1] +
              ((go_load && rg_tag == t2[0] && ((pick_a && b1 == {31'd0, la_buf}) ||
                                          (pick_b && b1 == {30'd0, lb_buf} + 2))) ? 3'd1 : 3'd0) -
              ((bf_mask[t2][b1][bf_dseq[t2][b1]] ||
                (dn_load && dma_xf_done_tag == t2[0] && dn_buffer && dn_buf == b1[2:0] &&
                 dn_seq == bf_dseq[t2][b1])) ? 3'd1 : 3'd0);

      // Forget a retired job
      for (t2 = 0; t2 < 2; t2 = t2 + 1) begin
        if (plan_clear[t2]) begin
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
        end
      end
    end
  end

endmodule
