// Window sums

module mld_cse_win (
    clk,
    rst_n,
    feed_cse_win_valid,
    feed_cse_win_data,
    feed_cse_win_tap,
    feed_cse_win_phase,
    feed_cse_win_fresh,
    feed_cse_win_last,
    feed_cse_win_int,
    feed_cse_win_rtap,
    feed_cse_win_rabs,
    cse_win_ready,
    cse_win_sum
);
  parameter DCOLS = 32;

  `include "mld_defs.vh"
  `include "mld_cse_defs.vh"
  `include "mld_cse_win_defs.vh"

  localparam IX = MLD_CSE_WIN_IX_W;
  localparam STEP_W = MLD_WTAP_W + 1;

  input clk;
  input rst_n;
  input feed_cse_win_valid;
  input [DCOLS*MLD_OP_W-1:0] feed_cse_win_data;
  input [MLD_WTAP_W-1:0] feed_cse_win_tap;
  input [1:0] feed_cse_win_phase;
  input feed_cse_win_fresh;
  input feed_cse_win_last;
  input feed_cse_win_int;
  input [MLD_WTAP_W-1:0] feed_cse_win_rtap;
  input feed_cse_win_rabs;
  output cse_win_ready;
  output [DCOLS*MLD_WOP_W-1:0] cse_win_sum;

  // Stage 0: the beat as taken
  reg valid_0;
  reg [IX-1:0] index_0;
  reg fresh_0;
  reg last_0;
  reg int_0;

  // Stage 1: the converted terms enter the adders
  reg valid_1;
  reg [IX-1:0] index_1;
  reg last_1;

  reg [MLD_CSE_WIN_PH_W-1:0] phase_q;
  reg [STEP_W-1:0] step_q;
  reg [MLD_WTAP_W-1:0] last_tap_q;
  reg [3:0] seen_q;
  reg int_q;
  reg [MLD_CSE_ADD_LAT-1:0] final_valid_q;
  reg [MLD_CSE_ADD_LAT*MLD_WTAP_W-1:0] final_tap_q;
  reg [(1<<MLD_WTAP_W)-1:0] done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_0 <= 1'b0;
      index_0 <= {IX{1'b0}};
      fresh_0 <= 1'b0;
      last_0  <= 1'b0;
      int_0   <= 1'b0;
      valid_1 <= 1'b0;
      index_1 <= {IX{1'b0}};
      last_1  <= 1'b0;
    end else begin
      valid_0 <= feed_cse_win_valid;
      if (feed_cse_win_valid) begin
        index_0 <= {feed_cse_win_tap, feed_cse_win_phase};
        fresh_0 <= feed_cse_win_fresh;
        last_0  <= feed_cse_win_last;
        int_0   <= feed_cse_win_int;
      end
      valid_1 <= valid_0;
      index_1 <= index_0;
      last_1  <= valid_0 && last_0;
    end
  end

  // Step through the combine schedule
  wire [MLD_WTAP_W-1:0] final_tap = step_q[MLD_WTAP_W-1:0];
  wire phase_end = (phase_q == MLD_CSE_WIN_PH_PAIRS) ? (step_q == {last_tap_q, 1'b1})
                 : (phase_q == MLD_CSE_WIN_PH_FINAL) ? (step_q == {1'b0, last_tap_q})
                 : (step_q == MLD_CSE_ADD_LAT[STEP_W-1:0] - 1'b1);

  // With four taps or more, every sum a step reads was written before, so the waits are skipped
  wire long_kernel = (index_1[IX-1:2] >= MLD_CSE_WIN_LONG_TAP);
  wire long_kernel_q = (last_tap_q >= MLD_CSE_WIN_LONG_TAP);

  // Next combine state
  reg [MLD_CSE_WIN_PH_W-1:0] phase_d;
  reg [STEP_W-1:0] step_d;
  reg [MLD_WTAP_W-1:0] last_tap_d;
  reg [3:0] seen_d;

  always @(*) begin
    phase_d = phase_q;
    step_d = step_q;
    last_tap_d = last_tap_q;
    seen_d = seen_q;
    if (valid_1) seen_d[index_1[1:0]] = 1'b1;
    if (phase_q == MLD_CSE_WIN_PH_IDLE) begin
      if (last_1) begin
        phase_d = long_kernel ? MLD_CSE_WIN_PH_PAIRS : MLD_CSE_WIN_PH_DRAIN;
        step_d = {STEP_W{1'b0}};
        last_tap_d = index_1[IX-1:2];
      end
    end else if (phase_end) begin
      step_d = {STEP_W{1'b0}};
      case (phase_q)
        MLD_CSE_WIN_PH_DRAIN: phase_d = MLD_CSE_WIN_PH_PAIRS;
        MLD_CSE_WIN_PH_PAIRS: phase_d = long_kernel_q ? MLD_CSE_WIN_PH_FINAL : MLD_CSE_WIN_PH_GAP;
        MLD_CSE_WIN_PH_GAP:   phase_d = MLD_CSE_WIN_PH_FINAL;
        MLD_CSE_WIN_PH_FINAL: phase_d = MLD_CSE_WIN_PH_TAIL;
        default: begin
          phase_d = MLD_CSE_WIN_PH_IDLE;
          seen_d  = 4'd0;
        end
      endcase
    end else begin
      step_d = step_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= MLD_CSE_WIN_PH_IDLE;
      step_q <= {STEP_W{1'b0}};
      last_tap_q <= {MLD_WTAP_W{1'b0}};
      seen_q <= 4'd0;
      int_q <= 1'b0;
    end else begin
      phase_q <= phase_d;
      step_q <= step_d;
      last_tap_q <= last_tap_d;
      seen_q <= seen_d;
      if (valid_0) int_q <= int_0;
    end
  end

  // Mark each tap complete as its final sum is written
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_valid_q <= {MLD_CSE_ADD_LAT{1'b0}};
      final_tap_q <= {MLD_CSE_ADD_LAT * MLD_WTAP_W{1'b0}};
      done_q <= {(1 << MLD_WTAP_W) {1'b0}};
    end else begin
      final_valid_q <= {final_valid_q[MLD_CSE_ADD_LAT-2:0], phase_q == MLD_CSE_WIN_PH_FINAL};
      final_tap_q   <= {final_tap_q[(MLD_CSE_ADD_LAT-1)*MLD_WTAP_W-1:0], final_tap};
      if (feed_cse_win_valid) begin
        done_q <= {(1 << MLD_WTAP_W) {1'b0}};
      end else if (final_valid_q[MLD_CSE_ADD_LAT-1]) begin
        done_q[final_tap_q[(MLD_CSE_ADD_LAT-1)*MLD_WTAP_W+:MLD_WTAP_W]] <= 1'b1;
      end
    end
  end

  assign cse_win_ready = done_q[feed_cse_win_rtap];

  // Select the adds of the next cycle: data terms, then pairs, then the final add of each tap
  // The selects are formed from the next state and registered in every lane, because one
  // combinational select cannot drive the read multiplexers of all lanes within the cycle.
  wire next_odd = step_d[0];
  wire [MLD_WTAP_W-1:0] next_pair_tap = step_d[STEP_W-1:1];
  wire [MLD_WTAP_W-1:0] next_final_tap = step_d[MLD_WTAP_W-1:0];

  reg next_valid;
  reg next_data;
  reg [IX-1:0] next_index_a;
  reg [IX-1:0] next_index_b;
  reg next_zero_a;
  reg next_zero_b;

  always @(*) begin
    next_valid = 1'b0;
    next_data = 1'b0;
    next_index_a = index_0;
    next_index_b = index_0;
    next_zero_a = fresh_0;
    next_zero_b = 1'b0;
    if (phase_d == MLD_CSE_WIN_PH_PAIRS) begin
      next_valid   = 1'b1;
      next_index_a = {next_pair_tap, next_odd, 1'b0};
      next_index_b = {next_pair_tap, next_odd, 1'b1};
      next_zero_a  = !seen_d[{next_odd, 1'b0}];
      next_zero_b  = !seen_d[{next_odd, 1'b1}];
    end else if (phase_d == MLD_CSE_WIN_PH_FINAL) begin
      next_valid   = 1'b1;
      next_index_a = {next_final_tap, 2'd0};
      next_index_b = {next_final_tap, 2'd2};
      next_zero_a  = 1'b0;
    end else if (valid_0) begin
      next_valid = 1'b1;
      next_data  = 1'b1;
    end
  end

  // Lanes
  genvar gl;
  generate
    for (gl = 0; gl < DCOLS; gl = gl + 1) begin : g_lane
      mld_cse_win_lane u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .in_load(feed_cse_win_valid),
          .in_operand(feed_cse_win_data[gl*MLD_OP_W+:MLD_OP_W]),
          .in_int(int_0),
          .next_valid(next_valid),
          .next_data(next_data),
          .next_index_a(next_index_a),
          .next_index_b(next_index_b),
          .next_zero_a(next_zero_a),
          .next_zero_b(next_zero_b),
          .rd_tap(feed_cse_win_rtap),
          .rd_abs(feed_cse_win_rabs),
          .rd_int(int_q),
          .rd_wide(cse_win_sum[gl*MLD_WOP_W+:MLD_WOP_W])
      );
    end
  endgenerate

endmodule
