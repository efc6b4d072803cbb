// Recovery state machine

module mld_rcv_fsm (
    clk,
    rst_n,
    fsm_start,
    fsm_narrow,
    fsm_issue,
    fsm_done,
    fsm_cancel,
    fsm_fatal,
    fsm_busy,
    fsm_hold,
    fsm_dead,
    fsm_state
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_rcv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input fsm_start;
  input fsm_narrow;
  input fsm_issue;
  input fsm_done;
  input fsm_cancel;
  input fsm_fatal;
  output fsm_busy;
  output fsm_hold;
  output fsm_dead;
  output [MLD_RCV_ST_W-1:0] fsm_state;

  reg [MLD_RCV_ST_W-1:0] state_q;
  reg [MLD_RCV_ST_W-1:0] state_d;

  assign fsm_state = state_q;
  assign fsm_busy  = (state_q != MLD_RCV_ST_IDLE);
  assign fsm_hold  = (state_q == MLD_RCV_ST_RETRY_NARROW) || (state_q == MLD_RCV_ST_WITNESS_NARROW);
  assign fsm_dead  = (state_q == MLD_RCV_ST_FATAL);

  // Next state
  always @* begin
    state_d = state_q;
    case (state_q)
      MLD_RCV_ST_IDLE: begin
        if (fsm_start) begin
          state_d = fsm_narrow ? MLD_RCV_ST_RETRY_NARROW : MLD_RCV_ST_RETRY;
        end
      end
      MLD_RCV_ST_RETRY: begin
        if (fsm_cancel) begin
          state_d = MLD_RCV_ST_IDLE;
        end else if (fsm_issue) begin
          state_d = fsm_narrow ? MLD_RCV_ST_WITNESS_NARROW : MLD_RCV_ST_WITNESS;
        end else if (fsm_narrow) begin
          state_d = MLD_RCV_ST_RETRY_NARROW;
        end
      end
      MLD_RCV_ST_RETRY_NARROW: begin
        if (fsm_cancel) begin
          state_d = MLD_RCV_ST_IDLE;
        end else if (fsm_issue) begin
          state_d = MLD_RCV_ST_WITNESS_NARROW;
        end
      end
      MLD_RCV_ST_WITNESS, MLD_RCV_ST_WITNESS_NARROW: begin
        if (fsm_done && fsm_start) begin
          state_d = fsm_narrow ? MLD_RCV_ST_RETRY_NARROW : MLD_RCV_ST_RETRY;
        end else if (fsm_done) begin
          state_d = MLD_RCV_ST_IDLE;
        end
      end
      MLD_RCV_ST_FATAL: begin
        state_d = MLD_RCV_ST_FATAL;
      end
      default: begin
        state_d = MLD_RCV_ST_FATAL;
      end
    endcase
    if (fsm_fatal) begin
      state_d = MLD_RCV_ST_FATAL;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= MLD_RCV_ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

endmodule
