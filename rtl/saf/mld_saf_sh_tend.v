// Post-processor tile-end shadow

module mld_saf_sh_tend (
    clk,
    rst_n,
    vpu_tend_tap,
    vpu_tend_state,
    mismatch
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include carries constants this module does not need
  `include "mld_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TAP_W = 1 + MLD_SLOT_W + MLD_SLOTS;
  localparam STATE_W = 2 * MLD_SLOTS + 1 + MLD_SLOT_W;

  input clk;
  input rst_n;
  input [TAP_W-1:0] vpu_tend_tap;
  input [STATE_W-1:0] vpu_tend_state;
  output mismatch;

  // Unpack the post-processor inputs
  wire issue;
  wire [MLD_SLOT_W-1:0] iss_slot;
  wire [MLD_SLOTS-1:0] ready;

  assign {issue, iss_slot, ready} = vpu_tend_tap;

  reg [MLD_SLOTS-1:0] active_q;
  reg [MLD_SLOTS-1:0] sent_q;
  reg tend_valid_q;
  reg [MLD_SLOT_W-1:0] tend_slot_q;

  // Pick the lowest finished slot not yet sent
  reg pick_any;
  reg [MLD_SLOT_W-1:0] pick_slot;
  always @* begin : tend_pick
    integer slot_index;
    pick_any  = 1'b0;
    pick_slot = {MLD_SLOT_W{1'b0}};
    for (slot_index = MLD_SLOTS - 1; slot_index >= 0; slot_index = slot_index - 1) begin
      if (active_q[slot_index] && !sent_q[slot_index] && ready[slot_index]) begin
        pick_any  = 1'b1;
        pick_slot = slot_index[MLD_SLOT_W-1:0];
      end
    end
  end

  // Send the record, and reopen a slot on its next issue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= {MLD_SLOTS{1'b0}};
      sent_q       <= {MLD_SLOTS{1'b0}};
      tend_valid_q <= 1'b0;
      tend_slot_q  <= {MLD_SLOT_W{1'b0}};
    end else begin
      tend_valid_q <= pick_any;
      tend_slot_q  <= pick_slot;
      if (pick_any) sent_q[pick_slot] <= 1'b1;
      if (issue) begin
        active_q[iss_slot] <= 1'b1;
        sent_q[iss_slot]   <= 1'b0;
      end
    end
  end

  // Compare with the post-processor every cycle
  wire [STATE_W-1:0] shadow_state = {active_q, sent_q, tend_valid_q, tend_slot_q};

  (* keep *)
  reg mismatch_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mismatch_q <= 1'b0;
    end else begin
      mismatch_q <= (shadow_state != vpu_tend_state);
    end
  end

  assign mismatch = mismatch_q;

endmodule
