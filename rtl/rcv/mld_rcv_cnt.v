// Recovery counter events

module mld_rcv_cnt (
    clk,
    rst_n,
    cnt_retry_event,
    cnt_transient_event,
    cnt_event_tag,
    cnt_commit_cols,
    cnt_fmap,
    cnt_retry,
    cnt_retry_tag,
    cnt_transient,
    cnt_transient_tag,
    cnt_repair,
    cnt_repair_tag
);
  parameter DCOLS = 32;

  localparam PCOLS = DCOLS + 3;

  input clk;
  input rst_n;
  input cnt_retry_event;
  input cnt_transient_event;
  input cnt_event_tag;
  input [PCOLS-1:0] cnt_commit_cols;
  input [PCOLS-1:0] cnt_fmap;
  output cnt_retry;
  output cnt_retry_tag;
  output cnt_transient;
  output cnt_transient_tag;
  output cnt_repair;
  output cnt_repair_tag;

  reg [PCOLS-1:0] commit_q;
  reg commit_tag_q;
  reg [PCOLS-1:0] repair_pend_q[0:1];
  reg cnt_retry_q;
  reg cnt_retry_tag_q;
  reg cnt_transient_q;
  reg cnt_transient_tag_q;
  reg cnt_repair_q;
  reg cnt_repair_tag_q;

  // Pulse each counter event with the job tag of its tile
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_retry_q         <= 1'b0;
      cnt_retry_tag_q     <= 1'b0;
      cnt_transient_q     <= 1'b0;
      cnt_transient_tag_q <= 1'b0;
    end else begin
      cnt_retry_q         <= cnt_retry_event;
      cnt_retry_tag_q     <= cnt_event_tag;
      cnt_transient_q     <= cnt_transient_event;
      cnt_transient_tag_q <= cnt_event_tag;
    end
  end

  // Pulse once per committed column, tag 0 first and lowest column first
  // The commit is registered first, so the exclusion logic does not reach the pending sets.
  wire repair_any0 = (repair_pend_q[0] != {PCOLS{1'b0}});
  wire repair_any1 = (repair_pend_q[1] != {PCOLS{1'b0}});
  wire [PCOLS-1:0] repair_left0 = repair_pend_q[0] & (repair_pend_q[0] - 1'b1);
  wire [PCOLS-1:0] repair_left1 = repair_pend_q[1] & (repair_pend_q[1] - 1'b1);
  wire [PCOLS-1:0] repair_add0 = commit_tag_q ? {PCOLS{1'b0}} : commit_q;
  wire [PCOLS-1:0] repair_add1 = commit_tag_q ? commit_q : {PCOLS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q         <= {PCOLS{1'b0}};
      commit_tag_q     <= 1'b0;
      repair_pend_q[0] <= {PCOLS{1'b0}};
      repair_pend_q[1] <= {PCOLS{1'b0}};
      cnt_repair_q     <= 1'b0;
      cnt_repair_tag_q <= 1'b0;
    end else begin
      commit_q <= cnt_commit_cols & ~cnt_fmap;
      commit_tag_q <= cnt_event_tag;
      repair_pend_q[0] <= (repair_any0 ? repair_left0 : repair_pend_q[0]) | repair_add0;
      repair_pend_q[1] <= ((repair_any1 && !repair_any0) ? repair_left1 : repair_pend_q[1]) |
          repair_add1;
      cnt_repair_q <= repair_any0 || repair_any1;
      cnt_repair_tag_q <= !repair_any0;
    end
  end

  assign cnt_retry = cnt_retry_q;
  assign cnt_retry_tag = cnt_retry_tag_q;
  assign cnt_transient = cnt_transient_q;
  assign cnt_transient_tag = cnt_transient_tag_q;
  assign cnt_repair = cnt_repair_q;
  assign cnt_repair_tag = cnt_repair_tag_q;

endmodule
