// Window sums of one lane

module mld_cse_win_lane (
    clk,
    rst_n,
    in_load,
    in_operand,
    in_int,
    next_valid,
    next_data,
    next_index_a,
    next_index_b,
    next_zero_a,
    next_zero_b,
    rd_tap,
    rd_abs,
    rd_int,
    rd_wide
);
  `include "mld_defs.vh"
  `include "mld_cse_defs.vh"
  `include "mld_cse_win_defs.vh"

  localparam IX = MLD_CSE_WIN_IX_W;

  input clk;
  input rst_n;
  input in_load;
  input [MLD_OP_W-1:0] in_operand;
  input in_int;
  input next_valid;
  input next_data;
  input [IX-1:0] next_index_a;
  input [IX-1:0] next_index_b;
  input next_zero_a;
  input next_zero_b;
  input [MLD_WTAP_W-1:0] rd_tap;
  input rd_abs;
  input rd_int;
  output reg [MLD_WOP_W-1:0] rd_wide;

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

  // Convert an INT8 operand to FP32, exact
  wire [7:0] int_byte = operand_q[MLD_OP_SIG_LSB+:8];
  wire [7:0] int_mag = int_byte[7] ? (8'd0 - int_byte) : int_byte;
  reg [2:0] lead;
  integer bit_index;
  always @(*) begin
    lead = 3'd0;
    for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
      if (int_mag[bit_index]) lead = bit_index[2:0];
    end
  end
  // The leading one is the hidden bit and drops out on packing
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] int_norm = int_mag << (3'd7 - lead);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] int_value = (int_mag == 8'd0) ? 32'd0 : {int_byte[7], 8'd127 + {5'd0, lead}, int_norm[6:0], 16'd0};

  // Register the converted term
  reg [31:0] term_q;
  reg skip_q;
  always @(posedge clk) begin
    term_q <= in_int ? int_value : fp_value;
    skip_q <= operand_q[MLD_OP_SKIP];
  end

  // Take the add selects a cycle ahead
  // Keep this copy in every lane, because synthesis would merge the copies of all lanes into one.
  (* keep = "true" *) reg add_valid_q;
  (* keep = "true" *) reg add_data_q;
  (* keep = "true" *) reg [IX-1:0] add_index_a_q;
  (* keep = "true" *) reg [IX-1:0] add_index_b_q;
  (* keep = "true" *) reg add_zero_a_q;
  (* keep = "true" *) reg add_zero_b_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid_q <= 1'b0;
      add_data_q <= 1'b0;
      add_index_a_q <= {IX{1'b0}};
      add_index_b_q <= {IX{1'b0}};
      add_zero_a_q <= 1'b0;
      add_zero_b_q <= 1'b0;
    end else begin
      add_valid_q <= next_valid;
      add_data_q <= next_data;
      add_index_a_q <= next_index_a;
      add_index_b_q <= next_index_b;
      add_zero_a_q <= next_zero_a;
      add_zero_b_q <= next_zero_b;
    end
  end

  // Partial sums: four per tap, plain and absolute
  reg [31:0] sum_q[0:MLD_CSE_WIN_ENTRIES-1];
  reg [31:0] abs_q[0:MLD_CSE_WIN_ENTRIES-1];

  // Select adder operands
  wire [31:0] sum_a = add_zero_a_q ? MLD_CSE_FP_ZERO : sum_q[add_index_a_q];
  wire [31:0] abs_a = add_zero_a_q ? MLD_CSE_FP_ZERO : abs_q[add_index_a_q];
  wire [31:0] sum_b = add_data_q ? term_q : (add_zero_b_q ? MLD_CSE_FP_ZERO : sum_q[add_index_b_q]);
  wire [31:0] abs_b = add_data_q ? {1'b0, term_q[30:0]} : (add_zero_b_q ? MLD_CSE_FP_ZERO : abs_q[add_index_b_q]);
  wire bypass = add_data_q && skip_q;

  wire sum_valid;
  wire [IX-1:0] sum_dest;
  wire [31:0] sum_value;
  // Both adders run in step, so one destination is enough
  /* verilator lint_off UNUSEDSIGNAL */
  wire abs_valid;
  wire [IX-1:0] abs_dest;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] abs_value;

  mld_cse_fadd #(
      .ROUND_UP(0),
      .TAG_W(IX)
  ) u_sum_add (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(add_valid_q),
      .in_tag(add_index_a_q),
      .in_bypass(bypass),
      .in_a(sum_a),
      .in_b(sum_b),
      .out_valid(sum_valid),
      .out_tag(sum_dest),
      .out_sum(sum_value)
  );

  mld_cse_fadd #(
      .ROUND_UP(1),
      .TAG_W(IX)
  ) u_abs_add (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(add_valid_q),
      .in_tag(add_index_a_q),
      .in_bypass(bypass),
      .in_a(abs_a),
      .in_b(abs_b),
      .out_valid(abs_valid),
      .out_tag(abs_dest),
      .out_sum(abs_value)
  );

  // Convert an exact FP32 integer sum to INT16
  // An INT8 window sum is an exact integer below 2^16, so only the low bits are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [15:0] int_of_sum;
    input [31:0] value;
    reg [ 7:0] shift;
    reg [23:0] magnitude;
    begin
      shift = MLD_CSE_WIN_INT_EXP - value[30:23];
      magnitude = (value[30:23] < MLD_CSE_WIN_ONE_EXP) ? 24'd0 : ({1'b1, value[22:0]} >> shift);
      int_of_sum = value[31] ? (16'd0 - magnitude[15:0]) : magnitude[15:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Write results back
  always @(posedge clk) begin
    if (sum_valid) begin
      sum_q[sum_dest] <= sum_value;
      abs_q[sum_dest] <= abs_value;
    end
  end

  // Keep the finished sums of every tap as INT16 as well
  // The conversion is done on the adder output so that the read port only selects.
  reg [15:0] sum_int_q[0:MLD_WTAPS_MAX-1];
  reg [15:0] abs_int_q[0:MLD_WTAPS_MAX-1];
  wire [MLD_WTAP_W-1:0] sum_tap = sum_dest[IX-1:2];

  always @(posedge clk) begin
    if (sum_valid && (sum_dest[1:0] == 2'd0)) begin
      sum_int_q[sum_tap] <= int_of_sum(sum_value);
      abs_int_q[sum_tap] <= int_of_sum(abs_value);
    end
  end

  // Read a finished sum
  wire [IX-1:0] rd_index = {rd_tap, 2'd0};
  wire [31:0] result = rd_abs ? abs_q[rd_index] : sum_q[rd_index];
  wire [15:0] int_out = rd_abs ? abs_int_q[rd_tap] : sum_int_q[rd_tap];
  wire [7:0] result_exp = result[30:23];
  wire special = (result_exp == MLD_CSE_FP_EMAX);

  always @(*) begin
    rd_wide = {MLD_WOP_W{1'b0}};
    if (rd_int) begin
      rd_wide[MLD_WOP_SIG_LSB+:MLD_WOP_SIG_W] = {{8{int_out[15]}}, int_out};
    end else begin
      rd_wide[MLD_WOP_NAN] = special && (result[22:0] != 23'd0);
      rd_wide[MLD_WOP_INF] = special && (result[22:0] == 23'd0);
      rd_wide[MLD_WOP_SIGN] = result[31];
      rd_wide[MLD_WOP_EXP_LSB+:MLD_EXP_W] = ((result_exp == 8'd0) ? 9'd1 : {1'b0, result_exp})
                                            + MLD_CSE_WIDE_EXP_OFS[8:0];
      rd_wide[MLD_WOP_SIG_LSB+:MLD_WOP_SIG_W] = special ? 24'd0 : {result_exp != 8'd0, result[22:0]};
    end
  end

endmodule
