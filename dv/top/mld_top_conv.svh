// Window operation tests

localparam int OP_GEMM = 8'h01;
localparam int OP_CONV = 8'h02;
localparam int OP_DW = 8'h03;
localparam int OP_MAXPOOL = 8'h04;
localparam int OP_AVGPOOL = 8'h05;

localparam int ERR_KERNEL = 8'h0B;
localparam int ERR_STRIDE = 8'h0C;
localparam int ERR_DILATION = 8'h0D;
localparam int ERR_PADDING = 8'h0E;
localparam int ERR_FOOTPRINT = 8'h0F;

import "DPI-C" function int winsb_snapshot(
  input longint lo,
  input longint hi
);
import "DPI-C" function int winsb_stray(input int handle);
import "DPI-C" function void mld_model_set_lane_fault(
  input int lane,
  input int bit_index,
  input int value
);

// Window stream fault, driven by the force block of mld_top_tb
localparam int WIN_FAULT_BIT = 20;
bit win_force_built = 0;
int win_fault_mode = 0;
int win_fault_lane = 0;
int win_fault_hits = 0;

class mld_win_job;
  mld_job job;
  int op;
  int h;
  int w;
  int c;
  int co;
  int kh;
  int kw;
  int sh = 1;
  int sw = 1;
  int dh = 1;
  int dw = 1;
  int pt = 0;
  int pb = 0;
  int pl = 0;
  int pr = 0;
  bit residual = 0;
  longint r_addr = 0;
  int snapshot = -1;
  int bad_word = -1;
  logic [31:0] bad_value;

  function int out_h();
    int span = h + pt + pb - dh * (kh - 1) - 1;
    return (span < 0 || sh == 0) ? 0 : span / sh + 1;
  endfunction

  function int out_w();
    int span = w + pl + pr - dw * (kw - 1) - 1;
    return (span < 0 || sw == 0) ? 0 : span / sw + 1;
  endfunction

  function int channels_out();
    return op == OP_CONV ? co : c;
  endfunction

  function int k_len();
    return kh * kw * int'(blocks(c)) * 32;
  endfunction

  function longint out_size();
    return blocks(channels_out()) * out_h() * out_w() * 32 * out_bytes(job.d.ofmt);
  endfunction
endclass

