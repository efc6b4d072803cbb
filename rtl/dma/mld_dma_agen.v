// DMA burst address generator

module mld_dma_agen (
    clk,
    rst_n,
    xf_valid,
    xf_ready,
    xf,
    xf_slot,
    stop,
    burst_valid,
    burst_ready,
    burst_maddr,
    burst_saddr,
    burst_len,
    burst_slot,
    burst_run_beat,
    burst_run_end,
    burst_lanes,
    gen_done,
    gen_done_slot,
    gen_busy,
    gen_tag
);
  parameter AW = 40;
  parameter SPM_KIB = 512;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_dma_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPM_AW = $clog2(SPM_KIB * 1024);

  input clk;
  input rst_n;
  input xf_valid;
  output xf_ready;
  // Direction, identifier and strobe fields are used elsewhere
  /* verilator lint_off UNUSEDSIGNAL */
  input [MLD_XF_W-1:0] xf;
  /* verilator lint_on UNUSEDSIGNAL */
  input [MLD_DMA_SLOT_W-1:0] xf_slot;
  input stop;
  output burst_valid;
  input burst_ready;
  output [AW-1:0] burst_maddr;
  output [SPM_AW-1:0] burst_saddr;
  output [MLD_DMA_LEN_W-1:0] burst_len;
  output [MLD_DMA_SLOT_W-1:0] burst_slot;
  output [MLD_DMA_RUN_BEAT_W-1:0] burst_run_beat;
  output burst_run_end;
  output [7:0] burst_lanes;
  output gen_done;
  output [MLD_DMA_SLOT_W-1:0] gen_done_slot;
  output gen_busy;
  output gen_tag;

  // Transfer fields
  wire [15:0] xf_run = xf[MLD_XF_RUN_LSB+:16];
  wire unused_run_bits = &{1'b0, xf_run[1:0]};
  wire [15:0] xf_cnt0 = xf[MLD_XF_CNT0_LSB+:MLD_XF_CNT_W];
  wire [15:0] xf_cnt1 = xf[MLD_XF_CNT1_LSB+:MLD_XF_CNT_W];
  wire [15:0] xf_cnt2 = xf[MLD_XF_CNT2_LSB+:MLD_XF_CNT_W];
  wire xf_empty = (xf_run[15:2] == 14'd0) || (xf_cnt0 == 16'd0) || (xf_cnt1 == 16'd0) || (xf_cnt2 == 16'd0);

  // Merge back-to-back rows of 1, 2 or 4 beats into one run
  wire [AW-1:0] xf_mstr0 = {{(AW - MLD_XF_MSTR_W) {1'b0}}, xf[MLD_XF_MSTR0_LSB+:MLD_XF_MSTR_W]};
  wire [SPM_AW-1:0] xf_sstr0 = xf[MLD_XF_SSTR0_LSB+:SPM_AW];
  wire [AW-1:0] xf_run_wide = {{(AW - 16) {1'b0}}, xf_run};
  wire [31:0] xf_run_32 = {16'd0, xf_run};
  wire [31:0] xf_sstr0_32 = {{(32 - SPM_AW) {1'b0}}, xf_sstr0};
  wire row_whole = (xf_run[4:0] == 5'd0);
  wire row_1 = row_whole && (xf_run[15:5] == 11'd1);
  wire row_2 = row_whole && (xf_run[15:5] == 11'd2);
  wire row_4 = row_whole && (xf_run[15:5] == 11'd4);
  wire merge_fits = row_1 ? (xf_cnt0[15:12] == 4'd0) : row_2 ? (xf_cnt0[15:11] == 5'd0) : (xf_cnt0[15:10] == 6'd0);
  wire merge = (row_1 || row_2 || row_4) && merge_fits && (xf_mstr0 == xf_run_wide) && (xf_sstr0_32 == xf_run_32);
  wire [1:0] merge_per = row_1 ? MLD_DMA_PER_1 : row_2 ? MLD_DMA_PER_2 : MLD_DMA_PER_4;
  wire [MLD_DMA_RUN_BEATS_W-1:0] merge_beats = row_1 ? xf_cnt0[MLD_DMA_RUN_BEATS_W-1:0] :
      row_2 ? {xf_cnt0[MLD_DMA_RUN_BEATS_W-2:0], 1'b0} : {xf_cnt0[MLD_DMA_RUN_BEATS_W-3:0], 2'b00};
  wire [MLD_DMA_RUN_BEATS_W-1:0] plain_beats = xf_run[15:5] + {10'd0, (xf_run[4:2] != 3'd0)};

  reg active_q;
  reg tag_q;
  reg [MLD_DMA_SLOT_W-1:0] slot_q;
  reg [15:0] last0_q;
  reg [15:0] last1_q;
  reg [15:0] last2_q;
  reg [15:0] idx0_q;
  reg [15:0] idx1_q;
  reg [15:0] idx2_q;
  reg [AW-1:0] mstr0_q;
  reg [AW-1:0] mstr1_q;
  reg [AW-1:0] mstr2_q;
  reg [SPM_AW-1:0] sstr0_q;
  reg [SPM_AW-1:0] sstr1_q;
  reg [SPM_AW-1:0] sstr2_q;
  reg [AW-1:0] mcur_q;
  reg [AW-1:0] mrun_q;
  reg [AW-1:0] mset_q;
  reg [AW-1:0] mgrp_q;
  reg [SPM_AW-1:0] scur_q;
  reg [SPM_AW-1:0] srun_q;
  reg [SPM_AW-1:0] sset_q;
  reg [SPM_AW-1:0] sgrp_q;
  reg [MLD_DMA_RUN_BEATS_W-1:0] run_beats_q;
  reg [MLD_DMA_RUN_BEATS_W-1:0] left_q;
  reg [MLD_DMA_RUN_BEAT_W-1:0] run_beat_q;
  reg [7:0] run_lanes_q;

  reg out_valid_q;
  reg [AW-1:0] out_maddr_q;
  reg [SPM_AW-1:0] out_saddr_q;
  reg [MLD_DMA_LEN_W-1:0] out_len_q;
  reg [MLD_DMA_RUN_BEAT_W-1:0] out_run_beat_q;
  reg out_run_end_q;
  reg [7:0] out_lanes_q;
  reg finishing_q;
  reg [MLD_DMA_SLOT_W-1:0] out_slot_q;

  wire out_free = !out_valid_q || burst_ready;

  // Size the next burst: run remainder, 4 KiB page, 16 beats
  wire [7:0] page_left = 8'd128 - {1'b0, mcur_q[11:5]};
  reg [MLD_DMA_RUN_BEATS_W-1:0] len_beats;
  always @* begin
    len_beats = left_q;
    if ({4'd0, page_left} < len_beats) begin
      len_beats = {4'd0, page_left};
    end
    if (len_beats > 12'd16) begin
      len_beats = 12'd16;
    end
  end

  wire run_end = (len_beats == left_q);
  wire last_run = (idx0_q == last0_q) && (idx1_q == last1_q) && (idx2_q == last2_q);
  wire emit = active_q && !stop && out_free;
  wire [AW-1:0] step_bytes = {{(AW - MLD_DMA_RUN_BEATS_W - 5) {1'b0}}, len_beats, 5'd0};
  wire [1:0] run_per = run_beat_q[MLD_DMA_RUN_POS_W+:2];
  wire [MLD_DMA_RUN_POS_W-1:0] run_pos = run_beat_q[MLD_DMA_RUN_POS_W-1:0];
  wire [MLD_DMA_RUN_POS_W-1:0] run_beat_sum = run_pos + len_beats[MLD_DMA_RUN_POS_W-1:0];
  reg [MLD_DMA_RUN_POS_W-1:0] pos_next;
  always @* begin
    case (run_per)
      MLD_DMA_PER_1: pos_next = 2'd0;
      MLD_DMA_PER_2: pos_next = {1'b0, run_beat_sum[0]};
      default:       pos_next = run_beat_sum;
    endcase
  end

  // Candidate bases for the next run
  wire [AW-1:0] mnext0 = mrun_q + mstr0_q;
  wire [AW-1:0] mnext1 = mset_q + mstr1_q;
  wire [AW-1:0] mnext2 = mgrp_q + mstr2_q;
  wire [SPM_AW-1:0] snext0 = srun_q + sstr0_q;
  wire [SPM_AW-1:0] snext1 = sset_q + sstr1_q;
  wire [SPM_AW-1:0] snext2 = sgrp_q + sstr2_q;

  assign xf_ready = !active_q && !finishing_q;

  // Load a transfer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      finishing_q <= 1'b0;
      out_valid_q <= 1'b0;
      tag_q       <= 1'b0;
      slot_q      <= {MLD_DMA_SLOT_W{1'b0}};
    end else begin
      if (gen_done) begin
        finishing_q <= 1'b0;
      end

      if (burst_ready) begin
        out_valid_q <= 1'b0;
      end

      if (xf_valid && xf_ready) begin
        tag_q    <= xf[MLD_XF_TAG];
        slot_q   <= xf_slot;
        active_q    <= !xf_empty;
        finishing_q <= xf_empty;
      end else if (active_q && stop) begin
        active_q    <= 1'b0;
        finishing_q <= 1'b1;
      end else if (emit) begin
        out_valid_q <= 1'b1;
        if (run_end && last_run) begin
          active_q    <= 1'b0;
          finishing_q <= 1'b1;
        end
      end
    end
  end

  // Walk runs, sets and groups
  always @(posedge clk) begin
    if (xf_valid && xf_ready) begin
      last0_q     <= merge ? 16'd0 : xf_cnt0 - 1'b1;
      last1_q     <= xf_cnt1 - 1'b1;
      last2_q     <= xf_cnt2 - 1'b1;
      idx0_q      <= 16'd0;
      idx1_q      <= 16'd0;
      idx2_q      <= 16'd0;
      mstr0_q     <= xf_mstr0;
      mstr1_q     <= {{(AW - MLD_XF_MSTR_W) {1'b0}}, xf[MLD_XF_MSTR1_LSB+:MLD_XF_MSTR_W]};
      mstr2_q     <= {{(AW - MLD_XF_MSTR_W) {1'b0}}, xf[MLD_XF_MSTR2_LSB+:MLD_XF_MSTR_W]};
      sstr0_q     <= xf_sstr0;
      sstr1_q     <= xf[MLD_XF_SSTR1_LSB+:SPM_AW];
      sstr2_q     <= xf[MLD_XF_SSTR2_LSB+:SPM_AW];
      mcur_q      <= xf[MLD_XF_MBASE_LSB+:AW];
      mrun_q      <= xf[MLD_XF_MBASE_LSB+:AW];
      mset_q      <= xf[MLD_XF_MBASE_LSB+:AW];
      mgrp_q      <= xf[MLD_XF_MBASE_LSB+:AW];
      scur_q      <= xf[MLD_XF_SBASE_LSB+:SPM_AW];
      srun_q      <= xf[MLD_XF_SBASE_LSB+:SPM_AW];
      sset_q      <= xf[MLD_XF_SBASE_LSB+:SPM_AW];
      sgrp_q      <= xf[MLD_XF_SBASE_LSB+:SPM_AW];
      run_beats_q <= merge ? merge_beats : plain_beats;
      left_q      <= merge ? merge_beats : plain_beats;
      run_beat_q  <= {(merge ? merge_per : MLD_DMA_PER_4), {MLD_DMA_RUN_POS_W{1'b0}}};
      run_lanes_q <= (xf_run[4:2] == 3'd0) ? 8'hff : ~(8'hff << xf_run[4:2]);
    end else if (emit) begin
      out_slot_q     <= slot_q;
      out_maddr_q    <= mcur_q;
      out_saddr_q    <= scur_q;
      out_len_q      <= len_beats[MLD_DMA_LEN_W-1:0] - 1'b1;
      out_run_beat_q <= run_beat_q;
      out_run_end_q  <= run_end;
      out_lanes_q    <= run_end ? run_lanes_q : 8'hff;

      if (!run_end) begin
        mcur_q     <= mcur_q + step_bytes;
        scur_q     <= scur_q + step_bytes[SPM_AW-1:0];
        left_q     <= left_q - len_beats;
        run_beat_q <= {run_per, pos_next};
      end else begin
        left_q     <= run_beats_q;
        run_beat_q <= {run_per, {MLD_DMA_RUN_POS_W{1'b0}}};
        if (idx0_q != last0_q) begin
          idx0_q <= idx0_q + 1'b1;
          mrun_q <= mnext0;
          mcur_q <= mnext0;
          srun_q <= snext0;
          scur_q <= snext0;
        end else if (idx1_q != last1_q) begin
          idx0_q <= 16'd0;
          idx1_q <= idx1_q + 1'b1;
          mset_q <= mnext1;
          mrun_q <= mnext1;
          mcur_q <= mnext1;
          sset_q <= snext1;
          srun_q <= snext1;
          scur_q <= snext1;
        end else begin
          idx0_q <= 16'd0;
          idx1_q <= 16'd0;
          idx2_q <= idx2_q + 1'b1;
          mgrp_q <= mnext2;
          mset_q <= mnext2;
          mrun_q <= mnext2;
          mcur_q <= mnext2;
          sgrp_q <= snext2;
          sset_q <= snext2;
          srun_q <= snext2;
          scur_q <= snext2;
        end
      end
    end
  end

  assign burst_valid = out_valid_q;
  assign burst_maddr = out_maddr_q;
  assign burst_saddr = out_saddr_q;
  assign burst_len = out_len_q;
  assign burst_slot = out_slot_q;
  assign burst_run_beat = out_run_beat_q;
  assign burst_run_end = out_run_end_q;
  assign burst_lanes = out_lanes_q;
  // Report the end only after the last burst has left the output register
  assign gen_done = finishing_q && !out_valid_q;
  assign gen_done_slot = slot_q;
  assign gen_busy = active_q;
  assign gen_tag = tag_q;

endmodule
