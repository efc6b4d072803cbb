// Fall-through FIFO

module mld_fifo (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data,
    count
);
  parameter WIDTH = 8;
  parameter DEPTH = 4;

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam integer DEPTH_INT = DEPTH;
  localparam [PTR_W-1:0] LAST_SLOT = LAST_INDEX[PTR_W-1:0];
  localparam [CNT_W-1:0] FULL_COUNT = DEPTH_INT[CNT_W-1:0];

  input clk;
  input rst_n;
  input in_valid;
  output in_ready;
  input [WIDTH-1:0] in_data;
  output out_valid;
  input out_ready;
  output [WIDTH-1:0] out_data;
  output [CNT_W-1:0] count;

  reg [WIDTH-1:0] store_q[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [CNT_W-1:0] count_q;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  assign in_ready = (count_q != FULL_COUNT);
  assign out_valid = (count_q != {CNT_W{1'b0}});
  assign out_data = store_q[rd_ptr_q];
  assign count = count_q;

  // Advance pointers and occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {CNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LAST_SLOT) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LAST_SLOT) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Store data
  always @(posedge clk) begin
    if (push) begin
      store_q[wr_ptr_q] <= in_data;
    end
  end

endmodule
