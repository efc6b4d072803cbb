// Reset at the first step of every trace

module formal_reset (
    input logic clk,
    input logic rst_n
);

  logic initial_step = 1'b1;

  always_ff @(posedge clk) initial_step <= 1'b0;

  always_comb begin
    if (initial_step) assume (!rst_n);
  end

endmodule
