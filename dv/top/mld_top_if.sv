// Testbench control and monitor signals
interface mld_top_if (
    input logic clk
);
  logic       rst_n;
  logic       irq;
  logic       alarm_fatal;
  logic       alarm_fatal_n;
  logic       alarm_nonfatal;
  logic       alarm_nonfatal_n;
  logic [7:0] alarm_cause;

  longint     cycles = 0;
  longint     budget = 2_000_000;
  int         edges_since_release = 0;
  int         guard_violations = 0;
  int         alarm_pair_errors = 0;
  bit         fatal_seen = 0;
  bit         nonfatal_seen = 0;

  // Array result fault: mode 0 off, 1 stuck for as long as it is set, 2 flip on the next valid rows
  int         fault_mode = 0;
  int         fault_col = 0;
  int         fault_bit = 0;
  bit         fault_value = 0;
  int         fault_rows_left = 0;
endinterface
