// Depthwise row-end checks
package mld_top_rcase_dw_walk_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;

  // Lane whose window stream bits 20 and 21 are held at one, -1 when off, and the one output row of the held
  // stream to hold them on, -1 for every row
  int pair_lane = -1;
  int pair_row = -1;
  int pair_rows_seen = 0;
  int pair_hits = 0;

  class mld_top_rcase_dw_walk;
    localparam int Settle = 1000;
    localparam int CostRows = 6;
    localparam int ShortRows = 96;
    localparam int BfNan = 16'h7FC0;
    localparam int BfInfinity = 16'h7F80;

    mld_top_tests env;
    mld_top_conv conv;

    function new(mld_top_tests env);
      this.env = env;
      this.conv = new(env);
    endfunction

    function string fmt_name(int fmt);
      case (fmt)
        FMT_INT8: return "INT8";
        FMT_E4M3: return "E4M3";
        FMT_E5M2: return "E5M2";
        default: return "BF16";
      endcase
    endfunction

    // Depthwise job of stride 1, padded so that the output keeps the input size
    function mld_win_job make_dw(int fmt, int ofmt, int h, int w, int c, int kernel);
      int pad = kernel / 2;
      return conv.make_window(OP_DW, fmt, ofmt, h, w, c, 0, kernel, kernel, 1, 1, 1, 1, pad, pad, pad, pad);
    endfunction

    function void set_pixel(mld_win_job wj, int pixel, int channel, int code);
      tbgen_element(wj.job.d.a_addr, wj.job.d.fmt_a, wj.h * wj.w, pixel, channel, code);
    endfunction

    // Check rows: cost per output row
    //
    // Each layer runs from an idle engine with check rows on, off, off and on, so that neither setting gains
    // from its place, and the memory stays free of backpressure so that only the design moves the figures.
    task run_timed(mld_win_job wj, output longint spent);
      longint start;
      wj.job.d.irq = 1;
      conv.submit(wj, 0);
      start = env.top.cycles;
      env.doorbell();
      while (env.top.irq !== 1'b1 && env.top.cycles - start < 400_000) @(posedge env.top.clk);
      spent = env.top.cycles - start;
      if (env.top.irq !== 1'b1)
        env.fail($sformatf("job %0d gave no completion interrupt within %0d cycles", wj.job.index, spent));
      env.wait_idle(20_000);
      conv.finish_job(wj);
      env.reg_write(REG_IRQ_STATUS, 32'h3);
      env.wait_cycles(Settle);
    endtask

    task test_cost();
      int formats[2] = '{FMT_INT8, FMT_BF16};
      int kernels[2] = '{1, 3};
      int widths[3] = '{30, 34, 38};
      bit check_off[4] = '{0, 1, 1, 0};
      string lines[$];
      env.top.budget = 4_000_000;
      env.start_test();
      env.reg_write(REG_IRQ_ENABLE, 32'h1);
      env.wait_cycles(3000);

      foreach (formats[f])
        foreach (kernels[k])
          foreach (widths[i]) begin
            int fmt = formats[f];
            int ofmt = fmt == FMT_INT8 ? OFMT_INT8 : OFMT_BF16;
            longint spent[4];
            int tiles = 0;
            real with_checks;
            real without_checks;
            string line;
            for (int run = 0; run < 4; run++) begin
              mld_win_job wj = make_dw(fmt, ofmt, CostRows, widths[i], env.dcols, kernels[k]);
              wj.job.d.check_off = check_off[run];
              run_timed(wj, spent[run]);
              tiles = wj.job.st[4];
              $display("[dw_walk] %0d: %s %0dx%0d OW %0d, check rows %s: %0d cycles, %0d tiles", env.top.cycles,
                       fmt_name(fmt), kernels[k], kernels[k], widths[i], check_off[run] ? "off" : "on", spent[run],
                       tiles);
            end
            with_checks = (spent[0] + spent[3]) / 2.0;
            without_checks = (spent[1] + spent[2]) / 2.0;
            line = $sformatf(
                "FIGURE dw_cost %s %0dx%0d OW %0d: %0d rows in %0d tiles, %.1f cycles with check rows (%0d, %0d), %.1f without (%0d, %0d), %.1f per output row",
                fmt_name(fmt), kernels[k], kernels[k], widths[i], CostRows, tiles, with_checks, spent[0], spent[3],
                without_checks, spent[1], spent[2], (with_checks - without_checks) / CostRows);
            $display("%s", line);
            lines.push_back(line);
          end

      // Repeat the figures together, because the job lines come between them
      foreach (lines[i]) $display("%s", lines[i]);
      env.reg_expect("CNT_RETRIES", REG_CNT_RETRIES, 0);
      env.reg_expect("CNT_DATAEXC", REG_CNT_DATAEXC, 0);
    endtask

    // Rows shorter than the lane walk
    //
    // 1x1 kernels with output widths 1 to 7 give rows of a few beats, so that the row ends follow each other
    // closely. The two jobs at the end are rung together, so their tiles also follow each other.
    task test_short(int fmt);
      int widths[5] = '{1, 2, 3, 4, 7};
      int raw = fmt == FMT_INT8 ? OFMT_INT32 : OFMT_FP32;
      int narrow = fmt == FMT_INT8 ? OFMT_INT8 : OFMT_BF16;
      mld_win_job pair[2];
      env.top.budget = 6_000_000;
      env.start_test();

      // Run every width with all lanes of the tile
      foreach (widths[i]) begin
        mld_win_job wj = make_dw(fmt, i % 2 == 1 ? narrow : raw, ShortRows, widths[i], env.dcols, 1);
        conv.run_window(wj);
        $display("[dw_walk] %0d: %s 1x1 OW %0d: %0d rows in %0d tiles", env.top.cycles, fmt_name(fmt), widths[i],
                 ShortRows, wj.job.st[4]);
        if (wj.job.st[4] * 4 > ShortRows)
          env.fail($sformatf("width %0d gave %0d tiles, expected several rows per tile", widths[i], wj.job.st[4]));
      end

      // Run a whole channel group in four stripes, and a tile of five lanes
      conv.run_window(make_dw(fmt, raw, ShortRows, 1, 32, 1));
      conv.run_window(make_dw(fmt, narrow, ShortRows, 3, 5, 1));

      // Ring two jobs together
      pair[0] = make_dw(fmt, raw, ShortRows, 2, env.dcols, 1);
      pair[1] = make_dw(fmt, narrow, ShortRows, 1, env.dcols - 1, 1);
      foreach (pair[i]) conv.submit(pair[i], 0);
      env.doorbell();
      env.wait_idle(2_000_000);
      foreach (pair[i]) conv.finish_job(pair[i]);
      env.reg_expect("CNT_RETRIES", REG_CNT_RETRIES, 0);
      env.reg_expect("CNT_TRANSIENT", REG_CNT_TRANSIENT, 0);
    endtask

    // Window stream faults
    function bit force_built();
      if (!win_force_built) env.fail("the window stream force is not built into this testbench");
      return win_force_built;
    endfunction

    task start_fault_case(string what);
      env.start_test();
      env.mem.set_random(90, 5, 1);
      $display("[dw_walk] %0d: %s", env.top.cycles, what);
    endtask

    // Bit 20 of one lane held at one for the whole job, predicted by the model
    task stuck_case(int fmt, int ofmt, int channels, int lane, int bad_lane = -1, int bad_code = 0);
      mld_win_job wj;
      start_fault_case($sformatf("%s depthwise 3x3, %0d channels, bit 20 of lane %0d held at one%s", fmt_name(fmt),
                                 channels, lane, bad_lane < 0 ? "" : $sformatf(", lane %0d reads 0x%04h", bad_lane,
                                                                                bad_code)));
      wj = make_dw(fmt, ofmt, 12, 12, channels, 3);
      if (bad_lane >= 0) set_pixel(wj, 13, bad_lane, bad_code);
      wj.job.expect_code = -1;
      win_fault_lane = lane;
      win_fault_hits = 0;
      conv.run_dw_lane_fault(wj);
    endtask

    // Bit 20 held at one on a lane past the tile's channels, which no check may count
    task outside_case(int fmt, int ofmt, int channels, int lane);
      mld_win_job wj;
      start_fault_case($sformatf("%s depthwise 3x3, %0d channels, bit 20 of lane %0d held at one", fmt_name(fmt),
                                 channels, lane));
      wj = make_dw(fmt, ofmt, 12, 12, channels, 3);
      win_fault_lane = lane;
      win_fault_hits = 0;
      win_fault_mode = 1;
      conv.run_window(wj);
      win_fault_mode = 0;
      $display("[dw_walk] %0d: %0d forced transfers", env.top.cycles, win_fault_hits);
      if (win_fault_hits == 0) env.fail("the forced lane fault never hit a transfer");
      env.reg_expect("CNT_RETRIES", REG_CNT_RETRIES, 0);
      env.reg_expect("FAIL_LANE", 12'h098, 0);
    endtask

    task test_lane_stuck();
      env.top.budget = 10_000_000;
      if (!force_built()) return;
      env.allow_alarms = 1;
      stuck_case(FMT_BF16, OFMT_BF16, env.dcols, 0);
      stuck_case(FMT_INT8, OFMT_INT8, env.dcols, env.dcols - 1);
      stuck_case(FMT_BF16, OFMT_FP32, 5, 4);
      outside_case(FMT_BF16, OFMT_BF16, 5, 6);
    endtask

    // One flipped transfer: the last one of a job of one tile
    //
    // The force of mode 2 releases its bit one step after the edge that takes the transfer. Verilator drops a
    // design write to a forced bit, so a beat loaded on that edge would keep the flipped beat's old bit. A job
    // of one tile has no beat behind its last one, and the flip is disarmed after the first hit.
    task flip_case(int fmt, int ofmt, int lane);
      mld_win_job wj;
      mld_job job;
      start_fault_case($sformatf("%s depthwise 3x3, bit 20 of lane %0d flipped on the last transfer", fmt_name(fmt),
                                 lane));
      wj = make_dw(fmt, ofmt, 6, 12, env.dcols, 3);
      job = wj.job;
      conv.submit(wj, 0);
      if (job.st[4] != 1) env.fail($sformatf("the model plans %0d tiles, expected one", job.st[4]));

      // One plain retry and one transient, and no failing lane in word 3 of a job that completes
      job.st[3] += 1 << 8;
      job.st[5] += 1;
      sb_expect_status(job.handle, 3, job.st[3]);
      sb_expect_status(job.handle, 5, job.st[5]);

      win_fault_lane = lane;
      win_fault_hits = 0;
      win_fault_mode = 2;
      env.doorbell();
      fork
        begin
          while (win_fault_hits == 0 && win_fault_mode == 2) @(posedge env.top.clk);
          win_fault_mode = 0;
        end
      join_none
      env.wait_idle(2_000_000);
      win_fault_mode = 0;
      $display("[dw_walk] %0d: %0d flipped transfers, status word 3 0x%08h, %0d retries", env.top.cycles,
               win_fault_hits, tbmem_rd32(job.d.s_addr + 12), tbmem_rd32(job.d.s_addr + 20));
      if (win_fault_hits != 1) env.fail($sformatf("%0d transfers flipped, expected one", win_fault_hits));
      conv.finish_job(wj);
      env.reg_expect("CNT_RETRIES", REG_CNT_RETRIES, 1);
      env.reg_expect("CNT_TRANSIENT", REG_CNT_TRANSIENT, 1);
      begin
        logic [31:0] fail_lane;
        env.reg_read(12'h098, fail_lane);
        $display("[dw_walk] %0d: FAIL_LANE 0x%08h after the transient", env.top.cycles, fail_lane);
      end
    endtask

    task test_lane_flip();
      env.top.budget = 6_000_000;
      if (!force_built()) return;
      env.allow_alarms = 1;
      flip_case(FMT_BF16, OFMT_BF16, 0);
      flip_case(FMT_INT8, OFMT_INT8, env.dcols - 1);
    endtask

    // Bits 20 and 21 of one lane held at one
    //
    // An INT8 operand is sign-extended into both bits, and a zero FP operand and the ones pixel have both clear,
    // so every transfer of such a lane flips an even number of bits and passes the stream parity. Only the
    // identity and the weight check of the lane can catch it. The model has no such fault, so the outcome is
    // built here: FATAL with the lane in word 3 and FAIL_LANE, no output byte written.
    task pair_case(int fmt, int ofmt, int channels, int lane, int bad_lane = -1, int bad_code = 0);
      mld_win_job wj;
      mld_job job;
      longint c_lo;
      longint c_hi;
      int design_words[4] = '{2, 5, 6, 7};
      start_fault_case($sformatf("%s depthwise 3x3, %0d channels, bits 20 and 21 of lane %0d held at one%s",
                                 fmt_name(fmt), channels, lane, bad_lane < 0 ? "" : $sformatf(
                                 ", lane %0d reads 0x%04h", bad_lane, bad_code)));
      wj = make_dw(fmt, ofmt, 12, 12, channels, 3);
      job = wj.job;
      c_lo = job.d.c_addr;
      c_hi = c_lo + wj.out_size();

      // Clear the faulty FP lane, so that its window sums are zero as well
      if (fmt != FMT_INT8) for (int p = 0; p < wj.h * wj.w; p++) set_pixel(wj, p, lane, 0);
      if (bad_lane >= 0) set_pixel(wj, 13, bad_lane, bad_code);
      conv.submit(wj, 0);
      if (job.model_code != ERR_NONE)
        env.fail($sformatf("model gives %s for the job without the fault", err_name(job.model_code)));

      // Expect the fatal end instead of the model's result
      sb_revert(job.handle);
      tbmem_region_add(c_lo, c_hi);
      job.expect_code = ERR_FATAL;
      sb_expect_status(job.handle, 0, ERR_FATAL | 32'h100 | (job.index << 16));
      sb_expect_status(job.handle, 3, 32'h8000_0000 | lane << 24);
      sb_expect_status(job.handle, 4, 0);
      foreach (design_words[i]) begin
        job.unchecked_words |= 1 << design_words[i];
        tbmem_region_unchecked(job.d.s_addr + 4 * design_words[i], job.d.s_addr + 4 * design_words[i] + 4);
      end

      // Run the job with the pair held
      pair_hits = 0;
      pair_rows_seen = 0;
      pair_row = -1;
      pair_lane = lane;
      env.doorbell();
      env.wait_idle(4_000_000);
      pair_lane = -1;
      $display("[dw_walk] %0d: job %0d: %0d transfers with the pair held, status 0x%08h, word 3 0x%08h, %0d retries",
               env.top.cycles, job.index, pair_hits, tbmem_rd32(job.d.s_addr), tbmem_rd32(job.d.s_addr + 12),
               tbmem_rd32(job.d.s_addr + 20));
      if (pair_hits == 0) env.fail("the held pair never met a transfer");
      if (tbmem_written_bytes(c_lo, c_hi) != 0)
        env.fail($sformatf("job %0d stored %0d output bytes", job.index, tbmem_written_bytes(c_lo, c_hi)));
      if (tbmem_rd32(job.d.s_addr + 20) < 1) env.fail("the job went fatal without a plain retry");
      env.reg_expect("FAIL_LANE", 12'h098, 32'h8000_0000 | lane);
      foreach (design_words[i])
        sb_expect_status(job.handle, design_words[i], tbmem_rd32(job.d.s_addr + 4 * design_words[i]));
      env.check_job(job);
    endtask

    // Bits 20 and 21 of one lane held at one on the last output row of a job of short rows
    //
    // The last row ends the last tile, so no beat follows the held ones before the retry. A walk that has not
    // reached the lane when the tile ends would let the row pass: the tile must fail once and pass its retry.
    task short_pair_case(int fmt, int ofmt, int width, int lane);
      mld_win_job wj;
      mld_job job;
      int row_beats = fmt == FMT_INT8 ? width + 2 : width + 3;
      start_fault_case($sformatf("%s depthwise 1x1, OW %0d, bits 20 and 21 of lane %0d held on the last row",
                                 fmt_name(fmt), width, lane));
      wj = make_dw(fmt, ofmt, ShortRows, width, env.dcols, 1);
      job = wj.job;
      if (fmt != FMT_INT8) for (int p = 0; p < wj.h * wj.w; p++) set_pixel(wj, p, lane, 0);
      conv.submit(wj, 0);
      job.st[3] += 1 << 8;
      job.st[5] += 1;
      sb_expect_status(job.handle, 3, job.st[3]);
      sb_expect_status(job.handle, 5, job.st[5]);

      pair_hits = 0;
      pair_rows_seen = 0;
      pair_row = wj.out_h() - 1;
      pair_lane = lane;
      env.doorbell();
      env.wait_idle(2_000_000);
      pair_lane = -1;
      $display("[dw_walk] %0d: job %0d: %0d rows streamed, %0d transfers with the pair held, word 3 0x%08h, %0d retries",
               env.top.cycles, job.index, pair_rows_seen, pair_hits, tbmem_rd32(job.d.s_addr + 12),
               tbmem_rd32(job.d.s_addr + 20));
      if (pair_hits != row_beats)
        env.fail($sformatf("%0d transfers held, expected the %0d of one row", pair_hits, row_beats));
      if (pair_rows_seen <= wj.out_h())
        env.fail($sformatf("%0d rows streamed, expected the job's %0d and the rows of its retry", pair_rows_seen,
                           wj.out_h()));
      conv.finish_job(wj);
      env.reg_expect("CNT_RETRIES", REG_CNT_RETRIES, 1);
      env.reg_expect("CNT_TRANSIENT", REG_CNT_TRANSIENT, 1);
    endtask

    task test_short_pair();
      env.top.budget = 6_000_000;
      if (!force_built()) return;
      env.allow_alarms = 1;
      short_pair_case(FMT_INT8, OFMT_INT32, 1, env.dcols - 1);
      short_pair_case(FMT_INT8, OFMT_INT8, 3, 0);
      short_pair_case(FMT_INT8, OFMT_INT32, 7, env.dcols - 1);
      short_pair_case(FMT_BF16, OFMT_FP32, 1, env.dcols - 1);
      short_pair_case(FMT_BF16, OFMT_BF16, 2, 0);
    endtask

    task test_lane_pair();
      env.top.budget = 10_000_000;
      if (!force_built()) return;
      env.allow_alarms = 1;
      pair_case(FMT_INT8, OFMT_INT32, env.dcols, 0);
      pair_case(FMT_INT8, OFMT_INT8, env.dcols, env.dcols - 1);
      pair_case(FMT_INT8, OFMT_INT8, 5, 4);
      pair_case(FMT_BF16, OFMT_FP32, env.dcols, 0);
      pair_case(FMT_BF16, OFMT_BF16, env.dcols, env.dcols - 1);
    endtask

    // Data exception in one lane beside a faulty lane
    //
    // The lane that read the NaN or infinity makes its checks not evaluable, which alone releases the tile as
    // a data exception. The faulty lane fails, so the tile fails twice and the job ends FATAL with that lane.
    task dexc_alone(int code, int lane);
      mld_win_job wj;
      start_fault_case($sformatf("BF16 depthwise 3x3, lane %0d reads 0x%04h, no fault", lane, code));
      wj = make_dw(FMT_BF16, OFMT_FP32, 12, 12, env.dcols, 3);
      set_pixel(wj, 13, lane, code);
      conv.run_window(wj);
      $display("[dw_walk] %0d: job %0d: %0d data exceptions, %0d retries", env.top.cycles, wj.job.index,
               wj.job.st[6], wj.job.st[5]);
      if (wj.job.st[6] < 1) env.fail("the model gives no data exception for the non-finite input");
      if (wj.job.st[5] != 0) env.fail("the model retries a tile with a data exception");
    endtask

    task test_dexc_stuck();
      env.top.budget = 12_000_000;
      if (!force_built()) return;
      env.allow_alarms = 1;
      dexc_alone(BfNan, 0);
      dexc_alone(BfInfinity, env.dcols - 1);
      stuck_case(FMT_BF16, OFMT_FP32, env.dcols, env.dcols - 1, 0, BfNan);
      stuck_case(FMT_BF16, OFMT_BF16, env.dcols, 0, env.dcols - 1, BfInfinity);
      pair_case(FMT_BF16, OFMT_FP32, env.dcols, env.dcols - 1, 0, BfNan);
      pair_case(FMT_BF16, OFMT_FP32, env.dcols, 0, env.dcols - 1, BfInfinity);
      pair_case(FMT_BF16, OFMT_FP32, env.dcols, 2, 5, BfNan);
    endtask

    // FP identity near its threshold
    //
    // Inputs that cancel in pairs of neighbouring pixels leave sums far below their magnitudes, and tiny inputs
    // give subnormal products, where the n_dw term of the threshold carries the rounding errors.
    int rows_apart = 0;
    int rows_seen = 0;

    // Round to FP32, to nearest even or upward, subnormals kept
    //
    // The simulator keeps shortreal in double precision, so the rounding is done on the scaled value here.
    function real fp32(real value, bit upward = 0);
      logic [63:0] bits = $realtobits(value);
      int exponent = int'(bits[62:52]) - 1023;
      int quantum = exponent >= -126 ? exponent - 23 : -149;
      real scaled = value / (2.0 ** quantum);
      real low = $floor(scaled);
      real rest = scaled - low;
      if (value == 0.0) return value;
      if (upward) return (rest > 0.0 ? low + 1.0 : low) * (2.0 ** quantum);
      if (rest > 0.5 || (rest == 0.5 && low - 2.0 * $floor(low / 2.0) != 0.0)) low += 1.0;
      return low * (2.0 ** quantum);
    endfunction

    function real bf16_at(longint addr);
      logic [15:0] code = 16'(tbmem_rd8(addr) | tbmem_rd8(addr + 1) << 8);
      logic sign = code[15];
      int exponent = int'(code[14:7]);
      real magnitude = exponent == 0 ? code[6:0] * 2.0 ** -133 : (128 + code[6:0]) * 2.0 ** (exponent - 134);
      return sign ? -magnitude : magnitude;
    endfunction

    // Recompute both sides of every lane's identity in FP32 and report how close the rows come to the threshold
    //
    // The sums follow doc/conv.rst. A fused multiply-add is formed in double precision before its one rounding,
    // which is exact for BF16 operands unless the addends lie far apart, so the figures are a reading, not a
    // check.
    task report_identity(mld_win_job wj, int kernel);
      int taps = kernel * kernel;
      int pad = kernel / 2;
      int oh = wj.out_h();
      int ow = wj.out_w();
      int kappa = 2 * taps + 2 * ((ow + 3) / 4) + 10;
      int terms = taps * (2 * ow + 2) + ow + 8;
      int apart = 0;
      real largest = 0.0;
      for (int lane = 0; lane < wj.c; lane++)
        for (int oy = 0; oy < oh; oy++) begin
          real weight[9];
          real left[4] = '{0.0, 0.0, 0.0, 0.0};
          real total, right = 0.0, magnitude = 0.0, threshold, gap;
          for (int t = 0; t < taps; t++)
            weight[t] = bf16_at(wj.job.d.b_addr + (t * 32 + lane) * 2);
          for (int ox = 0; ox < ow; ox++) begin
            real y = 0.0;
            for (int t = 0; t < taps; t++) begin
              int iy = oy - pad + t / kernel;
              int ix = ox - pad + t % kernel;
              if (iy >= 0 && iy < wj.h && ix >= 0 && ix < wj.w)
                y = fp32(bf16_at(wj.job.d.a_addr + ((iy * wj.w + ix) * 32 + lane) * 2) * weight[t] + y);
            end
            left[ox % 4] = fp32(left[ox % 4] + y);
          end
          total = fp32(fp32(left[0] + left[1]) + fp32(left[2] + left[3]));
          for (int t = 0; t < taps; t++) begin
            real plain[4] = '{0.0, 0.0, 0.0, 0.0};
            real absolute[4] = '{0.0, 0.0, 0.0, 0.0};
            real sum;
            real bound;
            for (int ox = 0; ox < ow; ox++) begin
              int iy = oy - pad + t / kernel;
              int ix = ox - pad + t % kernel;
              if (iy >= 0 && iy < wj.h && ix >= 0 && ix < wj.w) begin
                real x = bf16_at(wj.job.d.a_addr + ((iy * wj.w + ix) * 32 + lane) * 2);
                plain[ox % 4] = fp32(plain[ox % 4] + x);
                absolute[ox % 4] = fp32(absolute[ox % 4] + (x < 0.0 ? -x : x), 1);
              end
            end
            sum = fp32(fp32(plain[0] + plain[1]) + fp32(plain[2] + plain[3]));
            bound = fp32(fp32(absolute[0] + absolute[1], 1) + fp32(absolute[2] + absolute[3], 1), 1);
            right = fp32(weight[t] * sum + right);
            magnitude = fp32((weight[t] < 0.0 ? -weight[t] : weight[t]) * bound + magnitude);
          end
          threshold = kappa * 2.0 ** -24 * magnitude + terms * 2.0 ** -149;
          gap = total > right ? total - right : right - total;
          if (gap != 0.0) apart++;
          if (gap / threshold > largest) largest = gap / threshold;
        end
      rows_apart += apart;
      rows_seen += wj.c * oh;
      $display("[dw_walk] %0d: %0d of %0d lane rows have sides apart, the widest at %.3f of its threshold",
               env.top.cycles, apart, wj.c * oh, largest);
    endtask

    task fp_case(string what, int fmt, int kernel, int width, int input_mode, real input_range, int weight_mode,
                 real weight_range);
      mld_win_job wj = make_dw(fmt, OFMT_FP32, 8, width, env.dcols, kernel);
      tbgen_matrix(wj.job.d.a_addr, fmt, wj.h * wj.w, wj.c, input_mode, input_range);
      tbgen_matrix(wj.job.d.b_addr, fmt, kernel * kernel, wj.c, weight_mode, weight_range);
      $display("[dw_walk] %0d: %s", env.top.cycles, what);
      if (fmt == FMT_BF16) report_identity(wj, kernel);
      conv.run_window(wj);
      if (wj.job.st[5] != 0 || wj.job.st[6] != 0)
        env.fail($sformatf("the model gives %0d retries and %0d data exceptions", wj.job.st[5], wj.job.st[6]));
    endtask

    task test_fp_threshold();
      env.top.budget = 8_000_000;
      env.start_test();
      env.mem.set_random(85, 5, 1);
      fp_case("BF16 3x3, inputs cancelling in (-100, 100)", FMT_BF16, 3, 32, GEN_CANCEL, 100.0, GEN_RANDOM, 1.0);
      fp_case("BF16 3x3, inputs and weights cancelling", FMT_BF16, 3, 30, GEN_CANCEL, 100.0, GEN_CANCEL, 100.0);
      fp_case("BF16 3x3, tiny inputs", FMT_BF16, 3, 34, GEN_TINY, 1.0, GEN_RANDOM, 1.0);
      fp_case("BF16 1x1, tiny inputs and weights", FMT_BF16, 1, 38, GEN_TINY, 1.0, GEN_TINY, 1.0);
      fp_case("BF16 3x3, tiny inputs, cancelling weights", FMT_BF16, 3, 31, GEN_TINY, 1.0, GEN_CANCEL, 1.0);
      fp_case("E4M3 3x3, inputs cancelling in (-100, 100)", FMT_E4M3, 3, 30, GEN_CANCEL, 100.0, GEN_RANDOM, 1.0);
      fp_case("E5M2 1x1, tiny inputs", FMT_E5M2, 1, 7, GEN_TINY, 1.0, GEN_RANDOM, 1.0);

      // Require some BF16 rows whose sides differ, or the threshold was never needed
      $display("[dw_walk] %0d: %0d of %0d BF16 lane rows have sides apart", env.top.cycles, rows_apart, rows_seen);
      if (rows_apart == 0) env.fail("no lane row needed the threshold");
      env.reg_expect("CNT_RETRIES", REG_CNT_RETRIES, 0);
      env.reg_expect("CNT_TRANSIENT", REG_CNT_TRANSIENT, 0);
      env.reg_expect("CNT_DATAEXC", REG_CNT_DATAEXC, 0);
    endtask

    // Run the named case, or leave found clear for a name of another group
    static task run(mld_top_tests env, string name, output bit found);
      mld_top_rcase_dw_walk test = new(env);
      found = 1;
      case (name)
        "dw_cost": test.test_cost();
        "dw_walk_short_int8": test.test_short(FMT_INT8);
        "dw_walk_short_bf16": test.test_short(FMT_BF16);
        "dw_walk_lane_stuck": test.test_lane_stuck();
        "dw_walk_lane_flip": test.test_lane_flip();
        "dw_walk_lane_pair": test.test_lane_pair();
        "dw_walk_short_pair": test.test_short_pair();
        "dw_walk_dexc_stuck": test.test_dexc_stuck();
        "dw_walk_fp_threshold": test.test_fp_threshold();
        default: found = 0;
      endcase
    endtask
  endclass
endpackage

`ifdef MLD_TB_WIN_FAULT
// Hold bits 20 and 21 of one window stream lane at one
module mld_top_dw_walk_force #(
    parameter int DCOLS = 8
) (
    input logic clk
);
  localparam int WinOpWidth = 37;
  localparam int PairBits[2] = '{20, 21};

  for (genvar l = 0; l < DCOLS; l++) begin : g_lane
    for (genvar b = 0; b < 2; b++) begin : g_bit
      localparam int Index = WinOpWidth * l + PairBits[b];
      logic forced = 1'b0;

      always @(negedge clk) begin
        bit hold;
        hold = mld_top_rcase_dw_walk_pkg::pair_lane == l &&
               (mld_top_rcase_dw_walk_pkg::pair_row < 0 ||
                mld_top_rcase_dw_walk_pkg::pair_rows_seen == mld_top_rcase_dw_walk_pkg::pair_row);
        if (hold && !forced) begin
          force mld_top_tb.dut.feed_win_data[Index] = 1'b1;
          forced = 1'b1;
        end else if (!hold && forced) begin
          release mld_top_tb.dut.feed_win_data[Index];
          forced = 1'b0;
        end
      end
    end
  end

  // Count the transfers taken with a pair held, and the output rows since the pair was armed
  //
  // The row count moves on the rising edge, so that the force blocks read it on the falling edge without a race.
  bit row_ends = 1'b0;

  always @(negedge clk) begin
    row_ends = mld_top_rcase_dw_walk_pkg::pair_lane >= 0 && mld_top_tb.dut.feed_win_valid === 1'b1 &&
               mld_top_tb.dut.vpu_win_ready === 1'b1 && mld_top_tb.dut.feed_win_rlast === 1'b1;
    if (mld_top_rcase_dw_walk_pkg::pair_lane >= 0 && mld_top_tb.dut.feed_win_valid === 1'b1 &&
        mld_top_tb.dut.vpu_win_ready === 1'b1 &&
        (mld_top_rcase_dw_walk_pkg::pair_row < 0 ||
         mld_top_rcase_dw_walk_pkg::pair_rows_seen == mld_top_rcase_dw_walk_pkg::pair_row))
      mld_top_rcase_dw_walk_pkg::pair_hits++;
  end

  always @(posedge clk)
    if (row_ends) mld_top_rcase_dw_walk_pkg::pair_rows_seen++;
endmodule

bind mld_top_tb mld_top_dw_walk_force #(.DCOLS(DCOLS)) u_dw_walk_force (.clk(clk));
`endif
