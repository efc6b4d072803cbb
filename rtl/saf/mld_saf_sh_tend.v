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

  localparam TAP_W = MLD_TEND_TAP_W;
  localparam STATE_W = MLD_TEND_STATE_W;
  localparam ROW_W = 117;
  localparam SPA = MLD_SPA_W;

  input clk;
  input rst_n;
  input [TAP_W-1:0] vpu_tend_tap;
  input [STATE_W-1:0] vpu_tend_state;
  output mismatch;

  // Unpack the post-processor inputs
  wire issue;
  wire [MLD_SLOT_W-1:0] iss_slot;
  wire [MLD_SLOTS-1:0] stream_done;
  wire [8:0] iss_mrows;
  wire [15:0] iss_dump;
  wire [MLD_TC_NCOLS_W-1:0] iss_ncols;
  wire [4:0] iss_place;
  wire [SPA-1:0] iss_sbase;
  wire [SPA-1:0] iss_rbase;
  wire wr_accepted;
  wire [MLD_SLOT_W-1:0] acc_slot;
  wire acc_dump;
  wire acc_row_end;

  assign {issue, iss_slot, stream_done, iss_mrows, iss_dump, iss_ncols, iss_place, iss_sbase,
          iss_rbase, wr_accepted, acc_slot, acc_dump, acc_row_end} = vpu_tend_tap;

  reg [MLD_SLOTS-1:0] active_q;
  reg [MLD_SLOTS-1:0] sent_q;
  reg tend_valid_q;
  reg [MLD_SLOT_W-1:0] tend_slot_q;
  reg [15:0] tend_wcount_q;
  reg [8:0] mrows_q[0:MLD_SLOTS-1];
  reg [15:0] dump_q[0:MLD_SLOTS-1];
  reg [MLD_TC_NCOLS_W-1:0] ncols_q[0:MLD_SLOTS-1];
  reg [4:0] place_q[0:MLD_SLOTS-1];
  reg [SPA-1:0] sbase_q[0:MLD_SLOTS-1];
  reg [SPA-1:0] rbase_q[0:MLD_SLOTS-1];
  reg [8:0] rows_done_q[0:MLD_SLOTS-1];
  reg [15:0] dump_done_q[0:MLD_SLOTS-1];
  reg [15:0] wr_acc_q[0:MLD_SLOTS-1];

  // Decide from the shadow counts which tiles have finished
  reg [MLD_SLOTS-1:0] ready;
  always @* begin : tend_ready_scan
    integer slot_index;
    for (slot_index = 0; slot_index < MLD_SLOTS; slot_index = slot_index + 1) begin
      ready[slot_index] = (rows_done_q[slot_index] == mrows_q[slot_index]) &&
          (dump_done_q[slot_index] == dump_q[slot_index]) && stream_done[slot_index];
    end
  end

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

  // Count the accepted writes, send the record, and reopen a slot on its next issue
  always @(posedge clk or negedge rst_n) begin : tend_update
    integer slot_index;
    if (!rst_n) begin
      active_q      <= {MLD_SLOTS{1'b0}};
      sent_q        <= {MLD_SLOTS{1'b0}};
      tend_valid_q  <= 1'b0;
      tend_slot_q   <= {MLD_SLOT_W{1'b0}};
      tend_wcount_q <= 16'd0;
      for (slot_index = 0; slot_index < MLD_SLOTS; slot_index = slot_index + 1) begin
        mrows_q[slot_index]     <= 9'd0;
        dump_q[slot_index]      <= 16'd0;
        ncols_q[slot_index]     <= {MLD_TC_NCOLS_W{1'b0}};
        place_q[slot_index]     <= 5'd0;
        sbase_q[slot_index]     <= {SPA{1'b0}};
        rbase_q[slot_index]     <= {SPA{1'b0}};
        rows_done_q[slot_index] <= 9'd0;
        dump_done_q[slot_index] <= 16'd0;
        wr_acc_q[slot_index]    <= 16'd0;
      end
    end else begin
      if (wr_accepted) begin
        wr_acc_q[acc_slot] <= wr_acc_q[acc_slot] + 16'd1;
        if (acc_dump) dump_done_q[acc_slot] <= dump_done_q[acc_slot] + 16'd1;
        if (acc_row_end) rows_done_q[acc_slot] <= rows_done_q[acc_slot] + 9'd1;
      end

      tend_valid_q  <= pick_any;
      tend_slot_q   <= pick_slot;
      tend_wcount_q <= wr_acc_q[pick_slot];
      if (pick_any) sent_q[pick_slot] <= 1'b1;

      if (issue) begin
        active_q[iss_slot]    <= 1'b1;
        sent_q[iss_slot]      <= 1'b0;
        mrows_q[iss_slot]     <= iss_mrows;
        dump_q[iss_slot]      <= iss_dump;
        ncols_q[iss_slot]     <= iss_ncols;
        place_q[iss_slot]     <= iss_place;
        sbase_q[iss_slot]     <= iss_sbase;
        rbase_q[iss_slot]     <= iss_rbase;
        rows_done_q[iss_slot] <= 9'd0;
        dump_done_q[iss_slot] <= 16'd0;
        wr_acc_q[iss_slot]    <= 16'd0;
      end
    end
  end

  reg [MLD_SLOTS*ROW_W-1:0] table_flat;
  always @* begin : table_pack
    integer slot_index;
    for (slot_index = 0; slot_index < MLD_SLOTS; slot_index = slot_index + 1) begin
      table_flat[slot_index*ROW_W+:ROW_W] = {
        mrows_q[slot_index],
        dump_q[slot_index],
        ncols_q[slot_index],
        place_q[slot_index],
        sbase_q[slot_index],
        rbase_q[slot_index],
        rows_done_q[slot_index],
        dump_done_q[slot_index],
        wr_acc_q[slot_index]
      };
    end
  end

  // Compare the slot flags, the record and the tile counts with the post-processor every cycle
  wire [STATE_W-1:0] shadow_state = {
    active_q, sent_q, tend_valid_q, tend_slot_q, table_flat, tend_wcount_q
  };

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
