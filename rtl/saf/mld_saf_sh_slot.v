// Checker slot sequencing shadow

module mld_saf_sh_slot (
    clk,
    rst_n,
    chk_slot_tap,
    chk_slot_state,
    mismatch
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include carries constants this module does not need
  `include "mld_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TAP_W = 2 * MLD_SLOT_W + 2;
  localparam STATE_W = 4 * MLD_SLOT_W + 4;

  input clk;
  input rst_n;
  input [TAP_W-1:0] chk_slot_tap;
  input [STATE_W-1:0] chk_slot_state;
  output mismatch;

  // Unpack the checker inputs
  wire issue;
  wire [MLD_SLOT_W-1:0] iss_slot;
  wire verdict;
  wire [MLD_SLOT_W-1:0] res_slot;

  assign {issue, iss_slot, verdict, res_slot} = chk_slot_tap;

  // Follow a tile through derive, plan and term count, and its verdict
  reg derive_valid_q;
  reg [MLD_SLOT_W-1:0] derive_slot_q;
  reg plan_valid_q;
  reg [MLD_SLOT_W-1:0] plan_slot_q;
  reg nterm_valid_q;
  reg [MLD_SLOT_W-1:0] nterm_slot_q;
  reg vrd_valid_q;
  reg [MLD_SLOT_W-1:0] vrd_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derive_valid_q <= 1'b0;
      derive_slot_q  <= {MLD_SLOT_W{1'b0}};
      plan_valid_q   <= 1'b0;
      plan_slot_q    <= {MLD_SLOT_W{1'b0}};
      nterm_valid_q  <= 1'b0;
      nterm_slot_q   <= {MLD_SLOT_W{1'b0}};
      vrd_valid_q    <= 1'b0;
      vrd_slot_q     <= {MLD_SLOT_W{1'b0}};
    end else begin
      derive_valid_q <= issue;
      derive_slot_q  <= iss_slot;
      plan_valid_q   <= derive_valid_q;
      nterm_valid_q  <= derive_valid_q;
      if (derive_valid_q) begin
        plan_slot_q  <= derive_slot_q;
        nterm_slot_q <= derive_slot_q;
      end
      vrd_valid_q <= verdict;
      if (verdict) vrd_slot_q <= res_slot;
    end
  end

  // Compare with the checker every cycle
  wire [STATE_W-1:0] shadow_state = {
    derive_valid_q,
    derive_slot_q,
    plan_valid_q,
    plan_slot_q,
    nterm_valid_q,
    nterm_slot_q,
    vrd_valid_q,
    vrd_slot_q
  };

  (* keep *)
  reg mismatch_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mismatch_q <= 1'b0;
    end else begin
      mismatch_q <= (shadow_state != chk_slot_state);
    end
  end

  assign mismatch = mismatch_q;

endmodule
