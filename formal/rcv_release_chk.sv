// Release order of mld_rcv seen at its ports

module rcv_release_chk #(
    parameter TC_W = 221
) (
    input logic clk,
    input logic rst_n,
    input logic rcv_iss_valid,
    input logic feed_iss_ready,
    input logic [1:0] rcv_iss_slot,
    input logic [TC_W-1:0] rcv_iss_tile,
    input logic [15:0] rcv_iss_expw,
    input logic chk_vrd_valid,
    input logic [1:0] chk_vrd_slot,
    input logic [1:0] chk_vrd_class,
    input logic vpu_tend_valid,
    input logic [1:0] vpu_tend_slot,
    input logic vpu_tend_lane_ok,
    input logic [15:0] vpu_tend_wcount,
    input logic vpu_tend_wacc,
    input logic vpu_tend_poison,
    input logic vpu_tend_dexc,
    input logic saf_tcnt_valid,
    input logic [1:0] saf_tcnt_slot,
    input logic rcv_rel_valid,
    input logic cmd_rel_ready,
    input logic rcv_rel_tag,
    input logic [15:0] rcv_rel_id,
    input logic [1:0] rcv_rel_class,
    input logic [1:0] rel_slot,
    input logic rcv_fatal,
    input logic cmd_fmap_we,
    input logic engine_idle,
    input logic [7:0] rcv_state,
    input logic [2:0] slot_state[4],
    input logic [TC_W-1:0] slot_tile[4],
    input logic [15:0] slot_expw[4],
    input logic [1:0] slot_class[4],
    input logic [3:0] slot_vrd,
    input logic [3:0] slot_tend,
    input logic [3:0] slot_tend_ok,
    input logic [3:0] slot_tcnt,
    input logic [3:0] slot_tcnt_ok,
    input logic [3:0] slot_window
);

  localparam [1:0] CLASS_PASS = 2'd0;
  localparam [1:0] CLASS_DATAEXC = 2'd1;
  localparam OPK_LSB = 194;
  localparam [2:0] FREE = 3'd0;
  localparam [2:0] RUN = 3'd1;
  localparam [2:0] RETRY = 3'd2;
  localparam [2:0] REL = 3'd3;
  localparam [2:0] SHOW = 3'd4;
  localparam [2:0] DRAIN = 3'd5;
  localparam [7:0] LAST_STATE = 8'd5;

  // Results of the last run handed to the array, per slot
  logic [3:0] run_out;
  logic [3:0] vrd_seen;
  logic [3:0] vrd_good;
  logic [3:0] tend_seen;
  logic [3:0] tend_good;
  logic [3:0] tcnt_seen;
  logic [3:0] window;
  logic [15:0] run_id[4];
  logic run_tag[4];
  logic [15:0] run_expw[4];

  wire issue = rcv_iss_valid && feed_iss_ready && !rcv_fatal;
  wire iss_window = rcv_iss_tile[OPK_LSB+1];
  wire release_fire = rst_n && rcv_rel_valid && cmd_rel_ready && !rcv_fatal;

  // Write the fault map only with no tile in the engine
  always_comb begin
    if (rst_n && cmd_fmap_we) assume (engine_idle);
  end

  // Results come only for a run in flight, once each
  always_comb begin
    if (rst_n && chk_vrd_valid)
      assume (run_out[chk_vrd_slot] && !vrd_seen[chk_vrd_slot] && !window[chk_vrd_slot]);
    if (rst_n && vpu_tend_valid) assume (run_out[vpu_tend_slot] && !tend_seen[vpu_tend_slot]);
    if (rst_n && saf_tcnt_valid)
      assume (run_out[saf_tcnt_slot] && !tcnt_seen[saf_tcnt_slot] && !window[saf_tcnt_slot]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_out <= '0;
      vrd_seen <= '0;
      vrd_good <= '0;
      tend_seen <= '0;
      tend_good <= '0;
      tcnt_seen <= '0;
      window <= '0;
      for (int s = 0; s < 4; s++) begin
        run_id[s]   <= '0;
        run_tag[s]  <= 1'b0;
        run_expw[s] <= '0;
      end
    end else begin
      if (chk_vrd_valid) begin
        vrd_seen[chk_vrd_slot] <= 1'b1;
        vrd_good[chk_vrd_slot] <= chk_vrd_class == CLASS_PASS || chk_vrd_class == CLASS_DATAEXC;
      end
      if (vpu_tend_valid) begin
        tend_seen[vpu_tend_slot] <= 1'b1;
        tend_good[vpu_tend_slot] <= vpu_tend_lane_ok && vpu_tend_wacc && !vpu_tend_poison &&
            vpu_tend_wcount == run_expw[vpu_tend_slot];
      end
      if (saf_tcnt_valid) tcnt_seen[saf_tcnt_slot] <= 1'b1;

      // Retire the run once every result is in
      for (int s = 0; s < 4; s++) begin
        if (run_out[s] && (vrd_seen[s] || window[s]) && tend_seen[s] && (tcnt_seen[s] || window[s]))
          run_out[s] <= 1'b0;
      end

      if (issue) begin
        run_out[rcv_iss_slot] <= 1'b1;
        vrd_seen[rcv_iss_slot] <= 1'b0;
        vrd_good[rcv_iss_slot] <= iss_window;
        tend_seen[rcv_iss_slot] <= 1'b0;
        tend_good[rcv_iss_slot] <= 1'b0;
        tcnt_seen[rcv_iss_slot] <= 1'b0;
        window[rcv_iss_slot] <= iss_window;
        run_id[rcv_iss_slot] <= rcv_iss_tile[16:1];
        run_tag[rcv_iss_slot] <= rcv_iss_tile[0];
        run_expw[rcv_iss_slot] <= rcv_iss_expw;
      end
    end
  end

  // Release only the tile whose last run passed and ended clean
  wire rel_not_out = !run_out[rel_slot];
  wire rel_verdict = vrd_good[rel_slot] && (vrd_seen[rel_slot] || window[rel_slot]);
  wire rel_tile_end = tend_seen[rel_slot] && tend_good[rel_slot];
  wire rel_same_tile = rcv_rel_id == run_id[rel_slot] && rcv_rel_tag == run_tag[rel_slot];
  wire rel_class_good = rcv_rel_class == CLASS_PASS || rcv_rel_class == CLASS_DATAEXC;

`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n || rcv_fatal)
      rcv_rel_valid && cmd_rel_ready |-> rel_not_out && rel_verdict && rel_tile_end)
  else $error("release before the verdict and tile end of the last run");

  assert property (@(posedge clk) disable iff (!rst_n || rcv_fatal)
      rcv_rel_valid && cmd_rel_ready |-> rel_same_tile && rel_class_good)
  else $error("release names another tile or a failed class");
`endif

  always_ff @(posedge clk) begin
    if (release_fire) begin
      assert (rel_not_out);
      assert (rel_verdict);
      assert (rel_tile_end);
      assert (rel_same_tile);
      assert (rel_class_good);
    end
  end

  // Show that array and window tiles reach a release
  always_ff @(posedge clk) begin
    cover (release_fire && !window[rel_slot]);
    cover (release_fire && window[rel_slot]);
  end

  // Relate the slot table to the results seen at the ports
  // These hold only until the recovery unit goes fatal, which stops every release.
  logic [3:0] pending;
  logic [3:0] slot_good_class;
  logic [3:0] state_ok;
  logic [3:0] idle_ok;
  logic [3:0] pending_ok;
  logic [3:0] handed_ok;
  logic [3:0] retired_ok;
  logic [3:0] drain_ok;
  logic [3:0] release_ok;
  logic [3:0] show_ok;
  logic register_ok;

  always_comb begin
    for (int s = 0; s < 4; s++) begin
      automatic logic handed;
      pending[s] = rcv_iss_valid && rcv_iss_slot == 2'(s);
      slot_good_class[s] = slot_class[s] == CLASS_PASS || slot_class[s] == CLASS_DATAEXC;
      handed = (slot_state[s] == RUN && !pending[s]) || slot_state[s] == DRAIN ||
          slot_state[s] == REL || slot_state[s] == SHOW;

      state_ok[s] = slot_state[s] <= DRAIN;
      idle_ok[s] = !(slot_state[s] == FREE || slot_state[s] == RETRY) || !run_out[s];

      // Check a run still waiting in the issue register
      pending_ok[s] = !pending[s] || (slot_state[s] == RUN && !run_out[s] && !slot_tend[s] &&
          slot_vrd[s] == slot_window[s] && slot_tcnt[s] == slot_window[s] &&
          slot_window[s] == rcv_iss_tile[OPK_LSB+1] && slot_tile[s] == rcv_iss_tile &&
          slot_expw[s] == rcv_iss_expw &&
          (!slot_window[s] || (slot_class[s] == CLASS_PASS && slot_tcnt_ok[s])));

      // Check a run the array has taken
      handed_ok[s] = !handed || (window[s] == slot_window[s] &&
          slot_vrd[s] == (vrd_seen[s] || window[s]) && slot_tend[s] == tend_seen[s] &&
          slot_tcnt[s] == (tcnt_seen[s] || window[s]) &&
          (!slot_tend[s] || slot_tend_ok[s] == tend_good[s]) &&
          run_id[s] == slot_tile[s][16:1] && run_tag[s] == slot_tile[s][0] &&
          run_expw[s] == slot_expw[s] &&
          (!slot_vrd[s] || window[s] || vrd_good[s] == slot_good_class[s]) &&
          (!window[s] || (vrd_good[s] && slot_good_class[s] && slot_tcnt_ok[s])));

      retired_ok[s] = !(slot_state[s] == RUN && !pending[s] && !run_out[s]) ||
          (slot_vrd[s] && slot_tend[s] && slot_tcnt[s]);
      drain_ok[s] = slot_state[s] != DRAIN || (run_out[s] && !slot_window[s] && slot_vrd[s]);
      release_ok[s] = !(slot_state[s] == REL || slot_state[s] == SHOW) ||
          (!run_out[s] && slot_vrd[s] && slot_tend[s] && slot_tcnt[s] && slot_tend_ok[s] &&
           slot_tcnt_ok[s] && slot_good_class[s]);
      show_ok[s] = (slot_state[s] == SHOW) == (rcv_rel_valid && rel_slot == 2'(s));
    end

    register_ok = !rcv_rel_valid || (rcv_rel_id == slot_tile[rel_slot][16:1] &&
        rcv_rel_tag == slot_tile[rel_slot][0] && rcv_rel_class == slot_class[rel_slot]);
  end

`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n || rcv_fatal)
      rcv_state <= LAST_STATE && (&state_ok) && (&idle_ok) && (&pending_ok) && (&handed_ok) &&
      (&retired_ok) && (&drain_ok) && (&release_ok) && (&show_ok) && register_ok)
  else $error("slot table disagrees with the results seen");
`endif

  always_comb begin
    if (rst_n && !rcv_fatal) begin
      assert (rcv_state <= LAST_STATE);
      assert (&state_ok);
      assert (&idle_ok);
      assert (&pending_ok);
      assert (&handed_ok);
      assert (&retired_ok);
      assert (&drain_ok);
      assert (&release_ok);
      assert (&show_ok);
      assert (register_ok);
    end
  end

endmodule
