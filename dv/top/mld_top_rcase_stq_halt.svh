// Store beat count across a halted tag
package mld_top_rcase_stq_halt_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;

  // Port and store queue events, recorded by mld_top_stq_halt_mon while watch is set
  bit watch = 0;
  longint aw_addr[$];
  int aw_len[$];
  longint w_cycle[$];
  longint halt_first = -1;
  longint abort_done_at = -1;
  longint load_first = -1;
  longint abort_at = -1;
  int abort_tag = -1;
  int announces = 0;
  int mismatches = 0;
  longint announce_cycle[$];
  int announce_tag[$];
  int announce_beats[$];

  // Write response latency drawn per cycle from [wr_latency_lo, wr_latency_hi] when wr_latency_hi is set
  int wr_latency_lo = 0;
  int wr_latency_hi = 0;

  function automatic void watch_start();
    aw_addr.delete();
    aw_len.delete();
    w_cycle.delete();
    halt_first = -1;
    abort_done_at = -1;
    load_first = -1;
    abort_at = -1;
    abort_tag = -1;
    announces = 0;
    mismatches = 0;
    announce_cycle.delete();
    announce_tag.delete();
    announce_beats.delete();
    watch = 1;
  endfunction

  // Count the W beats of bursts inside [lo, hi) that crossed the port in cycles [from, to]
  function automatic int beats_in(longint lo, longint hi, longint from, longint to);
    int burst = 0;
    int beat = 0;
    int count = 0;
    foreach (w_cycle[i]) begin
      if (burst >= aw_addr.size()) break;
      if (aw_addr[burst] >= lo && aw_addr[burst] < hi && w_cycle[i] >= from && w_cycle[i] <= to) count++;
      beat++;
      if (beat > aw_len[burst]) begin
        burst++;
        beat = 0;
      end
    end
    return count;
  endfunction

  // Store beats announced for a tag up to a cycle, status writes left out
  function automatic int announced_by(int tag, longint to);
    int count = 0;
    foreach (announce_cycle[i])
      if (announce_tag[i] == tag && announce_cycle[i] <= to) count += announce_beats[i];
    return count;
  endfunction

  // First and last cycle of a W beat into [lo, hi), -1 when there is none
  function automatic longint beat_edge(longint lo, longint hi, bit last);
    int burst = 0;
    int beat = 0;
    longint found = -1;
    foreach (w_cycle[i]) begin
      if (burst >= aw_addr.size()) break;
      if (aw_addr[burst] >= lo && aw_addr[burst] < hi) begin
        if (!last) return w_cycle[i];
        found = w_cycle[i];
      end
      beat++;
      if (beat > aw_len[burst]) begin
        burst++;
        beat = 0;
      end
    end
    return found;
  endfunction

  class mld_top_rcase_stq_halt;
    mld_top_tests env;
    int rounds = 0;
    int rounds_halted = 0;
    int rounds_in_shape = 0;

    function new(mld_top_tests env);
      this.env = env;
    endfunction

    // Run the named case, or leave found clear for a name of another group
    static task run(mld_top_tests env, string name, output bit found);
      mld_top_rcase_stq_halt test = new(env);
      found = 1;
      case (name)
        "stq_halt_wr_first": test.wr_first();
        "stq_halt_wr_later": test.wr_later();
        "stq_halt_rd": test.rd_error();
        "stq_halt_rd_open": test.rd_open();
        "stq_halt_wdog": test.watchdog();
        default: found = 0;
      endcase
    endtask

    // Reset, then set the memory timing of the round
    task start_round(string what, int wr_lo, int wr_hi, longint map);
      rounds++;
      $display("[stq] %0d: round %0d, %s", env.top.cycles, rounds, what);
      if (rounds == 1) begin
        env.top.budget = 3_000_000;
        env.allow_alarms = 1;
        env.start_test(8);
        env.clear_repairs();
      end else begin
        env.mem.inject_clear();
        env.restart();
      end
      env.top.fatal_seen = 0;
      env.top.nonfatal_seen = 0;
      env.reg_write(REG_IRQ_ENABLE, 32'hF);
      env.mem.rd_latency = 14;
      env.mem.rd_jitter = 11;
      env.mem.wr_latency = wr_lo;
      wr_latency_lo = wr_lo;
      wr_latency_hi = wr_hi;
      if (map != 0) begin
        env.reg_write(REG_FAULT_MAP_LO, map[31:0]);
        env.reg_write(REG_FAULT_MAP_HI, 32'(map[63:32]));
        env.fmap_lo = map[31:0];
        env.fmap_hi = map[63:32];
        env.expect_map("before the round", map);
      end
    endtask

    // Jobs of the case
    function mld_job job_a(int m = 43);
      return env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, m, 3, 28);
    endfunction

    function mld_job job_b();
      mld_job job = env.make_gemm(FMT_E5M2, FMT_BF16, OFMT_E4M3, 31, 27, 4);
      job.expect_code = ERR_NONE;
      return job;
    endfunction

    // Check that no alarm rose and that the cause registers are clear
    task expect_no_alarm(string what);
      logic [31:0] data;
      env.wait_cycles(8);
      if (env.top.fatal_seen || env.top.nonfatal_seen || env.top.alarm_fatal !== 1'b0 ||
          env.top.alarm_nonfatal !== 1'b0)
        env.fail($sformatf("%s: alarm raised (fatal %b, non-fatal %b, alarm_cause 0x%02h)", what,
                           env.top.alarm_fatal, env.top.alarm_nonfatal, env.top.alarm_cause));
      env.expect_eq({what, ": alarm_cause"}, env.top.alarm_cause, 0);
      env.reg_read(REG_SAF_CAUSE, data);
      env.expect_eq({what, ": SAF_CAUSE"}, data, 0);
      env.reg_read(REG_SAF_CAUSE_HI, data);
      env.expect_eq({what, ": SAF_CAUSE_HI"}, data, 0);
      env.reg_read(REG_STATUS, data);
      env.expect_eq({what, ": STATUS.fatal"}, data[1], 0);
      env.reg_read(REG_IRQ_STATUS, data);
      env.expect_eq({what, ": IRQ_STATUS fatal and non-fatal bits"}, data[3:2], 0);
      if (mismatches != 0) env.fail($sformatf("%s: %0d store count mismatches reported", what, mismatches));
    endtask

    // Say whether the other tag had store beats on the port between the halt and the drain
    task report_shape(string what, mld_job other, mld_job later = null);
      int beats;
      longint to = abort_done_at + 2;
      rounds_halted++;
      if (halt_first < 0 || abort_done_at < 0) begin
        env.fail($sformatf("%s: halt at %0d, dma_abort_done at %0d, one of them never seen", what, halt_first,
                           abort_done_at));
        return;
      end
      beats = beats_in(other.d.c_addr, other.d.c_addr + c_bytes(other.d), halt_first, to) +
          beats_in(other.d.s_addr, other.d.s_addr + 32, halt_first, to);
      if (later != null)
        beats += beats_in(later.d.c_addr, later.d.c_addr + c_bytes(later.d), halt_first, to) +
            beats_in(later.d.s_addr, later.d.s_addr + 32, halt_first, to);
      $display("[stq] %0d: %s: halt at %0d, dma_abort_done at %0d, %0d store beats of the other tag in between",
               env.top.cycles, what, halt_first, abort_done_at, beats);
      if (beats > 0) rounds_in_shape++;
    endtask

    // Run the halting job and the job of the other tag in one doorbell and check both
    task run_pair(string what, mld_job halted, mld_job other);
      watch_start();
      env.submit(halted, 0);
      env.submit(other, 1);
      env.wait_idle();
      watch = 0;
      if (env.mem.injects_left() != 0) env.fail($sformatf("%s: no burst hit the injected error", what));
      if (halted.expect_code != ERR_WATCHDOG) halted.expect_err_addr = env.mem.last_inject_addr;
      env.mem.inject_clear();
      env.check_job(halted, 1);
      env.check_job(other, 0);
      report_shape(what, other);
      expect_no_alarm(what);
    endtask

    // Give a job the error it must end with, at the first address of the failing burst
    function void expect_error(mld_job job, int code);
      job.expect_code = code;
      job.outputs_free = 1;
      job.err_addr_known = 1;
      job.expect_err_addr = 0;
    endfunction

    // Fail the test when no round put the other tag's beats in the window it is about
    task expect_shape(string what);
      $display("[stq] %0d: %0d of %0d rounds had beats of the other tag between the halt and the drain",
               env.top.cycles, rounds_in_shape, rounds_halted);
      if (rounds_in_shape == 0) env.fail($sformatf("%s: no round reached the shape of the case", what));
    endtask

    // SLVERR on the first output burst of A, then with a fault map, slow responses and DECERR
    task wr_first();
      for (int r = 0; r < 8; r++) begin
        mld_job a;
        mld_job b;
        string what;
        bit map = r == 3 || r == 4;
        bit slow = r == 5 || r == 6;
        bit decerr = r == 7;
        if (map) what = $sformatf("fault map with column 2 committed, run %0d", r + 1);
        else if (slow) what = $sformatf("write responses 60 to 100 cycles, run %0d", r + 1);
        else if (decerr) what = "DECERR instead of SLVERR";
        else what = $sformatf("write responses 11 to 51 cycles, run %0d", r + 1);
        start_round(what, slow ? 60 : 11, slow ? 100 : 51, map ? 64'd1 << 2 : 0);
        a = job_a();
        b = job_b();
        expect_error(a, decerr ? ERR_WR_DEC : ERR_WR_SLV);
        env.mem.inject(1, a.d.c_addr, a.d.c_addr + c_bytes(a.d), -1, decerr ? RESP_DECERR : RESP_SLVERR);
        run_pair(what, a, b);
      end
      expect_shape("first write burst");
    endtask

    // Write errors on later bursts of A, by the beat of A's output they carry
    task wr_later();
      int beats[7] = '{16, 64, 127, 128, 171, 64, 128};
      for (int r = 0; r < 7; r++) begin
        mld_job a;
        mld_job b;
        bit decerr = r >= 5;
        string what = $sformatf("%s on the burst with beat %0d of A's output", decerr ? "DECERR" : "SLVERR",
                                beats[r]);
        start_round(what, 11, 51, 0);
        a = job_a();
        b = job_b();
        expect_error(a, decerr ? ERR_WR_DEC : ERR_WR_SLV);
        env.mem.inject(1, a.d.c_addr + 32 * beats[r], a.d.c_addr + 32 * beats[r] + 32, -1,
                       decerr ? RESP_DECERR : RESP_SLVERR);
        run_pair(what, a, b);
      end
      expect_shape("later write bursts");
    endtask

    // Read errors on A while the job ahead of it on the other tag stores
    //
    // A's reads all end before B's loads start, so a read error of A can meet only the stores of an
    // older job. The job ahead (P) takes the other tag, with K 4 and W READY at 50% so that its stores
    // trail its tiles, and A is made four M-tiles high, so that its later A rows are read while its
    // first tile stores. B follows on P's tag.
    task rd_error();
      for (int r = 0; r < 6; r++) begin
        mld_job p;
        mld_job a;
        mld_job b;
        bit decerr = r == 1 || r == 3 || r == 5;
        string what;
        longint lo;
        longint hi;
        if (r < 2) what = "rows 64 on";
        else if (r == 2) what = "rows 0 on";
        else if (r == 3) what = "matrix B";
        else what = "rows 96 on, write responses 60 to 100 cycles";
        what = $sformatf("%s on A's read of %s", decerr ? "DECERR" : "SLVERR", what);
        start_round(what, r >= 4 ? 60 : 11, r >= 4 ? 100 : 51, 0);
        env.mem.w_ready_pct = 50;
        p = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 64, 24, 4);
        p.expect_code = ERR_NONE;
        a = job_a(107);
        b = job_b();
        expect_error(a, decerr ? ERR_RD_DEC : ERR_RD_SLV);
        case (r)
          0, 1: begin
            lo = a.d.a_addr + 64 * 32;
            hi = a.d.a_addr + a_bytes(a.d);
          end
          4, 5: begin
            lo = a.d.a_addr + 96 * 32;
            hi = a.d.a_addr + a_bytes(a.d);
          end
          2: begin
            lo = a.d.a_addr;
            hi = a.d.a_addr + 32 * 32;
          end
          default: begin
            lo = a.d.b_addr;
            hi = a.d.b_addr + b_bytes(a.d);
          end
        endcase
        env.mem.inject(0, lo, hi, 0, decerr ? RESP_DECERR : RESP_SLVERR);

        watch_start();
        env.submit(p, 0);
        env.submit(a, 0);
        env.submit(b, 1);
        env.wait_idle();
        watch = 0;
        if (env.mem.injects_left() != 0) env.fail($sformatf("%s: no burst hit the injected error", what));
        a.expect_err_addr = env.mem.last_inject_addr;
        env.mem.inject_clear();
        env.check_job(p, 0);
        env.check_job(a, 1);
        env.check_job(b, 0);
        report_shape(what, p, b);
        env.mem.w_ready_pct = 100;
        expect_no_alarm(what);
      end
      expect_shape("read errors");
    endtask

    // Read errors on a later M-tile of A while its earlier output tiles are still queued
    //
    // A has K 64, so each M-tile is loaded as two transfers, one per k-block. The error hits
    // k-block 1 and the memory holds k-block 0 of the same M-tile. The planner plans B only after
    // A's abort, and without the hold A's drain would end within a few cycles of that abort, long
    // before B's first store. The held transfer keeps the drain open, while A's cut-short and dropped
    // stores are still open, until 2,048 cycles after the abort, inside the 4,096 cycles that mld_saf
    // allows before its drain alarm (code 0x03).
    task rd_open();
      int release_after = 2048;
      for (int r = 0; r < 5; r++) begin
        mld_job a;
        mld_job b;
        bit decerr = r == 1 || r == 3;
        bit slow = r >= 3;
        int m_tile = (r == 2 || r == 3) ? 3 : 2;
        int row = 32 * m_tile;
        int rows;
        int held_before;
        int open_beats;
        int other_beats;
        longint to;
        string what = $sformatf("%s on k-block 1 of A's M-tile %0d, k-block 0 held", decerr ? "DECERR" : "SLVERR",
                                m_tile);
        if (slow) what = {what, ", write responses 60 to 100 cycles"};
        start_round(what, slow ? 60 : 11, slow ? 100 : 51, 0);
        env.mem.w_ready_pct = 50;
        a = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 107, 28, 64);
        b = job_b();
        rows = a.d.m - row < 32 ? a.d.m - row : 32;
        expect_error(a, decerr ? ERR_RD_DEC : ERR_RD_SLV);

        // Fail k-block 1 and hold k-block 0 of the M-tile
        env.mem.inject(0, a.d.a_addr + 32 * (a.d.m + row), a.d.a_addr + 32 * (a.d.m + row + rows), 0,
                       decerr ? RESP_DECERR : RESP_SLVERR);
        held_before = env.top.rd_held;
        env.top.rd_hold_lo = a.d.a_addr + 32 * row;
        env.top.rd_hold_hi = a.d.a_addr + 32 * (row + rows);
        env.top.rd_hold_on = 1;

        // Run both jobs and release the hold after the abort
        watch_start();
        env.submit(a, 0);
        env.submit(b, 1);
        while (abort_at < 0 && env.top.cycles < a.doorbell_cycle + 400_000) env.wait_cycles(1);
        if (abort_at < 0) env.fail($sformatf("%s: A was never aborted", what));
        while (env.top.cycles < abort_at + release_after) env.wait_cycles(1);
        $display("[stq] %0d: releasing %0d held read bursts", env.top.cycles, env.top.rd_held - held_before);
        if (env.top.rd_held == held_before) env.fail($sformatf("%s: no read burst was held", what));
        env.top.rd_hold_on = 0;
        env.wait_idle();
        watch = 0;

        // Check both jobs against the model
        if (env.mem.injects_left() != 0) env.fail($sformatf("%s: no burst hit the injected error", what));
        a.expect_err_addr = env.mem.last_inject_addr;
        env.mem.inject_clear();
        env.check_job(a, 1);
        env.check_job(b, 0);

        // Require store beats of A owed at the halt and beats of B before the drain
        to = abort_done_at + 2;
        open_beats = announced_by(abort_tag, halt_first) -
            beats_in(a.d.c_addr, a.d.c_addr + c_bytes(a.d), 0, halt_first);
        other_beats = beats_in(b.d.c_addr, b.d.c_addr + c_bytes(b.d), halt_first, to) +
            beats_in(b.d.s_addr, b.d.s_addr + 32, halt_first, to);
        $display("[stq] %0d: %s: halt at %0d, abort at %0d, dma_abort_done at %0d", env.top.cycles, what,
                 halt_first, abort_at, abort_done_at);
        $display("[stq] %0d: %0d announced beats of A unsent at the halt, %0d store beats of B before the drain",
                 env.top.cycles, open_beats, other_beats);
        rounds_halted++;
        if (halt_first >= 0 && abort_done_at >= 0 && open_beats > 0 && other_beats > 0) rounds_in_shape++;
        else env.fail($sformatf("%s: the round did not reach the shape of the case", what));
        env.mem.w_ready_pct = 100;
        expect_no_alarm(what);
      end
      $display("[stq] %0d: %0d of %0d rounds had open stores of A and beats of B between the halt and the drain",
               env.top.cycles, rounds_in_shape, rounds_halted);
    endtask

    // Watchdog expiry of A at points across its stores, from a timed run of the same pair
    //
    // The memory keeps fixed latencies here, so that the timed run and the rounds after it follow the
    // same cycles and each budget lands where it was aimed.
    task watchdog();
      mld_job a;
      mld_job b;
      longint first;
      longint last;
      longint span;
      int points = 8;

      start_round("timing run without a budget", 31, 31, 0);
      env.mem.rd_jitter = 0;
      a = job_a();
      b = job_b();
      watch_start();
      env.submit(a, 0);
      env.submit(b, 1);
      env.wait_idle();
      watch = 0;
      env.check_job(a, 1);
      env.check_job(b, 0);
      expect_no_alarm("timing run");
      first = beat_edge(a.d.c_addr, a.d.c_addr + c_bytes(a.d), 0) - load_first;
      last = beat_edge(a.d.c_addr, a.d.c_addr + c_bytes(a.d), 1) - load_first;
      $display("[stq] %0d: A's output beats from %0d to %0d cycles after its first load, B's first at %0d",
               env.top.cycles, first, last, beat_edge(b.d.c_addr, b.d.c_addr + c_bytes(b.d), 0) - load_first);
      if (first < 0 || last <= first) begin
        env.fail("the timing run saw no output beats of A");
        return;
      end
      span = last - first + 40;

      for (int i = 0; i < points; i++) begin
        longint budget = first - 40 + span * i / (points - 1);
        string what = $sformatf("watchdog budget of %0d cycles", budget);
        start_round(what, 31, 31, 0);
        env.mem.rd_jitter = 0;
        a = job_a();
        b = job_b();
        a.d.watchdog = 32'(budget);
        expect_error(a, ERR_WATCHDOG);
        run_pair(what, a, b);
      end
      expect_shape("watchdog");
    endtask
  endclass
endpackage

// Record the port and store queue events of a round, and draw the write response latency
module mld_top_stq_halt_mon (
    input logic clk
);
  import mld_top_rcase_stq_halt_pkg::*;

  always @(negedge clk) begin
    longint cycle;
    if (mld_top_tb.rst_n === 1'b1) begin
      cycle = mld_top_tb.top.cycles;
      if (wr_latency_hi > 0)
        mld_tb_pkg::mem_ctl().wr_latency = wr_latency_lo + int'($urandom % (wr_latency_hi - wr_latency_lo + 1));

      if (watch) begin
        // Bursts and beats at the port
        if (mld_top_tb.m_axi_awvalid === 1'b1 && mld_top_tb.m_axi_awready === 1'b1) begin
          aw_addr.push_back(longint'(mld_top_tb.m_axi_awaddr));
          aw_len.push_back(int'(mld_top_tb.m_axi_awlen));
        end
        if (mld_top_tb.m_axi_wvalid === 1'b1 && mld_top_tb.m_axi_wready === 1'b1) w_cycle.push_back(cycle);
        if (load_first < 0 && mld_top_tb.m_axi_arvalid === 1'b1 && mld_top_tb.m_axi_arready === 1'b1 &&
            longint'(mld_top_tb.m_axi_araddr) >= mld_top_tb_pkg::HEAP_BASE)
          load_first = cycle;

        // Error responses and aborts
        if (mld_top_tb.m_axi_bvalid === 1'b1 && mld_top_tb.m_axi_bready === 1'b1 &&
            mld_top_tb.m_axi_bresp != 2'b00) begin
          $display("[stq] %0d: write response %0d on ID %0d", cycle, mld_top_tb.m_axi_bresp, mld_top_tb.m_axi_bid);
          if (halt_first < 0) halt_first = cycle;
        end
        if (mld_top_tb.m_axi_rvalid === 1'b1 && mld_top_tb.m_axi_rready === 1'b1 &&
            mld_top_tb.m_axi_rresp != 2'b00 && halt_first < 0) begin
          $display("[stq] %0d: read response %0d on ID %0d", cycle, mld_top_tb.m_axi_rresp, mld_top_tb.m_axi_rid);
          halt_first = cycle;
        end
        if (mld_top_tb.dut.cmd_abort_valid === 1'b1) begin
          $display("[stq] %0d: abort of tag %0d", cycle, mld_top_tb.dut.cmd_abort_tag);
          if (halt_first < 0) halt_first = cycle;
          if (abort_at < 0) begin
            abort_at = cycle;
            abort_tag = int'(mld_top_tb.dut.cmd_abort_tag);
          end
        end
        if (mld_top_tb.dut.dma_abort_done === 1'b1) begin
          $display("[stq] %0d: dma_abort_done", cycle);
          if (halt_first >= 0 && abort_done_at < 0) abort_done_at = cycle;
        end

        // Store announcements, reports and mismatches
        if (mld_top_tb.dut.cmd_st_exp_valid === 1'b1) begin
          $display("[stq] %0d: store of ID %0d tag %0d announced with %0d beats", cycle, mld_top_tb.dut.cmd_st_exp_id,
                   mld_top_tb.dut.cmd_st_exp_tag, mld_top_tb.dut.cmd_st_exp_beats);
          announces++;
          if (mld_top_tb.dut.cmd_st_exp_id != 6'h3F) begin
            announce_cycle.push_back(cycle);
            announce_tag.push_back(int'(mld_top_tb.dut.cmd_st_exp_tag));
            announce_beats.push_back(int'(mld_top_tb.dut.cmd_st_exp_beats));
          end
        end
        if (mld_top_tb.dut.dma_st_beats_valid === 1'b1)
          $display("[stq] %0d: store of ID %0d tag %0d reported with %0d beats", cycle, mld_top_tb.dut.dma_st_id,
                   mld_top_tb.dut.dma_st_tag, mld_top_tb.dut.dma_st_beats);
        if (mld_top_tb.dut.saf_st_mismatch_valid === 1'b1) begin
          $display("[stq] %0d: store count mismatch, %0d announcements so far", cycle, announces);
          mismatches++;
        end
      end
    end
  end
endmodule

bind mld_top_tb mld_top_stq_halt_mon u_stq_halt_mon (.clk(clk));
