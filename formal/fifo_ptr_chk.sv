// Pointers and count of mld_fifo

module fifo_ptr_chk #(
    parameter DEPTH = 4,
    parameter PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter CNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [PTR_W-1:0] wr_ptr,
    input logic [PTR_W-1:0] rd_ptr,
    input logic [CNT_W-1:0] count
);

  // Keep the write pointer count entries ahead of the read pointer
  wire [CNT_W:0] ahead = ({1'b0, count} + (CNT_W + 1)'(rd_ptr)) % (CNT_W + 1)'(DEPTH);

`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n) count <= CNT_W'(DEPTH) && wr_ptr == PTR_W'(ahead))
  else $error("FIFO pointers disagree with its count");
`endif

  always_comb begin
    if (rst_n) assert (count <= CNT_W'(DEPTH) && wr_ptr == PTR_W'(ahead));
  end

endmodule
