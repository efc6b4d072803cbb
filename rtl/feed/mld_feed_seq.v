// Feed pass sequencer

module mld_feed_seq (
    clk,
    rst_n,
    rcv_iss_valid,
    feed_iss_ready,
    rcv_iss_slot,
    rcv_iss_tile,
    cmd_a_slices,
    cmd_b_slices,
    launch_ready,
    pass_done,
    launch_valid,
    launch_pass,
    seq_state
);
  parameter ROWS = 32;
  // Every feed module takes the same parameter set, so some go unused
  /* verilator lint_off UNUSEDPARAM */
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;
  /* verilator lint_on UNUSEDPARAM */
  parameter L = 3;

  `include "mld_defs.vh"
  `include "mld_feed_defs.vh"

  localparam ROWS_LOG = $clog2(ROWS);

  input clk;
  input rst_n;
  input rcv_iss_valid;
  output feed_iss_ready;
  input [MLD_SLOT_W-1:0] rcv_iss_slot;
  input [MLD_TC_W-1:0] rcv_iss_tile;
  input [4*8-1:0] cmd_a_slices;
  input [8*8-1:0] cmd_b_slices;
  input launch_ready;
  input pass_done;
  output launch_valid;
  output [MLD_FEED_PD_W-1:0] launch_pass;
  output [MLD_FEED_ST_W-1:0] seq_state;

  reg [1:0] state_q;
  reg [MLD_TC_W-1:0] tile_q;
  reg [MLD_SLOT_W-1:0] slot_q;
  reg [12:0] k0_q;
  reg [MLD_SPA_W-1:0] slice_addr_q;
  reg buf_q;
  reg [1:0] outstanding_q;

  wire tag = tile_q[MLD_TC_TAG];
  wire abuf = tile_q[MLD_TC_ABUF];
  wire [1:0] bbuf = tile_q[MLD_TC_BBUF_LSB+:MLD_TC_BBUF_W];
  wire [1:0] fmta = tile_q[MLD_TC_FMTA_LSB+:MLD_FMT_W];
  wire [1:0] fmtb = tile_q[MLD_TC_FMTB_LSB+:MLD_FMT_W];
  wire [12:0] klen = tile_q[MLD_TC_KLEN_LSB+:MLD_TC_KLEN_W];
  wire [MLD_SPA_W-1:0] bbase = tile_q[MLD_TC_BBASE_LSB+:MLD_SPA_W];
  wire [MLD_SPA_W-1:0] bbase2 = tile_q[MLD_TC_BBASE2_LSB+:MLD_SPA_W];
  // Only the column offset within a block is needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] n0 = tile_q[MLD_TC_N0_LSB+:MLD_TC_N0_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // Check slice readiness
  // The counts are in K-slices of ROWS rows, so pass s needs both counts above s. Compare at
  // full width to avoid launching early when the pass index passes 255.
  wire [12:0] slice = k0_q >> ROWS_LOG;
  wire [7:0] a_count = cmd_a_slices[{tag, abuf}*8+:8];
  wire [7:0] b_count = cmd_b_slices[{tag, bbuf}*8+:8];
  wire slices_ready = ({5'd0, a_count} > slice) && ({5'd0, b_count} > slice);

  // Bound passes in flight so a buffer is reloaded only after its readers
  wire gate_open = (outstanding_q < 2'd2);

  wire [12:0] k_remaining = klen - k0_q;
  wire last_pass = (k_remaining <= ROWS[12:0]);
  wire [MLD_FEED_PD_KVAL_W-1:0] k_valid = last_pass ? k_remaining[MLD_FEED_PD_KVAL_W-1:0]
                                                    : ROWS[MLD_FEED_PD_KVAL_W-1:0];

  assign launch_valid = (state_q == MLD_FEED_ST_RUN) && gate_open && slices_ready;
  wire launch = launch_valid && launch_ready;
  assign feed_iss_ready = (state_q == MLD_FEED_ST_IDLE);
  wire accept = rcv_iss_valid && feed_iss_ready;

  // Pack the pass descriptor
  wire bf16_b = (fmtb == MLD_FMT_BF16);
  wire [MLD_SPA_W-1:0] b_offset = bf16_b ? {1'b0, k0_q, 6'd0} : {2'b00, k0_q, 5'd0};
  reg [MLD_FEED_PD_W-1:0] pass_word;
  always @(*) begin
    pass_word = {MLD_FEED_PD_W{1'b0}};
    pass_word[MLD_FEED_PD_SLOT_LSB+:MLD_SLOT_W] = slot_q;
    pass_word[MLD_FEED_PD_FIRST] = (k0_q == 13'd0);
    pass_word[MLD_FEED_PD_LAST] = last_pass;
    pass_word[MLD_FEED_PD_BUF] = buf_q;
    pass_word[MLD_FEED_PD_CHKEN] = tile_q[MLD_TC_CHKEN];
    pass_word[MLD_FEED_PD_FMTA_LSB+:MLD_FMT_W] = fmta;
    pass_word[MLD_FEED_PD_FMTB_LSB+:MLD_FMT_W] = fmtb;
    pass_word[MLD_FEED_PD_MROWS_LSB+:MLD_TC_MROWS_W] = tile_q[MLD_TC_MROWS_LSB+:MLD_TC_MROWS_W];
    pass_word[MLD_FEED_PD_KVAL_LSB+:MLD_FEED_PD_KVAL_W] = k_valid;
    pass_word[MLD_FEED_PD_AROW_LSB+:MLD_SPA_W] = slice_addr_q;
    pass_word[MLD_FEED_PD_ASUB_LSB+:5] = k0_q[4:0];
    pass_word[MLD_FEED_PD_BROW_LSB+:MLD_SPA_W] = bbase + b_offset;
    pass_word[MLD_FEED_PD_BROW2_LSB+:MLD_SPA_W] = bbase2 + b_offset;
    pass_word[MLD_FEED_PD_NOFF_LSB+:5] = n0[4:0];
    pass_word[MLD_FEED_PD_NCOLS_LSB+:MLD_TC_NCOLS_W] = tile_q[MLD_TC_NCOLS_LSB+:MLD_TC_NCOLS_W];
    pass_word[MLD_FEED_PD_TAG] = tag;
    pass_word[MLD_FEED_PD_ABUF] = abuf;
    pass_word[MLD_FEED_PD_BBUF_LSB+:2] = bbuf;
    pass_word[MLD_FEED_PD_K0_LSB+:MLD_FEED_PD_K0_W] = k0_q;
  end
  assign launch_pass = pass_word;

  // Advance tiles and passes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= MLD_FEED_ST_IDLE;
      k0_q <= 13'd0;
      buf_q <= 1'b0;
      outstanding_q <= 2'd0;
      slot_q <= {MLD_SLOT_W{1'b0}};
      tile_q <= {MLD_TC_W{1'b0}};
      slice_addr_q <= {MLD_SPA_W{1'b0}};
    end else begin
      if (accept) begin
        state_q <= MLD_FEED_ST_RUN;
        tile_q <= rcv_iss_tile;
        slot_q <= rcv_iss_slot;
        k0_q <= 13'd0;
        slice_addr_q <= rcv_iss_tile[MLD_TC_ABASE_LSB+:MLD_SPA_W];
      end else if (launch) begin
        buf_q <= !buf_q;
        k0_q  <= k0_q + ROWS[12:0];
        if (last_pass) state_q <= MLD_FEED_ST_IDLE;
        if (((k0_q + ROWS[12:0]) & 13'd31) == 13'd0) begin
          slice_addr_q <= slice_addr_q + tile_q[MLD_TC_ASTR_LSB+:MLD_SPA_W];
        end
      end
      outstanding_q <= outstanding_q + {1'b0, launch} - {1'b0, pass_done};
    end
  end

  assign seq_state = {k0_q, outstanding_q, buf_q, state_q};

endmodule
