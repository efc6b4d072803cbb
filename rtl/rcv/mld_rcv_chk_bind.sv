// Recovery unit checkers

module mld_rcv_chk #(
    parameter DCOLS = 32,
    parameter TC_W  = 221
) (
    input logic clk,
    input logic rst_n,
    input logic rcv_fatal,
    input logic cmd_tile_valid,
    input logic rcv_tile_ready,
    input logic free_any,
    input logic rcv_iss_valid,
    input logic feed_iss_ready,
    input logic [1:0] rcv_iss_slot,
    input logic [TC_W-1:0] rcv_iss_tile,
    input logic [(DCOLS+3)*3-1:0] rcv_iss_role,
    input logic [(DCOLS+3)*2-1:0] rcv_iss_sel,
    input logic [DCOLS+2:0] excl,
    input logic rcv_rel_valid,
    input logic cmd_rel_ready,
    input logic rel_load,
    input logic [1:0] rel_pick,
    input logic [3:0] slot_vrd,
    input logic [3:0] slot_tend_ok,
    input logic [3:0] slot_tcnt_ok,
    input logic [1:0] slot_class[4],
    input logic [3:0] slot_window,
    input logic [3:0] slot_colrun,
    input logic rcv_cnt_repair,
    input logic [DCOLS+2:0] fmap,
    input logic [7:0] rcv_state,
    input logic wit_own,
    input logic [3:0] slot_wit
);
  localparam PCOLS = DCOLS + 3;

  // Count how often each logical column is placed, and on which columns
  logic [7:0] placed[PCOLS];
  logic on_excluded;
  logic enabled[PCOLS];
  int narrow;
  always_comb begin
    narrow = 0;
    for (int p = 0; p < PCOLS; p++) narrow += excl[p];
    for (int c = 0; c < PCOLS; c++) begin
      placed[c]  = 8'd0;
      enabled[c] = (c < DCOLS + 2) && !((narrow == 2) && (c == DCOLS - 1));
    end
    on_excluded = 1'b0;
    for (int p = 0; p < PCOLS; p++) begin
      automatic logic [2:0] role = rcv_iss_role[p*3+:3];
      automatic int offset = (rcv_iss_sel[p*2+:2] == 2'd3) ? 1 : -int'(rcv_iss_sel[p*2+:2]);
      if (role == 3'd1 || role == 3'd2 || role == 3'd3) begin
        if (p + offset >= 0 && p + offset < PCOLS) placed[p+offset] = placed[p+offset] + 8'd1;
        if (excl[p]) on_excluded = 1'b1;
      end
    end
  end

  // Cleared by a testbench that forces a fault on purpose. The proofs keep it a constant.
`ifdef FORMAL
  localparam bit placement_on = 1'b1;
`else
  bit placement_on = 1'b1;
`endif

  // Every enabled logical column sits on exactly one healthy column
  always_comb begin
    if (rst_n && rcv_iss_valid && !rcv_fatal) begin
      assert (!on_excluded)
      else $error("role placed on an excluded column");
      for (int c = 0; c < PCOLS && placement_on; c++) begin
        assert (placed[c] == (enabled[c] ? 8'd1 : 8'd0))
        else $error("logical column %0d placed %0d times", c, placed[c]);
      end
    end
  end

  // Yosys reads only the one-expression twins below
`ifndef FORMAL
  // A planned tile is taken only into a free slot
  assert property (@(posedge clk) disable iff (!rst_n) cmd_tile_valid && rcv_tile_ready |-> free_any)
  else $error("tile accepted with a full table");

  // Issue and release hold until taken
  assert property (@(posedge clk) disable iff (!rst_n || rcv_fatal)
      rcv_iss_valid && !feed_iss_ready |=> rcv_iss_valid && $stable(
      rcv_iss_slot
  ) && $stable(
      rcv_iss_tile
  ))
  else $error("issue changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n || rcv_fatal)
      rcv_rel_valid && !cmd_rel_ready |=> rcv_rel_valid)
  else $error("release withdrawn");

  // Release only with a passing verdict, a clean tile end and clean counts
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_load |-> slot_vrd[rel_pick] && slot_tend_ok[rel_pick] && slot_tcnt_ok[rel_pick] &&
      (slot_class[rel_pick] == 2'd0 || slot_class[rel_pick] == 2'd1))
  else $error("release without a passing verdict and tile end");

  // The map never excludes more than two columns while tiles issue
  assert property (@(posedge clk) disable iff (!rst_n || rcv_fatal) rcv_iss_valid |-> $countones(
      excl
  ) <= 2)
  else $error("tile issued with three excluded columns");

  // A window tile never owes a tail run
  assert property (@(posedge clk) disable iff (!rst_n) (slot_window & slot_colrun) == 4'd0)
  else $error("window tile narrowed");

  // A repair is counted only for a committed column
  assert property (@(posedge clk) disable iff (!rst_n) rcv_cnt_repair |-> fmap != '0)
  else $error("repair counted with an empty fault map");

  // Fatal is held until reset
  assert property (@(posedge clk) disable iff (!rst_n) rcv_fatal |=> rcv_fatal)
  else $error("fatal dropped");

  // No new tile is taken in states 2 and 4
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_tile_valid && rcv_tile_ready |-> rcv_state != 8'd2 && rcv_state != 8'd4)
  else $error("new tile taken in recovery state %0d", rcv_state);
`endif

  // Keep an own-map witness run in states 2 and 4
  // The witness flags are checked too, because the state rule alone is not inductive.
  always_comb begin
    if (rst_n && !rcv_fatal) begin
      assert ((slot_wit & (slot_wit - 4'd1)) == 4'd0)
      else $error("witness run flagged on two slots");
      assert (rcv_state > 8'd2 || slot_wit == 4'd0)
      else $error("witness run flagged in recovery state %0d", rcv_state);
      assert (!wit_own || rcv_state == 8'd2 || rcv_state == 8'd4)
      else $error("own-map witness run in recovery state %0d", rcv_state);
    end
  end

  // Formal twins of the release rule
  always_ff @(posedge clk) begin
    if (rst_n && rel_load) begin
      assert (slot_vrd[rel_pick] && slot_tend_ok[rel_pick] && slot_tcnt_ok[rel_pick])
      else $error("release without a verdict, a clean tile end and a clean count");
      assert (slot_class[rel_pick] == 2'd0 || slot_class[rel_pick] == 2'd1)
      else $error("release of a failed tile");
    end
  end

endmodule

bind mld_rcv mld_rcv_chk #(
    .DCOLS(DCOLS),
    .TC_W (MLD_TC_W)
) u_rcv_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rcv_fatal(rcv_fatal),
    .cmd_tile_valid(cmd_tile_valid),
    .rcv_tile_ready(rcv_tile_ready),
    .free_any(free_any),
    .rcv_iss_valid(rcv_iss_valid),
    .feed_iss_ready(feed_iss_ready),
    .rcv_iss_slot(rcv_iss_slot),
    .rcv_iss_tile(rcv_iss_tile),
    .rcv_iss_role(rcv_iss_role),
    .rcv_iss_sel(rcv_iss_sel),
    .excl(iss_excl_q),
    .rcv_rel_valid(rcv_rel_valid),
    .cmd_rel_ready(cmd_rel_ready),
    .rel_load(rel_load),
    .rel_pick(rel_pick),
    .slot_vrd(sl_vrd_q),
    .slot_tend_ok(sl_tend_ok_q),
    .slot_tcnt_ok(sl_tcnt_ok_q),
    .slot_class(sl_class_q),
    .slot_window(sl_win_q),
    .slot_colrun(sl_colrun_q),
    .rcv_cnt_repair(rcv_cnt_repair),
    .fmap(rcv_fmap),
    .rcv_state(rcv_state),
    .wit_own(wit_own_q),
    .slot_wit(sl_wit_q)
);
