// Overlapping dumps and raw depthwise output
package mld_top_rcase_dump_overlap_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;
  import mld_top_random_pkg::*;

  class mld_top_rcase_dump_overlap extends mld_top_random;
    function new(mld_top_tests env);
      super.new(env);
    endfunction

    // Start a directed case with the memory timing of its seed
    task start_case(int ready, int gap, bit mix, int rd_latency, int rd_jitter, int wr_latency);
      env.top.budget = 3_000_000;
      env.allow_alarms = 1;
      env.start_test(8);
      env.reg_write(REG_IRQ_ENABLE, 32'hF);
      env.mem.set_random(ready, gap, mix);
      env.mem.rd_latency = rd_latency;
      env.mem.rd_jitter = rd_jitter;
      env.mem.wr_latency = wr_latency;
    endtask

    // Build a GEMM job of the random stream with the dump flag
    function mld_rand_job dump_gemm(int fmt_a, int fmt_b, int ofmt, int m, int n, int k, bit relu);
      mld_rand_job r = new();
      r.wj = new();
      r.wj.op = OP_GEMM;
      r.wj.job = env.make_gemm(fmt_a, fmt_b, ofmt, m, n, k);
      r.wj.job.d.relu = relu;
      if (relu || ofmt == OFMT_INT8) tbgen_params(r.wj.job.d.p_addr, n, fmt_a != FMT_INT8, 0);
      env.enable_dump(r.wj.job);
      $display("[rand] tile height %0d", env.tile_height(r.wj.job.d));
      return r;
    endfunction

    // A one-row M-tile right after a full M-tile, both dumped, on tag 1 and with the job that followed it
    // in the seed
    task rand_dump_overlap_last_mtile();
      mld_rand_job batch[$];
      mld_rand_job r = new();
      start_case(90, 24, 0, 56, 94, 30);
      r.wj = new();
      r.wj.op = OP_GEMM;
      r.wj.job = env.make_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, 32, 16, 53);
      run_case("BF16 32x16x53 GEMM to FP32 ahead of it, so that the dumped job runs on tag 1", r);
      batch.push_back(dump_gemm(FMT_INT8, FMT_INT8, OFMT_INT8, 193, 36, 38, 0));
      r = new();
      r.wj = new();
      r.wj.op = OP_GEMM;
      r.wj.job = env.make_gemm(FMT_E5M2, FMT_E5M2, OFMT_FP32, 30, 9, 52);
      batch.push_back(r);
      foreach (batch[i]) begin
        batch[i].number = i + 1;
        batch[i].wj.job.expect_code = -1;
      end
      $display("[rand] case 1: INT8 193x36x38 GEMM to INT8 with the dump, then an E5M2 30x9x52 GEMM");
      run_batch(batch);
    endtask

    // Two stripes of one pass each, both dumped
    task rand_dump_overlap_one_pass();
      start_case(80, 19, 0, 276, 84, 25);
      run_case("E5M2 35x16x7 GEMM to E4M3 with ReLU and the dump, two tiles of one pass",
               dump_gemm(FMT_E5M2, FMT_E5M2, OFMT_E4M3, 35, 16, 7, 1));
    endtask

    // INT8 depthwise convolution with kernel 3x1 to raw INT32, with the row stride of the seed above the
    // kernel height and with stride 1
    task rand_dw_raw_kernel_3x1();
      mld_rand_job r = new();
      start_case(51, 4, 1, 242, 33, 40);
      r.wj = conv.make_window(OP_DW, FMT_INT8, OFMT_INT32, 3, 4, 34, 0, 3, 1, 4, 1, 1, 1, 0, 0, 0, 0, 1.0);
      r.wj.job.expect_code = -1;
      r.wj.job.d.barrier = 1;
      run_case("INT8 depthwise 3x4x34, kernel 3x1, stride 4,1, to INT32", r);
      r = new();
      r.wj = conv.make_window(OP_DW, FMT_INT8, OFMT_INT32, 3, 4, 34, 0, 3, 1, 1, 1, 1, 1, 0, 0, 0, 0, 1.0);
      r.wj.job.expect_code = -1;
      r.wj.job.d.barrier = 1;
      run_case("INT8 depthwise 3x4x34, kernel 3x1, stride 1,1, to INT32", r);
    endtask

    // Run the named case, or leave found clear for a name of another group
    static task run(mld_top_tests env, string name, output bit found);
      mld_top_rcase_dump_overlap test = new(env);
      found = 1;
      case (name)
        "rand_dump_overlap_last_mtile": test.rand_dump_overlap_last_mtile();
        "rand_dump_overlap_one_pass": test.rand_dump_overlap_one_pass();
        "rand_dw_raw_kernel_3x1": test.rand_dw_raw_kernel_3x1();
        default: found = 0;
      endcase
    endtask
  endclass
endpackage
