// Window sums of the checksum encoder

module cse_win_top #(
    parameter DCOLS = 2,
    parameter TAPS = 2,
    parameter PIXELS = 5,
    parameter FP_ROWS = 0
) (
    input logic clk,
    input logic rst_n,
    input logic beat,
    input logic [DCOLS*21-1:0] data,
    input logic [3:0] first_last_tap,
    input logic row_end,
    input logic take,
    input logic [3:0] idle_rtap,
    input logic idle_rabs
);

  `include "mld_defs.vh"

  import cse_win_pkg::*;

  formal_reset u_formal_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Row framing as mld_feed_win sends it
  logic open_q;
  logic reading_q;
  logic row_int_q;
  logic [3:0] last_tap_q;
  logic [3:0] tap_q;
  logic [2:0] ox_q;
  logic read_abs_q;
  logic [3:0] read_tap_q;

  wire row_int = (FP_ROWS == 0);
  wire [3:0] last_tap = open_q ? last_tap_q : first_last_tap;
  wire [3:0] tap = open_q ? tap_q : 4'd0;
  wire [2:0] ox = open_q ? ox_q : 3'd0;
  wire tap_end = (tap == last_tap);
  wire last = tap_end && (row_end || (ox == 3'(PIXELS - 1)));

  wire [3:0] rtap = beat ? tap : reading_q ? read_tap_q : idle_rtap;
  wire rabs = beat ? 1'b0 : reading_q ? read_abs_q : idle_rabs;

  logic ready;
  logic [DCOLS*MLD_WOP_W-1:0] sum;

  // Send a beat whenever it is taken, and the next row once every sum was read
  // The stream waits only while take is low.
  always_comb begin
    if (rst_n) begin
      assume (first_last_tap < 4'(TAPS));
      assume (idle_rtap < 4'(TAPS));
      assume (beat == (ready && !reading_q) && take);
    end
  end

  // Read the sums tap by tap, plain before absolute
  wire read_end = (read_tap_q == last_tap_q) && (read_abs_q || row_int_q);
  wire read_take = reading_q && ready && take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      reading_q <= 1'b0;
      row_int_q <= 1'b1;
      last_tap_q <= '0;
      tap_q <= '0;
      ox_q <= '0;
      read_abs_q <= 1'b0;
      read_tap_q <= '0;
    end else if (beat) begin
      open_q <= !last;
      reading_q <= last;
      row_int_q <= row_int;
      last_tap_q <= last_tap;
      tap_q <= tap_end ? 4'd0 : tap + 4'd1;
      ox_q <= tap_end ? ox + 3'd1 : ox;
      read_abs_q <= 1'b0;
      read_tap_q <= '0;
    end else if (read_take) begin
      reading_q  <= !read_end;
      read_abs_q <= (read_tap_q == last_tap_q) ? 1'b1 : read_abs_q;
      read_tap_q <= (read_tap_q == last_tap_q) ? 4'd0 : read_tap_q + 4'd1;
    end
  end

  // Reference sums: a plain sum per lane and tap for INT8, and the stated adds for FP
  logic [15:0] int_sum_q[DCOLS][TAPS];
  logic [31:0] part_q[DCOLS][2][TAPS][4];
  logic [3:0] seen_q;

  logic [DCOLS-1:0] skip;
  logic [15:0] element[DCOLS];
  logic [31:0] term[DCOLS];

  for (genvar lane = 0; lane < DCOLS; lane++) begin : g_term
    mld_cse_n2f u_n2f (
        .operand(data[lane*MLD_OP_W+:MLD_OP_W]),
        .value  (term[lane])
    );
    assign skip[lane] = data[lane*MLD_OP_W+MLD_OP_SKIP];
    assign element[lane] = skip[lane] ? 16'd0 : 16'(signed'(data[lane*MLD_OP_W+:8]));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= '0;
    end else if (beat) begin
      seen_q <= (open_q ? seen_q : 4'd0) | (4'd1 << ox[1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (beat) begin
      for (int lane = 0; lane < DCOLS; lane++) begin
        for (int t = 0; t < TAPS; t++) begin
          if (t == 32'(tap))
            int_sum_q[lane][t] <= (open_q ? int_sum_q[lane][t] : 16'd0) + element[lane];
          else if (!open_q) int_sum_q[lane][t] <= 16'd0;
        end
      end
    end
  end

  // FP partial sums by ox mod 4
  always_ff @(posedge clk) begin
    if (beat) begin
      for (int lane = 0; lane < DCOLS; lane++) begin
        for (int t = 0; t < TAPS; t++) begin
          for (int phase = 0; phase < 4; phase++) begin
            if (t == 32'(tap) && phase == 32'(ox[1:0])) begin
              logic [31:0] plain_base;
              logic [31:0] abs_base;
              plain_base = (ox < 3'd4) ? 32'd0 : part_q[lane][0][t][phase];
              abs_base   = (ox < 3'd4) ? 32'd0 : part_q[lane][1][t][phase];
              part_q[lane][0][t][phase] <= skip[lane] ? plain_base : mix(
                  plain_base, term[lane], 1'b0
              );
              part_q[lane][1][t][phase] <= skip[lane] ? abs_base : mix(
                  abs_base, {1'b0, term[lane][30:0]}, 1'b1
              );
            end
          end
        end
      end
    end
  end

  // Combine the partial sums as (S0 + S1) + (S2 + S3), an unreached one counting as +0
  function automatic logic [31:0] combine(input logic [31:0] part[4], input logic [3:0] seen,
                                          input logic up);
    logic [31:0] reached[4];
    for (int phase = 0; phase < 4; phase++) reached[phase] = seen[phase] ? part[phase] : 32'd0;
    combine = mix(mix(reached[0], reached[1], up), mix(reached[2], reached[3], up), up);
  endfunction

  // Widen as the wide operand holds it
  function automatic logic [MLD_WOP_W-1:0] widen(input logic [31:0] value, input logic int_row);
    logic [7:0] exponent;
    widen = '0;
    exponent = value[30:23];
    if (int_row) begin
      widen[MLD_WOP_SIG_LSB+:MLD_WOP_SIG_W] = 24'(signed'(value[15:0]));
    end else if (exponent == 8'hFF) begin
      widen[MLD_WOP_NAN] = (value[22:0] != 23'd0);
      widen[MLD_WOP_INF] = (value[22:0] == 23'd0);
    end else begin
      widen[MLD_WOP_SIGN] = value[31];
      widen[MLD_WOP_EXP_LSB+:MLD_EXP_W] = 9'((exponent == 8'd0) ? 8'd1 : exponent) + 9'd26;
      widen[MLD_WOP_SIG_LSB+:MLD_WOP_SIG_W] = {exponent != 8'd0, value[22:0]};
    end
  endfunction

  // Compare only the fields that the format defines
  function automatic logic [MLD_WOP_W-1:0] defined(input logic [MLD_WOP_W-1:0] wide);
    defined = wide;
    if (wide[MLD_WOP_NAN] || wide[MLD_WOP_INF]) begin
      defined[MLD_WOP_SIGN] = 1'b0;
      defined[MLD_WOP_EXP_LSB+:MLD_EXP_W] = '0;
      defined[MLD_WOP_SIG_LSB+:MLD_WOP_SIG_W] = '0;
    end
  endfunction

  mld_cse_win #(
      .DCOLS(DCOLS)
  ) u_win (
      .clk(clk),
      .rst_n(rst_n),
      .feed_cse_win_valid(beat),
      .feed_cse_win_data(data),
      .feed_cse_win_tap(tap),
      .feed_cse_win_phase(ox[1:0]),
      .feed_cse_win_fresh(ox < 3'd4),
      .feed_cse_win_last(last),
      .feed_cse_win_int(row_int),
      .feed_cse_win_rtap(rtap),
      .feed_cse_win_rabs(rabs),
      .cse_win_ready(ready),
      .cse_win_sum(sum)
  );

  // Expect every sum that the stream reads to equal the reference
  logic [MLD_WOP_W-1:0] expected[DCOLS];

  always_comb begin
    for (int lane = 0; lane < DCOLS; lane++) begin
      logic [31:0] value;
      value = '0;
      for (int t = 0; t < TAPS; t++) begin
        if (t == 32'(read_tap_q)) begin
          if (row_int_q) value = {16'd0, int_sum_q[lane][t]};
          else value = combine(part_q[lane][read_abs_q][t], seen_q, read_abs_q);
        end
      end
      expected[lane] = widen(value, row_int_q);
    end
  end

  always_comb begin
    if (rst_n && reading_q && ready) begin
      for (int lane = 0; lane < DCOLS; lane++) begin
        assert (defined(sum[lane*MLD_WOP_W+:MLD_WOP_W]) == expected[lane]);
      end
    end
  end

  // Show the last sum of a row read, of a two-tap and of a full-length row, and the next row started
  logic rows_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rows_q <= 1'b0;
    else if (beat && last) rows_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    cover (rst_n && read_take && read_end);
    cover (rst_n && read_take && read_end && last_tap_q == 4'd1);
    cover (rst_n && read_take && read_end && ox_q == 3'(PIXELS));
    cover (rst_n && beat && !open_q && rows_q);
  end

endmodule
