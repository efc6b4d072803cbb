// Feed assertions

module mld_feed_chk #(
    parameter ROWS = 32,
    parameter DCOLS = 32,
    parameter SPM_KIB = 512,
    parameter L = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [ROWS*23-1:0] feed_act,
    input logic feed_row_valid,
    input logic [16:0] feed_row_tag,
    input logic feed_wld_valid,
    input logic [$clog2(ROWS)-1:0] feed_wld_k,
    input logic feed_wld_buf,
    input logic [$clog2(2*L*ROWS+64+1)-1:0] credit,
    input logic vpu_credit,
    input logic spend,
    input logic launch,
    input logic [212:0] launch_pass,
    input logic [31:0] cmd_a_slices,
    input logic [63:0] cmd_b_slices,
    input logic rq_push,
    input logic rq_room,
    input logic act_rsp_valid,
    input logic act_data_room,
    input logic wgt_rsp_valid,
    input logic wgt_data_room,
    input logic cse_wide_valid,
    input logic pending_valid,
    input logic hand_over,
    input logic check_busy,
    input logic wide_room
);
  `include "mld_defs.vh"
  `include "mld_feed_defs.vh"

  wire row_buf = feed_act[MLD_ACT_BUFSEL];

  // Track each weight buffer at row-0 timing
  int loaded[2];
  longint load_start[2];
  longint now;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded[0] <= ROWS;
      loaded[1] <= ROWS;
      now <= 0;
    end else begin
      now <= now + 1;
      if (feed_wld_valid) begin
        if (loaded[feed_wld_buf] == ROWS) begin
          loaded[feed_wld_buf] <= 1;
          load_start[feed_wld_buf] <= now;
        end else begin
          loaded[feed_wld_buf] <= loaded[feed_wld_buf] + 1;
        end
      end
    end
  end

  // Rows read only fully loaded buffers, at least ROWS cycles after the load began
  a_row_after_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    feed_row_valid |-> loaded[row_buf] == ROWS && (load_start[row_buf] + ROWS <= now));

  a_load_not_under_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    feed_wld_valid && feed_row_valid |-> feed_wld_buf != row_buf);

  // Cleared by a testbench that forces a fault on purpose
  bit load_in_order_on = 1'b1;

  a_load_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !load_in_order_on)
    feed_wld_valid |-> feed_wld_k == ((loaded[feed_wld_buf] == ROWS) ? 0 : loaded[feed_wld_buf]));

  // Every lane follows its row by L*k cycles with the same buffer
  genvar lane;
  generate
    for (lane = 1; lane < ROWS; lane++) begin : g_skew
      a_skew :
      assert property (@(posedge clk) disable iff (!rst_n) now > L * lane && $past(
          feed_row_valid, L * lane
      ) |-> feed_act[lane*MLD_ACT_W+MLD_ACT_BUFSEL] == $past(
          row_buf, L * lane
      ));
    end
  endgenerate

  // Credits stay within the initial count and are spent only when held
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit <= MLD_VPU_CREDITS);

  a_credit_spend :
  assert property (@(posedge clk) disable iff (!rst_n) spend |-> credit != 0);

  a_credit_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    vpu_credit && !spend |-> credit < MLD_VPU_CREDITS);

  // Passes launch only on loaded K-slices. The rule holds at the launch, as a B buffer whose
  // stripe runs into the next block reports the smaller count, which drops when that block's buffer
  // is refilled under a tile that does not span it.
  wire tag = launch_pass[MLD_FEED_PD_TAG];
  wire [1:0] a_index = {tag, launch_pass[MLD_FEED_PD_ABUF]};
  wire [2:0] b_index = {tag, launch_pass[MLD_FEED_PD_BBUF_LSB+:2]};
  wire [12:0] slice = launch_pass[MLD_FEED_PD_K0_LSB+:13] >> $clog2(ROWS);
  wire [12:0] a_need = launch_pass[MLD_FEED_PD_CONV] ? {6'd0, launch_pass[MLD_FEED_PD_GRP_LSB+:7]} : slice;
  a_slices_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    launch |-> {5'd0, cmd_a_slices[a_index*8+:8]} > a_need &&
        {5'd0, cmd_b_slices[b_index*8+:8]} > slice);

  // Cleared by a testbench that forces a fault on purpose
  bit bank_parity_on = 1'b1;

  // Back-to-back rows alternate accumulator banks, so odd passes are padded
  a_bank_parity :
  assert property (@(posedge clk) disable iff (!rst_n || !bank_parity_on) now > 0 && feed_row_valid && $past(
      feed_row_valid
  ) |-> feed_row_tag[MLD_RT_ROW_LSB] != $past(
      feed_row_tag[MLD_RT_ROW_LSB]
  ));

  // Queues without backpressure never overflow
  a_pass_queue :
  assert property (@(posedge clk) disable iff (!rst_n) rq_push |-> rq_room);
  // Cleared by a testbench that forces a fault on purpose
  bit act_room_on = 1'b1;

  a_act_room :
  assert property (@(posedge clk) disable iff (!rst_n || !act_room_on) act_rsp_valid |-> act_data_room);
  a_wgt_room :
  assert property (@(posedge clk) disable iff (!rst_n) wgt_rsp_valid |-> wgt_data_room);
  a_wide_paired :
  assert property (@(posedge clk) disable iff (!rst_n) cse_wide_valid |-> pending_valid);
  a_wide_room :
  assert property (@(posedge clk) disable iff (!rst_n) cse_wide_valid |-> wide_room);

  // A pass hands its check rows over only to an empty check stage
  a_check_stage :
  assert property (@(posedge clk) disable iff (!rst_n) hand_over |-> !check_busy);

endmodule

bind mld_feed mld_feed_chk #(
    .ROWS(ROWS),
    .DCOLS(DCOLS),
    .SPM_KIB(SPM_KIB),
    .L(L)
) u_feed_chk (
    .clk(clk),
    .rst_n(rst_n),
    .feed_act(feed_act),
    .feed_row_valid(feed_row_valid),
    .feed_row_tag(feed_row_tag),
    .feed_wld_valid(feed_wld_valid),
    .feed_wld_k(feed_wld_k),
    .feed_wld_buf(feed_wld_buf),
    .credit(u_row.credit_q),
    .vpu_credit(vpu_credit),
    .spend(u_row.spend),
    .launch(launch_valid && launch_ready),
    .launch_pass(launch_pass),
    .cmd_a_slices(cmd_a_slices),
    .cmd_b_slices(cmd_b_slices),
    .rq_push(u_row.pass_push_valid),
    .rq_room(u_row.rq_in_ready),
    .act_rsp_valid(row_rsp_valid),
    .act_data_room(u_row.data_in_ready),
    .wgt_rsp_valid(spm_wgt_rsp_valid),
    .wgt_data_room(u_wld.data_in_ready),
    .cse_wide_valid(cse_wide_valid),
    .pending_valid(u_wld.pend_valid),
    .hand_over(u_row.hand_over),
    .check_busy(u_row.check_busy_q),
    .wide_room(u_wld.wide_in_ready)
);
