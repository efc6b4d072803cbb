// Padding columns and bands, short dumps and fatal ends
package mld_top_rcase_padding_fatal_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;
  import mld_top_random_pkg::*;

  class mld_top_rcase_padding_fatal extends mld_top_random;
    function new(mld_top_tests env);
      super.new(env);
    endfunction

    // Run the named case, or leave found clear for a name of another group
    static task run(mld_top_tests env, string name, output bit found);
      mld_top_rcase_padding_fatal test = new(env);
      found = 1;
      case (name)
        "rand_stuck_pad_column": test.stuck_pad_column();
        "rand_band_in_padding": test.band_in_padding();
        "rand_dump_int8_short_k": test.dump_int8_short_k();
        "rand_fatal_released_beside": test.fatal_released_beside();
        default: found = 0;
      endcase
    endtask

    task start();
      env.top.budget = 3_000_000;
      env.allow_alarms = 1;
      env.start_test(8);
      env.reg_write(REG_IRQ_ENABLE, 32'hF);
      env.mem.set_random(80, 10, 1);
    endtask

    // Draw the job stream of the test's seed as the random test does, and run only the listed jobs. The
    // jobs left out still take their draws, so the kept ones get the same operands as in the seed.
    task replay(int seed_jobs, int keep[$]);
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

    // Arm a stuck bit in the design and the model for the next job
    function void arm_stuck(mld_rand_job r, int column, int bit_index, bit value);
      env.stuck(column, bit_index, value);
      sb_fault_stuck(column, bit_index, value);
      r.retries_max = 4;
      r.wj.job.unchecked_words |= 1 << 5;
    endfunction

    // Check the map that the model predicts, then clear the stuck bit
    task disarm_stuck(mld_rand_job r);
      longint map = {32'(r.wj.job.st[14]), 32'(r.wj.job.st[13])};
      if (r.wj.job.model_code != ERR_FATAL) env.expect_map("after the stuck column", map);
      env.stuck_clear();
      sb_fault_clear();
      env.reg_write(REG_FAULT_MAP_LO, 0);
      env.reg_write(REG_FAULT_MAP_HI, 0);
      env.fmap_lo = 0;
      env.fmap_hi = 0;
    endtask

    function mld_rand_job gemm_case(int fmt_a, int fmt_b, int ofmt, int m, int n, int k, bit relu);
      mld_rand_job r = new();
      r.wj = new();
      r.wj.op = OP_GEMM;
      r.wj.job = env.make_gemm(fmt_a, fmt_b, ofmt, m, n, k);
      r.wj.job.d.relu = relu;
      if (relu || ofmt == OFMT_INT8) tbgen_params(r.wj.job.d.p_addr, n, fmt_a != FMT_INT8, 0);
      return r;
    endfunction

    // Stuck bit 5 in a column past the last stripe's valid columns
    task stuck_pad_column();
      mld_rand_job r;
      start();
      r = gemm_case(FMT_E4M3, FMT_E4M3, OFMT_BF16, 66, 25, 215, 1);
      arm_stuck(r, 4, 5, 1);
      run_case("E4M3 66x25x215 GEMM to BF16, bit 5 of physical column 4 stuck at 1", r);
      disarm_stuck(r);
    endtask

    // Convolution and pooling tiles whose input band lies wholly in the padding, each beside a variant whose
    // edge tile still reads an input row. The pooling jobs that can hang run last.
    task band_in_padding();
      int cases[6][17] = '{
          '{OP_CONV, FMT_BF16, OFMT_FP32, 30, 8, 30, 30, 1, 2, 1, 1, 1, 6, 1, 2, 2, 0},
          '{OP_CONV, FMT_BF16, OFMT_FP32, 30, 8, 30, 30, 1, 2, 1, 1, 1, 6, 1, 1, 2, 0},
          '{OP_MAXPOOL, FMT_BF16, FMT_BF16, 9, 30, 1, 0, 3, 1, 1, 1, 1, 1, 0, 2, 0, 0},
          '{OP_AVGPOOL, FMT_BF16, FMT_BF16, 16, 30, 6, 0, 1, 1, 1, 1, 4, 6, 3, 0, 0, 0},
          '{OP_MAXPOOL, FMT_BF16, FMT_BF16, 9, 30, 1, 0, 3, 1, 1, 1, 1, 1, 0, 7, 0, 0},
          '{OP_AVGPOOL, FMT_BF16, FMT_BF16, 16, 30, 6, 0, 1, 1, 1, 1, 4, 6, 5, 0, 0, 0}
      };
      start();
      foreach (cases[i]) begin
        mld_rand_job r = new();
        int v[17] = cases[i];
        r.wj = conv.make_window(v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8], v[9], v[10], v[11], v[12],
                                v[13], v[14], v[15], v[16]);
        r.wj.job.expect_code = -1;
        run_case($sformatf("%s H %0d W %0d C %0d kernel %0dx%0d, padding %0d,%0d,%0d,%0d", op_name(v[0]), v[3], v[4],
                           v[5], v[7], v[8], v[13], v[14], v[15], v[16]), r);
        report_pixels(r.wj);
      end
    endtask

    // Name the output pixels and channel blocks of a window job that differ from the model
    function void report_pixels(mld_win_job wj);
      int pixels = wj.out_h() * wj.out_w();
      int row_bytes = 32 * out_bytes(wj.job.d.ofmt);
      for (int b = 0; b < int'(blocks(wj.channels_out())); b++)
        for (int p = 0; p < pixels; p++) begin
          longint lo = wj.job.d.c_addr + (longint'(b) * pixels + p) * row_bytes;
          int bad = sb_compare(lo, lo + row_bytes, 1);
          if (bad != 0)
            $display("[rand] output block %0d pixel (%0d, %0d): %0d bytes differ", b, p / wj.out_w(), p % wj.out_w(),
                     bad);
        end
    endfunction

    // INT8 GEMM with the dump and K below 32, beside one with K of 38 and one with 32 rows
    task dump_int8_short_k();
      int shapes[3][3] = '{'{34, 34, 17}, '{34, 34, 38}, '{32, 34, 17}};
      start();
      foreach (shapes[i]) begin
        mld_rand_job r = gemm_case(FMT_INT8, FMT_INT8, OFMT_INT32, shapes[i][0], shapes[i][1], shapes[i][2], 0);
        env.enable_dump(r.wj.job);
        run_case($sformatf("INT8 %0dx%0dx%0d GEMM to INT32 with the dump", shapes[i][0], shapes[i][1], shapes[i][2]),
                 r);
      end
    endtask

    // A third stuck column on an INT8 job of two stripes and a tail stripe, which ends FATAL after the tail
    // stripe's tile has passed and been stored
    task fatal_released_beside();
      int keep[$] = '{9, 14, 16, 20};
      replay(40, keep);
    endtask
  endclass
endpackage
