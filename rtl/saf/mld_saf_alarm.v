// Alarm aggregation

module mld_saf_alarm (
    clk,
    rst_n,
    saf_events,
    saf_fatal,
    saf_nonfatal,
    saf_cause,
    saf_cause_hi,
    alarm_fatal,
    alarm_fatal_n,
    alarm_nonfatal,
    alarm_nonfatal_n,
    alarm_cause
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include carries constants this module does not need
  `include "mld_saf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input [MLD_SAF_EV_W-1:0] saf_events;
  output saf_fatal;
  output saf_nonfatal;
  output [MLD_SAF_REG_W-1:0] saf_cause;
  output [MLD_SAF_REG_W-1:0] saf_cause_hi;
  output alarm_fatal;
  output alarm_fatal_n;
  output alarm_nonfatal;
  output alarm_nonfatal_n;
  output [MLD_SAF_CAUSE_W-1:0] alarm_cause;

  integer i;

  // Map an event index to its cause code
  function automatic [MLD_SAF_CAUSE_W-1:0] event_code;
    input integer index;
    begin
      if (index == MLD_SAF_EV_RCV) begin
        event_code = MLD_SAF_CAUSE_RCV;
      end else if (index == MLD_SAF_EV_ROWDUP) begin
        event_code = MLD_SAF_CAUSE_ROWDUP;
      end else if (index == MLD_SAF_EV_DRAIN) begin
        event_code = MLD_SAF_CAUSE_DRAIN;
      end else if (index < MLD_SAF_EV_DV_LSB) begin
        event_code = MLD_SAF_CAUSE_SH_CMD_JOB + index[7:0] - MLD_SAF_EV_SH_LSB[7:0];
      end else if (index < MLD_SAF_EV_DRAIN_LSB) begin
        event_code = MLD_SAF_CAUSE_DV_FEED_ROW + index[7:0] - MLD_SAF_EV_DV_LSB[7:0];
      end else if (index < MLD_SAF_EV_FATAL) begin
        event_code = MLD_SAF_CAUSE_DRAIN_FEED + index[7:0] - MLD_SAF_EV_DRAIN_LSB[7:0];
      end else if (index == MLD_SAF_EV_STCOUNT) begin
        event_code = MLD_SAF_CAUSE_STCOUNT;
      end else if (index == MLD_SAF_EV_STORPHAN) begin
        event_code = MLD_SAF_CAUSE_STORPHAN;
      end else begin
        event_code = MLD_SAF_CAUSE_SCRUB;
      end
    end
  endfunction

  // Pick the lowest event, fatal ones first
  reg [MLD_SAF_CAUSE_W-1:0] first_code;
  always @* begin
    first_code = MLD_SAF_CAUSE_NONE;
    for (i = MLD_SAF_EV_W - 1; i >= 0; i = i - 1) begin
      if (saf_events[i]) begin
        first_code = event_code(i);
      end
    end
  end

  wire fatal_req = |saf_events[MLD_SAF_EV_FATAL-1:0];
  wire nonfatal_req = |saf_events[MLD_SAF_EV_W-1:MLD_SAF_EV_FATAL];

  // Alarm pairs from separate flops
  (* keep *)
  reg fatal_q;
  (* keep *)
  reg fatal_n_q;
  (* keep *)
  reg nonfatal_q;
  (* keep *)
  reg nonfatal_n_q;
  reg nonfatal_pulse_q;
  reg [MLD_SAF_CAUSE_W-1:0] cause_q;
  reg [MLD_SAF_MASK_W-1:0] mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_q          <= 1'b0;
      fatal_n_q        <= 1'b1;
      nonfatal_q       <= 1'b0;
      nonfatal_n_q     <= 1'b1;
      nonfatal_pulse_q <= 1'b0;
      cause_q          <= MLD_SAF_CAUSE_NONE;
      mask_q           <= {MLD_SAF_MASK_W{1'b0}};
    end else begin
      nonfatal_pulse_q <= nonfatal_req;
      if (fatal_req) begin
        fatal_q   <= 1'b1;
        fatal_n_q <= 1'b0;
      end
      if (nonfatal_req) begin
        nonfatal_q   <= 1'b1;
        nonfatal_n_q <= 1'b0;
      end

      // Keep the first cause and collect every later one
      if ((fatal_req || nonfatal_req) && (cause_q == MLD_SAF_CAUSE_NONE)) begin
        cause_q <= first_code;
      end
      mask_q <= mask_q | saf_events;
    end
  end

  assign alarm_fatal = fatal_q;
  assign alarm_fatal_n = fatal_n_q;
  assign alarm_nonfatal = nonfatal_q;
  assign alarm_nonfatal_n = nonfatal_n_q;
  assign alarm_cause = cause_q;
  assign saf_fatal = fatal_q;
  assign saf_nonfatal = nonfatal_pulse_q;
  assign saf_cause = {mask_q[MLD_SAF_MASK_LO_W-1:0], cause_q};
  assign saf_cause_hi = {
    {(MLD_SAF_REG_W - MLD_SAF_MASK_HI_W) {1'b0}}, mask_q[MLD_SAF_MASK_W-1:MLD_SAF_MASK_LO_W]
  };

endmodule
