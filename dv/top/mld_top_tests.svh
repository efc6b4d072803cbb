// Top-level tests
class mld_top_tests extends mld_top_env;
  function new(virtual mld_axil_if axil, virtual mld_top_if top, int rows, int dcols,
               int spm_kib, int aw);
    super.new(axil, top, rows, dcols, spm_kib, aw);
  endfunction

  // Top-level tests

  function longint c_elem_addr(desc_t d, int row, int col);
    return d.c_addr + ((longint'(col / 32) * d.m + row) * 32 + col % 32) * out_bytes(d.ofmt);
  endfunction

  // Run a list of GEMMs one at a time
  task run_gemm(int fmt_a, int fmt_b, int ofmt, int m, int n, int k, int mode_a,
                          real range_a, int mode_b, real range_b, bit relu = 0, bit clip = 0);
    mld_job job = make_gemm(fmt_a, fmt_b, ofmt, m, n, k, mode_a, range_a, mode_b, range_b);
    job.d.relu = relu;
    job.d.clip = clip;
    if (clip) begin
      job.d.clip_lo = -100 + $urandom % 50;
      job.d.clip_hi = 20 + $urandom % 80;
    end
    run_job(job);
  endtask

  // 2x2 example with and without the checksum dump
  task test_smoke_2x2();
    mld_job job;
    int expected[4] = '{19, 22, 43, 50};
    top.budget = 300_000;
    start_test();

    // Check identification and build registers
    reg_expect("ID", REG_ID, 32'h4D4C_4430);
    reg_expect("VERSION", REG_VERSION, 32'h0001_0000);
    reg_expect("BUILD", REG_BUILD, {16'(spm_kib), 8'(dcols), 8'(rows)});
    reg_expect("BUILD2", REG_BUILD2, {16'h0, 8'd4, 8'(aw)});
    reg_expect("WDOG_DEFAULT", REG_WDOG_DEFAULT, 32'h0010_0000);

    for (int pass = 0; pass < 2; pass++) begin
      job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 2, 2, 2);
      tbgen_element(job.d.a_addr, FMT_INT8, 2, 0, 0, 1);
      tbgen_element(job.d.a_addr, FMT_INT8, 2, 0, 1, 2);
      tbgen_element(job.d.a_addr, FMT_INT8, 2, 1, 0, 3);
      tbgen_element(job.d.a_addr, FMT_INT8, 2, 1, 1, 4);
      tbgen_element(job.d.b_addr, FMT_INT8, 2, 0, 0, 5);
      tbgen_element(job.d.b_addr, FMT_INT8, 2, 0, 1, 6);
      tbgen_element(job.d.b_addr, FMT_INT8, 2, 1, 0, 7);
      tbgen_element(job.d.b_addr, FMT_INT8, 2, 1, 1, 8);
      if (pass == 1) enable_dump(job);
      run_job(job, 100_000);

      // Check C against the known product
      for (int i = 0; i < 4; i++)
        expect_eq($sformatf("C[%0d][%0d]", i / 2, i % 2), tbmem_rd32(c_elem_addr(job.d, i / 2, i % 2)),
                  expected[i]);

      // Check the dump record of the single tile
      if (pass == 1) begin
        expect_eq("dump checksum column row 0", tbmem_rd32(job.d.d_addr + 4 * 0), 41);
        expect_eq("dump checksum column row 1", tbmem_rd32(job.d.d_addr + 4 * 1), 93);
        expect_eq("dump checksum row column 0", tbmem_rd32(job.d.d_addr + 4 * 512), 62);
        expect_eq("dump checksum row column 1", tbmem_rd32(job.d.d_addr + 4 * 513), 72);
        expect_eq("dump corner", tbmem_rd32(job.d.d_addr + 4 * (512 + dcols)), 134);
      end
      $display("[tb] %0d: 2x2 product checked %s the dump", top.cycles, pass == 1 ? "with" : "without");
    end
    reg_expect("CNT_TILES", REG_CNT_TILES, 2);
  endtask

  // Random INT8 GEMMs
  task test_gemm_int8();
    int sizes[3] = '{30, 34, 38};
    top.budget = 3_000_000;
    start_test();
    mem.set_random(80, 10, 1);
    mem.rd_jitter = 40;

    foreach (sizes[i]) run_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, sizes[i], sizes[i], sizes[i], GEN_RANDOM, 1, GEN_RANDOM, 1);
    run_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 30, 38, 34, GEN_RANDOM, 1, GEN_RANDOM, 1);
    run_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 256, 34, 38, GEN_RANDOM, 1, GEN_RANDOM, 1);
    run_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 1, 1, 1, GEN_RANDOM, 1, GEN_RANDOM, 1);
    run_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 37, 17, 100, GEN_CANCEL, 1, GEN_RANDOM, 1);

    // Requantized outputs
    run_gemm(FMT_INT8, FMT_INT8, OFMT_INT8, 34, 38, 30, GEN_RANDOM, 1, GEN_RANDOM, 1);
    run_gemm(FMT_INT8, FMT_INT8, OFMT_INT8, 38, 30, 34, GEN_RANDOM, 1, GEN_RANDOM, 1, 1, 0);
    run_gemm(FMT_INT8, FMT_INT8, OFMT_INT8, 30, 34, 38, GEN_RANDOM, 1, GEN_RANDOM, 1, 0, 1);
    reg_expect("CNT_DATAEXC", REG_CNT_DATAEXC, 0);
    reg_expect("CNT_RETRIES", REG_CNT_RETRIES, 0);
  endtask

  // Random BF16 GEMMs
  task test_gemm_bf16();
    top.budget = 3_000_000;
    start_test();
    mem.set_random(80, 10, 1);

    run_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, 30, 30, 30, GEN_RANDOM, 1, GEN_RANDOM, 1);
    run_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, 34, 34, 34, GEN_RANDOM, 100, GEN_RANDOM, 100);
    run_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, 38, 38, 38, GEN_CANCEL, 100, GEN_RANDOM, 1);
    run_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, 30, 34, 38, GEN_TINY, 1, GEN_RANDOM, 100);
    run_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, 34, 38, 30, GEN_TINY, 1, GEN_TINY, 1);
    run_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, 256, 30, 34, GEN_RANDOM, 1, GEN_RANDOM, 100);
    run_gemm(FMT_BF16, FMT_BF16, OFMT_BF16, 38, 34, 30, GEN_RANDOM, 100, GEN_RANDOM, 1);
    run_gemm(FMT_BF16, FMT_BF16, OFMT_BF16, 30, 38, 34, GEN_RANDOM, 1, GEN_RANDOM, 1, 1, 0);
    reg_expect("CNT_DATAEXC", REG_CNT_DATAEXC, 0);
    reg_expect("CNT_RETRIES", REG_CNT_RETRIES, 0);
  endtask

  // Random FP8 GEMMs, both formats and mixed
  task test_gemm_fp8();
    top.budget = 3_000_000;
    start_test();
    mem.set_random(80, 10, 1);

    run_gemm(FMT_E4M3, FMT_E4M3, OFMT_FP32, 30, 30, 30, GEN_RANDOM, 1, GEN_RANDOM, 1);
    run_gemm(FMT_E5M2, FMT_E5M2, OFMT_FP32, 34, 34, 34, GEN_RANDOM, 100, GEN_RANDOM, 100);
    run_gemm(FMT_E4M3, FMT_E5M2, OFMT_FP32, 38, 38, 38, GEN_RANDOM, 100, GEN_RANDOM, 1);
    run_gemm(FMT_E5M2, FMT_E4M3, OFMT_FP32, 30, 34, 38, GEN_CANCEL, 100, GEN_RANDOM, 100);
    run_gemm(FMT_E4M3, FMT_E4M3, OFMT_FP32, 34, 38, 30, GEN_TINY, 1, GEN_TINY, 1);
    run_gemm(FMT_E5M2, FMT_E5M2, OFMT_FP32, 38, 30, 34, GEN_TINY, 1, GEN_RANDOM, 100);
    run_gemm(FMT_BF16, FMT_E4M3, OFMT_FP32, 30, 38, 34, GEN_RANDOM, 100, GEN_RANDOM, 100);
    run_gemm(FMT_E5M2, FMT_BF16, OFMT_FP32, 34, 30, 38, GEN_RANDOM, 1, GEN_RANDOM, 100);
    run_gemm(FMT_E4M3, FMT_E4M3, OFMT_FP32, 256, 34, 30, GEN_RANDOM, 100, GEN_RANDOM, 1);
    run_gemm(FMT_E4M3, FMT_E5M2, OFMT_E4M3, 38, 38, 30, GEN_RANDOM, 1, GEN_RANDOM, 1);
    run_gemm(FMT_E5M2, FMT_E4M3, OFMT_E5M2, 30, 34, 38, GEN_RANDOM, 100, GEN_RANDOM, 100, 1, 0);
    reg_expect("CNT_DATAEXC", REG_CNT_DATAEXC, 0);
    reg_expect("CNT_RETRIES", REG_CNT_RETRIES, 0);
  endtask

  // A NaN in A is a data exception and never a repair
  task test_nan_a();
    int formats[3] = '{FMT_BF16, FMT_E4M3, FMT_E5M2};
    logic [31:0] count;
    int expected_exc = 0;
    top.budget = 1_000_000;
    start_test();

    foreach (formats[i]) begin
      mld_job job = make_gemm(formats[i], formats[i], OFMT_FP32, 20, 12, 40);
      tbgen_element(job.d.a_addr, formats[i], 20, 5 + i, 17, tbgen_nan_code(formats[i]));
      run_job(job);
      expected_exc += job.st[6];
      if (job.st[6] < 1 || tbmem_rd32(job.d.s_addr + 24) < 1)
        fail($sformatf("job %0d: %0d data exceptions reported, %0d predicted, at least 1 expected",
                       job.index, tbmem_rd32(job.d.s_addr + 24), job.st[6]));
      reg_read(REG_CNT_DATAEXC, count);
      expect_eq("CNT_DATAEXC", count, expected_exc);
      reg_expect("CNT_REPAIRS", REG_CNT_REPAIRS, 0);
      reg_expect("FAULT_MAP_LO", REG_FAULT_MAP_LO, 0);
      reg_expect("FAULT_MAP_HI", REG_FAULT_MAP_HI, 0);
    end
  endtask

  // Preloaded fault maps with one and two committed columns
  task test_faultmap();
    longint maps[5] = '{
        64'd1 << 2,
        64'd1 << dcols,
        (64'd1 << 3) | (64'd1 << (dcols + 1)),
        (64'd1 << (dcols - 1)) | (64'd1 << (dcols + 2)),
        64'd1
    };
    top.budget = 3_000_000;
    start_test();

    foreach (maps[i]) begin
      longint map = maps[i];
      reg_write(REG_FAULT_MAP_LO, map[31:0]);
      reg_write(REG_FAULT_MAP_HI, 32'(map[34:32]));
      expect_map("as written", map);
      fmap_lo = map[31:0];
      fmap_hi = map[63:32];
      $display("[tb] %0d: fault map 0x%0h, %0d committed columns", top.cycles, map, $countones(map));
      run_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 30, 3 * dcols + 2, 38, GEN_RANDOM, 1, GEN_RANDOM, 1);
      run_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, 34, 2 * dcols + 3, 30, GEN_RANDOM, 100, GEN_RANDOM, 1);
      begin
        mld_job job = make_gemm(FMT_E4M3, FMT_E5M2, OFMT_FP32, 17, dcols + 5, 33);
        enable_dump(job);
        run_job(job);
      end
      run_gemm(FMT_INT8, FMT_INT8, OFMT_INT8, 40, 2 * dcols + 5, 48, GEN_RANDOM, 1, GEN_RANDOM, 1);
      expect_map("after jobs", map);
      reg_expect("CNT_REPAIRS", REG_CNT_REPAIRS, 0);
      reg_expect("CNT_RETRIES", REG_CNT_RETRIES, 0);
    end
    reg_write(REG_FAULT_MAP_LO, 0);
    reg_write(REG_FAULT_MAP_HI, 0);
    fmap_lo = 0;
    fmap_hi = 0;
  endtask

  // Each validator code, then a good job
  task test_desc_errors();
    logic [31:0] data;
    top.budget = 3_000_000;
    start_test();
    reg_write(REG_IRQ_ENABLE, 32'h3);

    for (int c = 0; c < 22; c++) begin
      mld_job job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 16, 16, 16);
      mld_job good;
      string what;
      case (c)
        0: begin what = "bad CRC"; job.d.bad_crc = 1; job.expect_code = ERR_CRC; end
        1: begin what = "opcode 0x06"; job.d.opcode = 8'h06; job.expect_code = ERR_OPCODE; end
        2: begin what = "opcode 0x00"; job.d.opcode = 8'h00; job.expect_code = ERR_OPCODE; end
        3: begin what = "INT8 with E4M3"; job.d.fmt_b = FMT_E4M3; job.expect_code = ERR_FORMAT; end
        4: begin what = "output format 6"; job.d.ofmt = 6; job.expect_code = ERR_FORMAT; end
        5: begin what = "FP with raw INT32"; job.d.fmt_a = FMT_BF16; job.d.fmt_b = FMT_BF16; job.expect_code = ERR_FORMAT; end
        6: begin what = "clip on raw output"; job.d.clip = 1; job.expect_code = ERR_FLAGS; end
        7: begin what = "dump with check rows off"; job.d.dump = 1; job.d.check_off = 1; job.d.d_addr = alloc(dump_bytes(job.d), 4096); job.expect_code = ERR_FLAGS; end
        8: begin what = "M zero"; job.d.m = 0; job.expect_code = ERR_ZERO; end
        9: begin what = "N zero"; job.d.n = 0; job.expect_code = ERR_ZERO; end
        10: begin what = "K zero"; job.d.k = 0; job.expect_code = ERR_ZERO; end
        11: begin what = "K over the limit"; job.d.k = 16'hF000; job.expect_code = ERR_LIMIT; end
        12: begin what = "A misaligned"; job.d.a_addr += 16; job.expect_code = ERR_ALIGN; end
        13: begin what = "C misaligned"; job.d.c_addr += 8; job.expect_code = ERR_ALIGN; end
        14: begin what = "C past the window"; job.d.win_limit = job.d.c_addr + c_bytes(job.d) - 32; job.expect_code = ERR_WINDOW; end
        15: begin what = "A below the window"; job.d.win_base = STATUS_BASE; job.d.a_addr = STATUS_BASE - 1024; job.expect_code = ERR_WINDOW; end
        16: begin what = "reserved bit in word 0"; job.d.extra_word = 0; job.d.extra_bits = 1 << 24; job.expect_code = ERR_RESERVED; end
        17: begin what = "reserved word 27"; job.d.extra_word = 27; job.d.extra_bits = 32'h8000_0000; job.expect_code = ERR_RESERVED; end
        18: begin what = "ZERO and RESERVED together"; job.d.m = 0; job.d.extra_word = 22; job.d.extra_bits = 1; job.expect_code = ERR_ZERO; end
        19: begin what = "FETCH"; job.expect_code = ERR_FETCH; end
        20: begin what = "K one block past the limit"; job.d.k = (spm_kib == 64 ? 256 : 2592) + 32; job.expect_code = ERR_LIMIT; end
        21: begin what = "N past the limit"; job.d.n = (spm_kib == 64 ? 512 : 4096) + 8; job.expect_code = ERR_LIMIT; end
        default: ;
      endcase
      $display("[tb] %0d: case %0d, %s", top.cycles, c, what);

      if (job.expect_code == ERR_FETCH) begin
        // The engine never sees this descriptor, so nothing but the registers can change
        desc_words_t words = desc_pack(job.d);
        longint slot = RING_BASE + 128 * ring_head;
        foreach (words[i]) tbmem_wr32(slot + 4 * i, words[i]);
        mem.inject(0, slot, slot + 128, 1, RESP_SLVERR);
        job.index = ring_head;
        job.desc_addr = slot;
        ring_head = (ring_head + 1) % ring_entries;
        doorbell();
        wait_idle();
        if (mem.injects_left() != 0) fail("descriptor fetch never hit the injected error");
        mem.inject_clear();
        reg_expect("ERR_CODE", REG_ERR_CODE, ERR_FETCH);
        reg_expect("ERR_INDEX", REG_ERR_INDEX, job.index);
        reg_expect("ERR_ADDR_LO", REG_ERR_ADDR_LO, job.desc_addr[31:0]);
      end else begin
        run_job(job);
      end

      // Check the error interrupt and clear it
      reg_read(REG_IRQ_STATUS, data);
      if (!data[IRQ_ERROR]) fail($sformatf("case %0d: IRQ_STATUS 0x%0h without the error bit", c, data));
      if (top.irq !== 1'b1) fail($sformatf("case %0d: irq low with the error bit enabled", c));
      reg_write(REG_IRQ_STATUS, data);
      reg_expect("IRQ_STATUS after clear", REG_IRQ_STATUS, 0);

      // The next job must run normally
      good = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 12, 20, 24);
      run_job(good);
    end
  endtask

  // Bus errors on loads and stores, alone and with two jobs in flight
  task test_bus_errors();
    mld_job job;
    mld_job next;
    top.budget = 3_000_000;
    start_test();
    mem.set_random(85, 5, 1);

    // SLVERR in the middle of an A burst
    $display("[tb] %0d: SLVERR on a read of A", top.cycles);
    job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 64, 16, 64);
    mem.inject(0, job.d.a_addr + 1024, job.d.a_addr + 2048, 1, RESP_SLVERR);
    job.expect_code = ERR_RD_SLV;
    job.outputs_free = 1;
    run_bus_error_job(job);
    run_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 20, 20, 20, GEN_RANDOM, 1, GEN_RANDOM, 1);

    // DECERR in the middle of a B burst
    $display("[tb] %0d: DECERR on a read of B", top.cycles);
    job = make_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, 24, 40, 64);
    mem.inject(0, job.d.b_addr + 2048, job.d.b_addr + 4096, 2, RESP_DECERR);
    job.expect_code = ERR_RD_DEC;
    job.outputs_free = 1;
    run_bus_error_job(job);
    run_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, 20, 20, 20, GEN_RANDOM, 1, GEN_RANDOM, 1);

    // SLVERR on the last store burst
    $display("[tb] %0d: SLVERR on the last write of C", top.cycles);
    job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 40, 24, 32);
    mem.inject(1, job.d.c_addr + c_bytes(job.d) - 32, job.d.c_addr + c_bytes(job.d), -1, RESP_SLVERR);
    job.expect_code = ERR_WR_SLV;
    job.outputs_free = 1;
    run_bus_error_job(job);
    run_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 20, 20, 20, GEN_RANDOM, 1, GEN_RANDOM, 1);

    // DECERR on the next job's load while the first computes
    $display("[tb] %0d: DECERR on job J+1's load while J computes", top.cycles);
    job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 96, 32, 64);
    next = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 32, 16, 64);
    mem.inject(0, next.d.a_addr, next.d.a_addr + a_bytes(next.d), 1, RESP_DECERR);
    next.expect_code = ERR_RD_DEC;
    next.outputs_free = 1;
    run_pair(job, next, 2);

    // SLVERR on J's last store while J+1 prefetches
    $display("[tb] %0d: SLVERR on job J's last store while J+1 prefetches", top.cycles);
    job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 64, 24, 48);
    next = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 64, 24, 48);
    mem.inject(1, job.d.c_addr + c_bytes(job.d) - 32, job.d.c_addr + c_bytes(job.d), -1, RESP_SLVERR);
    job.expect_code = ERR_WR_SLV;
    job.outputs_free = 1;
    run_pair(job, next, 1);

    // Bad CRC on J+1 while J stores
    $display("[tb] %0d: bad CRC on job J+1 while J stores", top.cycles);
    job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 64, 32, 32);
    next = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 16, 16, 16);
    next.d.bad_crc = 1;
    next.expect_code = ERR_CRC;
    run_pair(job, next, 2);
    run_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 20, 20, 20, GEN_RANDOM, 1, GEN_RANDOM, 1);
  endtask

  task run_bus_error_job(mld_job job);
    submit(job);
    wait_idle();
    if (mem.injects_left() != 0) fail("no burst hit the injected error");
    job.err_addr_known = 1;
    job.expect_err_addr = mem.last_inject_addr;
    mem.inject_clear();
    check_job(job);
  endtask

  // Two jobs in one doorbell; failing says which of them owns the last error
  task run_pair(mld_job first, mld_job second, int last_failed);
    submit(first, 0);
    submit(second, 1);
    wait_idle();
    if (mem.injects_left() != 0) fail("no burst hit the injected error");
    if (first.outputs_free || second.outputs_free) begin
      first.err_addr_known = first.outputs_free;
      second.err_addr_known = second.outputs_free;
      first.expect_err_addr = mem.last_inject_addr;
      second.expect_err_addr = mem.last_inject_addr;
    end
    mem.inject_clear();
    check_job(first, last_failed == 1);
    check_job(second, last_failed == 2);
  endtask

  // Reset during loads, compute and stores
  task test_reset();
    string phases[3] = '{"loads", "compute", "stores"};
    logic [31:0] data;
    logic [1:0] resp;
    top.budget = 2_000_000;
    start_test();
    mem.set_random(90, 5, 1);

    foreach (phases[p]) begin
      mld_job job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 128, 64, 64);
      longint operand_beats = (a_bytes(job.d) + b_bytes(job.d)) / 32;
      longint start;
      submit(job);
      start = top.cycles;

      // Wait for the phase
      case (p)
        0: while (!(mem.rd_beats > 8 || top.cycles - start > 100_000)) @(posedge top.clk);
        1: while (!(mem.rd_beats >= operand_beats || top.cycles - start > 100_000)) @(posedge top.clk);
        default: while (!(mem.wr_bursts > 0 || top.cycles - start > 100_000)) @(posedge top.clk);
      endcase
      $display("[tb] %0d: reset during %s (%0d read beats, %0d write bursts, %0d reads open)", top.cycles,
               phases[p], mem.rd_beats, mem.wr_bursts, mem.rd_open);
      if (p == 1 && mem.wr_bursts > 0) $display("[tb] note: stores had already begun");

      // Hold reset while a register write waits
      fork
        begin
          @(negedge top.clk);
          top.rst_n = 1'b0;
          repeat (6) @(negedge top.clk);
          top.rst_n = 1'b1;
        end
        begin
          @(negedge top.clk);
          @(negedge top.clk);
          axil.write_raw(REG_RING_BASE_LO, RING_BASE[31:0], 4'hF, resp);
        end
      join
      if (resp !== RESP_OKAY) fail($sformatf("register write across reset answered %b", resp));

      // Check the registers are back at their reset values
      reg_expect("RING_HEAD", REG_RING_HEAD, 0);
      reg_expect("RING_TAIL", REG_RING_TAIL, 0);
      reg_expect("CTRL", REG_CTRL, 0);
      reg_expect("STATUS", REG_STATUS, 0);
      reg_expect("IRQ_STATUS", REG_IRQ_STATUS, 0);
      reg_expect("CNT_TILES", REG_CNT_TILES, 0);
      reg_expect("FAULT_MAP_LO", REG_FAULT_MAP_LO, 0);
      reg_expect("ERR_CODE", REG_ERR_CODE, 0);
      reg_expect("RING_BASE_LO", REG_RING_BASE_LO, RING_BASE[31:0]);

      // Every stored byte must be a checked result
      if (sb_partial_check(job.handle) != 0) fail("an interrupted job wrote bytes that are not results");
      sb_accept_outputs(job.handle, 0);
      sb_release(job.handle);

      // Start a new job right away
      ring_head = 0;
      ring_tail = 0;
      ring_setup(8);
      begin
        mld_job again = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 24, 24, 24);
        run_job(again);
      end
    end

    // Reset while idle, then a register access in the first cycle after release
    @(negedge top.clk);
    top.rst_n = 1'b0;
    axil.arvalid = 1'b1;
    axil.araddr  = REG_ID;
    axil.rready  = 1'b1;
    repeat (4) @(negedge top.clk);
    top.rst_n = 1'b1;
    begin
      int waited = 0;
      bit hit;
      do begin
        @(negedge top.clk);
        hit = axil.arready;
        @(posedge top.clk);
        #1;
        waited++;
      end while (!hit && waited < 50);
      axil.arvalid = 1'b0;
      do begin
        @(negedge top.clk);
        hit  = axil.rvalid;
        data = axil.rdata;
        @(posedge top.clk);
        #1;
        waited++;
      end while (!hit && waited < 100);
      axil.rready = 1'b0;
      expect_eq("ID read right after reset", data, 32'h4D4C_4430);
      if (waited > 10) fail($sformatf("register read took %0d cycles after reset", waited));
    end
    ring_setup(8);
    begin
      mld_job last = make_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, 20, 20, 20);
      run_job(last);
    end
  endtask

  // Ring wrap-around, barriers, overlap and interrupts
  task test_ring();
    logic [31:0] data;
    mld_job jobs[$];
    int most_in_engine = 0;
    top.budget = 3_000_000;
    start_test(4);
    mem.set_random(85, 10, 1);

    // Three rounds of three jobs wrap a ring of four slots
    for (int round = 0; round < 3; round++) begin
      jobs.delete();
      for (int i = 0; i < 3; i++) begin
        mld_job job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 8 + $urandom % 40, 8 + $urandom % 40,
                              8 + $urandom % 40);
        jobs.push_back(job);
        submit(jobs[i], i == 2);
      end
      reg_expect("RING_HEAD", REG_RING_HEAD, ring_head);

      // Watch the number of jobs in the engine
      do begin
        reg_read(REG_STATUS, data);
        if (int'(data[3:2]) > most_in_engine) most_in_engine = int'(data[3:2]);
        reg_read(REG_RING_TAIL, data);
      end while (int'(data[15:0]) != ring_head && top.cycles < top.budget - 1000);
      ring_tail = ring_head;
      foreach (jobs[i]) check_job(jobs[i]);
      $display("[tb] %0d: round %0d done, head %0d", top.cycles, round, ring_head);
    end
    if (most_in_engine < 2) fail($sformatf("at most %0d job seen in the engine", most_in_engine));

    // A barrier job reads what the job before it wrote, from a memory with slow write responses
    $display("[tb] %0d: barrier", top.cycles);
    mem.wr_latency = 400;
    begin
      mld_job producer = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT8, 48, 64, 40);
      mld_job consumer = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 48, 16, 64);
      tbgen_params(producer.d.p_addr, 64, 0, 0);
      consumer.d.a_addr = producer.d.c_addr;
      consumer.d.barrier = 1;
      submit(producer, 0);
      submit(consumer, 1);
      wait_idle();
      check_job(producer);
      check_job(consumer);
    end
    mem.wr_latency = 4;

    // Interrupt on completion
    $display("[tb] %0d: interrupts", top.cycles);
    reg_write(REG_IRQ_ENABLE, 32'h1);
    begin
      mld_job job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 16, 16, 16);
      longint start;
      job.d.irq = 1;
      submit(job);
      start = top.cycles;
      while (!(top.irq === 1'b1 || top.cycles - start > 200_000)) @(posedge top.clk);
      if (top.irq !== 1'b1) fail("no interrupt for a job with the interrupt flag");
      wait_idle();
      check_job(job);
      reg_read(REG_IRQ_STATUS, data);
      if (!data[IRQ_DONE]) fail($sformatf("IRQ_STATUS 0x%0h without the done bit", data));
      reg_write(REG_IRQ_STATUS, 32'h1);
      wait_cycles(4);
      if (top.irq !== 1'b0) fail("irq still high after clearing IRQ_STATUS");
    end

    // An error sets its own bit, which is masked until enabled
    begin
      mld_job job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 16, 16, 16);
      job.d.bad_crc = 1;
      job.expect_code = ERR_CRC;
      run_job(job);
      reg_read(REG_IRQ_STATUS, data);
      if (!data[IRQ_ERROR]) fail($sformatf("IRQ_STATUS 0x%0h without the error bit", data));
      if (top.irq !== 1'b0) fail("irq high for a masked error");
      reg_write(REG_IRQ_ENABLE, 32'h2);
      wait_cycles(4);
      if (top.irq !== 1'b1) fail("irq low with the error bit enabled");
      reg_write(REG_IRQ_STATUS, 32'h2);
      wait_cycles(4);
      if (top.irq !== 1'b0) fail("irq still high after clearing the error bit");
    end

    // CTRL.enable holds descriptors back
    reg_write(REG_CTRL, 0);
    begin
      mld_job job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 16, 16, 16);
      submit(job);
      wait_cycles(2000);
      reg_expect("RING_TAIL while disabled", REG_RING_TAIL, ring_tail);
      reg_write(REG_CTRL, 1);
      wait_idle();
      check_job(job);
    end
  endtask

  localparam int PERF_RUNS = 4;
  localparam int PERF_SETTLE = 3000;

  // Run one job from an idle engine and time it from the doorbell to its completion interrupt
  task run_timed(mld_job job, string label, longint limit, output longint spent, output bit completed);
    longint start;
    job.d.irq = 1;
    submit(job, 0);
    start = top.cycles;
    doorbell();

    // Wait at most the limit so that a slow or failed job ends the test early
    while (!(top.irq === 1'b1 || top.cycles - start > limit)) @(posedge top.clk);
    spent = top.cycles - start;
    completed = top.irq === 1'b1;
    if (!completed) fail($sformatf("no completion interrupt for the %s job within %0d cycles", label, limit));
    wait_idle(20_000);
    check_job(job);
    reg_write(REG_IRQ_STATUS, 32'h3);
    $display("[tb] %0d: %s: %0d cycles", top.cycles, label, spent);

    // Let the engine settle so that the next job starts from the same state
    wait_cycles(PERF_SETTLE);
  endtask

  // Full-size throughput and the cost of checking
  //
  // Every job starts from an idle engine after the same settling time. The scratchpad clears itself for
  // 2,048 cycles after reset and holds every request meanwhile, so the first job waits for that too. The
  // INT8 jobs run with check rows on, off, off and on, so that neither setting gains from its place.
  task test_perf_256();
    bit check_off[PERF_RUNS] = '{0, 1, 1, 0};
    longint spent[PERF_RUNS];
    bit completed[PERF_RUNS];
    real cycles_on = 0.0;
    real cycles_off = 0.0;
    longint slowest_on = 0;
    real peak_pct;
    real check_pct;
    longint bf16_spent;
    bit bf16_completed;
    top.budget = 600_000;
    start_test();
    mem.rd_latency = 200;
    reg_write(REG_IRQ_ENABLE, 32'h1);
    wait_cycles(PERF_SETTLE);

    // Run the INT8 job with requantized INT8 output, with and without check rows
    for (int run = 0; run < PERF_RUNS; run++) begin
      mld_job job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT8, 256, 256, 256);
      job.d.check_off = check_off[run];
      run_timed(job, $sformatf("run %0d, 256x256x256 INT8 to INT8 with check rows %s", run,
                               check_off[run] ? "off" : "on"), 60_000, spent[run], completed[run]);
      if (job.st[15] != 256) fail($sformatf("the model plans M_t %0d, expected 256", job.st[15]));
    end

    // Run the BF16 job with BF16 output for a reported figure only
    begin
      mld_job job = make_gemm(FMT_BF16, FMT_BF16, OFMT_BF16, 256, 256, 256);
      run_timed(job, "256x256x256 BF16 to BF16 with check rows on", 200_000, bf16_spent, bf16_completed);
    end

    // Average each setting over its two runs
    foreach (completed[run])
      if (!completed[run]) begin
        $display("FIGURE perf_256: not measured, run %0d did not complete", run);
        return;
      end
    foreach (spent[run]) begin
      if (check_off[run]) begin
        cycles_off += spent[run] / 2.0;
      end else begin
        cycles_on += spent[run] / 2.0;
        if (spent[run] > slowest_on) slowest_on = spent[run];
      end
    end
    peak_pct  = 100.0 * 16384.0 / slowest_on;
    check_pct = 100.0 * (cycles_on - cycles_off) / cycles_off;
    $display("FIGURE perf_256 cycles: %0d and %0d with check rows (runs 0 and 3), %0d and %0d without (runs 1 and 2)",
             spent[0], spent[3], spent[1], spent[2]);
    $display("FIGURE perf_256 peak: %.1f%% of 16384 ideal cycles in the slower run with check rows (target 85%%)",
             peak_pct);
    $display("FIGURE perf_256 checking: %.2f%% on the averages, %.2f%% and %.2f%% by order (target 3%%)", check_pct,
             100.0 * (spent[0] - spent[1]) / spent[1], 100.0 * (spent[3] - spent[2]) / spent[2]);
    if (bf16_completed)
      $display("FIGURE perf_256 bf16: %0d cycles, %.1f%% of 16384 ideal cycles", bf16_spent,
               100.0 * 16384.0 / bf16_spent);
    if (peak_pct < 85.0) fail($sformatf("throughput %.1f%% of peak is below 85%%", peak_pct));
    if (check_pct > 3.0) fail($sformatf("checking costs %.2f%%, above 3%%", check_pct));
  endtask

  task expect_map(string when, longint map);
    reg_expect({"FAULT_MAP_LO ", when}, REG_FAULT_MAP_LO, map[31:0]);
    reg_expect({"FAULT_MAP_HI ", when}, REG_FAULT_MAP_HI, 32'(map[63:32]));
  endtask

  function longint model_map(mld_job job);
    return {32'(job.st[14]), 32'(job.st[13])};
  endfunction

  // Clear the committed columns and the recovery counters
  task clear_repairs();
    reg_write(REG_FAULT_MAP_LO, 0);
    reg_write(REG_FAULT_MAP_HI, 0);
    fmap_lo = 0;
    fmap_hi = 0;
    reg_write(REG_CNT_RETRIES, 0);
    reg_write(REG_CNT_TRANSIENT, 0);
    reg_write(REG_CNT_REPAIRS, 0);
    reg_write(REG_CNT_TILES, 0);
  endtask

  task reg_value(logic [11:0] addr, output int value);
    logic [31:0] data;
    reg_read(addr, data);
    value = int'(data);
  endtask

  // Submit a job whose array results are hit by the armed fault, and predict it with the same fault
  task run_faulty(mld_job job, int retries_max = 0);
    if (retries_max > 0) job.unchecked_words |= 1 << 5;
    submit(job);
    sb_fault_clear();
    wait_idle();

    // Tiles issued before a commit may each take one plain retry, up to the slot count
    if (retries_max > 0) begin
      int seen = tbmem_rd32(job.d.s_addr + 20);
      if (seen >= job.st[5] && seen <= job.st[5] + retries_max) sb_expect_status(job.handle, 5, seen);
      else fail($sformatf("status word 5: %0d retries, the model gives %0d and allows %0d more", seen, job.st[5],
                          retries_max));
    end
    check_job(job);
  endtask

  // Stuck and transient faults on the array outputs, and a stuck spare
  task test_repair();
    int data_col = 2;
    int spare_col = dcols + 2;
    int retries;
    top.budget = 3_000_000;
    start_test();
    mem.set_random(90, 5, 1);

    // Commit a data column with a stuck bit and run later tiles without retry
    $display("[tb] %0d: bit 5 of physical column %0d stuck at 1", top.cycles, data_col);
    clear_repairs();
    top.fault_col = data_col;
    top.fault_bit = 5;
    top.fault_value = 1'b1;
    top.fault_mode = 1;
    sb_fault_stuck(data_col, 5, 1);
    begin
      mld_job job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 96, 3 * dcols + 2, 48);
      run_faulty(job, 4);
      if (model_map(job) != 64'd1 << data_col) fail($sformatf("the model commits 0x%0h", model_map(job)));
    end
    expect_map("after the stuck column", 64'd1 << data_col);
    reg_expect("CNT_REPAIRS after the stuck column", REG_CNT_REPAIRS, 1);
    reg_expect("CNT_TRANSIENT after the stuck column", REG_CNT_TRANSIENT, 0);
    reg_value(REG_CNT_RETRIES, retries);
    $display("[tb] %0d: %0d retries for the stuck column", top.cycles, retries);
    if (retries < 1) fail("a stuck column was committed without a retry");

    // Run a second job on the repaired map with the bit still stuck
    sb_fault_stuck(data_col, 5, 1);
    begin
      mld_job job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT8, 64, 2 * dcols + 3, 40);
      run_faulty(job);
    end
    reg_expect("CNT_RETRIES after a job on the repaired map", REG_CNT_RETRIES, retries);
    reg_expect("CNT_REPAIRS after a job on the repaired map", REG_CNT_REPAIRS, 1);
    expect_map("after a job on the repaired map", 64'd1 << data_col);
    top.fault_mode = 0;
    wait_cycles(2);

    // Flip a bit in the first rows of the first tile only
    $display("[tb] %0d: bit 20 of physical column %0d flipped in four rows of the first tile", top.cycles,
             data_col + 3);
    clear_repairs();
    top.fault_col = data_col + 3;
    top.fault_bit = 20;
    top.fault_rows_left = 4;
    top.fault_mode = 2;
    sb_fault_flip(data_col + 3, 20, 4);
    begin
      mld_job job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 64, 2 * dcols + 1, 56);
      run_faulty(job);
      if (job.st[10] != 1 || job.st[5] != 1)
        fail($sformatf("the model predicts %0d transients and %0d retries", job.st[10], job.st[5]));
    end
    if (top.fault_rows_left != 0) fail($sformatf("%0d flipped rows never came", top.fault_rows_left));
    top.fault_mode = 0;
    expect_map("after the transient", 0);
    reg_expect("CNT_TRANSIENT after the transient", REG_CNT_TRANSIENT, 1);
    reg_expect("CNT_RETRIES after the transient", REG_CNT_RETRIES, 1);
    reg_expect("CNT_REPAIRS after the transient", REG_CNT_REPAIRS, 0);

    // Commit the spare after its mirror check fails on two tiles in a row
    //
    // In INT mode the mirror is compared only on its weight check row, whose sum stays below 2^20,
    // so bit 20 stuck at 1 fails every tile. Bit 5 may already be set there at the full size.
    $display("[tb] %0d: bit 20 of the spare column %0d stuck at 1", top.cycles, spare_col);
    clear_repairs();
    top.fault_col = spare_col;
    top.fault_bit = 20;
    top.fault_value = 1'b1;
    top.fault_mode = 1;
    sb_fault_stuck(spare_col, 20, 1);
    begin
      mld_job job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 64, 3 * dcols, 64);
      run_faulty(job);
      if (model_map(job) != 64'd1 << spare_col) fail($sformatf("the model commits 0x%0h", model_map(job)));
    end
    expect_map("after the stuck spare", 64'd1 << spare_col);
    reg_expect("CNT_REPAIRS after the stuck spare", REG_CNT_REPAIRS, 1);
    reg_expect("CNT_RETRIES after the stuck spare", REG_CNT_RETRIES, 0);
    top.fault_mode = 0;
    wait_cycles(2);
    clear_repairs();
  endtask

  // Same operands and parameters as job, with fresh C and status record
  function mld_job clone_job(mld_job job);
    mld_job copy = new();
    copy.d = job.d;
    copy.d.c_addr = alloc(c_bytes(job.d));
    copy.d.s_addr = alloc_status();
    copy.d.cookie = $urandom;
    tbmem_fill_random(copy.d.c_addr, c_bytes(copy.d), $urandom);
    tbmem_fill(copy.d.s_addr, 32, 8'hEE);
    return copy;
  endfunction

  task expect_recovery(string when, int retries, int transient, int repairs, longint map);
    reg_expect({"CNT_RETRIES ", when}, REG_CNT_RETRIES, retries);
    reg_expect({"CNT_TRANSIENT ", when}, REG_CNT_TRANSIENT, transient);
    reg_expect({"CNT_REPAIRS ", when}, REG_CNT_REPAIRS, repairs);
    expect_map(when, map);
  endtask

  function void stuck(int column, int bit_index, bit value);
    int index;
    if (!(bit_index inside {5, 20, 30})) $fatal(1, "no force on result bit %0d", bit_index);
    index = bit_index == 5 ? 0 : bit_index == 20 ? 1 : 2;
    top.stuck_on[column][index] = 1'b1;
    top.stuck_value[column][index] = value;
  endfunction

  function void stuck_clear();
    for (int c = 0; c < 64; c++) top.stuck_on[c] = 3'b000;
  endfunction

  // Reset after a fatal error and start a fresh ring with an empty fault map
  task restart();
    top.fault_mode = 0;
    top.lane_bad_left = 0;
    stuck_clear();
    sb_fault_clear();
    wait_cycles(2);
    apply_reset(4);
    ring_setup(8);
    clear_repairs();
  endtask

  // Run a job that must end with the fatal alarm and check that none of it was corrupted
  task run_fatal(mld_job job, string what);
    logic [31:0] data;
    allow_alarms = 1;
    job.expect_code = ERR_FATAL;
    job.outputs_free = 1;
    submit(job);
    sb_fault_clear();
    wait_idle(200_000);
    check_job(job, 0);
    wait_cycles(4);
    if (top.alarm_fatal !== 1'b1) fail($sformatf("%s: no fatal alarm", what));
    reg_read(REG_SAF_CAUSE, data);
    $display("[tb] %0d: %s: fatal alarm %b, cause 0x%02h, %0d of %0d C bytes written", top.cycles,
             what, top.alarm_fatal, data[7:0], tbmem_written_bytes(job.d.c_addr, job.d.c_addr +
             c_bytes(job.d)), c_bytes(job.d));
  endtask

  // Second, third and wide-column faults, an unlocatable fault and the spare after a remap
  task test_repair_columns();
    int col_a = 2;
    int col_b = 5;
    int col_c = dcols - 2;
    int retries;
    top.budget = 8_000_000;
    start_test();
    mem.set_random(90, 5, 1);
    clear_repairs();

    // Commit a first data column
    $display("[tb] %0d: first permanent column %0d", top.cycles, col_a);
    stuck(col_a, 5, 1);
    sb_fault_stuck_from(col_a, 5, 1, 0);
    begin
      mld_job job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 96, 3 * dcols + 2, 48);
      run_faulty(job, 4);
      expect_recovery("after the first column", tbmem_rd32(job.d.s_addr + 20), 0, 1, 64'd1 << col_a);
    end

    // A second permanent column narrows the stripes to DCOLS-1
    $display("[tb] %0d: second permanent column %0d", top.cycles, col_b);
    stuck(col_b, 20, 1);
    sb_fault_stuck_from(col_a, 5, 1, 0);
    sb_fault_stuck(col_b, 20, 1);
    begin
      mld_job job = make_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, 64, 3 * dcols + 5, 40, GEN_RANDOM, 100);
      reg_value(REG_CNT_RETRIES, retries);
      run_faulty(job, 4);
      if (model_map(job) != ((64'd1 << col_a) | (64'd1 << col_b)))
        fail($sformatf("the model commits 0x%0h", model_map(job)));
    end
    reg_expect("CNT_REPAIRS after the second column", REG_CNT_REPAIRS, 2);
    expect_map("after the second column", (64'd1 << col_a) | (64'd1 << col_b));
    if (stripe_width() != dcols - 1) fail("the testbench does not see a narrowed map");

    // Keep running on the narrowed map
    sb_fault_stuck(col_b, 20, 1);
    begin
      mld_job job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT8, 40, 2 * dcols + 7, 64);
      reg_value(REG_CNT_RETRIES, retries);
      run_faulty(job);
      reg_expect("CNT_RETRIES on the narrowed map", REG_CNT_RETRIES, retries);
    end

    // A third column gets its witness run on the same map, then goes fatal
    $display("[tb] %0d: third permanent column %0d", top.cycles, col_c);
    stuck(col_c, 5, 1);
    sb_fault_clear();
    sb_fault_stuck(col_c, 5, 1);
    begin
      mld_job job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 40, dcols - 1, 40);
      reg_value(REG_CNT_RETRIES, retries);
      run_fatal(job, "third column");
      if (tbmem_rd32(job.d.s_addr + 20) < 1)
        fail("the third column went fatal without its witness run (status word 5 is 0)");
      expect_map("after the third column", (64'd1 << col_a) | (64'd1 << col_b));
    end
    restart();

    // A lane mismatch on every tile end cannot be located
    $display("[tb] %0d: lane mismatch on every tile end", top.cycles);
    top.lane_bad_left = -1;
    begin
      mld_job job = make_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, 30, dcols, 30);
      run_fatal(job, "unlocatable fault");
      if (tbmem_written_bytes(job.d.c_addr, job.d.c_addr + c_bytes(job.d)) != 0)
        fail("a tile that never passed was written");
      if (top.lane_bad_hits < 2) fail($sformatf("only %0d tile ends forced", top.lane_bad_hits));
    end
    restart();

    // Two faults among the wide columns
    $display("[tb] %0d: wide columns %0d and %0d", top.cycles, dcols, dcols + 2);
    stuck(dcols, 5, 1);
    sb_fault_stuck_from(dcols, 5, 1, 0);
    begin
      mld_job job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 64, 2 * dcols + 3, 40);
      run_faulty(job, 4);
      if (model_map(job) != 64'd1 << dcols) fail($sformatf("the model commits 0x%0h", model_map(job)));
    end
    expect_map("after the checksum column", 64'd1 << dcols);
    stuck(dcols + 2, 20, 1);
    sb_fault_stuck(dcols + 2, 20, 1);
    begin
      mld_job job = make_gemm(FMT_E4M3, FMT_E5M2, OFMT_FP32, 48, 3 * dcols, 64, GEN_RANDOM, 100);
      run_faulty(job, 4);
    end
    expect_map("after the checksum column and the spare", (64'd1 << dcols) | (64'd1 << (dcols + 2)));
    reg_expect("CNT_REPAIRS after two wide columns", REG_CNT_REPAIRS, 2);
    stuck_clear();
    sb_fault_clear();
    wait_cycles(2);
    clear_repairs();

    // A fault in the spare after a remap
    $display("[tb] %0d: data column %0d, then the spare", top.cycles, col_b);
    stuck(col_b, 5, 1);
    sb_fault_stuck_from(col_b, 5, 1, 0);
    begin
      mld_job job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 48, 2 * dcols, 64);
      run_faulty(job, 4);
    end
    stuck(dcols + 2, 5, 1);
    sb_fault_stuck(dcols + 2, 5, 1);
    begin
      mld_job job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT8, 48, 2 * dcols + 1, 48);
      run_faulty(job, 4);
      if (model_map(job) != ((64'd1 << col_b) | (64'd1 << (dcols + 2))))
        fail($sformatf("the model commits 0x%0h", model_map(job)));
    end
    expect_map("after a data column and the spare", (64'd1 << col_b) | (64'd1 << (dcols + 2)));
    stuck_clear();
    sb_fault_clear();
    wait_cycles(2);
    clear_repairs();
  endtask

  // Infinities, accumulator overflow and cancelling sums never cause a retry or a repair
  task test_ugly();
    int formats[3] = '{FMT_BF16, FMT_E4M3, FMT_E5M2};
    int sixty_four[4] = '{0, 32'h68, 32'h54, 32'h4280};
    int exceptions = 0;
    top.budget = 8_000_000;
    start_test();
    mem.set_random(90, 5, 1);
    clear_repairs();

    foreach (formats[f]) begin
      int fmt = formats[f];
      // E4M3 has no infinity, so its infinities come from a BF16 partner
      int inf_fmt = fmt == FMT_E4M3 ? FMT_BF16 : fmt;
      int inf_code = inf_fmt == FMT_BF16 ? 32'h7F80 : 32'h7C;
      for (int c = 0; c < 6; c++) begin
        mld_job job;
        string what;
        int m = 64;
        int n = dcols + 8;
        int k = 96;
        case (c)
          0: begin
            what = "infinity in A";
            job = make_gemm(inf_fmt, fmt, OFMT_FP32, m, n, k, GEN_RANDOM, 100, GEN_RANDOM, 1);
            tbgen_element(job.d.a_addr, inf_fmt, m, 7, 11, inf_code);
            tbgen_element(job.d.a_addr, inf_fmt, m, 40, 70, inf_code | (inf_fmt == FMT_BF16 ? 32'h8000 : 32'h80));
          end
          1: begin
            what = "infinity in B";
            job = make_gemm(fmt, inf_fmt, OFMT_FP32, m, n, k, GEN_RANDOM, 1, GEN_RANDOM, 100);
            tbgen_element(job.d.b_addr, inf_fmt, k, 5, 3, inf_code);
            tbgen_element(job.d.b_addr, inf_fmt, k, 90, dcols + 2, inf_code);
          end
          2, 3: begin
            // Meet a B column of 2^120 with an A row of 64, so every product is finite and the sum is not
            what = c == 2 ? "FP32 accumulator overflow" : "accumulator overflow with BF16 output";
            job = make_gemm(fmt, FMT_BF16, c == 2 ? OFMT_FP32 : OFMT_BF16, m, n, k, GEN_RANDOM, 100,
                            GEN_RANDOM, 1);
            for (int kk = 0; kk < k; kk++) begin
              tbgen_element(job.d.b_addr, FMT_BF16, k, kk, 6, 32'h7B80);
              tbgen_element(job.d.a_addr, fmt, m, 3, kk, sixty_four[fmt]);
            end
          end
          4: begin
            what = "cancelling column sums in (-1,1)";
            job = make_gemm(fmt, fmt, OFMT_FP32, m, n, k, GEN_CANCEL, 1, GEN_RANDOM, 1);
          end
          default: begin
            what = "cancelling column sums in (-100,100)";
            job = make_gemm(fmt, fmt, OFMT_FP32, m, n, k, GEN_CANCEL, 100, GEN_CANCEL, 100);
          end
        endcase
        $display("[tb] %0d: format %0d, %s", top.cycles, fmt, what);
        run_job(job);
        exceptions += tbmem_rd32(job.d.s_addr + 24);
        $display("[tb] %0d: %s: %0d data exceptions, %0d retries", top.cycles, what,
                 tbmem_rd32(job.d.s_addr + 24), tbmem_rd32(job.d.s_addr + 20));
        if (tbmem_rd32(job.d.s_addr + 20) != 0) fail($sformatf("%s: status reports a retry", what));
        expect_recovery(what, 0, 0, 0, 0);
      end
    end
    reg_expect("CNT_DATAEXC", REG_CNT_DATAEXC, exceptions);
  endtask

  // A double-bit error in an A, B, parameter or staging read ends the job before any store
  task test_poison();
    string clients[4] = '{"A", "B", "parameter", "staging"};
    top.budget = 3_000_000;
    start_test();
    mem.set_random(90, 5, 1);

    foreach (clients[i]) begin
      mld_job job;
      longint written;
      if (i == 2) job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT8, 24, dcols, 40);
      else job = make_gemm(FMT_BF16, FMT_BF16, i == 3 ? OFMT_BF16 : OFMT_FP32, 24, dcols, 40);
      $display("[tb] %0d: poisoned %s read", top.cycles, clients[i]);

      // A staging burst with poison is never sent, so its announced beats cannot all be counted
      if (i == 3) allow_alarms = 1;
      top.poison_hits = 0;
      top.poison_skip = 0;
      top.poison_client = i + 1;
      job.expect_code = ERR_POISON;
      job.outputs_free = 1;
      run_job(job);
      if (top.poison_hits != 1) fail($sformatf("%s read: the poison was never forced", clients[i]));
      top.poison_client = 0;
      written = tbmem_written_bytes(job.d.c_addr, job.d.c_addr + c_bytes(job.d));
      if (written != 0) fail($sformatf("%s read: %0d bytes of the poisoned tile were written", clients[i], written));
      reg_expect("CNT_RETRIES after poison", REG_CNT_RETRIES, 0);
      if (top.fatal_seen || (i < 3 && top.nonfatal_seen))
        fail($sformatf("%s read: alarm raised (fatal %b, non-fatal %b)", clients[i], top.fatal_seen,
                       top.nonfatal_seen));

      // Check that the next job runs normally
      run_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 20, 12, 24, GEN_RANDOM, 1, GEN_RANDOM, 1);
    end
  endtask

  // A store beat that never reached memory ends the job with STCOUNT and no retry
  task test_stcount();
    logic [31:0] data;
    mld_job job;
    top.budget = 2_000_000;
    start_test();
    allow_alarms = 1;
    clear_repairs();

    job = make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 40, dcols, 32);
    job.expect_code = ERR_STCOUNT;
    job.outputs_free = 1;
    top.w_drop_skip = 3;
    run_job(job);
    if (top.w_drops != 1) fail("no W beat was dropped");
    $display("[tb] %0d: %0d of %0d C bytes written", top.cycles, tbmem_written_bytes(job.d.c_addr,
             job.d.c_addr + c_bytes(job.d)), c_bytes(job.d));
    if (tbmem_rd32(job.d.s_addr + 20) != 0) fail("status reports a retry after the dropped beat");
    reg_expect("CNT_RETRIES after the dropped beat", REG_CNT_RETRIES, 0);
    wait_cycles(4);
    if (top.alarm_nonfatal !== 1'b1) fail("no non-fatal alarm for the dropped beat");
    if (top.alarm_fatal !== 1'b0) fail("fatal alarm for a dropped beat");
    reg_read(REG_SAF_CAUSE, data);
    expect_eq("SAF_CAUSE", data[7:0], 8'h10);
    expect_eq("alarm_cause", top.alarm_cause, 8'h10);

    // Check that the next job runs normally
    run_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 24, dcols + 3, 40, GEN_RANDOM, 1, GEN_RANDOM, 1);
  endtask

  // A post-processor lane mismatch under raw FP32 output gives one plain retry
  task test_lane_mismatch();
    mld_job job;
    top.budget = 3_000_000;
    start_test();
    mem.set_random(80, 10, 1);
    clear_repairs();

    job = make_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, 128, 3 * dcols, 64, GEN_RANDOM, 100);
    top.lane_bad_hits = 0;
    top.lane_bad_left = 1;
    top.tiles_clear();
    run_job_retried(job, 1);
    if (top.lane_bad_hits != 1) fail("no tile end was forced");
    if (top.reruns_seen != 1) fail($sformatf("%0d reruns issued, expected 1", top.reruns_seen));
    expect_recovery("after the lane mismatch", 1, 1, 0, 0);
  endtask

  // Run a job on which the testbench forces a number of plain retries the model does not know
  task run_job_retried(mld_job job, int extra);
    int seen;
    // Leave the retries and the counts of word 3 to the design, because the model does not see the fault
    job.unchecked_words |= (1 << 5) | (1 << 3);
    submit(job);
    wait_idle();
    seen = tbmem_rd32(job.d.s_addr + 20);
    expect_eq("status word 5 (retries)", seen, job.st[5] + extra);
    sb_expect_status(job.handle, 5, seen);
    check_job(job);
  endtask

  // Short passes: 30x96x30 and back-to-back 60x60 BF16 tiles
  task test_small_tiles();
    mld_job first;
    mld_job second;
    top.budget = 3_000_000;
    start_test();
    mem.set_random(90, 5, 1);

    $display("[tb] %0d: M 30, K 96, N 30", top.cycles);
    run_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, 30, 30, 96, GEN_RANDOM, 1, GEN_RANDOM, 1);
    run_gemm(FMT_BF16, FMT_BF16, OFMT_BF16, 30, 30, 96, GEN_RANDOM, 100, GEN_RANDOM, 1);

    $display("[tb] %0d: back-to-back 60x60 jobs", top.cycles);
    for (int round = 0; round < 2; round++) begin
      first = make_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, 60, 60, 60, GEN_RANDOM, 1, GEN_RANDOM, 100);
      second = make_gemm(FMT_BF16, FMT_BF16, round == 0 ? OFMT_FP32 : OFMT_BF16, 60, 60, 60, GEN_RANDOM, 100,
                         GEN_CANCEL, 1);
      submit(first, 0);
      submit(second, 1);
      wait_idle();
      check_job(first);
      check_job(second);
    end
    reg_expect("CNT_RETRIES", REG_CNT_RETRIES, 0);
    reg_expect("CNT_DATAEXC", REG_CNT_DATAEXC, 0);
  endtask

  virtual task run_test(string name);
    case (name)
      "smoke_2x2": test_smoke_2x2();
      "gemm_int8": test_gemm_int8();
      "gemm_bf16": test_gemm_bf16();
      "gemm_fp8": test_gemm_fp8();
      "nan_a": test_nan_a();
      "faultmap": test_faultmap();
      "desc_errors": test_desc_errors();
      "bus_errors": test_bus_errors();
      "reset": test_reset();
      "ring": test_ring();
      "perf_256": test_perf_256();
      "repair": test_repair();
      "repair_cost": mld_top_rcv::run(this, name);
      "rcv_paths": mld_top_rcv::run(this, name);
      "rcv_spare_bit5": mld_top_rcv::run(this, name);
      "conv_pad_pass": mld_top_rcv::run(this, name);
      "repair_columns": test_repair_columns();
      "ugly": test_ugly();
      "poison": test_poison();
      "stcount": test_stcount();
      "lane_mismatch": test_lane_mismatch();
      "small_tiles": test_small_tiles();
      "conv_small": mld_top_conv::run(this, name);
      "conv_inf_pad": mld_top_conv::run(this, name);
      "conv_full_int8": mld_top_conv::run(this, name);
      "conv_full_bf16": mld_top_conv::run(this, name);
      "conv_full_fp8": mld_top_conv::run(this, name);
      "dw": mld_top_conv::run(this, name);
      "pool": mld_top_conv::run(this, name);
      "desc_window": mld_top_conv::run(this, name);
      "residual": mld_top_conv::run(this, name);
      "residual_fault": mld_top_conv::run(this, name);
      "dw_lane_fault": mld_top_conv::run(this, name);
      "pool_lane_fault": mld_top_conv::run(this, name);
      "saf_force": test_saf_force(this);
      "tiny_products": mld_top_review::run(this, name);
      "transient_cost": mld_top_rcv::run(this, name);
      "raw_perf": mld_top_review::run(this, name);
      "fmap_n256": mld_top_review::run(this, name);
      "two_columns": mld_top_corner::run(this, name);
      "reset_recover": mld_top_corner::run(this, name);
      "count_jobs": mld_top_count::run(this, name);
      "scrub_poison": mld_top_count::run(this, name);
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $fatal(1, "unknown test");
      end
    endcase
  endtask

endclass
