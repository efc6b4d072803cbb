// Window sums of one lane

module mld_cse_win_lane (
    clk,
    rst_n,
    in_load,
    in_operand,
    in_int,
    next_valid,
    next_sel_a,
    next_sel_b,
    next_up,
    next_int,
    next_data,
    next_pair,
    next_pair_zero,
    next_half,
    next_wr_int,
    store_rd,
    store_wr,
    out_fresh,
    out_final,
    out_int,
    out_wide
);
  `include "mld_defs.vh"
  `include "mld_cse_defs.vh"
  `include "mld_cse_win_defs.vh"

  input clk;
  input rst_n;
  input in_load;
  input [MLD_OP_W-1:0] in_operand;
  input in_int;
  input next_valid;
  input [1:0] next_sel_a;
  input [2:0] next_sel_b;
  input next_up;
  input next_int;
  input next_data;
  input next_pair;
  input next_pair_zero;
  input next_half;
  input next_wr_int;
  input [31:0] store_rd;
  output [31:0] store_wr;
  input out_fresh;
  input out_final;
  input out_int;
  output reg [MLD_WOP_W-1:0] out_wide;

  // Hold the operand for one cycle
  reg [MLD_OP_W-1:0] operand_q;
  always @(posedge clk) begin
    if (in_load) operand_q <= in_operand;
  end

  // Convert an FP operand to FP32
  wire [31:0] fp_value;

  mld_cse_n2f u_n2f (
      .operand(operand_q),
      .value  (fp_value)
  );

  // Take an INT8 operand as a 16-bit integer, zero when skipped
  wire skip = operand_q[MLD_OP_SKIP];
  wire [7:0] int_byte = operand_q[MLD_OP_SIG_LSB+:8];
  wire [15:0] int_value = skip ? 16'd0 : {{8{int_byte[7]}}, int_byte};

  // Register the term
  reg [31:0] term_q;
  reg skip_q;
  always @(posedge clk) begin
    term_q <= in_int ? {16'd0, int_value} : fp_value;
    skip_q <= skip;
  end

  // Take the add selects a cycle ahead
  // Keep this copy in every lane, because synthesis would merge the copies of all lanes into one. The
  // selects are excluded from state machine extraction, which crashes Yosys on kept registers.
  (* keep = "true" *) reg add_valid_q;
  (* keep = "true", fsm_encoding = "none" *) reg [1:0] add_sel_a_q;
  (* keep = "true", fsm_encoding = "none" *) reg [2:0] add_sel_b_q;
  (* keep = "true" *) reg add_up_q;
  (* keep = "true" *) reg add_int_q;
  (* keep = "true" *) reg add_data_q;
  (* keep = "true" *) reg pair_load_q;
  (* keep = "true" *) reg pair_zero_q;
  (* keep = "true" *) reg half_load_q;
  (* keep = "true" *) reg wr_int_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid_q <= 1'b0;
      add_sel_a_q <= MLD_CSE_WIN_A_ZERO;
      add_sel_b_q <= MLD_CSE_WIN_B_ZERO;
      add_up_q <= 1'b0;
      add_int_q <= 1'b0;
      add_data_q <= 1'b0;
      pair_load_q <= 1'b0;
      pair_zero_q <= 1'b0;
      half_load_q <= 1'b0;
      wr_int_q <= 1'b0;
    end else begin
      add_valid_q <= next_valid;
      add_sel_a_q <= next_sel_a;
      add_sel_b_q <= next_sel_b;
      add_up_q <= next_up;
      add_int_q <= next_int;
      add_data_q <= next_data;
      pair_load_q <= next_pair;
      pair_zero_q <= next_pair_zero;
      half_load_q <= next_half;
      wr_int_q <= next_wr_int;
    end
  end

  // Keep the first sum of a pair and the first pair of a tap
  wire [31:0] add_out;
  reg  [31:0] pair_q;
  reg  [31:0] half_q;
  always @(posedge clk) begin
    if (pair_load_q) pair_q <= pair_zero_q ? MLD_CSE_FP_ZERO : store_rd;
    if (half_load_q) half_q <= add_out;
  end

  // Select adder operands
  reg [31:0] add_a;
  reg [31:0] add_b;
  always @(*) begin
    case (add_sel_a_q)
      MLD_CSE_WIN_A_STORE: add_a = store_rd;
      MLD_CSE_WIN_A_PAIR: add_a = pair_q;
      MLD_CSE_WIN_A_HALF: add_a = half_q;
      default: add_a = MLD_CSE_FP_ZERO;
    endcase
    case (add_sel_b_q)
      MLD_CSE_WIN_B_TERM: add_b = term_q;
      MLD_CSE_WIN_B_MAG: add_b = {1'b0, term_q[30:0]};
      MLD_CSE_WIN_B_STORE: add_b = store_rd;
      MLD_CSE_WIN_B_SUM: add_b = add_out;
      default: add_b = MLD_CSE_FP_ZERO;
    endcase
  end

  // Add INT sums exactly in 16 bits, and pass them through the FP adder when they must wait for its latency
  // An INT8 window sum is an integer below 2^16 in magnitude, so its upper bits stay zero.
  wire [15:0] int_sum = add_a[15:0] + add_b[15:0];
  reg  [15:0] int_sum_q;
  always @(posedge clk) begin
    int_sum_q <= int_sum;
  end

  // One adder for the plain and the absolute sums
  /* verilator lint_off UNUSEDSIGNAL */
  wire add_done;
  wire add_done_up;
  /* verilator lint_on UNUSEDSIGNAL */

  mld_cse_fadd #(
      .ROUND_UP(0),
      .TAG_W(1),
      .ROUND_BY_TAG(1)
  ) u_add (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(add_valid_q),
      .in_tag(add_up_q),
      .in_bypass(add_int_q || (add_data_q && skip_q)),
      .in_a(add_int_q ? {16'd0, int_sum} : add_a),
      .in_b(add_b),
      .out_valid(add_done),
      .out_tag(add_done_up),
      .out_sum(add_out)
  );

  assign store_wr = wr_int_q ? {16'd0, int_sum_q} : add_out;

  // Keep the sum that the stream reads
  reg [31:0] hold_q;
  always @(posedge clk) begin
    if (out_fresh) hold_q <= store_rd;
    else if (out_final) hold_q <= store_wr;
  end

  wire [31:0] result = out_fresh ? store_rd : hold_q;
  wire [7:0] result_exp = result[30:23];
  wire special = (result_exp == MLD_CSE_FP_EMAX);

  // Widen the sum: INT8 sums as 16-bit integers, FP sums from FP32
  always @(*) begin
    out_wide = {MLD_WOP_W{1'b0}};
    if (out_int) begin
      out_wide[MLD_WOP_SIG_LSB+:MLD_WOP_SIG_W] = {{8{result[15]}}, result[15:0]};
    end else begin
      out_wide[MLD_WOP_NAN] = special && (result[22:0] != 23'd0);
      out_wide[MLD_WOP_INF] = special && (result[22:0] == 23'd0);
      out_wide[MLD_WOP_SIGN] = result[31];
      out_wide[MLD_WOP_EXP_LSB+:MLD_EXP_W] = ((result_exp == 8'd0) ? 9'd1 : {1'b0, result_exp})
                                             + MLD_CSE_WIDE_EXP_OFS[8:0];
      out_wide[MLD_WOP_SIG_LSB+:MLD_WOP_SIG_W] = special ? 24'd0 : {result_exp != 8'd0, result[22:0]};
    end
  end

endmodule
