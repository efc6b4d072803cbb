// Odd tap counts, padding bands and the BF16 K limit
package mld_top_rcase_odd_taps_k_edge_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;
  import mld_top_random_pkg::*;

  class mld_top_rcase_odd_taps_k_edge extends mld_top_random;
    function new(mld_top_tests env);
      super.new(env);
    endfunction

    function mld_rand_job window_job(int op, int fmt, int ofmt, int h, int w, int c, int kh, int kw, int dh,
                                     int dw, int pt, int pb, int pl, int pr);
      mld_rand_job r = new();
      r.wj = conv.make_window(op, fmt, ofmt, h, w, c, 0, kh, kw, 1, 1, dh, dw, pt, pb, pl, pr);
      r.wj.job.expect_code = -1;
      return r;
    endfunction

    task start_cases();
      env.top.budget = 3_000_000;
      env.allow_alarms = 1;
      env.start_test(8);
      env.reg_write(REG_IRQ_ENABLE, 32'hF);
      env.mem.set_random(80, 10, 1);
    endtask

    // Small depthwise jobs with 8-bit weights and an odd tap count, which get three weight buffers
    task dw_staging_align();
      start_cases();
      run_case("E4M3 to FP32, 3x1, dilation 5, no valid tap in output column 0",
               window_job(OP_DW, FMT_E4M3, OFMT_FP32, 10, 4, 8, 3, 1, 5, 1, 0, 1, 1, 0));
      run_case("E4M3 to FP32, 3x1, dilation 4",
               window_job(OP_DW, FMT_E4M3, OFMT_FP32, 10, 4, 8, 3, 1, 4, 1, 0, 0, 0, 0));
      run_case("E4M3 to FP32, 1x3, dilation 1,4",
               window_job(OP_DW, FMT_E4M3, OFMT_FP32, 4, 10, 8, 1, 3, 1, 4, 0, 0, 0, 0));
      run_case("INT8 to INT32, 3x1, dilation 4",
               window_job(OP_DW, FMT_INT8, OFMT_INT32, 10, 4, 8, 3, 1, 4, 1, 0, 0, 0, 0));
      run_case("E4M3 to E4M3, 3x3, padding 1", window_job(OP_DW, FMT_E4M3, OFMT_E4M3, 4, 4, 8, 3, 3, 1, 1, 1, 1, 1, 1));
      run_case("INT8 to INT8, 1x1", window_job(OP_DW, FMT_INT8, OFMT_INT8, 3, 5, 8, 1, 1, 1, 1, 0, 0, 0, 0));
      run_case("BF16 to FP32, 3x1, dilation 4",
               window_job(OP_DW, FMT_BF16, OFMT_FP32, 10, 4, 8, 3, 1, 4, 1, 0, 0, 0, 0));
    endtask

    // Tiles of several output rows whose input band lies wholly in the top or bottom padding
    task pool_pad_band();
      start_cases();
      run_case("INT8 average pooling, 1x3, 39 rows, last tile in the bottom padding",
               window_job(OP_AVGPOOL, FMT_INT8, FMT_INT8, 39, 38, 38, 1, 3, 1, 1, 0, 7, 1, 2));
      run_case("INT8 average pooling, 1x3, 12 rows, last two tiles in the bottom padding",
               window_job(OP_AVGPOOL, FMT_INT8, FMT_INT8, 12, 38, 8, 1, 3, 1, 1, 0, 7, 1, 2));
      run_case("E4M3 max pooling, 1x3, bottom padding",
               window_job(OP_MAXPOOL, FMT_E4M3, FMT_E4M3, 12, 38, 8, 1, 3, 1, 1, 0, 7, 1, 2));
      run_case("INT8 depthwise 1x3 to INT32, bottom padding",
               window_job(OP_DW, FMT_INT8, OFMT_INT32, 12, 38, 8, 1, 3, 1, 1, 0, 7, 1, 2));
      run_case("INT8 max pooling, 1x1, one row per tile, first tile in the top padding",
               window_job(OP_MAXPOOL, FMT_INT8, FMT_INT8, 3, 100, 8, 1, 1, 1, 1, 1, 0, 0, 0));
      run_case("INT8 average pooling, no padding",
               window_job(OP_AVGPOOL, FMT_INT8, FMT_INT8, 12, 38, 8, 1, 3, 1, 1, 0, 0, 1, 2));
    endtask

    function mld_rand_job gemm_job(int fmt_a, int fmt_b, int ofmt, int m, int n, int k);
      mld_rand_job r = new();
      r.wj = new();
      r.wj.op = OP_GEMM;
      r.wj.job = env.make_gemm(fmt_a, fmt_b, ofmt, m, n, k);
      r.wj.job.expect_code = -1;
      return r;
    endfunction

    // E5M2 by BF16 GEMMs at the K limit of the build and past it. The K rule counts whole blocks of 32
    // elements, so BF16 stops at 1280 at the full size and at 128 at the reduced size.
    task bf16_k_edge();
      int limit = k_limit(FMT_E5M2, FMT_BF16);
      int over[2] = '{1, 14};
      mld_rand_job r;
      start_cases();
      $display("[rand] K limit with BF16 is %0d", limit);
      if (limit % 32 != 0) env.fail($sformatf("K limit %0d with BF16 is not a whole number of blocks", limit));

      // Run a clean job at the limit
      r = gemm_job(FMT_E5M2, FMT_BF16, OFMT_E5M2, 16, 40, limit);
      run_case($sformatf("E5M2 by BF16 16x40x%0d GEMM to E5M2, at the K limit", limit), r);
      env.expect_eq("model code at the K limit", r.wj.job.model_code, ERR_NONE);

      // Hit a B read with SLVERR on a job at the limit
      r = gemm_job(FMT_E5M2, FMT_BF16, OFMT_E5M2, 86, 126, limit);
      env.mem.inject(0, r.wj.job.d.b_addr, r.wj.job.d.b_addr + b_bytes(r.wj.job.d), 12, RESP_SLVERR);
      r.wj.job.expect_code = ERR_RD_SLV;
      r.wj.job.outputs_free = 1;
      run_case($sformatf("E5M2 by BF16 86x126x%0d GEMM to E5M2, SLVERR on beat 12 of a B read", limit), r);
      if (env.mem.injects_left() != 0) env.fail("no burst hit the injected error");
      env.mem.inject_clear();
      env.expect_eq("model code at the K limit with a read error", r.wj.job.model_code, ERR_NONE);

      // Refuse the jobs past the limit, in the model and in the design
      foreach (over[i]) begin
        r = gemm_job(FMT_E5M2, FMT_BF16, OFMT_E5M2, 86, 126, limit + over[i]);
        r.wj.job.expect_code = ERR_LIMIT;
        run_case($sformatf("E5M2 by BF16 86x126x%0d GEMM to E5M2, past the K limit", limit + over[i]), r);
      end
      r = gemm_job(FMT_BF16, FMT_BF16, OFMT_FP32, 8, 33, limit + 1);
      r.wj.job.expect_code = ERR_LIMIT;
      run_case($sformatf("BF16 8x33x%0d GEMM to FP32, past the K limit", limit + 1), r);
    endtask

    // Run the named case, or leave found clear for a name of another group
    static task run(mld_top_tests env, string name, output bit found);
      mld_top_rcase_odd_taps_k_edge test = new(env);
      found = 1;
      case (name)
        "rand_dw_staging_odd_taps": test.dw_staging_align();
        "rand_pool_pad_band": test.pool_pad_band();
        "rand_bf16_k_edge": test.bf16_k_edge();
        default: found = 0;
      endcase
    endtask
  endclass
endpackage
