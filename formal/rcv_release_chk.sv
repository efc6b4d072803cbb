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
    input logic engine_idle
);

  localparam [1:0] CLASS_PASS = 2'd0;
  localparam [1:0] CLASS_DATAEXC = 2'd1;
  localparam OPK_LSB = 194;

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

  // Count the first cycles after reset
  logic [1:0] since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 2'd0;
    else if (since_reset != 2'd3) since_reset <= since_reset + 2'd1;
  end

  // Write the fault map only with no tile in the engine, and not while the map pipeline leaves reset
  always_comb begin
    if (rst_n && cmd_fmap_we) assume (engine_idle && since_reset == 2'd3);
  end

  // Results come only for a run in flight, once each
  always_comb begin
    if (rst_n && chk_vrd_valid)
      assume (run_out[chk_vrd_slot] && !vrd_seen[chk_vrd_slot] && !window[chk_vrd_slot]);
    if (rst_n && vpu_tend_valid) assume (run_out[vpu_tend_slot] && !tend_seen[vpu_tend_slot]);
    if (rst_n && saf_tcnt_valid)
      assume (run_out[saf_tcnt_slot] && !tcnt_seen[saf_tcnt_slot] && !window[saf_tcnt_slot]);
    if (rst_n && rcv_iss_valid) assume (!run_out[rcv_iss_slot]);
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
  always_ff @(posedge clk) begin
    if (rst_n && rcv_rel_valid && cmd_rel_ready && !rcv_fatal) begin
      assert (!run_out[rel_slot]);
      assert (vrd_good[rel_slot] && (vrd_seen[rel_slot] || window[rel_slot]));
      assert (tend_seen[rel_slot] && tend_good[rel_slot]);
      assert (rcv_rel_id == run_id[rel_slot] && rcv_rel_tag == run_tag[rel_slot]);
      assert (rcv_rel_class == CLASS_PASS || rcv_rel_class == CLASS_DATAEXC);
    end
  end

endmodule
