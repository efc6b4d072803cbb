// DMA read data channel

module mld_dma_r (
    clk,
    rst_n,
    alloc_valid,
    alloc_id,
    alloc_desc,
    alloc_maddr,
    alloc_saddr,
    alloc_slot,
    alloc_tag,
    alloc_run_end,
    alloc_lanes,
    tag_stop,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    id_free_valid,
    id_free_id,
    dsc_rsp_valid,
    dsc_rsp_data,
    dsc_rsp_last,
    dsc_rsp_err,
    err_valid,
    err_slot,
    err_code,
    err_addr,
    spm_req_valid,
    spm_req_ready,
    spm_req_addr,
    spm_req_wdata,
    spm_req_wmask,
    burst_done_valid,
    burst_done_slot,
    r_state,
    dsc_rsp_valid_dup,
    spm_req_valid_dup,
    err_valid_dup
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
  input alloc_valid;
  input [MLD_DMA_ID_W-1:0] alloc_id;
  input alloc_desc;
  input [AW-1:0] alloc_maddr;
  input [SPM_AW-1:0] alloc_saddr;
  input [MLD_DMA_SLOT_W-1:0] alloc_slot;
  input alloc_tag;
  input alloc_run_end;
  input [7:0] alloc_lanes;
  input [1:0] tag_stop;
  input m_axi_rvalid;
  output m_axi_rready;
  input [MLD_DMA_ID_W-1:0] m_axi_rid;
  input [255:0] m_axi_rdata;
  input [1:0] m_axi_rresp;
  input m_axi_rlast;
  output id_free_valid;
  output [MLD_DMA_ID_W-1:0] id_free_id;
  output dsc_rsp_valid;
  output [255:0] dsc_rsp_data;
  output dsc_rsp_last;
  output [MLD_ERR_W-1:0] dsc_rsp_err;
  output err_valid;
  output [MLD_DMA_SLOT_W-1:0] err_slot;
  output [MLD_ERR_W-1:0] err_code;
  output [AW-1:0] err_addr;
  output spm_req_valid;
  input spm_req_ready;
  output [SPM_AW-1:0] spm_req_addr;
  output [255:0] spm_req_wdata;
  output [7:0] spm_req_wmask;
  output burst_done_valid;
  output [MLD_DMA_SLOT_W-1:0] burst_done_slot;
  output [MLD_DMA_R_STATE_W-1:0] r_state;
  output dsc_rsp_valid_dup;
  output spm_req_valid_dup;
  output err_valid_dup;

  // Per-identifier destination state
  reg [MLD_DMA_RD_IDS-1:0] desc_q;
  reg [MLD_DMA_RD_IDS-1:0] run_end_q;
  reg [MLD_DMA_RD_IDS-1:0] tag_q;
  reg [MLD_DMA_RD_IDS-1:0] failed_q;
  reg [SPM_AW-1:0] saddr_q[0:MLD_DMA_RD_IDS-1];
  reg [AW-1:0] maddr_q[0:MLD_DMA_RD_IDS-1];
  reg [7:0] lanes_q[0:MLD_DMA_RD_IDS-1];
  reg [MLD_DMA_SLOT_W-1:0] slot_q[0:MLD_DMA_RD_IDS-1];

  wire fifo_in_ready;
  wire beat = m_axi_rvalid && m_axi_rready;
  wire beat_error = (m_axi_rresp == MLD_DMA_RESP_SLV) || (m_axi_rresp == MLD_DMA_RESP_DEC);
  wire beat_desc = desc_q[m_axi_rid];
  wire beat_tag = tag_q[m_axi_rid];
  wire beat_discard = beat_error || failed_q[m_axi_rid] || tag_stop[beat_tag];
  wire [SPM_AW-1:0] beat_saddr = saddr_q[m_axi_rid];

  assign m_axi_rready = fifo_in_ready;

  // Track each burst's next scratchpad address
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_q    <= {MLD_DMA_RD_IDS{1'b0}};
      run_end_q <= {MLD_DMA_RD_IDS{1'b0}};
      tag_q     <= {MLD_DMA_RD_IDS{1'b0}};
      failed_q  <= {MLD_DMA_RD_IDS{1'b0}};
    end else begin
      if (beat && beat_error) begin
        failed_q[m_axi_rid] <= 1'b1;
      end
      if (alloc_valid) begin
        desc_q[alloc_id]    <= alloc_desc;
        run_end_q[alloc_id] <= alloc_run_end;
        tag_q[alloc_id]     <= alloc_tag;
        failed_q[alloc_id]  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (beat) begin
      saddr_q[m_axi_rid] <= beat_saddr + 32;
    end
    if (alloc_valid) begin
      saddr_q[alloc_id] <= alloc_saddr;
      maddr_q[alloc_id] <= alloc_maddr;
      lanes_q[alloc_id] <= alloc_lanes;
      slot_q[alloc_id]  <= alloc_slot;
    end
  end

  assign id_free_valid = beat && m_axi_rlast;
  assign id_free_id = m_axi_rid;

  // Forward descriptor beats
  reg dsc_valid_q;
  reg [255:0] dsc_data_q;
  reg dsc_last_q;
  reg [MLD_ERR_W-1:0] dsc_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsc_valid_q <= 1'b0;
      dsc_last_q  <= 1'b0;
      dsc_err_q   <= MLD_ERR_NONE;
    end else begin
      dsc_valid_q <= beat && beat_desc;
      dsc_last_q  <= m_axi_rlast;
      dsc_err_q   <= beat_error ? MLD_ERR_FETCH : MLD_ERR_NONE;
    end
  end

  always @(posedge clk) begin
    if (beat && beat_desc) begin
      dsc_data_q <= m_axi_rdata;
    end
  end

  assign dsc_rsp_valid = dsc_valid_q;
  assign dsc_rsp_data  = dsc_data_q;
  assign dsc_rsp_last  = dsc_last_q;
  assign dsc_rsp_err   = dsc_err_q;

  // Report the first bus error of a burst
  reg err_valid_q;
  reg [MLD_DMA_SLOT_W-1:0] err_slot_q;
  reg [MLD_ERR_W-1:0] err_code_q;
  reg [AW-1:0] err_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_slot_q  <= {MLD_DMA_SLOT_W{1'b0}};
      err_code_q  <= MLD_ERR_NONE;
      err_addr_q  <= {AW{1'b0}};
    end else begin
      err_valid_q <= beat && !beat_desc && beat_error && !failed_q[m_axi_rid];
      if (beat) begin
        err_slot_q <= slot_q[m_axi_rid];
        err_code_q <= (m_axi_rresp == MLD_DMA_RESP_DEC) ? MLD_ERR_RD_DEC : MLD_ERR_RD_SLV;
        err_addr_q <= maddr_q[m_axi_rid];
      end
    end
  end

  assign err_valid = err_valid_q;
  assign err_slot  = err_slot_q;
  assign err_code  = err_code_q;
  assign err_addr  = err_addr_q;

  // Queue beats for the scratchpad, keeping discarded ones for ordering
  localparam FIFO_W = SPM_AW + 256 + 8 + 1 + 1 + MLD_DMA_SLOT_W;
  wire [FIFO_W-1:0] fifo_in;
  wire [FIFO_W-1:0] fifo_out;
  wire fifo_out_valid;
  wire fifo_out_ready;
  wire [7:0] beat_mask = (m_axi_rlast && run_end_q[m_axi_rid]) ? lanes_q[m_axi_rid] : 8'hff;
  wire [2:0] fifo_count;

  assign fifo_in = {
    slot_q[m_axi_rid], m_axi_rlast, beat_discard, beat_mask, beat_saddr, m_axi_rdata
  };

  mld_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(4)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat && !beat_desc),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  wire out_discard = fifo_out[256+SPM_AW+8];
  wire out_last = fifo_out[256+SPM_AW+9];

  assign spm_req_valid = fifo_out_valid && !out_discard;
  assign spm_req_wdata = fifo_out[255:0];
  assign spm_req_addr = fifo_out[256+:SPM_AW];
  assign spm_req_wmask = fifo_out[256+SPM_AW+:8];
  assign fifo_out_ready = out_discard || spm_req_ready;

  assign burst_done_valid = fifo_out_valid && fifo_out_ready && out_last;
  assign burst_done_slot = fifo_out[FIFO_W-1-:MLD_DMA_SLOT_W];

  assign r_state = {failed_q, fifo_count, fifo_out_valid};


  // Duplicate descriptor beat valid for mld_saf
  // Keep the duplicate inverted, because synthesis merges two flops with the same input and reset.
  (* keep *)
  reg dsc_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsc_valid_dup_n_q <= 1'b1;
    end else begin
      dsc_valid_dup_n_q <= !(beat && beat_desc);
    end
  end

  assign dsc_rsp_valid_dup = !dsc_valid_dup_n_q;

  // Duplicate scratchpad write valid for mld_saf
  (* keep *)
  wire spm_req_valid_dup_n = !fifo_out_valid || out_discard;
  assign spm_req_valid_dup = !spm_req_valid_dup_n;

  // Duplicate error report valid for mld_saf
  (* keep *)
  reg err_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_dup_n_q <= 1'b1;
    end else begin
      err_valid_dup_n_q <= !(beat && !beat_desc && beat_error && !failed_q[m_axi_rid]);
    end
  end

  assign err_valid_dup = !err_valid_dup_n_q;

endmodule
