// Top-level testbench classes
package mld_top_tb_pkg;
  import mld_tb_pkg::*;

  localparam longint MEM_BYTES = 64'h80_0000;
  localparam longint RING_BASE = 64'h1000;
  localparam longint STATUS_BASE = 64'h1_0000;
  localparam longint HEAP_BASE = 64'h4_0000;

  typedef class mld_top_conv;
  typedef class mld_top_review;
  typedef class mld_top_corner;
  typedef class mld_top_rcv;

  // Count the bins in the testbench instead of in covergroups. Verilator 5.052 keeps a covergroup's
  // counters registered after its object is freed, and every top-level test builds and drops the
  // directed-case classes derived from the random class, so coverage.dat read freed memory.
  `include "mld_top_cover.svh"
  `include "mld_top_env.svh"
  `include "mld_top_saf.svh"
  `include "mld_top_tests.svh"
  `include "mld_top_conv.svh"
  `include "mld_top_review.svh"
  `include "mld_top_corner.svh"
  `include "mld_top_count.svh"
  `include "mld_top_rcv.svh"

endpackage
