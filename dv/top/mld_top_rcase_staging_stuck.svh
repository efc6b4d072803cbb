// Depthwise staging, empty bands and stuck columns
package mld_top_rcase_staging_stuck_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;
  import mld_top_random_pkg::*;

  class mld_top_rcase_staging_stuck extends mld_top_random;
    function new(mld_top_tests env);
      super.new(env);
    endfunction

    // Run the named case, or leave found clear for a name of another group
    static task run(mld_top_tests env, string name, output bit found);
      mld_top_rcase_staging_stuck test = new(env);
      found = 1;
      case (name)
        "rand_dw_staging_align": test.dw_staging_align();
        "rand_conv_band_in_padding": test.conv_band_in_padding();
        "rand_stuck_second_column": test.stuck_second_column();
        "rand_stuck_below_threshold_in_flight": test.stuck_below_threshold_in_flight();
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
                                 int sw, int dh, int dw, int pt, int pb, int pl, int pr, bit check_off = 0,
                                 bit residual = 0);
      mld_rand_job r = new();
      r.wj = conv.make_window(op, fmt, ofmt, h, w, c, co, kh, kw, sh, sw, dh, dw, pt, pb, pl, pr);
      r.wj.job.expect_code = -1;
      r.wj.job.d.check_off = check_off;
      if (residual) conv.add_residual(r.wj);
      return r;
    endfunction

    // Build a GEMM job with fresh operands
    function mld_rand_job gemm(int fmt_a, int fmt_b, int ofmt, int m, int n, int k, bit check_off = 0,
                               bit residual = 0, bit dump = 0);
      mld_rand_job r = new();
      r.wj = new();
      r.wj.op = OP_GEMM;
      r.wj.job = env.make_gemm(fmt_a, fmt_b, ofmt, m, n, k);
      r.wj.job.expect_code = -1;
      r.wj.job.d.check_off = check_off;
      if (residual) conv.add_residual(r.wj);
      if (dump) env.enable_dump(r.wj.job);
      return r;
    endfunction

    // Run depthwise jobs with three B buffers of an odd number of 32-byte weight rows
    task dw_staging_align();
      start(68, 0, 1, 181, 14, 37);
      run_case("INT8 depthwise 2x1x5, kernel 1x1, to INT32",
               window(OP_DW, FMT_INT8, OFMT_INT32, 2, 1, 5, 0, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0));
      run_case("E4M3 depthwise 2x2x16, kernel 1x1, stride 5,3, to FP32",
               window(OP_DW, FMT_E4M3, OFMT_FP32, 2, 2, 16, 0, 1, 1, 5, 3, 1, 1, 0, 0, 0, 0));
      run_case("INT8 depthwise 2x16x21, kernel 1x3, stride 6,6, dilation 1,3, padding 0,2,4,0, to INT32",
               window(OP_DW, FMT_INT8, OFMT_INT32, 2, 16, 21, 0, 1, 3, 6, 6, 1, 3, 0, 2, 4, 0));
      run_case("INT8 depthwise 2x1x5, kernel 1x2, padding 0,0,0,1, to INT32 (two taps)",
               window(OP_DW, FMT_INT8, OFMT_INT32, 2, 1, 5, 0, 1, 2, 1, 1, 1, 1, 0, 0, 0, 1));
    endtask

    // Run convolutions with an M-tile whose input rows all lie in the padding
    task conv_band_in_padding();
      start(68, 0, 1, 181, 14, 37);
      run_case("INT8 convolution 7x34x32 to 13, kernel 1x5, stride 6,1, padding 2,1,0,0, to INT32",
               window(OP_CONV, FMT_INT8, OFMT_INT32, 7, 34, 32, 13, 1, 5, 6, 1, 3, 1, 2, 1, 0, 0));
      run_case("E4M3 convolution 8x17x32 to 16, kernel 1x7, stride 3,1, padding 0,3,0,2, to BF16",
               window(OP_CONV, FMT_E4M3, OFMT_BF16, 8, 17, 32, 16, 1, 7, 3, 1, 1, 1, 0, 3, 0, 2));
      run_case("INT8 convolution 11x17x24 to 15, kernel 1x5, stride 3,1, padding 0,4,4,0, no check rows, to INT32",
               window(OP_CONV, FMT_INT8, OFMT_INT32, 11, 17, 24, 15, 1, 5, 3, 1, 1, 1, 0, 4, 4, 0, 1));
      run_case("E4M3 convolution 8x17x32 to 16, kernel 1x7, stride 3,1, padding 0,0,0,2, to BF16 (no empty band)",
               window(OP_CONV, FMT_E4M3, OFMT_BF16, 8, 17, 32, 16, 1, 7, 3, 1, 1, 1, 0, 0, 0, 2));
    endtask

    // Run a GEMM with one stuck result bit, and check the fault map against the model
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

    // Stick a second column while one column is committed
    task stuck_second_column();
      start(68, 0, 1, 181, 14, 37);
      run_stuck("INT8 GEMM 46x19x246, bit 5 of physical column 8 stuck at 1",
                gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 46, 19, 246), 8, 5, 1);
      run_stuck("INT8 GEMM 32x19x103 to INT8, bit 20 of physical column 7 stuck at 1",
                gemm(FMT_INT8, FMT_INT8, OFMT_INT8, 32, 19, 103), 7, 20, 1);
    endtask

    // Draw the job stream of a seed as the random test does, and run only the listed jobs. The jobs left
    // out still take their draws, so the kept ones get the operands and memory timing of the seed.
    task replay_jobs(int seed_jobs, int keep[$]);
      mld_rand_job pending;
      int count = 0;
      int left = keep.size();
      jobs_total = seed_jobs;
      env.top.budget = 300_000 + 150_000 * longint'(keep.size());
      env.allow_alarms = 1;
      env.start_test(8);
      env.reg_write(REG_IRQ_ENABLE, 32'hF);
      reseed();
      draw_memory();
      while (count < jobs_total && left > 0) begin
        mld_rand_job batch[$];
        mld_rand_job kept[$];
        int size;
        reseed();
        size = 1 + pick(3);
        if (env.heap_next > MEM_BYTES / 2) begin
          env.heap_next = HEAP_BASE;
          tbmem_region_clear();
        end
        if (pending == null) pending = draw_job();

        // Skip a fetch error, taking its one draw
        if (pending.fault == F_FETCH) begin
          reseed();
          pending = null;
          count++;
          continue;
        end
        if (pending.alone) begin
          batch.push_back(pending);
          pending = null;
        end else begin
          while (batch.size() < size && count + batch.size() < jobs_total) begin
            if (pending == null) pending = draw_job();
            if (pending.alone || pending.fault == F_FETCH) break;
            batch.push_back(pending);
            pending = null;
          end
        end
        count += batch.size();

        // Keep the listed jobs, and take the arming draw of every job left out alone
        foreach (batch[i]) begin
          if (batch[i].number inside {keep}) kept.push_back(batch[i]);
          else if (batch[i].alone) reseed();
        end
        if (kept.size() == 0) continue;
        $display("[rand] %0d: replayed batch of %0d jobs", env.top.cycles, kept.size());
        run_batch(kept);
        left -= kept.size();
      end
      if (left != 0) env.fail($sformatf("%0d listed jobs were never drawn", left));
    endtask

    // Bit 5 of physical column 5 stuck at 1 on an E5M2/E4M3 58x18x109 GEMM to FP32 (seed 1103, job 26). Tile 2
    // locates the column, and tile 3, issued on the empty map before that verdict, passes its check with the
    // bit's error in column 5 and is stored before the column is committed.
    task stuck_below_threshold_in_flight();
      int keep[$] = '{26};
      replay_jobs(40, keep);
    endtask
  endclass
endpackage
