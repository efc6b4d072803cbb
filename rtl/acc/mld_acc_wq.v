// Accumulator write queue

module mld_acc_wq (
    clk,
    rst_n,
    wq_push,
    wq_push_data,
    wq_pop,
    wq_head,
    wq_entries,
    wq_valid,
    wq_full
);
  parameter WIDTH = 8;
  parameter DEPTH = 2;

  input clk;
  input rst_n;
  input wq_push;
  input [WIDTH-1:0] wq_push_data;
  input wq_pop;
  output [WIDTH-1:0] wq_head;
  output [DEPTH*WIDTH-1:0] wq_entries;
  output [DEPTH-1:0] wq_valid;
  output wq_full;

  localparam CNT_W = $clog2(DEPTH + 1);
  localparam integer DEPTH_INT = DEPTH;
  localparam [CNT_W-1:0] FULL_COUNT = DEPTH_INT[CNT_W-1:0];

  reg [WIDTH-1:0] entry_q[0:DEPTH-1];
  reg [CNT_W-1:0] count_q;

  wire [CNT_W-1:0] count_popped = count_q - {{(CNT_W - 1) {1'b0}}, wq_pop};

  // Track occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {CNT_W{1'b0}};
    end else begin
      count_q <= count_popped + {{(CNT_W - 1) {1'b0}}, wq_push && (count_popped != FULL_COUNT)};
    end
  end

  // Shift toward the head on a pop and append a push behind the last entry
  always @(posedge clk) begin : queue_shift
    integer index;
    for (index = 0; index < DEPTH; index = index + 1) begin
      if (wq_pop && (index + 1 < {{(32 - CNT_W) {1'b0}}, count_q})) begin
        entry_q[index] <= entry_q[index+1];
      end
      if (wq_push && (index == {{(32 - CNT_W) {1'b0}}, count_popped})) begin
        entry_q[index] <= wq_push_data;
      end
    end
  end

  assign wq_head = entry_q[0];
  assign wq_full = (count_q == FULL_COUNT);

  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_flat
      assign wq_entries[slot*WIDTH+:WIDTH] = entry_q[slot];
      assign wq_valid[slot] = (count_q > slot);
    end
  endgenerate

endmodule
