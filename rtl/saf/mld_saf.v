// Safety monitor

module mld_saf (
    clk,
    rst_n,
    rcv_iss_valid,
    feed_iss_ready,
    rcv_iss_slot,
    rcv_iss_tile,
    cmd_vcfg,
    feed_row_valid,
    feed_row_tag,
    pea_res_valid,
    pea_res_valid_dup,
    pea_res_tag,
    acc_fin_valid,
    acc_fin_tag,
    vpu_row_valid,
    vpu_row_slot,
    vpu_wr_req_valid,
    spm_vwr_req_ready,
    vpu_wr_slot,
    chk_vrd_valid,
    chk_vrd_slot,
    vpu_tend_valid,
    vpu_tend_slot,
    m_axi_wvalid,
    m_axi_wready,
    dma_st_beats_valid,
    dma_st_beats,
    dma_st_id,
    dma_st_tag,
    cmd_st_exp_valid,
    cmd_st_exp_beats,
    cmd_st_exp_id,
    cmd_st_exp_tag,
    rcv_fatal,
    saf_tcnt_valid,
    saf_tcnt_slot,
    saf_tcnt_ok,
    saf_st_mismatch_valid,
    saf_st_mismatch_tag,
    saf_fatal,
    saf_nonfatal,
    saf_cause,
    alarm_fatal,
    alarm_fatal_n,
    alarm_nonfatal,
    alarm_nonfatal_n,
    alarm_cause
);
  parameter ROWS = 32;
  parameter DCOLS = 32;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_vpu_defs.vh"
  `include "mld_saf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ROWS_LOG = $clog2(ROWS);
  localparam integer ROWS_M1_INT = ROWS - 1;
  localparam [MLD_TC_KLEN_W-1:0] ROWS_M1 = ROWS_M1_INT[MLD_TC_KLEN_W-1:0];

  input clk;
  input rst_n;
  input rcv_iss_valid;
  input feed_iss_ready;
  input [MLD_SLOT_W-1:0] rcv_iss_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the fields that set the expected counts are read
  input [MLD_TC_W-1:0] rcv_iss_tile;
  input [2*MLD_VCFG_W-1:0] cmd_vcfg;
  input [MLD_RT_W-1:0] feed_row_tag;
  input [MLD_RT_W-1:0] pea_res_tag;
  input [MLD_RT_W-1:0] acc_fin_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input feed_row_valid;
  input pea_res_valid;
  input pea_res_valid_dup;
  input acc_fin_valid;
  input vpu_row_valid;
  input [MLD_SLOT_W-1:0] vpu_row_slot;
  input vpu_wr_req_valid;
  input spm_vwr_req_ready;
  input [MLD_SLOT_W-1:0] vpu_wr_slot;
  input chk_vrd_valid;
  input [MLD_SLOT_W-1:0] chk_vrd_slot;
  input vpu_tend_valid;
  input [MLD_SLOT_W-1:0] vpu_tend_slot;
  input m_axi_wvalid;
  input m_axi_wready;
  input dma_st_beats_valid;
  input [15:0] dma_st_beats;
  input [5:0] dma_st_id;
  input dma_st_tag;
  input cmd_st_exp_valid;
  input [15:0] cmd_st_exp_beats;
  input [5:0] cmd_st_exp_id;
  input cmd_st_exp_tag;
  input rcv_fatal;
  output saf_tcnt_valid;
  output [MLD_SLOT_W-1:0] saf_tcnt_slot;
  output saf_tcnt_ok;
  output saf_st_mismatch_valid;
  output saf_st_mismatch_tag;
  output saf_fatal;
  output saf_nonfatal;
  output [MLD_SAF_CAUSE_W-1:0] saf_cause;
  output alarm_fatal;
  output alarm_fatal_n;
  output alarm_nonfatal;
  output alarm_nonfatal_n;
  output [MLD_SAF_CAUSE_W-1:0] alarm_cause;

  integer s0;
  integer s1;
  integer s2;
  integer e;

  // Expected counts per slot
  reg [MLD_TC_KLEN_W:0] exp_pass_q[0:MLD_SLOTS-1];
  reg [9:0] exp_rows_q[0:MLD_SLOTS-1];
  reg [8:0] exp_data_q[0:MLD_SLOTS-1];
  reg [15:0] exp_wr_q[0:MLD_SLOTS-1];
  reg [MLD_SAF_CNT_W-1:0] exp_all_q[0:MLD_SLOTS-1];

  // Element counters per slot
  reg [MLD_SAF_CNT_W-1:0] cnt_feed_q[0:MLD_SLOTS-1];
  reg [MLD_SAF_CNT_W-1:0] cnt_pea_q[0:MLD_SLOTS-1];
  reg [MLD_SAF_CNT_W-1:0] cnt_fin_q[0:MLD_SLOTS-1];
  reg [MLD_SAF_CNT_W-1:0] cnt_row_q[0:MLD_SLOTS-1];
  reg [MLD_SAF_CNT_W-1:0] cnt_wr_q[0:MLD_SLOTS-1];
  reg [MLD_SLOTS-1:0] seen_vrd_q;
  reg [MLD_SLOTS-1:0] seen_tend_q;
  reg [MLD_SLOTS-1:0] sized_q;

  reg tcnt_valid_q;
  reg [MLD_SLOT_W-1:0] tcnt_slot_q;
  reg tcnt_ok_q;

  wire issue = rcv_iss_valid && feed_iss_ready;
  wire [MLD_SLOT_W-1:0] feed_slot = feed_row_tag[MLD_RT_SLOT_LSB+:MLD_SLOT_W];
  wire [MLD_SLOT_W-1:0] pea_slot = pea_res_tag[MLD_RT_SLOT_LSB+:MLD_SLOT_W];
  wire [MLD_SLOT_W-1:0] fin_slot = acc_fin_tag[MLD_RT_SLOT_LSB+:MLD_SLOT_W];
  wire wr_fire = vpu_wr_req_valid && spm_vwr_req_ready;

  // Expected counts from the issued record
  wire [MLD_TC_KLEN_W-1:0] iss_klen = rcv_iss_tile[MLD_TC_KLEN_LSB+:MLD_TC_KLEN_W];
  wire [8:0] iss_mrows = rcv_iss_tile[MLD_TC_MROWS_LSB+:MLD_TC_MROWS_W];
  wire [MLD_TC_KLEN_W:0] iss_ksum = {1'b0, iss_klen} + {1'b0, ROWS_M1};
  wire [MLD_TC_KLEN_W:0] iss_pass = iss_ksum >> ROWS_LOG;
  wire iss_int = (rcv_iss_tile[MLD_TC_FMTA_LSB+:MLD_FMT_W] == MLD_FMT_INT8);
  wire [2:0] iss_chk = !rcv_iss_tile[MLD_TC_CHKEN] ? 3'd0 : (iss_int ? 3'd3 : 3'd5);
  wire [2:0] iss_ofmt = rcv_iss_tile[MLD_TC_TAG] ?
      cmd_vcfg[MLD_VCFG_W+MLD_VC_OFMT_LSB+:MLD_VC_OFMT_W] : cmd_vcfg[MLD_VC_OFMT_LSB+:MLD_VC_OFMT_W];

  // Capture the record, then form the array row count a cycle later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s0 = 0; s0 < MLD_SLOTS; s0 = s0 + 1) begin
        exp_pass_q[s0] <= {(MLD_TC_KLEN_W + 1) {1'b0}};
        exp_rows_q[s0] <= 10'd0;
        exp_data_q[s0] <= 9'd0;
        exp_wr_q[s0]   <= 16'd0;
        exp_all_q[s0]  <= {MLD_SAF_CNT_W{1'b0}};
      end
      sized_q <= {MLD_SLOTS{1'b0}};
    end else begin
      for (s0 = 0; s0 < MLD_SLOTS; s0 = s0 + 1) begin
        if (!sized_q[s0]) begin
          exp_all_q[s0] <= exp_pass_q[s0] * exp_rows_q[s0];
          sized_q[s0]   <= 1'b1;
        end
      end
      if (issue) begin
        exp_pass_q[rcv_iss_slot] <= iss_pass;
        exp_rows_q[rcv_iss_slot] <= {1'b0, iss_mrows} + {7'd0, iss_chk};
        exp_data_q[rcv_iss_slot] <= iss_mrows;
        exp_wr_q[rcv_iss_slot]   <= mld_vpu_writes(rcv_iss_tile, iss_ofmt);
        sized_q[rcv_iss_slot]    <= 1'b0;
      end
    end
  end

  // Count elements at every tap
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s1 = 0; s1 < MLD_SLOTS; s1 = s1 + 1) begin
        cnt_feed_q[s1] <= {MLD_SAF_CNT_W{1'b0}};
        cnt_pea_q[s1]  <= {MLD_SAF_CNT_W{1'b0}};
        cnt_fin_q[s1]  <= {MLD_SAF_CNT_W{1'b0}};
        cnt_row_q[s1]  <= {MLD_SAF_CNT_W{1'b0}};
        cnt_wr_q[s1]   <= {MLD_SAF_CNT_W{1'b0}};
      end
    end else begin
      if (feed_row_valid) begin
        cnt_feed_q[feed_slot] <= cnt_feed_q[feed_slot] + 1'b1;
      end
      if (pea_res_valid) begin
        cnt_pea_q[pea_slot] <= cnt_pea_q[pea_slot] + 1'b1;
      end
      if (acc_fin_valid) begin
        cnt_fin_q[fin_slot] <= cnt_fin_q[fin_slot] + 1'b1;
      end
      if (vpu_row_valid) begin
        cnt_row_q[vpu_row_slot] <= cnt_row_q[vpu_row_slot] + 1'b1;
      end
      if (wr_fire) begin
        cnt_wr_q[vpu_wr_slot] <= cnt_wr_q[vpu_wr_slot] + 1'b1;
      end
      if (issue) begin
        cnt_feed_q[rcv_iss_slot] <= {MLD_SAF_CNT_W{1'b0}};
        cnt_pea_q[rcv_iss_slot]  <= {MLD_SAF_CNT_W{1'b0}};
        cnt_fin_q[rcv_iss_slot]  <= {MLD_SAF_CNT_W{1'b0}};
        cnt_row_q[rcv_iss_slot]  <= {MLD_SAF_CNT_W{1'b0}};
        cnt_wr_q[rcv_iss_slot]   <= {MLD_SAF_CNT_W{1'b0}};
      end
    end
  end

  // Pick a slot whose verdict and tile end are both in
  reg tcnt_any;
  reg [MLD_SLOT_W-1:0] tcnt_pick;
  reg tcnt_ok_d;
  always @* begin
    tcnt_any  = 1'b0;
    tcnt_pick = {MLD_SLOT_W{1'b0}};
    for (s2 = MLD_SLOTS - 1; s2 >= 0; s2 = s2 - 1) begin
      if (seen_vrd_q[s2] && seen_tend_q[s2]) begin
        tcnt_any  = 1'b1;
        tcnt_pick = s2[MLD_SLOT_W-1:0];
      end
    end
    tcnt_ok_d = (cnt_feed_q[tcnt_pick] == exp_all_q[tcnt_pick]) &&
        (cnt_pea_q[tcnt_pick] == exp_all_q[tcnt_pick]) &&
        (cnt_fin_q[tcnt_pick] == {{(MLD_SAF_CNT_W - 10) {1'b0}}, exp_rows_q[tcnt_pick]}) &&
        (cnt_row_q[tcnt_pick] == {{(MLD_SAF_CNT_W - 9) {1'b0}}, exp_data_q[tcnt_pick]}) &&
        (cnt_wr_q[tcnt_pick] == {{(MLD_SAF_CNT_W - 16) {1'b0}}, exp_wr_q[tcnt_pick]});
  end

  // Report one tile count result per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_vrd_q   <= {MLD_SLOTS{1'b0}};
      seen_tend_q  <= {MLD_SLOTS{1'b0}};
      tcnt_valid_q <= 1'b0;
      tcnt_slot_q  <= {MLD_SLOT_W{1'b0}};
      tcnt_ok_q    <= 1'b0;
    end else begin
      tcnt_valid_q <= tcnt_any;
      tcnt_slot_q  <= tcnt_pick;
      tcnt_ok_q    <= tcnt_ok_d;
      if (tcnt_any) begin
        seen_vrd_q[tcnt_pick]  <= 1'b0;
        seen_tend_q[tcnt_pick] <= 1'b0;
      end
      if (chk_vrd_valid) begin
        seen_vrd_q[chk_vrd_slot] <= 1'b1;
      end
      if (vpu_tend_valid) begin
        seen_tend_q[vpu_tend_slot] <= 1'b1;
      end
      if (issue) begin
        seen_vrd_q[rcv_iss_slot]  <= 1'b0;
        seen_tend_q[rcv_iss_slot] <= 1'b0;
      end
    end
  end

  assign saf_tcnt_valid = tcnt_valid_q;
  assign saf_tcnt_slot  = tcnt_slot_q;
  assign saf_tcnt_ok    = tcnt_ok_q;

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

  wire beat = m_axi_wvalid && m_axi_wready;
  wire cnt_open = st_valid_q[st_cptr_q] && (st_cnt_q[st_cptr_q] != st_exp_q[st_cptr_q]);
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
      if ((beat && cnt_last) || (st_valid_q[st_cptr_q] && !cnt_open) ||
          (dma_st_beats_valid && done_hit && (done_entry == st_cptr_q))) begin
        st_cptr_q <= st_cptr_q + 1'b1;
      end

      // Compare a finished store
      if (dma_st_beats_valid) begin
        st_mis_valid_q <= !done_ok;
        st_mis_tag_q   <= dma_st_tag;
        if (done_hit) begin
          st_valid_q[done_entry] <= 1'b0;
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

  // Compare the duplicated row valid
  reg rowdup_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rowdup_q <= 1'b0;
    end else begin
      rowdup_q <= (pea_res_valid != pea_res_valid_dup);
    end
  end

  // Alarm pairs from separate flops and the first cause
  reg fatal_q;
  reg fatal_n_q;
  reg nonfatal_q;
  reg nonfatal_n_q;
  reg nonfatal_pulse_q;
  reg [MLD_SAF_CAUSE_W-1:0] cause_q;

  wire fatal_req = rcv_fatal || rowdup_q;
  wire nonfatal_req = st_mis_valid_q || st_orphan_q || st_overflow_q;
  reg [MLD_SAF_CAUSE_W-1:0] cause_d;
  always @* begin
    if (rcv_fatal) begin
      cause_d = MLD_SAF_CAUSE_RCV;
    end else if (rowdup_q) begin
      cause_d = MLD_SAF_CAUSE_ROWDUP;
    end else if (st_mis_valid_q) begin
      cause_d = MLD_SAF_CAUSE_STCOUNT;
    end else begin
      cause_d = MLD_SAF_CAUSE_STORPHAN;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_q          <= 1'b0;
      fatal_n_q        <= 1'b1;
      nonfatal_q       <= 1'b0;
      nonfatal_n_q     <= 1'b1;
      nonfatal_pulse_q <= 1'b0;
      cause_q          <= MLD_SAF_CAUSE_NONE;
    end else begin
      nonfatal_pulse_q <= nonfatal_req;
      if (fatal_req) begin
        fatal_q   <= 1'b1;
        fatal_n_q <= 1'b0;
      end
      if (nonfatal_req) begin
        nonfatal_q   <= 1'b1;
        nonfatal_n_q <= 1'b0;
      end
      if ((fatal_req || nonfatal_req) && (cause_q == MLD_SAF_CAUSE_NONE)) begin
        cause_q <= cause_d;
      end
    end
  end

  assign alarm_fatal      = fatal_q;
  assign alarm_fatal_n    = fatal_n_q;
  assign alarm_nonfatal   = nonfatal_q;
  assign alarm_nonfatal_n = nonfatal_n_q;
  assign alarm_cause      = cause_q;
  assign saf_fatal        = fatal_q;
  assign saf_nonfatal     = nonfatal_pulse_q;
  assign saf_cause        = cause_q;

endmodule
