// DMA write data channel

module mld_dma_w (
    clk,
    rst_n,
    wjob_valid,
    wjob_ready,
    wjob,
    slot_strb,
    sts_take,
    sts_data,
    sts_strb,
    buf_pop,
    buf_sel,
    buf_valid,
    buf_data,
    beat_valid,
    beat_slot,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    w_state
);
  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_dma_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WJOB_W = 1 + 1 + 1 + 8 + 1 + MLD_DMA_RUN_BEAT_W + MLD_DMA_SLOT_W + MLD_DMA_LEN_W;

  input clk;
  input rst_n;
  input wjob_valid;
  output wjob_ready;
  input [WJOB_W-1:0] wjob;
  input [MLD_DMA_SLOTS*MLD_XF_STRB_W-1:0] slot_strb;
  input sts_take;
  input [255:0] sts_data;
  input [31:0] sts_strb;
  output [1:0] buf_pop;
  output buf_sel;
  input buf_valid;
  input [255:0] buf_data;
  output beat_valid;
  output [MLD_DMA_SLOT_W-1:0] beat_slot;
  output m_axi_wvalid;
  input m_axi_wready;
  output [255:0] m_axi_wdata;
  output [31:0] m_axi_wstrb;
  output m_axi_wlast;
  output [MLD_DMA_W_STATE_W-1:0] w_state;

  // Queue jobs in address order
  wire job_valid;
  wire job_pop;
  wire [WJOB_W-1:0] job;
  wire [3:0] job_count;

  mld_fifo #(
      .WIDTH(WJOB_W),
      .DEPTH(8)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wjob_valid),
      .in_ready (wjob_ready),
      .in_data  (wjob),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data (job),
      .count    (job_count)
  );

  wire [MLD_DMA_LEN_W-1:0] job_len = job[0+:MLD_DMA_LEN_W];
  wire [MLD_DMA_SLOT_W-1:0] job_slot = job[MLD_DMA_LEN_W+:MLD_DMA_SLOT_W];
  wire [MLD_DMA_RUN_BEAT_W-1:0] job_run_beat = job[MLD_DMA_LEN_W+MLD_DMA_SLOT_W+:MLD_DMA_RUN_BEAT_W];
  wire job_run_end = job[MLD_DMA_LEN_W+MLD_DMA_SLOT_W+MLD_DMA_RUN_BEAT_W];
  wire [7:0] job_lanes = job[MLD_DMA_LEN_W+MLD_DMA_SLOT_W+MLD_DMA_RUN_BEAT_W+1+:8];
  wire job_buf = job[WJOB_W-3];
  wire job_status = job[WJOB_W-2];
  wire job_drop = job[WJOB_W-1];

  reg [MLD_DMA_LEN_W-1:0] beat_q;
  reg [MLD_DMA_RUN_BEAT_W-1:0] run_pos_q;
  reg [255:0] sts_data_q;
  reg [31:0] sts_strb_q;

  reg wvalid_q;
  reg [255:0] wdata_q;
  reg [31:0] wstrb_q;
  reg wlast_q;

  wire w_open = !wvalid_q || m_axi_wready;
  wire job_last = (beat_q == job_len);

  // Wait for the staged beat, because the banks behind the queue can lag the record by a few cycles
  wire beat_ready = job_status || buf_valid;
  wire send = job_valid && !job_drop && w_open && beat_ready;
  wire discard = job_valid && job_drop && buf_valid;
  wire step = send || discard;

  assign job_pop = step && job_last;
  assign buf_sel = job_buf;
  assign buf_pop = {step && !job_status && job_buf, step && !job_status && !job_buf};

  // Build the strobe from the run pattern and the partial last beat
  wire [MLD_DMA_RUN_BEAT_W-1:0] run_beat = (beat_q == {MLD_DMA_LEN_W{1'b0}}) ? job_run_beat : run_pos_q;
  wire [1:0] run_per = run_beat[MLD_DMA_RUN_POS_W+:2];
  wire [MLD_DMA_RUN_POS_W-1:0] run_pos = run_beat[MLD_DMA_RUN_POS_W-1:0];
  wire [MLD_XF_STRB_W-1:0] pattern = slot_strb[job_slot*MLD_XF_STRB_W+:MLD_XF_STRB_W];
  reg [MLD_DMA_RUN_POS_W-1:0] pos_next;
  reg [31:0] run_strb;
  reg [31:0] lane_strb;
  integer lane;
  always @* begin
    case (run_per)
      MLD_DMA_PER_1: pos_next = 2'd0;
      MLD_DMA_PER_2: pos_next = {1'b0, ~run_pos[0]};
      default:       pos_next = run_pos + 2'd1;
    endcase
  end
  always @* begin
    run_strb  = pattern[run_pos*32+:32];
    lane_strb = 32'hffff_ffff;
    if (job_last && job_run_end) begin
      for (lane = 0; lane < 8; lane = lane + 1) begin
        lane_strb[lane*4+:4] = {4{job_lanes[lane]}};
      end
    end
  end

  always @(posedge clk) begin
    if (sts_take) begin
      sts_data_q <= sts_data;
      sts_strb_q <= sts_strb;
    end
    if (send) begin
      wdata_q <= job_status ? sts_data_q : buf_data;
      wstrb_q <= job_status ? sts_strb_q : (run_strb & lane_strb);
    end
  end

  // Step beats and hold the channel until accepted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wvalid_q  <= 1'b0;
      wlast_q   <= 1'b0;
      beat_q    <= {MLD_DMA_LEN_W{1'b0}};
      run_pos_q <= {MLD_DMA_RUN_BEAT_W{1'b0}};
    end else begin
      if (m_axi_wready) begin
        wvalid_q <= 1'b0;
      end
      if (send) begin
        wvalid_q <= 1'b1;
        wlast_q  <= job_last;
      end
      if (step) begin
        beat_q    <= job_last ? {MLD_DMA_LEN_W{1'b0}} : beat_q + 1'b1;
        run_pos_q <= {run_per, pos_next};
      end
    end
  end

  assign beat_valid = send && !job_status;
  assign beat_slot = job_slot;

  assign m_axi_wvalid = wvalid_q;
  assign m_axi_wdata = wdata_q;
  assign m_axi_wstrb = wstrb_q;
  assign m_axi_wlast = wlast_q;

  assign w_state = {wvalid_q, wlast_q, beat_q, job_count, job_valid, job_drop};

endmodule
