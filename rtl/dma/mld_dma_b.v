// DMA write response channel

module mld_dma_b (
    clk,
    rst_n,
    alloc_valid,
    alloc_id,
    alloc_status,
    alloc_slot,
    alloc_maddr,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    id_free_valid,
    id_free_id,
    sts_done_valid,
    sts_done_err,
    burst_done_valid,
    burst_done_slot,
    err_valid,
    err_slot,
    err_code,
    err_addr,
    b_state,
    sts_done_valid_dup,
    err_valid_dup
);
  parameter AW = 40;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_dma_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input alloc_valid;
  input [MLD_DMA_ID_W-1:0] alloc_id;
  input alloc_status;
  input [MLD_DMA_SLOT_W-1:0] alloc_slot;
  input [AW-1:0] alloc_maddr;
  input m_axi_bvalid;
  output m_axi_bready;
  input [MLD_DMA_ID_W-1:0] m_axi_bid;
  input [1:0] m_axi_bresp;
  output id_free_valid;
  output [MLD_DMA_ID_W-1:0] id_free_id;
  output sts_done_valid;
  output [MLD_ERR_W-1:0] sts_done_err;
  output burst_done_valid;
  output [MLD_DMA_SLOT_W-1:0] burst_done_slot;
  output err_valid;
  output [MLD_DMA_SLOT_W-1:0] err_slot;
  output [MLD_ERR_W-1:0] err_code;
  output [AW-1:0] err_addr;
  output [MLD_DMA_B_STATE_W-1:0] b_state;
  output sts_done_valid_dup;
  output err_valid_dup;

  reg [MLD_DMA_WR_IDS-1:0] status_q;
  reg [MLD_DMA_WR_IDS-1:0] pending_q;
  reg [MLD_DMA_SLOT_W-1:0] slot_q[0:MLD_DMA_WR_IDS-1];
  reg [AW-1:0] maddr_q[0:MLD_DMA_WR_IDS-1];

  wire [2:0] bid = m_axi_bid[2:0];
  wire response = m_axi_bvalid && m_axi_bready;
  wire resp_error = (m_axi_bresp == MLD_DMA_RESP_SLV) || (m_axi_bresp == MLD_DMA_RESP_DEC);
  wire [MLD_ERR_W-1:0] resp_code = (m_axi_bresp == MLD_DMA_RESP_DEC) ? MLD_ERR_WR_DEC : MLD_ERR_WR_SLV;

  assign m_axi_bready = 1'b1;

  // Record each issued write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q  <= {MLD_DMA_WR_IDS{1'b0}};
      pending_q <= {MLD_DMA_WR_IDS{1'b0}};
    end else begin
      if (response) begin
        pending_q[bid] <= 1'b0;
      end
      if (alloc_valid) begin
        status_q[alloc_id[2:0]]  <= alloc_status;
        pending_q[alloc_id[2:0]] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      slot_q[alloc_id[2:0]]  <= alloc_slot;
      maddr_q[alloc_id[2:0]] <= alloc_maddr;
    end
  end

  // Answer responses
  reg sts_valid_q;
  reg [MLD_ERR_W-1:0] sts_err_q;
  reg done_valid_q;
  reg err_valid_q;
  reg [MLD_DMA_SLOT_W-1:0] done_slot_q;
  reg [MLD_ERR_W-1:0] err_code_q;
  reg [AW-1:0] err_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_valid_q  <= 1'b0;
      sts_err_q    <= MLD_ERR_NONE;
      done_valid_q <= 1'b0;
      err_valid_q  <= 1'b0;
      done_slot_q  <= {MLD_DMA_SLOT_W{1'b0}};
      err_code_q   <= MLD_ERR_NONE;
      err_addr_q   <= {AW{1'b0}};
    end else begin
      sts_valid_q  <= response && status_q[bid];
      sts_err_q    <= resp_error ? resp_code : MLD_ERR_NONE;
      done_valid_q <= response && !status_q[bid];
      err_valid_q  <= response && !status_q[bid] && resp_error;
      if (response) begin
        done_slot_q <= slot_q[bid];
        err_code_q  <= resp_code;
        err_addr_q  <= maddr_q[bid];
      end
    end
  end

  assign id_free_valid = response;
  assign id_free_id = m_axi_bid;
  assign sts_done_valid = sts_valid_q;
  assign sts_done_err = sts_err_q;
  assign burst_done_valid = done_valid_q;
  assign burst_done_slot = done_slot_q;
  assign err_valid = err_valid_q;
  assign err_slot = done_slot_q;
  assign err_code = err_code_q;
  assign err_addr = err_addr_q;

  assign b_state = pending_q;

  // Write identifiers stay below 8
  wire unused_id_bit = &{1'b0, alloc_id[3]};


  // Duplicate status done valid for mld_saf
  // Keep the duplicate inverted, because synthesis merges two flops with the same input and reset.
  (* keep *)
  reg  sts_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sts_valid_dup_n_q <= 1'b1;
    end else begin
      sts_valid_dup_n_q <= !(response && status_q[bid]);
    end
  end

  assign sts_done_valid_dup = !sts_valid_dup_n_q;

  // Duplicate error report valid for mld_saf
  (* keep *)
  reg err_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_dup_n_q <= 1'b1;
    end else begin
      err_valid_dup_n_q <= !(response && !status_q[bid] && resp_error);
    end
  end

  assign err_valid_dup = !err_valid_dup_n_q;

endmodule
