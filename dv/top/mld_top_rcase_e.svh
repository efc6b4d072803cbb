// Directed cases from random seeds, group e
package mld_top_rcase_e_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;
  import mld_top_random_pkg::*;

  class mld_top_rcase_e extends mld_top_random;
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

    // Run the named case, or leave found clear for a name of another group
    static task run(mld_top_tests env, string name, output bit found);
      mld_top_rcase_e test = new(env);
      found = 1;
      case (name)
        "rand_dw_staging_odd_taps": test.dw_staging_align();
        "rand_pool_pad_band": test.pool_pad_band();
        default: found = 0;
      endcase
    endtask
  endclass
endpackage
