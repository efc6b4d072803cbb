// Reset synchronizer

module mld_rst_sync (
    clk,
    rst_n_in,
    rst_n_out
);
  input clk;
  input rst_n_in;
  output rst_n_out;

  // The second stage is the units' asynchronous reset, fed from the first stage on purpose
  /* verilator lint_off SYNCASYNCNET */
  reg [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  // Assert asynchronously, release on the second clock edge
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_n_out = sync_q[1];

endmodule
