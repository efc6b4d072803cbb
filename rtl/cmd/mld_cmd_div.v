// Serial divider

module mld_cmd_div (
    clk,
    rst_n,
    div_start,
    div_num,
    div_den,
    div_done,
    div_quo
);

  localparam NUM_W = 16;
  localparam DEN_W = 9;
  localparam COUNT_W = 5;

  input clk;
  input rst_n;
  input div_start;
  input [NUM_W-1:0] div_num;
  input [DEN_W-1:0] div_den;
  output reg div_done;
  output reg [NUM_W-1:0] div_quo;

  reg [COUNT_W-1:0] count;
  reg [DEN_W-1:0] den;
  reg [DEN_W:0] rem;

  // One quotient bit per cycle, most significant first
  wire [DEN_W+1:0] trial = {rem, div_quo[NUM_W-1]};
  wire [DEN_W+1:0] diff = trial - {2'd0, den};
  wire take = !diff[DEN_W+1];

  wire div_busy = count != {COUNT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= {COUNT_W{1'b0}};
      den <= {DEN_W{1'b0}};
      rem <= {(DEN_W + 1) {1'b0}};
      div_quo <= {NUM_W{1'b0}};
      div_done <= 1'b0;
    end else begin
      div_done <= 1'b0;
      if (div_start) begin
        count <= NUM_W[COUNT_W-1:0];
        den <= div_den;
        rem <= {(DEN_W + 1) {1'b0}};
        div_quo <= div_num;
      end else if (div_busy) begin
        count <= count - {{(COUNT_W - 1) {1'b0}}, 1'b1};
        rem <= take ? diff[DEN_W:0] : trial[DEN_W:0];
        div_quo <= {div_quo[NUM_W-2:0], take};
        div_done <= count == {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

endmodule
