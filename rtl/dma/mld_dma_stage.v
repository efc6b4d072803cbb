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
  wire [4:0] buf_count0;
  wire [4:0] buf_count1;
  reg [4:0] inflight0_q;
  reg [4:0] inflight1_q;

  wire [5:0] used0 = {1'b0, buf_count0} + {1'b0, inflight0_q};
  wire [5:0] used1 = {1'b0, buf_count1} + {1'b0, inflight1_q};
  wire room = buf_q ? (used1 < 6'd16) : (used0 < 6'd16);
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
  wire [SPM_AW+1:0] tag_out;
  wire tag_buf = tag_out[SPM_AW+1];
  wire tag_last = tag_out[SPM_AW];
  wire [SPM_AW-1:0] tag_saddr = tag_out[SPM_AW-1:0];
  wire [3:0] tag_count;

  // Deep enough for the scratchpad read latency plus margin
  mld_fifo #(
      .WIDTH(SPM_AW + 2),
      .DEPTH(8)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (tags_in_ready),
      .in_data  ({buf_q, cur_last, cur_saddr_q}),
      .out_valid(tag_out_valid),
      .out_ready(spm_rsp_valid),
      .out_data (tag_out),
      .count    (tag_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight0_q <= 5'd0;
      inflight1_q <= 5'd0;
    end else begin
      inflight0_q <= inflight0_q + {4'd0, issue && !buf_q} - {4'd0, spm_rsp_valid && !tag_buf};
      inflight1_q <= inflight1_q + {4'd0, issue && buf_q} - {4'd0, spm_rsp_valid && tag_buf};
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

  // Staging buffers, one burst each
  wire [255:0] buf_data0;
  wire [255:0] buf_data1;
  wire buf_in_ready0;
  wire buf_in_ready1;
  wire buf_out_valid0;
  wire buf_out_valid1;

  mld_fifo #(
      .WIDTH(256),
      .DEPTH(MLD_DMA_STAGE_DEPTH)
  ) u_buf0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (spm_rsp_valid && !tag_buf),
      .in_ready (buf_in_ready0),
      .in_data  (spm_rsp_data),
      .out_valid(buf_out_valid0),
      .out_ready(buf_pop[0]),
      .out_data (buf_data0),
      .count    (buf_count0)
  );

  mld_fifo #(
      .WIDTH(256),
      .DEPTH(MLD_DMA_STAGE_DEPTH)
  ) u_buf1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (spm_rsp_valid && tag_buf),
      .in_ready (buf_in_ready1),
      .in_data  (spm_rsp_data),
      .out_valid(buf_out_valid1),
      .out_ready(buf_pop[1]),
      .out_data (buf_data1),
      .count    (buf_count1)
  );

  assign buf_data = buf_sel ? buf_data1 : buf_data0;

  assign stage_state = {cur_valid_q, buf_q, pend_count, staged_count, tag_count[1:0]};

  // Duplicate scratchpad read valid for mld_saf
  (* keep *)
  wire spm_req_valid_dup_n = !cur_valid_q || !room || !tags_in_ready || (cur_last && !record_room);
  assign spm_req_dup = !spm_req_valid_dup_n;

  // Space was reserved before each read, so these never block
  wire unused_ready = &{1'b0, tag_out_valid, pend_out_valid, staged_in_ready, buf_in_ready0, buf_in_ready1, buf_out_valid0, buf_out_valid1, tag_count[3:2]};

endmodule
