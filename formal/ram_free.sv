// Single-port RAM with free read data

module mld_ram_sp #(
    parameter WIDTH = 39,
    parameter DEPTH = 2048
) (
    input logic clk,
    input logic ce,
    input logic we,
    input logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr,
    input logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  // Left undriven, so setundef makes every read a free value
  logic [WIDTH-1:0] free_data;

  assign rdata = free_data;

endmodule
