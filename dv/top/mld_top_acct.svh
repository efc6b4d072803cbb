// Array cycle account
//
// Idle array cycles are counted per gap between two array rows and given a cause when the gap ends,
// from the rows on either side of it. Cycles in which mld_feed could take a tile but mld_rcv has none
// to issue are counted as no tile issued wherever they fall. In a gap that ends on the first data row
// of a pass, the cycles up to the last change of cmd_a_slices or cmd_b_slices are counted as waiting
// for slices and the rest as pass turnaround. This is an approximation, because a slice that arrives
// in the gap can belong to a later tile.
module mld_top_acct (
    input logic clk,
    input logic rst_n,
    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic [11:0] s_axil_awaddr,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic irq,
    input logic feed_row_valid,
    input logic [16:0] feed_row_tag,
    input logic rcv_iss_valid,
    input logic feed_iss_ready,
    input logic [31:0] cmd_a_slices,
    input logic [63:0] cmd_b_slices,
    input logic vpu_credit
);
  `include "mld_defs.vh"

  localparam logic [11:0] DOORBELL = 12'h034;

  typedef enum int {
    LEAD,
    DATA,
    CHECK,
    PAD,
    NO_TILE,
    SLICES,
    TURNAROUND,
    IN_PASS,
    TO_CHECK,
    OTHER,
    TAIL,
    AFTER_WRITE,
    ENTRIES
  } entry_e;

  bit enabled;
  string test_name;
  initial enabled = $value$plusargs("test=%s", test_name) && test_name == "perf_256";

  longint count[ENTRIES];
  int jobs = 0;
  bit active = 0;
  bit seen_row = 0;
  bit doorbell_addr = 0;
  bit irq_q = 0;
  longint start;
  longint now = 0;
  longint last_row;
  longint last_write;
  longint tiles;
  longint passes;
  longint credits;
  logic [2:0] prev_kind;

  // Open gap
  longint gap;
  longint gap_busy;
  longint gap_slices;
  logic [95:0] slices_q;

  wire [2:0] kind = feed_row_tag[MLD_RT_KIND_LSB+:3];
  wire [8:0] row = feed_row_tag[MLD_RT_ROW_LSB+:MLD_RT_ROW_W];
  wire is_check = kind inside {MLD_RK_DIG0, MLD_RK_DIG1, MLD_RK_DIG2, MLD_RK_MAG, MLD_RK_WCHK, MLD_RK_WABS};
  wire doorbell_aw = s_axil_awvalid && s_axil_awready && s_axil_awaddr == DOORBELL;
  wire doorbell_w = s_axil_wvalid && s_axil_wready;

  // Give the finished gap a cause
  function automatic void close_gap();
    longint rest = gap_busy - gap_slices;
    if (kind == MLD_RK_DATA && row == 9'd0) begin
      count[SLICES] += gap_slices;
      count[TURNAROUND] += rest;
    end else if (is_check && prev_kind == MLD_RK_DATA) begin
      count[TO_CHECK] += gap_busy;
    end else if (kind == MLD_RK_DATA && prev_kind == MLD_RK_DATA) begin
      count[IN_PASS] += gap_busy;
    end else begin
      count[OTHER] += gap_busy;
    end
    count[NO_TILE] += gap - gap_busy;
    gap = 0;
    gap_busy = 0;
    gap_slices = 0;
  endfunction

  function automatic void line(string label, longint cycles, longint total);
    $display("[acct]   %-44s %7d  %5.1f%%", label, cycles, 100.0 * cycles / total);
  endfunction

  // Print the account of one job
  function automatic void report(longint total);
    longint sum = 0;
    $display("[acct] job %0d, check rows %s: %0d cycles from doorbell to interrupt, %0d tiles, %0d passes, %0d credits",
             jobs, count[CHECK] != 0 ? "on" : "off", total, tiles, passes, credits);
    line("doorbell to first array row", count[LEAD], total);
    line("data rows", count[DATA], total);
    line("check rows", count[CHECK], total);
    line("padding slots", count[PAD], total);
    line("idle, no tile issued", count[NO_TILE], total);
    line("idle, before a pass, slices arriving", count[SLICES], total);
    line("idle, before a pass, weights and turnaround", count[TURNAROUND], total);
    line("idle, inside a pass between data rows", count[IN_PASS], total);
    line("idle, last data row to check rows", count[TO_CHECK], total);
    line("idle, other gaps", count[OTHER], total);
    line("last array row to last write response", count[TAIL], total);
    line("last write response to interrupt", count[AFTER_WRITE], total);
    for (int entry = 0; entry < ENTRIES; entry++) sum += count[entry];
    if (sum != total) $display("[acct] ERROR the account sums to %0d cycles, not %0d", sum, total);
  endfunction

  always @(posedge clk) begin
    now++;
    irq_q <= irq;
    if (!rst_n) begin
      active = 0;
      doorbell_addr = 0;
    end else if (enabled) begin
      // Start a job on the doorbell write
      if (doorbell_aw) doorbell_addr = 1;
      if (!active && doorbell_addr && doorbell_w) begin
        active = 1;
        doorbell_addr = 0;
        seen_row = 0;
        start = now;
        last_write = now;
        tiles = 0;
        passes = 0;
        credits = 0;
        gap = 0;
        gap_busy = 0;
        gap_slices = 0;
        slices_q = {cmd_b_slices, cmd_a_slices};
        for (int entry = 0; entry < ENTRIES; entry++) count[entry] = 0;
      end else if (active) begin
        if (rcv_iss_valid && feed_iss_ready) tiles++;
        if (vpu_credit) credits++;
        if (m_axi_bvalid && m_axi_bready) last_write = now;

        // Sort the cycle
        if (feed_row_valid) begin
          if (seen_row) close_gap();
          if (kind == MLD_RK_DATA) count[DATA]++;
          else if (is_check) count[CHECK]++;
          else count[PAD]++;
          if (kind == MLD_RK_DATA && row == 9'd0) passes++;
          seen_row  = 1;
          prev_kind = kind;
          last_row  = now;
        end else if (!seen_row) begin
          count[LEAD]++;
        end else begin
          gap++;
          if (!(feed_iss_ready && !rcv_iss_valid)) gap_busy++;
          if ({cmd_b_slices, cmd_a_slices} != slices_q) gap_slices = gap_busy;
        end
        slices_q = {cmd_b_slices, cmd_a_slices};

        // End the job on the interrupt and split the last gap into the tail
        if (irq && !irq_q) begin
          count[TAIL] = (last_write > last_row) ? last_write - last_row : 0;
          count[AFTER_WRITE] = gap - count[TAIL];
          report(now - start);
          jobs++;
          active = 0;
        end
      end
    end
  end
endmodule

bind mld_top mld_top_acct u_acct (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .irq           (irq),
    .feed_row_valid(feed_row_valid),
    .feed_row_tag  (feed_row_tag),
    .rcv_iss_valid (rcv_iss_valid),
    .feed_iss_ready(feed_iss_ready),
    .cmd_a_slices  (cmd_a_slices),
    .cmd_b_slices  (cmd_b_slices),
    .vpu_credit    (vpu_credit)
);
