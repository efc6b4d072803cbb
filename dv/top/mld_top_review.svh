// Design review tests

class mld_top_review;
  mld_top_tests env;

  function new(mld_top_tests env);
    this.env = env;
  endfunction

  static task run(mld_top_tests env, string name);
    mld_top_review tests = new(env);
    tests.run_named(name);
  endtask

  // BF16 code of a random value 2^-e with e drawn from [low, high], random sign and mantissa
  function int bf16_band(int low, int high);
    int e = low + $urandom % (high - low + 1);
    return (($urandom % 2) << 15) | ((127 - e) << 7) | ($urandom % 128);
  endfunction

  // BF16 code with an exponent field of at most 2, subnormals included, never zero
  function int bf16_tiny();
    int field = $urandom % 3;
    int mantissa = $urandom % 128;
    if (field == 0 && mantissa == 0) mantissa = 1;
    return (($urandom % 2) << 15) | (field << 7) | mantissa;
  endfunction

  // Fill A with values between 2^-32 and 2^-16 and make the chosen B columns tiny
  function void tiny_operands(mld_job job, int columns[$]);
    for (int row = 0; row < job.d.m; row++)
      for (int kk = 0; kk < job.d.k; kk++)
        tbgen_element(job.d.a_addr, FMT_BF16, job.d.m, row, kk, bf16_band(16, 32));
    foreach (columns[i])
      for (int kk = 0; kk < job.d.k; kk++)
        tbgen_element(job.d.b_addr, FMT_BF16, job.d.k, kk, columns[i], bf16_tiny());
  endfunction

  // Products near 2^-150 in one column pass without a retry or a repair
  task test_tiny_products();
    int dcols = env.dcols;
    env.top.budget = 4_000_000;
    env.start_test();
    env.mem.set_random(90, 5, 1);
    env.clear_repairs();

    for (int c = 0; c < 4; c++) begin
      mld_job job;
      int columns[$];
      string what;
      case (c)
        0: begin
          what = "column 3 tiny, FP32 output";
          job = env.make_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, 64, 2 * dcols + 3, 64);
          columns = '{3};
        end
        1: begin
          what = "second-stripe column tiny, BF16 output";
          job = env.make_gemm(FMT_BF16, FMT_BF16, OFMT_BF16, 40, 2 * dcols + 3, 96);
          columns = '{dcols + 1};
        end
        2: begin
          what = "last column tiny, K 128, FP32 output";
          job = env.make_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, 48, dcols + 5, 128);
          columns = '{dcols + 4};
        end
        default: begin
          what = "every column tiny, FP32 output";
          job = env.make_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, 40, dcols, 64);
          for (int j = 0; j < dcols; j++) columns.push_back(j);
        end
      endcase
      job.expect_code = ERR_NONE;
      tiny_operands(job, columns);
      $display("[tb] %0d: tiny products, %s", env.top.cycles, what);
      env.run_job(job);
      $display("[tb] %0d: %s: %0d retries, %0d data exceptions", env.top.cycles, what,
               tbmem_rd32(job.d.s_addr + 20), tbmem_rd32(job.d.s_addr + 24));
      if (job.st[5] != 0) env.fail($sformatf("%s: the model predicts %0d retries", what, job.st[5]));
      if (tbmem_rd32(job.d.s_addr + 20) != 0) env.fail($sformatf("%s: status reports a retry", what));
      env.expect_recovery(what, 0, 0, 0, 0);
    end
  endtask

  // Submit a job with the completion interrupt and return the cycles from doorbell to interrupt
  task timed_job(mld_job job, output longint spent, input longint limit = 200_000);
    longint start;
    job.d.irq = 1;
    job.expect_code = ERR_NONE;
    env.submit(job, 0);
    sb_fault_clear();
    start = env.top.cycles;
    env.doorbell();
    while (!(env.top.irq === 1'b1 || env.top.cycles - start > limit)) @(posedge env.top.clk);
    spent = env.top.cycles - start;
    if (env.top.irq !== 1'b1) env.fail($sformatf("job %0d: no completion interrupt within %0d cycles",
                                                 job.index, limit));
    env.wait_idle(50_000);
    env.check_job(job);
    env.reg_write(REG_IRQ_STATUS, 32'h3);
    env.wait_cycles(4);
  endtask

  // Raw INT32 output beside INT8 output on the 256x256x256 INT8 GEMM
  //
  // mld_vpu writes a raw row in two cycles and an INT8 row in one (doc/vpu.rst), so even with no
  // overlap at all the raw job may take at most one cycle more per output row.
  task test_raw_perf();
    int outputs[2] = '{OFMT_INT8, OFMT_INT32};
    longint spent[2];
    int height[2];
    longint rows_out;
    env.top.budget = 400_000;
    env.start_test();
    env.mem.rd_latency = 200;
    env.reg_write(REG_IRQ_ENABLE, 32'h1);

    foreach (outputs[i]) begin
      mld_job job = env.make_gemm(FMT_INT8, FMT_INT8, outputs[i], 256, 256, 256);
      height[i] = env.tile_height(job.d);
      timed_job(job, spent[i], 80_000);
      if (job.st[15] != height[i])
        env.fail($sformatf("the model plans M_t %0d, the testbench %0d", job.st[15], height[i]));
      $display("[tb] %0d: 256x256x256 INT8 to %s: %0d cycles, M_t %0d", env.top.cycles,
               i == 0 ? "INT8" : "INT32", spent[i], height[i]);
    end
    rows_out = 256 * ((256 + 31) / 32);
    $display("FIGURE raw_perf INT8 output: %0d cycles, %.1f%% of 16384 ideal cycles, M_t %0d", spent[0],
             100.0 * 16384.0 / spent[0], height[0]);
    $display("FIGURE raw_perf INT32 output: %0d cycles, %.1f%% of 16384 ideal cycles, M_t %0d", spent[1],
             100.0 * 16384.0 / spent[1], height[1]);
    $display("FIGURE raw_perf raw output: %0d extra cycles for %0d output rows (limit %0d at half a row per cycle)",
             spent[1] - spent[0], rows_out, rows_out);
    if (spent[1] - spent[0] > rows_out)
      env.fail($sformatf("raw output costs %0d cycles over INT8 output, above %0d for %0d rows at half a row per cycle",
                         spent[1] - spent[0], rows_out, rows_out));
  endtask

  // Two committed columns with N 256, so stores straddle blocks and use byte strobes
  task test_fmap_n256();
    int dcols = env.dcols;
    longint maps[2] = '{(64'd1 << 1) | (64'd1 << (dcols - 2)), (64'd1 << 3) | (64'd1 << (dcols + 1))};
    int formats[4][3] = '{
        '{FMT_INT8, FMT_INT8, OFMT_INT8},
        '{FMT_INT8, FMT_INT8, OFMT_INT32},
        '{FMT_BF16, FMT_BF16, OFMT_BF16},
        '{FMT_E4M3, FMT_E5M2, OFMT_E4M3}
    };
    env.top.budget = dcols == 32 ? 6_000_000 : 4_000_000;
    env.start_test();
    env.mem.set_random(90, 5, 1);
    env.clear_repairs();

    foreach (maps[i]) begin
      longint map = maps[i];
      env.reg_write(REG_FAULT_MAP_LO, map[31:0]);
      env.reg_write(REG_FAULT_MAP_HI, 32'(map[63:32]));
      env.expect_map("as written", map);
      env.fmap_lo = map[31:0];
      env.fmap_hi = map[63:32];
      if (env.stripe_width() != dcols - 1) env.fail("the testbench does not see a narrowed map");
      $display("[tb] %0d: fault map 0x%0h, stripes of %0d columns", env.top.cycles, map, env.stripe_width());
      foreach (formats[f]) begin
        mld_job job = env.make_gemm(formats[f][0], formats[f][1], formats[f][2], 40 + 8 * f, 256, 64,
                                    GEN_RANDOM, 1, GEN_RANDOM, 1);
        longint written;
        job.expect_code = ERR_NONE;
        env.run_job(job);
        written = tbmem_written_bytes(job.d.c_addr, job.d.c_addr + c_bytes(job.d));
        $display("[tb] %0d: job %0d: %0d of %0d C bytes written", env.top.cycles, job.index, written,
                 c_bytes(job.d));
        if (written != c_bytes(job.d))
          env.fail($sformatf("job %0d: %0d of %0d C bytes written", job.index, written, c_bytes(job.d)));
      end
      env.expect_map("after the jobs", map);
      env.reg_expect("CNT_REPAIRS", REG_CNT_REPAIRS, 0);
      env.reg_expect("CNT_RETRIES", REG_CNT_RETRIES, 0);
    end
    env.clear_repairs();
  endtask

  task run_named(string name);
    case (name)
      "tiny_products": test_tiny_products();
      "raw_perf": test_raw_perf();
      "fmap_n256": test_fmap_n256();
      default: env.fail($sformatf("unknown review test %s", name));
    endcase
  endtask
endclass
