// Planner tile issue

module mld_cmd_plan_issue (
    clk,
    rst_n,
    rg_state,
    rg_tag,
    rg_init,
    rg_lane,
    rg_opk,
    rg_dump,
    rg_chken,
    rg_fmta,
    rg_fmtb,
    rg_wide,
    rg_b_resident,
    rg_m,
    rg_n,
    rg_k,
    rg_nblk,
    rg_mt_rows,
    rg_width,
    rg_iy_first,
    rg_rsh,
    rg_a_base,
    rg_b_base,
    rg_s_base,
    rg_a_blk_spm,
    rg_c_mem,
    rg_d_mem,
    rg_r_mem,
    rg_t_osh,
    rg_t_cstride,
    rg_t_smask,
    plan_abort,
    plan_fatal,
    ld_a_ok,
    ld_b_ok,
    ld_b2_ok,
    ld_p_ready,
    en_ok,
    cmd_tile_valid,
    rcv_tile_ready,
    cmd_tile,
    go_tile,
    it_active,
    it_done,
    it_aunit,
    it_gfirst,
    it_abuf,
    it_bfirst,
    it_bnext,
    it_span,
    it_sidx,
    it_mrows,
    it_cols,
    it_cmem,
    it_rmem,
    it_dmem,
    it_sbase,
    cmd_tile_valid_dup,
    issue_tap,
    issue_state
);

  // The includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_cmd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPA = MLD_SPA_W;
  localparam TAP_W = MLD_ISSUE_TAP_W;
  localparam STATE_W = MLD_ISSUE_STATE_W;

  input clk;
  input rst_n;
  input [MLD_PS_W-1:0] rg_state;
  input rg_tag;
  input rg_init;
  input rg_lane;
  input [1:0] rg_opk;
  input rg_dump;
  input rg_chken;
  input [1:0] rg_fmta;
  input [1:0] rg_fmtb;
  input rg_wide;
  input rg_b_resident;
  input [15:0] rg_m;
  input [15:0] rg_n;
  // A tile holds at most 13 bits of K
  /* verilator lint_off UNUSEDSIGNAL */
  input [15:0] rg_k;
  /* verilator lint_on UNUSEDSIGNAL */
  input [12:0] rg_nblk;
  input [8:0] rg_mt_rows;
  input [5:0] rg_width;
  input [13:0] rg_iy_first;
  input [11:0] rg_rsh;
  input [2*SPA-1:0] rg_a_base;
  input [3*SPA-1:0] rg_b_base;
  input [4*SPA-1:0] rg_s_base;
  input [SPA-1:0] rg_a_blk_spm;
  input [39:0] rg_c_mem;
  input [39:0] rg_d_mem;
  input [39:0] rg_r_mem;
  input [2*2-1:0] rg_t_osh;
  input [2*40-1:0] rg_t_cstride;
  input [2*2-1:0] rg_t_smask;
  input [1:0] plan_abort;
  input plan_fatal;
  input ld_a_ok;
  input ld_b_ok;
  input ld_b2_ok;
  input ld_p_ready;
  input en_ok;
  output reg cmd_tile_valid;
  input rcv_tile_ready;
  output reg [MLD_TC_W-1:0] cmd_tile;
  output go_tile;
  output it_active;
  output reg it_done;
  output [15:0] it_aunit;
  output reg [15:0] it_gfirst;
  output it_abuf;
  output reg [1:0] it_bfirst;
  output [1:0] it_bnext;
  output it_span;
  output [1:0] it_sidx;
  output [8:0] it_mrows;
  output [63:0] it_cols;
  output [39:0] it_cmem;
  output [39:0] it_rmem;
  output reg [39:0] it_dmem;
  output [SPA-1:0] it_sbase;
  output cmd_tile_valid_dup;
  output [TAP_W-1:0] issue_tap;
  output [STATE_W-1:0] issue_state;

  // Tile iterators
  reg [15:0] it_mt;
  reg [15:0] it_m0;
  reg [15:0] it_n0;
  reg [15:0] it_gbase;
  reg [39:0] it_cblk;
  reg [39:0] it_rblk;
  reg [13:0] it_iy0;
  reg [15:0] it_id;

  wire ps_run = rg_state == MLD_PS_RUN;
  wire [1:0] osh = rg_t_osh[rg_tag*2+:2];
  wire [39:0] cstride = rg_t_cstride[rg_tag*40+:40];
  wire [1:0] nbufs_b = rg_wide ? 2'd3 : 2'd2;

  // Size the next tile; a window tile stays inside its channel group
  wire [15:0] it_group_end = {it_n0[15:5] + 11'd1, 5'd0};
  wire [15:0] it_end = (rg_lane && it_group_end < rg_n) ? it_group_end : rg_n;
  wire [15:0] it_left = it_end - it_n0;
  wire [5:0] it_ncols = it_left < {10'd0, rg_width} ? it_left[5:0] : rg_width;
  wire [15:0] it_n0_next = it_n0 + {10'd0, it_ncols};
  wire [15:0] it_mleft = rg_m - it_m0;
  wire [15:0] it_mfull = {7'd0, rg_mt_rows};
  wire [1:0] it_bafter = (it_bnext + 2'd1 == nbufs_b) ? 2'd0 : it_bnext + 2'd1;
  wire it_last_stripe = it_n0_next >= rg_n;
  wire it_last = it_last_stripe && it_m0 + it_mfull >= rg_m;
  wire [11:0] it_iylo = it_iy0[13] ? 12'd0 : it_iy0[11:0];

  assign it_mrows  = it_mleft < it_mfull ? it_mleft[8:0] : it_mfull[8:0];
  assign it_span   = !rg_lane && {2'd0, it_n0[4:0]} + {1'b0, it_ncols} > 7'd32;
  assign it_aunit  = rg_lane ? it_gfirst : it_mt;
  assign it_abuf   = it_aunit[0];
  assign it_bnext  = (it_bfirst + 2'd1 == nbufs_b) ? 2'd0 : it_bfirst + 2'd1;
  assign it_sidx   = it_id[1:0] & rg_t_smask[rg_tag*2+:2];
  assign it_cols   = ((64'd1 << it_ncols) - 64'd1) << it_n0[4:0];
  assign it_cmem   = it_cblk + ({24'd0, it_m0} << (5 + osh));
  assign it_rmem   = it_rblk + ({24'd0, it_m0} << (5 + osh));
  assign it_sbase  = rg_s_base[it_sidx*SPA+:SPA];
  assign it_active = ps_run && !it_done && !plan_abort[rg_tag] && !plan_fatal;

  wire tile_free = !cmd_tile_valid || rcv_tile_ready;
  assign go_tile = tile_free && it_active && ld_a_ok && ld_b_ok && ld_b2_ok && en_ok && ld_p_ready;

  reg [MLD_TC_W-1:0] tile_rec;
  always @(*) begin
    tile_rec = {MLD_TC_W{1'b0}};
    tile_rec[MLD_TC_TAG] = rg_tag;
    tile_rec[MLD_TC_ID_LSB+:MLD_TC_ID_W] = it_id;
    tile_rec[MLD_TC_FMTA_LSB+:2] = rg_fmta;
    tile_rec[MLD_TC_FMTB_LSB+:2] = rg_fmtb;
    tile_rec[MLD_TC_CHKEN] = rg_chken;
    tile_rec[MLD_TC_DUMP] = rg_dump;
    tile_rec[MLD_TC_LASTT] = it_last;
    tile_rec[MLD_TC_MROWS_LSB+:MLD_TC_MROWS_W] = it_mrows;
    tile_rec[MLD_TC_KLEN_LSB+:MLD_TC_KLEN_W] = rg_k[12:0];
    tile_rec[MLD_TC_NCOLS_LSB+:MLD_TC_NCOLS_W] = it_ncols;
    tile_rec[MLD_TC_ABASE_LSB+:SPA] = rg_a_base[it_abuf*SPA+:SPA];
    tile_rec[MLD_TC_ASTR_LSB+:SPA] = rg_a_blk_spm;
    tile_rec[MLD_TC_BBASE_LSB+:SPA] = rg_b_base[it_bfirst*SPA+:SPA];
    tile_rec[MLD_TC_BBASE2_LSB+:SPA] = rg_b_base[it_bnext*SPA+:SPA];
    tile_rec[MLD_TC_BOFF_LSB+:MLD_TC_BOFF_W] = it_n0[4:0];
    tile_rec[MLD_TC_SBASE_LSB+:SPA] = it_sbase;
    tile_rec[MLD_TC_ABUF] = it_abuf;
    tile_rec[MLD_TC_BBUF_LSB+:MLD_TC_BBUF_W] = it_bfirst;
    tile_rec[MLD_TC_N0_LSB+:MLD_TC_N0_W] = it_n0;
    tile_rec[MLD_TC_M0_LSB+:MLD_TC_M0_W] = it_m0;
    tile_rec[MLD_TC_OPK_LSB+:MLD_TC_OPK_W] = rg_opk;
    tile_rec[MLD_TC_IY0_LSB+:MLD_TC_IY0_W] = it_iy0[12:0];
    tile_rec[MLD_TC_IYLO_LSB+:MLD_TC_IYLO_W] = it_iylo;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      it_mt <= 16'd0;
      it_m0 <= 16'd0;
      it_n0 <= 16'd0;
      it_gfirst <= 16'd0;
      it_gbase <= 16'd0;
      it_bfirst <= 2'd0;
      it_cblk <= 40'd0;
      it_rblk <= 40'd0;
      it_dmem <= 40'd0;
      it_iy0 <= 14'd0;
      it_id <= 16'd0;
      it_done <= 1'b1;
      cmd_tile_valid <= 1'b0;
      cmd_tile <= {MLD_TC_W{1'b0}};
    end else begin
      if (cmd_tile_valid && rcv_tile_ready) cmd_tile_valid <= 1'b0;

      // Start a new job at its first tile
      if (rg_init) begin
        it_mt <= 16'd0;
        it_m0 <= 16'd0;
        it_n0 <= 16'd0;
        it_gfirst <= 16'd0;
        it_gbase <= 16'd0;
        it_bfirst <= 2'd0;
        it_cblk <= rg_c_mem;
        it_rblk <= rg_r_mem;
        it_dmem <= rg_d_mem;
        it_iy0 <= rg_iy_first;
        it_id <= 16'd0;
        it_done <= 1'b0;
      end

      if (ps_run && (plan_abort[rg_tag] || plan_fatal)) it_done <= 1'b1;

      // Issue a tile and step to the next stripe, channel group or M-tile
      if (go_tile) begin
        cmd_tile_valid <= 1'b1;
        cmd_tile <= tile_rec;
        it_id <= it_id + 16'd1;
        it_dmem <= it_dmem + {15'd0, MLD_DUMP_BYTES};
        if (it_last_stripe) begin
          it_n0  <= 16'd0;
          it_mt  <= it_mt + 16'd1;
          it_m0  <= it_m0 + it_mfull;
          it_iy0 <= it_iy0 + {2'd0, rg_rsh};
          if (rg_b_resident) begin
            it_gfirst <= 16'd0;
            it_bfirst <= 2'd0;
          end else begin
            it_gbase  <= it_gbase + {3'd0, rg_nblk};
            it_gfirst <= it_gbase + {3'd0, rg_nblk};
            it_bfirst <= it_span ? it_bafter : it_bnext;
          end
          it_cblk <= rg_c_mem;
          it_rblk <= rg_r_mem;
          if (it_last) it_done <= 1'b1;
        end else begin
          it_n0 <= it_n0_next;
          if (it_n0[15:5] != it_n0_next[15:5]) begin
            it_gfirst <= it_gfirst + 16'd1;
            it_bfirst <= it_bnext;
            it_cblk   <= it_cblk + cstride;
            it_rblk   <= it_rblk + cstride;
          end
        end
      end
    end
  end

  // Duplicate tile command valid for mld_saf
  // Keep the duplicate inverted, because synthesis merges two flops with the same input and reset.
  (* keep *)
  reg tile_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_valid_dup_n_q <= 1'b1;
    end else if (go_tile) begin
      tile_valid_dup_n_q <= 1'b0;
    end else if (!tile_valid_dup_n_q && rcv_tile_ready) begin
      tile_valid_dup_n_q <= 1'b1;
    end
  end

  assign cmd_tile_valid_dup = !tile_valid_dup_n_q;

  // Tile issue inputs and state for the mld_saf shadow
  assign issue_tap = {
    rg_state,
    rg_tag,
    rg_init,
    rg_lane,
    rg_wide,
    rg_b_resident,
    rg_m,
    rg_n,
    rg_nblk,
    rg_mt_rows,
    rg_width,
    plan_abort,
    plan_fatal,
    ld_a_ok,
    ld_b_ok,
    ld_b2_ok,
    ld_p_ready,
    en_ok,
    rcv_tile_ready,
    rg_opk,
    rg_dump,
    rg_chken,
    rg_fmta,
    rg_fmtb,
    rg_k[12:0],
    rg_iy_first,
    rg_rsh,
    rg_a_base,
    rg_b_base,
    rg_s_base,
    rg_a_blk_spm,
    rg_t_smask
  };
  assign issue_state = {
    cmd_tile_valid, it_done, it_id, it_mt, it_m0, it_n0, it_gfirst, it_gbase, it_bfirst, it_iy0, cmd_tile
  };

endmodule
