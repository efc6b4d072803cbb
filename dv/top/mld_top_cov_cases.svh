// Directed cases for functional bins
package mld_top_cov_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;
  import mld_top_random_pkg::*;

  // Store checker inputs held low by mld_top_cov_force
  typedef enum int {
    HOLD_NONE,
    HOLD_ABORT_DONE,
    HOLD_STORE_ANNOUNCE
  } hold_e;

  hold_e hold = HOLD_NONE;

  // Last cycle with cmd_abort_valid high, -1 before the first
  longint abort_last = -1;

  localparam int ClassPass = 0;
  localparam int ClassDataExc = 1;
  localparam int ClassLocated = 2;
  localparam int ClassUnlocated = 3;

  // Event indices of the alarm mask
  localparam int EventDmaDrain = 2;
  localparam int EventStoreMismatch = 51;
  localparam int EventStoreStray = 52;

  class mld_top_cov_cases extends mld_top_random;
    function new(mld_top_tests env);
      super.new(env);
    endfunction

    task start();
      env.top.budget = 4_000_000;
      env.allow_alarms = 1;
      env.start_test(8);
      env.reg_write(REG_IRQ_ENABLE, 32'hF);
      env.mem.set_random(80, 10, 1);
    endtask

    // Window job with every field given and weights of their own format for a convolution
    function mld_rand_job window(int op, int fmt, int fmt_b, int ofmt, int h, int w, int c, int co, int kh, int kw,
                                 int sh, int sw, int dh, int dw, int pt, int pb, int pl, int pr);
      mld_rand_job r = new();
      mld_win_job wj = conv.make_window(op, fmt, ofmt, h, w, c, co, kh, kw, sh, sw, dh, dw, pt, pb, pl, pr);
      r.wj = wj;
      wj.job.expect_code = -1;

      // Replace the weights, keeping the padding input channels poisoned
      if (op == OP_CONV && fmt_b != fmt) begin
        int k_total = wj.k_len();
        wj.job.d.fmt_b = fmt_b;
        wj.job.d.b_addr = env.alloc(blocks(co) * k_total * 32 * elem_bytes(fmt_b));
        tbgen_matrix(wj.job.d.b_addr, fmt_b, k_total, co, GEN_RANDOM, 1.0);
        for (int k = 0; k < k_total; k++)
          if ((k / 32) % blocks(c) * 32 + k % 32 >= c)
            for (int col = 0; col < blocks(co) * 32; col++)
              tbgen_element(wj.job.d.b_addr, fmt_b, k_total, k, col, conv.pad_code(fmt_b));
      end
      return r;
    endfunction

    function mld_rand_job gemm(int fmt_a, int fmt_b, int ofmt, int m, int n, int k);
      mld_rand_job r = new();
      r.wj = new();
      r.wj.op = OP_GEMM;
      r.wj.job = env.make_gemm(fmt_a, fmt_b, ofmt, m, n, k);
      r.wj.job.expect_code = -1;
      return r;
    endfunction

    // Run a job that the validator must accept and that must end without error
    task run_legal(string what, mld_rand_job r);
      run_case(what, r);
      if (r.wj.job.model_code != ERR_NONE)
        env.fail($sformatf("%s: the model refuses a legal job with %s", what, code_name(r.wj.job.model_code)));
    endtask

    // Every opcode in every legal format and output format, then refused windows
    task formats();
      // A, B, out, M, N, K
      int gemms[14][6] = '{
          '{FMT_INT8, FMT_INT8, OFMT_INT8, 1, 34, 30},
          '{FMT_INT8, FMT_INT8, OFMT_INT32, 260, 1, 8},
          '{FMT_E4M3, FMT_E4M3, OFMT_E4M3, 5, 38, 34},
          '{FMT_E4M3, FMT_E5M2, OFMT_E5M2, 8, 5, 38},
          '{FMT_E4M3, FMT_BF16, OFMT_BF16, 30, 8, 5},
          '{FMT_E4M3, FMT_E4M3, OFMT_FP32, 34, 260, 8},
          '{FMT_E5M2, FMT_E5M2, OFMT_E4M3, 38, 30, 30},
          '{FMT_E5M2, FMT_E4M3, OFMT_E5M2, 1, 8, 34},
          '{FMT_E5M2, FMT_BF16, OFMT_BF16, 8, 34, 38},
          '{FMT_E5M2, FMT_E5M2, OFMT_FP32, 30, 38, 1},
          '{FMT_BF16, FMT_BF16, OFMT_E4M3, 34, 1, 34},
          '{FMT_BF16, FMT_E5M2, OFMT_E5M2, 38, 5, 8},
          '{FMT_BF16, FMT_BF16, OFMT_BF16, 5, 30, 30},
          '{FMT_BF16, FMT_E4M3, OFMT_FP32, 8, 8, 38}
      };
      // op, A, B, out, H, W, C, CO, KH, KW, SH, SW, DH, DW, PT, PB, PL, PR
      int cases[28][18] = '{
          '{OP_CONV, FMT_INT8, FMT_INT8, OFMT_INT8, 1, 8, 30, 34, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0},
          '{OP_CONV, FMT_INT8, FMT_INT8, OFMT_INT32, 5, 5, 8, 38, 2, 2, 2, 1, 1, 2, 1, 0, 1, 1},
          '{OP_CONV, FMT_E4M3, FMT_E5M2, OFMT_E4M3, 8, 2, 5, 1, 5, 1, 1, 1, 1, 1, 2, 2, 0, 0},
          '{OP_CONV, FMT_E4M3, FMT_BF16, OFMT_E5M2, 30, 1, 1, 8, 2, 1, 1, 1, 2, 1, 1, 1, 0, 0},
          '{OP_CONV, FMT_E4M3, FMT_E4M3, OFMT_BF16, 2, 30, 34, 5, 1, 2, 1, 2, 1, 1, 0, 0, 4, 0},
          '{OP_CONV, FMT_E4M3, FMT_E5M2, OFMT_FP32, 3, 3, 38, 30, 3, 1, 1, 1, 1, 1, 3, 3, 0, 0},
          '{OP_CONV, FMT_E5M2, FMT_E5M2, OFMT_E4M3, 34, 1, 8, 2, 1, 1, 2, 1, 1, 1, 0, 0, 0, 0},
          '{OP_CONV, FMT_E5M2, FMT_BF16, OFMT_E5M2, 6, 6, 2, 34, 2, 1, 1, 1, 1, 1, 0, 0, 0, 0},
          '{OP_CONV, FMT_E5M2, FMT_E4M3, OFMT_BF16, 4, 7, 16, 38, 3, 2, 1, 1, 1, 1, 1, 1, 0, 0},
          '{OP_CONV, FMT_E5M2, FMT_E5M2, OFMT_FP32, 38, 1, 3, 7, 7, 1, 3, 1, 1, 1, 7, 0, 0, 0},
          '{OP_CONV, FMT_BF16, FMT_BF16, OFMT_E4M3, 2, 38, 8, 30, 1, 1, 1, 2, 1, 1, 0, 0, 0, 0},
          '{OP_CONV, FMT_BF16, FMT_E4M3, OFMT_E5M2, 7, 4, 34, 8, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0},
          '{OP_CONV, FMT_BF16, FMT_BF16, OFMT_BF16, 1, 34, 1, 1, 1, 2, 1, 1, 1, 2, 0, 0, 0, 0},
          '{OP_CONV, FMT_BF16, FMT_E5M2, OFMT_FP32, 8, 8, 30, 34, 2, 1, 2, 2, 1, 1, 0, 1, 0, 0},
          '{OP_DW, FMT_INT8, FMT_INT8, OFMT_INT8, 1, 5, 38, 0, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1},
          '{OP_DW, FMT_INT8, FMT_INT8, OFMT_INT32, 8, 2, 1, 0, 2, 1, 1, 1, 2, 1, 0, 0, 0, 0},
          '{OP_DW, FMT_E4M3, FMT_E4M3, OFMT_E4M3, 30, 1, 5, 0, 1, 1, 2, 1, 1, 1, 0, 0, 0, 0},
          '{OP_DW, FMT_E4M3, FMT_E4M3, OFMT_E5M2, 5, 3, 30, 0, 3, 1, 1, 1, 1, 1, 1, 1, 0, 0},
          '{OP_DW, FMT_E4M3, FMT_E4M3, OFMT_BF16, 3, 8, 34, 0, 1, 3, 1, 2, 1, 1, 0, 0, 1, 1},
          '{OP_DW, FMT_E4M3, FMT_E4M3, OFMT_FP32, 34, 1, 8, 0, 3, 1, 3, 1, 1, 1, 0, 0, 0, 0},
          '{OP_DW, FMT_E5M2, FMT_E5M2, OFMT_E4M3, 2, 30, 2, 0, 1, 2, 1, 3, 1, 2, 0, 0, 0, 0},
          '{OP_DW, FMT_E5M2, FMT_E5M2, OFMT_E5M2, 6, 6, 38, 0, 2, 2, 2, 2, 1, 1, 0, 0, 0, 0},
          '{OP_DW, FMT_E5M2, FMT_E5M2, OFMT_BF16, 38, 1, 1, 0, 3, 1, 2, 1, 2, 1, 0, 0, 0, 0},
          '{OP_DW, FMT_E5M2, FMT_E5M2, OFMT_FP32, 4, 4, 16, 0, 3, 3, 1, 1, 1, 1, 4, 0, 4, 0},
          '{OP_DW, FMT_BF16, FMT_BF16, OFMT_E4M3, 1, 38, 30, 0, 1, 1, 1, 4, 1, 1, 0, 0, 0, 0},
          '{OP_DW, FMT_BF16, FMT_BF16, OFMT_E5M2, 7, 2, 8, 0, 2, 2, 1, 1, 1, 1, 0, 0, 0, 0},
          '{OP_DW, FMT_BF16, FMT_BF16, OFMT_BF16, 8, 34, 3, 0, 1, 1, 4, 4, 1, 1, 0, 0, 0, 0},
          '{OP_DW, FMT_BF16, FMT_BF16, OFMT_FP32, 2, 2, 34, 0, 2, 2, 1, 1, 1, 1, 1, 1, 1, 1}
      };
      // op, format, H, W, C, KH, KW, SH, SW, DH, DW
      int pools[8][11] = '{
          '{OP_MAXPOOL, FMT_INT8, 8, 8, 8, 2, 2, 1, 2, 3, 1},
          '{OP_MAXPOOL, FMT_E4M3, 4, 4, 30, 2, 2, 2, 2, 1, 1},
          '{OP_MAXPOOL, FMT_E5M2, 5, 3, 8, 3, 1, 1, 1, 1, 1},
          '{OP_MAXPOOL, FMT_BF16, 4, 6, 5, 2, 3, 2, 3, 1, 1},
          '{OP_AVGPOOL, FMT_INT8, 6, 4, 34, 3, 2, 3, 2, 1, 1},
          '{OP_AVGPOOL, FMT_E4M3, 3, 8, 8, 1, 2, 1, 2, 1, 1},
          '{OP_AVGPOOL, FMT_E5M2, 8, 2, 3, 2, 1, 2, 1, 1, 1},
          '{OP_AVGPOOL, FMT_BF16, 4, 4, 38, 2, 2, 2, 2, 1, 1}
      };
      // op, format, code, H, W, C, KH, KW, SH, SW, DH, DW, PT, PB, PL, PR
      int refused[4][16] = '{
          '{OP_DW, FMT_INT8, ERR_DILATION, 4, 4, 8, 3, 3, 1, 1, 0, 1, 0, 0, 0, 0},
          '{OP_CONV, FMT_E4M3, ERR_DILATION, 6, 6, 8, 2, 2, 1, 1, 1, 9, 0, 0, 0, 0},
          '{OP_MAXPOOL, FMT_BF16, ERR_PADDING, 6, 6, 8, 2, 2, 1, 1, 1, 1, 0, 0, 9, 0},
          '{OP_AVGPOOL, FMT_E5M2, ERR_STRIDE, 6, 6, 8, 2, 2, 8, 1, 1, 1, 0, 0, 0, 0}
      };
      mld_rand_job r;
      start();

      // GEMM
      foreach (gemms[i]) begin
        int v[6] = gemms[i];
        r = gemm(v[0], v[1], v[2], v[3], v[4], v[5]);
        run_legal($sformatf("GEMM %0d/%0d to %0d, %0dx%0dx%0d", v[0], v[1], v[2], v[3], v[4], v[5]), r);
      end

      // Convolution and depthwise convolution
      foreach (cases[i]) begin
        int v[18] = cases[i];
        string what = $sformatf("%s %0d/%0d to %0d, H %0d W %0d C %0d CO %0d, kernel %0dx%0d", op_name(v[0]), v[1],
                                v[2], v[3], v[4], v[5], v[6], v[7], v[8], v[9]);
        r = window(v[0], v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8], v[9], v[10], v[11], v[12], v[13], v[14],
                   v[15], v[16], v[17]);
        run_legal(what, r);
      end

      // Pooling, one job with dilation 3
      foreach (pools[i]) begin
        int v[11] = pools[i];
        string what = $sformatf("%s %0d, H %0d W %0d C %0d, kernel %0dx%0d stride %0d,%0d dilation %0d,%0d",
                                op_name(v[0]), v[1], v[2], v[3], v[4], v[5], v[6], v[7], v[8], v[9], v[10]);
        r = window(v[0], v[1], v[1], v[1], v[2], v[3], v[4], 0, v[5], v[6], v[7], v[8], v[9], v[10], 0, 0, 0, 0);
        run_legal(what, r);
      end

      // Channels above 256 on a legal job
      r = window(OP_DW, FMT_E4M3, FMT_E4M3, OFMT_E4M3, 1, 2, 260, 0, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0);
      run_legal("DW E4M3, H 1 W 2 C 260", r);

      // Refused stride, dilation and padding
      foreach (refused[i]) begin
        int v[16] = refused[i];
        int ofmt = v[0] == OP_CONV ? OFMT_FP32 : v[1];
        string what = $sformatf("%s fmt %0d, stride %0d,%0d dilation %0d,%0d pads %0d,%0d,%0d,%0d, expect %s",
                                op_name(v[0]), v[1], v[8], v[9], v[10], v[11], v[12], v[13], v[14], v[15],
                                code_name(v[2]));
        r = window(v[0], v[1], v[1], ofmt, v[3], v[4], v[5], v[0] == OP_CONV ? 8 : 0, v[6], v[7], v[8], v[9], v[10],
                   v[11], v[12], v[13], v[14], v[15]);
        r.wj.job.expect_code = v[2];
        run_case(what, r);
      end
    endtask

    // One-pass GEMM whose column 4 gives values that differ in the flipped bit in rows 0 and 1
    //
    // Flipping the bit in both rows changes each row sum and leaves the column sum as it was, so the row
    // checks fail with no role column failing. The FP values share their exponent, so the column sum
    // keeps its exact value.
    function mld_rand_job cancelling_gemm(int fmt, output int bit_index);
      int codes[4][3] = '{'{1, 33, 1}, '{32'h38, 32'h39, 32'h38}, '{32'h3F, 32'h3E, 32'h3E},
                          '{32'h3F80, 32'h3F90, 32'h3F80}};
      int ofmt = fmt == FMT_INT8 ? OFMT_INT32 : OFMT_FP32;
      mld_rand_job r = gemm(fmt, fmt, ofmt, 8, env.dcols, 1);
      bit_index = fmt == FMT_INT8 ? 5 : 20;
      tbgen_element(r.wj.job.d.a_addr, fmt, 8, 0, 0, codes[fmt][0]);
      tbgen_element(r.wj.job.d.a_addr, fmt, 8, 1, 0, codes[fmt][1]);
      tbgen_element(r.wj.job.d.b_addr, fmt, 1, 0, 4, codes[fmt][2]);
      return r;
    endfunction

    task expect_class(string what, int attempt, int expected);
      int seen = env.top.verdict_class[0][attempt];
      if (seen != expected)
        env.fail($sformatf("%s: tile 0 run %0d has verdict class %0d, expected %0d", what, attempt, seen, expected));
      else $display("[cov] %s: tile 0 run %0d has verdict class %0d", what, attempt, seen);
    endtask

    // Flip the bit of column 4 in the first rows of a cancelling GEMM and check the verdicts of both runs
    task flip_case(int fmt, int rows, int first_class);
      string names[4] = '{"INT8", "E4M3", "E5M2", "BF16"};
      string what = $sformatf("%s 8x%0dx1 GEMM, bit of column 4 flipped in %0d rows", names[fmt], env.dcols, rows);
      int bit_index;
      mld_rand_job r = cancelling_gemm(fmt, bit_index);
      env.top.fault_col = 4;
      env.top.fault_bit = bit_index;
      env.top.fault_rows_left = rows;
      env.top.fault_mode = 2;
      sb_fault_flip(4, bit_index, rows);
      run_legal(what, r);
      if (env.top.fault_rows_left != 0) env.fail($sformatf("%s: %0d flips never came", what, env.top.fault_rows_left));
      env.top.fault_mode = 0;
      env.top.fault_rows_left = 0;
      sb_fault_clear();
      expect_class(what, 0, first_class);
      expect_class(what, 1, ClassPass);
    endtask

    // Unlocated, located and data exception verdicts in every format, a write error and a one-element K
    task verdicts();
      string names[4] = '{"INT8", "E4M3", "E5M2", "BF16"};
      mld_rand_job r;
      start();

      // Cancelling flips on rows 0 and 1 of column 4, then a flip on row 0 alone
      for (int fmt = FMT_INT8; fmt <= FMT_BF16; fmt++) begin
        flip_case(fmt, 2, ClassUnlocated);
        flip_case(fmt, 1, ClassLocated);
      end

      // NaN in A
      for (int fmt = FMT_E4M3; fmt <= FMT_BF16; fmt++) begin
        string what = $sformatf("%s 8x%0dx1 GEMM, NaN in row 3 of A", names[fmt], env.dcols);
        r = gemm(fmt, fmt, OFMT_FP32, 8, env.dcols, 1);
        tbgen_element(r.wj.job.d.a_addr, fmt, 8, 3, 0, tbgen_nan_code(fmt));
        run_legal(what, r);
        expect_class(what, 0, ClassDataExc);
      end

      // Write error drawn as in the random stream, on a BF16 by E4M3 GEMM
      r = gemm(FMT_BF16, FMT_E4M3, OFMT_BF16, 40, 2 * env.dcols, 32);
      r.fault = F_WR_ERR;
      run_case("BF16 by E4M3 40x16x32 GEMM with a write error", r);
      if (!(r.wj.job.expect_code inside {ERR_WR_SLV, ERR_WR_DEC}))
        env.fail($sformatf("write error case expected %s", code_name(r.wj.job.expect_code)));
    endtask

    // Read the first cause and the mask, and check that the mask holds the expected events alone
    task expect_alarm(string what, bit fatal, logic [7:0] cause, logic [55:0] allowed, int required);
      logic [31:0] data;
      logic [31:0] data_hi;
      logic [55:0] mask;
      if (env.top.alarm_fatal !== fatal) env.fail($sformatf("%s: alarm_fatal %b, expected %b", what, env.top.alarm_fatal,
                                                            fatal));
      if (env.top.alarm_nonfatal !== !fatal)
        env.fail($sformatf("%s: alarm_nonfatal %b, expected %b", what, env.top.alarm_nonfatal, !fatal));
      env.expect_eq({what, ": alarm_cause"}, env.top.alarm_cause, cause);
      env.reg_read(REG_SAF_CAUSE, data);
      env.reg_read(REG_SAF_CAUSE_HI, data_hi);
      $display("[cov] %0d: %s: SAF_CAUSE 0x%08h, SAF_CAUSE_HI 0x%08h", env.top.cycles, what, data, data_hi);
      env.expect_eq({what, ": SAF_CAUSE first cause"}, data[7:0], cause);
      mask = {data_hi, data[31:8]};
      if (!mask[required]) env.fail($sformatf("%s: mask 0x%014h lacks event bit %0d", what, mask, required));
      if ((mask & ~allowed) != 0) env.fail($sformatf("%s: mask 0x%014h has events outside 0x%014h", what, mask, allowed));
      env.reg_read(REG_STATUS, data);
      if (data[1] !== fatal) env.fail($sformatf("%s: STATUS.fatal %b, expected %b", what, data[1], fatal));
    endtask

    // Reset after an alarm and check that a clean job runs without one
    task reset_and_run(string what);
      mld_job job;
      env.restart();
      if (env.top.alarm_fatal !== 1'b0 || env.top.alarm_nonfatal !== 1'b0 || env.top.alarm_cause !== 8'h00)
        env.fail($sformatf("%s: alarms not cleared by reset", what));
      env.top.fatal_seen = 0;
      env.top.nonfatal_seen = 0;
      job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 24, 24, 24);
      env.run_job(job);
      if (env.top.fatal_seen || env.top.nonfatal_seen) env.fail($sformatf("%s: alarm on the clean job", what));
    endtask

    // Store beats with no announcement, then an abort that mld_dma never answers
    task alarms();
      mld_job job;
      longint start_cycle;
      start();

      // Hide every store announcement of a job from mld_saf, so that its stores end it with STCOUNT
      job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 40, 24, 40);
      job.expect_code = ERR_STCOUNT;
      job.outputs_free = 1;
      hold = HOLD_STORE_ANNOUNCE;
      $display("[cov] %0d: store announcements held low", env.top.cycles);
      env.run_job(job);
      hold = HOLD_NONE;
      env.wait_cycles(4);
      env.reg_expect("ERR_ADDR_LO after STCOUNT", REG_ERR_ADDR_LO, 0);
      env.reg_expect("ERR_ADDR_HI after STCOUNT", REG_ERR_ADDR_HI, 0);
      expect_alarm("unannounced store beats", 0, 8'h11, (56'h1 << EventStoreStray) | (56'h1 << EventStoreMismatch),
                   EventStoreStray);
      reset_and_run("after the unannounced store beats");

      // Read error on A, with the abort answer held low
      job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 64, 16, 64);
      env.mem.inject(0, job.d.a_addr, job.d.a_addr + a_bytes(job.d), 0, RESP_SLVERR);
      job.expect_code = ERR_RD_SLV;
      job.outputs_free = 1;
      tbmem_region_unchecked(job.d.s_addr, job.d.s_addr + 32);
      abort_last = -1;
      hold = HOLD_ABORT_DONE;
      $display("[cov] %0d: abort answer held low", env.top.cycles);
      env.submit(job);
      start_cycle = env.top.cycles;
      while (env.top.alarm_fatal !== 1'b1 && env.top.cycles - start_cycle < 30_000) env.wait_cycles(1);
      if (env.top.alarm_fatal !== 1'b1) env.fail("no fatal alarm within 30,000 cycles of the held abort answer");
      else if (abort_last < 0) env.fail("fatal alarm without an abort");
      else begin
        longint delay = env.top.cycles - abort_last;
        $display("[cov] %0d: fatal alarm %0d cycles after the abort", env.top.cycles, delay);
        if (delay < 4096 || delay > 4100) env.fail($sformatf("fatal alarm %0d cycles after the abort, expected 4,097", delay));
      end
      if (env.mem.injects_left() != 0) env.fail("the read error was never injected");
      env.mem.inject_clear();
      expect_alarm("abort never answered", 1, 8'h03, 56'h1 << EventDmaDrain, EventDmaDrain);
      hold = HOLD_NONE;
      env.wait_cycles(2);
      sb_accept_outputs(job.handle, 0);
      sb_release(job.handle);
      reset_and_run("after the abort drain alarm");
    endtask

    // Run the named case, or leave found clear for a name of another group
    static task run(mld_top_tests env, string name, output bit found);
      mld_top_cov_cases test = new(env);
      found = 1;
      case (name)
        "cov_formats": test.formats();
        "cov_verdicts": test.verdicts();
        "cov_alarms": test.alarms();
        default: found = 0;
      endcase
    endtask
  endclass
endpackage

// Hold the abort answer or the store announcements at 0, primary and duplicate alike
module mld_top_cov_force (
    input logic clk
);
  import mld_top_cov_pkg::*;

  bit abort_held = 0;
  bit announce_held = 0;

  always @(negedge clk) begin
    if (hold == HOLD_ABORT_DONE && !abort_held) begin
      force mld_top_tb.dut.dma_abort_done = 1'b0;
      force mld_top_tb.dut.dma_abort_done_dup = 1'b0;
      abort_held = 1;
    end else if (hold != HOLD_ABORT_DONE && abort_held) begin
      release mld_top_tb.dut.dma_abort_done;
      release mld_top_tb.dut.dma_abort_done_dup;
      abort_held = 0;
    end
    if (hold == HOLD_STORE_ANNOUNCE && !announce_held) begin
      force mld_top_tb.dut.cmd_st_exp_valid = 1'b0;
      force mld_top_tb.dut.cmd_st_exp_valid_dup = 1'b0;
      announce_held = 1;
    end else if (hold != HOLD_STORE_ANNOUNCE && announce_held) begin
      release mld_top_tb.dut.cmd_st_exp_valid;
      release mld_top_tb.dut.cmd_st_exp_valid_dup;
      announce_held = 0;
    end

    // Keep the cycle in which the abort was taken
    if (mld_top_tb.rst_n === 1'b1 && mld_top_tb.dut.cmd_abort_valid === 1'b1) abort_last = mld_top_tb.top.cycles;
  end
endmodule

bind mld_top_tb mld_top_cov_force u_cov_force (.clk(clk));
