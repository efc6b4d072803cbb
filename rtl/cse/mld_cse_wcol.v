// Per-tile weight sums of one column

module mld_cse_wcol (
    clk,
    rst_n,
    wc_valid,
    wc_int_mode,
    wc_first,
    wc_index,
    wc_skip,
    wc_value,
    wc_int,
    wc_int_abs,
    wc_finish,
    wc_done,
    wc_fp_sum,
    wc_fp_abs,
    wc_int_sum,
    wc_int_abs_sum
);
  input clk;
  input rst_n;
  input wc_valid;
  input wc_int_mode;
  input wc_first;
  input [1:0] wc_index;
  input wc_skip;
  input [31:0] wc_value;
  input [31:0] wc_int;
  input [31:0] wc_int_abs;
  input wc_finish;
  output wc_done;
  output [31:0] wc_fp_sum;
  output [31:0] wc_fp_abs;
  output reg [31:0] wc_int_sum;
  output reg [31:0] wc_int_abs_sum;

  // Both accumulators share one schedule, so one done flag serves; the rest feed the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire sum_busy;
  wire abs_busy;
  wire abs_done;
  /* verilator lint_on UNUSEDSIGNAL */

  mld_cse_acc4 #(
      .ROUND_UP(0)
  ) u_sum (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(wc_valid && !wc_int_mode),
      .in_first(wc_first),
      .in_index(wc_index),
      .in_skip(wc_skip),
      .in_data(wc_value),
      .finish(wc_finish),
      .busy(sum_busy),
      .out_valid(wc_done),
      .out_sum(wc_fp_sum)
  );
  mld_cse_acc4 #(
      .ROUND_UP(1)
  ) u_abs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(wc_valid && !wc_int_mode),
      .in_first(wc_first),
      .in_index(wc_index),
      .in_skip(wc_skip),
      .in_data({1'b0, wc_value[30:0]}),
      .finish(wc_finish),
      .busy(abs_busy),
      .out_valid(abs_done),
      .out_sum(wc_fp_abs)
  );

  // Add integer weights exactly
  always @(posedge clk) begin
    if (wc_valid) begin
      wc_int_sum <= (wc_first ? 32'd0 : wc_int_sum) + wc_int;
      wc_int_abs_sum <= (wc_first ? 32'd0 : wc_int_abs_sum) + wc_int_abs;
    end
  end

endmodule
