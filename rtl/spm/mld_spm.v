// Scratchpad memory

module mld_spm (
    clk,
    rst_n,
    dma_spm_req_valid,
    spm_dma_req_ready,
    dma_spm_req_write,
    dma_spm_req_addr,
    dma_spm_req_wdata,
    dma_spm_req_wmask,
    spm_dma_rsp_valid,
    spm_dma_rsp_data,
    spm_dma_rsp_poison,
    feed_act_req_valid,
    spm_act_req_ready,
    feed_act_req_addr,
    spm_act_rsp_valid,
    spm_act_rsp_data,
    spm_act_rsp_poison,
    feed_wgt_req_valid,
    spm_wgt_req_ready,
    feed_wgt_req_addr,
    spm_wgt_rsp_valid,
    spm_wgt_rsp_data,
    spm_wgt_rsp_poison,
    vpu_rd_req_valid,
    spm_vrd_req_ready,
    vpu_rd_req_addr,
    spm_vrd_rsp_valid,
    spm_vrd_rsp_data,
    spm_vrd_rsp_poison,
    vpu_wr_req_valid,
    spm_vwr_req_ready,
    vpu_wr_req_addr,
    vpu_wr_req_wdata,
    vpu_wr_req_wmask,
    spm_ecc_corr,
    spm_ecc_corr_job,
    spm_scrub_dbe_valid,
    spm_scrub_dbe_addr,
    cmd_job_active,
    spm_job_err_valid,
    spm_job_err_tag,
    spm_job_err_addr,
    spm_scrub_alarm,
    spm_job_err_valid_dup
);
  parameter SPM_KIB = 512;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include carries constants this module does not need
  `include "mld_spm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPM_AW = $clog2(SPM_KIB * 1024);
  localparam ROW_W = SPM_AW - MLD_SPM_ROW_LSB;
  localparam [ROW_W-1:0] LAST_ROW = {ROW_W{1'b1}};

  input clk;
  input rst_n;

  // Addresses are port-aligned, so their low bits are never decoded
  /* verilator lint_off UNUSEDSIGNAL */
  input dma_spm_req_valid;
  output spm_dma_req_ready;
  input dma_spm_req_write;
  input [SPM_AW-1:0] dma_spm_req_addr;
  input [255:0] dma_spm_req_wdata;
  input [7:0] dma_spm_req_wmask;
  output spm_dma_rsp_valid;
  output [255:0] spm_dma_rsp_data;
  output [7:0] spm_dma_rsp_poison;

  input feed_act_req_valid;
  output spm_act_req_ready;
  input [SPM_AW-1:0] feed_act_req_addr;
  output spm_act_rsp_valid;
  output [511:0] spm_act_rsp_data;
  output [15:0] spm_act_rsp_poison;

  input feed_wgt_req_valid;
  output spm_wgt_req_ready;
  input [SPM_AW-1:0] feed_wgt_req_addr;
  output spm_wgt_rsp_valid;
  output [511:0] spm_wgt_rsp_data;
  output [15:0] spm_wgt_rsp_poison;

  input vpu_rd_req_valid;
  output spm_vrd_req_ready;
  input [SPM_AW-1:0] vpu_rd_req_addr;
  output spm_vrd_rsp_valid;
  output [511:0] spm_vrd_rsp_data;
  output [15:0] spm_vrd_rsp_poison;

  input vpu_wr_req_valid;
  output spm_vwr_req_ready;
  input [SPM_AW-1:0] vpu_wr_req_addr;
  input [511:0] vpu_wr_req_wdata;
  input [15:0] vpu_wr_req_wmask;
  /* verilator lint_on UNUSEDSIGNAL */

  output [3:0] spm_ecc_corr;
  output [7:0] spm_ecc_corr_job;
  output spm_scrub_dbe_valid;
  output [SPM_AW-1:0] spm_scrub_dbe_addr;
  input [1:0] cmd_job_active;
  output spm_job_err_valid;
  output spm_job_err_tag;
  output [SPM_AW-1:0] spm_job_err_addr;
  output spm_scrub_alarm;
  output spm_job_err_valid_dup;

  // Client request view
  wire [MLD_SPM_CLIENTS-1:0] req_valid;
  wire [MLD_SPM_CLIENTS-1:0] req_write;
  wire [MLD_SPM_BANKS-1:0] req_banks[0:MLD_SPM_CLIENTS-1];
  wire [ROW_W-1:0] req_row[0:MLD_SPM_CLIENTS-1];

  assign req_valid[MLD_SPM_C_ACT] = feed_act_req_valid;
  assign req_valid[MLD_SPM_C_WGT] = feed_wgt_req_valid;
  assign req_valid[MLD_SPM_C_DMA] = dma_spm_req_valid;
  assign req_valid[MLD_SPM_C_VWR] = vpu_wr_req_valid;
  assign req_valid[MLD_SPM_C_VRD] = vpu_rd_req_valid;

  assign req_write[MLD_SPM_C_ACT] = 1'b0;
  assign req_write[MLD_SPM_C_WGT] = 1'b0;
  assign req_write[MLD_SPM_C_DMA] = dma_spm_req_write;
  assign req_write[MLD_SPM_C_VWR] = 1'b1;
  assign req_write[MLD_SPM_C_VRD] = 1'b0;

  assign req_banks[MLD_SPM_C_ACT] = 16'h000f << {feed_act_req_addr[7:6], 2'b00};
  assign req_banks[MLD_SPM_C_WGT] = 16'h000f << {feed_wgt_req_addr[7:6], 2'b00};
  assign req_banks[MLD_SPM_C_DMA] = 16'h0003 << {dma_spm_req_addr[7:5], 1'b0};
  assign req_banks[MLD_SPM_C_VWR] = 16'h000f << {vpu_wr_req_addr[7:6], 2'b00};
  assign req_banks[MLD_SPM_C_VRD] = 16'h000f << {vpu_rd_req_addr[7:6], 2'b00};

  assign req_row[MLD_SPM_C_ACT]   = feed_act_req_addr[SPM_AW-1:MLD_SPM_ROW_LSB];
  assign req_row[MLD_SPM_C_WGT]   = feed_wgt_req_addr[SPM_AW-1:MLD_SPM_ROW_LSB];
  assign req_row[MLD_SPM_C_DMA]   = dma_spm_req_addr[SPM_AW-1:MLD_SPM_ROW_LSB];
  assign req_row[MLD_SPM_C_VWR]   = vpu_wr_req_addr[SPM_AW-1:MLD_SPM_ROW_LSB];
  assign req_row[MLD_SPM_C_VRD]   = vpu_rd_req_addr[SPM_AW-1:MLD_SPM_ROW_LSB];

  // Initialization sweep
  reg init_active_q;
  reg [ROW_W-1:0] init_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_row_q    <= {ROW_W{1'b0}};
    end else if (init_active_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == LAST_ROW) begin
        init_active_q <= 1'b0;
      end
    end
  end

  // Scrubber
  wire scrub_want;
  wire scrub_forced;
  wire [MLD_SPM_BANK_W-1:0] scrub_bank;
  wire [ROW_W-1:0] scrub_row;
  wire scrub_write;
  wire [MLD_SPM_LANES-1:0] scrub_lane_en;
  wire [MLD_SPM_WORD_W-1:0] scrub_wdata;
  // The sweep pulse is observed only by the testbench and the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire scrub_sweep_done;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MLD_SPM_BANKS-1:0] scrub_banks = 16'h0001 << scrub_bank;
  reg scrub_grant;
  reg [MLD_SPM_LANES-1:0] scrub_snoop_lanes;

  wire [MLD_SPM_BANKS*MLD_SPM_WORD_W-1:0] bank_rd_data;
  wire [MLD_SPM_BANKS*MLD_SPM_LANES-1:0] bank_rd_corr;
  wire [MLD_SPM_BANKS*MLD_SPM_LANES-1:0] bank_rd_unc;
  wire [MLD_SPM_BANKS-1:0] bank_rd_valid;
  wire [MLD_SPM_BANKS*MLD_SPM_LANES-1:0] rd_lane_valid;
  wire [MLD_SPM_BANKS*MLD_SPM_LANES-1:0] rd_lane_upper;
  wire scrub_dbe_valid;
  wire [SPM_AW-1:0] scrub_dbe_addr;

  mld_spm_scrub #(
      .ROW_W         (ROW_W),
      .SCRUB_INTERVAL(MLD_SPM_SCRUB_INTERVAL)
  ) u_scrub (
      .clk              (clk),
      .rst_n            (rst_n),
      .scrub_enable     (!init_active_q),
      .scrub_grant      (scrub_grant),
      .scrub_snoop_lanes(scrub_snoop_lanes),
      .bank_rd_data     (bank_rd_data[scrub_bank*MLD_SPM_WORD_W+:MLD_SPM_WORD_W]),
      .bank_rd_corr     (bank_rd_corr[scrub_bank*MLD_SPM_LANES+:MLD_SPM_LANES]),
      .bank_rd_unc      (bank_rd_unc[scrub_bank*MLD_SPM_LANES+:MLD_SPM_LANES]),
      .scrub_want       (scrub_want),
      .scrub_forced     (scrub_forced),
      .scrub_bank       (scrub_bank),
      .scrub_row        (scrub_row),
      .scrub_write      (scrub_write),
      .scrub_lane_en    (scrub_lane_en),
      .scrub_wdata      (scrub_wdata),
      .scrub_dbe_valid  (scrub_dbe_valid),
      .scrub_dbe_addr   (scrub_dbe_addr),
      .scrub_sweep_done (scrub_sweep_done)
  );

  // Count waiting cycles per client
  reg  [ MLD_SPM_WAIT_W-1:0] wait_q [0:MLD_SPM_CLIENTS-1];
  reg  [MLD_SPM_CLIENTS-1:0] grant;
  wire [MLD_SPM_CLIENTS-1:0] urgent;

  genvar client;
  generate
    for (client = 0; client < MLD_SPM_CLIENTS; client = client + 1) begin : g_wait
      assign urgent[client] = (wait_q[client] >= MLD_SPM_URGENT_WAIT[MLD_SPM_WAIT_W-1:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_q[client] <= {MLD_SPM_WAIT_W{1'b0}};
        end else if (!req_valid[client] || grant[client]) begin
          wait_q[client] <= {MLD_SPM_WAIT_W{1'b0}};
        end else if (!urgent[client]) begin
          wait_q[client] <= wait_q[client] + 1'b1;
        end
      end
    end
  endgenerate

  // Bank group of each client, every pair of clients in one group shares a bank
  wire [1:0] req_group[0:MLD_SPM_CLIENTS-1];

  assign req_group[MLD_SPM_C_ACT] = feed_act_req_addr[7:6];
  assign req_group[MLD_SPM_C_WGT] = feed_wgt_req_addr[7:6];
  assign req_group[MLD_SPM_C_DMA] = dma_spm_req_addr[7:6];
  assign req_group[MLD_SPM_C_VWR] = vpu_wr_req_addr[7:6];
  assign req_group[MLD_SPM_C_VRD] = vpu_rd_req_addr[7:6];

  // Record clients granted past an urgent client of their group
  // A client that passed an urgent one once stays behind it until that one is granted, so no client can pass a waiting client twice.
  reg [MLD_SPM_CLIENTS-1:0] passed_q[0:MLD_SPM_CLIENTS-1];

  genvar waiter;
  genvar passer;
  generate
    for (waiter = 0; waiter < MLD_SPM_CLIENTS; waiter = waiter + 1) begin : g_passed
      wire [MLD_SPM_CLIENTS-1:0] same_group;

      for (passer = 0; passer < MLD_SPM_CLIENTS; passer = passer + 1) begin : g_group
        assign same_group[passer] = (req_group[passer] == req_group[waiter]);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          passed_q[waiter] <= {MLD_SPM_CLIENTS{1'b0}};
        end else if (!req_valid[waiter] || grant[waiter]) begin
          passed_q[waiter] <= {MLD_SPM_CLIENTS{1'b0}};
        end else if (urgent[waiter]) begin
          passed_q[waiter] <= passed_q[waiter] | (grant & same_group);
        end
      end
    end
  endgenerate

  // Rank clients from the registered wait counters
  // The rank arrives from flops, so only the group compare and one wide AND follow the addresses.
  reg [MLD_SPM_CLIENTS-1:0] ahead[0:MLD_SPM_CLIENTS-1];
  integer first;
  integer second;
  integer order;
  integer rank_urgent[0:MLD_SPM_CLIENTS-1];
  integer rank_normal[0:MLD_SPM_CLIENTS-1];

  always @* begin
    for (order = 0; order < MLD_SPM_CLIENTS; order = order + 1) begin
      rank_urgent[MLD_SPM_URGENT_ORDER[order*3+:3]] = order;
      rank_normal[MLD_SPM_NORMAL_ORDER[order*3+:3]] = order;
    end
    for (first = 0; first < MLD_SPM_CLIENTS; first = first + 1) begin
      for (second = 0; second < MLD_SPM_CLIENTS; second = second + 1) begin
        if (first == second) begin
          ahead[second][first] = 1'b0;
        end else if (passed_q[second][first]) begin
          ahead[second][first] = 1'b0;
        end else if (passed_q[first][second]) begin
          ahead[second][first] = 1'b1;
        end else if (urgent[first] != urgent[second]) begin
          ahead[second][first] = urgent[first];
        end else if (urgent[first]) begin
          ahead[second][first] = (rank_urgent[first] < rank_urgent[second]);
        end else begin
          ahead[second][first] = (rank_normal[first] < rank_normal[second]);
        end
      end
    end
  end

  // Keep clients off the bank of a forced scrub
  wire [MLD_SPM_CLIENTS-1:0] scrub_blocks;
  wire [MLD_SPM_CLIENTS-1:0] eligible;

  genvar client_index;
  generate
    for (
        client_index = 0; client_index < MLD_SPM_CLIENTS; client_index = client_index + 1
    ) begin : g_eligible
      assign scrub_blocks[client_index] = scrub_forced &&
          ((req_banks[client_index] & scrub_banks) != 16'h0000);
      assign eligible[client_index] = req_valid[client_index] && !scrub_blocks[client_index] &&
          !init_active_q;
    end
  endgenerate

  // Grant the first eligible client of each bank group, then the idle scrub
  reg [MLD_SPM_CLIENTS-1:0] beaten;
  reg [MLD_SPM_BANKS-1:0] taken;
  integer rival;
  integer slot;

  always @* begin
    for (slot = 0; slot < MLD_SPM_CLIENTS; slot = slot + 1) begin
      beaten[slot] = 1'b0;
      for (rival = 0; rival < MLD_SPM_CLIENTS; rival = rival + 1) begin
        if (ahead[slot][rival] && eligible[rival] && (req_group[rival] == req_group[slot])) begin
          beaten[slot] = 1'b1;
        end
      end
      grant[slot] = eligible[slot] && !beaten[slot];
    end

    taken = {MLD_SPM_BANKS{1'b0}};
    for (slot = 0; slot < MLD_SPM_CLIENTS; slot = slot + 1) begin
      if (grant[slot]) begin
        taken = taken | req_banks[slot];
      end
    end
    scrub_grant = !init_active_q &&
        (scrub_forced || (scrub_want && ((scrub_banks & taken) == 16'h0000)));
  end

  assign spm_act_req_ready = grant[MLD_SPM_C_ACT];
  assign spm_wgt_req_ready = grant[MLD_SPM_C_WGT];
  assign spm_dma_req_ready = grant[MLD_SPM_C_DMA];
  assign spm_vwr_req_ready = grant[MLD_SPM_C_VWR];
  assign spm_vrd_req_ready = grant[MLD_SPM_C_VRD];

  // Watch client writes to the word under scrub
  wire dma_writes = grant[MLD_SPM_C_DMA] && dma_spm_req_write;
  wire vwr_writes = grant[MLD_SPM_C_VWR];

  always @* begin
    scrub_snoop_lanes = {MLD_SPM_LANES{1'b0}};
    if (dma_writes && req_banks[MLD_SPM_C_DMA][scrub_bank] && (req_row[MLD_SPM_C_DMA] == scrub_row)) begin
      scrub_snoop_lanes = scrub_snoop_lanes | dma_spm_req_wmask[scrub_bank[0]*4+:4];
    end
    if (vwr_writes && req_banks[MLD_SPM_C_VWR][scrub_bank] && (req_row[MLD_SPM_C_VWR] == scrub_row)) begin
      scrub_snoop_lanes = scrub_snoop_lanes | vpu_wr_req_wmask[scrub_bank[1:0]*4+:4];
    end
  end

  // Steer the granted operation into each bank
  genvar bank;
  generate
    for (bank = 0; bank < MLD_SPM_BANKS; bank = bank + 1) begin : g_bank
      localparam DMA_SLICE = bank % 2;
      localparam WIDE_SLICE = bank % 4;

      wire own_act = grant[MLD_SPM_C_ACT] && req_banks[MLD_SPM_C_ACT][bank];
      wire own_wgt = grant[MLD_SPM_C_WGT] && req_banks[MLD_SPM_C_WGT][bank];
      wire own_dma = grant[MLD_SPM_C_DMA] && req_banks[MLD_SPM_C_DMA][bank];
      wire own_vwr = grant[MLD_SPM_C_VWR] && req_banks[MLD_SPM_C_VWR][bank];
      wire own_vrd = grant[MLD_SPM_C_VRD] && req_banks[MLD_SPM_C_VRD][bank];
      wire own_scrub = scrub_grant && scrub_banks[bank];

      reg op_valid;
      reg op_write;
      reg [ROW_W-1:0] op_row;
      reg [MLD_SPM_LANES-1:0] op_lane_en;
      reg [MLD_SPM_WORD_W-1:0] op_wdata;

      always @* begin
        op_valid   = init_active_q || own_act || own_wgt || own_dma || own_vwr || own_vrd || own_scrub;
        op_write   = init_active_q || (own_dma && dma_spm_req_write) || own_vwr || (own_scrub && scrub_write);
        op_row = {ROW_W{1'b0}};
        op_lane_en = {MLD_SPM_LANES{1'b1}};
        op_wdata = {MLD_SPM_WORD_W{1'b0}};
        if (init_active_q) begin
          op_row = init_row_q;
        end else if (own_act) begin
          op_row = req_row[MLD_SPM_C_ACT];
        end else if (own_wgt) begin
          op_row = req_row[MLD_SPM_C_WGT];
        end else if (own_dma) begin
          op_row     = req_row[MLD_SPM_C_DMA];
          op_lane_en = dma_spm_req_wmask[DMA_SLICE*4+:4];
          op_wdata   = dma_spm_req_wdata[DMA_SLICE*MLD_SPM_WORD_W+:MLD_SPM_WORD_W];
        end else if (own_vwr) begin
          op_row     = req_row[MLD_SPM_C_VWR];
          op_lane_en = vpu_wr_req_wmask[WIDE_SLICE*4+:4];
          op_wdata   = vpu_wr_req_wdata[WIDE_SLICE*MLD_SPM_WORD_W+:MLD_SPM_WORD_W];
        end else if (own_vrd) begin
          op_row = req_row[MLD_SPM_C_VRD];
        end else if (own_scrub) begin
          op_row     = scrub_row;
          op_lane_en = scrub_lane_en;
          op_wdata   = scrub_wdata;
        end
      end

      // Follow the scratchpad half of each read to its corrected lanes
      reg upper_q1;
      reg upper_q2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          upper_q1 <= 1'b0;
          upper_q2 <= 1'b0;
        end else begin
          upper_q1 <= op_row[ROW_W-1];
          upper_q2 <= upper_q1;
        end
      end

      assign rd_lane_upper[bank*MLD_SPM_LANES+:MLD_SPM_LANES] = {MLD_SPM_LANES{upper_q2}};

      mld_spm_bank #(
          .ROW_W(ROW_W)
      ) u_bank (
          .clk       (clk),
          .rst_n     (rst_n),
          .op_valid  (op_valid),
          .op_write  (op_write),
          .op_row    (op_row),
          .op_lane_en(op_lane_en),
          .op_wdata  (op_wdata),
          .rd_valid  (bank_rd_valid[bank]),
          .rd_data   (bank_rd_data[bank*MLD_SPM_WORD_W+:MLD_SPM_WORD_W]),
          .rd_corr   (bank_rd_corr[bank*MLD_SPM_LANES+:MLD_SPM_LANES]),
          .rd_unc    (bank_rd_unc[bank*MLD_SPM_LANES+:MLD_SPM_LANES])
      );
    end
  endgenerate

  // Track reads to the response stage
  reg [MLD_SPM_CLIENTS-1:0] rd_q1;
  reg [MLD_SPM_CLIENTS-1:0] rd_q2;
  reg [2:0] sel_q1[0:MLD_SPM_CLIENTS-1];
  reg [2:0] sel_q2[0:MLD_SPM_CLIENTS-1];
  wire [2:0] req_sel[0:MLD_SPM_CLIENTS-1];

  assign req_sel[MLD_SPM_C_ACT] = {1'b0, feed_act_req_addr[7:6]};
  assign req_sel[MLD_SPM_C_WGT] = {1'b0, feed_wgt_req_addr[7:6]};
  assign req_sel[MLD_SPM_C_DMA] = dma_spm_req_addr[7:5];
  assign req_sel[MLD_SPM_C_VWR] = 3'd0;
  assign req_sel[MLD_SPM_C_VRD] = {1'b0, vpu_rd_req_addr[7:6]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q1 <= {MLD_SPM_CLIENTS{1'b0}};
      rd_q2 <= {MLD_SPM_CLIENTS{1'b0}};
    end else begin
      rd_q1 <= grant & ~req_write;
      rd_q2 <= rd_q1;
    end
  end

  integer index;
  always @(posedge clk) begin
    for (index = 0; index < MLD_SPM_CLIENTS; index = index + 1) begin
      sel_q1[index] <= req_sel[index];
      sel_q2[index] <= sel_q1[index];
    end
  end

  // Register responses
  reg act_rsp_valid_q;
  reg wgt_rsp_valid_q;
  reg vrd_rsp_valid_q;
  reg dma_rsp_valid_q;
  reg [511:0] act_rsp_data_q;
  reg [511:0] wgt_rsp_data_q;
  reg [511:0] vrd_rsp_data_q;
  reg [255:0] dma_rsp_data_q;
  reg [15:0] act_rsp_poison_q;
  reg [15:0] wgt_rsp_poison_q;
  reg [15:0] vrd_rsp_poison_q;
  reg [7:0] dma_rsp_poison_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_rsp_valid_q <= 1'b0;
      wgt_rsp_valid_q <= 1'b0;
      vrd_rsp_valid_q <= 1'b0;
      dma_rsp_valid_q <= 1'b0;
    end else begin
      act_rsp_valid_q <= rd_q2[MLD_SPM_C_ACT];
      wgt_rsp_valid_q <= rd_q2[MLD_SPM_C_WGT];
      vrd_rsp_valid_q <= rd_q2[MLD_SPM_C_VRD];
      dma_rsp_valid_q <= rd_q2[MLD_SPM_C_DMA];
    end
  end

  always @(posedge clk) begin
    if (rd_q2[MLD_SPM_C_ACT]) begin
      act_rsp_data_q   <= bank_rd_data[sel_q2[MLD_SPM_C_ACT][1:0]*512+:512];
      act_rsp_poison_q <= bank_rd_unc[sel_q2[MLD_SPM_C_ACT][1:0]*16+:16];
    end
    if (rd_q2[MLD_SPM_C_WGT]) begin
      wgt_rsp_data_q   <= bank_rd_data[sel_q2[MLD_SPM_C_WGT][1:0]*512+:512];
      wgt_rsp_poison_q <= bank_rd_unc[sel_q2[MLD_SPM_C_WGT][1:0]*16+:16];
    end
    if (rd_q2[MLD_SPM_C_VRD]) begin
      vrd_rsp_data_q   <= bank_rd_data[sel_q2[MLD_SPM_C_VRD][1:0]*512+:512];
      vrd_rsp_poison_q <= bank_rd_unc[sel_q2[MLD_SPM_C_VRD][1:0]*16+:16];
    end
    if (rd_q2[MLD_SPM_C_DMA]) begin
      dma_rsp_data_q   <= bank_rd_data[sel_q2[MLD_SPM_C_DMA]*256+:256];
      dma_rsp_poison_q <= bank_rd_unc[sel_q2[MLD_SPM_C_DMA]*8+:8];
    end
  end

  assign spm_act_rsp_valid  = act_rsp_valid_q;
  assign spm_wgt_rsp_valid  = wgt_rsp_valid_q;
  assign spm_vrd_rsp_valid  = vrd_rsp_valid_q;
  assign spm_dma_rsp_valid  = dma_rsp_valid_q;
  assign spm_act_rsp_data   = act_rsp_data_q;
  assign spm_wgt_rsp_data   = wgt_rsp_data_q;
  assign spm_vrd_rsp_data   = vrd_rsp_data_q;
  assign spm_dma_rsp_data   = dma_rsp_data_q;
  assign spm_act_rsp_poison = act_rsp_poison_q;
  assign spm_wgt_rsp_poison = wgt_rsp_poison_q;
  assign spm_vrd_rsp_poison = vrd_rsp_poison_q;
  assign spm_dma_rsp_poison = dma_rsp_poison_q;

  // Register corrected lanes of every read, then count them in a tree
  reg [MLD_SPM_BANKS*MLD_SPM_LANES-1:0] corr_q;
  reg [3:0] ecc_corr_q;
  wire [2:0] bank_count[0:15];
  wire [3:0] pair_count[0:7];
  wire [4:0] quad_count[0:3];
  wire [5:0] half_count[0:1];
  wire [6:0] corr_sum = {1'b0, half_count[0]} + {1'b0, half_count[1]};
  reg [MLD_SPM_BANKS*MLD_SPM_LANES-1:0] upper_corr_q;
  reg [7:0] ecc_corr_job_q;
  wire [2:0] upper_bank_count[0:15];
  wire [3:0] upper_pair_count[0:7];
  wire [4:0] upper_quad_count[0:3];
  wire [5:0] upper_half_count[0:1];
  wire [6:0] upper_sum = {1'b0, upper_half_count[0]} + {1'b0, upper_half_count[1]};
  wire [6:0] lower_sum = corr_sum - upper_sum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_q       <= {(MLD_SPM_BANKS * MLD_SPM_LANES) {1'b0}};
      upper_corr_q <= {(MLD_SPM_BANKS * MLD_SPM_LANES) {1'b0}};
    end else begin
      corr_q       <= bank_rd_corr & rd_lane_valid;
      upper_corr_q <= bank_rd_corr & rd_lane_valid & rd_lane_upper;
    end
  end

  genvar node;
  generate
    for (node = 0; node < 16; node = node + 1) begin : g_count_bank
      assign rd_lane_valid[node*4+:4] = {4{bank_rd_valid[node]}};
      assign bank_count[node] = {2'd0, corr_q[node*4]} + {2'd0, corr_q[node*4+1]}
                              + {2'd0, corr_q[node*4+2]} + {2'd0, corr_q[node*4+3]};
    end
    for (node = 0; node < 8; node = node + 1) begin : g_count_pair
      assign pair_count[node] = {1'b0, bank_count[2*node]} + {1'b0, bank_count[2*node+1]};
    end
    for (node = 0; node < 4; node = node + 1) begin : g_count_quad
      assign quad_count[node] = {1'b0, pair_count[2*node]} + {1'b0, pair_count[2*node+1]};
    end
    for (node = 0; node < 2; node = node + 1) begin : g_count_half
      assign half_count[node] = {1'b0, quad_count[2*node]} + {1'b0, quad_count[2*node+1]};
    end
  endgenerate

  // Count the corrections of the upper half, which tag 1 owns
  generate
    for (node = 0; node < 16; node = node + 1) begin : g_upper_bank
      assign upper_bank_count[node] = {2'd0, upper_corr_q[node*4]} +
          {2'd0, upper_corr_q[node*4+1]} + {2'd0, upper_corr_q[node*4+2]} +
          {2'd0, upper_corr_q[node*4+3]};
    end
    for (node = 0; node < 8; node = node + 1) begin : g_upper_pair
      assign upper_pair_count[node] = {1'b0, upper_bank_count[2*node]} +
          {1'b0, upper_bank_count[2*node+1]};
    end
    for (node = 0; node < 4; node = node + 1) begin : g_upper_quad
      assign upper_quad_count[node] = {1'b0, upper_pair_count[2*node]} +
          {1'b0, upper_pair_count[2*node+1]};
    end
    for (node = 0; node < 2; node = node + 1) begin : g_upper_half
      assign upper_half_count[node] = {1'b0, upper_quad_count[2*node]} +
          {1'b0, upper_quad_count[2*node+1]};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_corr_q     <= 4'd0;
      ecc_corr_job_q <= 8'd0;
    end else begin
      ecc_corr_q          <= (corr_sum > 7'd15) ? 4'd15 : corr_sum[3:0];
      ecc_corr_job_q[3:0] <= (lower_sum > 7'd15) ? 4'd15 : lower_sum[3:0];
      ecc_corr_job_q[7:4] <= (upper_sum > 7'd15) ? 4'd15 : upper_sum[3:0];
    end
  end

  assign spm_ecc_corr = ecc_corr_q;
  assign spm_ecc_corr_job = ecc_corr_job_q;

  // Route a scrubber double-bit error to the job that owns its half
  reg dbe_valid_q;
  reg [SPM_AW-1:0] dbe_addr_q;
  reg job_err_valid_q;
  reg job_err_tag_q;
  reg scrub_alarm_q;
  wire dbe_tag = scrub_dbe_addr[SPM_AW-1];
  wire dbe_owned = cmd_job_active[dbe_tag];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbe_valid_q     <= 1'b0;
      dbe_addr_q      <= {SPM_AW{1'b0}};
      job_err_valid_q <= 1'b0;
      job_err_tag_q   <= 1'b0;
      scrub_alarm_q   <= 1'b0;
    end else begin
      dbe_valid_q     <= scrub_dbe_valid;
      job_err_valid_q <= scrub_dbe_valid && dbe_owned;
      scrub_alarm_q   <= scrub_dbe_valid && !dbe_owned;
      if (scrub_dbe_valid) begin
        dbe_addr_q    <= scrub_dbe_addr;
        job_err_tag_q <= dbe_tag;
      end
    end
  end

  assign spm_scrub_dbe_valid = dbe_valid_q;
  assign spm_scrub_dbe_addr  = dbe_addr_q;
  assign spm_job_err_valid   = job_err_valid_q;
  assign spm_job_err_tag     = job_err_tag_q;
  assign spm_job_err_addr    = dbe_addr_q;
  assign spm_scrub_alarm     = scrub_alarm_q;

  // Duplicate job error valid for mld_saf
  // Keep the duplicate inverted, because synthesis merges two flops with the same input and reset.
  (* keep *)
  reg job_err_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_err_valid_dup_n_q <= 1'b1;
    end else begin
      job_err_valid_dup_n_q <= !(scrub_dbe_valid && dbe_owned);
    end
  end

  assign spm_job_err_valid_dup = !job_err_valid_dup_n_q;

endmodule
