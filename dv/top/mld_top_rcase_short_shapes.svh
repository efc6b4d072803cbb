// Empty bands, short K and single rows
package mld_top_rcase_short_shapes_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;
  import mld_top_random_pkg::*;

  class mld_top_rcase_short_shapes extends mld_top_random;
    function new(mld_top_tests env);
      super.new(env);
    endfunction

    // Start the engine with random memory timing
    task setup();
      env.top.budget = 3_000_000;
      env.allow_alarms = 1;
      env.start_test(8);
      env.reg_write(REG_IRQ_ENABLE, 32'hF);
      env.mem.set_random(80, 10, 1);
    endtask

    function mld_rand_job gemm_case(int fmt_a, int fmt_b, int ofmt, int m, int n, int k, bit dump);
      mld_rand_job r = new();
      r.wj = new();
      r.wj.op = OP_GEMM;
      r.wj.job = env.make_gemm(fmt_a, fmt_b, ofmt, m, n, k);
      if (dump) env.enable_dump(r.wj.job);
      return r;
    endfunction

    function mld_rand_job conv_case(int fmt, int fmt_b, int ofmt, int h, int w, int c, int co, int kh, int kw,
                                    int sh, int sw, int dh, int dw, int pt, int pb, int pl, int pr);
      mld_rand_job r = new();
      r.wj = conv.make_window(OP_CONV, fmt, ofmt, h, w, c, co, kh, kw, sh, sw, dh, dw, pt, pb, pl, pr);
      r.wj.job.expect_code = -1;
      // Give the weights their own FP format
      if (fmt_b != fmt) begin
        int k_total = r.wj.k_len();
        r.wj.job.d.fmt_b = fmt_b;
        r.wj.job.d.b_addr = env.alloc(blocks(co) * k_total * 32 * elem_bytes(fmt_b));
        tbgen_matrix(r.wj.job.d.b_addr, fmt_b, k_total, co, GEN_RANDOM, 1.0);
        for (int k = 0; k < k_total; k++)
          if ((k / 32) % blocks(c) * 32 + k % 32 >= c)
            for (int col = 0; col < blocks(co) * 32; col++)
              tbgen_element(r.wj.job.d.b_addr, fmt_b, k_total, k, col, conv.pad_code(fmt_b));
      end
      return r;
    endfunction

    function mld_rand_job dw_case(int fmt, int ofmt, int h, int w, int c, int kh, int kw, int sh, int sw, int dh,
                                  int dw, int pt, int pb, int pl, int pr);
      mld_rand_job r = new();
      r.wj = conv.make_window(OP_DW, fmt, ofmt, h, w, c, 0, kh, kw, sh, sw, dh, dw, pt, pb, pl, pr);
      r.wj.job.expect_code = -1;
      return r;
    endfunction

    // Print the output pixels of channel 0 that hold a NaN
    task nan_pixels(mld_rand_job r);
      string line = "";
      for (int pixel = 0; pixel < r.wj.out_h() * r.wj.out_w(); pixel++)
        if (tbmem_rd32(r.wj.job.d.c_addr + 128 * pixel) == 32'h7FC0_0000) line = {line, $sformatf(" %0d", pixel)};
      $display("[rand] NaN pixels of channel 0:%s", line);
    endtask

    // Convolution with a last tile wholly in the bottom padding (seed 1028). That tile's band of input rows
    // is empty, and the tile before it still reads its own band when the last one is planned.
    task rand_conv_empty_band();
      mld_rand_job r;
      setup();
      r = conv_case(FMT_E4M3, FMT_E5M2, OFMT_FP32, 38, 9, 32, 7, 1, 7, 1, 1, 1, 1, 7, 7, 0, 0);
      run_case("E4M3/E5M2 convolution 38x9x32 to 7, kernel 1x7, padding 7,7,0,0, raw FP32", r);
      nan_pixels(r);
      run_case("the same convolution without padding",
               conv_case(FMT_E4M3, FMT_E5M2, OFMT_FP32, 38, 9, 32, 7, 1, 7, 1, 1, 1, 1, 0, 0, 0, 0));
    endtask

    // INT8 GEMM with the dump and K below one pass of 32 (seed 1016)
    task rand_dump_short_k_fatal();
      setup();
      run_case("INT8 34x14x9 GEMM to INT8 with the dump", gemm_case(FMT_INT8, FMT_INT8, OFMT_INT8, 34, 14, 9, 1));
      run_case("INT8 34x14x40 GEMM to INT8 with the dump", gemm_case(FMT_INT8, FMT_INT8, OFMT_INT8, 34, 14, 40, 1));
    endtask

    // E4M3 depthwise convolution with kernel 3x1 and a single output row (seed 1009)
    task rand_dw_e4m3_one_row();
      setup();
      run_case("E4M3 depthwise 7x10x30, kernel 3x1, stride 7,1, padding 1,0,0,1, raw FP32",
               dw_case(FMT_E4M3, OFMT_FP32, 7, 10, 30, 3, 1, 7, 1, 1, 1, 1, 0, 0, 1));
      run_case("the same depthwise convolution with stride 1,1",
               dw_case(FMT_E4M3, OFMT_FP32, 7, 10, 30, 3, 1, 1, 1, 1, 1, 1, 0, 0, 1));
    endtask

    // Run the named case, or leave found clear for a name of another group
    static task run(mld_top_tests env, string name, output bit found);
      mld_top_rcase_short_shapes test = new(env);
      found = 1;
      case (name)
        "rand_conv_empty_band": test.rand_conv_empty_band();
        "rand_dump_short_k_fatal": test.rand_dump_short_k_fatal();
        "rand_dw_e4m3_one_row": test.rand_dw_e4m3_one_row();
        default: found = 0;
      endcase
    endtask
  endclass
endpackage
