// DMA store staging reader

module mld_dma_stage (
    clk,
    rst_n,
    burst_valid,
    burst_ready,
    burst_maddr,
    burst_saddr,
    burst_len,
    burst_slot,
    burst_run_beat,
    burst_run_end,
    burst_lanes,
    spm_req_valid,
    spm_req_ready,
    spm_req_addr,
    spm_rsp_valid,
    spm_rsp_data,
    spm_rsp_poison,
    staged_valid,
    staged_ready,
    staged_rec,
    buf_pop,
    buf_sel,
    buf_valid,
    buf_data,
    stage_state,
    spm_req_dup
);
  parameter AW = 40;
  parameter SPM_KIB = 512;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include carries constants this module does not need
  `include "mld_dma_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPM_AW = $clog2(SPM_KIB * 1024);
  // Record: {poison_addr, poisoned, buf, lanes, run_end, run_beat, slot, len, maddr}
  localparam REC_W = SPM_AW + 1 + 1 + 8 + 1 + MLD_DMA_RUN_BEAT_W + MLD_DMA_SLOT_W + MLD_DMA_LEN_W + AW;
  localparam PEND_W = REC_W - SPM_AW - 1;

  // Beat store: two banks of single-port macros, 28-bit slices of 64 words
  localparam BANK_ROWS = MLD_DMA_STAGE_DEPTH;
  localparam ROW_W = $clog2(BANK_ROWS);
  localparam [6:0] RING = 2 * BANK_ROWS;
  localparam MACRO_DEPTH = 64;
  localparam MACRO_AW = 6;
  localparam SLICE_W = 28;
  localparam SLICES = (256 + SLICE_W - 1) / SLICE_W;
  localparam PAD_W = SLICES * SLICE_W;
  localparam AHEAD = 4;

  input clk;
  input rst_n;
  input burst_valid;
  output burst_ready;
  input [AW-1:0] burst_maddr;
  input [SPM_AW-1:0] burst_saddr;
  input [MLD_DMA_LEN_W-1:0] burst_len;
  input [MLD_DMA_SLOT_W-1:0] burst_slot;
  input [MLD_DMA_RUN_BEAT_W-1:0] burst_run_beat;
  input burst_run_end;
  input [7:0] burst_lanes;
  output spm_req_valid;
  input spm_req_ready;
  output [SPM_AW-1:0] spm_req_addr;
  input spm_rsp_valid;
  input [255:0] spm_rsp_data;
  input [7:0] spm_rsp_poison;
  output staged_valid;
  input staged_ready;
  output [REC_W-1:0] staged_rec;
  input [1:0] buf_pop;
  input buf_sel;
  output buf_valid;
  output [255:0] buf_data;
  output [7:0] stage_state;
  output spm_req_dup;

  // Current burst being read
  reg cur_valid_q;
  reg [PEND_W-2:0] cur_rec_q;
  reg [SPM_AW-1:0] cur_saddr_q;
  reg [MLD_DMA_LEN_W-1:0] cur_beat_q;
  reg buf_q;

  wire pend_in_ready;
  wire [1:0] pend_count;
  wire [1:0] staged_count;
  wire tags_in_ready;
  reg [5:0] stored_q;
  reg [5:0] inflight_q;

  wire [6:0] used = {1'b0, stored_q} + {1'b0, inflight_q};
  wire room = (used < RING);
  wire cur_last = (cur_beat_q == cur_rec_q[AW+:MLD_DMA_LEN_W]);

  wire [2:0] records = {1'b0, pend_count} + {1'b0, staged_count};
  wire record_room = pend_in_ready && (records < 3'd2);

  // Hold the last read of a burst until its record has a place downstream
  assign spm_req_valid = cur_valid_q && room && tags_in_ready && (!cur_last || record_room);
  assign spm_req_addr  = cur_saddr_q;
  wire issue = spm_req_valid && spm_req_ready;
  assign burst_ready = !cur_valid_q || (issue && cur_last);

  // Load bursts and step through their beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      cur_beat_q  <= {MLD_DMA_LEN_W{1'b0}};
      buf_q       <= 1'b0;
    end else begin
      if (issue) begin
        cur_beat_q <= cur_beat_q + 1'b1;
        if (cur_last) begin
          cur_valid_q <= 1'b0;
          buf_q       <= !buf_q;
        end
      end
      if (burst_valid && burst_ready) begin
        cur_valid_q <= 1'b1;
        cur_beat_q  <= {MLD_DMA_LEN_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (burst_valid && burst_ready) begin
      cur_rec_q <= {burst_lanes, burst_run_end, burst_run_beat, burst_slot, burst_len, burst_maddr};
      cur_saddr_q <= burst_saddr;
    end else if (issue) begin
      cur_saddr_q <= cur_saddr_q + 32;
    end
  end

  // Remember where each read lands
  wire tag_out_valid;
  wire [SPM_AW:0] tag_out;
  wire tag_last = tag_out[SPM_AW];
  wire [SPM_AW-1:0] tag_saddr = tag_out[SPM_AW-1:0];
  wire [3:0] tag_count;

  // Deep enough for the scratchpad read latency plus margin
  mld_fifo #(
      .WIDTH(SPM_AW + 1),
      .DEPTH(8)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (tags_in_ready),
      .in_data  ({cur_last, cur_saddr_q}),
      .out_valid(tag_out_valid),
      .out_ready(spm_rsp_valid),
      .out_data (tag_out),
      .count    (tag_count)
  );

  // Count reads in flight and beats held until popped
  wire buf_take = buf_pop[0] || buf_pop[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= 6'd0;
      stored_q   <= 6'd0;
    end else begin
      inflight_q <= inflight_q + {5'd0, issue} - {5'd0, spm_rsp_valid};
      stored_q   <= stored_q + {5'd0, spm_rsp_valid} - {5'd0, buf_take};
    end
  end

  // Bursts whose data is still arriving
  wire pend_out_valid;
  wire [PEND_W-1:0] pend_out;

  mld_fifo #(
      .WIDTH(PEND_W),
      .DEPTH(2)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue && cur_last),
      .in_ready (pend_in_ready),
      .in_data  ({buf_q, cur_rec_q}),
      .out_valid(pend_out_valid),
      .out_ready(spm_rsp_valid && tag_last),
      .out_data (pend_out),
      .count    (pend_count)
  );

  // Collect poison over the burst and note its first address
  reg poisoned_q;
  reg [SPM_AW-1:0] poison_addr_q;
  reg [2:0] poison_lane;
  integer lane;
  always @* begin
    poison_lane = 3'd0;
    for (lane = 7; lane >= 0; lane = lane - 1) begin
      if (spm_rsp_poison[lane]) begin
        poison_lane = lane[2:0];
      end
    end
  end

  wire beat_poison = |spm_rsp_poison;
  wire [SPM_AW-1:0] beat_poison_addr = tag_saddr | {{(SPM_AW - 5) {1'b0}}, poison_lane, 2'b00};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poisoned_q    <= 1'b0;
      poison_addr_q <= {SPM_AW{1'b0}};
    end else if (spm_rsp_valid) begin
      if (tag_last) begin
        poisoned_q <= 1'b0;
      end else if (beat_poison && !poisoned_q) begin
        poisoned_q    <= 1'b1;
        poison_addr_q <= beat_poison_addr;
      end
    end
  end

  // Pass finished bursts on
  wire staged_in_valid = spm_rsp_valid && tag_last;
  wire staged_in_ready;
  wire final_poisoned = poisoned_q || beat_poison;
  wire [SPM_AW-1:0] final_poison_addr = poisoned_q ? poison_addr_q : beat_poison_addr;

  mld_fifo #(
      .WIDTH(REC_W),
      .DEPTH(2)
  ) u_staged (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (staged_in_valid),
      .in_ready (staged_in_ready),
      .in_data  ({final_poison_addr, final_poisoned, pend_out}),
      .out_valid(staged_valid),
      .out_ready(staged_ready),
      .out_data (staged_rec),
      .count    (staged_count)
  );

  // Beats leave through a small flop queue that is kept ahead of the W channel.
  // A beat goes straight into it while nothing older waits in the banks.
  wire ahead_in_ready;
  wire [2:0] ahead_count;
  reg [PAD_W-1:0] ahead_in_data;

  reg phase_q;
  reg [ROW_W:0] wr_ptr_q;
  reg [ROW_W:0] rd_ptr_q;
  reg [5:0] ram_count_q;
  reg hold_valid_q;
  reg hold_bank_q;
  reg [ROW_W-1:0] hold_row_q;
  reg [255:0] hold_data_q;
  reg read_valid_q;
  reg read_bank_q;

  wire ram_idle = !hold_valid_q && (ram_count_q == 6'd0) && !read_valid_q;
  wire bypass = spm_rsp_valid && ram_idle && (ahead_count < AHEAD);
  wire ram_in = spm_rsp_valid && !bypass;
  wire in_bank = wr_ptr_q[0];
  wire direct = ram_in && (phase_q == in_bank);

  // Each bank writes when the phase equals its index and reads on the other cycle
  wire read_issue = (ram_count_q != 6'd0) && (phase_q != rd_ptr_q[0]) &&
                    ({1'b0, ahead_count} + {3'd0, read_valid_q} < AHEAD);

  wire [1:0] bank_write;
  wire [1:0] bank_read;
  wire [PAD_W-1:0] bank_wdata = {{(PAD_W - 256) {1'b0}}, hold_valid_q ? hold_data_q : spm_rsp_data};
  wire [MACRO_AW-1:0] bank_waddr = {
    {(MACRO_AW - ROW_W) {1'b0}}, hold_valid_q ? hold_row_q : wr_ptr_q[ROW_W:1]
  };
  wire [MACRO_AW-1:0] bank_raddr = {{(MACRO_AW - ROW_W) {1'b0}}, rd_ptr_q[ROW_W:1]};
  wire [2*PAD_W-1:0] bank_rdata;

  assign bank_write[0] = (hold_valid_q && !hold_bank_q) || (direct && !in_bank);
  assign bank_write[1] = (hold_valid_q && hold_bank_q) || (direct && in_bank);
  assign bank_read[0]  = read_issue && !rd_ptr_q[0];
  assign bank_read[1]  = read_issue && rd_ptr_q[0];
  wire ram_write = bank_write[0] || bank_write[1];

  // Step the phase, the ring pointers and the bank occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q      <= 1'b0;
      wr_ptr_q     <= {(ROW_W + 1) {1'b0}};
      rd_ptr_q     <= {(ROW_W + 1) {1'b0}};
      ram_count_q  <= 6'd0;
      hold_valid_q <= 1'b0;
      read_valid_q <= 1'b0;
    end else begin
      phase_q      <= !phase_q;
      hold_valid_q <= ram_in && !direct;
      read_valid_q <= read_issue;
      if (ram_in) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read_issue) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      ram_count_q <= ram_count_q + {5'd0, ram_write} - {5'd0, read_issue};
    end
  end

  // Park a beat whose bank reads this cycle
  always @(posedge clk) begin
    if (ram_in && !direct) begin
      hold_bank_q <= in_bank;
      hold_row_q  <= wr_ptr_q[ROW_W:1];
      hold_data_q <= spm_rsp_data;
    end
    if (read_issue) begin
      read_bank_q <= rd_ptr_q[0];
    end
  end

  genvar bank;
  genvar slice;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
        mld_ram_sp #(
            .WIDTH(SLICE_W),
            .DEPTH(MACRO_DEPTH)
        ) u_ram (
            .clk  (clk),
            .ce   (bank_write[bank] || bank_read[bank]),
            .we   (bank_write[bank]),
            .addr (bank_write[bank] ? bank_waddr : bank_raddr),
            .wdata(bank_wdata[slice*SLICE_W+:SLICE_W]),
            .rdata(bank_rdata[bank*PAD_W+slice*SLICE_W+:SLICE_W])
        );
      end
    end
  endgenerate

  // Fill the queue from a bank read or from the response itself
  always @* begin
    if (read_valid_q) begin
      ahead_in_data = read_bank_q ? bank_rdata[PAD_W+:PAD_W] : bank_rdata[0+:PAD_W];
    end else begin
      ahead_in_data = {{(PAD_W - 256) {1'b0}}, spm_rsp_data};
    end
  end

  mld_fifo #(
      .WIDTH(256),
      .DEPTH(AHEAD)
  ) u_ahead (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid_q || bypass),
      .in_ready (ahead_in_ready),
      .in_data  (ahead_in_data[255:0]),
      .out_valid(buf_valid),
      .out_ready(buf_take),
      .out_data (buf_data),
      .count    (ahead_count)
  );

  assign stage_state = {cur_valid_q, buf_q, pend_count, staged_count, tag_count[1:0]};

  // Duplicate scratchpad read valid for mld_saf
  (* keep *)
  wire spm_req_valid_dup_n = !cur_valid_q || !room || !tags_in_ready || (cur_last && !record_room);
  assign spm_req_dup = !spm_req_valid_dup_n;

  // Space was reserved before each read, so these never block
  wire unused_ready = &{1'b0, tag_out_valid, pend_out_valid, staged_in_ready, ahead_in_ready, tag_count[3:2]};

  // The W channel pops the one buffer in burst order, so its buffer select is not needed
  wire unused_bank = &{1'b0, buf_sel, ahead_in_data[PAD_W-1:256]};

endmodule
