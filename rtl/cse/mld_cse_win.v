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
  localparam AW = MLD_CSE_WIN_AW;
  localparam OP = MLD_CSE_WIN_OP_W;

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

  // Stage 0: the beat as taken, plain sum read
  reg valid_0;
  reg [IX-1:0] index_0;
  reg fresh_0;
  reg int_0;

  // Stage 1: plain add, absolute sum read
  reg valid_1;
  reg [IX-1:0] index_1;
  reg fresh_1;
  reg int_1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_0 <= 1'b0;
      index_0 <= {IX{1'b0}};
      fresh_0 <= 1'b0;
      int_0   <= 1'b0;
      valid_1 <= 1'b0;
      index_1 <= {IX{1'b0}};
      fresh_1 <= 1'b0;
      int_1   <= 1'b0;
    end else begin
      valid_0 <= feed_cse_win_valid;
      if (feed_cse_win_valid) begin
        index_0 <= {feed_cse_win_tap, feed_cse_win_phase};
        fresh_0 <= feed_cse_win_fresh;
        int_0   <= feed_cse_win_int;
      end
      valid_1 <= valid_0;
      index_1 <= index_0;
      fresh_1 <= fresh_0;
      int_1   <= int_0;
    end
  end

  // Row state
  reg [MLD_CSE_WIN_ST_W-1:0] state_q;
  reg [2:0] wait_q;
  reg [1:0] step_q;
  reg [MLD_WTAP_W-1:0] tap_q;
  reg kind_q;
  reg [MLD_WTAP_W-1:0] last_tap_q;
  reg [3:0] seen_q;
  reg int_q;

  wire beat_last = feed_cse_win_valid && feed_cse_win_last;
  wire combining = (state_q == MLD_CSE_WIN_ST_COMBINE);
  wire group_end = (step_q == 2'd3);
  wire kind_end = group_end && (tap_q == last_tap_q);
  wire combine_end = kind_end && (kind_q || int_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= MLD_CSE_WIN_ST_OPEN;
      wait_q <= 3'd0;
      step_q <= 2'd0;
      tap_q <= {MLD_WTAP_W{1'b0}};
      kind_q <= 1'b0;
      last_tap_q <= {MLD_WTAP_W{1'b0}};
      seen_q <= 4'd0;
      int_q <= 1'b0;
    end else begin
      if (feed_cse_win_valid) begin
        int_q <= feed_cse_win_int;
        seen_q[feed_cse_win_phase] <= 1'b1;
      end
      case (state_q)
        MLD_CSE_WIN_ST_DRAIN: begin
          wait_q <= wait_q - 1'b1;
          if (wait_q == 3'd1) state_q <= MLD_CSE_WIN_ST_COMBINE;
        end
        MLD_CSE_WIN_ST_COMBINE: begin
          step_q <= step_q + 1'b1;
          if (kind_end) begin
            tap_q  <= {MLD_WTAP_W{1'b0}};
            kind_q <= 1'b1;
          end else if (group_end) begin
            tap_q <= tap_q + 1'b1;
          end
          if (combine_end) begin
            state_q <= MLD_CSE_WIN_ST_FLUSH;
            wait_q  <= MLD_CSE_WIN_FLUSH;
          end
        end
        MLD_CSE_WIN_ST_FLUSH: begin
          wait_q <= wait_q - 1'b1;
          if (wait_q == 3'd1) begin
            state_q <= MLD_CSE_WIN_ST_READ;
            seen_q  <= 4'd0;
          end
        end
        default: begin
          if (beat_last) begin
            state_q <= MLD_CSE_WIN_ST_DRAIN;
            wait_q <= feed_cse_win_int ? MLD_CSE_WIN_DRAIN_INT : MLD_CSE_WIN_DRAIN_FP;
            last_tap_q <= feed_cse_win_tap;
            step_q <= 2'd0;
            tap_q <= {MLD_WTAP_W{1'b0}};
            kind_q <= 1'b0;
          end else if (feed_cse_win_valid) begin
            state_q <= MLD_CSE_WIN_ST_OPEN;
          end
        end
      endcase
    end
  end

  // Track the finished sum on the store output and in the lane hold registers
  wire [MLD_WTAP_W:0] wanted = {feed_cse_win_rabs, feed_cse_win_rtap};
  wire reading = (state_q == MLD_CSE_WIN_ST_READ);
  reg out_valid_q;
  reg [MLD_WTAP_W:0] out_tag_q;
  reg hold_valid_q;
  reg [MLD_WTAP_W:0] hold_tag_q;

  wire out_fresh = out_valid_q && (out_tag_q == wanted);
  wire out_held = hold_valid_q && (hold_tag_q == wanted);
  wire out_ready = out_fresh || out_held;

  // Take a final sum as it is written when the stream waits for it, so the stream need not wait for the
  // whole combine
  reg wr_final_q;
  reg [AW-1:0] wr_addr_q;
  wire out_final = wr_final_q && (wr_addr_q == {wanted, 2'd0});

  // Read ahead the sum that the stream takes next, tap by tap and plain before absolute
  wire [MLD_WTAP_W:0] ahead = (feed_cse_win_rtap == last_tap_q) ? {1'b1, {MLD_WTAP_W{1'b0}}}
                                                                : (wanted + 1'b1);
  wire [MLD_WTAP_W:0] out_tag = out_ready ? ahead : wanted;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_tag_q <= {(MLD_WTAP_W + 1) {1'b0}};
      hold_valid_q <= 1'b0;
      hold_tag_q <= {(MLD_WTAP_W + 1) {1'b0}};
    end else begin
      out_valid_q <= reading && !feed_cse_win_valid;
      out_tag_q   <= out_tag;
      if ((state_q == MLD_CSE_WIN_ST_OPEN) || (state_q == MLD_CSE_WIN_ST_DRAIN)) begin
        hold_valid_q <= 1'b0;
      end else if (out_fresh || out_final) begin
        hold_valid_q <= 1'b1;
        hold_tag_q   <= wanted;
      end
    end
  end

  // Take an FP beat every second cycle, and a sum only when it is on hand
  wire fp_busy = valid_0 && !int_0;
  assign cse_win_ready = (state_q == MLD_CSE_WIN_ST_OPEN) ? !fp_busy
                       : (state_q == MLD_CSE_WIN_ST_DRAIN) ? 1'b0 : out_held || (reading && out_fresh);

  // Store reads
  wire read_plain = valid_0;
  wire read_abs = valid_1 && !int_1;
  wire read_combine = combining;
  wire read_out = reading && !feed_cse_win_valid;
  wire [AW-1:0] combine_addr = {kind_q, tap_q, step_q};

  reg [AW-1:0] rd_addr;
  always @(*) begin
    if (read_plain) begin
      rd_addr = {1'b0, index_0};
    end else if (read_abs) begin
      rd_addr = {1'b1, index_1};
    end else if (read_combine) begin
      rd_addr = combine_addr;
    end else begin
      rd_addr = {out_tag[MLD_WTAP_W], out_tag[MLD_WTAP_W-1:0], 2'd0};
    end
  end

  wire rd_en = read_plain || read_abs || read_combine || read_out;

  // Adds in flight, by stage
  reg [OP-1:0] op_0;
  reg [OP-1:0] op_1;
  reg [OP-1:0] op_2;
  reg [AW-1:0] op_addr_0;
  reg [AW-1:0] op_addr_1;
  reg [AW-1:0] op_addr_2;

  // Choose the add of the next cycle
  // Each lane registers these selects, because one select cannot reach the adders of every lane in a cycle.
  // The combine places the pair adds two cycles apart and the final add three cycles after the second pair,
  // so the adds of successive taps fall on different cycles.
  reg [OP-1:0] next_op;
  reg [AW-1:0] next_addr;
  reg [1:0] next_sel_a;
  reg [2:0] next_sel_b;
  reg next_up;
  reg next_int;

  always @(*) begin
    next_op = MLD_CSE_WIN_OP_NONE;
    next_addr = rd_addr;
    next_sel_a = MLD_CSE_WIN_A_STORE;
    next_sel_b = MLD_CSE_WIN_B_TERM;
    next_up = 1'b0;
    next_int = int_q;
    if (read_plain) begin
      next_op = int_0 ? MLD_CSE_WIN_OP_INT : MLD_CSE_WIN_OP_TERM;
      next_sel_a = fresh_0 ? MLD_CSE_WIN_A_ZERO : MLD_CSE_WIN_A_STORE;
      next_int = int_0;
    end else if (read_abs) begin
      next_op = MLD_CSE_WIN_OP_TERM;
      next_sel_a = fresh_1 ? MLD_CSE_WIN_A_ZERO : MLD_CSE_WIN_A_STORE;
      next_sel_b = MLD_CSE_WIN_B_MAG;
      next_up = 1'b1;
      next_int = 1'b0;
    end else if (read_combine && step_q[0]) begin
      next_op = step_q[1] ? MLD_CSE_WIN_OP_HIGH : MLD_CSE_WIN_OP_LOW;
      next_addr = {kind_q, tap_q, 2'd0};
      next_sel_a = MLD_CSE_WIN_A_PAIR;
      next_sel_b = seen_q[step_q] ? MLD_CSE_WIN_B_STORE : MLD_CSE_WIN_B_ZERO;
      next_up = kind_q;
    end else if (op_2 == MLD_CSE_WIN_OP_HIGH) begin
      next_op = MLD_CSE_WIN_OP_FINAL;
      next_addr = op_addr_2;
      next_sel_a = MLD_CSE_WIN_A_HALF;
      next_sel_b = MLD_CSE_WIN_B_SUM;
      next_up = op_addr_2[AW-1];
    end
  end

  wire next_pair = read_combine && !step_q[0];
  wire next_pair_zero = !seen_q[step_q];
  wire next_half = (op_2 == MLD_CSE_WIN_OP_LOW);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_0 <= MLD_CSE_WIN_OP_NONE;
      op_1 <= MLD_CSE_WIN_OP_NONE;
      op_2 <= MLD_CSE_WIN_OP_NONE;
      op_addr_0 <= {AW{1'b0}};
      op_addr_1 <= {AW{1'b0}};
      op_addr_2 <= {AW{1'b0}};
    end else begin
      op_0 <= next_op;
      op_1 <= op_0;
      op_2 <= op_1;
      op_addr_0 <= next_addr;
      op_addr_1 <= op_addr_0;
      op_addr_2 <= op_addr_1;
    end
  end

  // Store writes: an INT term sum a cycle after its add, every other sum as it leaves the adder
  wire next_wr_int = (op_0 == MLD_CSE_WIN_OP_INT);
  wire next_wr = next_wr_int || (op_2 == MLD_CSE_WIN_OP_TERM) || (op_2 == MLD_CSE_WIN_OP_FINAL);
  reg  wr_en_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_q <= 1'b0;
      wr_final_q <= 1'b0;
      wr_addr_q <= {AW{1'b0}};
    end else begin
      wr_en_q <= next_wr;
      wr_final_q <= (op_2 == MLD_CSE_WIN_OP_FINAL);
      wr_addr_q <= next_wr_int ? op_addr_0 : op_addr_2;
    end
  end

  // Partial and final sums of every lane
  wire [DCOLS*32-1:0] store_rd;
  wire [DCOLS*32-1:0] store_wr;

  mld_ram_dp #(
      .WIDTH(DCOLS * 32),
      .DEPTH(MLD_CSE_WIN_DEPTH)
  ) u_store (
      .clk(clk),
      .wr_en(wr_en_q),
      .wr_addr(wr_addr_q),
      .wr_data(store_wr),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(store_rd)
  );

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
          .next_valid(next_op != MLD_CSE_WIN_OP_NONE),
          .next_sel_a(next_sel_a),
          .next_sel_b(next_sel_b),
          .next_up(next_up),
          .next_int(next_int),
          .next_data(read_plain || read_abs),
          .next_pair(next_pair),
          .next_pair_zero(next_pair_zero),
          .next_half(next_half),
          .next_wr_int(next_wr_int),
          .store_rd(store_rd[gl*32+:32]),
          .store_wr(store_wr[gl*32+:32]),
          .out_fresh(out_fresh),
          .out_final(out_final),
          .out_int(int_q),
          .out_wide(cse_win_sum[gl*MLD_WOP_W+:MLD_WOP_W])
      );
    end
  endgenerate

endmodule
