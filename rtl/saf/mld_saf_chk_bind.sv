// Safety monitor checkers

module mld_saf_chk (
    input logic clk,
    input logic rst_n,
    input logic alarm_fatal,
    input logic alarm_fatal_n,
    input logic alarm_nonfatal,
    input logic alarm_nonfatal_n,
    input logic [7:0] alarm_cause,
    input logic [31:0] saf_cause,
    input logic [31:0] saf_cause_hi,
    input logic [53:0] saf_events,
    input logic drain_busy,
    input logic [12:0] drain_count,
    input logic cmd_abort_valid,
    input logic cmd_st_exp_valid,
    input logic st_tail_busy,
    input logic [7:0] st_valid,
    input logic [7:0] st_open,
    input logic [7:0] st_stopped,
    input logic [3:0] bu_count,
    input logic [15:0] st_left[8]
);

  // Yosys reads only the one-expression twins below
`ifndef FORMAL
  // Alarm pairs stay complementary
  assert property (@(posedge clk) disable iff (!rst_n) alarm_fatal != alarm_fatal_n)
  else $error("fatal alarm pair not complementary");

  assert property (@(posedge clk) disable iff (!rst_n) alarm_nonfatal != alarm_nonfatal_n)
  else $error("non-fatal alarm pair not complementary");

  // Alarms and the first cause hold until reset
  assert property (@(posedge clk) disable iff (!rst_n) alarm_fatal |=> alarm_fatal)
  else $error("fatal alarm dropped");

  assert property (@(posedge clk) disable iff (!rst_n) alarm_nonfatal |=> alarm_nonfatal)
  else $error("non-fatal alarm dropped");

  assert property (@(posedge clk) disable iff (!rst_n) alarm_cause != 8'h00 |=> $stable(
      alarm_cause
  ))
  else $error("alarm cause overwritten");

  // The register shows the first cause and a mask that only grows
  assert property (@(posedge clk) disable iff (!rst_n) saf_cause[7:0] == alarm_cause)
  else $error("cause register differs from alarm_cause");

  wire [55:0] mask_all = {saf_cause_hi, saf_cause[31:8]};

  assert property (@(posedge clk) disable iff (!rst_n) ##1 (($past(
      mask_all
  ) & ~mask_all) == 56'd0))
  else $error("sticky cause mask lost a bit");

  assert property (@(posedge clk) disable iff (!rst_n) saf_cause_hi[31:30] == 2'd0)
  else $error("unused cause register bit set");

  // Every event raises its alarm on the next cycle
  assert property (@(posedge clk) disable iff (!rst_n) |saf_events[50:0] |=> alarm_fatal)
  else $error("fatal event without fatal alarm");

  assert property (@(posedge clk) disable iff (!rst_n) |saf_events[53:51] |=> alarm_nonfatal)
  else $error("non-fatal event without non-fatal alarm");

  // The drain counter stays within its bound and restarts on every abort
  assert property (@(posedge clk) disable iff (!rst_n) drain_busy |-> drain_count <= 13'd4095)
  else $error("abort drain counter past its bound");

  assert property (@(posedge clk) disable iff (!rst_n) cmd_abort_valid |=> drain_busy && drain_count == 13'd0)
  else $error("abort did not start the drain counter");

  // Store expectations never exceed the queue
  // The forced-fault tests switch this rule off while they hold an announcement valid on purpose.
  bit tail_free_on = 1'b1;
  assert property (@(posedge clk) disable iff (!rst_n || !tail_free_on) cmd_st_exp_valid |-> !st_tail_busy)
  else $error("store expectation queue overflow");

  // Only a live entry takes bursts, and never once its tag has stopped
  assert property (@(posedge clk) disable iff (!rst_n) (st_open & ~st_valid) == 8'd0)
  else $error("store entry takes bursts without being valid");

  assert property (@(posedge clk) disable iff (!rst_n) ##1 (($past(
      st_open & st_stopped
  ) & st_open) == 8'd0))
  else $error("store entry of a stopped tag still takes bursts");

  // The burst queue stays within its depth
  assert property (@(posedge clk) disable iff (!rst_n) bu_count <= 4'd8)
  else $error("write burst queue past its depth");

  // An entry that takes bursts still lacks announced beats
  for (genvar entry = 0; entry < 8; entry++) begin : g_stq_entry
    assert property (@(posedge clk) disable iff (!rst_n) st_open[entry] |-> st_left[entry] != 16'd0)
    else $error("store entry %0d takes bursts with no beats left", entry);
  end
`endif

  // Formal twins of the alarm properties
  logic fatal_seen_q;
  logic nonfatal_seen_q;
  logic [7:0] cause_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_seen_q <= 1'b0;
      nonfatal_seen_q <= 1'b0;
      cause_seen_q <= 8'h00;
    end else begin
      fatal_seen_q <= alarm_fatal;
      nonfatal_seen_q <= alarm_nonfatal;
      cause_seen_q <= alarm_cause;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (alarm_fatal != alarm_fatal_n)
      else $error("fatal alarm pair not complementary");
      assert (alarm_nonfatal != alarm_nonfatal_n)
      else $error("non-fatal alarm pair not complementary");
      assert (!fatal_seen_q || alarm_fatal)
      else $error("fatal alarm dropped");
      assert (!nonfatal_seen_q || alarm_nonfatal)
      else $error("non-fatal alarm dropped");
      assert (cause_seen_q == 8'h00 || alarm_cause == cause_seen_q)
      else $error("alarm cause overwritten");
    end
  end

endmodule

bind mld_saf mld_saf_chk u_saf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .alarm_fatal(alarm_fatal),
    .alarm_fatal_n(alarm_fatal_n),
    .alarm_nonfatal(alarm_nonfatal),
    .alarm_nonfatal_n(alarm_nonfatal_n),
    .alarm_cause(alarm_cause),
    .saf_cause(saf_cause),
    .saf_cause_hi(saf_cause_hi),
    .saf_events(saf_events),
    .drain_busy(drain_busy_q),
    .drain_count(drain_count_q),
    .cmd_abort_valid(cmd_abort_valid),
    .cmd_st_exp_valid(cmd_st_exp_valid),
    .st_tail_busy(u_stq.st_valid_q[u_stq.st_tail_q]),
    .st_valid(u_stq.st_valid_q),
    .st_open(u_stq.st_open_q),
    .st_stopped(u_stq.st_stopped),
    .bu_count(u_stq.bu_count_q),
    .st_left(u_stq.st_left_q)
);
