// Post-processor checkers

module mld_vpu_chk #(
    parameter SPAW = 16,
    parameter LANE_LAT = 17,
    parameter HOLD = 16
) (
    input logic clk,
    input logic rst_n,
    input logic ib_overflow,
    input logic ib_in_skid,
    input logic ib_skid_valid,
    input logic ib_skid_write,
    input logic out_row,
    input logic res_in_ready,
    input logic dl_lost,
    input logic de_lost,
    input logic dz_match,
    input logic dz_end,
    input logic de_valid,
    input logic [5:0] dq_line,
    input logic [5:0] dz_line,
    input logic vpu_wr_req_valid,
    input logic spm_vwr_req_ready,
    input logic [SPAW-1:0] vpu_wr_req_addr,
    input logic [511:0] vpu_wr_req_wdata,
    input logic [15:0] vpu_wr_req_wmask,
    input logic vpu_tend_valid,
    input logic [3:0] sl_active,
    input logic [1:0] vpu_tend_slot,
    input logic feed_win_valid,
    input logic vpu_win_ready,
    input logic [1:0] feed_win_slot,
    input logic [1:0] feed_win_kind,
    input logic [3:0] feed_win_tap,
    input logic feed_win_plast,
    input logic win_fire,
    input logic win_chain,
    input logic row_go,
    input logic win_go,
    input logic rs_row_pop,
    input logic rs_row_valid,
    input logic [1:0] rs_row_slot,
    input logic [1:0] epi_slot,
    input logic [2:0] claim,
    input logic [2:0] rs_row_count,
    input logic spm_vrd_rsp_valid,
    input logic src_valid,
    input logic walk_row_fire,
    input logic walk_hold,
    input logic [5:0] walk_hold_count,
    input logic walk_row_end,
    input logic walk_snap,
    input logic chain_empty,
    input logic [3:0] walk_write,
    input logic walk_front_busy,
    input logic walk_front_last,
    input logic walk_late_busy,
    input logic walk_load,
    input logic walk_done,
    input logic feed_win_check,
    input logic mac_valid,
    input logic wo_valid,
    input logic epi_go,
    input logic [8:0] epi_row,
    input logic [1:0] out_slot,
    input logic [8:0] out_row_index
);

  // Input buffer stays within the credits
  assert property (@(posedge clk) disable iff (!rst_n) !ib_overflow)
  else $error("input buffer overflow, credits exceeded");

  // A blocked row finds the skid entry free or draining
  assert property (@(posedge clk) disable iff (!rst_n) ib_in_skid |-> !ib_skid_valid || ib_skid_write)
  else $error("input buffer skid entry overwritten");

  // Rows leaving the lanes always find room
  assert property (@(posedge clk) disable iff (!rst_n) out_row |-> res_in_ready)
  else $error("result queue full while a row left the lanes");

  // Dump lines are never dropped
  assert property (@(posedge clk) disable iff (!rst_n) !dl_lost)
  else $error("dump line dropped, write port stalled too long");

  // Record ends fit the slot count
  assert property (@(posedge clk) disable iff (!rst_n) !de_lost)
  else $error("dump record end lost");

  // Record lines come in ascending order
  assert property (@(posedge clk) disable iff (!rst_n) dz_match |-> dq_line >= dz_line)
  else $error("dump line behind the record walk");

  assert property (@(posedge clk) disable iff (!rst_n) dz_end |-> de_valid)
  else $error("dump record closed before its last word");

  // Write requests hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      vpu_wr_req_valid && !spm_vwr_req_ready |=> vpu_wr_req_valid && $stable(
      vpu_wr_req_addr
  ) && $stable(
      vpu_wr_req_wdata
  ) && $stable(
      vpu_wr_req_wmask
  ))
  else $error("staging write changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n) vpu_wr_req_valid |-> vpu_wr_req_addr[5:0] == 6'd0)
  else $error("staging write not aligned to the port");

  // Cleared by a testbench that forces a fault on purpose
  bit tend_slot_active_on = 1'b1;

  // Tile ends belong to issued tiles
  tend_slot_active :
  assert property (@(posedge clk) disable iff (!rst_n || !tend_slot_active_on) vpu_tend_valid |-> sl_active[vpu_tend_slot])
  else $error("tile end for an idle slot");

  // Window taps hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      feed_win_valid && !vpu_win_ready |=> feed_win_valid && $stable(
      feed_win_slot
  ) && $stable(
      feed_win_kind
  ) && $stable(
      feed_win_tap
  ) && $stable(
      feed_win_plast
  ))
  else $error("window tap changed before it was taken");

  // FP taps leave the fused multiply-add two idle cycles
  assert property (@(posedge clk) disable iff (!rst_n) win_fire && win_chain |=> !win_fire ##1 !win_fire)
  else $error("FP window tap inside the multiply-add latency");

  // Buffer rows and window pixels never enter the lanes together
  assert property (@(posedge clk) disable iff (!rst_n) !(row_go && win_go))
  else $error("buffer row and window pixel in the same cycle");

  // A residual row leaves the queue only for its own tile
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_row_pop |-> rs_row_valid && (rs_row_slot == epi_slot))
  else $error("residual row popped for another tile");

  assert property (@(posedge clk) disable iff (!rst_n) claim <= rs_row_count)
  else $error("more residual rows claimed than queued");

  // Every read response has a recorded client
  assert property (@(posedge clk) disable iff (!rst_n) spm_vrd_rsp_valid |-> src_valid)
  else $error("read response with no request outstanding");

  // The walk takes every lane of a row before the next snapshot
  assert property (@(posedge clk) disable iff (!rst_n) walk_snap |-> !walk_front_busy || walk_front_last)
  else $error("identity walk cut short by the next row's snapshot");

  // The chain is empty when a snapshot is merged into it
  assert property (@(posedge clk) disable iff (!rst_n) walk_snap |-> chain_empty)
  else $error("snapshot merged into a chain that still holds a row");

  // Every partial update of a row lands before its snapshot
  assert property (@(posedge clk) disable iff (!rst_n) walk_snap |-> walk_write == 4'd0)
  else $error("partial sum written in the snapshot cycle");

  // Check results stay in the lanes until the walk has compared them
  assert property (@(posedge clk) disable iff (!rst_n) walk_load |-> !walk_late_busy)
  else $error("lane check result overwritten before the walk compared it");

  // Every checked row gets one verdict before the next row's verdict
  int rows_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rows_open <= 0;
    else rows_open <= rows_open + int'(walk_row_end) - int'(walk_done);
  end

  assert property (@(posedge clk) disable iff (!rst_n) rows_open <= 2 && rows_open >= 0)
  else $error("identity walk holds %0d rows", rows_open);

  // A check tap waits at most the walk's hold after the last checked row
  assert property (@(posedge clk) disable iff (!rst_n) walk_row_fire |=> walk_hold_count == 6'(HOLD - 1))
  else $error("walk hold not loaded at the row end");

  assert property (@(posedge clk) disable iff (!rst_n) walk_hold_count < 6'(HOLD))
  else $error("walk hold beyond its bound");

  assert property (@(posedge clk) disable iff (!rst_n) feed_win_check && vpu_win_ready |-> !walk_hold)
  else $error("check tap taken while the walk still needs the lanes");

  assert property (@(posedge clk) disable iff (!rst_n) mac_valid == wo_valid)
  else $error("window MAC result out of step");

  // Every row leaves the lanes with the slot and row it entered with
  assert property (@(posedge clk) disable iff (!rst_n) out_row |-> $past(
      epi_go, LANE_LAT
  ) && (out_slot == $past(
      epi_slot, LANE_LAT
  )) && (out_row_index == $past(
      epi_row, LANE_LAT
  )))
  else $error("row identity lost beside the lanes");

endmodule

bind mld_vpu mld_vpu_chk #(
    .SPAW(SPAW),
    .LANE_LAT(MLD_VPU_LANE_LAT),
    .HOLD(DCOLS + 8)
) u_vpu_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ib_overflow(ib_overflow),
    .ib_in_skid(u_ibuf.in_skid),
    .ib_skid_valid(u_ibuf.skid_valid_q),
    .ib_skid_write(u_ibuf.skid_write),
    .out_row(out_row),
    .res_in_ready(res_in_ready),
    .dl_lost(u_dump.dl_lost),
    .de_lost(u_dump.de_lost),
    .dz_match(u_dump.dz_match),
    .dz_end(u_dump.dz_end),
    .de_valid(u_dump.de_valid),
    .dq_line(u_dump.dq_line),
    .dz_line(u_dump.dz_line_q),
    .vpu_wr_req_valid(vpu_wr_req_valid),
    .spm_vwr_req_ready(spm_vwr_req_ready),
    .vpu_wr_req_addr(vpu_wr_req_addr),
    .vpu_wr_req_wdata(vpu_wr_req_wdata),
    .vpu_wr_req_wmask(vpu_wr_req_wmask),
    .vpu_tend_valid(vpu_tend_valid),
    .sl_active(sl_active),
    .vpu_tend_slot(vpu_tend_slot),
    .feed_win_valid(feed_win_valid),
    .vpu_win_ready(vpu_win_ready),
    .feed_win_slot(feed_win_slot),
    .feed_win_kind(feed_win_kind),
    .feed_win_tap(feed_win_tap),
    .feed_win_plast(feed_win_plast),
    .win_fire(win_fire),
    .win_chain(u_win.win_chain),
    .row_go(row_go),
    .win_go(win_go),
    .rs_row_pop(rs_row_pop),
    .rs_row_valid(rs_row_valid),
    .rs_row_slot(rs_row_slot),
    .epi_slot(epi_slot),
    .claim(u_win.claim_q),
    .rs_row_count(rs_row_count),
    .spm_vrd_rsp_valid(spm_vrd_rsp_valid),
    .src_valid(src_valid),
    .walk_row_fire(u_wwalk.ww_row_fire),
    .walk_hold(walk_hold),
    .walk_hold_count(6'(u_wwalk.hold_q)),
    .walk_row_end(wo_row_end),
    .walk_snap(wc_snap),
    .chain_empty(u_lanes.chain_part == '0),
    .walk_write(wc_write),
    .walk_front_busy(u_wwalk.front_busy_q),
    .walk_front_last(u_wwalk.front_last),
    .walk_late_busy(u_wwalk.front_busy_q || (|u_wwalk.tag_valid[4:0]) || (u_wwalk.mid_valid && !u_wwalk.mid_last)),
    .walk_load(wc_load_right || wc_load_mag || wc_load_ones),
    .walk_done(chk_done),
    .feed_win_check(feed_win_valid && (feed_win_kind != MLD_WK_DATA)),
    .mac_valid(mac_valid[0]),
    .wo_valid(wo_valid),
    .epi_go(epi_go),
    .epi_row(epi_row),
    .out_slot(out_slot),
    .out_row_index(out_row_index)
);
