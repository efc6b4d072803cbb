// Checker assertions

module mld_chk_sva #(
    parameter int PCOLS   = 35,
    parameter int END_LAT = 46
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
    input logic res_chken,
    input logic [1:0] walk_done,
    input logic verdict_bank,
    input logic chk_vrd_valid,
    input logic [PCOLS-1:0] chk_vrd_role_fail,
    input logic [PCOLS-1:0] chk_vrd_obs_fail,
    input logic [PCOLS-1:0] chk_vrd_obs_eval,
    input logic dump_row,
    input logic dump_start,
    input logic dump_active,
    input logic dump_reading,
    input logic dump_column_write,
    input logic dump_column_read,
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
  assert property (@(posedge clk) disable iff (!rst_n) end_r0 |-> ##(END_LAT+1) chk_vrd_valid)
  else $error("tile end without a verdict");

  // Cleared by a testbench that forces a stray verdict on purpose
  bit verdict_has_end_on = 1'b1;

  verdict_has_end :
  assert property (@(posedge clk) disable iff (!rst_n || !verdict_has_end_on)
      chk_vrd_valid |-> $past(end_r0, END_LAT + 1))
  else $error("verdict without a tile end");

  // Check the column walk of a checked tile ends just before its verdict is formed
  columns_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_done != 2'b00) |-> ##1 (res_valid && res_end && res_chken))
  else $error("column results out of step with the row checks");

  verdict_bank_walked :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_end && res_chken |-> (verdict_bank ? $past(walk_done[1]) : $past(walk_done[0])))
  else $error("verdict formed from a bank whose walk did not just end");

  // Check a column is never both a failing role and an observer
  roles_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_vrd_valid |-> ((chk_vrd_role_fail & (chk_vrd_obs_fail | chk_vrd_obs_eval)) == '0))
  else $error("role and observer results overlap");

  // Check a dump never overlaps the next dumped tile
  dump_ram_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(dump_row && dump_reading))
  else $error("dump rows written while the previous dump is read");

  // Check the lane words are never written while the dump reads them
  dump_column_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(dump_column_write && dump_column_read))
  else $error("dump lane words written while the previous dump reads them");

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
    .END_LAT(WALK_LAT)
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
    .res_chken        (res_chken),
    .walk_done        (walk_done),
    .verdict_bank     (verdict_bank_q),
    .chk_vrd_valid    (chk_vrd_valid),
    .chk_vrd_role_fail(chk_vrd_role_fail),
    .chk_vrd_obs_fail (chk_vrd_obs_fail),
    .chk_vrd_obs_eval (chk_vrd_obs_eval),
    .dump_row         (dump_row),
    .dump_start       (dump_start),
    .dump_active      (u_dump.active_q),
    .dump_reading     (u_dump.active_q && (u_dump.in_csum || u_dump.in_mag)),
    .dump_column_write(u_dump.column_write),
    .dump_column_read (u_dump.column_read),
    .dump_issue       (dump_issue),
    .dump_busy        (dump_busy_q)
);

// Checker lane assertions

module mld_chk_lane_sva (
    input logic clk,
    input logic rst_n,
    input logic [3:0] take_even,
    input logic [3:0] take_odd
);

  // Check the snapshot enable copies never disagree
  take_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((take_even == 4'b0000) || (take_even == 4'b1111)) &&
      ((take_odd == 4'b0000) || (take_odd == 4'b1111)))
  else $error("snapshot enable copies disagree: %b %b", take_even, take_odd);

  // Check the two banks are never loaded by the same tile end
  one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_even[0] && take_odd[0]))
  else $error("both snapshot banks loaded at once");

endmodule

bind mld_chk_lane mld_chk_lane_sva u_lane_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .take_even(g_bank[0].take_q),
    .take_odd (g_bank[1].take_q)
);

// Column walk assertions

module mld_chk_walk_sva #(
    parameter int PCOLS = 35
) (
    input logic clk,
    input logic rst_n,
    input logic walk_start,
    input logic [PCOLS-1:0] select,
    input logic [$clog2(PCOLS)-1:0] column
);

  // Check a checked tile never ends while its bank still has columns to read. The last column
  // may be read in the cycle the next tile's snapshot is taken.
  walk_not_cut :
  assert property (@(posedge clk) disable iff (!rst_n) walk_start |-> (select[PCOLS-2:0] == '0))
  else $error("tile end while the walk of its bank has columns left, select %b", select);

  // Check the select is one-hot and matches the column number
  select_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(select))
  else $error("walk select not one-hot: %b", select);

  select_column :
  assert property (@(posedge clk) disable iff (!rst_n) (select != '0) |-> select[column])
  else $error("walk column %0d does not match its select %b", column, select);

endmodule

bind mld_chk_walk mld_chk_walk_sva #(
    .PCOLS(PCOLS)
) u_walk_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .walk_start(walk_start),
    .select    (select_q),
    .column    (column_q)
);
