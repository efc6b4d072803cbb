// RAM FIFO assertions

module mld_fifo_ram_chk #(
    parameter WIDTH = 8,
    parameter DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count,
    input logic [1:0] out_count,
    input logic read_pending,
    input logic [$clog2(DEPTH-1)-1:0] ram_count,
    input logic ram_write,
    input logic ram_read,
    input logic [((DEPTH-2) > 1 ? $clog2(DEPTH - 2) : 1)-1:0] wr_ptr,
    input logic [((DEPTH-2) > 1 ? $clog2(DEPTH - 2) : 1)-1:0] rd_ptr
);
  localparam int RAM_DEPTH = DEPTH - 2;

  // Every word is in the output flops, on its way out of the RAM, or in the RAM
  a_count_split :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(count) == int'(out_count) + int'(read_pending) + int'(ram_count));

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(count) <= DEPTH && int'(ram_count) <= RAM_DEPTH);

  a_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_ready == (int'(count) < DEPTH) && out_valid == (count != 0));

  // Words reach the RAM only behind two words on their way out
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n) int'(out_count) + int'(read_pending) <= 2);

  a_window_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    ram_count != 0 |-> int'(out_count) + int'(read_pending) == 2);

  // The RAM never reads the word it writes in the same cycle
  a_ram_ports :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write && ram_read |-> wr_ptr != rd_ptr);

  a_ram_read :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> ram_count != 0);

  // Hold the head until it is taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
endmodule

bind mld_fifo_ram mld_fifo_ram_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_ram_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .count(count),
    .out_count(out_count_q),
    .read_pending(read_pending_q),
    .ram_count(ram_count_q),
    .ram_write(ram_write),
    .ram_read(ram_read),
    .wr_ptr(wr_ptr_q),
    .rd_ptr(rd_ptr_q)
);
