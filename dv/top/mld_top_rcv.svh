// Recovery tests

class mld_top_rcv;
  mld_top_tests env;

  function new(mld_top_tests env);
    this.env = env;
  endfunction

  static task run(mld_top_tests env, string name);
    mld_top_rcv tests = new(env);
    tests.run_named(name);
  endtask

  // Submit a job with the completion interrupt and return the cycles from doorbell to interrupt
  //
  // Tiles in flight behind a committed column may each take a plain retry the model does not
  // run, so up to retries_max retries are accepted in status word 5.
  task timed_job(mld_job job, output longint spent, input int retries_max = 0, input longint limit = 400_000);
    longint start;
    job.d.irq = 1;
    job.expect_code = ERR_NONE;
    if (retries_max > 0) job.unchecked_words |= 1 << 5;
    env.submit(job, 0);
    sb_fault_clear();
    start = env.top.cycles;
    env.doorbell();
    while (!(env.top.irq === 1'b1 || env.top.cycles - start > limit)) @(posedge env.top.clk);
    spent = env.top.cycles - start;
    if (env.top.irq !== 1'b1)
      env.fail($sformatf("job %0d: no completion interrupt within %0d cycles", job.index, limit));
    env.wait_idle(50_000);

    // Accept the retries of tiles in flight
    if (retries_max > job.st[5]) begin
      int seen = tbmem_rd32(job.d.s_addr + 20);
      if (seen >= job.st[5] && seen <= retries_max) sb_expect_status(job.handle, 5, seen);
    end
    env.check_job(job);
    env.reg_write(REG_IRQ_STATUS, 32'h3);
    env.wait_cycles(4);
  endtask

  // Record the fault-free tile times of the job last run
  function void clean_times(int tiles, output longint clean_time[]);
    clean_time = new[tiles];
    for (int id = 0; id < tiles; id++) begin
      clean_time[id] = env.top.tile_time(id, 0);
      if (clean_time[id] <= 0) env.fail($sformatf("tile %0d of the fault-free job was not seen", id));
    end
  endfunction

  // Compare the extra job cycles with one fault-free tile time plus 100 per tile that ran again
  //
  // Per-tile spans are printed for information only, because a span also holds the cycles spent on
  // the next tile already in flight.
  function void judge_cost(string label, int tiles, longint clean_time[], longint clean_job, longint fault_job,
                           output longint commit_cycle, output int reruns);
    longint limit = 0;
    commit_cycle = -1;
    reruns = 0;
    for (int id = 0; id < tiles; id++) begin
      int last = env.top.last_attempt(id);
      longint span;
      if (last < 0 || env.top.first_row[id][0] < 0) begin
        env.fail($sformatf("%s: tile %0d: no run seen", label, id));
        continue;
      end
      if (last == 0) continue;
      span = env.top.verdict_at[id][last] - env.top.first_row[id][0];
      reruns++;
      limit += clean_time[id] + 100;
      if (commit_cycle < env.top.verdict_at[id][last]) commit_cycle = env.top.verdict_at[id][last];
      $display("FIGURE %s tile %0d: %0d runs, first verdict class %0d, %0d cycles first row to last verdict (%0d without)",
               label, id, last + 1, env.top.verdict_class[id][0], span, clean_time[id]);
    end
    $display("FIGURE %s job: %0d cycles, %0d without the fault, %0d extra (limit %0d for %0d tiles run again)",
             label, fault_job, clean_job, fault_job - clean_job, limit, reruns);
    if (reruns == 0) env.fail($sformatf("%s: no tile ran again, so the fault was never seen", label));
    else if (fault_job - clean_job > limit)
      env.fail($sformatf("%s: the fault costs the job %0d cycles, above %0d (one tile time plus 100 per tile run again)",
                         label, fault_job - clean_job, limit));
  endfunction

  // Check that tiles issued after the last rerun verdict run once at the fault-free rate
  function int check_later(string label, int tiles, longint clean_time[], longint commit_cycle);
    int later = 0;
    for (int id = 0; id < tiles; id++) begin
      if (env.top.last_attempt(id) != 0 || env.top.first_row[id][0] < commit_cycle) continue;
      later++;
      if (env.top.tile_time(id, 0) > clean_time[id] + 8)
        env.fail($sformatf("%s: tile %0d took %0d cycles, %0d without the fault", label, id,
                           env.top.tile_time(id, 0), clean_time[id]));
    end
    return later;
  endfunction

  // Repair cost of a stuck column first hit on the first, a middle and the last tile
  task test_repair_cost();
    int data_col = 2;
    int stripes = 6;
    int tiles;
    int targets[3];
    longint clean_time[];
    longint clean_job;
    mld_job base;
    env.top.budget = 6_000_000;
    env.start_test();
    env.reg_write(REG_IRQ_ENABLE, 32'h1);
    base = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 128, stripes * env.dcols, 128);
    tiles = (128 + env.tile_height(base.d) - 1) / env.tile_height(base.d) * stripes;
    targets = '{0, tiles / 2, tiles - 1};

    // Warm up the ring, then measure the job without the fault
    env.clear_repairs();
    begin
      mld_job warm = env.clone_job(base);
      longint spent;
      timed_job(warm, spent);
    end
    env.top.tiles_clear();
    begin
      mld_job job = env.clone_job(base);
      timed_job(job, clean_job);
    end
    if (env.top.tiles_seen != tiles || env.top.reruns_seen != 0)
      env.fail($sformatf("fault-free job: %0d tiles and %0d reruns seen, expected %0d and 0", env.top.tiles_seen,
                         env.top.reruns_seen, tiles));
    clean_times(tiles, clean_time);
    for (int id = 0; id < tiles; id++)
      $display("FIGURE repair_cost clean tile %0d: %0d cycles from first row to verdict", id, clean_time[id]);

    foreach (targets[t]) begin
      mld_job job = env.clone_job(base);
      string label = $sformatf("repair_cost from tile %0d", targets[t]);
      longint fault_job;
      longint commit_cycle;
      int reruns;
      int later;
      $display("[tb] %0d: bit 5 of column %0d stuck from tile %0d", env.top.cycles, data_col, targets[t]);
      env.clear_repairs();
      env.top.tiles_clear();
      env.top.fault_col = data_col;
      env.top.fault_bit = 5;
      env.top.fault_value = 1'b1;
      env.top.fault_mode = 0;
      env.top.fault_from_tile = targets[t];
      sb_fault_stuck_from(data_col, 5, 1, targets[t]);
      timed_job(job, fault_job, 4);
      env.top.fault_mode = 0;
      env.top.fault_from_tile = -1;
      env.wait_cycles(2);
      env.expect_recovery($sformatf("after tile %0d", targets[t]), tbmem_rd32(job.d.s_addr + 20), 0, 1,
                          64'd1 << data_col);

      // Judge the job, then the tiles themselves
      judge_cost(label, tiles, clean_time, clean_job, fault_job, commit_cycle, reruns);
      for (int id = 0; id < targets[t] && id < tiles; id++)
        if (env.top.last_attempt(id) > 0) env.fail($sformatf("tile %0d ran again before the fault started", id));
      if (reruns > 4) env.fail($sformatf("%0d tiles ran again, more than the four slots", reruns));
      later = check_later(label, tiles, clean_time, commit_cycle);
      $display("[tb] %0d: fault from tile %0d: %0d tiles ran again, %0d later tiles ran once", env.top.cycles,
               targets[t], reruns, later);
    end
    env.clear_repairs();
  endtask

  // Cost of a transient fault in the first tile of a 256x256x256 INT8 GEMM, unlocated and located
  task test_transient_cost();
    int fault_col = 5;
    int row_counts[2] = '{4, 1};
    int tiles;
    longint clean_job;
    longint clean_time[];
    mld_job base;
    env.top.budget = 2_000_000;
    env.start_test();
    env.mem.rd_latency = 200;
    env.reg_write(REG_IRQ_ENABLE, 32'h1);
    env.clear_repairs();
    base = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT8, 256, 256, 256);
    tiles = (256 + env.tile_height(base.d) - 1) / env.tile_height(base.d) *
            ((256 + env.dcols - 1) / env.dcols);

    // Warm up the ring, then measure the job without the fault
    begin
      mld_job warm = env.clone_job(base);
      longint spent;
      timed_job(warm, spent);
    end
    env.top.tiles_clear();
    begin
      mld_job job = env.clone_job(base);
      timed_job(job, clean_job);
    end
    if (env.top.tiles_seen != tiles || env.top.reruns_seen != 0)
      env.fail($sformatf("fault-free job: %0d tiles and %0d reruns seen, expected %0d and 0",
                         env.top.tiles_seen, env.top.reruns_seen, tiles));
    clean_times(tiles, clean_time);

    // Flip bit 20 of one column in the first four result rows of tile 0, then in its first row only
    foreach (row_counts[r]) begin
      string label = $sformatf("transient_cost %0d rows", row_counts[r]);
      longint fault_job;
      longint commit_cycle;
      int reruns;
      int later;
      mld_job job = env.clone_job(base);
      $display("[tb] %0d: bit 20 of column %0d flipped in %0d rows of tile 0", env.top.cycles, fault_col,
               row_counts[r]);
      env.clear_repairs();
      env.top.tiles_clear();
      env.top.fault_col = fault_col;
      env.top.fault_bit = 20;
      env.top.fault_rows_left = row_counts[r];
      env.top.fault_mode = 2;
      sb_fault_flip(fault_col, 20, row_counts[r]);
      timed_job(job, fault_job);
      if (job.st[5] != 1 || job.st[10] != 1)
        env.fail($sformatf("%s: the model predicts %0d retries and %0d transients, expected 1 and 1", label,
                           job.st[5], job.st[10]));
      if (env.top.fault_rows_left != 0)
        env.fail($sformatf("%s: %0d flipped rows never came", label, env.top.fault_rows_left));
      env.top.fault_mode = 0;
      env.expect_recovery($sformatf("after %0d flipped rows", row_counts[r]), 1, 1, 0, 0);
      if (env.top.reruns_seen != 1)
        env.fail($sformatf("%s: %0d reruns issued, expected 1", label, env.top.reruns_seen));
      if (env.top.last_attempt(0) < 1) env.fail($sformatf("%s: tile 0 never ran again", label));

      // Judge the job, then the later tiles
      judge_cost(label, tiles, clean_time, clean_job, fault_job, commit_cycle, reruns);
      later = check_later(label, tiles, clean_time, commit_cycle);
      $display("[tb] %0d: %s: first verdict class %0d, %0d later tiles ran once", env.top.cycles, label,
               env.top.verdict_class[0][0], later);
    end
  endtask

  // Run a job that must end fatal and check that nothing of it was written
  task run_fatal_unwritten(mld_job job, string what);
    longint written;
    env.run_fatal(job, what);
    written = tbmem_written_bytes(job.d.c_addr, job.d.c_addr + c_bytes(job.d));
    if (written != 0) env.fail($sformatf("%s: %0d bytes of the failing tile were written", what, written));
  endtask

  // Every recovery path on one array: transient, remap, spare, narrowed map, fatal
  task test_rcv_paths();
    int dcols = env.dcols;
    int spare = dcols + 2;
    int col_a = 2;
    int col_c = dcols - 2;
    int retries;
    env.top.budget = 10_000_000;
    env.start_test();
    env.mem.set_random(90, 5, 1);
    env.clear_repairs();

    // Flip bit 20 of the checksum column in one row of the first tile
    $display("[tb] %0d: transient in the checksum column %0d", env.top.cycles, dcols);
    env.top.fault_col = dcols;
    env.top.fault_bit = 20;
    env.top.fault_rows_left = 1;
    env.top.fault_mode = 2;
    sb_fault_flip(dcols, 20, 1);
    begin
      mld_job job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 64, 2 * dcols + 1, 56);
      env.run_faulty(job);
      if (job.st[5] != 1 || job.st[10] != 1)
        env.fail($sformatf("checksum transient: the model predicts %0d retries and %0d transients", job.st[5],
                           job.st[10]));
    end
    if (env.top.fault_rows_left != 0) env.fail("the flipped checksum row never came");
    env.top.fault_mode = 0;
    env.expect_recovery("after the checksum transient", 1, 1, 0, 0);
    env.clear_repairs();

    // Commit a data column, so that the spare takes the one-place shift
    $display("[tb] %0d: permanent data column %0d", env.top.cycles, col_a);
    env.stuck(col_a, 5, 1);
    sb_fault_stuck_from(col_a, 5, 1, 0);
    begin
      mld_job job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 96, 3 * dcols + 2, 48);
      env.run_faulty(job, 4);
      env.expect_recovery("after the data column", tbmem_rd32(job.d.s_addr + 20), 0, 1, 64'd1 << col_a);
    end

    // A stuck spare after the remap is the second column, and the job goes on at DCOLS-1
    //
    // The spare then computes the magnitude column, which in INT mode is checked only on its weight
    // check row. That sum stays below 2^20, so bit 20 stuck at 1 shows on every run, and bit 5 may not.
    $display("[tb] %0d: spare column %0d stuck after the remap", env.top.cycles, spare);
    env.stuck(spare, 20, 1);
    sb_fault_stuck(spare, 20, 1);
    begin
      mld_job job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT8, 64, 3 * dcols + 5, 48);
      env.reg_value(REG_CNT_RETRIES, retries);
      env.run_faulty(job, 4);
      if (env.model_map(job) != ((64'd1 << col_a) | (64'd1 << spare)))
        env.fail($sformatf("the model commits 0x%0h", env.model_map(job)));
    end
    env.reg_expect("CNT_REPAIRS after the spare", REG_CNT_REPAIRS, 2);
    env.reg_expect("CNT_TRANSIENT after the spare", REG_CNT_TRANSIENT, 0);
    env.expect_map("after the spare", (64'd1 << col_a) | (64'd1 << spare));
    if (env.stripe_width() != dcols - 1) env.fail("the testbench does not see a narrowed map");

    // Run a BF16 job on the narrowed map without a retry
    sb_fault_stuck(spare, 20, 1);
    begin
      mld_job job = env.make_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, 48, 2 * dcols + 3, 64, GEN_RANDOM, 100);
      env.reg_value(REG_CNT_RETRIES, retries);
      env.run_faulty(job);
      env.reg_expect("CNT_RETRIES on the narrowed map", REG_CNT_RETRIES, retries);
    end

    // A third column gets its witness run on the same map, then goes fatal
    $display("[tb] %0d: third permanent column %0d", env.top.cycles, col_c);
    env.stuck(col_c, 5, 1);
    sb_fault_clear();
    sb_fault_stuck(col_c, 5, 1);
    begin
      mld_job job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 40, dcols - 1, 40);
      run_fatal_unwritten(job, "third column");
      if (tbmem_rd32(job.d.s_addr + 20) < 1)
        env.fail("the third column went fatal without its witness run (status word 5 is 0)");
      env.expect_map("after the third column", (64'd1 << col_a) | (64'd1 << spare));
      env.reg_expect("CNT_REPAIRS after the third column", REG_CNT_REPAIRS, 2);
    end
    env.restart();

    // A lane mismatch on every tile end cannot be located
    $display("[tb] %0d: lane mismatch on every tile end", env.top.cycles);
    env.top.lane_bad_left = -1;
    begin
      mld_job job = env.make_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, 30, dcols, 30);
      run_fatal_unwritten(job, "unlocatable fault");
      if (env.top.lane_bad_hits < 2) env.fail($sformatf("only %0d tile ends forced", env.top.lane_bad_hits));
      env.reg_expect("CNT_TRANSIENT after the unlocatable fault", REG_CNT_TRANSIENT, 0);
      env.expect_map("after the unlocatable fault", 0);
    end
    env.restart();

    // A spare stuck while it is the mirror is committed after two failing tiles, with no retry
    $display("[tb] %0d: spare column %0d stuck as the mirror", env.top.cycles, spare);
    env.stuck(spare, 20, 1);
    sb_fault_stuck(spare, 20, 1);
    begin
      mld_job job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 64, 3 * dcols, 64);
      env.run_faulty(job);
      if (env.model_map(job) != 64'd1 << spare) env.fail($sformatf("the model commits 0x%0h", env.model_map(job)));
    end
    env.expect_recovery("after the mirror", 0, 0, 1, 64'd1 << spare);
    env.stuck_clear();
    sb_fault_clear();
    env.wait_cycles(2);
    env.clear_repairs();
  endtask

  // Convolutions with a kernel row that meets only padding in some tiles
  //
  // With a 3x1 kernel, dilation 2 and padding 2, kernel row 0 reads input row oy-2 and kernel row 2
  // reads oy+2. At the reduced size these jobs get one or two output rows per tile, so in the first
  // and the last tile one kernel row, a whole pass of K, reads padding only. A fatal job leaves the
  // engine dead until reset, so only the first failing job is seen.
  task test_conv_pad_pass();
    mld_top_conv conv = new(env);
    mld_win_job jobs[$];
    env.top.budget = 4_000_000;
    env.start_test();
    env.mem.set_random(80, 10, 1);
    jobs.push_back(conv.make_window(OP_CONV, FMT_INT8, OFMT_INT32, 34, 16, 30, 8, 3, 1, 1, 1, 2, 1, 2, 2, 0, 0));
    jobs.push_back(conv.make_window(OP_CONV, FMT_INT8, OFMT_INT8, 34, 16, 30, 8, 3, 1, 1, 1, 2, 1, 2, 2, 0, 0));
    jobs.push_back(conv.make_window(OP_CONV, FMT_E4M3, OFMT_FP32, 34, 16, 30, 8, 3, 1, 1, 1, 2, 1, 2, 2, 0, 0));
    jobs.push_back(conv.make_window(OP_CONV, FMT_BF16, OFMT_FP32, 34, 16, 30, 8, 3, 1, 1, 1, 2, 1, 2, 2, 0, 0));
    foreach (jobs[i]) begin
      $display("[tb] %0d: convolution %0d of %0d", env.top.cycles, i + 1, jobs.size());
      conv.run_window(jobs[i]);
    end
  endtask

  // Bit 5 of the spare stuck after a one-column remap
  //
  // The spare then computes the magnitude column, which in INT mode is checked only on its weight check row,
  // so the stuck bit shows on the runs whose check value has bit 5 clear. Excluding the spare would narrow the
  // map, so its diagnosis repeats the failed run on its own map, where the bit shows again.
  task test_rcv_spare_bit5();
    int dcols = env.dcols;
    int spare = dcols + 2;
    int col_a = 2;
    longint map;
    env.top.budget = 10_000_000;
    env.start_test();
    env.mem.set_random(90, 5, 1);
    env.clear_repairs();

    // Commit a data column, so that the spare takes the one-place shift
    $display("[tb] %0d: permanent data column %0d", env.top.cycles, col_a);
    env.stuck(col_a, 5, 1);
    sb_fault_stuck_from(col_a, 5, 1, 0);
    begin
      mld_job job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 96, 3 * dcols + 2, 48);
      env.run_faulty(job, 4);
      env.expect_recovery("after the data column", tbmem_rd32(job.d.s_addr + 20), 0, 1, 64'd1 << col_a);
    end

    // Stick bit 5 of the spare and run the job of the known full-size case
    $display("[tb] %0d: bit 5 of spare column %0d stuck at 1 after the remap", env.top.cycles, spare);
    env.stuck(spare, 5, 1);
    sb_fault_stuck(spare, 5, 1);
    begin
      mld_job job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT8, 64, 3 * dcols + 5, 48);
      env.run_faulty(job, 4);
      map = env.model_map(job);
      $display("[tb] %0d: the model commits 0x%0h with %0d retries and %0d transients", env.top.cycles, map,
               job.st[5], job.st[10]);
      if (map != ((64'd1 << col_a) | (64'd1 << spare))) env.fail($sformatf("the model commits 0x%0h", map));
    end
    env.expect_map("after the spare", (64'd1 << col_a) | (64'd1 << spare));
    env.reg_expect("CNT_REPAIRS after the spare", REG_CNT_REPAIRS, 2);
    env.reg_expect("CNT_TRANSIENT after the spare", REG_CNT_TRANSIENT, 0);
  endtask

  task run_named(string name);
    case (name)
      "repair_cost": test_repair_cost();
      "transient_cost": test_transient_cost();
      "rcv_paths": test_rcv_paths();
      "rcv_spare_bit5": test_rcv_spare_bit5();
      "conv_pad_pass": test_conv_pad_pass();
      default: env.fail($sformatf("unknown recovery test %s", name));
    endcase
  endtask
endclass
