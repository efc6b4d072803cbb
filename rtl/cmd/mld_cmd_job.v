// Job sequencer

module mld_cmd_job (
    clk,
    rst_n,
    reg_enable,
    reg_ring_base,
    reg_ring_size,
    reg_ring_head,
    reg_wdog_default,
    fet_start,
    fet_addr,
    fet_busy,
    val_done,
    val_code,
    val_job,
    plan_start,
    plan_tag,
    plan_busy,
    plan_done,
    plan_quiet,
    plan_xf_hold,
    plan_tile_hold,
    plan_abort,
    plan_clear,
    plan_fatal,
    dma_xf_done_valid,
    dma_xf_done_tag,
    dma_xf_done_err,
    dma_xf_done_addr,
    rcv_job_err_valid,
    rcv_job_err_tag,
    rcv_job_err_code,
    rcv_job_err_addr,
    saf_st_mismatch_valid,
    saf_st_mismatch_tag,
    rcv_fatal,
    saf_fatal,
    rel_valid,
    rel_tag,
    rel_class,
    rcv_cnt_retry,
    ecc_count,
    cmd_abort_valid,
    cmd_abort_tag,
    dma_abort_done,
    ann_full,
    job_sts_claim,
    sts_tag,
    cmd_sts_req_valid,
    dma_sts_req_ready,
    cmd_sts_req_addr,
    cmd_sts_req_data,
    cmd_sts_req_strb,
    dma_sts_done_valid,
    dma_sts_done_err,
    job_rec0,
    job_rec1,
    job_ring_tail,
    job_busy,
    job_count,
    job_fatal,
    job_end_valid,
    job_end_code,
    job_end_addr,
    job_end_index,
    job_end_irq,
    cmd_job_active,
    cmd_job_state,
    cmd_abort_valid_dup,
    cmd_sts_req_valid_dup
);

  parameter ROWS = 32;
  parameter AW = 40;

  // The includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_cmd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input reg_enable;
  input [AW-1:0] reg_ring_base;
  input [15:0] reg_ring_size;
  input [15:0] reg_ring_head;
  input [31:0] reg_wdog_default;
  output reg fet_start;
  output reg [AW-1:0] fet_addr;
  input fet_busy;
  input val_done;
  input [7:0] val_code;
  input [MLD_JR_W-1:0] val_job;
  output reg plan_start;
  output reg plan_tag;
  input plan_busy;
  input [1:0] plan_done;
  input [1:0] plan_quiet;
  input [1:0] plan_xf_hold;
  input [1:0] plan_tile_hold;
  output [1:0] plan_abort;
  output reg [1:0] plan_clear;
  output plan_fatal;
  input dma_xf_done_valid;
  input dma_xf_done_tag;
  input [7:0] dma_xf_done_err;
  input [AW-1:0] dma_xf_done_addr;
  input rcv_job_err_valid;
  input rcv_job_err_tag;
  input [7:0] rcv_job_err_code;
  input [AW-1:0] rcv_job_err_addr;
  input saf_st_mismatch_valid;
  input saf_st_mismatch_tag;
  input rcv_fatal;
  input saf_fatal;
  input rel_valid;
  input rel_tag;
  input [MLD_VC_W-1:0] rel_class;
  // Retries and corrections are counted per job in mld_cmd, which has their tags. The ports stay,
  // because the mld_saf shadow of this module is wired to them.
  /* verilator lint_off UNUSEDSIGNAL */
  input rcv_cnt_retry;
  input [7:0] ecc_count;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg cmd_abort_valid;
  output reg cmd_abort_tag;
  input dma_abort_done;
  input ann_full;
  output job_sts_claim;
  output sts_tag;
  output reg cmd_sts_req_valid;
  input dma_sts_req_ready;
  output reg [AW-1:0] cmd_sts_req_addr;
  output reg [255:0] cmd_sts_req_data;
  output [31:0] cmd_sts_req_strb;
  input dma_sts_done_valid;
  input [7:0] dma_sts_done_err;
  output [MLD_JR_W-1:0] job_rec0;
  output [MLD_JR_W-1:0] job_rec1;
  output [15:0] job_ring_tail;
  output job_busy;
  output [1:0] job_count;
  output job_fatal;
  output reg job_end_valid;
  output reg [7:0] job_end_code;
  output reg [AW-1:0] job_end_addr;
  output reg [15:0] job_end_index;
  output reg job_end_irq;
  output [1:0] cmd_job_active;
  output [7:0] cmd_job_state;
  output cmd_abort_valid_dup;
  output cmd_sts_req_valid_dup;

  // Per-slot job state, indexed by tag
  reg [MLD_JS_W-1:0] st[0:1];
  reg [MLD_JR_W-1:0] rec[0:1];
  reg [15:0] index[0:1];
  reg [AW-1:0] dsc_addr[0:1];
  reg [7:0] code[0:1];
  reg [AW-1:0] eaddr[0:1];
  reg [31:0] cnt_tiles[0:1];
  reg [31:0] cnt_dexc[0:1];
  reg abort_sent[0:1];
  reg [31:0] wdog[0:1];
  reg [31:0] drain[0:1];

  // Ring order counters; a job's tag is bit 0 of its sequence number
  reg [2:0] fseq;
  reg [2:0] pseq;
  reg [2:0] rseq;
  reg [15:0] fptr;
  reg [15:0] tail;
  reg fatal;
  reg abort_busy;
  reg sts_wait;

  wire ftag = fseq[0];
  wire ptag = pseq[0];
  wire rtag = rseq[0];
  wire [2:0] in_engine = fseq - rseq;
  wire [2:0] unplanned = fseq - pseq;

  assign job_rec0 = rec[0];
  assign job_rec1 = rec[1];
  assign job_ring_tail = tail;
  assign job_count = in_engine[1:0];
  assign job_busy = in_engine != 3'd0;
  assign job_fatal = fatal;
  assign plan_fatal = fatal;
  assign cmd_sts_req_strb = 32'hFFFF_FFFF;
  assign sts_tag = rtag;

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_slot_out
      assign plan_abort[g] = st[g] == MLD_JS_ABORT || st[g] == MLD_JS_DRAIN;
      assign cmd_job_active[g] = st[g] == MLD_JS_RUN || st[g] == MLD_JS_ABORT || st[g] == MLD_JS_DRAIN;
    end
  endgenerate

  assign cmd_job_state = {abort_busy, sts_wait, st[1], st[0]};

  // Check ring geometry
  wire size_pow2 = reg_ring_size >= 16'd2 && reg_ring_size <= 16'd32768 &&
                   (reg_ring_size & (reg_ring_size - 16'd1)) == 16'd0;
  wire [15:0] ring_mask = reg_ring_size - 16'd1;
  wire any_load = st[0] == MLD_JS_LOAD || st[1] == MLD_JS_LOAD;
  wire can_fetch = reg_enable && size_pow2 && !fatal && in_engine < 3'd2 && !fet_busy && !any_load &&
                   ((reg_ring_head & ring_mask) != fptr) && !fet_start;

  // Collect datapath errors per tag
  reg [7:0] err_code[0:1];
  reg [AW-1:0] err_addr[0:1];
  reg err_hit[0:1];
  integer t0;
  integer t1;
  integer t2;
  always @(*) begin
    for (t0 = 0; t0 < 2; t0 = t0 + 1) begin
      err_hit[t0]  = 1'b0;
      err_code[t0] = 8'hFF;
      err_addr[t0] = {AW{1'b0}};
      if (saf_st_mismatch_valid && saf_st_mismatch_tag == t0[0]) begin
        err_hit[t0]  = 1'b1;
        err_code[t0] = MLD_ERR_STCOUNT;
      end
      if (rcv_job_err_valid && rcv_job_err_tag == t0[0] && rcv_job_err_code <= err_code[t0]) begin
        err_hit[t0]  = 1'b1;
        err_code[t0] = rcv_job_err_code;
        err_addr[t0] = rcv_job_err_addr;
      end
      if (dma_xf_done_valid && dma_xf_done_err != 8'd0 && dma_xf_done_tag == t0[0] &&
          dma_xf_done_err <= err_code[t0]) begin
        err_hit[t0]  = 1'b1;
        err_code[t0] = dma_xf_done_err;
        err_addr[t0] = dma_xf_done_addr;
      end
    end
  end

  // Tiles of an aborted job still drain through the datapath and write its staging buffers. Hold
  // the tag for a bound of four slots of passes of at least 64 rows, because no unit reports the
  // end of the drain.
  reg [31:0] drain_bound  [0:1];
  reg [ 3:0] drain_shift;
  reg [15:0] drain_passes;
  always @(*) begin
    for (t1 = 0; t1 < 2; t1 = t1 + 1) begin
      drain_passes = (rec[t1][MLD_JR_K_LSB+:16] >> $clog2(ROWS)) + 16'd5;
      drain_shift = rec[t1][MLD_JR_MTLOG_LSB+:4] < 4'd6 ? 4'd9 : rec[t1][MLD_JR_MTLOG_LSB+:4] + 4'd3;
      drain_bound[t1] = ({16'd0, drain_passes} << drain_shift) + 32'd4096;
    end
  end

  // Assemble the oldest job's status record
  wire [MLD_JR_W-1:0] rrec = rec[rtag];

  // Claim the write port for a status record; the planner holds new stores in this cycle
  wire sts_turn = in_engine != 3'd0 && st[rtag] == MLD_JS_END && !sts_wait && !ann_full;
  assign job_sts_claim = sts_turn && rrec[MLD_JR_STSOK];
  // Leave words 5 and 7 to mld_cmd
  wire [255:0] sts_data = {
    32'd0,
    cnt_dexc[rtag],
    32'd0,
    cnt_tiles[rtag],
    {(64 - AW) {1'b0}},
    eaddr[rtag],
    rrec[MLD_JR_COOKIE_LSB+:32],
    index[rtag],
    7'd0,
    1'b1,
    code[rtag]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t2 = 0; t2 < 2; t2 = t2 + 1) begin
        st[t2] <= MLD_JS_EMPTY;
        rec[t2] <= {MLD_JR_W{1'b0}};
        index[t2] <= 16'd0;
        dsc_addr[t2] <= {AW{1'b0}};
        code[t2] <= 8'd0;
        eaddr[t2] <= {AW{1'b0}};
        cnt_tiles[t2] <= 32'd0;
        cnt_dexc[t2] <= 32'd0;
        abort_sent[t2] <= 1'b0;
        wdog[t2] <= 32'd0;
        drain[t2] <= 32'd0;
      end
      fseq <= 3'd0;
      pseq <= 3'd0;
      rseq <= 3'd0;
      fptr <= 16'd0;
      tail <= 16'd0;
      fatal <= 1'b0;
      abort_busy <= 1'b0;
      sts_wait <= 1'b0;
      fet_start <= 1'b0;
      fet_addr <= {AW{1'b0}};
      plan_start <= 1'b0;
      plan_tag <= 1'b0;
      plan_clear <= 2'b00;
      cmd_abort_valid <= 1'b0;
      cmd_abort_tag <= 1'b0;
      cmd_sts_req_valid <= 1'b0;
      cmd_sts_req_addr <= {AW{1'b0}};
      cmd_sts_req_data <= 256'd0;
      job_end_valid <= 1'b0;
      job_end_code <= 8'd0;
      job_end_addr <= {AW{1'b0}};
      job_end_index <= 16'd0;
      job_end_irq <= 1'b0;
    end else begin
      fet_start <= 1'b0;
      plan_start <= 1'b0;
      plan_clear <= 2'b00;
      cmd_abort_valid <= 1'b0;
      job_end_valid <= 1'b0;
      if (rcv_fatal || saf_fatal) fatal <= 1'b1;

      // Fetch the next slot of the ring
      if (can_fetch) begin
        fet_start <= 1'b1;
        fet_addr <= reg_ring_base + ({{(AW - 16) {1'b0}}, fptr} << 7);
        st[ftag] <= MLD_JS_LOAD;
        index[ftag] <= fptr;
        dsc_addr[ftag] <= reg_ring_base + ({{(AW - 16) {1'b0}}, fptr} << 7);
        code[ftag] <= 8'd0;
        eaddr[ftag] <= {AW{1'b0}};
        cnt_tiles[ftag] <= 32'd0;
        cnt_dexc[ftag] <= 32'd0;
        abort_sent[ftag] <= 1'b0;
        fptr <= (fptr + 16'd1) & ring_mask;
        fseq <= fseq + 3'd1;
      end

      // Take the validator verdict
      for (t2 = 0; t2 < 2; t2 = t2 + 1) begin
        if (st[t2] == MLD_JS_LOAD && val_done) begin
          rec[t2] <= val_job;
          if (val_code != MLD_ERR_NONE) begin
            st[t2] <= MLD_JS_END;
            code[t2] <= val_code;
            eaddr[t2] <= dsc_addr[t2];
          end else if (fatal) begin
            st[t2]   <= MLD_JS_END;
            code[t2] <= MLD_ERR_FATAL;
          end else begin
            st[t2] <= MLD_JS_READY;
          end
        end
      end

      // Hand jobs to the planner in ring order; a barrier waits for every older job to retire
      if (unplanned != 3'd0) begin
        if (st[ptag] == MLD_JS_END) begin
          pseq <= pseq + 3'd1;
        end else if (st[ptag] == MLD_JS_READY && fatal) begin
          st[ptag] <= MLD_JS_END;
          code[ptag] <= MLD_ERR_FATAL;
          pseq <= pseq + 3'd1;
        end else if (st[ptag] == MLD_JS_READY && !plan_busy && !plan_start &&
                     (!rec[ptag][MLD_JR_FLAGS_LSB+MLD_JF_BARRIER] || rseq == pseq)) begin
          st[ptag] <= MLD_JS_RUN;
          wdog[ptag] <= rec[ptag][MLD_JR_WDOG_LSB+:32] != 32'd0 ? rec[ptag][MLD_JR_WDOG_LSB+:32] : reg_wdog_default;
          plan_start <= 1'b1;
          plan_tag <= ptag;
          pseq <= pseq + 3'd1;
        end
      end

      // Finish, fail or time out running jobs
      for (t2 = 0; t2 < 2; t2 = t2 + 1) begin
        if (st[t2] == MLD_JS_RUN) begin
          wdog[t2] <= wdog[t2] - 32'd1;
          if (err_hit[t2] || fatal || wdog[t2] == 32'd1) begin
            st[t2] <= MLD_JS_ABORT;
            code[t2] <= err_hit[t2] ? err_code[t2] : (fatal ? MLD_ERR_FATAL : MLD_ERR_WATCHDOG);
            eaddr[t2] <= err_hit[t2] ? err_addr[t2] : {AW{1'b0}};
          end else if (plan_done[t2]) begin
            st[t2] <= MLD_JS_END;
          end
        end
        if (st[t2] == MLD_JS_DRAIN) begin
          drain[t2] <= drain[t2] - 32'd1;
          if ((plan_quiet[t2] && drain[t2] == 32'd0) || fatal) st[t2] <= MLD_JS_END;
        end
      end

      // Abort one tag at a time because the answer carries no tag, and only once the planner holds
      // no transfer or tile of that tag, so that nothing of the job arrives after the abort
      if (!abort_busy) begin
        if (st[0] == MLD_JS_ABORT && !abort_sent[0] && !plan_xf_hold[0] && (fatal || !plan_tile_hold[0])) begin
          cmd_abort_valid <= 1'b1;
          cmd_abort_tag <= 1'b0;
          abort_sent[0] <= 1'b1;
          abort_busy <= 1'b1;
        end else if (st[1] == MLD_JS_ABORT && !abort_sent[1] && !plan_xf_hold[1] &&
                     (fatal || !plan_tile_hold[1])) begin
          cmd_abort_valid <= 1'b1;
          cmd_abort_tag <= 1'b1;
          abort_sent[1] <= 1'b1;
          abort_busy <= 1'b1;
        end
      end else if (dma_abort_done) begin
        abort_busy <= 1'b0;
        st[cmd_abort_tag] <= MLD_JS_DRAIN;
        drain[cmd_abort_tag] <= drain_bound[cmd_abort_tag];
      end

      // Count events per job
      if (rel_valid) begin
        cnt_tiles[rel_tag] <= cnt_tiles[rel_tag] + 32'd1;
        if (rel_class == MLD_VC_DATAEXC) cnt_dexc[rel_tag] <= cnt_dexc[rel_tag] + 32'd1;
      end

      // Write status records and advance the tail strictly in ring order
      if (sts_turn) begin
        if (rrec[MLD_JR_STSOK]) begin
          st[rtag] <= MLD_JS_STATUS;
          cmd_sts_req_valid <= 1'b1;
          cmd_sts_req_addr <= rrec[MLD_JR_S_LSB+:AW];
          cmd_sts_req_data <= sts_data;
          sts_wait <= 1'b1;
        end else begin
          st[rtag] <= MLD_JS_STATUS;
          sts_wait <= 1'b1;
        end
      end
      if (cmd_sts_req_valid && dma_sts_req_ready) cmd_sts_req_valid <= 1'b0;
      if (sts_wait && st[rtag] == MLD_JS_STATUS && !cmd_sts_req_valid &&
          (dma_sts_done_valid || !rrec[MLD_JR_STSOK])) begin
        sts_wait <= 1'b0;
        st[rtag] <= MLD_JS_EMPTY;
        plan_clear[rtag] <= 1'b1;
        rseq <= rseq + 3'd1;
        tail <= (tail + 16'd1) & ring_mask;
        job_end_valid <= 1'b1;
        job_end_code <= (code[rtag] == MLD_ERR_NONE && dma_sts_done_valid && dma_sts_done_err != 8'd0) ?
            dma_sts_done_err : code[rtag];
        job_end_addr <= (code[rtag] == MLD_ERR_NONE && dma_sts_done_valid && dma_sts_done_err != 8'd0) ?
            rrec[MLD_JR_S_LSB+:AW] : eaddr[rtag];
        job_end_index <= index[rtag];
        job_end_irq <= rrec[MLD_JR_FLAGS_LSB+MLD_JF_IRQ];
      end
    end
  end

  // Duplicate abort valid for mld_saf
  // Keep the duplicate inverted, because synthesis merges two flops with the same input and reset.
  wire abort_send0 = (st[0] == MLD_JS_ABORT) && !abort_sent[0] && !plan_xf_hold[0] &&
      (fatal || !plan_tile_hold[0]);
  wire abort_send1 = (st[1] == MLD_JS_ABORT) && !abort_sent[1] && !plan_xf_hold[1] &&
      (fatal || !plan_tile_hold[1]);

  (* keep *)
  reg abort_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_valid_dup_n_q <= 1'b1;
    end else begin
      abort_valid_dup_n_q <= !(!abort_busy && (abort_send0 || abort_send1));
    end
  end

  assign cmd_abort_valid_dup = !abort_valid_dup_n_q;

  // Duplicate status request valid for mld_saf
  (* keep *)
  reg sts_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_valid_dup_n_q <= 1'b1;
    end else begin
      if (job_sts_claim) sts_valid_dup_n_q <= 1'b0;
      if (!sts_valid_dup_n_q && dma_sts_req_ready) sts_valid_dup_n_q <= 1'b1;
    end
  end

  assign cmd_sts_req_valid_dup = !sts_valid_dup_n_q;

endmodule
