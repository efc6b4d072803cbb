// Store beat queue

module mld_saf_stq (
    clk,
    rst_n,
    m_axi_wvalid,
    m_axi_wready,
    dma_st_beats_valid,
    dma_st_beats,
    dma_st_id,
    dma_st_tag,
    dma_st_err,
    cmd_abort_valid,
    cmd_abort_tag,
    dma_abort_done,
    cmd_st_exp_valid,
    cmd_st_exp_beats,
    cmd_st_exp_id,
    cmd_st_exp_tag,
    saf_st_mismatch_valid,
    saf_st_mismatch_tag,
    st_orphan,
    st_overflow
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include carries constants this module does not need
  `include "mld_saf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input m_axi_wvalid;
  input m_axi_wready;
  input dma_st_beats_valid;
  input [15:0] dma_st_beats;
  input [5:0] dma_st_id;
  input dma_st_tag;
  input dma_st_err;
  input cmd_abort_valid;
  input cmd_abort_tag;
  input dma_abort_done;
  input cmd_st_exp_valid;
  input [15:0] cmd_st_exp_beats;
  input [5:0] cmd_st_exp_id;
  input cmd_st_exp_tag;
  output saf_st_mismatch_valid;
  output saf_st_mismatch_tag;
  output st_orphan;
  output st_overflow;

  integer e;
  integer drop;

  // Store expectations in the order of their write beats
  reg [MLD_SAF_STQ-1:0] st_valid_q;
  reg [5:0] st_id_q[0:MLD_SAF_STQ-1];
  reg [MLD_SAF_STQ-1:0] st_tag_q;
  reg [15:0] st_exp_q[0:MLD_SAF_STQ-1];
  reg [15:0] st_cnt_q[0:MLD_SAF_STQ-1];
  reg [MLD_SAF_STQ_W-1:0] st_tail_q;
  reg [MLD_SAF_STQ_W-1:0] st_cptr_q;
  reg st_mis_valid_q;
  reg st_mis_tag_q;
  reg st_orphan_q;
  reg st_overflow_q;
  reg abort_tag_q;

  wire beat = m_axi_wvalid && m_axi_wready;
  wire cnt_open = st_valid_q[st_cptr_q] && (st_cnt_q[st_cptr_q] != st_exp_q[st_cptr_q]);
  wire cnt_gap = !st_valid_q[st_cptr_q] && (st_cptr_q != st_tail_q);
  wire cnt_last = cnt_open && (st_cnt_q[st_cptr_q] + 16'd1 == st_exp_q[st_cptr_q]);

  // Match a finished store with the oldest entry of the same id and tag
  reg done_hit;
  reg [MLD_SAF_STQ_W-1:0] done_entry;
  reg [MLD_SAF_STQ_W-1:0] probe;
  always @* begin
    done_hit   = 1'b0;
    done_entry = {MLD_SAF_STQ_W{1'b0}};
    for (e = MLD_SAF_STQ - 1; e >= 0; e = e - 1) begin
      probe = st_cptr_q + e[MLD_SAF_STQ_W-1:0];
      if (st_valid_q[probe] && (st_id_q[probe] == dma_st_id) && (st_tag_q[probe] == dma_st_tag)) begin
        done_hit   = 1'b1;
        done_entry = probe;
      end
    end
  end
  wire done_ok = done_hit && (st_cnt_q[done_entry] == st_exp_q[done_entry]) &&
      (dma_st_beats == st_exp_q[done_entry]);

  // Take the tag of an abort, whose entries leave once mld_dma has drained it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_tag_q <= 1'b0;
    end else if (cmd_abort_valid) begin
      abort_tag_q <= cmd_abort_tag;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid_q <= {MLD_SAF_STQ{1'b0}};
      st_tag_q   <= {MLD_SAF_STQ{1'b0}};
      for (e = 0; e < MLD_SAF_STQ; e = e + 1) begin
        st_id_q[e]  <= 6'd0;
        st_exp_q[e] <= 16'd0;
        st_cnt_q[e] <= 16'd0;
      end
      st_tail_q      <= {MLD_SAF_STQ_W{1'b0}};
      st_cptr_q      <= {MLD_SAF_STQ_W{1'b0}};
      st_mis_valid_q <= 1'b0;
      st_mis_tag_q   <= 1'b0;
      st_orphan_q    <= 1'b0;
      st_overflow_q  <= 1'b0;
    end else begin
      st_mis_valid_q <= 1'b0;
      st_orphan_q    <= 1'b0;
      st_overflow_q  <= 1'b0;

      // Count a beat into the open store
      if (beat && cnt_open) begin
        st_cnt_q[st_cptr_q] <= st_cnt_q[st_cptr_q] + 16'd1;
      end

      // Retire a status write on its last beat, because mld_dma reports only stores
      if (beat && cnt_last && (st_id_q[st_cptr_q] == MLD_SAF_STATUS_ID)) begin
        st_valid_q[st_cptr_q] <= 1'b0;
      end
      if (beat && !cnt_open) begin
        st_orphan_q <= 1'b1;
      end
      if ((beat && cnt_last) || (st_valid_q[st_cptr_q] && !cnt_open) || cnt_gap ||
          (dma_st_beats_valid && done_hit && (done_entry == st_cptr_q))) begin
        st_cptr_q <= st_cptr_q + 1'b1;
      end

      // Compare a finished store
      // A store that ended with a bus error is not compared, because its job already ends
      // with the error code and the bursts after the error are never sent.
      if (dma_st_beats_valid) begin
        st_mis_valid_q <= !done_ok && !(done_hit && dma_st_err);
        st_mis_tag_q   <= dma_st_tag;
        if (done_hit) begin
          st_valid_q[done_entry] <= 1'b0;
        end
      end

      // Drop the entries of a drained abort, whose transfers left without a report
      if (dma_abort_done) begin
        for (drop = 0; drop < MLD_SAF_STQ; drop = drop + 1) begin
          if (st_tag_q[drop] == abort_tag_q) begin
            st_valid_q[drop] <= 1'b0;
          end
        end
      end

      // Queue an expectation
      if (cmd_st_exp_valid) begin
        if (st_valid_q[st_tail_q]) begin
          st_overflow_q <= 1'b1;
        end else begin
          st_valid_q[st_tail_q] <= 1'b1;
          st_id_q[st_tail_q]    <= cmd_st_exp_id;
          st_tag_q[st_tail_q]   <= cmd_st_exp_tag;
          st_exp_q[st_tail_q]   <= cmd_st_exp_beats;
          st_cnt_q[st_tail_q]   <= 16'd0;
          st_tail_q             <= st_tail_q + 1'b1;
        end
      end
    end
  end

  assign saf_st_mismatch_valid = st_mis_valid_q;
  assign saf_st_mismatch_tag   = st_mis_tag_q;
  assign st_orphan             = st_orphan_q;
  assign st_overflow           = st_overflow_q;

endmodule
