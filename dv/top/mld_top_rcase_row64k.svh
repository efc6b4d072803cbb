// Window jobs with input rows of 64 KiB or more
package mld_top_rcase_row64k_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;

  // Read requests on the memory port, one flag per 32-byte beat of the watched range
  longint watch_lo = 0;
  longint watch_hi = 0;
  bit watch_beats[];
  longint watch_bursts = 0;
  longint watch_requests = 0;

  function automatic void watch_range(longint lo, longint hi);
    watch_lo = lo;
    watch_hi = hi;
    watch_beats = new[(hi - lo + 31) / 32];
    watch_bursts = 0;
    watch_requests = 0;
  endfunction

  function automatic void watch_request(longint addr, int len);
    bit hit = 0;
    watch_requests++;
    for (int beat = 0; beat <= len; beat++) begin
      longint at = addr + 32 * beat;
      if (at >= watch_lo && at < watch_hi) begin
        watch_beats[(at-watch_lo)/32] = 1'b1;
        hit = 1;
      end
    end
    if (hit) watch_bursts++;
  endfunction

  function automatic longint watch_missing();
    longint missing = 0;
    foreach (watch_beats[i]) if (!watch_beats[i]) missing++;
    return missing;
  endfunction

  class mld_top_rcase_row64k;
    mld_top_tests env;
    mld_top_conv conv;

    function new(mld_top_tests env);
      this.env = env;
      this.conv = new(env);
    endfunction

    task start();
      env.top.budget = 40_000_000;
      env.start_test(8);
      env.mem.set_random(80, 10, 1);
      env.mem.rd_jitter = 40;
    endtask

    function longint a_size(mld_win_job wj);
      return blocks(wj.c) * wj.h * wj.w * 32 * elem_bytes(wj.job.d.fmt_a);
    endfunction

    function longint row_bytes(mld_win_job wj);
      return longint'(wj.w) * 32 * elem_bytes(wj.job.d.fmt_a);
    endfunction

    function mld_win_job make(int op, int fmt, int ofmt, int h, int w, int c, int co, int kh, int kw, int sh,
                              int sw, int dh = 1, int dw = 1, int pt = 0, int pb = 0, int pl = 0, int pr = 0);
      return conv.make_window(op, fmt, ofmt, h, w, c, co, kh, kw, sh, sw, dh, dw, pt, pb, pl, pr);
    endfunction

    // Put the status record behind the job's last region and close the window around its regions
    //
    // The status record moves from the status area into the heap, so that the window spans the job's own
    // regions and nothing else. A transfer that strays past the A region then leaves the window. The region
    // named by last (A, B, C, P, D or R) is then copied behind the status record, so that it ends exactly at
    // the window limit. A moved A of a window job gets a fresh input instead.
    function void fit_window(mld_win_job wj, string last = "");
      desc_t d = wj.job.d;
      longint lo;
      longint hi;
      longint a_bytes_job = wj.op == OP_GEMM ? a_bytes(d) : a_size(wj);
      longint b_bytes_job = wj.op == OP_GEMM ? b_bytes(d) : wj.op == OP_CONV ?
          blocks(wj.co) * wj.k_len() * 32 * elem_bytes(d.fmt_b) : wj.op == OP_DW ?
          blocks(wj.c) * wj.kh * wj.kw * 32 * elem_bytes(d.fmt_b) : 0;
      longint c_bytes_job = wj.op == OP_GEMM ? c_bytes(d) : wj.out_size();
      longint p_bytes_job = wj.op == OP_GEMM ? p_bytes(d) : (wj.op == OP_CONV || wj.op == OP_DW) ?
          blocks(wj.channels_out()) * 384 : 0;
      longint d_bytes_job = d.dump ? env.dump_bytes(d) : 0;

      // Move the status record and the chosen region to the top of the heap
      d.s_addr = env.alloc(32);
      tbmem_fill(d.s_addr, 32, 8'hEE);
      case (last)
        "A":
        if (wj.op == OP_GEMM) begin
          d.a_addr = move(d.a_addr, a_bytes_job);
        end else begin
          d.a_addr = env.alloc(a_bytes_job);
          tbgen_matrix(d.a_addr, d.fmt_a, wj.h * wj.w, wj.c, GEN_RANDOM, 1.0);
        end
        "B": d.b_addr = move(d.b_addr, b_bytes_job);
        "C": d.c_addr = move(d.c_addr, c_bytes_job);
        "P": d.p_addr = move(d.p_addr, p_bytes_job);
        "D": begin
          d.d_addr = env.alloc(d_bytes_job, 4096);
          tbmem_fill(d.d_addr, d_bytes_job, 0);
        end
        "R": wj.r_addr = move(wj.r_addr, c_bytes_job);
        default: ;
      endcase
      if (wj.op != OP_GEMM) d.d_addr = d.c_addr;

      // Close the window around every region the job touches
      lo = d.a_addr;
      hi = d.a_addr + a_bytes_job;
      widen(lo, hi, d.c_addr, c_bytes_job);
      widen(lo, hi, d.s_addr, 32);
      if (b_bytes_job > 0) widen(lo, hi, d.b_addr, b_bytes_job);
      if (p_bytes_job > 0) widen(lo, hi, d.p_addr, p_bytes_job);
      if (d.dump) widen(lo, hi, d.d_addr, d_bytes_job);
      if (wj.residual) widen(lo, hi, wj.r_addr, c_bytes_job);
      d.win_base = lo;
      d.win_limit = hi;
      wj.job.d = d;
    endfunction

    function longint move(longint from, longint size);
      longint to = env.alloc(size);
      for (longint i = 0; i < size; i += 4) tbmem_wr32(to + i, tbmem_rd32(from + i));
      return to;
    endfunction

    function void widen(inout longint lo, inout longint hi, input longint base, input longint size);
      if (base < lo) lo = base;
      if (base + size > hi) hi = base + size;
    endfunction

    // Run one job that must complete, and check that every beat of its A region was requested
    task run_read(string what, mld_win_job wj);
      longint a_lo = wj.job.d.a_addr;
      longint a_hi = a_lo + a_size(wj);
      longint missing;
      $display("[row64k] %0d: %s: row of %0d bytes, A 0x%0h to 0x%0h, window 0x%0h to 0x%0h, OH %0d OW %0d",
               env.top.cycles, what, row_bytes(wj), a_lo, a_hi, wj.job.d.win_base, wj.job.d.win_limit,
               wj.out_h(), wj.out_w());
      if (wj.job.expect_code != ERR_NONE) env.fail($sformatf("%s: the job is not expected to complete", what));
      watch_range(a_lo, a_hi);
      conv.run_window(wj);

      // Report the reads of A and the status record
      missing = watch_missing();
      $display("[row64k] %0d: %s: status 0x%08h, %0d tiles (model %0d), %0d read bursts into A, %0d of %0d beats of A not requested",
               env.top.cycles, what, tbmem_rd32(wj.job.d.s_addr), tbmem_rd32(wj.job.d.s_addr + 16), wj.job.st[4],
               watch_bursts, missing, watch_beats.size());
      if (watch_bursts == 0) env.fail($sformatf("%s: no read of the A region appeared on the memory port", what));
      else if (missing != 0)
        env.fail($sformatf("%s: %0d of the %0d beats of the A region were never requested", what, missing,
                           watch_beats.size()));
      env.expect_eq({what, ": tiles released"}, tbmem_rd32(wj.job.d.s_addr + 16), wj.job.st[4]);
    endtask

    // Run one descriptor that the validator must refuse with the given code
    task run_refused(string what, mld_win_job wj, int code);
      wj.job.expect_code = code;
      $display("[row64k] %0d: %s: row of %0d bytes, OH %0d OW %0d, must give code 0x%02h", env.top.cycles, what,
               row_bytes(wj), wj.out_h(), wj.out_w(), code);
      conv.run_window(wj);
    endtask

    // Check each BF16 output pixel of a 1x1 max pooling job of one row against its input pixel
    task expect_picked(mld_win_job wj);
      int bad = 0;
      for (int ox = 0; ox < wj.out_w(); ox++)
        for (int channel = 0; channel < wj.c; channel++) begin
          longint in_at = wj.job.d.a_addr + (longint'(ox * wj.sw) * 32 + channel) * 2;
          longint out_at = wj.job.d.c_addr + (longint'(ox) * 32 + channel) * 2;
          int value = tbmem_rd8(in_at) | tbmem_rd8(in_at + 1) << 8;
          int result = tbmem_rd8(out_at) | tbmem_rd8(out_at + 1) << 8;
          bit nan = value[14:7] == 8'hFF && value[6:0] != 0;
          bit result_nan = result[14:7] == 8'hFF && result[6:0] != 0;
          if (nan ? !result_nan : result != value) begin
            if (bad < 4)
              $display("[row64k] output pixel %0d channel %0d is 0x%04h, input pixel %0d holds 0x%04h", ox, channel,
                       result, ox * wj.sw, value);
            bad++;
          end
        end
      $display("[row64k] %0d: %0d of %0d output elements differ from their input pixel", env.top.cycles, bad,
               wj.out_w() * wj.c);
      if (bad != 0) env.fail($sformatf("%0d output elements of the 1x1 max pooling differ from their input", bad));
    endtask

    // Max pooling of one 64 KiB row
    //
    // The job of the report: BF16, H 1, W 1024, C 32, 1x1, SW 4, window around the job's regions. Its two
    // band buffers and four staging buffers fill the scratchpad half exactly. The same job follows with the
    // window over the whole memory.
    task test_maxpool();
      mld_win_job wj;
      start();
      wj = make(OP_MAXPOOL, FMT_BF16, FMT_BF16, 1, 1024, 32, 0, 1, 1, 1, 4);
      fit_window(wj);
      run_read("MAXPOOL BF16 1x1024x32, 1x1, SW 4", wj);
      expect_picked(wj);

      wj = make(OP_MAXPOOL, FMT_BF16, FMT_BF16, 1, 1024, 32, 0, 1, 1, 1, 4);
      run_read("MAXPOOL BF16 1x1024x32, 1x1, SW 4, window over all memory", wj);
      expect_picked(wj);

      wj = make(OP_MAXPOOL, FMT_BF16, FMT_BF16, 1, 1024, 32, 0, 1, 1, 1, 4);
      fit_window(wj, "A");
      run_read("MAXPOOL BF16 1x1024x32, 1x1, SW 4, A at the window limit", wj);
      expect_picked(wj);
    endtask

    // Average pooling of rows of 64 KiB and more
    //
    // A 3x3 window with padding on one row, then three tiles of one 96,000-byte row each (W 1500 is no power
    // of two). A 3x3 window over two such rows needs two bands of two rows, which fill the half alone, so it
    // must give FOOTPRINT.
    task test_avgpool();
      mld_win_job wj;
      start();
      wj = make(OP_AVGPOOL, FMT_BF16, FMT_BF16, 1, 1024, 32, 0, 3, 3, 1, 4, 1, 1, 1, 1, 1, 1);
      fit_window(wj);
      run_read("AVGPOOL BF16 1x1024x32, 3x3, SW 4, padding 1", wj);

      wj = make(OP_AVGPOOL, FMT_BF16, FMT_BF16, 3, 1500, 32, 0, 1, 1, 1, 7);
      fit_window(wj);
      run_read("AVGPOOL BF16 3x1500x32, 1x1, SW 7", wj);

      wj = make(OP_AVGPOOL, FMT_BF16, FMT_BF16, 2, 1024, 32, 0, 3, 3, 1, 4, 1, 1, 1, 1, 1, 1);
      fit_window(wj);
      run_refused("AVGPOOL BF16 2x1024x32, 3x3, padding 1, band of two rows", wj, ERR_FOOTPRINT);
    endtask

    // Depthwise convolution of 64 KiB rows, two channel groups
    //
    // A 3x3 window with padding on one row to BF16, then two rows of 70,400 bytes with a 1x3 window to raw
    // FP32, C 40, so that the second group holds eight channels. The second job's A ends at the window limit.
    task test_dw();
      mld_win_job wj;
      start();
      wj = make(OP_DW, FMT_BF16, OFMT_BF16, 1, 1024, 64, 0, 3, 3, 1, 4, 1, 1, 1, 1, 1, 1);
      fit_window(wj);
      run_read("DW BF16 1x1024x64 to BF16, 3x3, SW 4, padding 1", wj);

      wj = make(OP_DW, FMT_BF16, OFMT_FP32, 2, 1100, 40, 0, 1, 3, 1, 7, 1, 1, 0, 0, 1, 1);
      fit_window(wj, "A");
      run_read("DW BF16 2x1100x40 to FP32, 1x3, SW 7, padding 0,0,1,1", wj);
    endtask

    // Convolution of 64 KiB rows
    //
    // A 3x3 window with padding on one row and CO 40, two rows of 76,800 bytes with C 20 to raw FP32, and a
    // 1x1 job with a residual add. An 8-bit row reaches 64 KiB only at W 2048, where even the widest dilated
    // kernel at SW 7 gives OW 287, so that descriptor must give LIMIT.
    task test_conv();
      mld_win_job wj;
      start();
      wj = make(OP_CONV, FMT_BF16, OFMT_BF16, 1, 1024, 32, 40, 3, 3, 1, 4, 1, 1, 1, 1, 1, 1);
      fit_window(wj);
      run_read("CONV BF16 1x1024x32 to 40 BF16, 3x3, SW 4, padding 1", wj);

      wj = make(OP_CONV, FMT_BF16, OFMT_FP32, 2, 1200, 20, 32, 1, 1, 1, 7);
      fit_window(wj);
      run_read("CONV BF16 2x1200x20 to 32 FP32, 1x1, SW 7", wj);

      wj = make(OP_CONV, FMT_BF16, OFMT_BF16, 1, 1024, 32, 32, 1, 1, 1, 7);
      conv.add_residual(wj);
      fit_window(wj);
      run_read("CONV BF16 1x1024x32 to 32 BF16, 1x1, SW 7, residual add", wj);

      wj = make(OP_CONV, FMT_INT8, OFMT_INT8, 1, 2048, 32, 32, 1, 7, 1, 7, 1, 7);
      fit_window(wj);
      run_refused("CONV INT8 1x2048x32, 1x7, SW 7, DW 7", wj, ERR_LIMIT);
    endtask

    // Run one job with its window closed around its regions and the named region at the window limit
    task run_tight(string what, mld_win_job wj, string last);
      fit_window(wj, last);
      $display("[row64k] %0d: %s, %s at the limit: window 0x%0h to 0x%0h", env.top.cycles, what,
               last == "" ? "status record" : last, wj.job.d.win_base, wj.job.d.win_limit);
      if (wj.op == OP_GEMM && !wj.residual) env.run_job(wj.job, 4_000_000);
      else conv.run_window(wj);
    endtask

    // Pick the region for the window limit by number, because a string array in a task that waits frees a
    // bad pointer in the Verilator 5.052 coroutine frame
    function string region_name(int index);
      case (index)
        0: return "A";
        1: return "B";
        2: return "C";
        3: return "P";
        default: return "";
      endcase
    endfunction

    // Jobs of every kind with tight windows
    //
    // Every other valid job of the top-level tests has a window over all memory, so a transfer that
    // overruns its region by less than the memory size is seen by no check. Here each kind of job runs with
    // its window closed around its regions, once for each region at the window limit: GEMMs with tails in
    // M, N and K, with the dump and with a residual add, convolutions, depthwise convolution, both poolings
    // and tiles that lie wholly in the bottom padding.
    task test_tight();
      mld_win_job wj;
      env.top.budget = 60_000_000;
      env.start_test(8);
      env.mem.set_random(80, 10, 1);
      env.mem.rd_jitter = 40;
      for (int i = 0; i < 5; i++) begin
        wj = conv.make_gemm_job(FMT_INT8, OFMT_INT8, 100, 2 * env.dcols + 3, 70);
        run_tight("GEMM INT8 100x(2*DCOLS+3)x70", wj, region_name(i));
      end
      wj = conv.make_gemm_job(FMT_BF16, OFMT_BF16, 40, env.dcols + 5, 40);
      env.enable_dump(wj.job);
      run_tight("GEMM BF16 with the dump", wj, "D");
      wj = conv.make_gemm_job(FMT_BF16, OFMT_FP32, 60, 2 * env.dcols + 3, 64);
      conv.add_residual(wj);
      run_tight("GEMM BF16 to FP32 with a residual add", wj, "R");

      for (int i = 0; i < 4; i++) begin
        wj = make(OP_CONV, FMT_INT8, OFMT_INT8, 9, 9, 40, 40, 2, 2, 1, 1, 1, 1, 1, 0, 1, 0);
        run_tight("CONV INT8 9x9x40 to 40, 2x2, padding 1,0,1,0", wj, region_name(i));
      end
      wj = make(OP_CONV, FMT_BF16, OFMT_FP32, 7, 10, 20, 2 * env.dcols + 1, 2, 2, 2, 1, 1, 2, 1, 2, 0, 1);
      conv.add_residual(wj);
      run_tight("CONV BF16 7x10x20 with a residual add", wj, "R");
      wj = make(OP_DW, FMT_E4M3, OFMT_FP32, 7, 11, 40, 0, 3, 3, 2, 2, 1, 1, 1, 1, 1, 1);
      run_tight("DW E4M3 7x11x40 to FP32, 3x3, stride 2", wj, "A");
      wj = make(OP_DW, FMT_INT8, OFMT_INT8, 6, 6, 33, 0, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1);
      run_tight("DW INT8 6x6x33, 3x3", wj, "B");
      wj = make(OP_DW, FMT_BF16, OFMT_BF16, 5, 5, 40, 0, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1);
      conv.add_residual(wj);
      run_tight("DW BF16 5x5x40 with a residual add", wj, "R");
      wj = make(OP_MAXPOOL, FMT_INT8, FMT_INT8, 13, 13, 40, 0, 3, 3, 2, 2, 1, 1, 1, 1, 1, 1);
      run_tight("MAXPOOL INT8 13x13x40, 3x3, stride 2", wj, "A");
      wj = make(OP_AVGPOOL, FMT_E5M2, FMT_E5M2, 11, 9, 35, 0, 2, 2, 2, 2);
      run_tight("AVGPOOL E5M2 11x9x35, 2x2, stride 2", wj, "C");
      wj = make(OP_AVGPOOL, FMT_BF16, FMT_BF16, 2, 7, 33, 0, 1, 1, 1, 1, 1, 1, 0, 7, 0, 0);
      run_tight("AVGPOOL BF16 2x7x33, bottom padding 7", wj, "A");
      wj = make(OP_CONV, FMT_E5M2, OFMT_E5M2, 2, 6, 32, 8, 1, 1, 1, 1, 1, 1, 7, 7, 0, 0);
      run_tight("CONV E5M2 2x6x32, top and bottom padding 7", wj, "A");
    endtask

    // Run the named case, or leave found clear for a name of another group
    static task run(mld_top_tests env, string name, output bit found);
      mld_top_rcase_row64k test = new(env);
      found = 1;
      case (name)
        "row64k_maxpool": test.test_maxpool();
        "row64k_avgpool": test.test_avgpool();
        "row64k_dw": test.test_dw();
        "row64k_conv": test.test_conv();
        "tight_windows": test.test_tight();
        default: found = 0;
      endcase
    endtask
  endclass
endpackage

// Record the read requests of the memory port
module mld_top_row64k_watch (
    input logic clk
);
  always @(negedge clk) begin
    if (mld_top_tb.rst_n === 1'b1 && mld_top_tb.m_axi_arvalid === 1'b1 && mld_top_tb.m_axi_arready === 1'b1)
      mld_top_rcase_row64k_pkg::watch_request(longint'(mld_top_tb.m_axi_araddr), int'(mld_top_tb.m_axi_arlen));
  end
endmodule

bind mld_top_tb mld_top_row64k_watch u_row64k_watch (.clk(clk));
