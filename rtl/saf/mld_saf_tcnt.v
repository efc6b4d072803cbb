// Tile element counters

module mld_saf_tcnt (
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
    saf_tcnt_valid,
    saf_tcnt_slot,
    saf_tcnt_ok,
    feed_done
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
  output saf_tcnt_valid;
  output [MLD_SLOT_W-1:0] saf_tcnt_slot;
  output saf_tcnt_ok;
  output [MLD_SLOTS-1:0] feed_done;

  integer s0;
  integer s1;
  integer s2;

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
  reg [MLD_SLOTS-1:0] window_q;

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
  wire [2:0] iss_chk = !rcv_iss_tile[MLD_TC_CHKEN] ? 3'd0 : (iss_int ? 3'd4 : 3'd6);
  wire [MLD_TC_OPK_W-1:0] iss_opk = rcv_iss_tile[MLD_TC_OPK_LSB+:MLD_TC_OPK_W];
  wire iss_window = (iss_opk == MLD_OPK_DW) || (iss_opk == MLD_OPK_POOL);
  wire [2:0] iss_ofmt = rcv_iss_tile[MLD_TC_TAG] ?
      cmd_vcfg[MLD_VCFG_W+MLD_VC_OFMT_LSB+:MLD_VC_OFMT_W] : cmd_vcfg[MLD_VC_OFMT_LSB+:MLD_VC_OFMT_W];

  // Capture the record, then form the array row count a cycle later
  // Window tiles run in mld_vpu alone, so their feed, array and checker counts stay zero.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s0 = 0; s0 < MLD_SLOTS; s0 = s0 + 1) begin
        exp_pass_q[s0] <= {(MLD_TC_KLEN_W + 1) {1'b0}};
        exp_rows_q[s0] <= 10'd0;
        exp_data_q[s0] <= 9'd0;
        exp_wr_q[s0]   <= 16'd0;
        exp_all_q[s0]  <= {MLD_SAF_CNT_W{1'b0}};
      end
      sized_q  <= {MLD_SLOTS{1'b0}};
      window_q <= {MLD_SLOTS{1'b0}};
    end else begin
      for (s0 = 0; s0 < MLD_SLOTS; s0 = s0 + 1) begin
        if (!sized_q[s0]) begin
          exp_all_q[s0] <= exp_pass_q[s0] * exp_rows_q[s0];
          sized_q[s0]   <= 1'b1;
        end
      end
      if (issue) begin
        exp_pass_q[rcv_iss_slot] <= iss_window ? {(MLD_TC_KLEN_W + 1) {1'b0}} : iss_pass;
        exp_rows_q[rcv_iss_slot] <= iss_window ? 10'd0 : {1'b0, iss_mrows} + {7'd0, iss_chk};
        window_q[rcv_iss_slot] <= iss_window;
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
  // A window tile gets no verdict, so its tile end alone completes it.
  reg tcnt_any;
  reg [MLD_SLOT_W-1:0] tcnt_pick;
  reg tcnt_ok_d;
  always @* begin
    tcnt_any  = 1'b0;
    tcnt_pick = {MLD_SLOT_W{1'b0}};
    for (s2 = MLD_SLOTS - 1; s2 >= 0; s2 = s2 - 1) begin
      if ((seen_vrd_q[s2] || window_q[s2]) && seen_tend_q[s2]) begin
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

  // Slots whose feed rows are all counted
  genvar slot;
  generate
    for (slot = 0; slot < MLD_SLOTS; slot = slot + 1) begin : g_feed_done
      assign feed_done[slot] = sized_q[slot] && (cnt_feed_q[slot] == exp_all_q[slot]);
    end
  endgenerate

endmodule
