// Random job stream
package mld_top_random_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;

  // Fault drawn for a job
  typedef enum int {
    F_NONE,
    F_DATA,
    F_DESC,
    F_FETCH,
    F_RD_ERR,
    F_WR_ERR,
    F_STUCK,
    F_FLIP,
    F_POISON,
    F_STCOUNT,
    F_LANE,
    F_KINDS
  } fault_e;

  class mld_rand_job;
    mld_win_job wj;
    fault_e fault = F_NONE;
    int number;
    string what = "";
    bit alone = 0;
    bit alarm_ok = 0;
    // Retries the design may take beyond the model's count
    int retries_max = 0;
    int poison_client = 0;
    int lane_bad = 0;
    bit written = 0;
  endclass

  class mld_top_random;
    mld_top_tests env;
    mld_top_conv conv;
    int jobs_total = 8;
    int jobs_done = 0;
    int draws[F_KINDS];
    int codes[256];
    int ops[6];
    int restarts = 0;
    int drawn = 0;
    int no_record = 0;
    int w_ready_pct;
    int only_op = 0;
    int only_fault = -1;
    mld_top_cover coverage;
    int unchecked_counters = 0;

    // Expected counter sums since the last clear
    longint sum_tiles;
    longint sum_retries;
    longint sum_dataexc;
    longint sum_ecc;
    longint sum_transient;
    longint sum_repairs;
    bit counters_known;

    function new(mld_top_tests env);
      this.env = env;
      this.conv = new(env);

      // Share the test's counters
      coverage = env.coverage;
    endfunction

    static task run(mld_top_tests env);
      mld_top_random test = new(env);
      test.main();
    endtask

    // Draws

    // Reseed the SystemVerilog generator from the C one before each group of draws. The memory model
    // draws from the same generator on every cycle, so without this the job list would change with the
    // design's timing and with the build.
    function void reseed();
      void'($urandom(int'(tbgen_random())));
    endfunction

    function int pick(int count);
      return count <= 1 ? 0 : int'($urandom % count);
    endfunction

    function bit chance(int pct);
      return ($urandom % 100) < pct;
    endfunction

    // Never put a draw in an operand of && or ||. Verilator short-circuits some of them and not
    // others, and a coverage build decides differently, so the seed would not rerun the same jobs.
    // Draw into a variable first, or nest an if where the draw is meant to be skipped.

    // Size from 1 to the limit, with the tile edges weighted up
    function int draw_size(int limit, int typical);
      int edges[12] = '{30, 34, 38, 1, 2, 7, 8, 9, 15, 16, 17, 33};
      int size;
      case (pick(10))
        0, 1, 2: size = edges[pick(3)];
        3, 4: size = edges[3+pick(9)];
        5: size = 1 + pick(limit);
        default: size = 1 + pick(typical);
      endcase
      return size > limit ? limit : size;
    endfunction

    function int draw_fp();
      int formats[3] = '{FMT_E4M3, FMT_E5M2, FMT_BF16};
      return formats[pick(3)];
    endfunction

    function int draw_ofmt(bit int8);
      int fp_out[4] = '{OFMT_E4M3, OFMT_E5M2, OFMT_BF16, OFMT_FP32};
      if (int8) return chance(50) ? OFMT_INT8 : OFMT_INT32;
      return fp_out[pick(4)];
    endfunction

    // Count the K rule in whole 32-element blocks, so BF16 at the full size stops at 1280, not 1296
    function int k_limit(int fmt_a, int fmt_b);
      int bytes = env.spm_kib == 64 ? 256 : 2592;
      return (fmt_a == FMT_BF16 || fmt_b == FMT_BF16) ? bytes / 64 * 32 : bytes;
    endfunction

    function int n_limit();
      return env.spm_kib == 64 ? 512 : 4096;
    endfunction

    function fault_e draw_fault();
      int weight[F_KINDS] = '{40, 10, 10, 3, 6, 5, 5, 5, 5, 3, 3};
      int total = 0;
      int value;
      foreach (weight[i]) total += weight[i];
      value = pick(total);
      foreach (weight[i]) begin
        if (value < weight[i]) return fault_e'(i);
        value -= weight[i];
      end
      return F_NONE;
    endfunction

    // Epilogue options of a job
    function void draw_epilogue(mld_job job);
      bit raw = job.d.ofmt == OFMT_INT32 || job.d.ofmt == OFMT_FP32;
      bit relu = chance(25);
      job.d.relu = !raw && relu;
      if (job.d.ofmt == OFMT_INT8) begin
        job.d.zero_point = int'($urandom % 21) - 10;
        if (chance(25)) begin
          job.d.clip = 1;
          job.d.clip_lo = -100 + int'($urandom % 60);
          job.d.clip_hi = 10 + int'($urandom % 100);
        end
      end
    endfunction

    function void draw_flags(mld_job job, bit window);
      job.d.irq = chance(30);
      job.d.barrier = chance(25);
      job.d.check_off = chance(15);
      if (!window && !job.d.check_off)
        if (chance(15)) env.enable_dump(job);
    endfunction

    // GEMM with random formats and sizes
    function mld_win_job draw_gemm();
      mld_win_job wj = new();
      int int8 = chance(35);
      int fmt_a = int8 ? FMT_INT8 : draw_fp();
      int fmt_b = int8 ? FMT_INT8 : (chance(60) ? fmt_a : draw_fp());
      int ofmt = draw_ofmt(int8);
      int k = draw_size(k_limit(fmt_a, fmt_b), 96);
      int n = draw_size(n_limit(), chance(10) ? n_limit() : 40);
      int m = draw_size(n > 128 ? 40 : 300, 48);
      real range = chance(50) ? 1.0 : 100.0;
      wj.op = OP_GEMM;
      wj.job = env.make_gemm(fmt_a, fmt_b, ofmt, m, n, k, GEN_RANDOM, range, GEN_RANDOM,
                             chance(50) ? 1.0 : 100.0);
      draw_epilogue(wj.job);
      if (wj.job.d.relu || wj.job.d.clip || ofmt == OFMT_INT8)
        tbgen_params(wj.job.d.p_addr, n, fmt_a != FMT_INT8, 0);
      return wj;
    endfunction

    // Window operation with random shape
    function mld_win_job draw_window(int op);
      mld_win_job wj;
      int int8 = chance(35);
      int fmt = int8 ? FMT_INT8 : draw_fp();
      int ofmt = (op == OP_MAXPOOL || op == OP_AVGPOOL) ? fmt : draw_ofmt(int8);
      int kmax = op == OP_CONV ? 7 : 3;
      int kh = 1 + (chance(50) ? pick(3) : pick(kmax));
      int kw = 1 + (chance(50) ? pick(3) : pick(kmax));
      int sh = chance(60) ? 1 : 1 + pick(7);
      int sw = chance(60) ? 1 : 1 + pick(7);
      int dh = chance(70) ? 1 : 1 + pick(7);
      int dw = chance(70) ? 1 : 1 + pick(7);
      int pads[4];
      int h = draw_size(40, 12);
      int w = draw_size(40, 12);
      int c = draw_size(64, 24);
      int co = op == OP_CONV ? draw_size(96, 24) : 0;
      int elem = fmt == FMT_BF16 ? 2 : 1;
      bit narrow, inside_limit, mixed;
      foreach (pads[i]) pads[i] = chance(50) ? 0 : pick(kh > kw ? kh : kw) + (chance(10) ? pick(8) : 0);
      foreach (pads[i]) if (pads[i] > 7) pads[i] = 7;

      // Keep most feature maps small, because every pixel costs simulation time
      narrow = chance(80);
      if (h * w > 400 && narrow) begin
        if (chance(50)) h = 1 + pick(8);
        else w = 1 + pick(8);
      end

      // Keep a convolution's K inside the limit most of the time
      inside_limit = chance(90);
      if (op == OP_CONV && inside_limit)
        while (kh * kw * blocks(c) * 32 * elem > k_limit(fmt, fmt)) begin
          if (c > 32) c = 32;
          else if (kh > 1) kh--;
          else kw--;
        end

      // Keep at least one output pixel most of the time
      if (chance(90)) begin
        while (h + pads[0] + pads[1] < dh * (kh - 1) + 1) h++;
        while (w + pads[2] + pads[3] < dw * (kw - 1) + 1) w++;
      end
      wj = conv.make_window(op, fmt, ofmt, h, w, c, co, kh, kw, sh, sw, dh, dw, pads[0], pads[1], pads[2],
                            pads[3], chance(50) ? 1.0 : 100.0);
      wj.job.expect_code = -1;

      // Mixed FP weights for a convolution
      mixed = chance(40);
      if (op == OP_CONV && !int8 && mixed) begin
        int fmt_b = draw_fp();
        int k_total = wj.k_len();
        wj.job.d.fmt_b = fmt_b;
        wj.job.d.b_addr = env.alloc(blocks(co) * k_total * 32 * elem_bytes(fmt_b));
        tbgen_matrix(wj.job.d.b_addr, fmt_b, k_total, co, GEN_RANDOM, 1.0);
        for (int k = 0; k < k_total; k++)
          if ((k / 32) % blocks(c) * 32 + k % 32 >= c)
            for (int col = 0; col < blocks(co) * 32; col++)
              tbgen_element(wj.job.d.b_addr, fmt_b, k_total, k, col, conv.pad_code(fmt_b));
      end
      if (op == OP_CONV || op == OP_DW) begin
        draw_epilogue(wj.job);
        if (wj.job.d.relu || wj.job.d.clip || ofmt == OFMT_INT8)
          tbgen_params(wj.job.d.p_addr, wj.channels_out(), fmt != FMT_INT8, 0);
      end
      return wj;
    endfunction

    // Put one special operand value or pattern into a job
    function void draw_data(mld_rand_job r);
      mld_job job = r.wj.job;
      int fmt_a = job.d.fmt_a;
      int fmt_b = job.d.fmt_b;
      int m = job.d.m;
      int k = job.d.k;
      int n = job.d.n;
      bit cancel = chance(25);
      if (fmt_a == FMT_INT8 || cancel) begin
        r.what = "cancelling sums in A";
        tbgen_matrix(job.d.a_addr, fmt_a, m, k, GEN_CANCEL, chance(50) ? 1.0 : 100.0);
        return;
      end
      case (pick(5))
        0: begin
          r.what = "NaN in A";
          tbgen_element(job.d.a_addr, fmt_a, m, pick(m), pick(k), tbgen_nan_code(fmt_a));
        end
        1: begin
          r.what = "NaN in B";
          tbgen_element(job.d.b_addr, fmt_b, k, pick(k), pick(n), tbgen_nan_code(fmt_b));
        end
        2: begin
          r.what = "infinity in A";
          tbgen_element(job.d.a_addr, fmt_a, m, pick(m), pick(k), inf_code(fmt_a, chance(50)));
        end
        3: begin
          r.what = "infinity in B";
          tbgen_element(job.d.b_addr, fmt_b, k, pick(k), pick(n), inf_code(fmt_b, chance(50)));
        end
        default: begin
          // Meet a B column of 2^120 with an A row of 64, so that the sum overflows and no product does
          int sixty_four[4] = '{0, 32'h68, 32'h54, 32'h4280};
          int row = pick(m);
          int col = pick(n);
          if (fmt_b != FMT_BF16) begin
            r.what = "NaN in A";
            tbgen_element(job.d.a_addr, fmt_a, m, pick(m), pick(k), tbgen_nan_code(fmt_a));
            return;
          end
          r.what = "accumulator overflow";
          for (int kk = 0; kk < k; kk++) begin
            tbgen_element(job.d.b_addr, FMT_BF16, k, kk, col, 32'h7B80);
            tbgen_element(job.d.a_addr, fmt_a, m, row, kk, sixty_four[fmt_a]);
          end
        end
      endcase
    endfunction

    // E4M3 has no infinity, so it gets its NaN instead
    function int inf_code(int fmt, bit negative);
      int code;
      case (fmt)
        FMT_BF16: code = negative ? 32'hFF80 : 32'h7F80;
        FMT_E5M2: code = negative ? 32'hFC : 32'h7C;
        default: code = tbgen_nan_code(fmt);
      endcase
      return code;
    endfunction

    // Break the descriptor of a job so that the validator refuses it
    function void draw_desc(mld_rand_job r);
      mld_job job = r.wj.job;
      bit window = r.wj.op != OP_GEMM;
      case (pick(window ? 10 : 8))
        0: begin
          r.what = "bad CRC";
          job.d.bad_crc = 1;
        end
        1: begin
          r.what = "zero size";
          if (window) r.wj.h = 0;
          else if (chance(33)) job.d.m = 0;
          else if (chance(50)) job.d.n = 0;
          else job.d.k = 0;
        end
        2: begin
          r.what = "C past the window";
          job.d.win_limit = job.d.c_addr + 32 * (1 + pick(4));
        end
        3: begin
          r.what = "A below the window";
          job.d.win_base = job.d.a_addr + 32;
        end
        4: begin
          r.what = "size over the limit";
          if (window) r.wj.c = 2049 + pick(100);
          else if (chance(50)) job.d.k = k_limit(job.d.fmt_a, job.d.fmt_b) + 1 + pick(64);
          else job.d.n = n_limit() + 1 + pick(64);
        end
        5: begin
          r.what = "undefined format";
          if (chance(50)) job.d.ofmt = 6 + pick(2);
          else job.d.fmt_b = job.d.fmt_a == FMT_INT8 ? draw_fp() : FMT_INT8;
        end
        6: begin
          r.what = "misaligned address";
          job.d.c_addr += 8 * (1 + pick(3));
        end
        7: begin
          r.what = "reserved bit";
          job.d.extra_word = 28 + pick(3);
          job.d.extra_bits = 1 << pick(32);
        end
        8: begin
          r.what = "kernel over the limit";
          r.wj.kh = r.wj.op == OP_CONV ? 8 + pick(8) : 4 + pick(12);
        end
        default: begin
          r.what = "stride, dilation or padding out of range";
          case (pick(3))
            0: r.wj.sw = chance(50) ? 0 : 8 + pick(8);
            1: r.wj.dh = chance(50) ? 0 : 8 + pick(8);
            default: r.wj.pl = 8 + pick(200);
          endcase
        end
      endcase
    endfunction

    // Make the GEMM shape that the array faults and bus errors need
    function mld_win_job fault_gemm(bit fp32_out);
      mld_win_job wj = new();
      bit int8_drawn = chance(50);
      int int8 = !fp32_out && int8_drawn;
      int fmt_a = int8 ? FMT_INT8 : draw_fp();
      int fmt_b = int8 ? FMT_INT8 : draw_fp();
      int ofmt = fp32_out ? OFMT_FP32 : draw_ofmt(int8);
      wj.op = OP_GEMM;
      wj.job = env.make_gemm(fmt_a, fmt_b, ofmt, 16 + pick(80), env.dcols + pick(3 * env.dcols),
                             16 + pick(k_limit(fmt_a, fmt_b) - 16), GEN_RANDOM, 1.0, GEN_RANDOM,
                             chance(50) ? 1.0 : 100.0);
      draw_epilogue(wj.job);
      if (wj.job.d.relu || wj.job.d.clip || ofmt == OFMT_INT8) tbgen_params(wj.job.d.p_addr, wj.job.d.n, !int8, 0);
      wj.job.d.irq = chance(30);
      return wj;
    endfunction

    // Draw one job and its fault
    function mld_rand_job draw_job();
      mld_rand_job r = new();
      int ops_drawn[6] = '{OP_GEMM, OP_GEMM, OP_CONV, OP_DW, OP_MAXPOOL, OP_AVGPOOL};
      int op;
      bit residual;
      reseed();
      op = ops_drawn[pick(6)];
      r.fault = only_fault >= 0 ? fault_e'(only_fault) : draw_fault();
      if (only_op != 0) op = only_op;
      r.number = drawn++;
      draws[r.fault]++;

      // Array faults, bus errors and forced signals go on a GEMM that runs alone
      if (r.fault inside {F_RD_ERR, F_WR_ERR, F_STUCK, F_FLIP, F_POISON, F_STCOUNT, F_LANE}) begin
        r.alone = 1;
        r.wj = fault_gemm(r.fault == F_LANE);
        r.wj.job.expect_code = -1;
        return r;
      end
      if (r.fault == F_FETCH) r.alone = 1;
      if (r.fault == F_DATA) op = OP_GEMM;
      if (r.fault == F_DATA && op != only_op && only_op != 0) begin
        r.fault = F_NONE;
        op = only_op;
      end
      if (op == OP_GEMM) begin
        r.wj = draw_gemm();
        r.wj.job.expect_code = -1;
        draw_flags(r.wj.job, 0);
      end else begin
        r.wj = draw_window(op);
        draw_flags(r.wj.job, 1);
      end

      // Residual add for GEMM, convolution and depthwise convolution
      residual = chance(15);
      if (op inside {OP_GEMM, OP_CONV, OP_DW} && residual && !r.wj.job.d.dump) conv.add_residual(r.wj);
      if (r.fault == F_DATA) begin
        bit dropped = 0;
        if (r.wj.job.d.fmt_a == FMT_INT8) dropped = chance(50);
        if (dropped) begin
          r.fault = F_NONE;
          draws[F_DATA]--;
          draws[F_NONE]++;
        end else begin
          draw_data(r);
        end
      end
      if (r.fault == F_DESC) draw_desc(r);
      return r;
    endfunction

    // Submission

    task submit(mld_rand_job r, bit ring_bell);
      mld_win_job wj = r.wj;
      mld_job job = wj.job;
      desc_words_t words = conv.pack(wj);
      longint slot = RING_BASE + 128 * env.ring_head;
      int m_tile = (wj.op == OP_GEMM && !wj.residual) ? env.tile_height(job.d) : 0;
      if (job.d.bad_crc) words[31] ^= 32'h0000_0100;
      foreach (words[i]) tbmem_wr32(slot + 4 * i, words[i]);
      job.desc_addr = slot;
      job.index = env.ring_head;
      job.handle = sb_submit(slot, env.ring_head, env.rows, env.dcols, env.spm_kib, m_tile, env.fmap_lo,
                             env.fmap_hi);
      if (job.handle < 0) $fatal(1, "scoreboard refused the job");
      job.model_code = sb_code(job.handle);
      foreach (job.st[i]) job.st[i] = sb_st_word(job.handle, i);
      if (job.expect_code < 0) job.expect_code = job.model_code;
      else if (job.expect_code < ERR_FETCH && job.model_code != job.expect_code)
        env.fail($sformatf("model gives code %s for a job that must give %s", err_name(job.model_code),
                           err_name(job.expect_code)));
      if (job.d.dump) tbmem_region_add(job.d.d_addr, job.d.d_addr + env.dump_bytes(job.d));

      // Give the status words that only the design knows to the write check before the doorbell
      if (job.expect_code > ERR_FETCH && job.expect_code != job.model_code) begin
        sb_expect_status(job.handle, 0, job.expect_code | 32'h100 | (env.ring_head << 16));
        job.unchecked_words |= 8'hFC;
      end

      // Tiles that pass beside the tile that goes fatal are still released, so the design may count more
      if (job.model_code == ERR_FATAL) job.unchecked_words |= 1 << 4;
      for (int w = 0; w < 8; w++)
        if (job.unchecked_words[w]) tbmem_region_unchecked(job.d.s_addr + 4 * w, job.d.s_addr + 4 * w + 4);
      if (job.model_code == ERR_NONE) begin
        env.fmap_lo = job.st[13];
        env.fmap_hi = job.st[14];
      end
      if (wj.op != OP_GEMM && wj.out_size() > 0 && job.expect_code == ERR_FATAL)
        wj.snapshot = winsb_snapshot(job.d.c_addr, job.d.c_addr + wj.out_size());
      print_job(r);
      env.ring_head = (env.ring_head + 1) % env.ring_entries;
      if (ring_bell) env.doorbell();
      job.doorbell_cycle = env.top.cycles;
    endtask

    function string op_name(int op);
      case (op)
        OP_GEMM: return "GEMM";
        OP_CONV: return "CONV";
        OP_DW: return "DW";
        OP_MAXPOOL: return "MAXPOOL";
        OP_AVGPOOL: return "AVGPOOL";
        default: return $sformatf("op%0d", op);
      endcase
    endfunction

    function string code_name(int code);
      case (code)
        ERR_KERNEL: return "KERNEL";
        ERR_STRIDE: return "STRIDE";
        ERR_DILATION: return "DILATION";
        ERR_PADDING: return "PADDING";
        ERR_FOOTPRINT: return "FOOTPRINT";
        default: return err_name(code);
      endcase
    endfunction

    function string fault_name(fault_e fault);
      string names[F_KINDS] = '{"none", "data", "descriptor", "fetch error", "read error", "write error",
                                "stuck column", "transient", "poison", "dropped beat", "lane mismatch"};
      return names[fault];
    endfunction

    // One line per job, enough to rebuild it by hand
    function void print_job(mld_rand_job r);
      mld_win_job wj = r.wj;
      desc_t d = wj.job.d;
      string shape;
      if (wj.op == OP_GEMM) shape = $sformatf("M %0d N %0d K %0d", d.m, d.n, d.k);
      else
        shape = $sformatf("H %0d W %0d C %0d CO %0d kernel %0dx%0d stride %0d,%0d dilation %0d,%0d pads %0d,%0d,%0d,%0d",
                          wj.h, wj.w, wj.c, wj.co, wj.kh, wj.kw, wj.sh, wj.sw, wj.dh, wj.dw, wj.pt, wj.pb, wj.pl, wj.pr);
      $display("[rand] job %0d slot %0d: %s %s fmt %0d/%0d out %0d relu %0d clip %0d residual %0d flags dump %0d check_off %0d barrier %0d irq %0d, fault %s%s, model %s, expect %s",
               r.number, wj.job.index, op_name(wj.op), shape, d.fmt_a, d.fmt_b, d.ofmt, d.relu, d.clip,
               wj.residual, d.dump, d.check_off, d.barrier, d.irq, fault_name(r.fault), r.what == "" ? "" : {" (", r.what, ")"},
               code_name(wj.job.model_code), code_name(wj.job.expect_code));
      $fflush();
    endfunction

    // Checks

    // Jobs that ended with an error may have stored only bytes that are old or expected
    task check_partial(mld_rand_job r);
      mld_job job = r.wj.job;
      int bad;
      if (!job.outputs_free) return;
      if (r.wj.op == OP_GEMM) bad = sb_partial_check(job.handle);
      else bad = conv.partial_check(r.wj);
      if (bad != 0) env.fail($sformatf("job %0d stored %0d bytes that are neither old nor results", job.index, bad));
    endtask

    task check_one(mld_rand_job r, bit check_regs);
      mld_job job = r.wj.job;
      int word0 = tbmem_rd32(job.d.s_addr);

      // Tiles in flight before a commit may each take one more retry than the model, up to the slot count
      if (r.retries_max > 0) begin
        int seen = tbmem_rd32(job.d.s_addr + 20);
        if (seen >= job.st[5] && seen <= job.st[5] + r.retries_max) sb_expect_status(job.handle, 5, seen);
        else
          env.fail($sformatf("job %0d status word 5: %0d retries, the model gives %0d and allows %0d more",
                             job.index, seen, job.st[5], r.retries_max));
        counters_known = 0;
      end
      if (job.model_code == ERR_FATAL) begin
        int stripe = env.dcols - 1;
        int seen = tbmem_rd32(job.d.s_addr + 16);
        int most = r.wj.op == OP_GEMM ? (job.d.m + 7) / 8 * ((job.d.n + stripe - 1) / stripe)
                                      : r.wj.out_h() * int'(blocks(r.wj.channels_out())) * ((32 + stripe - 1) / stripe);
        if (seen >= job.st[4] && seen <= most) sb_expect_status(job.handle, 4, seen);
        counters_known = 0;
      end
      if (r.lane_bad > 0) begin
        env.expect_eq("status word 5 (retries) after a lane mismatch", tbmem_rd32(job.d.s_addr + 20), job.st[5] + 1);
        sb_expect_status(job.handle, 5, tbmem_rd32(job.d.s_addr + 20));
        sum_retries++;

        // The passing plain retry of the unlocated failure counts one transient
        env.expect_eq("status word 3 transients after a lane mismatch", (tbmem_rd32(job.d.s_addr + 12) >> 8) & 32'hFF,
                      ((job.st[3] >> 8) & 32'hFF) + 1);
        sb_expect_status(job.handle, 3, tbmem_rd32(job.d.s_addr + 12));
        sum_transient++;
      end
      check_partial(r);
      if (r.wj.op != OP_GEMM) conv.accept_tiles(r.wj);
      r.written = sb_status_written(job.handle);
      env.check_job(job, check_regs);

      // The window codes give the descriptor address like the other validator codes
      if (check_regs && job.expect_code >= ERR_KERNEL && job.expect_code <= ERR_FOOTPRINT) begin
        env.reg_expect("ERR_ADDR_LO", REG_ERR_ADDR_LO, job.desc_addr[31:0]);
        env.reg_expect("ERR_ADDR_HI", REG_ERR_ADDR_HI, 32'(job.desc_addr[39:32]));
      end
      if (r.written) codes[word0[7:0]]++;
      else no_record++;
      ops[r.wj.op]++;
      sum_tiles += job.st[4];
      sum_retries += job.st[5];
      sum_dataexc += job.st[6];
      sum_ecc += job.st[7];
      sum_transient += job.st[10];
      sum_repairs += job.st[11];
      if (job.unchecked_words != 0) counters_known = 0;
      sample(r);
    endtask

    // Coverage of one finished job
    function void sample(mld_rand_job r);
      mld_win_job wj = r.wj;
      mld_job job = wj.job;
      int code = tbmem_rd32(job.d.s_addr) & 8'hFF;
      int recovery = 0;
      int seen_retries = tbmem_rd32(job.d.s_addr + 20);
      if (!r.written) code = -1;
      if (code == ERR_FATAL) recovery = 4;
      else if (job.st[11] != 0) recovery = 3;
      else if (job.st[10] != 0) recovery = 2;
      else if (code >= 0 && seen_retries != 0) recovery = 1;
      coverage.sample_job(wj.op, job.d.fmt_a, job.d.fmt_b, job.d.ofmt, code, r.fault, recovery);
      if (wj.op == OP_GEMM) begin
        coverage.sample_size(0, job.d.m);
        coverage.sample_size(1, job.d.n);
        coverage.sample_size(2, job.d.k);
      end else begin
        coverage.sample_window(wj.sh, wj.dh, wj.pt, wj.kh);
        coverage.sample_window(wj.sw, wj.dw, wj.pl, wj.kw);
        coverage.sample_window(-1, -1, wj.pb, -1);
        coverage.sample_window(-1, -1, wj.pr, -1);
        coverage.sample_size(3, wj.h);
        coverage.sample_size(4, wj.w);
        coverage.sample_size(5, wj.c);
        if (wj.op == OP_CONV) coverage.sample_size(6, wj.co);
      end
    endfunction

    // Verdicts of a batch of one job, by its A format
    function void sample_verdicts(mld_rand_job batch[$]);
      if (batch.size() != 1) return;
      for (int id = 0; id < env.top.TileMax; id++)
        for (int attempt = 0; attempt < 3; attempt++)
          if (env.top.verdict_class[id][attempt] >= 0)
            coverage.sample_verdict(batch[0].wj.job.d.fmt_a, env.top.verdict_class[id][attempt]);
    endfunction

    // Compare the counters with the sums of the model's status words
    task check_counters();
      if (!counters_known) begin
        unchecked_counters++;
        return;
      end
      env.reg_expect("CNT_TILES", REG_CNT_TILES, 32'(sum_tiles));
      env.reg_expect("CNT_RETRIES", REG_CNT_RETRIES, 32'(sum_retries));
      env.reg_expect("CNT_DATAEXC", REG_CNT_DATAEXC, 32'(sum_dataexc));
      env.reg_expect("CNT_ECC", REG_CNT_ECC, 32'(sum_ecc));
      env.reg_expect("CNT_TRANSIENT", REG_CNT_TRANSIENT, 32'(sum_transient));
      env.reg_expect("CNT_REPAIRS", REG_CNT_REPAIRS, 32'(sum_repairs));
    endtask

    task clear_counters();
      env.reg_write(REG_CNT_TILES, 0);
      env.reg_write(REG_CNT_RETRIES, 0);
      env.reg_write(REG_CNT_DATAEXC, 0);
      env.reg_write(REG_CNT_ECC, 0);
      env.reg_write(REG_CNT_TRANSIENT, 0);
      env.reg_write(REG_CNT_REPAIRS, 0);
      sum_tiles = 0;
      sum_repairs = 0;
      sum_retries = 0;
      sum_dataexc = 0;
      sum_ecc = 0;
      sum_transient = 0;
      counters_known = 1;
    endtask

    // Check and clear the interrupt bits of a finished batch
    task check_irq(mld_rand_job batch[$]);
      logic [31:0] data;
      bit any_error = 0;
      bit done_flagged = 0;
      bit any_flag = 0;
      foreach (batch[i]) begin
        int code = tbmem_rd32(batch[i].wj.job.d.s_addr) & 8'hFF;
        if (code != ERR_NONE || batch[i].fault == F_FETCH) any_error = 1;
        if (batch[i].wj.job.d.irq) any_flag = 1;
        if (batch[i].wj.job.d.irq && code == ERR_NONE) done_flagged = 1;
      end
      env.reg_read(REG_IRQ_STATUS, data);
      if (data[IRQ_ERROR] !== any_error)
        env.fail($sformatf("IRQ_STATUS 0x%0h, error bit expected %0d", data, any_error));
      if (done_flagged && !data[IRQ_DONE]) env.fail($sformatf("IRQ_STATUS 0x%0h without the done bit", data));
      if (!any_flag && data[IRQ_DONE]) env.fail($sformatf("IRQ_STATUS 0x%0h with the done bit and no flagged job", data));
      if ((data[3:0] != 0) !== (env.top.irq === 1'b1))
        env.fail($sformatf("irq %b with IRQ_STATUS 0x%0h", env.top.irq, data));
      env.reg_write(REG_IRQ_STATUS, data);
      env.wait_cycles(2);
      if (env.top.irq !== 1'b0 && data[3:2] == 0) env.fail("irq still high after clearing IRQ_STATUS");
    endtask

    // Runs

    // Arm the fault of a job that runs alone, in the design and in the model
    function void arm(mld_rand_job r);
      mld_job job = r.wj.job;
      reseed();
      case (r.fault)
        F_RD_ERR: begin
          bit on_b = chance(50);
          longint lo = on_b ? job.d.b_addr : job.d.a_addr;
          longint hi = lo + (on_b ? b_bytes(job.d) : a_bytes(job.d));
          logic [1:0] resp = chance(50) ? RESP_SLVERR : RESP_DECERR;
          int beat = pick(16) - 1;
          r.what = $sformatf("%s on a read of %s, beat %0d", resp == RESP_SLVERR ? "SLVERR" : "DECERR",
                             on_b ? "B" : "A", beat);
          env.mem.inject(0, lo, hi, beat, resp);
          job.expect_code = resp == RESP_SLVERR ? ERR_RD_SLV : ERR_RD_DEC;
          job.outputs_free = 1;
        end
        F_WR_ERR: begin
          longint lo = job.d.c_addr + 32 * pick(int'(c_bytes(job.d) / 32));
          logic [1:0] resp = chance(50) ? RESP_SLVERR : RESP_DECERR;
          int beat = pick(16) - 1;
          r.what = $sformatf("%s on the write burst at 0x%0h, beat %0d", resp == RESP_SLVERR ? "SLVERR" : "DECERR",
                             lo, beat);
          env.mem.inject(1, lo, lo + 32, beat, resp);
          job.expect_code = resp == RESP_SLVERR ? ERR_WR_SLV : ERR_WR_DEC;
          job.outputs_free = 1;
        end
        F_STUCK: begin
          int column = pick(env.dcols + 3);
          int bit_index = chance(50) ? 5 : 20;
          bit value = chance(75);
          r.what = $sformatf("bit %0d of physical column %0d stuck at %0d", bit_index, column, value);
          env.stuck(column, bit_index, value);
          sb_fault_stuck(column, bit_index, value);
          r.retries_max = 4;
          job.unchecked_words |= 1 << 5;
        end
        F_FLIP: begin
          int column = pick(env.dcols + 3);
          int bit_index = chance(50) ? 5 : 20;
          int rows = 1 + pick(4);
          r.what = $sformatf("bit %0d of physical column %0d flipped in %0d rows of the first tile", bit_index,
                             column, rows);
          env.top.fault_col = column;
          env.top.fault_bit = bit_index;
          env.top.fault_rows_left = rows;
          env.top.fault_mode = 2;
          sb_fault_flip(column, bit_index, rows);
        end
        F_POISON: begin
          bit raw = job.d.ofmt == OFMT_INT32 || job.d.ofmt == OFMT_FP32;
          int clients[$] = '{1, 2, 4};
          if (!raw) clients.push_back(3);
          r.poison_client = clients[pick(clients.size())];
          r.what = $sformatf("poisoned read of client %0d", r.poison_client);
          env.top.poison_hits = 0;
          env.top.poison_skip = 0;
          env.top.poison_client = r.poison_client;
          job.expect_code = ERR_POISON;
          job.outputs_free = 1;
          r.alarm_ok = r.poison_client == 4;
        end
        F_STCOUNT: begin
          int skip = pick(4);
          r.what = $sformatf("W beat %0d dropped", skip);

          // Lowering a valid that waits for ready breaks the AXI rules, so W is always ready here
          w_ready_pct = env.mem.w_ready_pct;
          env.mem.w_ready_pct = 100;
          env.top.w_drop_skip = skip;
          env.top.w_drops = 0;
          job.expect_code = ERR_STCOUNT;
          job.outputs_free = 1;
          r.alarm_ok = 1;
        end
        F_LANE: begin
          r.what = "lane mismatch on one tile end";
          env.top.lane_bad_hits = 0;
          env.top.lane_bad_left = 1;
          r.lane_bad = 1;
          job.unchecked_words |= (1 << 5) | (1 << 3);
        end
        default: ;
      endcase
    endfunction

    // Check that the armed fault hit, then disarm it
    task disarm(mld_rand_job r);
      case (r.fault)
        F_RD_ERR, F_WR_ERR: begin
          if (env.mem.injects_left() != 0) env.fail("no burst hit the injected error");
          r.wj.job.err_addr_known = 1;
          r.wj.job.expect_err_addr = env.mem.last_inject_addr;
          env.mem.inject_clear();
        end
        F_STUCK: begin
          longint map = {32'(r.wj.job.st[14]), 32'(r.wj.job.st[13])};
          if (r.wj.job.model_code != ERR_FATAL) env.expect_map("after the stuck column", map);
          env.stuck_clear();
          sb_fault_clear();
        end
        F_FLIP: begin
          if (env.top.fault_rows_left != 0)
            $display("[rand] note: %0d flipped rows never came (the column may carry no row)", env.top.fault_rows_left);
          env.top.fault_mode = 0;
          env.top.fault_rows_left = 0;
          sb_fault_clear();
        end
        F_POISON: begin
          if (env.top.poison_hits != 1) env.fail("the poison was never forced");
          env.top.poison_client = 0;
        end
        F_STCOUNT: begin
          if (env.top.w_drops != 1) env.fail("no W beat was dropped");
          env.top.w_drop_skip = -1;
          env.mem.w_ready_pct = w_ready_pct;
        end
        F_LANE: begin
          if (env.top.lane_bad_hits != 1) env.fail("no tile end was forced");
          env.top.lane_bad_left = 0;
        end
        default: ;
      endcase
      env.wait_cycles(2);
    endtask

    // A descriptor fetch error ends the slot with registers only
    task run_fetch(mld_rand_job r);
      mld_job job = r.wj.job;
      desc_words_t words = conv.pack(r.wj);
      longint slot = RING_BASE + 128 * env.ring_head;
      logic [1:0] resp;
      reseed();
      resp = chance(50) ? RESP_SLVERR : RESP_DECERR;
      foreach (words[i]) tbmem_wr32(slot + 4 * i, words[i]);
      env.mem.inject(0, slot, slot + 128, pick(4) - 1, resp);
      job.index = env.ring_head;
      job.desc_addr = slot;
      r.what = resp == RESP_SLVERR ? "SLVERR on the fetch" : "DECERR on the fetch";
      $display("[rand] job %0d slot %0d: fault fetch error (%s), expect FETCH", r.number, job.index, r.what);
      env.ring_head = (env.ring_head + 1) % env.ring_entries;
      env.doorbell();
      env.wait_idle();
      if (env.mem.injects_left() != 0) env.fail("the descriptor fetch never hit the injected error");
      env.mem.inject_clear();
      env.reg_expect("ERR_CODE", REG_ERR_CODE, ERR_FETCH);
      env.reg_expect("ERR_INDEX", REG_ERR_INDEX, job.index);
      env.reg_expect("ERR_ADDR_LO", REG_ERR_ADDR_LO, job.desc_addr[31:0]);
      env.reg_expect("ERR_ADDR_HI", REG_ERR_ADDR_HI, 32'(job.desc_addr[39:32]));
      if (tbmem_written_bytes(job.d.s_addr, job.d.s_addr + 32) != 0)
        env.fail("a job whose fetch failed wrote a status record");
      codes[ERR_FETCH]++;
      jobs_done++;

      // Count the fault kind only, because the job never ran
      coverage.sample_job(-1, -1, -1, -1, -1, F_FETCH, -1);
    endtask

    // Reset after an alarm and start from an empty fault map
    task restart();
      env.restart();
      env.top.fatal_seen = 0;
      env.top.nonfatal_seen = 0;
      env.reg_write(REG_IRQ_ENABLE, 32'hF);
      restarts++;
    endtask

    // Run a batch of jobs in one doorbell and check them in ring order
    task run_batch(mld_rand_job batch[$]);
      int last_error = -1;
      bit alarm_ok = 0;
      bit fatal = 0;
      bit sample_codes = env.sample_codes;

      // Sample the batch's jobs here, with their fault and recovery, and not again in check_job. Every test
      // builds the directed-case classes while it looks up its name, so this is not set at construction.
      env.sample_codes = 0;
      clear_counters();
      env.top.tiles_clear();
      foreach (batch[i]) begin
        if (batch[i].alone) arm(batch[i]);
        submit(batch[i], i == batch.size() - 1);
        if (batch[i].fault == F_STUCK || batch[i].fault == F_FLIP) sb_fault_clear();
        if (batch[i].alarm_ok || batch[i].wj.job.model_code == ERR_FATAL) alarm_ok = 1;
      end

      // After a fatal error no descriptor is fetched, so stop waiting once the engine holds no job
      conv.wait_fatal_end(800_000);
      foreach (batch[i]) begin
        if (batch[i].alone) disarm(batch[i]);
        if (batch[i].wj.job.expect_code != ERR_NONE) last_error = i;
        if (batch[i].wj.job.expect_code == ERR_FATAL) fatal = 1;
      end
      foreach (batch[i]) begin
        if (batch[i].wj.job.expect_code == ERR_FATAL) batch[i].wj.job.outputs_free = 1;
        check_one(batch[i], i == last_error);
        jobs_done++;
      end
      check_irq(batch);
      check_counters();
      sample_verdicts(batch);
      coverage.collect(env.top);

      // An alarm must come from a job that may raise it, and needs a reset to clear
      if ((env.top.fatal_seen || env.top.nonfatal_seen) && !alarm_ok)
        env.fail($sformatf("alarm raised (fatal %b, non-fatal %b) by a batch that expects none", env.top.fatal_seen,
                           env.top.nonfatal_seen));
      foreach (batch[i])
        if (batch[i].fault == F_STCOUNT && !env.top.nonfatal_seen) env.fail("no non-fatal alarm for the dropped beat");
      if (fatal && !env.top.fatal_seen) env.fail("no fatal alarm for a job that ended FATAL");
      if (env.top.fatal_seen || env.top.nonfatal_seen) begin
        logic [31:0] cause;
        env.reg_read(REG_SAF_CAUSE, cause);
        $display("[rand] %0d: alarm cause 0x%02h, SAF_CAUSE 0x%08h", env.top.cycles, cause[7:0], cause);
        restart();
      end
      env.sample_codes = sample_codes;
      write_cover();
    endtask

    // Draw the memory timing of the seed
    function void draw_memory();
      int ready = 50 + pick(51);
      int gap = pick(25);
      bit mix = chance(70);
      env.mem.set_random(ready, gap, mix);
      env.mem.rd_latency = 10 + pick(300);
      env.mem.rd_jitter = pick(100);
      env.mem.wr_latency = 1 + pick(60);
      $display("[rand] memory: ready %0d%%, gaps %0d%%, reorder and interleave %0d, read latency %0d + up to %0d, write latency %0d",
               ready, gap, mix, env.mem.rd_latency, env.mem.rd_jitter, env.mem.wr_latency);
    endfunction

    task main();
      mld_rand_job pending;
      void'($value$plusargs("jobs=%d", jobs_total));

      // Narrow the stream to one opcode or one fault kind, to study a failure
      void'($value$plusargs("rand_op=%d", only_op));
      void'($value$plusargs("rand_fault=%d", only_fault));
      if (only_op != 0 || only_fault >= 0)
        $display("[rand] stream narrowed to opcode %0d, fault kind %0d", only_op, only_fault);
      $display("[rand] seed %0d, %0d jobs; rerun with make test-random SEED=%0d N=%0d", env.seed, jobs_total,
               env.seed, jobs_total);
      env.top.budget = 300_000 + 150_000 * longint'(jobs_total);
      env.allow_alarms = 1;
      env.start_test(8);
      env.reg_write(REG_IRQ_ENABLE, 32'hF);
      reseed();
      draw_memory();

      while (jobs_done < jobs_total) begin
        mld_rand_job batch[$];
        int size;
        reseed();
        size = 1 + pick(3);

        // Free the heap and the region table once no job is in flight
        if (env.heap_next > MEM_BYTES / 2) begin
          env.heap_next = HEAP_BASE;
          tbmem_region_clear();
        end
        if (pending == null) pending = draw_job();
        if (pending.fault == F_FETCH) begin
          run_fetch(pending);
          pending = null;
          check_irq_fetch();
          continue;
        end
        if (pending.alone) begin
          batch.push_back(pending);
          pending = null;
        end else begin
          while (batch.size() < size && jobs_done + batch.size() < jobs_total) begin
            if (pending == null) pending = draw_job();
            if (pending.alone || pending.fault == F_FETCH) break;
            batch.push_back(pending);
            pending = null;
          end
        end
        $display("[rand] %0d: batch of %0d jobs", env.top.cycles, batch.size());
        run_batch(batch);
      end
      summary();
      write_cover();
    endtask

    // Write the counts so far after every batch, so the directed cases built on this class write theirs too
    function void write_cover();
      if (!coverage.write(env.test_name, env.seed)) env.fail("functional coverage not written");
    endfunction

    // Convolutions taken from failing seeds, each beside a variant without the suspected feature
    task directed_conv();
      // fmt, ofmt, H, W, C, CO, KH, KW, SH, SW, DH, DW, PT, PB, PL, PR
      int cases[8][16] = '{
          '{FMT_INT8, OFMT_INT8, 6, 30, 1, 38, 2, 3, 1, 1, 1, 1, 0, 0, 0, 0},
          '{FMT_INT8, OFMT_INT8, 6, 30, 1, 38, 2, 3, 1, 1, 1, 1, 0, 2, 0, 2},
          '{FMT_INT8, OFMT_INT8, 6, 30, 1, 38, 2, 3, 1, 1, 1, 1, 0, 1, 0, 2},
          '{FMT_INT8, OFMT_INT8, 8, 10, 33, 23, 4, 1, 1, 1, 1, 1, 3, 3, 0, 0},
          '{FMT_INT8, OFMT_INT8, 8, 10, 33, 23, 4, 1, 1, 1, 1, 1, 5, 3, 0, 0},
          '{FMT_E4M3, OFMT_BF16, 34, 38, 5, 4, 2, 4, 2, 4, 2, 1, 1, 0, 3, 1},
          '{FMT_INT8, OFMT_INT8, 8, 10, 32, 23, 4, 1, 1, 1, 1, 1, 3, 3, 0, 0},
          '{FMT_E4M3, OFMT_BF16, 34, 38, 5, 4, 2, 2, 2, 4, 2, 1, 1, 0, 1, 1}
      };
      int failed_before;
      env.top.budget = 3_000_000;
      env.allow_alarms = 1;
      env.start_test(8);
      env.reg_write(REG_IRQ_ENABLE, 32'hF);
      env.mem.set_random(80, 10, 1);
      foreach (cases[i]) begin
        mld_rand_job r = new();
        mld_rand_job batch[$];
        int v[16] = cases[i];
        r.number = i;
        r.alone = 1;
        r.wj = conv.make_window(OP_CONV, v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8], v[9], v[10],
                                v[11], v[12], v[13], v[14], v[15]);
        r.wj.job.expect_code = -1;
        batch.push_back(r);
        failed_before = env.errors;
        run_batch(batch);
        $display("[rand] case %0d: status 0x%08h, %s", i, tbmem_rd32(r.wj.job.d.s_addr),
                 env.errors == failed_before ? "as the model" : "DIFFERS from the model");
        jobs_done++;
      end
    endtask

    // Run one job alone and say whether it ended as the model predicts
    task run_case(string what, mld_rand_job r);
      mld_rand_job batch[$];
      int failed_before = env.errors;
      int number = jobs_done;
      r.number = number;
      r.alone = 1;
      if (r.wj.job.expect_code == 0) r.wj.job.expect_code = -1;
      $display("[rand] case %0d: %s", number, what);
      batch.push_back(r);
      run_batch(batch);
      $display("[rand] case %0d: status 0x%08h, %s", number, tbmem_rd32(r.wj.job.d.s_addr),
               env.errors == failed_before ? "as the model" : "DIFFERS from the model");
    endtask

    function mld_rand_job window_case(int op, int fmt, int ofmt, int h, int w, int c, int kh, int kw, int dh,
                                      int pt, int pb, int pl, int pr);
      mld_rand_job r = new();
      r.wj = conv.make_window(op, fmt, ofmt, h, w, c, 0, kh, kw, 1, 1, dh, 1, pt, pb, pl, pr);
      r.wj.job.expect_code = -1;
      return r;
    endfunction

    // Other failures of the random stream, each beside a variant without the suspected feature
    task directed_misc();
      mld_rand_job r;
      env.top.budget = 3_000_000;
      env.allow_alarms = 1;
      env.start_test(8);
      env.reg_write(REG_IRQ_ENABLE, 32'hF);
      env.mem.set_random(80, 10, 1);

      // Windows with no valid tap must give zero
      run_case("depthwise, no valid tap in output column 0",
               window_case(OP_DW, FMT_E4M3, OFMT_FP32, 10, 4, 8, 3, 1, 5, 0, 1, 1, 0));
      run_case("depthwise, every window with a valid tap",
               window_case(OP_DW, FMT_E4M3, OFMT_FP32, 10, 4, 8, 3, 1, 4, 0, 1, 0, 0));
      run_case("average pooling, three output rows with no valid tap",
               window_case(OP_AVGPOOL, FMT_INT8, FMT_INT8, 12, 12, 8, 1, 3, 1, 0, 3, 0, 0));
      run_case("average pooling, no padding",
               window_case(OP_AVGPOOL, FMT_INT8, FMT_INT8, 12, 12, 8, 1, 3, 1, 0, 0, 0, 0));

      // A write error on the first C burst, then a clean job
      r = new();
      r.wj = new();
      r.wj.op = OP_GEMM;
      r.wj.job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 64, 24, 48);
      env.mem.inject(1, r.wj.job.d.c_addr, r.wj.job.d.c_addr + 32, 0, RESP_SLVERR);
      r.wj.job.expect_code = ERR_WR_SLV;
      r.wj.job.outputs_free = 1;
      run_case("SLVERR on beat 0 of the first C burst of a 64x24x48 INT8 GEMM", r);
      if (env.mem.injects_left() != 0) env.fail("no burst hit the injected error");
      env.mem.inject_clear();
      r = new();
      r.wj = new();
      r.wj.op = OP_GEMM;
      r.wj.job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 40, 16, 32);
      run_case("clean 40x16x32 INT8 GEMM after the write error", r);

      // Dump of an FP GEMM with K below 32
      r = new();
      r.wj = new();
      r.wj.op = OP_GEMM;
      r.wj.job = env.make_gemm(FMT_BF16, FMT_BF16, OFMT_E4M3, 194, 8, 6);
      tbgen_params(r.wj.job.d.p_addr, 8, 1, 0);
      env.enable_dump(r.wj.job);
      run_case("BF16 194x8x6 GEMM to E4M3 with the dump", r);
      r = new();
      r.wj = new();
      r.wj.op = OP_GEMM;
      r.wj.job = env.make_gemm(FMT_BF16, FMT_BF16, OFMT_E4M3, 194, 8, 38);
      tbgen_params(r.wj.job.d.p_addr, 8, 1, 0);
      env.enable_dump(r.wj.job);
      run_case("BF16 194x8x38 GEMM to E4M3 with the dump", r);
    endtask

    task check_irq_fetch();
      logic [31:0] data;
      env.reg_read(REG_IRQ_STATUS, data);
      if (!data[IRQ_ERROR]) env.fail($sformatf("IRQ_STATUS 0x%0h without the error bit after a fetch error", data));
      env.reg_write(REG_IRQ_STATUS, data);
    endtask

    function void summary();
      string line = "";
      $display("[rand] %0d jobs, %0d resets after alarms, %0d batches with counters not checked", jobs_done, restarts,
               unchecked_counters);
      foreach (draws[i]) line = {line, $sformatf(" %s %0d", fault_name(fault_e'(i)), draws[i])};
      $display("[rand] faults drawn:%s", line);
      line = "";
      foreach (ops[i]) if (ops[i] != 0) line = {line, $sformatf(" %s %0d", op_name(i), ops[i])};
      $display("[rand] opcodes:%s", line);
      line = "";
      foreach (codes[i]) if (codes[i] != 0) line = {line, $sformatf(" %s %0d", code_name(i), codes[i])};
      $display("[rand] status codes:%s, no record (status address refused) %0d", line, no_record);
    endfunction
  endclass

  // Test class with the random stream added to the named tests
  class mld_top_random_tests extends mld_top_cases_pkg::mld_top_cases;
    function new(virtual mld_axil_if axil, virtual mld_top_if top, int rows, int dcols, int spm_kib, int aw);
      super.new(axil, top, rows, dcols, spm_kib, aw);
    endfunction

    virtual task run_test(string name);
      if (name == "random") mld_top_random::run(this);
      else if (name == "random_cases") begin
        mld_top_random test = new(this);
        test.directed_misc();
      end else if (name == "random_conv_pad") begin
        mld_top_random test = new(this);
        test.directed_conv();
      end
      else super.run_test(name);
    endtask
  endclass
endpackage
