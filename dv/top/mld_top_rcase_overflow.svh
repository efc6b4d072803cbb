// Results driven to infinity, by an overflow or by a stuck bit
package mld_top_rcase_overflow_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;
  import mld_top_random_pkg::*;

  class mld_top_rcase_overflow extends mld_top_random;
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

    // Commit one column through a stuck bit on an INT8 GEMM, as seed 1729 job 10 did, and keep the map
    task commit_column(int column);
      mld_rand_job r = new();
      string what = $sformatf("INT8 GEMM 40x%0dx200, bit 5 of physical column %0d stuck at 1", 2 * env.dcols, column);
      longint map;
      r.wj = new();
      r.wj.op = OP_GEMM;
      r.wj.job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 40, 2 * env.dcols, 200);
      r.wj.job.expect_code = -1;
      env.stuck(column, 5, 1);
      sb_fault_stuck(column, 5, 1);
      r.retries_max = 4;
      r.wj.job.unchecked_words |= 1 << 5;
      run_case(what, r);
      map = {32'(r.wj.job.st[14]), 32'(r.wj.job.st[13])};
      env.expect_map("after the stuck column", map);
      if (map != 64'd1 << column) env.fail($sformatf("the model commits map 0x%0h, not column %0d", map, column));
      env.stuck_clear();
      sb_fault_clear();
    endtask

    // Run seed 1729 job 12's GEMM shape, BF16 to E4M3 with ReLU and a residual, whose row of 64 meets a
    // column of 2^120 in the last M-tile
    task run_overflow(string what, int k);
      mld_rand_job r = new();
      int m = 37;
      int n = env.dcols + 2;
      int row = m - 3;
      int col = env.dcols / 2 - 1;
      int big = env.spm_kib == 64 ? 32'h7C80 : 32'h7B80;
      longint map;
      r.wj = new();
      r.wj.op = OP_GEMM;
      r.wj.job = env.make_gemm(FMT_BF16, FMT_BF16, OFMT_E4M3, m, n, k);
      r.wj.job.expect_code = -1;
      r.wj.job.d.relu = 1;
      tbgen_params(r.wj.job.d.p_addr, n, 1, 0);
      conv.add_residual(r.wj);

      // Place the overflow as the random test does. The reduced build caps K at 128, so its column is 2^122 to
      // make the weight check row overflow as K 661 does with 2^120.
      for (int kk = 0; kk < k; kk++) begin
        tbgen_element(r.wj.job.d.b_addr, FMT_BF16, k, kk, col, big);
        tbgen_element(r.wj.job.d.a_addr, FMT_BF16, m, row, kk, 32'h4280);
      end
      what = $sformatf("%s, BF16 %0dx%0dx%0d GEMM to E4M3 with ReLU and residual, A row %0d of 64, B column %0d of 0x%04h",
                       what, m, n, k, row, col, big);
      run_case(what, r);
      report_verdicts(what);
      map = {32'(r.wj.job.st[14]), 32'(r.wj.job.st[13])};
      if (r.wj.job.model_code != ERR_FATAL) env.expect_map({"after the overflow, ", what}, map);
    endtask

    // Seed 1729 job 12 after its committed column, beside the same job on an empty map
    task overflow_committed_column();
      int column = env.dcols * 11 / 16;
      int k = env.spm_kib == 64 ? 120 : 661;
      start();
      commit_column(column);
      run_overflow($sformatf("column %0d committed", column), k);

      // Clear the map for the variant
      env.reg_write(REG_FAULT_MAP_LO, 0);
      env.reg_write(REG_FAULT_MAP_HI, 0);
      env.fmap_lo = 0;
      env.fmap_hi = 0;
      run_overflow("empty map", k);
    endtask

    // Seed 1729 jobs 10 and 12 with the seed's operands and memory timing, or job 12 alone
    task overflow_committed_replay(bit with_commit);
      mld_top_rcase_padding_fatal_pkg::mld_top_rcase_padding_fatal replayer = new(env);
      int keep[$];
      if (with_commit) keep = '{10, 12};
      else keep = '{12};
      replayer.replay(20, keep);
      report_verdicts("seed 1729 job 12");
    endtask

    // Build a one-pass BF16 GEMM to FP32 whose column holds one result of 1.0 among results of at least 2
    //
    // Column sums of A are 1024 + 4 + 2^-6 in every k, so all three digit rows are nonzero, and every result of
    // the column but row 5's already has bit 30 set. A stuck-at-1 on bit 30 then changes row 5's 1.0 to
    // infinity and nothing else, so only the non-finite rule can locate the column.
    function mld_rand_job infinity_gemm(int column);
      int m = 8;
      int k = env.rows;
      int row_codes[8] = '{16'h4480, 16'h4000, 16'h3C80, 16'h3F00, 16'h3F00, 16'h0000, 16'h3F00, 16'h3F00};
      mld_rand_job r = new();
      r.wj = new();
      r.wj.op = OP_GEMM;
      r.wj.job = env.make_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, m, env.dcols, k);
      r.wj.job.expect_code = -1;

      // Fill A by rows, with row 5 at 2^-8 in k 0 only
      for (int row = 0; row < m; row++)
        for (int kk = 0; kk < k; kk++) tbgen_element(r.wj.job.d.a_addr, FMT_BF16, m, row, kk, row_codes[row]);
      tbgen_element(r.wj.job.d.a_addr, FMT_BF16, m, 5, 0, 16'h3B80);

      // Set the column's weights to 256
      for (int kk = 0; kk < k; kk++) tbgen_element(r.wj.job.d.b_addr, FMT_BF16, k, kk, column, 16'h4380);
      return r;
    endfunction

    // A stuck bit that drives one finite result of a fault-free tile to infinity
    task stuck_infinity();
      int column = 3;
      mld_rand_job r;
      string what;
      longint map;
      start();

      // Run the job without the fault first, which must pass with no retry
      what = $sformatf("BF16 8x%0dx%0d GEMM to FP32, no stuck bit", env.dcols, env.rows);
      r = infinity_gemm(column);
      run_case(what, r);
      report_verdicts(what);
      if (r.wj.job.st[5] != 0 || r.wj.job.st[6] != 0)
        env.fail($sformatf("%s: the model gives %0d retries and %0d data exceptions", what, r.wj.job.st[5],
                           r.wj.job.st[6]));

      // Stick bit 30 of the column, show the design's finished rows and expect the commit
      what = $sformatf("BF16 8x%0dx%0d GEMM to FP32, bit 30 of physical column %0d stuck at 1", env.dcols, env.rows,
                       column);
      r = infinity_gemm(column);
      env.stuck(column, 30, 1);
      sb_fault_stuck(column, 30, 1);
      r.retries_max = 4;
      env.top.fin_show_from = env.top.cycles;
      env.top.fin_show_to = env.top.cycles + 100_000;
      run_case(what, r);
      env.top.fin_show_from = -1;
      report_verdicts(what);
      map = {32'(r.wj.job.st[14]), 32'(r.wj.job.st[13])};
      env.expect_map({"after the infinity, ", what}, map);
      if (r.wj.job.model_code != ERR_NONE || map != 64'd1 << column || r.wj.job.st[6] != 0)
        env.fail($sformatf("%s: the model ends with code 0x%02h, map 0x%0h and %0d data exceptions", what,
                           r.wj.job.model_code, map, r.wj.job.st[6]));
      env.stuck_clear();
      sb_fault_clear();
    endtask

    // Run the named case, or leave found clear for a name of another group
    static task run(mld_top_tests env, string name, output bit found);
      mld_top_rcase_overflow test = new(env);
      found = 1;
      case (name)
        "rand_overflow_committed_column": test.overflow_committed_column();
        "rand_overflow_committed_replay": test.overflow_committed_replay(1);
        "rand_overflow_replay": test.overflow_committed_replay(0);
        "rand_stuck_infinity": test.stuck_infinity();
        default: found = 0;
      endcase
    endtask
  endclass
endpackage
