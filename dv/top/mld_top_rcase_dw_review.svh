// Depthwise check review cases
package mld_top_rcase_dw_review_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;

  // Window stream watch, filled by the monitor below
  bit watch_on = 0;
  int watch_checked_rows = 0;
  int watch_short_gaps = 0;
  int watch_binding_gaps = 0;
  int watch_min_gap = -1;
  longint watch_transfers = 0;
  longint watch_cse_beats = 0;
  int watch_fp_back_to_back = 0;
  bit watch_mid_row = 0;

  function automatic void watch_clear();
    watch_checked_rows = 0;
    watch_short_gaps = 0;
    watch_binding_gaps = 0;
    watch_min_gap = -1;
    watch_transfers = 0;
    watch_cse_beats = 0;
    watch_fp_back_to_back = 0;
    watch_mid_row = 0;
  endfunction

  class mld_top_rcase_dw_review;
    localparam int BfHuge = 'h7F40;
    localparam int BfHugeNeg = 'hFF40;
    localparam int BfMax = 'h7F7F;
    localparam int BfNan = 'h7FC0;
    localparam int BfHalf = 'h3F00;

    mld_top_tests env;
    mld_top_conv conv;
    longint expected_beats = 0;
    bit narrowed = 0;

    function new(mld_top_tests env);
      this.env = env;
      this.conv = new(env);
    endfunction

    function mld_win_job make_dw(int fmt, int ofmt, int h, int w, int c, int kh, int kw, int stride = 1,
                                 int dilation = 1, int pt = -1, int pb = -1, int pl = -1, int pr = -1);
      int pad_h = dilation * (kh - 1) / 2;
      int pad_w = dilation * (kw - 1) / 2;
      return conv.make_window(OP_DW, fmt, ofmt, h, w, c, 0, kh, kw, stride, stride, dilation, dilation,
                              pt < 0 ? pad_h : pt, pb < 0 ? pad_h : pb, pl < 0 ? pad_w : pl, pr < 0 ? pad_w : pr);
    endfunction

    function void set_pixel(mld_win_job wj, int pixel, int channel, int code);
      tbgen_element(wj.job.d.a_addr, wj.job.d.fmt_a, wj.h * wj.w, pixel, channel, code);
    endfunction

    function void set_weight(mld_win_job wj, int tap, int channel, int code);
      tbgen_element(wj.job.d.b_addr, wj.job.d.fmt_a, wj.kh * wj.kw, tap, channel, code);
    endfunction

    // Data beats that mld_cse must take for a checked depthwise job, one per tap of every data pixel
    function longint dw_beats(mld_win_job wj);
      int width = narrowed ? env.dcols - 1 : env.dcols;
      longint stripes = 0;
      if (wj.op != OP_DW || wj.job.d.check_off) return 0;
      for (int group = 0; group * 32 < wj.c; group++) begin
        int channels = wj.c - group * 32 > 32 ? 32 : wj.c - group * 32;
        stripes += (channels + width - 1) / width;
      end
      return stripes * wj.out_h() * wj.out_w() * wj.kh * wj.kw;
    endfunction

    // Report the stream watch and fail on a broken rule
    task check_watch(string what, bit count_beats = 1);
      $display("[dw_review] %0d: %s: %0d checked rows, smallest gap %0d (bound %0d), %0d at the bound, %0d transfers, %0d mld_cse data beats (%0d expected)",
               env.top.cycles, what, watch_checked_rows, watch_min_gap, env.dcols + 8, watch_binding_gaps,
               watch_transfers, watch_cse_beats, expected_beats);
      if (watch_short_gaps != 0)
        env.fail($sformatf("%s: %0d check taps within %0d cycles of the last tap of the checked row before", what,
                           watch_short_gaps, env.dcols + 8));
      if (watch_fp_back_to_back != 0)
        env.fail($sformatf("%s: mld_cse took FP data beats in %0d pairs of consecutive cycles", what,
                           watch_fp_back_to_back));
      if (count_beats && watch_cse_beats != expected_beats)
        env.fail($sformatf("%s: mld_cse took %0d data beats, expected %0d", what, watch_cse_beats,
                           expected_beats));
    endtask

    task start(int entries = 8);
      env.start_test(entries);
      watch_clear();
      watch_on = 1;
      expected_beats = 0;
    endtask

    task run_one(mld_win_job wj);
      expected_beats += dw_beats(wj);
      conv.run_window(wj);
      $display("[dw_review] %0d: job %0d: %0d tiles, %0d retries, %0d data exceptions", env.top.cycles,
               wj.job.index, wj.job.st[4], wj.job.st[5], wj.job.st[6]);
    endtask

    // Submit a list together, so that tiles of different jobs follow each other on the stream
    task run_together(mld_win_job jobs[$], longint limit = 4_000_000);
      foreach (jobs[i]) begin
        expected_beats += dw_beats(jobs[i]);
        conv.submit(jobs[i], 0);
      end
      env.doorbell();
      env.wait_idle(limit);
      foreach (jobs[i]) conv.finish_job(jobs[i]);
    endtask

    task expect_clean();
      env.reg_expect("CNT_RETRIES", REG_CNT_RETRIES, 0);
      env.reg_expect("CNT_TRANSIENT", REG_CNT_TRANSIENT, 0);
    endtask

    // Rows that meet on the same state
    //
    // Short depthwise rows of both formats and every kernel shape, pooling tiles between them, rung together
    // so that each tile's first row follows the last row of another job's tile.
    task test_meet();
      mld_win_job jobs[$];
      env.top.budget = 8_000_000;
      start(16);
      env.mem.set_random(95, 2, 1);
      jobs.push_back(make_dw(FMT_INT8, OFMT_INT8, 6, 1, env.dcols, 3, 3));
      jobs.push_back(make_dw(FMT_BF16, OFMT_FP32, 5, 2, env.dcols - 1, 1, 1));
      jobs.push_back(conv.make_window(OP_MAXPOOL, FMT_INT8, FMT_INT8, 2, 2, env.dcols, 0, 2, 2, 2, 2));
      jobs.push_back(make_dw(FMT_E4M3, OFMT_BF16, 5, 5, 3, 3, 3, 2, 2));
      jobs.push_back(make_dw(FMT_INT8, OFMT_INT32, 4, 3, env.dcols, 1, 1));
      jobs.push_back(conv.make_window(OP_AVGPOOL, FMT_BF16, FMT_BF16, 2, 1, env.dcols, 0, 3, 3, 1, 1, 1, 1, 1, 1,
                                      1, 1));
      jobs.push_back(make_dw(FMT_E5M2, OFMT_FP32, 3, 1, env.dcols, 1, 3));
      jobs.push_back(make_dw(FMT_INT8, OFMT_INT8, 4, 4, env.dcols, 3, 1));
      jobs.push_back(make_dw(FMT_BF16, OFMT_BF16, 4, 1, 2 * env.dcols + 1, 1, 1));
      jobs.push_back(make_dw(FMT_INT8, OFMT_INT32, 3, 1, 1, 1, 1));
      run_together(jobs);
      check_watch("rows that meet");
      expect_clean();
    endtask

    // The last row of one tile against the first row of the next
    //
    // Each pair of jobs is rung together, so that the second job's tile, with fewer lanes and another width,
    // streams while the walk still checks the first job's last row. A NaN in the last walked lane of that row
    // must count against the first job only. Jobs without check rows sit between checked ones.
    task test_tile_meet();
      mld_win_job jobs[$];
      mld_win_job first;
      env.top.budget = 8_000_000;
      start(16);
      env.mem.set_random(95, 2, 1);

      first = make_dw(FMT_BF16, OFMT_FP32, 3, 2, env.dcols, 1, 1);
      set_pixel(first, first.h * first.w - 1, env.dcols - 1, BfNan);
      jobs.push_back(first);
      jobs.push_back(make_dw(FMT_BF16, OFMT_BF16, 4, 6, 3, 1, 1));
      jobs.push_back(make_dw(FMT_INT8, OFMT_INT8, 3, 1, env.dcols, 3, 3));
      jobs.push_back(make_dw(FMT_INT8, OFMT_INT32, 3, 1, env.dcols, 1, 1));
      jobs[3].job.d.check_off = 1;
      jobs.push_back(make_dw(FMT_INT8, OFMT_INT32, 3, 2, 2, 1, 1));
      first = make_dw(FMT_E4M3, OFMT_FP32, 2, 1, env.dcols, 3, 3);
      set_pixel(first, first.h * first.w - 1, 0, 'h7F);
      jobs.push_back(first);
      jobs.push_back(make_dw(FMT_BF16, OFMT_FP32, 2, 5, env.dcols - 1, 3, 3));
      jobs[6].job.d.check_off = 1;
      jobs.push_back(make_dw(FMT_E5M2, OFMT_FP32, 3, 3, 1, 1, 1));
      run_together(jobs);
      foreach (jobs[i])
        $display("[dw_review] %0d: job %0d: %0d tiles, %0d data exceptions in the model, %0d in the record",
                 env.top.cycles, jobs[i].job.index, jobs[i].job.st[4], jobs[i].job.st[6],
                 tbmem_rd32(jobs[i].job.d.s_addr + 24));
      if (jobs[0].job.st[6] < 1 || jobs[5].job.st[6] < 1)
        env.fail("the model gives no data exception for a NaN in the last row");
      check_watch("tiles that meet");
      expect_clean();
    endtask

    // Stride, dilation, padding at both edges, taps that meet only padding in a whole row, odd lane counts
    task test_edges();
      env.top.budget = 10_000_000;
      start();
      env.mem.set_random(85, 10, 1);
      env.mem.rd_jitter = 40;
      run_one(make_dw(FMT_INT8, OFMT_INT32, 9, 9, env.dcols + 1, 3, 3, 2, 1, 1, 0, 0, 1));
      run_one(make_dw(FMT_BF16, OFMT_FP32, 4, 4, env.dcols, 3, 3, 1, 2, 2, 2, 2, 2));
      run_one(make_dw(FMT_E5M2, OFMT_E5M2, 6, 6, 5, 3, 3, 2, 2, 2, 1, 1, 2));
      run_one(make_dw(FMT_INT8, OFMT_INT8, 5, 5, 33, 3, 3));
      run_one(make_dw(FMT_BF16, OFMT_BF16, 3, 3, env.dcols - 1, 2, 2, 1, 1, 1, 0, 1, 0));
      run_one(make_dw(FMT_E4M3, OFMT_FP32, 9, 9, env.dcols, 1, 1, 2, 1, 0, 0, 0, 0));
      run_one(make_dw(FMT_INT8, OFMT_INT32, 2, 1, env.dcols, 3, 3, 1, 1, 2, 2, 2, 2));

      // Rows and tiles that read only padding
      run_one(make_dw(FMT_INT8, OFMT_INT32, 2, 2, env.dcols, 1, 1, 1, 1, 7, 7, 7, 7));
      run_one(make_dw(FMT_BF16, OFMT_FP32, 1, 3, env.dcols, 3, 3, 1, 1, 5, 6, 0, 7));
      check_watch("edges");
      expect_clean();
    endtask

    // INT8 window sums of 256 pixels at the ends of the 16-bit range
    //
    // Channel 0 reads -128 everywhere, so its window sums reach -2^15. Channel 1 reads +127 against weights of
    // -128, and channel 2 alternates against weights of -127.
    task int8_bound_job(int kh, int kw, int width);
      mld_win_job wj = make_dw(FMT_INT8, OFMT_INT8, 2, width, env.dcols, kh, kw);
      for (int p = 0; p < wj.h * wj.w; p++) begin
        set_pixel(wj, p, 0, 8'h80);
        set_pixel(wj, p, 1, 8'h7F);
        set_pixel(wj, p, 2, p % 2 ? 8'h80 : 8'h7F);
      end
      for (int t = 0; t < kh * kw; t++) begin
        set_weight(wj, t, 0, 8'h80);
        set_weight(wj, t, 1, 8'h80);
        set_weight(wj, t, 2, 8'h81);
      end
      $display("[dw_review] %0d: INT8 %0dx%0d, OW %0d, window sums of -128 and +127 pixels", env.top.cycles, kh,
               kw, wj.out_w());
      run_one(wj);
    endtask

    // A row of 256 pixels does not fit the reduced scratchpad (FOOTPRINT), so only the full size reaches -2^15
    task test_int8_bound();
      int width = env.spm_kib >= 512 ? 256 : 128;
      env.top.budget = 10_000_000;
      start();
      env.mem.set_random(95, 2, 1);
      int8_bound_job(1, 1, width);
      int8_bound_job(1, 3, width);
      check_watch("INT8 window sums at the bound");
      expect_clean();
      env.reg_expect("CNT_DATAEXC", REG_CNT_DATAEXC, 0);
    endtask

    // Finite inputs whose window sums overflow
    //
    // Channel 0 reads +1.5*2^127 and -1.5*2^127 in neighbouring pixels: the plain window sum is zero and the
    // absolute sum rounds upward to infinity. Channel 1 reads the largest BF16 value in two pixels of one
    // phase, so its plain sum overflows. Every data pixel stays finite, so only the check rule can call
    // the row a data exception.
    task test_sum_overflow();
      int widths[3] = '{2, 5, 8};
      env.top.budget = 6_000_000;
      start();
      env.mem.set_random(90, 5, 1);
      foreach (widths[i]) begin
        mld_win_job wj = make_dw(FMT_BF16, i == 1 ? OFMT_BF16 : OFMT_FP32, 2, widths[i], env.dcols, 1, 1);
        for (int p = 0; p < wj.h * wj.w; p++) begin
          set_pixel(wj, p, 0, 0);
          set_pixel(wj, p, 1, 0);
        end
        set_pixel(wj, 0, 0, BfHuge);
        set_pixel(wj, 1, 0, BfHugeNeg);
        set_pixel(wj, 0, 1, BfMax);
        set_pixel(wj, widths[i] > 4 ? 4 : 0, 1, BfMax);
        if (widths[i] <= 4) set_pixel(wj, widths[i], 1, BfMax);
        set_weight(wj, 0, 0, BfHalf);
        set_weight(wj, 0, 1, BfHalf);
        $display("[dw_review] %0d: BF16 1x1, OW %0d, window sums that overflow from finite inputs",
                 env.top.cycles, widths[i]);
        run_one(wj);
        if (wj.job.st[6] < 1)
          env.fail($sformatf("the model gives no data exception for an infinite window sum at OW %0d",
                             widths[i]));
        if (wj.job.st[5] != 0) env.fail("the model retries a tile whose window sums overflow");
      end

      // A NaN read by the first and by the last pixel of one-pixel rows
      begin
        mld_win_job wj = make_dw(FMT_BF16, OFMT_FP32, 6, 1, env.dcols, 1, 1);
        set_pixel(wj, 0, 0, BfNan);
        set_pixel(wj, 5, env.dcols - 1, BfNan);
        run_one(wj);
      end
      check_watch("window sums that overflow");
      expect_clean();
    endtask

    // Short rows against a slow store
    //
    // The write port accepts a quarter of the cycles, so the result queue fills and holds the data pixels,
    // while mld_cse combines and the walk runs. Raw 32-bit output takes two writes per row.
    task test_backpressure();
      mld_win_job jobs[$];
      env.top.budget = 20_000_000;
      start(16);
      env.mem.set_random(25, 30, 1);
      env.mem.rd_jitter = 60;
      jobs.push_back(make_dw(FMT_INT8, OFMT_INT32, 12, 1, env.dcols, 1, 1));
      jobs.push_back(make_dw(FMT_BF16, OFMT_FP32, 8, 3, env.dcols, 3, 3));
      jobs.push_back(make_dw(FMT_INT8, OFMT_INT32, 8, 6, env.dcols, 3, 3));
      jobs.push_back(make_dw(FMT_E4M3, OFMT_FP32, 10, 2, env.dcols, 1, 1));
      run_together(jobs, 16_000_000);
      check_watch("slow store");
      expect_clean();
    endtask

    // Random short layers in groups rung together
    //
    // Shapes, formats, strides, dilations and paddings are drawn so that most rows are shorter than the walk,
    // with pooling jobs and jobs without check rows mixed in.
    function mld_win_job draw_job();
      int formats[4] = '{FMT_INT8, FMT_E4M3, FMT_E5M2, FMT_BF16};
      int fmt = formats[$urandom % 4];
      int kh = 1 + $urandom % 3;
      int kw = 1 + $urandom % 3;
      int stride = 1 + $urandom % 2;
      int dilation = 1 + $urandom % 2;
      int pads[4];
      int h = 1 + $urandom % 6;
      int w = 1 + $urandom % 9;
      int c = $urandom % 5 == 0 ? 33 : 1 + $urandom % (2 * env.dcols + 1);
      int ofmt;
      int kind = $urandom % 8;
      mld_win_job wj;
      foreach (pads[i]) pads[i] = $urandom % 3;
      if (h + pads[0] + pads[1] < dilation * (kh - 1) + 1) pads[1] = dilation * (kh - 1) + 1 - h - pads[0];
      if (w + pads[2] + pads[3] < dilation * (kw - 1) + 1) pads[3] = dilation * (kw - 1) + 1 - w - pads[2];
      if (kind == 0) begin
        wj = conv.make_window($urandom % 2 ? OP_MAXPOOL : OP_AVGPOOL, fmt, fmt, h, w, c, 0, kh, kw, stride, stride,
                              dilation, dilation, pads[0], pads[1], pads[2], pads[3]);
      end else begin
        if (fmt == FMT_INT8) ofmt = $urandom % 2 ? OFMT_INT8 : OFMT_INT32;
        else ofmt = $urandom % 2 ? OFMT_FP32 : (fmt == FMT_BF16 ? OFMT_BF16 : fmt);
        wj = make_dw(fmt, ofmt, h, w, c, kh, kw, stride, dilation, pads[0], pads[1], pads[2], pads[3]);
        if (kind == 1) wj.job.d.check_off = 1;
      end
      return wj;
    endfunction

    task test_sweep();
      int groups = 12;
      env.top.budget = 30_000_000;
      start(16);
      for (int g = 0; g < groups; g++) begin
        mld_win_job jobs[$];
        env.mem.set_random(g % 3 == 0 ? 30 : 90, g % 3 == 0 ? 30 : 5, 1);
        env.mem.rd_jitter = g % 2 ? 40 : 0;
        for (int i = 0; i < 4; i++) jobs.push_back(draw_job());
        $display("[dw_review] %0d: group %0d", env.top.cycles, g);
        run_together(jobs, 4_000_000);
      end
      check_watch("random short layers");
      expect_clean();
      env.reg_expect("CNT_DATAEXC", REG_CNT_DATAEXC, 0);
    endtask

    // Two committed columns, so that window tiles are DCOLS-1 lanes wide
    task test_narrowed();
      longint map = (64'd1 << 3) | (64'd1 << (env.dcols + 1));
      env.top.budget = 10_000_000;
      start();
      env.mem.set_random(90, 5, 1);
      env.reg_write(REG_FAULT_MAP_LO, map[31:0]);
      env.reg_write(REG_FAULT_MAP_HI, 32'(map[63:32]));
      env.fmap_lo = map[31:0];
      env.fmap_hi = map[63:32];
      narrowed = 1;
      run_one(make_dw(FMT_INT8, OFMT_INT8, 6, 6, 2 * env.dcols, 3, 3));
      run_one(make_dw(FMT_BF16, OFMT_FP32, 8, 3, 2 * env.dcols - 2, 1, 1));
      run_one(make_dw(FMT_E5M2, OFMT_BF16, 7, 7, env.dcols - 1, 3, 3, 2, 1));
      run_one(make_dw(FMT_INT8, OFMT_INT32, 4, 1, 33, 1, 3));
      run_one(conv.make_window(OP_MAXPOOL, FMT_BF16, FMT_BF16, 6, 6, env.dcols + 3, 0, 3, 3, 1, 1, 1, 1, 1, 1, 1,
                               1));
      check_watch("narrowed tiles");
      expect_clean();
      env.reg_write(REG_FAULT_MAP_LO, 0);
      env.reg_write(REG_FAULT_MAP_HI, 0);
      env.fmap_lo = 0;
      env.fmap_hi = 0;
      narrowed = 0;
    endtask

    // Reset in the middle of a checked row, then the same layer again
    task reset_case(int fmt, int ofmt, int kernel, int width, int rows_before);
      mld_win_job wj = make_dw(fmt, ofmt, 8, width, env.dcols, kernel, kernel);
      int start_rows;
      longint start_cycle;
      conv.submit(wj);
      start_rows = watch_checked_rows;
      start_cycle = env.top.cycles;

      // Wait for a row in flight
      while (!(watch_checked_rows - start_rows >= rows_before && watch_mid_row) &&
             env.top.cycles - start_cycle < 400_000)
        @(posedge env.top.clk);
      $display("[dw_review] %0d: reset with %0d checked rows done, mid-row %0d", env.top.cycles,
               watch_checked_rows - start_rows, watch_mid_row);
      if (!watch_mid_row) env.fail("the job never reached a row in flight");

      // Reset the engine
      @(negedge env.top.clk);
      env.top.rst_n = 1'b0;
      repeat (6) @(negedge env.top.clk);
      env.top.rst_n = 1'b1;
      env.wait_cycles(3);
      if (conv.partial_check(wj) != 0) env.fail("the interrupted job wrote bytes that are not results");
      sb_accept_outputs(wj.job.handle, 0);
      sb_release(wj.job.handle);
      env.ring_head = 0;
      env.ring_tail = 0;
      env.fmap_lo = 0;
      env.fmap_hi = 0;
      env.ring_setup(8);

      // Run the layer again from a clean engine
      begin
        mld_win_job again = make_dw(fmt, ofmt, 8, width, env.dcols, kernel, kernel);
        watch_clear();
        expected_beats = 0;
        run_one(again);
        check_watch($sformatf("after the reset (%0dx%0d, OW %0d)", kernel, kernel, width));
      end
      expect_clean();
    endtask

    task test_reset();
      env.top.budget = 8_000_000;
      start();
      env.mem.set_random(90, 5, 1);
      reset_case(FMT_INT8, OFMT_INT8, 1, 3, 2);
      reset_case(FMT_BF16, OFMT_FP32, 3, 5, 1);
      reset_case(FMT_INT8, OFMT_INT32, 3, 9, 3);
    endtask

    // Bits 20 and 21 of one lane held on one chosen row of a job of short rows
    //
    // The fault passes the stream parity, so only the lane's identity can catch it. The row fails once and
    // its tile passes the retry, which the model does not know, so the retry and the transient are added.
    task pair_row_case(int fmt, int ofmt, int kernel, int width, int lane, int row);
      mld_win_job wj;
      mld_job job;
      int row_beats = (fmt == FMT_INT8 ? width + 2 : width + 3) * kernel * kernel;
      env.start_test();
      env.mem.set_random(90, 5, 1);
      $display("[dw_review] %0d: %s depthwise %0dx%0d, OW %0d, bits 20 and 21 of lane %0d held on row %0d",
               env.top.cycles, fmt == FMT_INT8 ? "INT8" : "BF16", kernel, kernel, width, lane, row);
      wj = make_dw(fmt, ofmt, 24, width, env.dcols, kernel, kernel);
      job = wj.job;

      // Clear the faulty FP lane, so that both held bits flip on every beat and the stream parity misses them
      if (fmt != FMT_INT8) for (int p = 0; p < wj.h * wj.w; p++) set_pixel(wj, p, lane, 0);
      conv.submit(wj, 0);
      job.st[3] += 1 << 8;
      job.st[5] += 1;
      sb_expect_status(job.handle, 3, job.st[3]);
      sb_expect_status(job.handle, 5, job.st[5]);

      mld_top_rcase_dw_walk_pkg::pair_hits = 0;
      mld_top_rcase_dw_walk_pkg::pair_rows_seen = 0;
      mld_top_rcase_dw_walk_pkg::pair_row = row;
      mld_top_rcase_dw_walk_pkg::pair_lane = lane;
      env.doorbell();
      env.wait_idle(2_000_000);
      mld_top_rcase_dw_walk_pkg::pair_lane = -1;
      $display("[dw_review] %0d: job %0d: %0d rows streamed, %0d transfers held, word 3 0x%08h, %0d retries",
               env.top.cycles, job.index, mld_top_rcase_dw_walk_pkg::pair_rows_seen,
               mld_top_rcase_dw_walk_pkg::pair_hits, tbmem_rd32(job.d.s_addr + 12), tbmem_rd32(job.d.s_addr + 20));
      if (mld_top_rcase_dw_walk_pkg::pair_hits != row_beats)
        env.fail($sformatf("%0d transfers held, expected the %0d of one row", mld_top_rcase_dw_walk_pkg::pair_hits,
                           row_beats));
      if (mld_top_rcase_dw_walk_pkg::pair_rows_seen <= wj.out_h())
        env.fail($sformatf("%0d rows streamed, expected the job's %0d and the rows of its retry",
                           mld_top_rcase_dw_walk_pkg::pair_rows_seen, wj.out_h()));
      conv.finish_job(wj);
      env.reg_expect("CNT_RETRIES", REG_CNT_RETRIES, 1);
      env.reg_expect("CNT_TRANSIENT", REG_CNT_TRANSIENT, 1);
    endtask

    // Bits 20 and 21 of the last lane held on the last row of a one-tile job, with a narrower job behind it
    //
    // The walk reaches the held lane while the next tile streams. Only the first job's tile may fail, once.
    task pair_meet_case(int fmt, int ofmt, int width, int lane);
      mld_win_job wj;
      mld_win_job next;
      mld_job job;
      int row_beats = fmt == FMT_INT8 ? width + 2 : width + 3;
      env.start_test();
      env.mem.set_random(95, 2, 1);
      wj = make_dw(fmt, ofmt, 4, width, env.dcols, 1, 1);
      next = make_dw(fmt, ofmt, 3, width + 2, 3, 1, 1);
      job = wj.job;
      $display("[dw_review] %0d: %s 1x1, OW %0d, bits 20 and 21 of lane %0d held on the last row, %0d-lane job behind",
               env.top.cycles, fmt == FMT_INT8 ? "INT8" : "BF16", width, lane, next.c);
      if (fmt != FMT_INT8) for (int p = 0; p < wj.h * wj.w; p++) set_pixel(wj, p, lane, 0);
      conv.submit(wj, 0);
      conv.submit(next, 0);
      if (job.st[4] != 1) env.fail($sformatf("the model plans %0d tiles, expected one", job.st[4]));
      job.st[3] += 1 << 8;
      job.st[5] += 1;
      sb_expect_status(job.handle, 3, job.st[3]);
      sb_expect_status(job.handle, 5, job.st[5]);

      mld_top_rcase_dw_walk_pkg::pair_hits = 0;
      mld_top_rcase_dw_walk_pkg::pair_rows_seen = 0;
      mld_top_rcase_dw_walk_pkg::pair_row = wj.out_h() - 1;
      mld_top_rcase_dw_walk_pkg::pair_lane = lane;
      env.doorbell();
      env.wait_idle(2_000_000);
      mld_top_rcase_dw_walk_pkg::pair_lane = -1;
      $display("[dw_review] %0d: %0d rows streamed, %0d transfers held, word 3 0x%08h, %0d retries, next job %0d retries",
               env.top.cycles, mld_top_rcase_dw_walk_pkg::pair_rows_seen, mld_top_rcase_dw_walk_pkg::pair_hits,
               tbmem_rd32(job.d.s_addr + 12), tbmem_rd32(job.d.s_addr + 20), tbmem_rd32(next.job.d.s_addr + 20));
      if (mld_top_rcase_dw_walk_pkg::pair_hits != row_beats)
        env.fail($sformatf("%0d transfers held, expected the %0d of one row", mld_top_rcase_dw_walk_pkg::pair_hits,
                           row_beats));
      conv.finish_job(wj);
      conv.finish_job(next);
      env.reg_expect("CNT_RETRIES", REG_CNT_RETRIES, 1);
      env.reg_expect("CNT_TRANSIENT", REG_CNT_TRANSIENT, 1);
    endtask

    // Bits 20 and 21 held on the last lane of a narrowed tile, and on the lane past it
    task pair_narrowed_case(int lane, bit in_tile);
      longint map = (64'd1 << 3) | (64'd1 << (env.dcols + 1));
      mld_win_job wj;
      mld_job job;
      env.start_test();
      env.mem.set_random(95, 2, 1);
      env.reg_write(REG_FAULT_MAP_LO, map[31:0]);
      env.reg_write(REG_FAULT_MAP_HI, 32'(map[63:32]));
      env.fmap_lo = map[31:0];
      env.fmap_hi = map[63:32];
      wj = make_dw(FMT_INT8, OFMT_INT32, 6, 2, env.dcols, 1, 1);
      job = wj.job;
      $display("[dw_review] %0d: INT8 1x1 on %0d-lane tiles, bits 20 and 21 of lane %0d held on row 1", env.top.cycles,
               env.dcols - 1, lane);
      conv.submit(wj, 0);
      if (in_tile) begin
        job.st[3] += 1 << 8;
        job.st[5] += 1;
        sb_expect_status(job.handle, 3, job.st[3]);
        sb_expect_status(job.handle, 5, job.st[5]);
      end
      mld_top_rcase_dw_walk_pkg::pair_hits = 0;
      mld_top_rcase_dw_walk_pkg::pair_rows_seen = 0;
      mld_top_rcase_dw_walk_pkg::pair_row = 1;
      mld_top_rcase_dw_walk_pkg::pair_lane = lane;
      env.doorbell();
      env.wait_idle(2_000_000);
      mld_top_rcase_dw_walk_pkg::pair_lane = -1;
      $display("[dw_review] %0d: %0d transfers held, word 3 0x%08h, %0d retries", env.top.cycles,
               mld_top_rcase_dw_walk_pkg::pair_hits, tbmem_rd32(job.d.s_addr + 12), tbmem_rd32(job.d.s_addr + 20));
      if (mld_top_rcase_dw_walk_pkg::pair_hits == 0) env.fail("the held pair never met a transfer");
      conv.finish_job(wj);
      env.reg_expect("CNT_RETRIES", REG_CNT_RETRIES, in_tile ? 1 : 0);
      env.reg_expect("CNT_TRANSIENT", REG_CNT_TRANSIENT, in_tile ? 1 : 0);
      env.reg_write(REG_FAULT_MAP_LO, 0);
      env.reg_write(REG_FAULT_MAP_HI, 0);
      env.fmap_lo = 0;
      env.fmap_hi = 0;
    endtask

    // A NaN and a held lane pair in the same lane of a one-row tile
    //
    // The lane's other inputs are zero, so that every transfer of the lane passes the stream parity, and the NaN
    // makes the lane's identity not evaluable on the only row. Only the ones pixel can still fail the lane.
    // The layer runs once without the fault, for the lane's good outputs, and once with it. A finite output of
    // the lane that differs from the good run must not be released.
    function void copy_words(longint from, longint to, longint bytes);
      for (longint offset = 0; offset < bytes; offset += 4) tbmem_wr32(to + offset, tbmem_rd32(from + offset));
    endfunction

    task dexc_same_lane_case(int lane, int width);
      mld_win_job good;
      mld_win_job bad;
      mld_job job;
      logic [31:0] expected[$];
      int finite = 0;
      int wrong = 0;
      int code;
      env.start_test();
      env.mem.set_random(95, 2, 1);
      $display("[dw_review] %0d: BF16 3x3, one row of %0d pixels, lane %0d reads a NaN and holds bits 20 and 21",
               env.top.cycles, width, lane);
      good = make_dw(FMT_BF16, OFMT_FP32, 1, width, env.dcols, 3, 3);
      for (int p = 0; p < width; p++) set_pixel(good, p, lane, 0);
      set_pixel(good, 0, lane, BfNan);
      conv.run_window(good);
      if (good.job.st[6] < 1) env.fail("the model gives no data exception for the NaN");
      for (int ox = 0; ox < width; ox++) begin
        logic [31:0] word = tbmem_rd32(good.job.d.c_addr + (ox * 32 + lane) * 4);
        expected.push_back(word);
        if (word[30:23] != 8'hFF) finite++;
      end

      // Run the same layer with the pair held on every transfer of the lane
      bad = make_dw(FMT_BF16, OFMT_FP32, 1, width, env.dcols, 3, 3);
      copy_words(good.job.d.a_addr, bad.job.d.a_addr, width * 32 * 2);
      copy_words(good.job.d.b_addr, bad.job.d.b_addr, 9 * 32 * 2);
      copy_words(good.job.d.p_addr, bad.job.d.p_addr, 384);
      job = bad.job;
      job.expect_code = -1;
      conv.submit(bad, 0);
      tbmem_region_add(job.d.c_addr, job.d.c_addr + bad.out_size());
      tbmem_region_unchecked(job.d.c_addr, job.d.c_addr + bad.out_size());
      tbmem_region_unchecked(job.d.s_addr, job.d.s_addr + 32);
      mld_top_rcase_dw_walk_pkg::pair_hits = 0;
      mld_top_rcase_dw_walk_pkg::pair_rows_seen = 0;
      mld_top_rcase_dw_walk_pkg::pair_row = -1;
      mld_top_rcase_dw_walk_pkg::pair_lane = lane;
      env.doorbell();
      conv.wait_fatal_end(2_000_000);
      mld_top_rcase_dw_walk_pkg::pair_lane = -1;

      // Compare the lane's finite outputs with the good run, or require no stored byte after a failure
      code = tbmem_rd32(job.d.s_addr) & 8'hFF;
      if (code == ERR_NONE)
        for (int ox = 0; ox < width; ox++)
          if (expected[ox][30:23] != 8'hFF && tbmem_rd32(job.d.c_addr + (ox * 32 + lane) * 4) != expected[ox])
            wrong++;
      $display("[dw_review] %0d: %0d transfers held, code 0x%02h, %0d retries, %0d data exceptions, %0d output bytes stored, %0d of %0d finite outputs of lane %0d wrong",
               env.top.cycles, mld_top_rcase_dw_walk_pkg::pair_hits, code, tbmem_rd32(job.d.s_addr + 20),
               tbmem_rd32(job.d.s_addr + 24), tbmem_written_bytes(job.d.c_addr, job.d.c_addr + bad.out_size()),
               wrong, finite, lane);
      if (mld_top_rcase_dw_walk_pkg::pair_hits == 0) env.fail("the held pair never met a transfer");
      if (finite == 0) env.fail("the lane has no finite output to compare");
      if (code == ERR_NONE && wrong > 0)
        env.fail($sformatf("%0d finite outputs of lane %0d were released wrong as a data exception", wrong, lane));
      if (code != ERR_NONE && tbmem_written_bytes(job.d.c_addr, job.d.c_addr + bad.out_size()) != 0)
        env.fail("the failed job stored output bytes");
      sb_accept_outputs(job.handle, 0);
      sb_release(job.handle);
    endtask

    task test_dexc_same_lane();
      env.top.budget = 6_000_000;
      if (!win_force_built) begin
        env.fail("the window stream force is not built into this testbench");
        return;
      end
      env.allow_alarms = 1;
      dexc_same_lane_case(env.dcols - 1, 8);
      dexc_same_lane_case(0, 5);
    endtask

    // Rows of 1x1 INT8 of several widths, to count the rows whose check pixels wait for the walk
    task test_walk_wait();
      int widths[6] = '{1, 4, 8, 16, 24, 30};
      env.top.budget = 8_000_000;
      start();
      foreach (widths[i]) begin
        watch_clear();
        expected_beats = 0;
        run_one(make_dw(FMT_INT8, OFMT_INT8, 12, widths[i], env.dcols, 1, 1));
        check_watch($sformatf("INT8 1x1 OW %0d", widths[i]));
      end
      expect_clean();
    endtask

    task test_pair_rows();
      env.top.budget = 12_000_000;
      if (!win_force_built) begin
        env.fail("the window stream force is not built into this testbench");
        return;
      end
      env.allow_alarms = 1;
      pair_row_case(FMT_INT8, OFMT_INT32, 1, 1, env.dcols - 1, 0);
      pair_row_case(FMT_INT8, OFMT_INT8, 1, 1, 0, 11);
      pair_row_case(FMT_INT8, OFMT_INT32, 1, 2, env.dcols - 1, 12);
      pair_row_case(FMT_BF16, OFMT_FP32, 1, 1, env.dcols - 1, 0);
      pair_row_case(FMT_BF16, OFMT_BF16, 3, 2, 0, 5);
      pair_row_case(FMT_INT8, OFMT_INT8, 3, 1, env.dcols - 1, 7);
      pair_meet_case(FMT_INT8, OFMT_INT32, 1, env.dcols - 1);
      pair_meet_case(FMT_BF16, OFMT_FP32, 2, env.dcols - 1);
      pair_narrowed_case(env.dcols - 2, 1);
      pair_narrowed_case(env.dcols - 1, 0);
    endtask

    // Run the named case, or leave found clear for a name of another group
    static task run(mld_top_tests env, string name, output bit found);
      mld_top_rcase_dw_review test = new(env);
      found = 1;
      case (name)
        "dw_review_meet": test.test_meet();
        "dw_review_tile_meet": test.test_tile_meet();
        "dw_review_edges": test.test_edges();
        "dw_review_int8_bound": test.test_int8_bound();
        "dw_review_sum_overflow": test.test_sum_overflow();
        "dw_review_backpressure": test.test_backpressure();
        "dw_review_narrowed": test.test_narrowed();
        "dw_review_sweep": test.test_sweep();
        "dw_review_reset": test.test_reset();
        "dw_review_pair_rows": test.test_pair_rows();
        "dw_review_dexc_same_lane": test.test_dexc_same_lane();
        "dw_review_walk_wait": test.test_walk_wait();
        default: found = 0;
      endcase
      watch_on = 0;
    endtask
  endclass
endpackage

// Watch the window stream for the check timing rules
//
// A row is checked when a tap of another kind than its first pixel's follows, which is its window-sum pixel.
// The gap runs from the last tap of the checked row before to that first check tap.
module mld_top_dw_review_watch #(
    parameter int DCOLS = 8
) (
    input logic clk
);
  bit row_open = 1'b0;
  bit row_checked = 1'b0;
  logic [1:0] row_kind = '0;
  longint cycle = 0;
  longint last_checked_end = -1;
  bit fp_taken_before = 1'b0;

  always @(negedge clk) begin
    bit taken;
    bit cse_taken;
    int gap;
    cycle++;
    taken = mld_top_tb.dut.feed_win_valid === 1'b1 && mld_top_tb.dut.vpu_win_ready === 1'b1;
    cse_taken = mld_top_tb.dut.feed_cse_win_valid === 1'b1 && mld_top_tb.dut.cse_win_ready === 1'b1;

    if (mld_top_tb.rst_n !== 1'b1 || !mld_top_rcase_dw_review_pkg::watch_on) begin
      row_open = 1'b0;
      row_checked = 1'b0;
      last_checked_end = -1;
      fp_taken_before = 1'b0;
      mld_top_rcase_dw_review_pkg::watch_mid_row = 1'b0;
    end else begin
      // Count the data beats of mld_cse and FP beats on consecutive cycles
      if (cse_taken) mld_top_rcase_dw_review_pkg::watch_cse_beats++;
      if (cse_taken && mld_top_tb.dut.feed_cse_win_int !== 1'b1 && fp_taken_before)
        mld_top_rcase_dw_review_pkg::watch_fp_back_to_back++;
      fp_taken_before = cse_taken && mld_top_tb.dut.feed_cse_win_int !== 1'b1;

      // Follow the rows of the stream
      if (taken) begin
        mld_top_rcase_dw_review_pkg::watch_transfers++;
        if (!row_open) begin
          row_open = 1'b1;
          row_checked = 1'b0;
          row_kind = mld_top_tb.dut.feed_win_kind;
        end else if (!row_checked && mld_top_tb.dut.feed_win_kind !== row_kind) begin
          row_checked = 1'b1;
          if (last_checked_end >= 0) begin
            gap = int'(cycle - last_checked_end);
            if (mld_top_rcase_dw_review_pkg::watch_min_gap < 0 || gap < mld_top_rcase_dw_review_pkg::watch_min_gap)
              mld_top_rcase_dw_review_pkg::watch_min_gap = gap;
            if (gap < DCOLS + 8) begin
              mld_top_rcase_dw_review_pkg::watch_short_gaps++;
              $display("[dw_review] check tap %0d cycles after the last tap of the checked row before", gap);
            end
            if (gap == DCOLS + 8) mld_top_rcase_dw_review_pkg::watch_binding_gaps++;
          end
        end
        if (mld_top_tb.dut.feed_win_rlast === 1'b1) begin
          if (row_checked) begin
            last_checked_end = cycle;
            mld_top_rcase_dw_review_pkg::watch_checked_rows++;
          end
          row_open = 1'b0;
        end
      end
      mld_top_rcase_dw_review_pkg::watch_mid_row = row_open && !row_checked;
    end
  end
endmodule

bind mld_top_tb mld_top_dw_review_watch #(.DCOLS(DCOLS)) u_dw_review_watch (.clk(clk));
