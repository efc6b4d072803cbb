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

  // Start the fault above when tile fault_from_tile reaches the array outputs, in mode
  // fault_from_mode, for a tile of job tag fault_from_tag or of any tag when it is negative
  int         fault_from_tile = -1;
  int         fault_from_mode = 1;
  int         fault_from_tag = -1;

  // Hold stuck_from_bit of stuck_from_col at one on every row of a tile of job tag stuck_from_tag
  int         stuck_from_tag = -1;
  int         stuck_from_col = 0;
  int         stuck_from_bit = 5;
  int         stuck_hits = 0;

  // Scratchpad word fault: flip spm_flip_bits bits of the lane word at spm_flip_addr, once
  longint     spm_flip_addr = -1;
  int         spm_flip_bits = 0;
  int         spm_flips = 0;
  longint     spm_flip_last = -1;

  // Arm a flip of the first lane word that the DMA writes into scratchpad half flip_write_half (with
  // flip_ahead set, the first one three to that many words in front of the scrubber), or of the word
  // scrub_ahead words in front of the scrubber while the job of tag flip_scrub_half runs
  int         flip_write_half = -1;
  int         flip_ahead = 0;
  int         spm_job_errs = 0;
  int         flip_scrub_half = -1;
  int         scrub_ahead = 8;
  longint     flip_write_addr = -1;
  longint     scrub_word = 0;

  // Flip one bit of an accumulator word after write acc_flip_skip of a row of job tag acc_flip_tag
  int         acc_flip_tag = -1;
  int         acc_flip_skip = 0;
  int         acc_flips = 0;
  int         res_slot = 0;

  // Print every issue and counter pulse with its job tag
  bit         show_counts = 0;

  // Print the map, weight sums and finished rows of every run issued from cycle fin_show_from up to
  // fin_show_to
  longint     fin_show_from = -1;
  longint     fin_show_to = -1;
  bit         fin_shown[4] = '{default: 1'b0};

  // Further stuck bits by physical column, bits 0 to 2 for result bits 5, 20 and 30
  logic [2:0] stuck_on[64] = '{default: 3'b000};
  logic [2:0] stuck_value[64] = '{default: 3'b000};

  // Forced inter-unit signals: poison client (1 A, 2 B, 3 post-processor read, 4 DMA read)
  int         poison_client = 0;
  int         poison_skip = 0;
  int         poison_hits = 0;
  int         lane_bad_left = 0;
  int         lane_bad_hits = 0;
  int         w_drop_skip = -1;
  int         w_drops = 0;

  // Tile monitor by tile ID and attempt
  localparam int TileMax = 2048;
  int         slot_tile[4] = '{default: -1};
  int         slot_att[4] = '{default: 0};
  int         slot_tag[4] = '{default: 0};
  bit         slot_started[4] = '{default: 1'b0};
  longint     first_row[TileMax][3];
  longint     verdict_at[TileMax][3];
  int         verdict_class[TileMax][3];
  int         tiles_seen = 0;
  int         reruns_seen = 0;

  // Recovery paths taken since time 0, in the bin order of mld_top_cover
  int         path_seen[10] = '{default: 0};

  // First alarm cause after each reset, counted by value
  int         alarm_cause_seen[256] = '{default: 0};

  function automatic void tiles_clear();
    for (int i = 0; i < TileMax; i++) begin
      for (int a = 0; a < 3; a++) begin
        first_row[i][a] = -1;
        verdict_at[i][a] = -1;
        verdict_class[i][a] = -1;
      end
    end
    tiles_seen = 0;
    reruns_seen = 0;
  endfunction

  // Cycles from the first row of a run to its verdict, -1 when either is missing
  function automatic longint tile_time(int id, int attempt);
    if (first_row[id][attempt] < 0 || verdict_at[id][attempt] < 0) return -1;
    return verdict_at[id][attempt] - first_row[id][attempt];
  endfunction

  function automatic int last_attempt(int id);
    for (int a = 2; a >= 0; a--) if (verdict_at[id][a] >= 0) return a;
    return -1;
  endfunction

  // Read hold in the memory model, for bursts that overlap [rd_hold_lo, rd_hold_hi)
  bit         rd_hold_on = 0;
  longint     rd_hold_lo = 0;
  longint     rd_hold_hi = 0;
  int         rd_held = 0;

  // Write requests and aborts seen from aw_watch_from on
  longint     aw_watch_lo = 0;
  longint     aw_watch_hi = 0;
  longint     aw_watch_from = -1;
  longint     aw_watch_cycles[$];
  longint     load_first = -1;
  longint     abort_first = -1;

  // Stuck weight bit of one PE, and a double-bit defect in one accumulator lane as read
  bit         pe_weight_stuck = 0;
  bit         acc_lane_dbe = 0;

  // Array rows and double-bit error lanes at the accumulator output
  longint     array_rows = 0;
  longint     acc_dbe_rows = 0;
endinterface
