// Watchdog, bus error and fault cases

package mld_top_cases_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;

  class mld_top_cases extends mld_top_tests;
    localparam int ClassPass = 0;
    localparam int ClassLocated = 2;
    localparam int ClassUnlocated = 3;

    // Places forced by mld_top_cases_force
    localparam int WeightColumn = 2;
    localparam int AccLane = 3;

    // Shadow cases of mld_top_saf_force, codes 0x20 to 0x2A
    localparam int ShadowCases[11] = '{12, 13, 14, 15, 16, 17, 18, 19, 28, 29, 30};

    function new(virtual mld_axil_if axil, virtual mld_top_if top, int rows, int dcols, int spm_kib,
                 int aw);
      super.new(axil, top, rows, dcols, spm_kib, aw);
    endfunction

    task wait_until(longint cycle);
      if (top.cycles < cycle) wait_cycles(int'(cycle - top.cycles));
    endtask

    // A job whose reads are held past its cycle budget ends with WATCHDOG and stores nothing after
    task test_watchdog();
      mld_job timing;
      longint budget;
      top.budget = 2_000_000;
      start_test();
      mem.set_random(90, 5, 1);

      // Time the job shape without a hold
      timing = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 128, 2 * dcols, 32);
      run_job(timing);
      budget = timing.done_cycle - timing.doorbell_cycle;
      $display("[tb] %0d: the job takes %0d cycles from the doorbell without a hold", top.cycles,
               budget);

      // Budget from the descriptor, then a normal job
      run_watchdog_job(budget, 0);
      run_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 128, 2 * dcols, 32, GEN_RANDOM, 1, GEN_RANDOM, 1);

      // Budget from WDOG_DEFAULT with descriptor word 3 at zero, then normal jobs on the reset value
      reg_write(REG_WDOG_DEFAULT, 32'(budget));
      run_watchdog_job(budget, 1);
      reg_write(REG_WDOG_DEFAULT, 32'h0010_0000);
      run_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 128, 2 * dcols, 32, GEN_RANDOM, 1, GEN_RANDOM, 1);
      run_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, 40, dcols + 3, 48, GEN_RANDOM, 1, GEN_RANDOM, 1);
      reg_expect("CNT_RETRIES", REG_CNT_RETRIES, 0);
    endtask

    // Run one 128x16x32 INT8 job with the loads of A rows 64 to 127 held until its budget is spent
    task run_watchdog_job(longint budget, bit from_register);
      mld_job job;
      longint expiry_lo;
      longint expiry_hi;
      longint in_flight = 256;
      int early = 0;
      int in_window = 0;
      int late = 0;
      int held_before = top.rd_held;
      job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 128, 2 * dcols, 32);
      job.d.watchdog = from_register ? 0 : 32'(budget);
      job.expect_code = ERR_WATCHDOG;
      job.outputs_free = 1;
      job.err_addr_known = 1;
      job.expect_err_addr = 0;
      top.rd_hold_lo = job.d.a_addr + 64 * 32;
      top.rd_hold_hi = job.d.a_addr + a_bytes(job.d);
      top.rd_hold_on = 1;
      top.aw_watch_lo = job.d.c_addr;
      top.aw_watch_hi = job.d.c_addr + c_bytes(job.d);
      top.aw_watch_cycles.delete();
      top.load_first = -1;
      top.abort_first = -1;
      top.aw_watch_from = top.cycles;
      if (from_register)
        $display("[tb] %0d: budget of %0d cycles from WDOG_DEFAULT", top.cycles, budget);
      else $display("[tb] %0d: budget of %0d cycles from the descriptor", top.cycles, budget);
      submit(job);

      // Planning starts after the doorbell and no later than the first load
      while (top.load_first < 0 && top.cycles - job.doorbell_cycle < 100_000) wait_cycles(1);
      if (top.load_first < 0) fail("the job never issued a load");
      expiry_lo = job.doorbell_cycle + budget;
      expiry_hi = top.load_first + budget;
      $display("[tb] %0d: the watchdog expires between cycles %0d and %0d", top.cycles, expiry_lo,
               expiry_hi);
      wait_until(expiry_hi + 64);
      $display("[tb] %0d: releasing %0d held read bursts", top.cycles, top.rd_held - held_before);
      if (top.rd_held == held_before) fail("no read burst was held");
      top.rd_hold_on = 0;
      wait_idle();
      top.aw_watch_from = -1;

      // Sort the C write requests by the expiry window
      //
      // A store handed to mld_dma just before expiry can reach the port a little later, so requests
      // are counted as late from in_flight cycles after the latest expiry on.
      foreach (top.aw_watch_cycles[i]) begin
        longint cycle = top.aw_watch_cycles[i];
        if (cycle < expiry_lo) early++;
        else if (cycle < expiry_hi + in_flight) in_window++;
        else late++;
        if (top.abort_first >= 0 && cycle > top.abort_first)
          fail($sformatf("C write request at %0d after the abort at %0d", cycle, top.abort_first));
      end
      $display(
          "[tb] %0d: C write requests: %0d before the expiry window, %0d in it, %0d later, abort at %0d",
          top.cycles, early, in_window, late, top.abort_first);
      if (late != 0) fail($sformatf("%0d C write requests after the watchdog expired", late));
      if (top.abort_first < 0) fail("no abort was sent for the watchdog");
      else if (top.abort_first < expiry_lo)
        fail($sformatf("abort at %0d, before the budget could run out", top.abort_first));
      check_job(job);
    endtask

    // A NaN in B gives what the model gives, and never a retry or a repair
    task test_nan_b();
      int formats[3] = '{FMT_BF16, FMT_E4M3, FMT_E5M2};
      int exceptions = 0;
      top.budget = 1_500_000;
      start_test();
      mem.set_random(90, 5, 1);
      clear_repairs();

      foreach (formats[i]) begin
        int fmt = formats[i];
        int k = 40;
        mld_job job = make_gemm(fmt, fmt, OFMT_FP32, 20, dcols + 4, k);
        tbgen_element(job.d.b_addr, fmt, k, 17, 5, tbgen_nan_code(fmt));
        tbgen_element(job.d.b_addr, fmt, k, 30 + i, dcols + 1, tbgen_nan_code(fmt));
        run_job(job);
        $display("[tb] %0d: format %0d: %0d data exceptions, the model %0d, %0d retries",
                 top.cycles, fmt, tbmem_rd32(job.d.s_addr + 24), job.st[6], tbmem_rd32(
                 job.d.s_addr + 20));
        if (tbmem_rd32(job.d.s_addr + 20) != 0)
          fail($sformatf("format %0d: status reports a retry", fmt));
        exceptions += job.st[6];
        expect_recovery($sformatf("after a NaN in B, format %0d", fmt), 0, 0, 0, 0);
      end
      reg_expect("CNT_DATAEXC", REG_CNT_DATAEXC, exceptions);
    endtask

    // DECERR inside a C store burst, then a normal job
    task test_wr_decerr();
      mld_job job;
      longint first_beat;
      top.budget = 2_000_000;
      start_test();
      mem.set_random(90, 5, 1);

      // INT8 output keeps the rows of a tile contiguous, so stores are bursts of several beats
      job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT8, 64, dcols, 32);
      mem.inject(1, job.d.c_addr + 5 * 32, job.d.c_addr + 6 * 32, 1, RESP_DECERR);
      job.expect_code  = ERR_WR_DEC;
      job.outputs_free = 1;
      run_bus_error_job(job);
      first_beat = tbmem_written_bytes(mem.last_inject_addr, mem.last_inject_addr + 32);
      $display(
          "[tb] %0d: error burst at 0x%0h, %0d bytes of its first beat and %0d of %0d C bytes written",
          top.cycles, mem.last_inject_addr, first_beat, tbmem_written_bytes(
          job.d.c_addr, job.d.c_addr + c_bytes(job.d)), c_bytes(job.d));
      if (first_beat == 0) fail("the error hit the first beat of its burst");
      wait_cycles(4);
      if (top.fatal_seen || top.nonfatal_seen)
        fail($sformatf(
             "alarm raised for a job that ended with WR_DECERR, cause 0x%02h", top.alarm_cause));
      reg_expect("CNT_RETRIES", REG_CNT_RETRIES, 0);

      run_gemm(FMT_INT8, FMT_INT8, OFMT_INT8, 64, dcols, 32, GEN_RANDOM, 1, GEN_RANDOM, 1);
      run_gemm(FMT_BF16, FMT_BF16, OFMT_BF16, 40, dcols + 3, 48, GEN_RANDOM, 1, GEN_RANDOM, 1);
    endtask

    // Run a job under a permanent column fault the model does not know
    //
    // The results must equal the fault-free model. The retry count is the design's, from one to one
    // per slot, and the column must be committed.
    task run_repaired(string what, mld_job job, int column);
      int retries;
      int located = 0;
      int unlocated = 0;
      // Leave the retries and the counts of word 3 to the design, because the model does not see the fault
      job.unchecked_words |= (1 << 5) | (1 << 3);
      top.tiles_clear();
      submit(job);
      wait_idle();
      retries = tbmem_rd32(job.d.s_addr + 20);
      $display("[tb] %0d: %s: %0d retries, %0d reruns issued", top.cycles, what, retries,
               top.reruns_seen);
      show_runs(job.st[4]);
      if (retries < 1 || retries > 4)
        fail($sformatf("%s: %0d retries, expected 1 to 4", what, retries));
      sb_expect_status(job.handle, 5, retries);
      check_job(job);

      // Check how the first run of every tile was judged
      for (int id = 0; id < job.st[4] && id < top.TileMax; id++) begin
        if (top.verdict_class[id][0] == ClassLocated) located++;
        if (top.verdict_class[id][0] == ClassUnlocated) unlocated++;
      end
      $display("[tb] %0d: %s: %0d first runs located, %0d unlocated", top.cycles, what, located,
               unlocated);
      if (located == 0) fail($sformatf("%s: no tile was located", what));
      if (unlocated != 0) fail($sformatf("%s: %0d tiles were not located", what, unlocated));
      expect_recovery(what, retries, 0, 1, 64'd1 << column);
      fmap_lo = 1 << column;
      fmap_hi = 0;

      // Stop here after a fatal stop, because every later job would wait on a stopped engine
      if (top.fatal_seen) begin
        fail($sformatf("%s: the engine stopped with a fatal alarm", what));
        finish_test();
      end
    endtask

    // Show the verdict class of every run
    task show_runs(int tiles);
      for (int id = 0; id < tiles && id < top.TileMax; id++)
        for (int attempt = 0; attempt < 3; attempt++)
          if (top.verdict_at[id][attempt] >= 0)
            $display(
                "[tb] tile %0d attempt %0d: first row %0d, verdict %0d, class %0d",
                id,
                attempt,
                top.first_row[id][attempt],
                top.verdict_at[id][attempt],
                top.verdict_class[id][attempt]
            );
    endtask

    // Show the error that the stuck bit adds to each stripe's weight check sum
    //
    // The INT8 weight is taken as sign and magnitude, and the forced bit as magnitude bit 4 or 2,
    // whichever the weight buffer layout makes it.
    task show_weight_error(mld_job job);
      int bits[2] = '{4, 2};
      for (int stripe = 0; stripe * dcols + WeightColumn < job.d.n; stripe++) begin
        int col = stripe * dcols + WeightColumn;
        foreach (bits[b]) begin
          int sum = 0;
          int changed = 0;
          for (int k = 3; k < job.d.k; k += rows) begin
            longint addr = job.d.b_addr + (longint'(col / 32) * job.d.k + k) * 32 + col % 32;
            int weight = int'(byte'(tbmem_rd8(addr)));
            int magnitude = weight < 0 ? -weight : weight;
            if (!magnitude[bits[b]]) begin
              sum += weight < 0 ? -(1 << bits[b]) : (1 << bits[b]);
              changed++;
            end
          end
          $display(
              "[tb] stripe %0d, B column %0d, magnitude bit %0d: weight changed in %0d passes, weight sum off by %0d",
              stripe, col, bits[b], changed, sum);
        end
      end
    endtask

    // A stuck weight bit of one PE is located by the weight check row and repaired
    task test_weight_stuck();
      mld_job job;
      int retries;
      top.budget = 3_000_000;
      start_test();
      mem.set_random(90, 5, 1);
      clear_repairs();

      $display("[tb] %0d: weight bit of the PE in column %0d, row 3 stuck at 1", top.cycles,
               WeightColumn);
      top.pe_weight_stuck = 1;
      job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 96, 3 * dcols + 2, 48);
      show_weight_error(job);
      run_repaired("stuck weight", job, WeightColumn);
      reg_value(REG_CNT_RETRIES, retries);

      // Run on the repaired map with the bit still stuck
      job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT8, 64, 2 * dcols + 3, 40);
      run_job(job);
      expect_recovery("on the repaired map", retries, 0, 1, 64'd1 << WeightColumn);
      top.pe_weight_stuck = 0;
      wait_cycles(2);
      clear_repairs();

      // Check that a clean job needs no retry
      run_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 40, 2 * dcols, 40, GEN_RANDOM, 1, GEN_RANDOM, 1);
      expect_recovery("after the fault is gone", 0, 0, 0, 0);
    endtask

    // The same stuck weight bit with K of one pass, where the weight check error cannot cancel
    task test_weight_stuck_one_pass();
      mld_job job;
      int retries;
      top.budget = 2_000_000;
      start_test();
      mem.set_random(90, 5, 1);
      clear_repairs();

      // Give the first stripe's weight a clear bit 4, so that its first tile fails
      $display("[tb] %0d: weight bit of the PE in column %0d, row 3 stuck at 1, K %0d", top.cycles,
               WeightColumn, rows);
      top.pe_weight_stuck = 1;
      job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 96, 3 * dcols + 2, rows);
      tbgen_element(job.d.b_addr, FMT_INT8, rows, 3, WeightColumn, 8'hF5);
      show_weight_error(job);
      run_repaired("stuck weight, one pass", job, WeightColumn);
      reg_value(REG_CNT_RETRIES, retries);

      // Run on the repaired map with the bit still stuck
      job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 64, 2 * dcols + 3, rows);
      run_job(job);
      expect_recovery("on the repaired map", retries, 0, 1, 64'd1 << WeightColumn);
      top.pe_weight_stuck = 0;
      wait_cycles(2);
      clear_repairs();
    endtask

    // A double-bit defect in one accumulator lane is located and repaired
    task test_acc_dbe();
      mld_job job;
      int retries;
      longint dbe_rows;
      top.budget = 3_000_000;
      start_test();
      mem.set_random(90, 5, 1);
      clear_repairs();

      // K of two passes, so every result row is read once from the accumulator
      $display("[tb] %0d: two data bits of accumulator lane %0d inverted on every read",
               top.cycles, AccLane);
      top.acc_lane_dbe = 1;
      top.acc_dbe_rows = 0;
      job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 96, 3 * dcols + 2, 2 * rows);
      run_repaired("accumulator lane", job, AccLane);
      $display("[tb] %0d: %0d finished rows carried a double-bit error", top.cycles,
               top.acc_dbe_rows);
      if (top.acc_dbe_rows == 0) fail("no finished row carried a double-bit error");
      reg_value(REG_CNT_RETRIES, retries);

      // Run on the repaired map with the defect still there, with more passes
      job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 64, 2 * dcols + 3, 6 * rows);
      run_job(job);
      expect_recovery("on the repaired map", retries, 0, 1, 64'd1 << AccLane);

      // Repair it again from an empty map with six passes, so rows are read back more than once
      clear_repairs();
      job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 64, 2 * dcols + 3, 6 * rows);
      run_repaired("accumulator lane, six passes", job, AccLane);
      top.acc_lane_dbe = 0;
      wait_cycles(2);
      clear_repairs();
      run_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 40, 2 * dcols, 40, GEN_RANDOM, 1, GEN_RANDOM, 1);
      expect_recovery("after the defect is gone", 0, 0, 0, 0);
    endtask

    // A stuck array column during a convolution and during a depthwise job with check rows
    task test_column_window();
      mld_top_conv conv = new(this);
      mld_win_job wj;
      int col = 2;
      int seen;
      longint rows_before;
      top.budget = 6_000_000;
      start_test();
      mem.set_random(90, 5, 1);
      clear_repairs();

      // Convolution: located, retried and committed, as the model predicts
      $display("[tb] %0d: bit 5 of physical column %0d stuck at 1 during a convolution",
               top.cycles, col);
      top.fault_col   = col;
      top.fault_bit   = 5;
      top.fault_value = 1'b1;
      top.fault_mode  = 1;
      sb_fault_stuck(col, 5, 1);
      wj = conv.make_window(OP_CONV, FMT_INT8, OFMT_INT32, 12, 12, 40, 3 * dcols, 1, 1);
      conv.submit(wj, 0);
      sb_fault_clear();
      wj.job.unchecked_words |= (1 << 5) | (1 << 3);
      tbmem_region_unchecked(wj.job.d.s_addr + 20, wj.job.d.s_addr + 24);
      tbmem_region_unchecked(wj.job.d.s_addr + 12, wj.job.d.s_addr + 16);
      doorbell();
      wj.job.doorbell_cycle = top.cycles;
      wait_idle(4_000_000);
      seen = tbmem_rd32(wj.job.d.s_addr + 20);
      $display("[tb] %0d: convolution: %0d retries, the model %0d", top.cycles, seen, wj.job.st[5]);
      if (seen >= wj.job.st[5] && seen <= wj.job.st[5] + 4) sb_expect_status(wj.job.handle, 5, seen);
      else fail($sformatf("convolution: %0d retries, the model gives %0d and allows 4 more", seen, wj.job.st[5]));
      conv.finish_job(wj);
      if (model_map(wj.job) != 64'd1 << col)
        fail($sformatf("the model commits 0x%0h", model_map(wj.job)));
      expect_map("after the convolution", 64'd1 << col);
      reg_expect("CNT_REPAIRS after the convolution", REG_CNT_REPAIRS, 1);
      reg_expect("CNT_TRANSIENT after the convolution", REG_CNT_TRANSIENT, 0);

      // Depthwise with check rows: the array carries none of its rows, so the stuck bit is never seen
      $display("[tb] %0d: the same bit stuck during a depthwise job with check rows", top.cycles);
      clear_repairs();
      sb_fault_stuck(col, 5, 1);
      wj = conv.make_window(OP_DW, FMT_BF16, OFMT_BF16, 16, 16, 3 * dcols, 0, 3, 3, 1, 1, 1, 1, 1,
                            1, 1, 1);
      rows_before = top.array_rows;
      conv.submit(wj);
      sb_fault_clear();
      wait_idle(4_000_000);
      conv.finish_job(wj);
      $display("[tb] %0d: depthwise: %0d array rows, %0d retries", top.cycles,
               top.array_rows - rows_before, tbmem_rd32(wj.job.d.s_addr + 20));
      if (top.array_rows != rows_before)
        fail($sformatf("%0d array rows during the depthwise job", top.array_rows - rows_before));
      expect_recovery("after the depthwise job", 0, 0, 0, 0);
      top.fault_mode = 0;
      wait_cycles(2);
    endtask

    // Each lockstep shadow forced apart during a depthwise and a pooling job
    task test_shadow_window();
      mld_top_conv conv = new(this);
      int ops[2] = '{OP_DW, OP_MAXPOOL};
      logic [31:0] data;
      logic [31:0] data_hi;
      logic [55:0] mask;
      top.budget   = 6_000_000;
      allow_alarms = 1;
      start_test();
      mem.set_random(90, 5, 1);

      foreach (ops[o]) begin
        for (int c = 0; c < 11; c++) begin
          saf_force_case_t entry = saf_force_case(ShadowCases[c]);
          string what = $sformatf(
              "%s, %s", ops[o] == OP_DW ? "depthwise" : "max pooling", entry.name
          );
          mld_win_job wj;
          longint beats_before = mem.rd_beats;
          longint start;
          int waited = 0;
          if (ops[o] == OP_DW)
            wj = conv.make_window(
                OP_DW, FMT_BF16, OFMT_BF16, 16, 16, 16, 0, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1
            );
          else
            wj = conv.make_window(
                OP_MAXPOOL, FMT_E4M3, FMT_E4M3, 16, 16, 16, 0, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1
            );

          // Start the job and wait for its loads
          conv.submit(wj);
          start = top.cycles;
          while (mem.rd_beats < beats_before + 8 && top.cycles - start < 20_000) wait_cycles(1);
          if (top.alarm_fatal !== 1'b0) fail($sformatf("%s: fatal alarm before the force", what));

          // Force the shadow apart and wait for the alarm
          $display("[tb] %0d: %s", top.cycles, what);
          top.fatal_seen = 0;
          mld_top_tb_pkg::saf_force_applied = 0;
          mld_top_tb_pkg::saf_force_request = ShadowCases[c];
          while (!mld_top_tb_pkg::saf_force_applied) wait_cycles(1);
          while (top.alarm_fatal !== 1'b1 && waited < 200) begin
            wait_cycles(1);
            waited++;
          end
          if (top.alarm_fatal !== 1'b1 || top.alarm_fatal_n !== 1'b0)
            fail($sformatf("%s: no fatal alarm within 200 cycles", what));
          else $display("[tb] %0d: fatal alarm %0d cycles after the force", top.cycles, waited);
          expect_eq({what, ": alarm_cause"}, top.alarm_cause, entry.cause);

          // Check the first cause, the sticky mask and STATUS.fatal
          reg_read(REG_SAF_CAUSE, data);
          expect_eq({what, ": SAF_CAUSE first cause"}, data[7:0], entry.cause);
          reg_read(REG_SAF_CAUSE_HI, data_hi);
          mask = {data_hi, data[31:8]};
          if (!mask[entry.event_index])
            fail($sformatf("%s: mask 0x%014h lacks event bit %0d", what, mask, entry.event_index));
          reg_read(REG_STATUS, data);
          if (!data[1]) fail($sformatf("%s: STATUS.fatal not set", what));

          // Drop the force and the stopped job, then reset
          mld_top_tb_pkg::saf_force_request = -1;
          wait_cycles(2);
          sb_accept_outputs(wj.job.handle, 0);
          sb_release(wj.job.handle);
          wj.job.handle = -1;
          apply_reset(4);
          ring_setup(8);
          if (top.alarm_fatal !== 1'b0 || top.alarm_cause !== 8'h00)
            fail($sformatf("%s: alarm not cleared by reset", what));
        end
      end

      // Run a clean depthwise and pooling job after the last case
      top.fatal_seen = 0;
      top.nonfatal_seen = 0;
      conv.run_window(conv.make_window(
                      OP_DW, FMT_BF16, OFMT_BF16, 16, 16, 16, 0, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1));
      conv.run_window(conv.make_window(
                      OP_MAXPOOL, FMT_E4M3, FMT_E4M3, 16, 16, 16, 0, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1));
      if (top.fatal_seen || top.nonfatal_seen) fail("alarm raised on the clean jobs");
    endtask

    virtual task run_test(string name);
      case (name)
        "watchdog": test_watchdog();
        "nan_b": test_nan_b();
        "wr_decerr": test_wr_decerr();
        "weight_stuck": test_weight_stuck();
        "weight_stuck_one_pass": test_weight_stuck_one_pass();
        "acc_dbe": test_acc_dbe();
        "column_window": test_column_window();
        "shadow_window": test_shadow_window();
        default: super.run_test(name);
      endcase
    endtask
  endclass
endpackage
