// Top-level test environment
class mld_top_env;
  virtual mld_axil_if axil;
  virtual mld_top_if top;
  mld_axi_mem_ctl mem;
  int rows;
  int dcols;
  int spm_kib;
  int aw;

  string test_name;
  int seed = 1;
  int errors = 0;
  bit allow_alarms = 0;
  int ring_entries = 0;
  int ring_head = 0;
  int ring_tail = 0;
  longint heap_next = HEAP_BASE;
  longint status_next = STATUS_BASE;
  int fmap_lo = 0;
  int fmap_hi = 0;
  mld_top_cover coverage = new();
  bit sample_codes = 1;

  function new(virtual mld_axil_if axil, virtual mld_top_if top, int rows, int dcols,
               int spm_kib, int aw);
    this.axil = axil;
    this.top = top;
    this.mem = mem_ctl();
    this.rows = rows;
    this.dcols = dcols;
    this.spm_kib = spm_kib;
    this.aw = aw;
  endfunction

  function void fail(string message);
    errors++;
    $display("[tb] ERROR %0d: %s", top.cycles, message);
  endfunction

  task expect_eq(string what, longint seen, longint expected);
    if (seen !== expected) fail($sformatf("%s is 0x%0h, expected 0x%0h", what, seen, expected));
  endtask

  task wait_cycles(int count);
    repeat (count) @(posedge top.clk);
    #1;
  endtask

  // Reset the engine and the memory together
  task apply_reset(int hold);
    @(negedge top.clk);
    top.rst_n = 1'b0;
    axil.idle();
    repeat (hold) @(negedge top.clk);
    top.rst_n = 1'b1;
    ring_head = 0;
    ring_tail = 0;
    fmap_lo = 0;
    fmap_hi = 0;
    wait_cycles(3);
  endtask

  // Register access through the driver
  task reg_access(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                  output logic [31:0] rdata, output logic [1:0] resp);
    if (write) begin
      axil.write_raw(addr, wdata, strb, resp);
      rdata = wdata;
    end else begin
      axil.read_raw(addr, rdata, resp);
    end
  endtask

  task reg_read(logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    reg_access(0, addr, 0, 4'hF, data, resp);
    if (resp !== RESP_OKAY) fail($sformatf("register read 0x%03h answered %b", addr, resp));
  endtask

  task reg_write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] unused;
    logic [1:0] resp;
    reg_access(1, addr, data, 4'hF, unused, resp);
    if (resp !== RESP_OKAY) fail($sformatf("register write 0x%03h answered %b", addr, resp));
  endtask

  task reg_expect(string name, logic [11:0] addr, logic [31:0] expected);
    logic [31:0] data;
    reg_read(addr, data);
    expect_eq(name, data, expected);
  endtask

  // Ring setup
  task ring_setup(int entries);
    ring_entries = entries;
    ring_head = 0;
    ring_tail = 0;
    reg_write(REG_RING_BASE_LO, RING_BASE[31:0]);
    reg_write(REG_RING_BASE_HI, 32'(RING_BASE[39:32]));
    reg_write(REG_RING_SIZE, entries);
    reg_write(REG_CTRL, 1);
  endtask

  // Memory allocation
  function longint alloc(longint bytes, int align = 32);
    longint base = (heap_next + align - 1) / align * align;
    heap_next = base + bytes + 32 * ($urandom % 4);
    if (heap_next > MEM_BYTES) $fatal(1, "testbench heap exhausted");
    return base;
  endfunction

  function longint alloc_status();
    longint base = status_next;
    status_next += 32;
    if (status_next > HEAP_BASE) status_next = STATUS_BASE;
    return base;
  endfunction

  function int stripe_width();
    return ($countones({fmap_hi, fmap_lo}) == 2) ? dcols - 1 : dcols;
  endfunction

  // Tile height chosen by the planner from the scratchpad region plan
  function int tile_height(desc_t d);
    longint half = longint'(spm_kib) * 512;
    longint k_blocks = blocks(d.k);
    longint params = (d.ofmt == OFMT_INT32 || d.ofmt == OFMT_FP32) ? 0 : blocks(d.n) * 384;
    longint b_buffer = k_blocks * 32 * 32 * elem_bytes(d.fmt_b);
    int heights[6] = '{256, 128, 64, 32, 16, 8};
    foreach (heights[i]) begin
      longint a_buffer = heights[i] * k_blocks * 32 * elem_bytes(d.fmt_a);
      longint staging = 2 * heights[i] * 32 * out_bytes(d.ofmt) + (d.dump ? 4096 : 0);
      if (params + 3 * b_buffer + 2 * a_buffer + 4 * staging <= half) return heights[i];
      if (params + 2 * b_buffer + 2 * a_buffer + 2 * staging <= half) return heights[i];
    end
    return 8;
  endfunction

  // Dump extent as the validator sizes it, for narrowed stripes
  function longint dump_bytes(desc_t d);
    longint m_tiles = (d.m + tile_height(d) - 1) / tile_height(d);
    return m_tiles * ((d.n + dcols - 2) / (dcols - 1)) * 4096;
  endfunction

  // Build a GEMM job with fresh operands
  function mld_job make_gemm(int fmt_a, int fmt_b, int ofmt, int m, int n, int k,
                                     int mode_a = GEN_RANDOM, real range_a = 1.0,
                                     int mode_b = GEN_RANDOM, real range_b = 1.0);
    mld_job job = new();
    desc_t d = desc_default();
    d.fmt_a = fmt_a;
    d.fmt_b = fmt_b;
    d.ofmt = ofmt;
    d.m = m;
    d.n = n;
    d.k = k;
    d.a_addr = alloc(a_bytes(d));
    d.b_addr = alloc(b_bytes(d));
    d.c_addr = alloc(c_bytes(d));
    d.p_addr = alloc(p_bytes(d));
    d.s_addr = alloc_status();
    d.win_base = 0;
    d.win_limit = MEM_BYTES;
    d.cookie = $urandom;
    tbgen_matrix(d.a_addr, fmt_a, m, k, mode_a, range_a);
    tbgen_matrix(d.b_addr, fmt_b, k, n, mode_b, range_b);
    tbmem_fill_random(d.c_addr, c_bytes(d), $urandom);
    tbgen_params(d.p_addr, n, fmt_a != FMT_INT8, ofmt == OFMT_INT32 || ofmt == OFMT_FP32);
    tbmem_fill(d.s_addr, 32, 8'hEE);
    job.d = d;
    return job;
  endfunction

  function void enable_dump(mld_job job);
    job.d.dump = 1;
    job.d.d_addr = alloc(dump_bytes(job.d), 4096);
    tbmem_fill(job.d.d_addr, dump_bytes(job.d), 0);
  endfunction

  // Write a job into the next ring slot and predict its result
  task submit(mld_job job, bit ring_bell = 1);
    desc_words_t words = desc_pack(job.d);
    longint slot = RING_BASE + 128 * ring_head;
    foreach (words[i]) tbmem_wr32(slot + 4 * i, words[i]);
    job.desc_addr = slot;
    job.index = ring_head;
    job.handle = sb_submit(slot, ring_head, rows, dcols, spm_kib, tile_height(job.d), fmap_lo,
                           fmap_hi);
    if (job.handle < 0) $fatal(1, "scoreboard refused the job");
    job.model_code = sb_code(job.handle);
    foreach (job.st[i]) job.st[i] = sb_st_word(job.handle, i);
    if (job.expect_code < 0) job.expect_code = job.model_code;
    else if (job.expect_code < ERR_FETCH && job.model_code != job.expect_code)
      fail($sformatf("model gives code %s for a job that must give %s", err_name(job.model_code),
                     err_name(job.expect_code)));
    if (job.d.dump) tbmem_region_add(job.d.d_addr, job.d.d_addr + dump_bytes(job.d));

    // Give the status words that only the design knows to the write check before the doorbell
    if (job.expect_code > ERR_FETCH) begin
      sb_expect_status(job.handle, 0, job.expect_code | 32'h100 | (ring_head << 16));
      job.unchecked_words |= 8'hFC;
    end
    for (int w = 0; w < 8; w++)
      if (job.unchecked_words[w]) tbmem_region_unchecked(job.d.s_addr + 4 * w, job.d.s_addr + 4 * w + 4);
    if (job.expect_code == ERR_NONE) begin
      fmap_lo = job.st[13];
      fmap_hi = job.st[14];
    end
    $display("[tb] %0d: job %0d: %0dx%0dx%0d fmt %0d/%0d out %0d flags %b, expect %s", top.cycles,
             job.index, job.d.m, job.d.n, job.d.k, job.d.fmt_a, job.d.fmt_b, job.d.ofmt, {
             job.d.dump, job.d.check_off, job.d.barrier, job.d.irq}, err_name(job.expect_code));
    ring_head = (ring_head + 1) % ring_entries;
    if (ring_bell) doorbell();
    job.doorbell_cycle = top.cycles;
  endtask

  task doorbell();
    reg_write(REG_DOORBELL, ring_head);
  endtask

  // Poll the tail until the engine has written the status of every slot before the head
  task wait_tail(int target, longint limit = 1_000_000);
    logic [31:0] tail;
    longint start = top.cycles;
    longint dead_since = -1;
    do begin
      reg_read(REG_RING_TAIL, tail);
      if (tail[15:0] == target) break;
      // Stop here because every later check would wait on a hung engine
      if (top.cycles - start > limit) begin
        fail($sformatf("ring tail stuck at %0d, waiting for %0d", tail, target));
        finish_test();
      end

      // Stop soon after an unexpected fatal alarm, because the engine takes no job until reset
      if (top.alarm_fatal === 1'b1 && !allow_alarms && dead_since < 0) dead_since = top.cycles;
      if (dead_since >= 0 && top.cycles - dead_since > 20_000) begin
        fail($sformatf("fatal alarm since cycle %0d, ring tail stuck at %0d, waiting for %0d", dead_since, tail,
                       target));
        finish_test();
      end
      wait_cycles(16);
    end while (1);
    ring_tail = target;
  endtask

  task wait_idle(longint limit = 1_000_000);
    wait_tail(ring_head, limit);
  endtask

  // Check the status record, the registers and every output byte of a finished job
  task check_job(mld_job job, bit check_regs = 1);
    int word0 = tbmem_rd32(job.d.s_addr);
    int code = word0 & 8'hFF;
    logic [31:0] data;
    int bad;
    job.done_cycle = top.cycles;
    if (sample_codes) begin
      int seen = (job.handle >= 0 && !sb_status_written(job.handle)) ? -1 : code;
      coverage.sample_job(-1, job.d.fmt_a, job.d.fmt_b, job.d.ofmt, seen, -1, -1);
    end
    if (job.handle >= 0 && !sb_status_written(job.handle)) begin
      $display("[tb] %0d: job %0d has no status record to check (address not trusted)", top.cycles,
               job.index);
    end else if (code != job.expect_code || !word0[8] || word0[31:16] != job.index)
      fail($sformatf("job %0d status word 0x%08h: code %s, expected %s, done 1, index %0d",
                     job.index, word0, err_name(code), err_name(job.expect_code), job.index));
    else
      $display("[tb] %0d: job %0d ended with %s", top.cycles, job.index, err_name(code));

    // Outputs of a job stopped by a bus error are not predictable
    if (job.outputs_free) begin
      sb_accept_outputs(job.handle, 4);
      sb_expect_status(job.handle, 0, job.expect_code | 32'h100 | (job.index << 16));
      if (job.err_addr_known) begin
        sb_expect_status(job.handle, 2, job.expect_err_addr[31:0]);
        sb_expect_status(job.handle, 3, job.expect_err_addr[39:32]);
      end else begin
        sb_expect_status(job.handle, 2, tbmem_rd32(job.d.s_addr + 8));
        // Keep the model's counts of word 3 unless the word is left to the design
        if (job.unchecked_words[3]) sb_expect_status(job.handle, 3, tbmem_rd32(job.d.s_addr + 12));
        else sb_expect_status(job.handle, 3, (tbmem_rd32(job.d.s_addr + 12) & 8'hFF) | (job.st[3] & 32'hFFFFFF00));
      end
    end
    if (!job.outputs_free && job.unchecked_words[3]) sb_expect_status(job.handle, 3, tbmem_rd32(job.d.s_addr + 12));
    bad = sb_job_compare(job.handle);
    if (bad) fail($sformatf("job %0d: %0d output elements or bytes differ from the model", job.index, bad));

    if (check_regs && job.expect_code != ERR_NONE) begin
      reg_expect("ERR_CODE", REG_ERR_CODE, job.expect_code);
      reg_expect("ERR_INDEX", REG_ERR_INDEX, job.index);
      if (job.expect_code <= ERR_FETCH) begin
        reg_expect("ERR_ADDR_LO", REG_ERR_ADDR_LO, job.desc_addr[31:0]);
        reg_expect("ERR_ADDR_HI", REG_ERR_ADDR_HI, 32'(job.desc_addr[39:32]));
      end else if (job.err_addr_known) begin
        reg_expect("ERR_ADDR_LO", REG_ERR_ADDR_LO, job.expect_err_addr[31:0]);
        reg_expect("ERR_ADDR_HI", REG_ERR_ADDR_HI, 32'(job.expect_err_addr[39:32]));
      end
    end
    sb_release(job.handle);
    job.handle = -1;
  endtask

  // Submit one job, wait for it and check it
  task run_job(mld_job job, longint limit = 1_000_000);
    submit(job);
    wait_idle(limit);
    check_job(job);
  endtask

  // Prepare memory, reset the engine and set up a ring
  task start_test(int entries = 8);
    tbmem_init(MEM_BYTES);
    tbmem_region_clear();
    tbmem_region_check(1);
    heap_next = HEAP_BASE;
    status_next = STATUS_BASE;
    axil.idle();
    top.rst_n = 1'b0;
    wait_cycles(8);
    apply_reset(4);
    ring_setup(entries);
  endtask

  // Final checks and verdict
  task finish_test();
    longint stray = tbmem_stray_bytes();
    int bad;
    wait_cycles(20);
    coverage.collect(top);
    if (!coverage.write(test_name, seed)) fail("functional coverage not written");
    if (stray != 0)
      fail($sformatf("%0d bytes written outside the jobs' regions, first at 0x%0h", stray,
                     tbmem_stray_first()));
    if (tbmem_bad_writes() != 0)
      fail($sformatf("write check: %0d bad bytes written, the first at 0x%0h", tbmem_bad_writes(),
                     tbmem_bad_write_first()));
    else $display("[tb] write check: every written byte was final and written once");
    bad = sb_compare(0, MEM_BYTES, 0);
    if (bad) fail($sformatf("%0d bytes of memory differ from the expected image", bad));
    if (!allow_alarms && (top.fatal_seen || top.nonfatal_seen)) fail("alarm raised in a test that expects none");
    errors += axil.errors + mem.proto_errors + top.guard_violations + top.alarm_pair_errors;
    $display("[tb] %s: %0d cycles, %0d read and %0d write bursts, %0d errors", test_name, top.cycles,
             mem.rd_bursts, mem.wr_bursts, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  endtask


  virtual task run_test(string name);
  endtask

  // Parse the options, run the test and give the verdict
  task main();
    if (!$value$plusargs("test=%s", test_name)) begin
      $display("TEST FAILED: no +test=<name>");
      $fatal(1, "no test");
    end
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    tbgen_seed(seed);
    $display("[tb] test %s, seed %0d, ROWS %0d DCOLS %0d SPM %0d KiB", test_name, seed, rows,
             dcols, spm_kib);
    run_test(test_name);
    finish_test();
  endtask
endclass
