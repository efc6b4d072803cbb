// Checker assertions

module mld_chk_sva #(
    parameter int PCOLS   = 35,
    parameter int ROW_LAT = 23,
    parameter int ALIGN   = 15
) (
    input logic clk,
    input logic rst_n,
    input logic issue,
    input logic handshake,
    input logic issue_window,
    input logic [1:0] issue_slot,
    input logic fin_valid,
    input logic [1:0] fin_slot,
    input logic end_r0,
    input logic res_valid,
    input logic res_end,
    input logic lane_done,
    input logic chk_vrd_valid,
    input logic [PCOLS-1:0] chk_vrd_role_fail,
    input logic [PCOLS-1:0] chk_vrd_obs_fail,
    input logic [PCOLS-1:0] chk_vrd_obs_eval,
    input logic dump_row,
    input logic dump_start,
    input logic dump_active,
    input logic dump_reading,
    input logic dump_issue,
    input logic dump_busy
);

  // Check a tile's rows wait for its n term, two cycles after the issue
  plan_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      fin_valid |-> !(issue && (issue_slot == fin_slot)) &&
      !($past(
      issue
  ) && ($past(
      issue_slot
  ) == fin_slot)))
  else $error("finished row of slot %0d arrived before its plan", fin_slot);

  // Track the slots that hold a window tile
  logic [3:0] window_slot;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_slot <= '0;
    end else if (handshake) begin
      window_slot[issue_slot] <= issue_window;
    end
  end

  // Check a window tile never sends a finished row
  window_no_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      fin_valid |-> !window_slot[fin_slot] && !(handshake && issue_window && (issue_slot == fin_slot)))
  else $error("finished row for the window tile in slot %0d", fin_slot);

  // Check every tile end gives exactly one verdict a fixed time later
  verdict_follows_end :
  assert property (@(posedge clk) disable iff (!rst_n) end_r0 |-> ##(ROW_LAT+1) chk_vrd_valid)
  else $error("tile end without a verdict");

  verdict_has_end :
  assert property (@(posedge clk) disable iff (!rst_n) chk_vrd_valid |-> $past(end_r0, ROW_LAT + 1))
  else $error("verdict without a tile end");

  // Check the column results meet the tile's last row check
  columns_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) lane_done |-> ##ALIGN(res_valid && res_end))
  else $error("column results out of step with the row checks");

  // Check a column is never both a failing role and an observer
  roles_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_vrd_valid |-> ((chk_vrd_role_fail & (chk_vrd_obs_fail | chk_vrd_obs_eval)) == '0))
  else $error("role and observer results overlap");

  // Check a dump never overlaps the next dumped tile
  dump_ram_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(dump_row && dump_reading))
  else $error("dump rows written while the previous dump is read");

  dump_not_restarted :
  assert property (@(posedge clk) disable iff (!rst_n) !(dump_start && dump_active))
  else $error("dump started before the previous one finished");

  // Check no dumped tile is issued while another dump is owed
  dump_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) !(dump_issue && dump_busy))
  else $error("dumped tile issued while chk_dump_busy is high");

endmodule

bind mld_chk mld_chk_sva #(
    .PCOLS  (DCOLS + 3),
    .ROW_LAT(ROW_LAT),
    .ALIGN  (ALIGN)
) u_chk_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .issue            (issue),
    .handshake        (rcv_iss_valid && feed_iss_ready),
    .issue_window     (issue_window),
    .issue_slot       (rcv_iss_slot),
    .fin_valid        (acc_fin_valid),
    .fin_slot         (acc_fin_tag[MLD_RT_SLOT_LSB+:MLD_SLOT_W]),
    .end_r0           (end_r0),
    .res_valid        (res_valid),
    .res_end          (res_end),
    .lane_done        (lane_res_valid[0]),
    .chk_vrd_valid    (chk_vrd_valid),
    .chk_vrd_role_fail(chk_vrd_role_fail),
    .chk_vrd_obs_fail (chk_vrd_obs_fail),
    .chk_vrd_obs_eval (chk_vrd_obs_eval),
    .dump_row         (dump_row),
    .dump_start       (dump_start),
    .dump_active      (u_dump.active_q),
    .dump_reading     (u_dump.active_q && (u_dump.in_csum || u_dump.in_mag)),
    .dump_issue       (dump_issue),
    .dump_busy        (dump_busy_q)
);

// Checker lane assertions

module mld_chk_lane_sva (
    input logic clk,
    input logic rst_n,
    input logic [3:0] take
);

  // Check the snapshot enable copies never disagree
  take_copies :
  assert property (@(posedge clk) disable iff (!rst_n) (take == 4'b0000) || (take == 4'b1111))
  else $error("snapshot enable copies disagree: %b", take);

endmodule

bind mld_chk_lane mld_chk_lane_sva u_lane_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .take (take_q)
);
