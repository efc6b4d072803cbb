// Abort drain of the datapath and planner

module mld_saf_drain (
    clk,
    rst_n,
    cmd_job_state,
    cmd_abort_tag,
    feed_done,
    vpu_active,
    rcv_slot_busy,
    rcv_slot_tag,
    drain_late
);
  parameter ROWS = 32;
  parameter SPM_KIB = 512;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_cmd_defs.vh"
  `include "mld_saf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Size the bounds from the largest legal job
  // The K limit repeats the rule of the descriptor validator. The hold of mld_cmd_job at that K
  // and a 256-row tile covers the drain of every tile in flight.
  localparam HALF_BYTES = SPM_KIB * 512;
  localparam NMAX = SPM_KIB * 8;
  localparam KMAX = ((HALF_BYTES - (NMAX / 32) * 384 - 2 * (2 * MLD_MT_MIN * 32 * 4)) / 80) / 32 * 32;
  localparam HOLD_MAX = (KMAX / ROWS + 5) * 2048 + 4096;
  localparam PLAN_MAX = HOLD_MAX + 4096;
  localparam UNIT_MAX = 2 * HOLD_MAX + 8192;
  localparam [MLD_SAF_UDRAIN_W-1:0] PLAN_BOUND = PLAN_MAX[MLD_SAF_UDRAIN_W-1:0];
  localparam [MLD_SAF_UDRAIN_W-1:0] UNIT_BOUND = UNIT_MAX[MLD_SAF_UDRAIN_W-1:0];

  input clk;
  input rst_n;
  /* verilator lint_off UNUSEDSIGNAL */
  // The status wait flag of the job state is not needed here
  input [7:0] cmd_job_state;
  /* verilator lint_on UNUSEDSIGNAL */
  input cmd_abort_tag;
  input [MLD_SLOTS-1:0] feed_done;
  input [MLD_SLOTS-1:0] vpu_active;
  input [MLD_SLOTS-1:0] rcv_slot_busy;
  input [MLD_SLOTS-1:0] rcv_slot_tag;
  output [MLD_SAF_DRAINS-1:0] drain_late;

  integer t0;
  integer t1;
  integer t2;

  // Place every held tile at the first unit that has not finished it
  wire abort_busy = cmd_job_state[7];
  wire [MLD_JS_W-1:0] job_st[0:1];
  assign job_st[0] = cmd_job_state[0+:MLD_JS_W];
  assign job_st[1] = cmd_job_state[MLD_JS_W+:MLD_JS_W];

  wire [MLD_SLOTS-1:0] in_feed = rcv_slot_busy & ~feed_done;
  wire [MLD_SLOTS-1:0] in_vpu = rcv_slot_busy & feed_done & vpu_active;
  wire [MLD_SLOTS-1:0] in_rcv = rcv_slot_busy & feed_done & ~vpu_active;

  reg [1:0] aborting;
  reg [1:0] plan_work;
  reg [1:0] feed_work;
  reg [1:0] vpu_work;
  reg [1:0] rcv_work;
  always @* begin
    for (t0 = 0; t0 < 2; t0 = t0 + 1) begin
      aborting[t0]  = (job_st[t0] == MLD_JS_ABORT) || (job_st[t0] == MLD_JS_DRAIN);
      plan_work[t0] = (job_st[t0] == MLD_JS_ABORT) && !(abort_busy && (cmd_abort_tag == t0[0]));
      feed_work[t0] = |(in_feed & (t0[0] ? rcv_slot_tag : ~rcv_slot_tag));
      vpu_work[t0]  = |(in_vpu & (t0[0] ? rcv_slot_tag : ~rcv_slot_tag));
      rcv_work[t0]  = |(in_rcv & (t0[0] ? rcv_slot_tag : ~rcv_slot_tag));
    end
  end

  wire [1:0] unit_work = feed_work | vpu_work | rcv_work;

  // Count the cycles since the job of each tag entered its abort
  // The count runs from the abort alone, so work of the other job cannot extend it. A new job of
  // the tag ends the count, because its tiles carry the same tag.
  reg [1:0] draining_q;
  reg [MLD_SAF_UDRAIN_W-1:0] count_q[0:1];
  reg [MLD_SAF_DRAINS-1:0] late_q;
  reg [MLD_SAF_DRAINS-1:0] late_d;
  always @* begin
    late_d = {MLD_SAF_DRAINS{1'b0}};
    for (t1 = 0; t1 < 2; t1 = t1 + 1) begin
      // A planner that still waits for a slot is held back by the unit of the oldest tile
      if (draining_q[t1] && (count_q[t1] == PLAN_BOUND) && plan_work[t1]) begin
        if (|in_vpu) begin
          late_d[MLD_SAF_DR_VPU] = 1'b1;
        end else if (|in_rcv) begin
          late_d[MLD_SAF_DR_RCV] = 1'b1;
        end else if (|in_feed) begin
          late_d[MLD_SAF_DR_FEED] = 1'b1;
        end else begin
          late_d[MLD_SAF_DR_PLAN] = 1'b1;
        end
      end

      // A tile of the tag that is still held at the unit bound is reported with its unit
      if (draining_q[t1] && (count_q[t1] == UNIT_BOUND)) begin
        if (vpu_work[t1]) begin
          late_d[MLD_SAF_DR_VPU] = 1'b1;
        end else if (rcv_work[t1]) begin
          late_d[MLD_SAF_DR_RCV] = 1'b1;
        end else if (feed_work[t1]) begin
          late_d[MLD_SAF_DR_FEED] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining_q <= 2'b00;
      count_q[0] <= {MLD_SAF_UDRAIN_W{1'b0}};
      count_q[1] <= {MLD_SAF_UDRAIN_W{1'b0}};
      late_q <= {MLD_SAF_DRAINS{1'b0}};
    end else begin
      late_q <= late_d;
      for (t2 = 0; t2 < 2; t2 = t2 + 1) begin
        draining_q[t2] <= (draining_q[t2] || (job_st[t2] == MLD_JS_ABORT)) &&
            (aborting[t2] || unit_work[t2]) && (job_st[t2] != MLD_JS_LOAD);
        if (!draining_q[t2]) begin
          count_q[t2] <= {MLD_SAF_UDRAIN_W{1'b0}};
        end else if (count_q[t2] != UNIT_BOUND) begin
          count_q[t2] <= count_q[t2] + 1'b1;
        end
      end
    end
  end

  assign drain_late = late_q;

endmodule
