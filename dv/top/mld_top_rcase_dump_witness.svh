// Dump spacing and witness runs on committed columns
package mld_top_rcase_dump_witness_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;
  import mld_top_random_pkg::*;

  class mld_top_rcase_dump_witness extends mld_top_random;
    function new(mld_top_tests env);
      super.new(env);
    endfunction

    function mld_rand_job dump_gemm(int fmt_a, int fmt_b, int ofmt, int m, int n, int k);
      mld_rand_job r = new();
      r.wj = new();
      r.wj.op = OP_GEMM;
      r.wj.job = env.make_gemm(fmt_a, fmt_b, ofmt, m, n, k);
      env.enable_dump(r.wj.job);
      return r;
    endfunction

    // Dumped tiles that follow each other faster than a dump is read out
    task dump_spacing();
      mld_rand_job r;
      env.top.budget = 3_000_000;
      env.allow_alarms = 1;
      env.start_test(8);
      env.reg_write(REG_IRQ_ENABLE, 32'hF);
      env.mem.set_random(80, 10, 1);

      // Run one pass per tile
      r = dump_gemm(FMT_BF16, FMT_BF16, OFMT_E4M3, 194, 8, 6);
      tbgen_params(r.wj.job.d.p_addr, 8, 1, 0);
      run_case("BF16 194x8x6 GEMM to E4M3 with the dump", r);
      run_case("INT8 96x16x8 GEMM to INT8 with the dump", dump_gemm(FMT_INT8, FMT_INT8, OFMT_INT8, 96, 16, 8));

      // Run two passes per tile, with a NaN in A
      r = dump_gemm(FMT_E5M2, FMT_E5M2, OFMT_BF16, 17, 34, 16);
      tbgen_element(r.wj.job.d.a_addr, FMT_E5M2, 17, 5, 9, tbgen_nan_code(FMT_E5M2));
      run_case("E5M2 17x34x16 GEMM to BF16 with the dump and a NaN in A", r);

      // Run five passes per tile, slower than the dump
      r = dump_gemm(FMT_BF16, FMT_BF16, OFMT_E4M3, 194, 8, 38);
      tbgen_params(r.wj.job.d.p_addr, 8, 1, 0);
      run_case("BF16 194x8x38 GEMM to E4M3 with the dump", r);
    endtask

    // A stuck column of logical column DCOLS-1 beside a committed column
    //
    // With column DCOLS-2 committed, physical column DCOLS computes logical column DCOLS-1. Excluding it
    // would narrow the map, so the diagnosis repeats the failed run on its own map, where the column fails
    // its role check again. It is committed without a transient, and the tile runs again narrowed at ATT 2.
    task witness_past_ncols();
      int dcols = env.dcols;
      int col_a = dcols - 2;
      int col_b = dcols;
      longint map = 64'd1 << col_a;
      env.top.budget = 10_000_000;
      env.start_test();
      env.mem.set_random(90, 5, 1);
      env.clear_repairs();
      env.reg_write(REG_FAULT_MAP_LO, map[31:0]);
      env.reg_write(REG_FAULT_MAP_HI, 32'(map[63:32]));
      env.fmap_lo = map[31:0];
      env.fmap_hi = map[63:32];

      // Stick bit 5 of the column that computes logical column DCOLS-1
      $display("[tb] %0d: column %0d committed, bit 5 of column %0d stuck at 1", env.top.cycles, col_a, col_b);
      env.stuck(col_b, 5, 1);
      sb_fault_stuck(col_b, 5, 1);
      begin
        mld_job job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT8, 92, 3 * dcols, 255);
        int seen;
        job.unchecked_words |= 1 << 5;
        env.submit(job);
        sb_fault_clear();
        env.wait_idle();

        // Expect the own-map witness run and the narrowed run after it as the model's only retries
        if (env.model_map(job) != (map | (64'd1 << col_b)))
          env.fail($sformatf("the model commits 0x%0h", env.model_map(job)));
        env.expect_eq("model retries", job.st[5], 2);
        env.expect_eq("model transients", job.st[10], 0);
        env.expect_eq("model repairs", job.st[11], 1);

        // Allow one more retry for each tile in flight at the commit, up to the slot count
        seen = tbmem_rd32(job.d.s_addr + 20);
        if (seen >= job.st[5] && seen <= job.st[5] + 4) sb_expect_status(job.handle, 5, seen);
        else env.fail($sformatf("status word 5: %0d retries, the model gives %0d", seen, job.st[5]));
        env.check_job(job);
      end
      env.expect_map("after the witness", map | (64'd1 << col_b));
      env.reg_expect("CNT_TRANSIENT after the witness", REG_CNT_TRANSIENT, 0);
      env.stuck_clear();
      sb_fault_clear();
    endtask

    // A tile of seed 3001 that passes on a column committed while it ran
    //
    // Bit 5 of column 6 stuck at 1 is located on tile 3 while the next tile already runs on column 6. That
    // tile's FP error lies below the check bound, so it must run again on the new map rather than store
    // what the stuck column computed.
    task pass_on_committed_column();
      mld_top_rcase_padding_fatal_pkg::mld_top_rcase_padding_fatal replayer = new(env);
      int keep[$] = '{12};
      replayer.only_fault = F_STUCK;
      replayer.replay(30, keep);
    endtask

    // Run the named case, or leave found clear for a name of another group
    static task run(mld_top_tests env, string name, output bit found);
      mld_top_rcase_dump_witness test = new(env);
      found = 1;
      case (name)
        "dump_spacing": test.dump_spacing();
        "witness_past_ncols": test.witness_past_ncols();
        "rand_pass_on_committed_column": test.pass_on_committed_column();
        default: found = 0;
      endcase
    endtask
  endclass
endpackage
