// Planner staging entries and stores

module mld_cmd_plan_store (
    clk,
    rst_n,
    rg_tag,
    rg_t_osh,
    rg_t_cstride,
    rg_t_doff,
    rg_t_rofs,
    rg_t_dump,
    rg_t_res,
    rg_t_smask,
    plan_abort,
    plan_fatal,
    plan_clear,
    go_tile,
    it_active,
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
    en_ok,
    ld_valid,
    ld_xf,
    ld_take,
    cmd_xf_valid,
    dma_xf_ready,
    cmd_xf,
    dma_xf_done_valid,
    dma_xf_done_id,
    dma_xf_done_tag,
    dma_xf_done_dir,
    rcv_rel_valid,
    cmd_rel_ready,
    rcv_rel_tag,
    rcv_rel_id,
    rel_dec_valid,
    rel_dec_tag,
    rel_dec_abuf,
    rel_dec_bfirst,
    rel_dec_bnext,
    rel_dec_span,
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
    st_any_entry,
    st_any_wait,
    cmd_xf_valid_dup,
    cmd_st_exp_valid_dup
);

  // The includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_cmd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPA = MLD_SPA_W;

  input clk;
  input rst_n;
  input rg_tag;
  input [2*2-1:0] rg_t_osh;
  input [2*40-1:0] rg_t_cstride;
  input [2*SPA-1:0] rg_t_doff;
  input [2*SPA-1:0] rg_t_rofs;
  input [1:0] rg_t_dump;
  input [1:0] rg_t_res;
  input [2*2-1:0] rg_t_smask;
  input [1:0] plan_abort;
  input plan_fatal;
  input [1:0] plan_clear;
  input go_tile;
  input it_active;
  input it_abuf;
  input [1:0] it_bfirst;
  input [1:0] it_bnext;
  input it_span;
  input [1:0] it_sidx;
  input [8:0] it_mrows;
  input [63:0] it_cols;
  input [39:0] it_cmem;
  input [39:0] it_rmem;
  input [39:0] it_dmem;
  input [SPA-1:0] it_sbase;
  output en_ok;
  input ld_valid;
  input [MLD_XF_W-1:0] ld_xf;
  output ld_take;
  output reg cmd_xf_valid;
  input dma_xf_ready;
  output reg [MLD_XF_W-1:0] cmd_xf;
  input dma_xf_done_valid;
  input [5:0] dma_xf_done_id;
  input dma_xf_done_tag;
  input dma_xf_done_dir;
  input rcv_rel_valid;
  output cmd_rel_ready;
  input rcv_rel_tag;
  // Only the staging index bits of a released tile number are needed
  /* verilator lint_off UNUSEDSIGNAL */
  input [MLD_TC_ID_W-1:0] rcv_rel_id;
  /* verilator lint_on UNUSEDSIGNAL */
  output rel_dec_valid;
  output rel_dec_tag;
  output rel_dec_abuf;
  output [2:0] rel_dec_bfirst;
  output [2:0] rel_dec_bnext;
  output rel_dec_span;
  input sts_fire;
  input sts_hold;
  input sts_tag;
  input sts_done;
  input abort_done;
  input abort_tag;
  output ann_full;
  output reg cmd_st_exp_valid;
  output reg [15:0] cmd_st_exp_beats;
  output reg [5:0] cmd_st_exp_id;
  output reg cmd_st_exp_tag;
  output [1:0] st_any_entry;
  output [1:0] st_any_wait;
  output cmd_xf_valid_dup;
  output cmd_st_exp_valid_dup;

  integer t0;
  integer t1;
  integer t2;
  integer e0;
  integer e1;
  integer e2;

  // Staging entries per tag
  reg [1:0] en_state[0:1][0:3];
  reg [2:0] en_pend[0:1][0:3];
  reg [2:0] en_out[0:1][0:3];
  reg [1:0] en_rneed[0:1][0:3];
  reg [1:0] en_rout[0:1][0:3];
  reg en_abuf[0:1][0:3];
  reg [2:0] en_bfirst[0:1][0:3];
  reg [2:0] en_bnext[0:1][0:3];
  reg en_span[0:1][0:3];
  reg [8:0] en_mrows[0:1][0:3];
  reg [63:0] en_cols[0:1][0:3];
  reg [39:0] en_cmem[0:1][0:3];
  reg [39:0] en_dmem[0:1][0:3];
  reg [SPA-1:0] en_sbase[0:1][0:3];

  // Write announcements
  reg [15:0] xf_beats;
  reg [3:0] ann_open;
  reg sts_wait_ann;
  reg sts_wait_tag;
  wire st_fire = cmd_xf_valid && dma_xf_ready && cmd_xf[MLD_XF_DIR];
  wire st_closed = dma_xf_done_valid && dma_xf_done_dir;

  // Always take releases
  assign cmd_rel_ready = 1'b1;
  wire [1:0] rel_idx = rcv_rel_id[1:0] & rg_t_smask[rcv_rel_tag*2+:2];
  assign rel_dec_valid = rcv_rel_valid && en_state[rcv_rel_tag][rel_idx] == MLD_EN_WAIT;
  assign rel_dec_tag = rcv_rel_tag;
  assign rel_dec_abuf = en_abuf[rcv_rel_tag][rel_idx];
  assign rel_dec_bfirst = en_bfirst[rcv_rel_tag][rel_idx];
  assign rel_dec_bnext = en_bnext[rcv_rel_tag][rel_idx];
  assign rel_dec_span = en_span[rcv_rel_tag][rel_idx];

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
      st_hit  = 1'b1;
      st_tag  = t0[0];
      st_idx  = e0[1:0];
      st_part = en_pend[t0][e0][0] ? MLD_XP_IMG0 : (en_pend[t0][e0][1] ? MLD_XP_IMG1 : MLD_XP_DUMP);
    end
  end

  wire [ 1:0] s_osh = rg_t_osh[st_tag*2+:2];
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
      st_xf[MLD_XF_SBASE_LSB+:SPA] = en_sbase[st_tag][st_idx] + rg_t_doff[st_tag*SPA+:SPA];
      st_xf[MLD_XF_SSTR0_LSB+:SPA] = 20'd64;
      st_xf[MLD_XF_STRB_LSB+:128] = {128{1'b1}};
      st_beats = MLD_DUMP_BYTES[20:5];
    end else begin
      st_xf[MLD_XF_RUN_LSB+:16] = s_run;
      st_xf[MLD_XF_CNT0_LSB+:16] = {7'd0, s_mrows};
      st_xf[MLD_XF_MBASE_LSB+:40] = en_cmem[st_tag][st_idx] +
          (st_part == MLD_XP_IMG1 ? rg_t_cstride[st_tag*40+:40] : 40'd0);
      st_xf[MLD_XF_MSTR0_LSB+:32] = {16'd0, s_run};
      st_xf[MLD_XF_SBASE_LSB+:SPA] = en_sbase[st_tag][st_idx] +
          (st_part == MLD_XP_IMG1 ? ({11'd0, s_mrows} << (5 + s_osh)) : 20'd0);
      st_xf[MLD_XF_SSTR0_LSB+:SPA] = {4'd0, s_run};
      st_xf[MLD_XF_STRB_LSB+:128] = col_strb(st_part == MLD_XP_IMG1 ? s_cols[63:32] : s_cols[31:0], s_osh);
      st_beats = {7'd0, s_mrows} << s_osh;
    end
  end

  // Load the residual rows of the next tile into its staging entry
  wire [1:0] r_osh = rg_t_osh[rg_tag*2+:2];
  wire [1:0] r_state = en_state[rg_tag][it_sidx];
  wire r_first = it_active && rg_t_res[rg_tag] && r_state == MLD_EN_FREE;
  wire r_second = it_active && r_state == MLD_EN_RES && en_rneed[rg_tag][it_sidx][1];
  wire res_hit = r_first || r_second;
  wire [SPA-1:0] r_img = {11'd0, it_mrows} << (5 + r_osh);
  assign en_ok = rg_t_res[rg_tag] ? (r_state == MLD_EN_RES && en_rneed[rg_tag][it_sidx] == 2'd0 &&
                                     en_rout[rg_tag][it_sidx] == 2'd0) : r_state == MLD_EN_FREE;

  reg [MLD_XF_W-1:0] res_xf;
  always @(*) begin
    res_xf = {MLD_XF_W{1'b0}};
    res_xf[MLD_XF_TAG] = rg_tag;
    res_xf[MLD_XF_DIR] = 1'b0;
    res_xf[MLD_XF_ID_LSB+:6] = {MLD_XK_PARAM, it_sidx, r_second ? 2'd2 : 2'd1};
    res_xf[MLD_XF_RUN_LSB+:16] = r_img[15:0];
    res_xf[MLD_XF_CNT0_LSB+:16] = 16'd1;
    res_xf[MLD_XF_CNT1_LSB+:16] = 16'd1;
    res_xf[MLD_XF_CNT2_LSB+:16] = 16'd1;
    res_xf[MLD_XF_MBASE_LSB+:40] = it_rmem + (r_second ? rg_t_cstride[rg_tag*40+:40] : 40'd0);
    res_xf[MLD_XF_SBASE_LSB+:SPA] = it_sbase + rg_t_rofs[rg_tag*SPA+:SPA] + (r_second ? r_img : {SPA{1'b0}});
  end

  // Share the transfer port: stores, then residual rows, then loads
  wire xf_free = !cmd_xf_valid || dma_xf_ready;
  wire go_store = xf_free && st_hit && ann_open < 4'd7 && !sts_hold;
  wire go_res = xf_free && !st_hit && res_hit;
  assign ld_take = xf_free && !st_hit && !res_hit;
  wire go_load = ld_take && ld_valid;

  // Decode residual completions
  wire dn_res = dma_xf_done_valid && !dma_xf_done_dir && dma_xf_done_id[5:4] == MLD_XK_PARAM &&
                dma_xf_done_id[1:0] != 2'd0;

  // Report entries per tag
  reg [1:0] any_entry;
  reg [1:0] any_wait;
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
  assign st_any_entry = any_entry;
  assign st_any_wait  = any_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_xf_valid <= 1'b0;
      cmd_xf <= {MLD_XF_W{1'b0}};
      xf_beats <= 16'd0;
      for (t2 = 0; t2 < 2; t2 = t2 + 1)
      for (e2 = 0; e2 < 4; e2 = e2 + 1) begin
        en_state[t2][e2] <= MLD_EN_FREE;
        en_pend[t2][e2] <= 3'd0;
        en_out[t2][e2] <= 3'd0;
        en_rneed[t2][e2] <= 2'd0;
        en_rout[t2][e2] <= 2'd0;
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
    end else begin
      if (cmd_xf_valid && dma_xf_ready) cmd_xf_valid <= 1'b0;

      // Send a store, residual rows or a load
      if (go_store) begin
        cmd_xf_valid <= 1'b1;
        cmd_xf <= st_xf;
        en_pend[st_tag][st_idx][st_part] <= 1'b0;
        en_out[st_tag][st_idx][st_part] <= 1'b1;
        xf_beats <= st_beats;
      end else if (go_res) begin
        cmd_xf_valid <= 1'b1;
        cmd_xf <= res_xf;
        if (r_first) begin
          en_state[rg_tag][it_sidx] <= MLD_EN_RES;
          en_rneed[rg_tag][it_sidx] <= {it_span, 1'b0};
          en_rout[rg_tag][it_sidx]  <= 2'b01;
        end else begin
          en_rneed[rg_tag][it_sidx]   <= 2'b00;
          en_rout[rg_tag][it_sidx][1] <= 1'b1;
        end
      end else if (go_load) begin
        cmd_xf_valid <= 1'b1;
        cmd_xf <= ld_xf;
      end

      if (dn_res) en_rout[dma_xf_done_tag][dma_xf_done_id[3:2]][dma_xf_done_id[1]] <= 1'b0;

      // Take the entry of an issued tile
      if (go_tile) begin
        en_state[rg_tag][it_sidx] <= MLD_EN_WAIT;
        en_pend[rg_tag][it_sidx] <= 3'd0;
        en_out[rg_tag][it_sidx] <= 3'd0;
        en_abuf[rg_tag][it_sidx] <= it_abuf;
        en_bfirst[rg_tag][it_sidx] <= {1'b0, it_bfirst} + 3'd2;
        en_bnext[rg_tag][it_sidx] <= {1'b0, it_bnext} + 3'd2;
        en_span[rg_tag][it_sidx] <= it_span;
        en_mrows[rg_tag][it_sidx] <= it_mrows;
        en_cols[rg_tag][it_sidx] <= it_cols;
        en_cmem[rg_tag][it_sidx] <= it_cmem;
        en_dmem[rg_tag][it_sidx] <= it_dmem;
        en_sbase[rg_tag][it_sidx] <= it_sbase;
      end

      // Queue the store of a released tile unless its job is aborted
      if (rel_dec_valid) begin
        if (plan_abort[rcv_rel_tag] || plan_fatal) begin
          en_state[rcv_rel_tag][rel_idx] <= MLD_EN_FREE;
        end else begin
          en_state[rcv_rel_tag][rel_idx] <= MLD_EN_STORE;
          en_pend[rcv_rel_tag][rel_idx]  <= {rg_t_dump[rcv_rel_tag], en_span[rcv_rel_tag][rel_idx], 1'b1};
        end
      end

      // Close acknowledged stores
      if (st_closed && dma_xf_done_id[5:4] == MLD_XK_STORE) begin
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
          en_rneed[t2][e2] <= 2'd0;
          en_rout[t2][e2]  <= 2'd0;
        end

      // Forget a retired job
      for (t2 = 0; t2 < 2; t2 = t2 + 1) begin
        if (plan_clear[t2]) begin
          for (e2 = 0; e2 < 4; e2 = e2 + 1) begin
            en_state[t2][e2] <= MLD_EN_FREE;
            en_pend[t2][e2]  <= 3'd0;
            en_out[t2][e2]   <= 3'd0;
            en_rneed[t2][e2] <= 2'd0;
            en_rout[t2][e2]  <= 2'd0;
          end
        end
      end
    end
  end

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

  // Duplicate transfer and store announcement valids for mld_saf
  // Keep the duplicates inverted, because synthesis merges two flops with the same input and reset.
  (* keep *)
  reg xf_valid_dup_n_q;
  (* keep *)
  reg st_exp_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xf_valid_dup_n_q     <= 1'b1;
      st_exp_valid_dup_n_q <= 1'b1;
    end else begin
      if (!xf_valid_dup_n_q && dma_xf_ready) xf_valid_dup_n_q <= 1'b1;
      if (go_store || go_res || go_load) xf_valid_dup_n_q <= 1'b0;
      st_exp_valid_dup_n_q <= !(st_fire || sts_ann);
    end
  end

  assign cmd_xf_valid_dup = !xf_valid_dup_n_q;
  assign cmd_st_exp_valid_dup = !st_exp_valid_dup_n_q;

endmodule
