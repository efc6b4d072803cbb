// Fall-through FIFO in a RAM

module mld_fifo_ram (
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
  parameter DEPTH = 8;

  // Two output flops cover the read latency, the RAM holds the rest
  localparam OUT_DEPTH = 2;
  localparam RAM_DEPTH = DEPTH - OUT_DEPTH;
  localparam RAM_AW = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1;
  localparam RAM_CNT_W = $clog2(RAM_DEPTH + 1);
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = RAM_DEPTH - 1;
  localparam integer DEPTH_INT = DEPTH;
  localparam [RAM_AW-1:0] LAST_SLOT = LAST_INDEX[RAM_AW-1:0];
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

  generate
    if (DEPTH <= OUT_DEPTH) begin : g_depth_check
      $error("mld_fifo_ram: DEPTH must be above %0d", OUT_DEPTH);
    end
  endgenerate

  reg [CNT_W-1:0] count_q;
  reg [RAM_AW-1:0] wr_ptr_q;
  reg [RAM_AW-1:0] rd_ptr_q;
  reg [RAM_CNT_W-1:0] ram_count_q;
  reg read_pending_q;
  reg [1:0] out_count_q;
  reg [WIDTH-1:0] head_q;
  reg [WIDTH-1:0] next_q;
  wire [WIDTH-1:0] ram_rd_data;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  assign in_ready = (count_q != FULL_COUNT);
  assign out_valid = (out_count_q != 2'd0);
  assign out_data = head_q;
  assign count = count_q;

  // Keep the output flops and the word in flight at two after this pop
  wire ram_empty = (ram_count_q == {RAM_CNT_W{1'b0}});
  wire [1:0] window = out_count_q + {1'b0, read_pending_q};
  wire [1:0] kept = out_count_q - {1'b0, pop};
  wire room = ((window - {1'b0, pop}) < 2'd2);
  wire bypass = push && ram_empty && room;
  wire ram_write = push && !bypass;
  wire ram_read = !ram_empty && room;

  // Advance occupancy and pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {CNT_W{1'b0}};
      wr_ptr_q <= {RAM_AW{1'b0}};
      rd_ptr_q <= {RAM_AW{1'b0}};
      ram_count_q <= {RAM_CNT_W{1'b0}};
      read_pending_q <= 1'b0;
      out_count_q <= 2'd0;
    end else begin
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
      if (ram_write) begin
        wr_ptr_q <= (wr_ptr_q == LAST_SLOT) ? {RAM_AW{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= (rd_ptr_q == LAST_SLOT) ? {RAM_AW{1'b0}} : rd_ptr_q + 1'b1;
      end
      if (ram_write && !ram_read) begin
        ram_count_q <= ram_count_q + 1'b1;
      end else if (ram_read && !ram_write) begin
        ram_count_q <= ram_count_q - 1'b1;
      end
      read_pending_q <= ram_read;
      out_count_q <= kept + {1'b0, read_pending_q} + {1'b0, bypass};
    end
  end

  // Shift on a pop, then append the RAM word and the bypassed word in that order
  wire [WIDTH-1:0] first_in = read_pending_q ? ram_rd_data : in_data;

  always @(posedge clk) begin
    if (kept == 2'd0) begin
      head_q <= first_in;
    end else if (pop) begin
      head_q <= next_q;
    end
    if (kept == 2'd0) begin
      next_q <= in_data;
    end else if (kept == 2'd1) begin
      next_q <= first_in;
    end
  end

  mld_ram_dp #(
      .WIDTH(WIDTH),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(wr_ptr_q),
      .wr_data(in_data),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rd_data)
  );

endmodule
