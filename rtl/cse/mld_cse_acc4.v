// Interleaved FP32 running sum

module mld_cse_acc4 (
    clk,
    rst_n,
    in_valid,
    in_first,
    in_index,
    in_skip,
    in_data,
    finish,
    busy,
    out_valid,
    out_sum
);
  parameter ROUND_UP = 0;

  `include "mld_cse_defs.vh"

  input clk;
  input rst_n;
  input in_valid;
  input in_first;
  input [1:0] in_index;
  input in_skip;
  input [31:0] in_data;
  input finish;
  output busy;
  output out_valid;
  output [31:0] out_sum;

  reg [31:0] partial_q[0:MLD_CSE_NSUM-1];
  reg [31:0] pair01_q;
  reg [31:0] pair23_q;
  reg [MLD_CSE_CMB_W-1:0] phase_q;

  // Step through the combine schedule
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= {MLD_CSE_CMB_W{1'b0}};
    end else if (finish) begin
      phase_q <= {{(MLD_CSE_CMB_W - 1) {1'b0}}, 1'b1};
    end else if (phase_q == MLD_CSE_CMB_FIN[MLD_CSE_CMB_W-1:0]) begin
      phase_q <= {MLD_CSE_CMB_W{1'b0}};
    end else if (phase_q != {MLD_CSE_CMB_W{1'b0}}) begin
      phase_q <= phase_q + 1'b1;
    end
  end

  assign busy = (phase_q != {MLD_CSE_CMB_W{1'b0}});

  // Select adder operands
  reg add_valid;
  reg [MLD_CSE_DST_W-1:0] add_dest;
  reg add_bypass;
  reg [31:0] add_a;
  reg [31:0] add_b;
  always @(*) begin
    add_valid = 1'b0;
    add_dest = {1'b0, in_index};
    add_bypass = in_skip;
    add_a = in_first ? MLD_CSE_FP_ZERO : partial_q[in_index];
    add_b = in_data;
    if (phase_q == MLD_CSE_CMB_P01[MLD_CSE_CMB_W-1:0]) begin
      add_valid = 1'b1;
      add_dest = MLD_CSE_DST_T01;
      add_bypass = 1'b0;
      add_a = partial_q[0];
      add_b = partial_q[1];
    end else if (phase_q == MLD_CSE_CMB_P23[MLD_CSE_CMB_W-1:0]) begin
      add_valid = 1'b1;
      add_dest = MLD_CSE_DST_T23;
      add_bypass = 1'b0;
      add_a = partial_q[2];
      add_b = partial_q[3];
    end else if (phase_q == MLD_CSE_CMB_FIN[MLD_CSE_CMB_W-1:0]) begin
      add_valid = 1'b1;
      add_dest = MLD_CSE_DST_FIN;
      add_bypass = 1'b0;
      add_a = pair01_q;
      add_b = pair23_q;
    end else if (in_valid) begin
      add_valid = 1'b1;
    end
  end

  wire sum_valid;
  wire [MLD_CSE_DST_W-1:0] sum_dest;
  wire [31:0] sum_value;

  mld_cse_fadd #(
      .ROUND_UP(ROUND_UP),
      .TAG_W(MLD_CSE_DST_W)
  ) u_add (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(add_valid),
      .in_tag(add_dest),
      .in_bypass(add_bypass),
      .in_a(add_a),
      .in_b(add_b),
      .out_valid(sum_valid),
      .out_tag(sum_dest),
      .out_sum(sum_value)
  );

  // Write results back
  integer index;
  always @(posedge clk) begin
    if (in_valid && in_first) begin
      for (index = 1; index < MLD_CSE_NSUM; index = index + 1) begin
        partial_q[index] <= MLD_CSE_FP_ZERO;
      end
    end
    if (sum_valid && !sum_dest[2]) begin
      partial_q[sum_dest[1:0]] <= sum_value;
    end
    if (sum_valid && (sum_dest == MLD_CSE_DST_T01)) begin
      pair01_q <= sum_value;
    end
    if (sum_valid && (sum_dest == MLD_CSE_DST_T23)) begin
      pair23_q <= sum_value;
    end
  end

  assign out_valid = sum_valid && (sum_dest == MLD_CSE_DST_FIN);
  assign out_sum   = sum_value;

endmodule