class mld_top_conv;
  mld_top_tests env;

  function new(mld_top_tests env);
    this.env = env;
  endfunction

  static task run(mld_top_tests env, string name);
    mld_top_conv tests = new(env);
    tests.run_named(name);
  endtask

  // Descriptor building

  function mld_win_job make_window(int op, int fmt, int ofmt, int h, int w, int c, int co, int kh, int kw,
                                   int sh = 1, int sw = 1, int dh = 1, int dw = 1, int pt = 0, int pb = 0,
                                   int pl = 0, int pr = 0, real range = 1.0);
    mld_win_job wj = new();
    mld_job job = new();
    desc_t d = desc_default();
    int pixels;
    wj.op = op;
    wj.h = h;
    wj.w = w;
    wj.c = c;
    wj.co = co;
    wj.kh = kh;
    wj.kw = kw;
    wj.sh = sh;
    wj.sw = sw;
    wj.dh = dh;
    wj.dw = dw;
    wj.pt = pt;
    wj.pb = pb;
    wj.pl = pl;
    wj.pr = pr;
    wj.job = job;
    d.opcode = op;
    d.fmt_a = fmt;
    d.fmt_b = fmt;
    d.ofmt = ofmt;
    d.m = 0;
    d.n = 0;
    d.k = 0;
    job.d = d;
    pixels = wj.out_h() * wj.out_w();

    // Input feature map, NaN (FP) or random (INT8) in the padding channels
    d.a_addr = env.alloc(blocks(c) * h * w * 32 * elem_bytes(fmt));
    tbgen_matrix(d.a_addr, fmt, h * w, c, GEN_RANDOM, range);

    // Weights, with the rows of padding input channels poisoned the same way
    if (op == OP_CONV) begin
      int k_total = wj.k_len();
      d.b_addr = env.alloc(blocks(co) * k_total * 32 * elem_bytes(fmt));
      tbgen_matrix(d.b_addr, fmt, k_total, co, GEN_RANDOM, range);
      for (int k = 0; k < k_total; k++)
        if ((k / 32) % blocks(c) * 32 + k % 32 >= c)
          for (int col = 0; col < blocks(co) * 32; col++)
            tbgen_element(d.b_addr, fmt, k_total, k, col, pad_code(fmt));
    end else if (op == OP_DW) begin
      d.b_addr = env.alloc(blocks(c) * kh * kw * 32 * elem_bytes(fmt));
      tbgen_matrix(d.b_addr, fmt, kh * kw, c, GEN_RANDOM, range);
    end else begin
      d.b_addr = 0;
    end

    // Output, parameters and status
    d.c_addr = env.alloc(wj.out_size() > 0 ? wj.out_size() : 32);
    if (wj.out_size() > 0) tbmem_fill_random(d.c_addr, wj.out_size(), $urandom);
    if (op == OP_CONV || op == OP_DW) begin
      d.p_addr = env.alloc(blocks(wj.channels_out()) * 384);
      tbgen_params(d.p_addr, wj.channels_out(), fmt != FMT_INT8, ofmt == OFMT_INT32 || ofmt == OFMT_FP32);
    end
    d.s_addr = env.alloc_status();
    tbmem_fill(d.s_addr, 32, 8'hEE);
    d.win_base = 0;
    d.win_limit = MEM_BYTES;
    d.cookie = $urandom;

    // The dump address, unused without the dump flag, tells the scoreboard where C lies
    d.d_addr = d.c_addr;
    job.d = d;
    job.expect_code = ERR_NONE;
    if (pixels == 0) job.expect_code = -1;
    return wj;
  endfunction

  function int pad_code(int fmt);
    return fmt == FMT_INT8 ? 8'h5A : tbgen_nan_code(fmt);
  endfunction

  // Add a residual tensor in the output layout and format
  function void add_residual(mld_win_job wj);
    longint pixels = wj.job.d.opcode == OP_GEMM ? wj.job.d.m : wj.out_h() * wj.out_w();
    int channels = wj.job.d.opcode == OP_GEMM ? wj.job.d.n : wj.channels_out();
    longint size = blocks(channels) * pixels * 32 * out_bytes(wj.job.d.ofmt);
    wj.residual = 1;
    wj.r_addr = env.alloc(size);
    if (wj.job.d.ofmt == OFMT_FP32) begin
      for (longint i = 0; i < size / 4; i++) begin
        logic [31:0] bits = {1'($urandom), 8'(120 + $urandom % 10), 23'($urandom)};
        tbmem_wr32(wj.r_addr + 4 * i, bits);
      end
    end else begin
      tbmem_fill_random(wj.r_addr, size, $urandom);
    end
  endfunction

  // A GEMM with raw output in the window job wrapper, for the residual tests
  function mld_win_job make_gemm_job(int fmt, int ofmt, int m, int n, int k);
    mld_win_job wj = new();
    wj.op = OP_GEMM;
    wj.job = env.make_gemm(fmt, fmt, ofmt, m, n, k);
    wj.job.expect_code = ERR_NONE;
    return wj;
  endfunction

  function desc_words_t pack(mld_win_job wj);
    desc_words_t words = desc_pack(wj.job.d);
    words[0][22] = wj.residual;
    {words[27][7:0], words[26]} = wj.r_addr[39:0];
    if (wj.op != OP_GEMM) begin
      words[1] = '0;
      words[2] = '0;
      words[22] = {16'(wj.w), 16'(wj.h)};
      words[23] = {16'(wj.op == OP_CONV ? wj.co : 0), 16'(wj.c)};
      words[24] = {8'h0, 4'(wj.dw), 4'(wj.dh), 4'(wj.sw), 4'(wj.sh), 4'(wj.kw), 4'(wj.kh)};
      words[25] = {8'(wj.pr), 8'(wj.pl), 8'(wj.pb), 8'(wj.pt)};
    end
    if (wj.bad_word >= 0) words[wj.bad_word] = wj.bad_value;
    words[31] = crc32_words(words, 124);
    return words;
  endfunction

  // Submission and checks

  task submit(mld_win_job wj, bit ring_bell = 1);
    mld_job job = wj.job;
    desc_words_t words = pack(wj);
    longint slot = RING_BASE + 128 * env.ring_head;
    foreach (words[i]) tbmem_wr32(slot + 4 * i, words[i]);
    job.desc_addr = slot;
    job.index = env.ring_head;

    // The model plans the window tiles itself
    job.handle = sb_submit(slot, env.ring_head, env.rows, env.dcols, env.spm_kib, 0, env.fmap_lo, env.fmap_hi);
    if (job.handle < 0) $fatal(1, "scoreboard refused the job");
    job.model_code = sb_code(job.handle);
    foreach (job.st[i]) job.st[i] = sb_st_word(job.handle, i);
    if (job.expect_code < 0) job.expect_code = job.model_code;
    else if (job.model_code != job.expect_code)
      env.fail($sformatf("model gives code %s for a job that must give %s", err_name(job.model_code),
                         err_name(job.expect_code)));
    if (job.expect_code == ERR_NONE) begin
      env.fmap_lo = job.st[13];
      env.fmap_hi = job.st[14];
    end
    if (wj.op == OP_GEMM)
      $display("[tb] %0d: job %0d: GEMM %0dx%0dx%0d fmt %0d out %0d residual %0d, expect %s", env.top.cycles,
               job.index, job.d.m, job.d.n, job.d.k, job.d.fmt_a, job.d.ofmt, wj.residual,
               err_name(job.expect_code));
    else
      $display("[tb] %0d: job %0d: op %0d fmt %0d out %0d, %0dx%0dx%0d to %0d, kernel %0dx%0d stride %0d,%0d %s",
               env.top.cycles, job.index, wj.op, job.d.fmt_a, job.d.ofmt, wj.h, wj.w, wj.c, wj.channels_out(),
               wj.kh, wj.kw, wj.sh, wj.sw, $sformatf(
               "dilation %0d,%0d pads %0d,%0d,%0d,%0d residual %0d, %0d model tiles, expect %s", wj.dh, wj.dw,
               wj.pt, wj.pb, wj.pl, wj.pr, wj.residual, job.st[4], err_name(job.expect_code)));
    if (wj.op != OP_GEMM && wj.out_size() > 0)
      wj.snapshot = winsb_snapshot(job.d.c_addr, job.d.c_addr + wj.out_size());
    env.ring_head = (env.ring_head + 1) % env.ring_entries;
    if (ring_bell) env.doorbell();
    job.doorbell_cycle = env.top.cycles;
  endtask

  // Report the tile count next to the model's, which follows the planner's row search
  task accept_tiles(mld_win_job wj);
    mld_job job = wj.job;
    int seen = tbmem_rd32(job.d.s_addr + 16);
    if (wj.op == OP_GEMM || job.expect_code != ERR_NONE || !sb_status_written(job.handle)) return;
    if (seen != job.st[4])
      $display("[tb] %0d: job %0d: the planner made %0d tiles, the model %0d", env.top.cycles, job.index, seen,
               job.st[4]);
  endtask

  task finish_job(mld_win_job wj);
    accept_tiles(wj);
    env.check_job(wj.job);
  endtask

  task run_window(mld_win_job wj, longint limit = 4_000_000);
    submit(wj);
    env.wait_idle(limit);
    finish_job(wj);
  endtask

  // Run a list of jobs one after the other
  task run_all(mld_win_job jobs[$]);
    foreach (jobs[i]) run_window(jobs[i]);
  endtask

  // Convolution at the reduced size: what fits K up to 256 bytes
  task test_conv_small();
    mld_win_job jobs[$];
    env.top.budget = 20_000_000;
    env.start_test();
    env.mem.set_random(80, 10, 1);
    env.mem.rd_jitter = 40;
    jobs.push_back(make_window(OP_CONV, FMT_INT8, OFMT_INT8, 30, 30, 38, 30, 1, 1));
    jobs.push_back(make_window(OP_CONV, FMT_BF16, OFMT_BF16, 34, 34, 30, 38, 1, 1));
    jobs.push_back(make_window(OP_CONV, FMT_E4M3, OFMT_E4M3, 30, 30, 30, 34, 3, 1, 1, 1, 2, 1, 2, 2, 0, 0));
    jobs.push_back(make_window(OP_CONV, FMT_E5M2, OFMT_FP32, 34, 34, 30, 34, 2, 2, 2, 2));
    jobs.push_back(make_window(OP_CONV, FMT_INT8, OFMT_INT32, 38, 38, 34, 38, 1, 3, 1, 2, 1, 2, 0, 0, 3, 1));
    jobs.push_back(make_window(OP_CONV, FMT_E4M3, OFMT_FP32, 38, 38, 34, 30, 1, 1));
    jobs.push_back(make_window(OP_CONV, FMT_E5M2, OFMT_E5M2, 30, 34, 38, 34, 1, 1));
    run_all(jobs);
  endtask

  // Infinite weights on taps that only ever meet padding
  task test_conv_inf_pad();
    mld_win_job wj;
    env.top.budget = 10_000_000;
    env.start_test();
    env.mem.set_random(85, 5, 1);
    wj = make_window(OP_CONV, FMT_BF16, OFMT_FP32, 4, 16, 30, 30, 3, 1, 1, 1, 4, 1, 4, 4, 0, 0);

    // Place +inf on tap 0 and -inf on tap 2 of every valid channel and output
    for (int ch = 0; ch < wj.c; ch++)
      for (int col = 0; col < wj.co; col++) begin
        tbgen_element(wj.job.d.b_addr, FMT_BF16, wj.k_len(), ch, col, 16'h7F80);
        tbgen_element(wj.job.d.b_addr, FMT_BF16, wj.k_len(), 64 + ch, col, 16'hFF80);
      end
    submit(wj);
    env.wait_idle(4_000_000);
    $display("[tb] %0d: the model gives %0d data exceptions in %0d tiles", env.top.cycles, wj.job.st[6],
             wj.job.st[4]);

    // Every output must be finite, because no infinite weight meets a valid input
    for (int ch = 0; ch < wj.co; ch++)
      for (int m = 0; m < wj.out_h() * wj.out_w(); m++) begin
        int bits = tbmem_rd32(wj.job.d.c_addr + ((longint'(ch / 32) * wj.out_h() * wj.out_w() + m) * 32 + ch % 32) * 4);
        if (bits[30:23] == 8'hFF) begin
          env.fail($sformatf("output channel %0d pixel %0d is 0x%08h", ch, m, bits));
          break;
        end
      end
    finish_job(wj);
  endtask

  // Convolution at full size, 3x3 and larger, sizes 30, 34 and 38
  task test_conv_full(int set);
    mld_win_job jobs[$];
    env.top.budget = 60_000_000;
    env.start_test();
    env.mem.set_random(80, 10, 1);
    env.mem.rd_jitter = 40;
    case (set)
      0: begin
        jobs.push_back(make_window(OP_CONV, FMT_INT8, OFMT_INT8, 30, 30, 30, 34, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1));
        jobs.push_back(make_window(OP_CONV, FMT_INT8, OFMT_INT32, 34, 34, 38, 30, 5, 5, 1, 1, 1, 1, 1, 3, 2, 0));
        jobs.push_back(make_window(OP_CONV, FMT_INT8, OFMT_INT32, 38, 38, 34, 38, 3, 3, 2, 2, 1, 1, 1, 1, 1, 1));
        jobs.push_back(make_window(OP_CONV, FMT_INT8, OFMT_INT8, 34, 34, 30, 34, 3, 3, 1, 1, 2, 2, 2, 2, 2, 2));
      end
      1: begin
        jobs.push_back(make_window(OP_CONV, FMT_BF16, OFMT_BF16, 34, 34, 34, 38, 3, 3, 2, 2, 1, 1, 1, 1, 1, 1));
        jobs.push_back(make_window(OP_CONV, FMT_BF16, OFMT_BF16, 30, 30, 38, 30, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1));
        jobs.push_back(make_window(OP_CONV, FMT_BF16, OFMT_FP32, 38, 38, 30, 30, 3, 3, 1, 1, 2, 2, 2, 2, 2, 2));
        jobs.push_back(make_window(OP_CONV, FMT_BF16, OFMT_FP32, 30, 30, 30, 34, 5, 5, 1, 1, 1, 1, 0, 2, 3, 1));
      end
      default: begin
        jobs.push_back(make_window(OP_CONV, FMT_E4M3, OFMT_E4M3, 38, 38, 38, 38, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1));
        jobs.push_back(make_window(OP_CONV, FMT_E5M2, OFMT_FP32, 30, 30, 30, 34, 3, 3, 2, 2, 1, 1, 1, 1, 1, 1));
        jobs.push_back(make_window(OP_CONV, FMT_E4M3, OFMT_FP32, 34, 34, 34, 30, 3, 3, 1, 1, 2, 2, 2, 2, 2, 2));
        jobs.push_back(make_window(OP_CONV, FMT_E5M2, OFMT_E5M2, 30, 34, 30, 38, 5, 5, 1, 1, 1, 1, 1, 3, 2, 0));
      end
    endcase
    run_all(jobs);
  endtask

  // Depthwise 3x3 in all four formats
  task test_dw();
    mld_win_job jobs[$];
    env.top.budget = 20_000_000;
    env.start_test();
    env.mem.set_random(80, 10, 1);
    env.mem.rd_jitter = 40;
    jobs.push_back(make_window(OP_DW, FMT_INT8, OFMT_INT8, 30, 30, 34, 0, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1));
    jobs.push_back(make_window(OP_DW, FMT_BF16, OFMT_BF16, 34, 34, 30, 0, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1));
    jobs.push_back(make_window(OP_DW, FMT_E4M3, OFMT_FP32, 30, 30, 38, 0, 3, 3, 2, 2, 1, 1, 1, 1, 1, 1));
    jobs.push_back(make_window(OP_DW, FMT_E5M2, OFMT_E5M2, 38, 38, 38, 0, 3, 3, 1, 1, 1, 1, 0, 0, 0, 0));
    run_all(jobs);
  endtask

  // Max and average pooling, 2x2 stride 2 and 3x3 stride 1
  task test_pool();
    mld_win_job jobs[$];
    int formats[4] = '{FMT_INT8, FMT_BF16, FMT_E4M3, FMT_E5M2};
    int sizes[3] = '{30, 34, 38};
    env.top.budget = 20_000_000;
    env.start_test();
    env.mem.set_random(80, 10, 1);
    env.mem.rd_jitter = 40;
    foreach (formats[i]) begin
      int fmt = formats[i];
      int size = sizes[i % 3];
      jobs.push_back(make_window(i % 2 ? OP_MAXPOOL : OP_AVGPOOL, fmt, fmt, size, size, sizes[(i + 1) % 3], 0, 2,
                                 2, 2, 2));
      jobs.push_back(make_window(i % 2 ? OP_AVGPOOL : OP_MAXPOOL, fmt, fmt, size, size, sizes[(i + 2) % 3], 0, 3,
                                 3, 1, 1, 1, 1, 1, 1, 1, 1));
    end
    run_all(jobs);
  endtask

  // Each window rule once, each followed by a job that runs
  task test_desc_window();
    mld_win_job bad;
    mld_win_job good;
    int codes[8] = '{ERR_ZERO, ERR_KERNEL, ERR_STRIDE, ERR_DILATION, ERR_PADDING, ERR_LIMIT, ERR_FOOTPRINT,
                     ERR_WINDOW};
    env.top.budget = 10_000_000;
    env.start_test();
    env.mem.set_random(90, 5, 1);
    foreach (codes[i]) begin
      case (codes[i])
        ERR_ZERO: begin
          bad = make_window(OP_MAXPOOL, FMT_E4M3, FMT_E4M3, 8, 8, 8, 0, 2, 2, 2, 2);
          bad.h = 0;
        end
        ERR_KERNEL: begin
          bad = make_window(OP_AVGPOOL, FMT_INT8, FMT_INT8, 8, 8, 8, 0, 2, 2, 2, 2);
          bad.kh = 4;
        end
        ERR_STRIDE: begin
          bad = make_window(OP_DW, FMT_BF16, OFMT_BF16, 8, 8, 8, 0, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1);
          bad.sw = 0;
        end
        ERR_DILATION: begin
          bad = make_window(OP_CONV, FMT_INT8, OFMT_INT32, 8, 8, 8, 8, 1, 1);
          bad.dh = 8;
        end
        ERR_PADDING: begin
          bad = make_window(OP_MAXPOOL, FMT_BF16, FMT_BF16, 8, 8, 8, 0, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1);
          bad.pr = 8;
        end
        ERR_LIMIT: begin
          bad = make_window(OP_MAXPOOL, FMT_INT8, FMT_INT8, 2, 300, 1, 0, 1, 1);
        end
        ERR_FOOTPRINT: begin
          bad = make_window(OP_MAXPOOL, FMT_INT8, FMT_INT8, 3, 1780, 64, 0, 3, 3, 1, 7);
        end
        default: begin
          bad = make_window(OP_DW, FMT_BF16, OFMT_FP32, 8, 8, 8, 0, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1);
          bad.residual = 1;
          bad.r_addr = MEM_BYTES - 64;
        end
      endcase
      bad.job.expect_code = codes[i];
      $display("[tb] %0d: descriptor that must give code 0x%02h", env.top.cycles, codes[i]);
      run_window(bad);

      // Check that the window codes report the descriptor address like the other validator codes
      env.reg_expect("ERR_ADDR_LO", REG_ERR_ADDR_LO, bad.job.desc_addr[31:0]);
      good = make_window(OP_MAXPOOL, FMT_E4M3, FMT_E4M3, 8, 10, 12, 0, 2, 2, 2, 2);
      run_window(good);
    end
  endtask

  // Queued residual jobs with raw FP32 output, loads of later jobs overlapping residual reads
  task test_residual(bit with_fault);
    mld_win_job jobs[$];
    // The four jobs finish in well under a million cycles, so a faulty run that stalls ends sooner
    env.top.budget = with_fault ? 4_000_000 : 20_000_000;
    env.start_test(16);
    env.mem.set_random(85, 10, 1);
    env.mem.rd_jitter = 60;
    if (with_fault) begin
      if (!win_force_built) begin
        env.fail("the window stream force is not built into this testbench");
        return;
      end
      env.allow_alarms = 1;
    end
    jobs.push_back(make_gemm_job(FMT_BF16, OFMT_FP32, 60, 2 * env.dcols + 3, 64));
    jobs.push_back(make_window(OP_DW, FMT_BF16, OFMT_FP32, 30, 16, 2 * env.dcols, 0, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1));
    jobs.push_back(make_gemm_job(FMT_E4M3, OFMT_FP32, 48, env.dcols + 1, 96));
    jobs.push_back(make_window(OP_DW, FMT_E5M2, OFMT_FP32, 20, 16, env.dcols, 0, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1));
    foreach (jobs[i]) add_residual(jobs[i]);

    // Flip one lane on the last transfer of every window tile, which the first depthwise job meets first
    if (with_fault) begin
      foreach (jobs[i]) jobs[i].job.expect_code = -1;
      win_fault_lane = 3;
      win_fault_hits = 0;
      win_fault_mode = 2;
    end
    foreach (jobs[i]) submit(jobs[i], 0);

    // Which status records the fault run writes depends on where the fatal error lands, so check them below
    if (with_fault) foreach (jobs[i]) tbmem_region_unchecked(jobs[i].job.d.s_addr, jobs[i].job.d.s_addr + 32);
    env.doorbell();
    if (with_fault) wait_fatal_end(2_000_000);
    else env.wait_idle(8_000_000);
    win_fault_mode = 0;

    // Jobs around the fault either complete exactly or end without a wrong byte
    foreach (jobs[i]) begin
      if (!with_fault) finish_job(jobs[i]);
      else if (i >= env.ring_tail) check_not_fetched(jobs[i]);
      else if (i == 1) check_faulty(jobs[i]);
      else if (tbmem_rd32(jobs[i].job.d.s_addr) & 8'hFF) check_after_fatal(jobs[i]);
      else finish_job(jobs[i]);
    end
  endtask

  // Wait until every job retired, or until the engine went fatal and holds no job
  //
  // After a fatal error no descriptor is fetched, so the ring tail stops short of the head.
  task wait_fatal_end(longint limit);
    logic [31:0] tail;
    logic [31:0] status;
    longint start = env.top.cycles;
    do begin
      env.reg_read(REG_RING_TAIL, tail);
      env.reg_read(REG_STATUS, status);
      if (tail[15:0] == env.ring_head) break;
      if (status[1] && status[3:2] == 2'd0 && !status[0]) break;
      if (env.top.cycles - start > limit) begin
        env.fail($sformatf("ring tail stuck at %0d with status 0x%08h, waiting for %0d or a fatal stop", tail,
                           status, env.ring_head));
        env.finish_test();
      end
      env.wait_cycles(16);
    end while (1);
    env.ring_tail = tail[15:0];
    $display("[tb] %0d: ring tail %0d of %0d jobs, status 0x%08h", env.top.cycles, tail[15:0], env.ring_head,
             status);
  endtask

  // A job not fetched before the fatal stop writes no byte, status record included
  task check_not_fetched(mld_win_job wj);
    mld_job job = wj.job;
    longint written = tbmem_written_bytes(job.d.s_addr, job.d.s_addr + 32);
    $display("[tb] %0d: job %0d not fetched after the fatal stop, %0d status bytes written", env.top.cycles,
             job.index, written);
    if (written != 0) env.fail($sformatf("job %0d wrote a status record without being fetched", job.index));
    if (partial_check(wj) != 0) env.fail($sformatf("job %0d wrote bytes without being fetched", job.index));
    sb_accept_outputs(job.handle, 0);
    sb_release(job.handle);
    job.handle = -1;
  endtask

  // Count output bytes of a failed job that are neither old nor expected
  function int partial_check(mld_win_job wj);
    if (wj.op == OP_GEMM) return sb_partial_check(wj.job.handle);
    if (wj.snapshot < 0) begin
      env.fail($sformatf("job %0d has no output snapshot", wj.job.index));
      return 1;
    end
    return winsb_stray(wj.snapshot);
  endfunction

  // A job hit by the forced lane fault must fail and store no byte of a faulty tile
  task check_faulty(mld_win_job wj);
    mld_job job = wj.job;
    int word0 = tbmem_rd32(job.d.s_addr);
    logic [31:0] err_addr;
    $display("[tb] %0d: job %0d: %0d forced transfers, status 0x%08h, tiles %0d, error address 0x%08h",
             env.top.cycles, job.index, win_fault_hits, word0, tbmem_rd32(job.d.s_addr + 16),
             tbmem_rd32(job.d.s_addr + 8));
    if (win_fault_hits == 0) env.fail("the forced lane fault never hit a transfer");
    if (word0[7:0] == ERR_NONE) env.fail($sformatf("job %0d with a forced lane fault completed", job.index));
    env.reg_read(REG_ERR_ADDR_LO, err_addr);
    $display("[tb] %0d: ERR_ADDR_LO 0x%08h after the lane fault", env.top.cycles, err_addr);
    if (partial_check(wj) != 0) env.fail($sformatf("job %0d stored bytes of a faulty tile", job.index));
    sb_accept_outputs(job.handle, 0);
    sb_release(job.handle);
    job.handle = -1;
  endtask

  // Jobs queued behind a fatal error end without results
  task check_after_fatal(mld_win_job wj);
    mld_job job = wj.job;
    int word0 = tbmem_rd32(job.d.s_addr);
    if (partial_check(wj) != 0) env.fail($sformatf("job %0d wrote bytes that are not results", job.index));
    $display("[tb] %0d: job %0d behind the fault: status 0x%08h", env.top.cycles, job.index, word0);
    sb_accept_outputs(job.handle, 0);
    sb_release(job.handle);
    job.handle = -1;
  endtask

  // Forced lane fault in a depthwise or pooling job
  task test_lane_fault(int op);
    mld_win_job wj;
    env.top.budget = 10_000_000;
    env.start_test();
    env.mem.set_random(90, 5, 1);
    if (!win_force_built) begin
      env.fail("the window stream force is not built into this testbench");
      return;
    end
    env.allow_alarms = 1;
    if (op == OP_DW) wj = make_window(OP_DW, FMT_BF16, OFMT_BF16, 16, 16, 8, 0, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1);
    else wj = make_window(OP_MAXPOOL, FMT_E4M3, FMT_E4M3, 16, 16, 8, 0, 3, 3, 1, 1, 1, 1, 1, 1, 1, 1);
    wj.job.expect_code = -1;

    // Hold bit 20 of lane 5 of the window stream at one for the whole job
    win_fault_lane = 5;
    win_fault_hits = 0;
    if (op == OP_DW) begin
      run_dw_lane_fault(wj);
      return;
    end
    win_fault_mode = 1;
    submit(wj, 0);

    // The lane fails on the run and on its retry, so the job must end FATAL
    sb_expect_status(wj.job.handle, 0, ERR_FATAL | 32'h100 | (wj.job.index << 16));
    tbmem_region_unchecked(wj.job.d.s_addr + 4, wj.job.d.s_addr + 32);
    env.doorbell();
    env.wait_idle(4_000_000);
    win_fault_mode = 0;
    if ((tbmem_rd32(wj.job.d.s_addr) & 8'hFF) != ERR_FATAL)
      env.fail($sformatf("job %0d ended with status 0x%08h, expected FATAL", wj.job.index,
                         tbmem_rd32(wj.job.d.s_addr)));
    check_lane(wj.job);
    check_faulty(wj);
  endtask

  // Failing lane in FAIL_LANE and in bits 31:24 of status word 3
  task check_lane(mld_job job);
    int word3 = tbmem_rd32(job.d.s_addr + 12);
    logic [31:0] expected = 32'h8000_0000 | win_fault_lane;
    $display("[tb] %0d: job %0d: status word 3 0x%08h", env.top.cycles, job.index, word3);
    env.reg_expect("FAIL_LANE", 12'h098, expected);
    env.expect_eq("status word 3 failing lane", word3 >>> 24 & 8'hFF, 8'h80 | win_fault_lane);
  endtask

  // Depthwise job with the same stuck bit in the model, so that its status is known before the doorbell
  task run_dw_lane_fault(mld_win_job wj);
    mld_job job = wj.job;
    longint c_lo = job.d.c_addr;
    longint c_hi = job.d.c_addr + wj.out_size();
    longint written;
    int word0;
    int design_words[4] = '{2, 5, 6, 7};

    // Predict the job with the stuck bit, then clear it for any later job
    //
    // The retry count is left to the design, because every tile in flight may take its own plain retry
    // before one of them fails again, while the model runs the tiles one at a time.
    mld_model_set_lane_fault(win_fault_lane, WIN_FAULT_BIT, 1);
    submit(wj, 0);
    mld_model_set_lane_fault(-1, 0, 0);
    if (job.model_code != ERR_FATAL)
      env.fail($sformatf("model gives code %s for the depthwise lane fault, expected FATAL",
                       err_name(job.model_code)));

    // Watch every output byte, and leave the words that only the design knows out of the write check
    tbmem_region_add(c_lo, c_hi);
    foreach (design_words[i]) begin
      job.unchecked_words |= 1 << design_words[i];
      tbmem_region_unchecked(job.d.s_addr + 4 * design_words[i], job.d.s_addr + 4 * design_words[i] + 4);
    end
    $display("[tb] %0d: job %0d: model status 0x%08h, %0d tiles released, %0d retries", env.top.cycles,
             job.index, job.st[0], job.st[4], job.st[5]);

    // Run the job with the lane forced
    win_fault_mode = 1;
    env.doorbell();
    env.wait_idle(4_000_000);
    win_fault_mode = 0;

    // Check the status, the released tile count and that nothing was stored
    word0 = tbmem_rd32(job.d.s_addr);
    written = tbmem_written_bytes(c_lo, c_hi);
    $display("[tb] %0d: job %0d: %0d forced transfers, status 0x%08h, %0d tiles released, %0d retries",
             env.top.cycles, job.index, win_fault_hits, word0, tbmem_rd32(job.d.s_addr + 16),
             tbmem_rd32(job.d.s_addr + 20));
    $display("[tb] %0d: job %0d: %0d of %0d output bytes written", env.top.cycles, job.index, written,
             c_hi - c_lo);
    if (win_fault_hits == 0) env.fail("the forced lane fault never hit a transfer");
    if (written != 0) env.fail($sformatf("job %0d stored %0d output bytes after a lane fault", job.index, written));
    env.expect_eq("tiles released", tbmem_rd32(job.d.s_addr + 16), job.st[4]);
    if (tbmem_rd32(job.d.s_addr + 20) < 1) env.fail("the job went fatal without a plain retry");
    if (partial_check(wj) != 0) env.fail($sformatf("job %0d stored bytes of a faulty tile", job.index));

    // Compare the rest of the record with the model's, word 3 with its failing lane included
    check_lane(job);
    env.expect_eq("status word 3", tbmem_rd32(job.d.s_addr + 12), job.st[3]);
    sb_expect_status(job.handle, 3, job.st[3]);
    foreach (design_words[i])
      sb_expect_status(job.handle, design_words[i], tbmem_rd32(job.d.s_addr + 4 * design_words[i]));
    env.check_job(job);
  endtask

  task run_named(string name);
    case (name)
      "conv_small": test_conv_small();
      "conv_inf_pad": test_conv_inf_pad();
      "conv_full_int8": test_conv_full(0);
      "conv_full_bf16": test_conv_full(1);
      "conv_full_fp8": test_conv_full(2);
      "dw": test_dw();
      "pool": test_pool();
      "desc_window": test_desc_window();
      "residual": test_residual(0);
      "residual_fault": test_residual(1);
      "dw_lane_fault": test_lane_fault(OP_DW);
      "pool_lane_fault": test_lane_fault(OP_MAXPOOL);
      default: begin
        $display("TEST FAILED: unknown window test %s", name);
        $fatal(1, "unknown test");
      end
    endcase
  endtask
endclass
