// Store beat queue

module mld_saf_stq (
    clk,
    rst_n,
    wr_alloc_valid,
    wr_alloc_status,
    wr_alloc_slot,
    wr_alloc_len,
    tag_stop,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wlast,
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
  // The shared includes carry constants this module does not need
  `include "mld_dma_defs.vh"
  `include "mld_saf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input wr_alloc_valid;
  input wr_alloc_status;
  input [MLD_DMA_SLOT_W-1:0] wr_alloc_slot;
  input [MLD_DMA_LEN_W-1:0] wr_alloc_len;
  input [1:0] tag_stop;
  input m_axi_wvalid;
  input m_axi_wready;
  input m_axi_wlast;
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
  integer ci;
  integer oi;
  integer si;
  integer di;
  integer bi;
  integer drop;

  // Store expectations in announcement order
  reg [MLD_SAF_STQ-1:0] st_valid_q;
  reg [MLD_SAF_STQ-1:0] st_open_q;
  reg [MLD_SAF_STQ-1:0] st_bound_q;
  reg [MLD_SAF_STQ-1:0] st_tag_q;
  reg [5:0] st_id_q[0:MLD_SAF_STQ-1];
  reg [15:0] st_exp_q[0:MLD_SAF_STQ-1];
  reg [15:0] st_left_q[0:MLD_SAF_STQ-1];
  reg [15:0] st_cnt_q[0:MLD_SAF_STQ-1];
  reg [MLD_DMA_SLOT_W-1:0] st_slot_q[0:MLD_SAF_STQ-1];
  reg [MLD_SAF_STQ_W-1:0] st_tail_q;

  // Issued write bursts in AW order, each with the entry it belongs to
  reg [MLD_SAF_STB-1:0] bu_owned_q;
  reg [MLD_SAF_STB-1:0] bu_status_q;
  reg [MLD_SAF_STQ_W-1:0] bu_entry_q[0:MLD_SAF_STB-1];
  reg [MLD_SAF_STB_W-1:0] bu_head_q;
  reg [MLD_SAF_STB_W-1:0] bu_tail_q;
  reg [MLD_SAF_STB_W:0] bu_count_q;

  reg st_mis_valid_q;
  reg st_mis_tag_q;
  reg st_orphan_q;
  reg st_overflow_q;
  reg abort_tag_q;

  // Classify the entries
  reg [MLD_SAF_STQ-1:0] st_status;
  reg [MLD_SAF_STQ-1:0] st_stopped;
  reg [MLD_SAF_STQ-1:0] st_fill;
  wire [15:0] alloc_beats = {{(16 - MLD_DMA_LEN_W) {1'b0}}, wr_alloc_len} + 16'd1;
  always @* begin
    for (ci = 0; ci < MLD_SAF_STQ; ci = ci + 1) begin
      st_status[ci]  = st_id_q[ci] == MLD_SAF_STATUS_ID;
      st_stopped[ci] = tag_stop[st_tag_q[ci]];
      st_fill[ci]    = st_left_q[ci] <= alloc_beats;
    end
  end
  wire [MLD_SAF_STQ-1:0] st_ready = st_open_q & ~st_stopped;
  wire [MLD_SAF_STQ-1:0] sts_ready = st_valid_q & st_status;

  // Give an issued burst to the oldest entry that still takes bursts
  reg own_hit;
  reg [MLD_SAF_STQ_W-1:0] own_entry;
  reg [MLD_SAF_STQ_W-1:0] own_probe;
  always @* begin
    own_hit   = 1'b0;
    own_entry = {MLD_SAF_STQ_W{1'b0}};
    for (oi = MLD_SAF_STQ - 1; oi >= 0; oi = oi - 1) begin
      own_probe = st_tail_q + oi[MLD_SAF_STQ_W-1:0];
      if (st_ready[own_probe]) begin
        own_hit   = 1'b1;
        own_entry = own_probe;
      end
    end
  end
  wire own_slot_bad = st_bound_q[own_entry] && (st_slot_q[own_entry] != wr_alloc_slot);
  wire alloc_bad = wr_alloc_valid && !wr_alloc_status && (!own_hit || own_slot_bad);
  wire alloc_take = wr_alloc_valid && !wr_alloc_status && own_hit;

  // Find the oldest status write, which mld_cmd may announce after mld_dma has issued it
  reg sts_hit;
  reg [MLD_SAF_STQ_W-1:0] sts_entry;
  reg [MLD_SAF_STQ_W-1:0] sts_probe;
  always @* begin
    sts_hit   = 1'b0;
    sts_entry = {MLD_SAF_STQ_W{1'b0}};
    for (si = MLD_SAF_STQ - 1; si >= 0; si = si - 1) begin
      sts_probe = st_tail_q + si[MLD_SAF_STQ_W-1:0];
      if (sts_ready[sts_probe]) begin
        sts_hit   = 1'b1;
        sts_entry = sts_probe;
      end
    end
  end

  // Count a W beat into the entry of the oldest unfinished burst
  // A burst ends on WLAST rather than on its AW length, so a lost beat leaves only its own store
  // short and no later burst out of step.
  wire beat = m_axi_wvalid && m_axi_wready;
  wire bu_any = bu_count_q != {(MLD_SAF_STB_W + 1) {1'b0}};
  wire bu_full = bu_count_q[MLD_SAF_STB_W];
  wire beat_status = bu_status_q[bu_head_q];
  wire [MLD_SAF_STQ_W-1:0] beat_entry = beat_status ? sts_entry : bu_entry_q[bu_head_q];
  wire beat_owned = beat_status ? sts_hit : bu_owned_q[bu_head_q];
  wire beat_room = bu_any && beat_owned && st_valid_q[beat_entry] &&
      (st_cnt_q[beat_entry] != st_exp_q[beat_entry]);
  wire beat_count = beat && beat_room;
  wire beat_pop = beat && bu_any && m_axi_wlast;
  wire beat_bad = beat && !beat_room;
  wire bu_push = wr_alloc_valid && (!bu_full || beat_pop);

  // Match a finished store with the oldest entry of the same id and tag
  reg done_hit;
  reg [MLD_SAF_STQ_W-1:0] done_entry;
  reg [MLD_SAF_STQ_W-1:0] done_probe;
  always @* begin
    done_hit   = 1'b0;
    done_entry = {MLD_SAF_STQ_W{1'b0}};
    for (di = MLD_SAF_STQ - 1; di >= 0; di = di - 1) begin
      done_probe = st_tail_q + di[MLD_SAF_STQ_W-1:0];
      if (st_valid_q[done_probe] && (st_id_q[done_probe] == dma_st_id) && (st_tag_q[done_probe] == dma_st_tag)) begin
        done_hit   = 1'b1;
        done_entry = done_probe;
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

  // Burst queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bu_owned_q  <= {MLD_SAF_STB{1'b0}};
      bu_status_q <= {MLD_SAF_STB{1'b0}};
      for (bi = 0; bi < MLD_SAF_STB; bi = bi + 1) begin
        bu_entry_q[bi] <= {MLD_SAF_STQ_W{1'b0}};
      end
      bu_head_q  <= {MLD_SAF_STB_W{1'b0}};
      bu_tail_q  <= {MLD_SAF_STB_W{1'b0}};
      bu_count_q <= {(MLD_SAF_STB_W + 1) {1'b0}};
    end else begin
      if (beat_pop) begin
        bu_head_q <= bu_head_q + 1'b1;
      end
      if (bu_push) begin
        bu_owned_q[bu_tail_q]  <= own_hit;
        bu_status_q[bu_tail_q] <= wr_alloc_status;
        bu_entry_q[bu_tail_q]  <= own_entry;
        bu_tail_q              <= bu_tail_q + 1'b1;
      end
      bu_count_q <= bu_count_q + {{MLD_SAF_STB_W{1'b0}}, bu_push} - {{MLD_SAF_STB_W{1'b0}}, beat_pop};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid_q <= {MLD_SAF_STQ{1'b0}};
      st_open_q  <= {MLD_SAF_STQ{1'b0}};
      st_bound_q <= {MLD_SAF_STQ{1'b0}};
      st_tag_q   <= {MLD_SAF_STQ{1'b0}};
      for (e = 0; e < MLD_SAF_STQ; e = e + 1) begin
        st_id_q[e]   <= 6'd0;
        st_exp_q[e]  <= 16'd0;
        st_left_q[e] <= 16'd0;
        st_cnt_q[e]  <= 16'd0;
        st_slot_q[e] <= {MLD_DMA_SLOT_W{1'b0}};
      end
      st_tail_q      <= {MLD_SAF_STQ_W{1'b0}};
      st_mis_valid_q <= 1'b0;
      st_mis_tag_q   <= 1'b0;
      st_orphan_q    <= 1'b0;
      st_overflow_q  <= 1'b0;
    end else begin
      st_mis_valid_q <= 1'b0;
      st_orphan_q    <= beat_bad || alloc_bad;
      st_overflow_q  <= (cmd_st_exp_valid && st_valid_q[st_tail_q]) || (wr_alloc_valid && !bu_push);

      // Count the beat, and retire a status write on its beat because mld_dma reports only stores
      if (beat_count) begin
        st_cnt_q[beat_entry] <= st_cnt_q[beat_entry] + 16'd1;
        if (st_status[beat_entry] && (st_cnt_q[beat_entry] + 16'd1 == st_exp_q[beat_entry])) begin
          st_valid_q[beat_entry] <= 1'b0;
        end
      end

      // Take an issued burst off its entry's announced beats
      if (alloc_take) begin
        st_left_q[own_entry]  <= st_left_q[own_entry] - alloc_beats;
        st_bound_q[own_entry] <= 1'b1;
        st_slot_q[own_entry]  <= wr_alloc_slot;
      end

      // Close a filled entry and the entries of a stopped tag
      // mld_dma cuts short or drops every transfer of a stopped tag that has not issued all its
      // bursts, so such an entry takes no further burst.
      st_open_q <= st_open_q & ~st_stopped & ~({{(MLD_SAF_STQ - 1) {1'b0}}, alloc_take && st_fill[own_entry]} << own_entry);

      // Compare a finished store
      // A store that ended with a bus error is not compared, because its job already ends with
      // the error code and mld_dma issues none of its bursts after the error.
      if (dma_st_beats_valid) begin
        st_mis_valid_q <= !done_ok && !(done_hit && dma_st_err);
        st_mis_tag_q   <= dma_st_tag;
        if (done_hit) begin
          st_valid_q[done_entry] <= 1'b0;
          st_open_q[done_entry]  <= 1'b0;
        end
      end

      // Drop the store entries of a drained abort, whose transfers left without a report
      if (dma_abort_done) begin
        for (drop = 0; drop < MLD_SAF_STQ; drop = drop + 1) begin
          if ((st_tag_q[drop] == abort_tag_q) && !st_status[drop]) begin
            st_valid_q[drop] <= 1'b0;
            st_open_q[drop]  <= 1'b0;
          end
        end
      end

      // Queue an expectation, closed at once when mld_dma will drop it
      // A status write takes no burst, because its beat goes to the oldest status entry.
      if (cmd_st_exp_valid && !st_valid_q[st_tail_q]) begin
        st_valid_q[st_tail_q] <= 1'b1;
        st_open_q[st_tail_q] <= (cmd_st_exp_beats != 16'd0) && !tag_stop[cmd_st_exp_tag] &&
            (cmd_st_exp_id != MLD_SAF_STATUS_ID);
        st_bound_q[st_tail_q] <= 1'b0;
        st_id_q[st_tail_q] <= cmd_st_exp_id;
        st_tag_q[st_tail_q] <= cmd_st_exp_tag;
        st_exp_q[st_tail_q] <= cmd_st_exp_beats;
        st_left_q[st_tail_q] <= cmd_st_exp_beats;
        st_cnt_q[st_tail_q] <= 16'd0;
        st_tail_q <= st_tail_q + 1'b1;
      end
    end
  end

  assign saf_st_mismatch_valid = st_mis_valid_q;
  assign saf_st_mismatch_tag   = st_mis_tag_q;
  assign st_orphan             = st_orphan_q;
  assign st_overflow           = st_overflow_q;

endmodule
