// Stuck columns past a tail stripe
package mld_top_rcase_tail_column_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;
  import mld_top_random_pkg::*;

  class mld_top_rcase_tail_column extends mld_top_random;
    function new(mld_top_tests env);
      super.new(env);
    endfunction

    task start();
      env.top.budget = 3_000_000;
      env.allow_alarms = 1;
      env.start_test(8);
      env.reg_write(REG_IRQ_ENABLE, 32'hF);
      env.mem.set_random(80, 10, 1);
    endtask

    // Print the design's verdict of every run of the last job's tiles
    function void report_verdicts(string what);
      for (int id = 0; id < env.top.TileMax; id++)
        for (int attempt = 0; attempt < 3; attempt++)
          if (env.top.verdict_at[id][attempt] >= 0)
            $display("[rand] %s: tile %0d run %0d verdict class %0d at cycle %0d", what, id, attempt,
                     env.top.verdict_class[id][attempt], env.top.verdict_at[id][attempt]);
    endfunction

    // Check the threshold registers of the last FP tile against the model
    task expect_threshold(string what, mld_rand_job r);
      env.reg_expect({"KAPPA after ", what}, REG_KAPPA, r.wj.job.st[8]);
      env.reg_expect({"NTERM after ", what}, REG_NTERM, r.wj.job.st[9]);
    endtask

    // Run a GEMM of seed 1703 job 12's shape with one stuck bit, then clear the bit and the map
    task run_stuck(int n, int column, int bit_index);
      mld_rand_job r = new();
      longint map;
      string what = $sformatf("E5M2 by E4M3 20x%0dx216 GEMM to BF16, bit %0d of physical column %0d stuck at 1", n,
                              bit_index, column);
      r.wj = new();
      r.wj.op = OP_GEMM;
      r.wj.job = env.make_gemm(FMT_E5M2, FMT_E4M3, OFMT_BF16, 20, n, 216);
      r.wj.job.expect_code = -1;
      env.stuck(column, bit_index, 1);
      sb_fault_stuck(column, bit_index, 1);
      r.retries_max = 4;
      r.wj.job.unchecked_words |= 1 << 5;
      run_case(what, r);
      report_verdicts(what);
      expect_threshold(what, r);

      // Check the model's map, then start the next case from an empty map
      map = {32'(r.wj.job.st[14]), 32'(r.wj.job.st[13])};
      if (r.wj.job.model_code != ERR_FATAL) env.expect_map("after the stuck column", map);
      env.stuck_clear();
      sb_fault_clear();
      env.reg_write(REG_FAULT_MAP_LO, 0);
      env.reg_write(REG_FAULT_MAP_HI, 0);
      env.fmap_lo = 0;
      env.fmap_hi = 0;
    endtask

    // Stuck bit 5 in a column past the valid columns of the tail stripe, as in seed 1703 job 12, beside the same
    // column in a job with no tail stripe and a column that is valid in every stripe
    task stuck_tail_column();
      int tail = env.dcols * 7 / 16;
      int column = env.dcols * 5 / 8;
      start();
      run_stuck(3 * env.dcols + tail, column, 5);
      run_stuck(4 * env.dcols, column, 5);
      run_stuck(3 * env.dcols + tail, 2, 5);
    endtask

    // Seed 1703 job 12 alone, with the seed's operands and memory timing
    task stuck_tail_column_replay();
      mld_top_rcase_padding_fatal_pkg::mld_top_rcase_padding_fatal replayer = new(env);
      int keep[$] = '{12};
      int k = 216;
      int depth = 32;
      int passes = (k + env.rows - 1) / env.rows;
      int base = 4 * (k + passes) + 2 * ((depth + 3) / 4) + 8;
      replayer.replay(20, keep);
      report_verdicts("seed 1703 job 12");

      // Expect the threshold of the tail tile from the checker's rule, 20 rows taken as 32
      env.reg_expect("KAPPA after job 12", REG_KAPPA, base + (base >> 4) + 1);
      env.reg_expect("NTERM after job 12", REG_NTERM, base + (k * (depth + 3) + 1) / 2);
    endtask

    // Run the named case, or leave found clear for a name of another group
    static task run(mld_top_tests env, string name, output bit found);
      mld_top_rcase_tail_column test = new(env);
      found = 1;
      case (name)
        "rand_stuck_tail_column": test.stuck_tail_column();
        "rand_stuck_tail_column_replay": test.stuck_tail_column_replay();
        default: found = 0;
      endcase
    endtask
  endclass
endpackage
