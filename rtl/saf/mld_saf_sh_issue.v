// Planner tile issue shadow

module mld_saf_sh_issue (
    clk,
    rst_n,
    cmd_issue_tap,
    cmd_issue_state,
    mismatch
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_cmd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPA = MLD_SPA_W;
  localparam TAP_W = MLD_ISSUE_TAP_W;
  localparam STATE_W = MLD_ISSUE_STATE_W;

  input clk;
  input rst_n;
  input [TAP_W-1:0] cmd_issue_tap;
  input [STATE_W-1:0] cmd_issue_state;
  output mismatch;

  // Unpack the planner inputs
  wire [MLD_PS_W-1:0] rg_state;
  wire rg_tag;
  wire rg_init;
  wire rg_lane;
  wire rg_wide;
  wire rg_b_resident;
  wire [15:0] rg_m;
  wire [15:0] rg_n;
  wire [12:0] rg_nblk;
  wire [8:0] rg_mt_rows;
  wire [5:0] rg_width;
  wire [1:0] plan_abort;
  wire plan_fatal;
  wire ld_a_ok;
  wire ld_b_ok;
  wire ld_b2_ok;
  wire ld_p_ready;
  wire en_ok;
  wire rcv_tile_ready;
  wire [1:0] rg_opk;
  wire rg_dump;
  wire rg_chken;
  wire [1:0] rg_fmta;
  wire [1:0] rg_fmtb;
  wire [12:0] rg_klen;
  wire [13:0] rg_iy_first;
  wire [11:0] rg_rsh;
  wire [2*SPA-1:0] rg_a_base;
  wire [3*SPA-1:0] rg_b_base;
  wire [4*SPA-1:0] rg_s_base;
  wire [SPA-1:0] rg_a_blk_spm;
  wire [3:0] rg_t_smask;

  assign {rg_state,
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
          rg_klen,
          rg_iy_first,
          rg_rsh,
          rg_a_base,
          rg_b_base,
          rg_s_base,
          rg_a_blk_spm,
          rg_t_smask} = cmd_issue_tap;

  // Shadow iterators
  reg tile_valid_q;
  reg done_q;
  reg [15:0] id_q;
  reg [15:0] mt_q;
  reg [15:0] m0_q;
  reg [15:0] n0_q;
  reg [15:0] gfirst_q;
  reg [15:0] gbase_q;
  reg [1:0] bfirst_q;
  reg [13:0] iy0_q;
  reg [MLD_TC_W-1:0] tile_q;

  // Size the next tile as the planner does
  wire ps_run = rg_state == MLD_PS_RUN;
  wire [1:0] nbufs_b = rg_wide ? 2'd3 : 2'd2;
  wire [15:0] group_end = {n0_q[15:5] + 11'd1, 5'd0};
  wire [15:0] stripe_end = (rg_lane && group_end < rg_n) ? group_end : rg_n;
  wire [15:0] cols_left = stripe_end - n0_q;
  wire [5:0] ncols = cols_left < {10'd0, rg_width} ? cols_left[5:0] : rg_width;
  wire [15:0] n0_next = n0_q + {10'd0, ncols};
  wire [15:0] mfull = {7'd0, rg_mt_rows};
  wire [1:0] bnext = (bfirst_q + 2'd1 == nbufs_b) ? 2'd0 : bfirst_q + 2'd1;
  wire [1:0] bafter = (bnext + 2'd1 == nbufs_b) ? 2'd0 : bnext + 2'd1;
  // Decide the last stripe from the stripe end and the full width in parallel, which equals
  // n0_next >= rg_n while n0_q stays within its stripe, to meet the input budget of the taps.
  wire [16:0] n0_wide_end = {1'b0, n0_q} + {11'd0, rg_width};
  wire stripe_is_last = !(rg_lane && group_end < rg_n);
  wire last_stripe = stripe_is_last && (n0_wide_end >= {1'b0, rg_n});
  wire last_tile = last_stripe && m0_q + mfull >= rg_m;
  wire span = !rg_lane && {2'd0, n0_q[4:0]} + {1'b0, ncols} > 7'd32;

  // Form the tile record from the shadow iterators
  wire [15:0] mleft = rg_m - m0_q;
  wire [8:0] mrows = mleft < mfull ? mleft[8:0] : mfull[8:0];
  wire abuf = rg_lane ? gfirst_q[0] : mt_q[0];
  wire [1:0] sidx = id_q[1:0] & rg_t_smask[rg_tag*2+:2];
  wire [11:0] iylo = iy0_q[13] ? 12'd0 : iy0_q[11:0];

  reg [MLD_TC_W-1:0] tile_rec;
  always @* begin
    tile_rec = {MLD_TC_W{1'b0}};
    tile_rec[MLD_TC_TAG] = rg_tag;
    tile_rec[MLD_TC_ID_LSB+:MLD_TC_ID_W] = id_q;
    tile_rec[MLD_TC_FMTA_LSB+:2] = rg_fmta;
    tile_rec[MLD_TC_FMTB_LSB+:2] = rg_fmtb;
    tile_rec[MLD_TC_CHKEN] = rg_chken;
    tile_rec[MLD_TC_DUMP] = rg_dump;
    tile_rec[MLD_TC_LASTT] = last_tile;
    tile_rec[MLD_TC_MROWS_LSB+:MLD_TC_MROWS_W] = mrows;
    tile_rec[MLD_TC_KLEN_LSB+:MLD_TC_KLEN_W] = rg_klen;
    tile_rec[MLD_TC_NCOLS_LSB+:MLD_TC_NCOLS_W] = ncols;
    tile_rec[MLD_TC_ABASE_LSB+:SPA] = rg_a_base[abuf*SPA+:SPA];
    tile_rec[MLD_TC_ASTR_LSB+:SPA] = rg_a_blk_spm;
    tile_rec[MLD_TC_BBASE_LSB+:SPA] = rg_b_base[bfirst_q*SPA+:SPA];
    tile_rec[MLD_TC_BBASE2_LSB+:SPA] = rg_b_base[bnext*SPA+:SPA];
    tile_rec[MLD_TC_BOFF_LSB+:MLD_TC_BOFF_W] = n0_q[4:0];
    tile_rec[MLD_TC_SBASE_LSB+:SPA] = rg_s_base[sidx*SPA+:SPA];
    tile_rec[MLD_TC_ABUF] = abuf;
    tile_rec[MLD_TC_BBUF_LSB+:MLD_TC_BBUF_W] = bfirst_q;
    tile_rec[MLD_TC_N0_LSB+:MLD_TC_N0_W] = n0_q;
    tile_rec[MLD_TC_M0_LSB+:MLD_TC_M0_W] = m0_q;
    tile_rec[MLD_TC_OPK_LSB+:MLD_TC_OPK_W] = rg_opk;
    tile_rec[MLD_TC_IY0_LSB+:MLD_TC_IY0_W] = iy0_q[12:0];
    tile_rec[MLD_TC_IYLO_LSB+:MLD_TC_IYLO_W] = iylo;
  end

  // Decide the issue
  wire active = ps_run && !done_q && !plan_abort[rg_tag] && !plan_fatal;
  wire tile_free = !tile_valid_q || rcv_tile_ready;
  wire go = tile_free && active && ld_a_ok && ld_b_ok && ld_b2_ok && en_ok && ld_p_ready;

  // Next state of the iterators
  reg tile_valid_d;
  reg done_d;
  reg [15:0] id_d;
  reg [15:0] mt_d;
  reg [15:0] m0_d;
  reg [15:0] n0_d;
  reg [15:0] gfirst_d;
  reg [15:0] gbase_d;
  reg [1:0] bfirst_d;
  reg [13:0] iy0_d;
  reg [MLD_TC_W-1:0] tile_d;

  always @* begin
    tile_valid_d = tile_valid_q && !rcv_tile_ready;
    done_d = done_q;
    id_d = id_q;
    mt_d = mt_q;
    m0_d = m0_q;
    n0_d = n0_q;
    gfirst_d = gfirst_q;
    gbase_d = gbase_q;
    bfirst_d = bfirst_q;
    iy0_d = iy0_q;
    tile_d = tile_q;

    // Restart at a new job
    if (rg_init) begin
      mt_d = 16'd0;
      m0_d = 16'd0;
      n0_d = 16'd0;
      gfirst_d = 16'd0;
      gbase_d = 16'd0;
      bfirst_d = 2'd0;
      id_d = 16'd0;
      iy0_d = rg_iy_first;
      done_d = 1'b0;
    end

    if (ps_run && (plan_abort[rg_tag] || plan_fatal)) done_d = 1'b1;

    // Step the iterators on an issue
    if (go) begin
      tile_valid_d = 1'b1;
      tile_d = tile_rec;
      id_d = id_q + 16'd1;
      if (last_stripe) begin
        n0_d = 16'd0;
        mt_d = mt_q + 16'd1;
        m0_d = m0_q + mfull;
        iy0_d = iy0_q + {2'd0, rg_rsh};
        if (rg_b_resident) begin
          gfirst_d = 16'd0;
          bfirst_d = 2'd0;
        end else begin
          gbase_d  = gbase_q + {3'd0, rg_nblk};
          gfirst_d = gbase_q + {3'd0, rg_nblk};
          bfirst_d = span ? bafter : bnext;
        end
        if (last_tile) done_d = 1'b1;
      end else begin
        n0_d = n0_next;
        if (n0_q[15:5] != n0_next[15:5]) begin
          gfirst_d = gfirst_q + 16'd1;
          bfirst_d = bnext;
        end
      end
    end
  end

  wire [STATE_W-1:0] next_state = {
    tile_valid_d, done_d, id_d, mt_d, m0_d, n0_d, gfirst_d, gbase_d, bfirst_d, iy0_d, tile_d
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_valid_q <= 1'b0;
      done_q <= 1'b1;
      id_q <= 16'd0;
      mt_q <= 16'd0;
      m0_q <= 16'd0;
      n0_q <= 16'd0;
      gfirst_q <= 16'd0;
      gbase_q <= 16'd0;
      bfirst_q <= 2'd0;
      iy0_q <= 14'd0;
      tile_q <= {MLD_TC_W{1'b0}};
    end else begin
      {tile_valid_q, done_q, id_q, mt_q, m0_q, n0_q, gfirst_q, gbase_q, bfirst_q, iy0_q, tile_q} <= next_state;
    end
  end

  // Compare the iterators and the issued record with the planner every cycle
  wire [STATE_W-1:0] shadow_state = {
    tile_valid_q, done_q, id_q, mt_q, m0_q, n0_q, gfirst_q, gbase_q, bfirst_q, iy0_q, tile_q
  };

  (* keep *)
  reg mismatch_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mismatch_q <= 1'b0;
    end else begin
      mismatch_q <= (shadow_state != cmd_issue_state);
    end
  end

  assign mismatch = mismatch_q;

endmodule
