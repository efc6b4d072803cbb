// Job counters and scrubber poison

import "DPI-C" function void sb_fault_flip_tile(
  input int pcol,
  input int bit_index,
  input int rows,
  input int tile
);

class mld_top_count;
  localparam logic [11:0] RegFailLane = 12'h098;
  localparam int FlipCol = 5;
  localparam int FlipBit = 20;
  localparam int FlipRows = 4;
  localparam int StuckCol = 1;
  localparam int StuckBit = 5;

  mld_top_tests env;

  function new(mld_top_tests env);
    this.env = env;
  endfunction

  static task run(mld_top_tests env, string name);
    mld_top_count tests = new(env);
    tests.run_named(name);
  endtask

  function int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  task show_record(mld_job job);
    $display("[tb] %0d: job %0d record: word 3 0x%08h, %0d tiles, %0d retries, %0d data exceptions, %0d corrections",
             env.top.cycles, job.index, tbmem_rd32(job.d.s_addr + 12), tbmem_rd32(job.d.s_addr + 16),
             tbmem_rd32(job.d.s_addr + 20), tbmem_rd32(job.d.s_addr + 24), tbmem_rd32(job.d.s_addr + 28));
  endtask

  // A transient in the last tile of one job while the next has started, a stuck column first seen in
  // the next job and a corrected scratchpad word in its operands
  task test_count_jobs();
    mld_job first;
    mld_job second;
    int tiles;
    int seen;
    int retries;
    int transient;
    int repairs;
    int ecc;
    int ecc_before;
    env.top.budget = 3_000_000;
    env.start_test();
    env.mem.set_random(90, 5, 1);
    env.clear_repairs();
    env.reg_value(REG_CNT_ECC, ecc_before);

    // Predict the first job with the flip on its last tile
    first = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 64, 2 * env.dcols, 56);
    tiles = ceil_div(first.d.m, env.tile_height(first.d)) * 2;
    sb_fault_flip_tile(FlipCol, FlipBit, FlipRows, tiles - 1);
    first.unchecked_words |= 1 << 5;
    env.submit(first, 0);
    sb_fault_clear();
    if (first.st[4] != tiles) env.fail($sformatf("the model releases %0d tiles, expected %0d", first.st[4], tiles));
    if (first.st[10] != 1 || first.st[5] != 1)
      env.fail($sformatf("the model predicts %0d transients and %0d retries for the first job", first.st[10],
                         first.st[5]));

    // Predict the second job with the stuck column on every row
    second = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 40, 2 * env.dcols, 48);
    sb_fault_stuck(StuckCol, StuckBit, 1);
    second.unchecked_words |= (1 << 5) | (1 << 7);
    env.submit(second, 0);
    sb_fault_clear();
    if (second.st[11] != 1) env.fail($sformatf("the model commits %0d columns in the second job", second.st[11]));
    $display("[tb] %0d: model: job %0d %0d retries %0d transients, job %0d %0d retries %0d repairs",
             env.top.cycles, first.index, first.st[5], first.st[10], second.index, second.st[5], second.st[11]);

    // Arm the faults by job tag and ring once for both jobs
    env.top.fault_col = FlipCol;
    env.top.fault_bit = FlipBit;
    env.top.fault_rows_left = FlipRows;
    env.top.fault_from_mode = 2;
    env.top.fault_from_tag = first.index % 2;
    env.top.fault_from_tile = tiles - 1;
    env.top.stuck_from_col = StuckCol;
    env.top.stuck_from_bit = StuckBit;
    env.top.stuck_from_tag = second.index % 2;
    env.top.stuck_hits = 0;
    env.top.spm_flip_bits = 1;
    env.top.spm_flips = 0;
    env.top.flip_write_half = second.index % 2;
    env.top.show_counts = 1;
    env.doorbell();
    env.wait_idle();
    if (env.top.fault_rows_left != 0) env.fail($sformatf("%0d flipped rows never came", env.top.fault_rows_left));
    if (env.top.stuck_hits == 0) env.fail("the stuck column never hit a row");
    $display("[tb] %0d: %0d rows of job %0d hit by the stuck column", env.top.cycles, env.top.stuck_hits,
             second.index);
    if (env.top.spm_flips != 1) env.fail("the scratchpad word was never flipped");
    env.top.fault_mode = 0;
    env.top.fault_from_mode = 1;
    env.top.fault_from_tag = -1;
    env.top.stuck_from_tag = -1;
    env.top.flip_write_half = -1;
    env.top.show_counts = 0;
    show_record(first);
    show_record(second);

    // Allow each tile issued before the commit one rerun on the new map, up to the slot count
    seen = tbmem_rd32(first.d.s_addr + 20);
    if (seen < first.st[5] || seen > first.st[5] + 4)
      env.fail($sformatf("job %0d: %0d retries, the model predicts %0d plus up to 4", first.index, seen,
                         first.st[5]));
    else sb_expect_status(first.handle, 5, seen);
    seen = tbmem_rd32(second.d.s_addr + 20);
    if (seen < second.st[5] || seen > second.st[5] + 4)
      env.fail($sformatf("job %0d: %0d retries, the model predicts %0d plus up to 4", second.index, seen,
                         second.st[5]));
    else sb_expect_status(second.handle, 5, seen);

    // The corrected word was read by the second job only
    ecc = tbmem_rd32(second.d.s_addr + 28);
    if (ecc < 1) env.fail($sformatf("job %0d counts no corrected word", second.index));
    else sb_expect_status(second.handle, 7, ecc);
    env.check_job(first);
    env.check_job(second);

    // The registers count for every job
    retries = tbmem_rd32(first.d.s_addr + 20) + seen;
    env.reg_value(REG_CNT_RETRIES, seen);
    env.expect_eq("CNT_RETRIES against both records", seen, retries);
    transient = first.st[10] + second.st[10];
    repairs = first.st[11] + second.st[11];
    env.reg_expect("CNT_TRANSIENT", REG_CNT_TRANSIENT, transient);
    env.reg_expect("CNT_REPAIRS", REG_CNT_REPAIRS, repairs);
    env.reg_value(REG_CNT_ECC, seen);
    if (seen - ecc_before < ecc)
      env.fail($sformatf("CNT_ECC grew by %0d, below the %0d of the record", seen - ecc_before, ecc));
    env.reg_expect("FAIL_LANE", RegFailLane, 0);

    // Correct one accumulator word of the second of two more jobs, which must count it alone
    begin
      mld_job third = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 40, 2 * env.dcols, 64);
      mld_job fourth = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 40, 2 * env.dcols, 64);
      env.reg_value(REG_CNT_ECC, ecc_before);
      env.submit(third, 0);
      fourth.unchecked_words |= 1 << 7;
      env.submit(fourth, 0);
      env.top.acc_flip_tag = fourth.index % 2;
      env.top.acc_flip_skip = 5;
      env.top.acc_flips = 0;
      env.top.show_counts = 1;
      env.doorbell();
      env.wait_idle();
      env.top.show_counts = 0;
      env.top.acc_flip_tag = -1;
      show_record(third);
      show_record(fourth);
      if (env.top.acc_flips != 1) env.fail("the accumulator word was never flipped");
      ecc = tbmem_rd32(fourth.d.s_addr + 28);
      env.expect_eq("corrections of the job with the accumulator flip", ecc, 1);
      sb_expect_status(fourth.handle, 7, ecc);
      env.check_job(third);
      env.check_job(fourth);
      env.reg_value(REG_CNT_ECC, seen);
      env.expect_eq("CNT_ECC growth over the two jobs", seen - ecc_before, 1);
    end

    // Run a clean job on the repaired map
    env.stuck_clear();
    env.wait_cycles(2);
    begin
      mld_job clean = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 24, env.dcols + 3, 40);
      env.run_job(clean);
    end
    env.clear_repairs();
  endtask

  // A double-bit error in a word of a running job's operand buffer, read by the feed before the
  // scrubber reaches it, or reached by the scrubber first
  task run_scrub_poison(bit scrubber_first);
    mld_job job;
    int half;
    int errs;
    longint err_addr;
    int half_words = env.spm_kib * 32;
    string how = scrubber_first ? "scrubber first" : "feed first";
    job = env.make_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, 48, 2 * env.dcols, 64);
    half = env.ring_head % 2;

    // Wait for the scrubber to stand early in the next job's half, where its loads land
    if (scrubber_first) begin
      while ((env.top.scrub_word >= half_words) != (half == 1) || env.top.scrub_word % half_words < 32 ||
             env.top.scrub_word % half_words >= 320)
        env.wait_cycles(64);
      $display("[tb] %0d: scrubber at word %0d, job tag %0d", env.top.cycles, env.top.scrub_word, half);
    end

    // Break the first loaded word, or the first one just in front of the scrubber
    job.expect_code = ERR_POISON;
    job.outputs_free = 1;
    env.top.spm_flip_bits = 2;
    env.top.spm_flips = 0;
    env.top.flip_ahead = scrubber_first ? 4 : 0;
    env.top.flip_write_half = half;
    errs = env.top.spm_job_errs;
    env.submit(job);
    env.wait_idle();
    env.top.flip_write_half = -1;
    env.top.flip_ahead = 0;
    if (env.top.spm_flips != 1) env.fail($sformatf("%s: the scratchpad word was never flipped", how));
    err_addr = tbmem_rd32(job.d.s_addr + 8);
    $display("[tb] %0d: %s: job %0d error address 0x%05h, flipped word 0x%05h, %0d scrubber reports",
             env.top.cycles, how, job.index, err_addr, env.top.spm_flip_last, env.top.spm_job_errs - errs);
    env.expect_eq("error address", err_addr, env.top.spm_flip_last);
    if (scrubber_first && env.top.spm_job_errs == errs) env.fail("the scrubber never reported the word");
    env.check_job(job);
    if (env.top.fatal_seen || env.top.nonfatal_seen)
      env.fail($sformatf("%s: alarm raised for a word of a running job (fatal %b, non-fatal %b)", how,
                         env.top.fatal_seen, env.top.nonfatal_seen));

    // Flip the bits back, because the scrubber raises the non-fatal alarm for a broken word that
    // no job owns, and the alarm holds until reset
    env.top.spm_flip_addr = env.top.spm_flip_last;
    env.wait_cycles(2);

    // Run the next job bit-exact
    env.run_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 20, 12, 24, GEN_RANDOM, 1, GEN_RANDOM, 1);
  endtask

  task test_scrub_poison();
    env.top.budget = 4_000_000;
    env.start_test();
    env.mem.set_random(90, 5, 1);

    // The broken word stays in the scratchpad after its job, so a later sweep may report it with no owner
    env.allow_alarms = 1;
    run_scrub_poison(0);
    run_scrub_poison(1);
  endtask

  task run_named(string name);
    case (name)
      "count_jobs": test_count_jobs();
      "scrub_poison": test_scrub_poison();
      default: env.fail($sformatf("unknown count test %s", name));
    endcase
  endtask
endclass
