// Post-processor result queue

module mld_vpu_result (
    clk,
    rst_n,
    rq_row_go,
    rq_win_claim,
    rq_room,
    rq_in_valid,
    rq_in_ready,
    rq_in_row,
    rq_in_slot,
    rq_in_data,
    rq_out_valid,
    rq_out_pop,
    rq_out_data,
    vpu_row_valid,
    vpu_row_slot
);
  parameter DCOLS = 32;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_vpu_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DATA_W = DCOLS * 32;
  localparam DEPTH = MLD_VPU_WFIFO_DEPTH;
  localparam RES_W = DATA_W + MLD_SLOT_W + 9;
  localparam CNT_W = $clog2(DEPTH + 1);

  input clk;
  input rst_n;
  input rq_row_go;
  input rq_win_claim;
  output rq_room;
  input rq_in_valid;
  output rq_in_ready;
  input [8:0] rq_in_row;
  input [MLD_SLOT_W-1:0] rq_in_slot;
  input [DATA_W-1:0] rq_in_data;
  output rq_out_valid;
  input rq_out_pop;
  output [RES_W-1:0] rq_out_data;
  output vpu_row_valid;
  output [MLD_SLOT_W-1:0] vpu_row_slot;

  // Count the rows in the lanes, so the queue has room for each of them
  reg [CNT_W:0] inflight_q;
  wire [CNT_W-1:0] count;
  wire [CNT_W:0] used = inflight_q + {1'b0, count};
  wire claim = rq_row_go || rq_win_claim;
  assign rq_room = used < DEPTH[CNT_W:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= {(CNT_W + 1) {1'b0}};
    end else if (claim && !rq_in_valid) begin
      inflight_q <= inflight_q + 1'b1;
    end else if (rq_in_valid && !claim) begin
      inflight_q <= inflight_q - 1'b1;
    end
  end

  // Queue finished rows for the writer, the head pair in flops and the rest in a RAM
  mld_fifo_ram #(
      .WIDTH(RES_W),
      .DEPTH(DEPTH)
  ) u_res (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rq_in_valid),
      .in_ready(rq_in_ready),
      .in_data({rq_in_row, rq_in_slot, rq_in_data}),
      .out_valid(rq_out_valid),
      .out_ready(rq_out_pop),
      .out_data(rq_out_data),
      .count(count)
  );

  // Pulse once per row leaving the lanes
  reg row_pulse_q;
  reg [MLD_SLOT_W-1:0] row_slot_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_pulse_q <= 1'b0;
      row_slot_q  <= {MLD_SLOT_W{1'b0}};
    end else begin
      row_pulse_q <= rq_in_valid;
      row_slot_q  <= rq_in_slot;
    end
  end

  assign vpu_row_valid = row_pulse_q;
  assign vpu_row_slot  = row_slot_q;

endmodule
