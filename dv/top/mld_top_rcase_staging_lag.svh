// Store staging beats behind the banks
package mld_top_rcase_staging_lag_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;
  import mld_top_random_pkg::*;

  class mld_top_rcase_staging_lag extends mld_top_random;
    function new(mld_top_tests env);
      super.new(env);
    endfunction

    // Run the named case, or leave found clear for a name of another group
    static task run(mld_top_tests env, string name, output bit found);
      mld_top_rcase_staging_lag test = new(env);
      found = 1;
      case (name)
        "rand_staging_lag_pool": test.staging_lag_pool();
        default: found = 0;
      endcase
    endtask

    // Start a case with the memory timing of its seed
    task start(int ready, int gap, bit mix, int latency, int jitter, int write_latency);
      env.top.budget = 3_000_000;
      env.allow_alarms = 1;
      env.start_test(8);
      env.reg_write(REG_IRQ_ENABLE, 32'hF);
      env.mem.set_random(ready, gap, mix);
      env.mem.rd_latency = latency;
      env.mem.rd_jitter = jitter;
      env.mem.wr_latency = write_latency;
    endtask

    // Build a window job with every field given
    function mld_rand_job window(int op, int fmt, int ofmt, int h, int w, int c, int co, int kh, int kw, int sh,
                                 int sw, int dh, int dw, int pt, int pb, int pl, int pr);
      mld_rand_job r = new();
      r.wj = conv.make_window(op, fmt, ofmt, h, w, c, co, kh, kw, sh, sw, dh, dw, pt, pb, pl, pr);
      r.wj.job.expect_code = -1;
      return r;
    endfunction

    // Build a GEMM job with fresh operands
    function mld_rand_job gemm(int fmt_a, int fmt_b, int ofmt, int m, int n, int k);
      mld_rand_job r = new();
      r.wj = new();
      r.wj.op = OP_GEMM;
      r.wj.job = env.make_gemm(fmt_a, fmt_b, ofmt, m, n, k);
      r.wj.job.expect_code = -1;
      return r;
    endfunction

    // Run jobs in one doorbell
    task run_pair(mld_rand_job first, mld_rand_job second);
      mld_rand_job batch[$];
      first.number = jobs_done;
      second.number = jobs_done + 1;
      batch.push_back(first);
      batch.push_back(second);
      $display("[rand] %0d: batch of 2 jobs", env.top.cycles);
      run_batch(batch);
      jobs_done += 2;
    endtask

    // Run a GEMM with one stuck result bit, so that its column is committed, and check the fault map
    task run_stuck(string what, mld_rand_job r, int column, int bit_index, bit value);
      longint map;
      env.stuck(column, bit_index, value);
      sb_fault_stuck(column, bit_index, value);
      r.retries_max = 4;
      r.wj.job.unchecked_words |= 1 << 5;
      run_case(what, r);
      map = {32'(r.wj.job.st[14]), 32'(r.wj.job.st[13])};
      env.expect_map(what, map);
      env.stuck_clear();
      sb_fault_clear();
    endtask

    // Run the two pooling jobs of the seeds several times
    task run_pools(int rounds);
      int ready_pcts[3] = '{92, 80, 60};
      for (int round = 0; round < rounds; round++) begin
        env.mem.w_ready_pct = ready_pcts[round % 3];
        $display("[rand] %0d: W READY %0d%%", env.top.cycles, env.mem.w_ready_pct);
        run_case("E4M3 max pooling 3x38x38, kernel 2x1, stride 1,7, padding 1,0,0,0",
                 window(OP_MAXPOOL, FMT_E4M3, OFMT_E4M3, 3, 38, 38, 0, 2, 1, 1, 7, 1, 1, 1, 0, 0, 0));
        run_case("INT8 max pooling 34x17x17, kernel 2x1, stride 1,3, dilation 6,4, padding 5,4,0,1",
                 window(OP_MAXPOOL, FMT_INT8, OFMT_INT8, 34, 17, 17, 0, 2, 1, 1, 3, 6, 4, 5, 4, 0, 1));
        run_case("INT8 GEMM 24x94x38 to INT32", gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 24, 94, 38));
      end
    endtask

    // The pooling jobs of seeds 6416 and 6437 after one and then two columns were committed, with the memory
    // timing of seed 6416. Both seeds had committed columns, so the pooling stores were cut into narrowed
    // and tail runs. W READY is also taken lower at random, so that staging beats back up into the banks.
    task staging_lag_pool();
      start(92, 12, 1, 247, 2, 24);
      run_stuck("INT8 GEMM 46x19x246, bit 5 of physical column 5 stuck at 1",
                gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 46, 19, 246), 5, 5, 1);
      run_pools(3);
      run_stuck("INT8 GEMM 32x19x103, bit 5 of physical column 3 stuck at 1",
                gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 32, 19, 103), 3, 5, 1);
      run_pools(3);
    endtask
  endclass
endpackage
