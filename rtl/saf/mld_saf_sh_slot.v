// Checker slot sequencing shadow

module mld_saf_sh_slot (
    clk,
    rst_n,
    chk_slot_tap,
    chk_slot_state,
    mismatch
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_chk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TAP_W = MLD_SLOT_TAP_W;
  localparam STATE_W = MLD_SLOT_STATE_W;
  localparam SLOT_ROW_W = 31 + MLD_RT_ROW_W;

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
  wire [MLD_FMT_W-1:0] iss_fmta;
  wire iss_chken;
  wire iss_dump;
  wire [MLD_TC_MROWS_W-1:0] iss_mrows;
  wire [MLD_TC_KLEN_W-1:0] iss_klen;
  wire [MLD_TC_NCOLS_W-1:0] iss_ncols;

  assign {issue, iss_slot, verdict, res_slot, iss_fmta, iss_chken, iss_dump, iss_mrows, iss_klen,
          iss_ncols} = chk_slot_tap;

  // Keep the counts of every issued tile
  reg tile_fp_q[0:MLD_SLOTS-1];
  reg tile_chken_q[0:MLD_SLOTS-1];
  reg tile_dump_q[0:MLD_SLOTS-1];
  reg [MLD_TC_MROWS_W-1:0] tile_mrows_q[0:MLD_SLOTS-1];
  reg [MLD_TC_KLEN_W-1:0] tile_klen_q[0:MLD_SLOTS-1];
  reg [MLD_TC_NCOLS_W-1:0] tile_ncols_q[0:MLD_SLOTS-1];
  reg [MLD_RT_ROW_W-1:0] end_row_q[0:MLD_SLOTS-1];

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

  // Capture the counts and derive the last row of the tile
  wire derive_fp = tile_fp_q[derive_slot_q];
  wire [MLD_TC_MROWS_W-1:0] derive_mrows = tile_mrows_q[derive_slot_q];
  wire [MLD_RT_ROW_W-1:0] derive_checks = derive_fp ? MLD_CHK_NCHK_FP : MLD_CHK_NCHK_INT;
  wire [MLD_RT_ROW_W-1:0] derive_end_row = tile_chken_q[derive_slot_q] ?
      (derive_mrows + derive_checks - 9'd1) : (derive_mrows - 9'd1);

  always @(posedge clk or negedge rst_n) begin : table_update
    integer slot_index;
    if (!rst_n) begin
      for (slot_index = 0; slot_index < MLD_SLOTS; slot_index = slot_index + 1) begin
        tile_fp_q[slot_index] <= 1'b0;
        tile_chken_q[slot_index] <= 1'b0;
        tile_dump_q[slot_index] <= 1'b0;
        tile_mrows_q[slot_index] <= {MLD_TC_MROWS_W{1'b0}};
        tile_klen_q[slot_index] <= {MLD_TC_KLEN_W{1'b0}};
        tile_ncols_q[slot_index] <= {MLD_TC_NCOLS_W{1'b0}};
        end_row_q[slot_index] <= {MLD_RT_ROW_W{1'b0}};
      end
    end else begin
      if (issue) begin
        tile_fp_q[iss_slot] <= (iss_fmta != MLD_FMT_INT8);
        tile_chken_q[iss_slot] <= iss_chken;
        tile_dump_q[iss_slot] <= iss_dump;
        tile_mrows_q[iss_slot] <= iss_mrows;
        tile_klen_q[iss_slot] <= iss_klen;
        tile_ncols_q[iss_slot] <= iss_ncols;
      end
      if (derive_valid_q) end_row_q[derive_slot_q] <= derive_end_row;
    end
  end

  reg [MLD_SLOTS*SLOT_ROW_W-1:0] slot_table;
  always @* begin : slot_table_pack
    integer slot_index;
    for (slot_index = 0; slot_index < MLD_SLOTS; slot_index = slot_index + 1) begin
      slot_table[slot_index*SLOT_ROW_W+:SLOT_ROW_W] = {
        tile_fp_q[slot_index],
        tile_chken_q[slot_index],
        tile_dump_q[slot_index],
        tile_mrows_q[slot_index],
        tile_klen_q[slot_index],
        tile_ncols_q[slot_index],
        end_row_q[slot_index]
      };
    end
  end

  // Compare the stages and the tile counts with the checker every cycle
  wire [STATE_W-1:0] shadow_state = {
    derive_valid_q,
    derive_slot_q,
    plan_valid_q,
    plan_slot_q,
    nterm_valid_q,
    nterm_slot_q,
    vrd_valid_q,
    vrd_slot_q,
    slot_table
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
