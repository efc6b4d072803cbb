// Recovery corner cases

class mld_top_corner;
  localparam int ClassPass = 0;
  localparam int ClassLocated = 2;
  localparam int ClassUnlocated = 3;

  mld_top_tests env;
  bit watching;
  longint witness_verdict;
  longint witness_issue;
  longint issue_cycle[$];

  function new(mld_top_tests env);
    this.env = env;
  endfunction

  static task run(mld_top_tests env, string name);
    mld_top_corner tests = new(env);
    tests.run_named(name);
  endtask

  // Record the issue cycle of every first run and the first witness verdict of tile 0
  task watch_tiles();
    int seen = env.top.tiles_seen;
    int reruns = env.top.reruns_seen;
    int slot_tile[4] = '{default: -1};
    int slot_att[4] = '{default: 0};
    witness_verdict = -1;
    witness_issue = -1;
    issue_cycle.delete();
    watching = 1;
    fork
      begin
        while (watching) begin
          @(posedge env.top.clk);

          // Report each issue by its slot
          if (seen != env.top.tiles_seen || reruns != env.top.reruns_seen) begin
            bit shown = 0;
            foreach (slot_tile[slot])
              if (slot_tile[slot] != env.top.slot_tile[slot] || slot_att[slot] != env.top.slot_att[slot]) begin
                $display("[tb] %0d: slot %0d issues tile %0d, attempt %0d", env.top.cycles, slot,
                         env.top.slot_tile[slot], env.top.slot_att[slot]);
                if (witness_issue < 0 && env.top.slot_tile[slot] == 0 && env.top.slot_att[slot] == 1)
                  witness_issue = env.top.cycles;
                shown = 1;
              end
            if (!shown) $display("[tb] %0d: a slot issues the same tile and attempt again", env.top.cycles);
          end
          foreach (slot_tile[slot]) begin
            slot_tile[slot] = env.top.slot_tile[slot];
            slot_att[slot]  = env.top.slot_att[slot];
          end
          reruns = env.top.reruns_seen;
          while (seen < env.top.tiles_seen) begin
            issue_cycle.push_back(env.top.cycles);
            seen++;
          end
          if (witness_verdict < 0 && env.top.verdict_at[0][1] >= 0)
            witness_verdict = env.top.verdict_at[0][1];
        end
      end
    join_none
  endtask

  // Check that every element of C, padding excluded, was written
  task check_written(mld_job job);
    longint element = longint'(out_bytes(job.d.ofmt));
    longint expected = 0;
    longint written = 0;
    for (longint block = 0; block < blocks(job.d.n); block++) begin
      longint width = longint'(job.d.n) - 32 * block;
      if (width > 32) width = 32;
      for (int row = 0; row < job.d.m; row++) begin
        longint base = job.d.c_addr + ((block * job.d.m + longint'(row)) * 32) * element;
        written += tbmem_written_bytes(base, base + width * element);
        expected += width * element;
      end
    end
    $display("[tb] %0d: job %0d: %0d of %0d C element bytes written", env.top.cycles, job.index, written,
             expected);
    if (written != expected) env.fail($sformatf("job %0d: %0d of %0d C element bytes written", job.index,
                                                written, expected));
  endtask

  // Show the runs of every tile
  task show_runs(int tiles);
    for (int id = 0; id < tiles; id++)
      for (int attempt = 0; attempt < 3; attempt++)
        if (env.top.verdict_at[id][attempt] >= 0)
          $display("[tb] tile %0d attempt %0d: first row %0d, verdict %0d, class %0d", id, attempt,
                   env.top.first_row[id][attempt], env.top.verdict_at[id][attempt],
                   env.top.verdict_class[id][attempt]);
  endtask

  // Check every register against its reset value in doc/interface.rst
  task expect_reset_values(string when);
    logic [31:0] build = {16'(env.spm_kib), 8'(env.dcols), 8'(env.rows)};
    env.reg_expect({"ID ", when}, REG_ID, 32'h4D4C_4430);
    env.reg_expect({"VERSION ", when}, REG_VERSION, 32'h0001_0000);
    env.reg_expect({"BUILD ", when}, REG_BUILD, build);
    env.reg_expect({"CTRL ", when}, REG_CTRL, 0);
    env.reg_expect({"STATUS ", when}, REG_STATUS, 0);
    env.reg_expect({"RING_BASE_LO ", when}, REG_RING_BASE_LO, 0);
    env.reg_expect({"RING_BASE_HI ", when}, REG_RING_BASE_HI, 0);
    env.reg_expect({"RING_SIZE ", when}, REG_RING_SIZE, 0);
    env.reg_expect({"RING_HEAD ", when}, REG_RING_HEAD, 0);
    env.reg_expect({"RING_TAIL ", when}, REG_RING_TAIL, 0);
    env.reg_expect({"IRQ_STATUS ", when}, REG_IRQ_STATUS, 0);
    env.reg_expect({"IRQ_ENABLE ", when}, REG_IRQ_ENABLE, 0);
    env.reg_expect({"ERR_CODE ", when}, REG_ERR_CODE, 0);
    env.reg_expect({"ERR_ADDR_LO ", when}, REG_ERR_ADDR_LO, 0);
    env.reg_expect({"ERR_ADDR_HI ", when}, REG_ERR_ADDR_HI, 0);
    env.reg_expect({"ERR_INDEX ", when}, REG_ERR_INDEX, 0);
    env.reg_expect({"FAULT_MAP_LO ", when}, REG_FAULT_MAP_LO, 0);
    env.reg_expect({"FAULT_MAP_HI ", when}, REG_FAULT_MAP_HI, 0);
    env.reg_expect({"KAPPA ", when}, REG_KAPPA, 0);
    env.reg_expect({"NTERM ", when}, REG_NTERM, 0);
    env.reg_expect({"CNT_TILES ", when}, REG_CNT_TILES, 0);
    env.reg_expect({"CNT_RETRIES ", when}, REG_CNT_RETRIES, 0);
    env.reg_expect({"CNT_TRANSIENT ", when}, REG_CNT_TRANSIENT, 0);
    env.reg_expect({"CNT_REPAIRS ", when}, REG_CNT_REPAIRS, 0);
    env.reg_expect({"CNT_DATAEXC ", when}, REG_CNT_DATAEXC, 0);
    env.reg_expect({"CNT_ECC ", when}, REG_CNT_ECC, 0);
    env.reg_expect({"WDOG_DEFAULT ", when}, REG_WDOG_DEFAULT, 32'h0010_0000);
    env.reg_expect({"SAF_CAUSE ", when}, REG_SAF_CAUSE, 0);
    env.reg_expect({"SAF_CAUSE_HI ", when}, REG_SAF_CAUSE_HI, 0);
  endtask

  // Two data columns stuck from the first tile of one job with an empty map
  task test_two_columns();
    int col_a = 2;
    int col_b = 5;
    longint map = (64'd1 << col_a) | (64'd1 << col_b);
    int tiles;
    int failed_first = 0;
    int retries;
    mld_job job;
    env.top.budget = 1_000_000;
    env.start_test();
    env.mem.set_random(90, 5, 1);
    env.clear_repairs();
    env.top.tiles_clear();

    // Stick both columns in the design and in the model
    $display("[tb] %0d: bit 5 of column %0d and bit 20 of column %0d stuck at 1", env.top.cycles, col_a, col_b);
    env.stuck(col_a, 5, 1);
    env.stuck(col_b, 20, 1);
    sb_fault_stuck_from(col_a, 5, 1, 0);
    sb_fault_stuck(col_b, 20, 1);

    // Run the job and collect the tile runs
    job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT8, 96, 3 * env.dcols + 2, 48);
    watch_tiles();
    env.run_faulty(job, 4);
    watching = 0;
    tiles = (job.d.m + env.tile_height(job.d) - 1) / env.tile_height(job.d) *
            ((job.d.n + env.dcols - 1) / env.dcols);
    $display("[tb] %0d: %0d tiles, %0d first runs and %0d reruns issued", env.top.cycles, tiles,
             env.top.tiles_seen, env.top.reruns_seen);
    $display("[tb] %0d: model: %0d retries, %0d repairs, map 0x%0h", env.top.cycles, job.st[5], job.st[11],
             env.model_map(job));

    show_runs(tiles);

    // Check the model against the specification first
    if (env.model_map(job) != map)
      env.fail($sformatf("the model commits 0x%0h, expected 0x%0h", env.model_map(job), map));
    if (job.st[11] != 2) env.fail($sformatf("the model counts %0d repairs, expected 2", job.st[11]));
    if (job.st[10] != 0) env.fail($sformatf("the model counts %0d transients, expected 0", job.st[10]));

    // Check tile 0: located, its own-map witness run located again, then a pass on the narrowed map
    //
    // Excluding both columns would narrow the map, so the witness run repeats the failed run on its own map.
    if (env.top.verdict_class[0][0] != ClassLocated)
      env.fail($sformatf("tile 0 first run: class %0d, expected located", env.top.verdict_class[0][0]));
    if (env.top.last_attempt(0) != 2)
      env.fail($sformatf("tile 0 ran to attempt %0d, expected its own-map witness run and one narrowed run",
                         env.top.last_attempt(0)));
    else if (env.top.verdict_class[0][1] != ClassLocated)
      env.fail($sformatf("tile 0 own-map witness run: class %0d, expected located", env.top.verdict_class[0][1]));
    else if (env.top.verdict_class[0][2] != ClassPass)
      env.fail($sformatf("tile 0 narrowed run: class %0d, expected pass", env.top.verdict_class[0][2]));
    if (job.st[5] != 2) env.fail($sformatf("the model counts %0d retries, expected 2", job.st[5]));
    if (witness_verdict < 0) env.fail("no witness verdict seen for tile 0");
    $display("[tb] %0d: tile 0 failed verdict at %0d, witness verdict at %0d", env.top.cycles,
             env.top.verdict_at[0][0], witness_verdict);

    // Check that only tiles decided before the commit failed, each with one plain retry
    for (int id = 1; id < tiles; id++) begin
      int verdict = env.top.verdict_class[id][0];
      if (env.top.verdict_at[id][0] < 0) begin
        env.fail($sformatf("tile %0d: no first verdict seen", id));
        continue;
      end
      if (env.top.last_attempt(id) > 1) env.fail($sformatf("tile %0d ran a third time", id));
      if (verdict != ClassLocated && verdict != ClassUnlocated) continue;
      failed_first++;
      $display("[tb] %0d: tile %0d failed its first run at %0d (class %0d)", env.top.cycles, id,
               env.top.verdict_at[id][0], verdict);
      if (witness_verdict >= 0 && env.top.verdict_at[id][0] > witness_verdict)
        env.fail($sformatf("tile %0d failed at %0d, after both columns were committed at %0d", id,
                           env.top.verdict_at[id][0], witness_verdict));
      if (env.top.last_attempt(id) != 1) env.fail($sformatf("tile %0d failed and was not retried", id));
    end

    // Check that no new tile was issued on the narrowed map while the diagnosis ran
    //
    // The monitor sees the handshake with mld_feed, not the load of the issue register. A tile loaded
    // before the failed verdict can therefore be taken after it, but only one, and before the retry.
    begin
      int held = 0;
      if (witness_issue < 0) env.fail("no witness retry of tile 0 seen");
      foreach (issue_cycle[i]) begin
        if (issue_cycle[i] <= env.top.verdict_at[0][0] || witness_verdict < 0 ||
            issue_cycle[i] >= witness_verdict)
          continue;
        if (witness_issue >= 0 && issue_cycle[i] < witness_issue && held == 0) begin
          held++;
          $display("[tb] %0d: a new tile taken at %0d, held in the issue register since before the verdict",
                   env.top.cycles, issue_cycle[i]);
          continue;
        end
        env.fail($sformatf("a new tile was issued at %0d, during the diagnosis (verdict %0d, retry %0d, %s %0d)",
                           issue_cycle[i], env.top.verdict_at[0][0], witness_issue, "witness verdict",
                           witness_verdict));
      end
    end

    // Check the counters and the map
    retries = tbmem_rd32(job.d.s_addr + 20);
    if (retries != 2 + failed_first)
      env.fail($sformatf("status word 5 gives %0d retries, expected 2 for tile 0 plus %0d plain retries",
                         retries, failed_first));
    env.expect_recovery("after two columns in one tile", 2 + failed_first, 0, 2, map);
    env.reg_expect("STATUS after two columns in one tile", REG_STATUS, 0);
    check_written(job);

    env.stuck_clear();
    sb_fault_clear();
    env.wait_cycles(2);
    env.clear_repairs();
  endtask

  // Reset as soon as the first rerun of a failed tile is issued
  task test_reset_recover();
    int col = 2;
    int first_tile = 3;
    longint start;
    longint reset_at;
    longint written;
    mld_job job;
    env.top.budget = 1_000_000;
    env.start_test();
    env.mem.set_random(90, 5, 1);
    env.clear_repairs();
    env.top.tiles_clear();

    // Stick one column from a later tile, so that earlier tiles are stored, and wait for the rerun
    $display("[tb] %0d: bit 5 of column %0d stuck at 1 from tile %0d", env.top.cycles, col, first_tile);
    env.top.fault_col = col;
    env.top.fault_bit = 5;
    env.top.fault_value = 1'b1;
    env.top.fault_mode = 0;
    env.top.fault_from_tile = first_tile;
    sb_fault_stuck_from(col, 5, 1, first_tile);
    job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT8, 96, 4 * env.dcols, 48);
    env.submit(job);
    start = env.top.cycles;
    while (!(env.top.reruns_seen > 0 || env.top.cycles - start > 200_000)) @(posedge env.top.clk);
    if (env.top.reruns_seen == 0) begin
      env.fail("no rerun issued within 200,000 cycles");
      return;
    end

    // Reset the engine in the middle of the corrective run
    reset_at = env.top.cycles;
    $display("[tb] %0d: rerun issued (tile %0d failed at %0d), resetting", reset_at, first_tile,
             env.top.verdict_at[first_tile][0]);
    if (env.top.verdict_class[first_tile][0] != ClassLocated)
      env.fail($sformatf("tile %0d: class %0d, expected located", first_tile,
                         env.top.verdict_class[first_tile][0]));
    env.apply_reset(4);
    expect_reset_values("after the reset");

    // Check every C byte holds its old value or the model's
    written = tbmem_written_bytes(job.d.c_addr, job.d.c_addr + c_bytes(job.d));
    $display("[tb] %0d: %0d of %0d C bytes written before the reset", env.top.cycles, written, c_bytes(job.d));
    if (written == 0) env.fail("no C byte was stored before the reset, so the check below sees nothing");
    if (sb_partial_check(job.handle) != 0) env.fail("the interrupted job wrote bytes that are not results");
    sb_accept_outputs(job.handle, 0);
    sb_release(job.handle);

    // Run a fresh job with the column stuck from its first tile
    env.top.fault_mode = 0;
    env.top.fault_from_tile = -1;
    env.stuck(col, 5, 1);
    env.ring_setup(8);
    sb_fault_stuck(col, 5, 1);
    begin
      mld_job again = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT8, 96, 3 * env.dcols + 2, 48);
      env.run_faulty(again, 4);
      if (env.model_map(again) != 64'd1 << col)
        env.fail($sformatf("the model commits 0x%0h", env.model_map(again)));
      env.expect_recovery("after the fresh job", tbmem_rd32(again.d.s_addr + 20), 0, 1, 64'd1 << col);
    end

    // Run a clean job on the repaired map
    env.stuck_clear();
    sb_fault_clear();
    env.wait_cycles(2);
    begin
      mld_job clean = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 40, 2 * env.dcols + 3, 40);
      env.run_job(clean);
    end
    env.clear_repairs();
  endtask

  task run_named(string name);
    case (name)
      "two_columns": test_two_columns();
      "reset_recover": test_reset_recover();
      default: env.fail($sformatf("unknown corner test %s", name));
    endcase
  endtask
endclass
