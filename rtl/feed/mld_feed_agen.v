// Activation row addresses

module mld_feed_agen (
    clk,
    rst_n,
    pass_valid,
    pass_ready,
    pass_word,
    req_valid,
    req_ready,
    req_addr,
    req_half,
    rsp_pop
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

  input clk;
  input rst_n;
  input pass_valid;
  output pass_ready;
  // The generator reads only the row fields of the pass
  /* verilator lint_off UNUSEDSIGNAL */
  input [MLD_FEED_PD_W-1:0] pass_word;
  /* verilator lint_on UNUSEDSIGNAL */
  output req_valid;
  input req_ready;
  output [MLD_FEED_AW-1:0] req_addr;
  output req_half;
  input rsp_pop;

  reg busy_q;
  reg [MLD_TC_MROWS_W-1:0] row_q;
  reg [MLD_TC_MROWS_W-1:0] last_row_q;
  reg [MLD_SPA_W-1:0] addr_q;
  reg wide_q;
  reg [MLD_FEED_RDQ_W-1:0] inflight_q;

  // Keep room for every read in flight
  wire room = (inflight_q < MLD_FEED_RDQ[MLD_FEED_RDQ_W-1:0]);

  assign pass_ready = !busy_q;
  wire start = pass_valid && pass_ready;
  assign req_valid = busy_q && room;
  wire fire = req_valid && req_ready;

  // GEMM rows are contiguous in a K-slice; a convolution generator replaces this step
  wire [MLD_SPA_W-1:0] row_bytes = wide_q ? 20'd64 : 20'd32;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      row_q <= {MLD_TC_MROWS_W{1'b0}};
      last_row_q <= {MLD_TC_MROWS_W{1'b0}};
      addr_q <= {MLD_SPA_W{1'b0}};
      wide_q <= 1'b0;
      inflight_q <= {MLD_FEED_RDQ_W{1'b0}};
    end else begin
      if (start) begin
        busy_q <= 1'b1;
        row_q <= {MLD_TC_MROWS_W{1'b0}};
        last_row_q <= pass_word[MLD_FEED_PD_MROWS_LSB+:MLD_TC_MROWS_W] - 1'b1;
        addr_q <= pass_word[MLD_FEED_PD_AROW_LSB+:MLD_SPA_W];
        wide_q <= (pass_word[MLD_FEED_PD_FMTA_LSB+:MLD_FMT_W] == MLD_FMT_BF16);
      end else if (fire) begin
        row_q  <= row_q + 1'b1;
        addr_q <= addr_q + row_bytes;
        if (row_q == last_row_q) busy_q <= 1'b0;
      end
      inflight_q <= inflight_q + {{(MLD_FEED_RDQ_W - 1) {1'b0}}, fire}
                    - {{(MLD_FEED_RDQ_W - 1) {1'b0}}, rsp_pop};
    end
  end

  assign req_addr = {addr_q[MLD_FEED_AW-1:6], 6'd0};
  assign req_half = addr_q[5];

endmodule
