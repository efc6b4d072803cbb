// Accumulator assertions

module mld_acc_sva #(
    parameter int PCOLS = 35,
    parameter int RT_W  = 17,
    parameter int LAT   = 6
) (
    input logic clk,
    input logic rst_n,
    input logic pea_res_valid,
    input logic [RT_W-1:0] pea_res_tag,
    input logic acc_fin_valid,
    input logic [RT_W-1:0] acc_fin_tag,
    input logic valid_p0,
    input logic valid_p1,
    input logic [8:0] row_p0,
    input logic [8:0] row_p1,
    input logic [8:0] row_p2,
    input logic [8:0] row_p4,
    input logic read_p2,
    input logic write_p4,
    input logic [1:0] queue_push,
    input logic [1:0] queue_pop,
    input logic [1:0] queue_full,
    input logic [PCOLS*32-1:0] operand_p2,
    input logic [PCOLS-1:0] operand_dbe_p2,
    input logic [PCOLS*32-1:0] result_p4,
    input logic [PCOLS-1:0] dbe_p4,
    input logic take_sum_p2,
    input logic hit_p1,
    input logic fwd_hit_p1,
    input logic first_p4,
    input logic [PCOLS-1:0] copy_take_sum,
    input logic [PCOLS-1:0] copy_hit,
    input logic [PCOLS-1:0] copy_fwd,
    input logic [PCOLS-1:0] copy_first
);
  localparam int LAST_BIT = 15;

  // Check the write queues never overflow
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(queue_push[bank] && queue_full[bank] && !queue_pop[bank]))
    else $error("write queue of bank %0d overflowed", bank);
  end

  // Check the per-lane select copies never disagree
  select_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      (copy_take_sum == {PCOLS{take_sum_p2}}) && (copy_hit == {PCOLS{hit_p1}}) &&
      (copy_fwd == {PCOLS{fwd_hit_p1}}) && (copy_first == {PCOLS{first_p4}}))
  else $error("per-lane select copies disagree");

  // Cleared by a testbench that forces a fault on purpose
  bit bank_alternate_on = 1'b1;

  // Check rows of one bank never come back to back
  bank_alternate :
  assert property (@(posedge clk) disable iff (!rst_n || !bank_alternate_on)
      (valid_p0 && valid_p1) |-> (row_p0[0] != row_p1[0]))
  else $error("rows %0d and %0d hit one bank in consecutive cycles", row_p1, row_p0);

  // Check every last-pass row leaves once, in order, a fixed time later
  row_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pea_res_valid && pea_res_tag[LAST_BIT]) |-> ##LAT (acc_fin_valid && acc_fin_tag == $past(
      pea_res_tag, LAT
  )))
  else $error("last-pass row lost");

  // Cleared by a testbench that forces a fault on purpose
  bit row_not_duplicated_on = 1'b1;

  row_not_duplicated :
  assert property (@(posedge clk) disable iff (!rst_n || !row_not_duplicated_on) acc_fin_valid |-> $past(
      pea_res_valid && pea_res_tag[LAST_BIT], LAT
  ))
  else $error("finished row without a last-pass input row");

  // Shadow the newest value of every row to check forwarding
  logic [PCOLS*32-1:0] shadow[512];
  logic [511:0] shadow_valid;
  logic [PCOLS*32-1:0] expected;
  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid = '0;
    end else begin
      if (read_p2 && operand_dbe_p2 == '0) begin
        if (write_p4 && row_p4 == row_p2) expected = result_p4;
        else if (shadow_valid[row_p2]) expected = shadow[row_p2];
        else expected = operand_p2;
        forward_value :
        assert (operand_p2 == expected)
        else $error("row %0d read a stale value", row_p2);
      end
      if (write_p4) begin
        shadow[row_p4] = result_p4;
        shadow_valid[row_p4] = 1'b1;
      end
    end
  end

endmodule

bind mld_acc mld_acc_sva #(
    .PCOLS(DCOLS + 3),
    .RT_W (MLD_RT_W),
    .LAT  (MLD_ACC_FIN_LAT)
) u_acc_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .pea_res_valid (pea_res_valid),
    .pea_res_tag   (pea_res_tag),
    .acc_fin_valid (acc_fin_valid),
    .acc_fin_tag   (acc_fin_tag),
    .valid_p0      (valid_p0),
    .valid_p1      (valid_p1),
    .row_p0        (row_p0),
    .row_p1        (row_p1),
    .row_p2        (row_p2),
    .row_p4        (row_p4),
    .read_p2       (read_p2),
    .write_p4      (write_p4),
    .queue_push    (queue_push),
    .queue_pop     (queue_pop),
    .queue_full    (queue_full),
    .operand_p2    (operand_p2),
    .operand_dbe_p2(operand_dbe_p2),
    .result_p4     (result_p4),
    .dbe_p4        (dbe_p4),
    .take_sum_p2   (take_sum_p2),
    .hit_p1        (hit_p1),
    .fwd_hit_p1    (fwd_hit_p1),
    .first_p4      (tag_p4[MLD_RT_FIRST]),
    .copy_take_sum (copy_take_sum),
    .copy_hit      (copy_hit),
    .copy_fwd      (copy_fwd),
    .copy_first    (copy_first)
);
