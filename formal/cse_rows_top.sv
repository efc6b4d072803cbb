// INT8 check rows of the checksum encoder

module cse_rows_top #(
    parameter ROWS = 2,
    parameter DCOLS = 4,
    parameter MAX_ROWS = 256
) (
    input logic clk,
    input logic rst_n,
    input logic arow_valid,
    input logic [ROWS*21-1:0] arow,
    input logic arow_first,
    input logic arow_last,
    input logic arow_chk,
    input logic arow_tend
);

  `include "mld_defs.vh"
  `include "mld_cse_defs.vh"

  localparam ROW_BITS = ROWS * MLD_OP_W;

  formal_reset u_formal_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Frame passes as mld_feed does, with at most MAX_ROWS data rows
  logic in_pass_q;
  logic chk_q;
  logic [8:0] count_q;
  logic done_q;
  logic signed [31:0] sum_q[ROWS];
  logic [ROWS-1:0] any_q;

  always_comb begin
    if (rst_n && arow_valid) begin
      assume (arow_first == !in_pass_q);
      if (!arow_first) assume (arow_chk == chk_q);
      if (count_q == 9'(MAX_ROWS - 1) || (arow_first && MAX_ROWS == 1)) assume (arow_last);
      if (arow_tend) assume (arow_last);
    end
  end

  // Add up every lane exactly, leaving out skipped elements
  logic [ROWS-1:0] skip;
  logic signed [31:0] element[ROWS];

  always_comb begin
    for (int k = 0; k < ROWS; k++) begin
      skip[k] = arow[k*MLD_OP_W+MLD_OP_SKIP];
      element[k] = skip[k] ? 32'sd0 : 32'(signed'(arow[k*MLD_OP_W+:8]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pass_q <= 1'b0;
      chk_q <= 1'b0;
      count_q <= '0;
      done_q <= 1'b0;
      any_q <= '0;
      for (int k = 0; k < ROWS; k++) sum_q[k] <= '0;
    end else if (arow_valid) begin
      in_pass_q <= !arow_last;
      chk_q <= arow_chk;
      count_q <= arow_last ? 9'd0 : (arow_first ? 9'd1 : count_q + 9'd1);
      done_q <= arow_last && arow_chk;
      for (int k = 0; k < ROWS; k++) begin
        any_q[k] <= (arow_first ? 1'b0 : any_q[k]) || !skip[k];
        sum_q[k] <= (arow_first ? 32'sd0 : sum_q[k]) + element[k];
      end
    end
  end

  logic lane_skip[ROWS];
  logic [MLD_OP_W-1:0] digit0[ROWS];
  logic [MLD_OP_W-1:0] digit1[ROWS];
  logic [MLD_OP_W-1:0] digit2[ROWS];
  logic [MLD_OP_W-1:0] magnitude[ROWS];
  logic [MLD_OP_W-1:0] ones[ROWS];
  logic [MLD_CSE_NROW*ROW_BITS-1:0] cse_chk_row;
  logic cse_chk_valid;

  always_comb begin
    for (int k = 0; k < ROWS; k++) begin
      digit0[k] = cse_chk_row[k*MLD_OP_W+:MLD_OP_W];
      digit1[k] = cse_chk_row[ROW_BITS+k*MLD_OP_W+:MLD_OP_W];
      digit2[k] = cse_chk_row[2*ROW_BITS+k*MLD_OP_W+:MLD_OP_W];
      magnitude[k] = cse_chk_row[3*ROW_BITS+k*MLD_OP_W+:MLD_OP_W];
      ones[k] = cse_chk_row[4*ROW_BITS+k*MLD_OP_W+:MLD_OP_W];
      lane_skip[k] = !any_q[k];
    end
  end

  // Give INT8 activation rows only, with the weight and window paths idle
  mld_cse #(
      .ROWS (ROWS),
      .DCOLS(DCOLS)
  ) u_cse (
      .clk(clk),
      .rst_n(rst_n),
      .feed_cse_wrow_valid(1'b0),
      .feed_cse_wrow('0),
      .feed_cse_wrow_int(1'b1),
      .feed_cse_wrow_first(1'b0),
      .feed_cse_wrow_last(1'b0),
      .feed_cse_wrow_slot('0),
      .feed_cse_arow_valid(arow_valid),
      .feed_cse_arow(arow),
      .feed_cse_arow_int(1'b1),
      .feed_cse_arow_first(arow_first),
      .feed_cse_arow_last(arow_last),
      .feed_cse_arow_chk(arow_chk),
      .feed_cse_arow_tend(arow_tend),
      .cse_wrow_ready(),
      .cse_wide_valid(),
      .cse_wide(),
      .cse_chk_valid(cse_chk_valid),
      .cse_chk_row(cse_chk_row),
      .cse_wsum_valid(),
      .cse_wsum_slot(),
      .cse_wsum(),
      .cse_wabs(),
      .cse_nonfinite(),
      .feed_cse_win_valid(1'b0),
      .feed_cse_win_data('0),
      .feed_cse_win_tap('0),
      .feed_cse_win_phase(2'd0),
      .feed_cse_win_fresh(1'b0),
      .feed_cse_win_last(1'b0),
      .feed_cse_win_int(1'b1),
      .feed_cse_win_rtap('0),
      .feed_cse_win_rabs(1'b0),
      .cse_win_ready(),
      .cse_win_sum(),
      .cse_wsum_valid_dup()
  );

  // Hold the lane sums inside their INT16 range and equal to the encoder's
  always_comb begin
    if (rst_n) begin
      assert (count_q <= 9'(MAX_ROWS - 1));
      assert (in_pass_q == (count_q != 9'd0));
      for (int k = 0; k < ROWS; k++) begin
        if (in_pass_q || done_q) begin
          assert (sum_q[k] >= -32'sd128 * 32'(signed'({1'b0, in_pass_q ? count_q : 9'(MAX_ROWS)})));
          assert (sum_q[k] <= 32'sd127 * 32'(signed'({1'b0, in_pass_q ? count_q : 9'(MAX_ROWS)})));
          assert (u_cse.lane_any_q[k] == any_q[k]);
        end
        if ((in_pass_q && chk_q) || done_q) assert (u_cse.lane_isum_q[k] == sum_q[k][15:0]);
      end
    end
  end

  for (genvar lane = 0; lane < ROWS; lane++) begin : g_int
    always_comb begin
      if (rst_n && (in_pass_q || done_q)) assert (u_cse.g_row[lane].pass_int_lane_q);
    end
  end

  // Expect check rows whose digits recombine to each lane's exact sum until the next pass starts
  always_comb begin
    if (rst_n && done_q) begin
      assert (cse_chk_valid);
      for (int k = 0; k < ROWS; k++) begin
        logic signed [31:0] recombined;
        recombined = 32'(signed'(digit0[k][7:0])) + 32'sd256 * 32'(signed'(digit1[k][7:0]));
        assert (recombined == sum_q[k]);
        assert (digit0[k] == {lane_skip[k], 12'd0, digit0[k][7:0]});
        assert (digit1[k] == {lane_skip[k], 12'd0, digit1[k][7:0]});
        assert (digit2[k] == '0 && magnitude[k] == '0);
        assert (ones[k] == {lane_skip[k], 12'd0, 8'd1});
      end
    end
  end

  // Show the check rows of a second pass of three rows
  logic [1:0] passes;
  logic [8:0] pass_rows;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passes <= '0;
      pass_rows <= '0;
    end else if (arow_valid && arow_last) begin
      if (arow_chk && passes != 2'd3) passes <= passes + 2'd1;
      pass_rows <= arow_first ? 9'd1 : count_q + 9'd1;
    end
  end

  always_ff @(posedge clk) begin
    cover (rst_n && done_q && passes == 2'd2 && pass_rows == 9'd3 && !lane_skip[0] &&
           sum_q[0] != 32'sd0);
  end

endmodule
