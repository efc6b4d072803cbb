// Operand feed

module mld_feed (
    clk,
    rst_n,
    rcv_iss_valid,
    feed_iss_ready,
    rcv_iss_slot,
    rcv_iss_tile,
    rcv_iss_role,
    rcv_iss_sel,
    cmd_a_slices,
    cmd_b_slices,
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
    vpu_credit,
    feed_act,
    feed_row_valid,
    feed_row_tag,
    feed_wld_valid,
    feed_wld_k,
    feed_wld_buf,
    feed_wld_int,
    feed_wld_narrow,
    feed_wld_wide,
    feed_wld_sel,
    feed_poison_valid,
    feed_poison_slot,
    feed_poison_addr,
    feed_seq_state,
    feed_cse_wrow_valid,
    feed_cse_wrow,
    feed_cse_wrow_int,
    feed_cse_wrow_first,
    feed_cse_wrow_last,
    feed_cse_wrow_slot,
    feed_cse_arow_valid,
    feed_cse_arow,
    feed_cse_arow_int,
    feed_cse_arow_first,
    feed_cse_arow_last,
    feed_cse_arow_chk,
    feed_cse_arow_tend,
    cse_wrow_ready,
    cse_wide_valid,
    cse_wide,
    cse_chk_valid,
    cse_chk_row,
    feed_row_valid_dup,
    feed_seq_tap
);
  parameter ROWS = 32;
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;
  parameter L = 3;

  `include "mld_defs.vh"
  `include "mld_feed_defs.vh"

  localparam PCOLS = DCOLS + 3;

  input clk;
  input rst_n;
  input rcv_iss_valid;
  output feed_iss_ready;
  input [MLD_SLOT_W-1:0] rcv_iss_slot;
  input [MLD_TC_W-1:0] rcv_iss_tile;
  // Roles are used downstream; the feed needs only the weight remap
  /* verilator lint_off UNUSEDSIGNAL */
  input [PCOLS*MLD_ROLE_W-1:0] rcv_iss_role;
  /* verilator lint_on UNUSEDSIGNAL */
  input [PCOLS*MLD_SEL_W-1:0] rcv_iss_sel;
  input [4*8-1:0] cmd_a_slices;
  input [8*8-1:0] cmd_b_slices;
  output feed_act_req_valid;
  input spm_act_req_ready;
  output [MLD_FEED_AW-1:0] feed_act_req_addr;
  input spm_act_rsp_valid;
  input [511:0] spm_act_rsp_data;
  input [15:0] spm_act_rsp_poison;
  output feed_wgt_req_valid;
  input spm_wgt_req_ready;
  output [MLD_FEED_AW-1:0] feed_wgt_req_addr;
  input spm_wgt_rsp_valid;
  input [511:0] spm_wgt_rsp_data;
  input [15:0] spm_wgt_rsp_poison;
  input vpu_credit;
  output [ROWS*MLD_ACT_W-1:0] feed_act;
  output feed_row_valid;
  output [MLD_RT_W-1:0] feed_row_tag;
  output feed_wld_valid;
  output [MLD_FEED_KI_W-1:0] feed_wld_k;
  output feed_wld_buf;
  output feed_wld_int;
  output [DCOLS*MLD_OP_W-1:0] feed_wld_narrow;
  output [2*MLD_WOP_W-1:0] feed_wld_wide;
  output [PCOLS*MLD_SEL_W-1:0] feed_wld_sel;
  output reg feed_poison_valid;
  output reg [MLD_SLOT_W-1:0] feed_poison_slot;
  output reg [MLD_FEED_AW-1:0] feed_poison_addr;
  output [MLD_FEED_ST_W-1:0] feed_seq_state;
  output feed_cse_wrow_valid;
  output [DCOLS*MLD_OP_W-1:0] feed_cse_wrow;
  output feed_cse_wrow_int;
  output feed_cse_wrow_first;
  output feed_cse_wrow_last;
  output [MLD_SLOT_W-1:0] feed_cse_wrow_slot;
  output feed_cse_arow_valid;
  output [ROWS*MLD_OP_W-1:0] feed_cse_arow;
  output feed_cse_arow_int;
  output feed_cse_arow_first;
  output feed_cse_arow_last;
  output feed_cse_arow_chk;
  output feed_cse_arow_tend;
  input cse_wrow_ready;
  input cse_wide_valid;
  input [2*MLD_WOP_W-1:0] cse_wide;
  input cse_chk_valid;
  input [MLD_FEED_NCHK*ROWS*MLD_OP_W-1:0] cse_chk_row;
  output feed_row_valid_dup;
  output [MLD_TC_W+MLD_SLOT_W+98:0] feed_seq_tap;

  // Capture the weight remap with the tile
  reg [PCOLS*MLD_SEL_W-1:0] sel_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_q <= {PCOLS * MLD_SEL_W{1'b0}};
    end else if (rcv_iss_valid && feed_iss_ready) begin
      sel_q <= rcv_iss_sel;
    end
  end

  // Sequence passes
  wire launch_valid;
  wire launch_ready;
  wire [MLD_FEED_PD_W-1:0] launch_pass;
  wire pass_done;

  mld_feed_seq #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB),
      .L(L)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .rcv_iss_valid(rcv_iss_valid),
      .feed_iss_ready(feed_iss_ready),
      .rcv_iss_slot(rcv_iss_slot),
      .rcv_iss_tile(rcv_iss_tile),
      .cmd_a_slices(cmd_a_slices),
      .cmd_b_slices(cmd_b_slices),
      .launch_ready(launch_ready),
      .pass_done(pass_done),
      .launch_valid(launch_valid),
      .launch_pass(launch_pass),
      .seq_state(feed_seq_state)
  );

  // Load weights
  wire pass_push_valid;
  wire [MLD_FEED_PD_W-1:0] pass_push_word;
  wire wgt_poison_valid;
  wire [MLD_SLOT_W-1:0] wgt_poison_slot;
  wire [MLD_FEED_AW-1:0] wgt_poison_addr;

  mld_feed_wld #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB),
      .L(L)
  ) u_wld (
      .clk(clk),
      .rst_n(rst_n),
      .launch_valid(launch_valid),
      .launch_ready(launch_ready),
      .launch_pass(launch_pass),
      .launch_sel(sel_q),
      .feed_wgt_req_valid(feed_wgt_req_valid),
      .spm_wgt_req_ready(spm_wgt_req_ready),
      .feed_wgt_req_addr(feed_wgt_req_addr),
      .spm_wgt_rsp_valid(spm_wgt_rsp_valid),
      .spm_wgt_rsp_data(spm_wgt_rsp_data),
      .spm_wgt_rsp_poison(spm_wgt_rsp_poison),
      .feed_cse_wrow_valid(feed_cse_wrow_valid),
      .feed_cse_wrow(feed_cse_wrow),
      .feed_cse_wrow_int(feed_cse_wrow_int),
      .feed_cse_wrow_first(feed_cse_wrow_first),
      .feed_cse_wrow_last(feed_cse_wrow_last),
      .feed_cse_wrow_slot(feed_cse_wrow_slot),
      .cse_wrow_ready(cse_wrow_ready),
      .cse_wide_valid(cse_wide_valid),
      .cse_wide(cse_wide),
      .feed_wld_valid(feed_wld_valid),
      .feed_wld_k(feed_wld_k),
      .feed_wld_buf(feed_wld_buf),
      .feed_wld_int(feed_wld_int),
      .feed_wld_narrow(feed_wld_narrow),
      .feed_wld_wide(feed_wld_wide),
      .feed_wld_sel(feed_wld_sel),
      .pass_push_valid(pass_push_valid),
      .pass_push_word(pass_push_word),
      .poison_valid(wgt_poison_valid),
      .poison_slot(wgt_poison_slot),
      .poison_addr(wgt_poison_addr)
  );

  // Issue rows
  wire act_poison_valid;
  wire [MLD_SLOT_W-1:0] act_poison_slot;
  wire [MLD_FEED_AW-1:0] act_poison_addr;

  mld_feed_row #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB),
      .L(L)
  ) u_row (
      .clk(clk),
      .rst_n(rst_n),
      .pass_push_valid(pass_push_valid),
      .pass_push_word(pass_push_word),
      .feed_act_req_valid(feed_act_req_valid),
      .spm_act_req_ready(spm_act_req_ready),
      .feed_act_req_addr(feed_act_req_addr),
      .spm_act_rsp_valid(spm_act_rsp_valid),
      .spm_act_rsp_data(spm_act_rsp_data),
      .spm_act_rsp_poison(spm_act_rsp_poison),
      .vpu_credit(vpu_credit),
      .cse_chk_valid(cse_chk_valid),
      .cse_chk_row(cse_chk_row),
      .feed_act(feed_act),
      .feed_row_valid(feed_row_valid),
      .feed_row_tag(feed_row_tag),
      .feed_cse_arow_valid(feed_cse_arow_valid),
      .feed_cse_arow(feed_cse_arow),
      .feed_cse_arow_int(feed_cse_arow_int),
      .feed_cse_arow_first(feed_cse_arow_first),
      .feed_cse_arow_last(feed_cse_arow_last),
      .feed_cse_arow_chk(feed_cse_arow_chk),
      .feed_cse_arow_tend(feed_cse_arow_tend),
      .pass_done(pass_done),
      .poison_valid(act_poison_valid),
      .poison_slot(act_poison_slot),
      .poison_addr(act_poison_addr),
      .feed_row_valid_dup(feed_row_valid_dup)
  );

  // Merge poison reports, holding a weight report that collides
  reg wgt_held_q;
  reg [MLD_SLOT_W-1:0] wgt_held_slot_q;
  reg [MLD_FEED_AW-1:0] wgt_held_addr_q;
  wire wgt_pending = wgt_held_q || wgt_poison_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_poison_valid <= 1'b0;
      feed_poison_slot <= {MLD_SLOT_W{1'b0}};
      feed_poison_addr <= {MLD_FEED_AW{1'b0}};
      wgt_held_q <= 1'b0;
      wgt_held_slot_q <= {MLD_SLOT_W{1'b0}};
      wgt_held_addr_q <= {MLD_FEED_AW{1'b0}};
    end else begin
      feed_poison_valid <= act_poison_valid || wgt_pending;
      if (act_poison_valid) begin
        feed_poison_slot <= act_poison_slot;
        feed_poison_addr <= act_poison_addr;
      end else if (wgt_held_q) begin
        feed_poison_slot <= wgt_held_slot_q;
        feed_poison_addr <= wgt_held_addr_q;
      end else begin
        feed_poison_slot <= wgt_poison_slot;
        feed_poison_addr <= wgt_poison_addr;
      end
      if (wgt_poison_valid && (act_poison_valid || wgt_held_q)) begin
        wgt_held_q <= 1'b1;
        wgt_held_slot_q <= wgt_poison_slot;
        wgt_held_addr_q <= wgt_poison_addr;
      end else if (!act_poison_valid) begin
        wgt_held_q <= 1'b0;
      end
    end
  end

  // Sequencer inputs for the mld_saf shadow
  assign feed_seq_tap = {
    rcv_iss_valid, rcv_iss_slot, rcv_iss_tile, cmd_a_slices, cmd_b_slices, launch_ready, pass_done
  };

endmodule
