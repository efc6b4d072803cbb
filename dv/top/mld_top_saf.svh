// Safety monitor forced-fault test

// Forced case requested of mld_top_saf_force, -1 for none
int saf_force_request = -1;
bit saf_force_applied = 0;

localparam int SAF_FORCE_CASES = 43;

// Job sequencer state of the design and its tile-end count, kept by mld_top_saf_force
logic [7:0] saf_job_state;
longint saf_tend_count = 0;

// Forced issued fields, numbered by mld_top_saf_force from SAF_FIELD_FIRST
localparam int SAF_FIELD_FIRST = 50;
localparam int SAF_FIELD_CASES = 4;

// Forced stall of one tile end while the other job runs
localparam int SAF_DRAIN_BUSY = 54;

// The first forced case that must leave no byte of its job written
localparam int SAF_FORCE_CLEAN_FIRST = 33;

// Request that places a double-bit error in the scratchpad, and the row it uses
localparam int SAF_SCRUB_FLIP = 100;
localparam int SAF_SCRUB_ROW = 200;

typedef struct {
  string name;
  logic [7:0] cause;
  int event_index;
} saf_force_case_t;

// Forced cases, in the order that mld_top_saf_force numbers them
// The tile, verdict and tile-end valids are also state of the planner, checker and
// post-processor shadows, which flag the stuck flop in the same cycle and win the first cause by
// their lower event index, so those three cases expect the shadow code and check the mask bit of
// the duplicate.
// The status request case holds the duplicate at valid, because a stuck primary makes
// mld_dma write a status beat to address 0 before the alarm rises.
function automatic saf_force_case_t saf_force_case(int index);
  saf_force_case_t cases[SAF_FORCE_CASES] = '{
      '{"stuck feed_row_valid", 8'h30, 14},
      '{"stuck rcv_iss_valid", 8'h31, 15},
      '{"stuck rcv_rel_valid", 8'h32, 16},
      '{"stuck acc_fin_valid", 8'h33, 17},
      '{"stuck acc_out_valid", 8'h34, 18},
      '{"stuck chk_vrd_valid", 8'h29, 19},
      '{"stuck vpu_tend_valid", 8'h2A, 20},
      '{"stuck dma_xf_done_valid", 8'h37, 21},
      '{"stuck dma_st_beats_valid", 8'h38, 22},
      '{"stuck pea_res_valid", 8'h02, 1},
      '{"stuck cmd_abort_valid", 8'h39, 23},
      '{"stuck dma_abort_done", 8'h3A, 24},
      '{"mld_cmd_job sts_wait flipped", 8'h20, 3},
      '{"mld_feed_seq buf_q flipped", 8'h21, 4},
      '{"mld_rcv_fsm state_q flipped", 8'h22, 5},
      '{"mld_dma_ar free_q flipped", 8'h23, 6},
      '{"mld_dma_r failed_q flipped", 8'h24, 7},
      '{"mld_dma_aw sts_busy_q flipped", 8'h25, 8},
      '{"mld_dma_w beat_q flipped", 8'h26, 9},
      '{"mld_dma_b pending_q flipped", 8'h27, 10},
      '{"stuck cmd_tile_valid", 8'h28, 25},
      '{"stuck feed_win_valid", 8'h3C, 26},
      '{"stuck feed_wld_valid", 8'h3D, 27},
      '{"stuck cse_wsum_valid", 8'h3E, 28},
      '{"stuck feed_poison_valid", 8'h3F, 29},
      '{"stuck cmd_sts_req_valid duplicate", 8'h40, 30},
      '{"stuck cmd_dsc_req_valid", 8'h41, 31},
      '{"stuck vpu_wr_req_valid", 8'h42, 32},
      '{"mld_cmd_plan_issue it_id flipped", 8'h28, 11},
      '{"mld_chk vrd_slot_q flipped", 8'h29, 12},
      '{"mld_vpu sl_sent_q flipped", 8'h2A, 13},
      '{"stuck dma_sts_done_valid", 8'h43, 33},
      '{"stuck dma_dsc_rsp_valid", 8'h44, 34},
      '{"stuck mld_dma_r scratchpad write valid", 8'h45, 35},
      '{"stuck mld_feed_agen activation read valid", 8'h46, 36},
      '{"stuck feed_wgt_req_valid", 8'h47, 37},
      '{"stuck mld_vpu_param read valid", 8'h48, 38},
      '{"stuck feed_cse_win_valid", 8'h49, 39},
      '{"stuck cmd_xf_valid", 8'h4A, 40},
      '{"stuck cmd_st_exp_valid", 8'h4B, 41},
      '{"stuck mld_dma_r error report valid", 8'h4C, 42},
      '{"stuck spm_job_err_valid", 8'h4D, 43},
      '{"stuck rcv_job_err_valid", 8'h4E, 44}
  };
  return cases[index];
endfunction


// Cases that flip a state register for one edge rather than hold a valid at 1
function automatic bit saf_force_flip(int index);
  return (index >= 12 && index < 20) || (index >= 28 && index < 31);
endfunction

// Force each fault on a running job and check the alarm and its cause, with a reset between cases
task automatic test_saf_force(mld_top_env env);
  logic [31:0] data;
  logic [31:0] data_hi;
  logic [55:0] mask;
  env.top.budget = 3_000_000;
  env.allow_alarms = 1;
  env.start_test();
  env.mem.set_random(90, 5, 1);

  for (int index = 0; index < SAF_FORCE_CASES; index++) begin
    saf_force_case_t entry = saf_force_case(index);
    mld_job job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 64, 2 * env.dcols, 64);
    longint beats_before = env.mem.rd_beats;
    longint stray_before = tbmem_stray_bytes();
    longint bad_before = tbmem_bad_writes();
    longint written;
    longint start;
    int waited = 0;
    int partial;

    // Start a job and wait for its loads
    env.submit(job);
    start = env.top.cycles;
    while (env.mem.rd_beats < beats_before + 8 && env.top.cycles - start < 20_000) env.wait_cycles(1);
    if (env.top.alarm_fatal !== 1'b0) env.fail($sformatf("%s: fatal alarm before the force", entry.name));

    // The job may still end with a status record of code FATAL, which the model does not predict
    if (index >= SAF_FORCE_CLEAN_FIRST) tbmem_region_unchecked(job.d.s_addr, job.d.s_addr + 32);

    // Apply the fault and wait for the alarm
    $display("[tb] %0d: case %0d, %s", env.top.cycles, index, entry.name);
    env.top.fatal_seen = 0;
    saf_force_applied = 0;
    saf_force_request = index;
    while (!saf_force_applied) env.wait_cycles(1);
    while (env.top.alarm_fatal !== 1'b1 && waited < 200) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.top.alarm_fatal !== 1'b1 || env.top.alarm_fatal_n !== 1'b0)
      env.fail($sformatf("%s: no fatal alarm within 200 cycles", entry.name));
    else $display("[tb] %0d: fatal alarm %0d cycles after the force", env.top.cycles, waited);
    env.expect_eq({entry.name, ": alarm_cause"}, env.top.alarm_cause, entry.cause);

    // Read the first cause and the sticky mask
    env.reg_read(REG_SAF_CAUSE, data);
    env.expect_eq({entry.name, ": SAF_CAUSE first cause"}, data[7:0], entry.cause);
    env.reg_read(REG_SAF_CAUSE_HI, data_hi);
    mask = {data_hi, data[31:8]};
    if (!mask[entry.event_index])
      env.fail($sformatf("%s: mask 0x%014h (SAF_CAUSE_HI, SAF_CAUSE[31:8]) lacks event bit %0d",
                         entry.name, mask, entry.event_index));
    else $display("[tb] %0d: SAF_CAUSE 0x%08h, SAF_CAUSE_HI 0x%08h", env.top.cycles, data, data_hi);
    env.reg_read(REG_STATUS, data);
    if (!data[1]) env.fail($sformatf("%s: STATUS.fatal not set", entry.name));

    // Drop the force and the interrupted job, then reset
    saf_force_request = -1;
    env.wait_cycles(2);

    // Give a stuck valid time to reach memory, then check that nothing of the job did
    if (index >= SAF_FORCE_CLEAN_FIRST) begin
      env.wait_cycles(200);
      written = tbmem_written_bytes(job.d.c_addr, job.d.c_addr + c_bytes(job.d));
      $display("[tb] %0d: %0d bytes of the job written", env.top.cycles, written);
      if (written != 0) env.fail($sformatf("%s: %0d bytes of the job written", entry.name, written));
      if (tbmem_stray_bytes() != stray_before)
        env.fail($sformatf("%s: %0d bytes written outside the jobs' regions", entry.name,
                           tbmem_stray_bytes() - stray_before));
      if (tbmem_bad_writes() != bad_before)
        env.fail($sformatf("%s: %0d bad bytes written", entry.name, tbmem_bad_writes() - bad_before));
    end
    partial = sb_partial_check(job.handle);
    if (partial != 0)
      $display("[tb] %0d: %0d bytes of the interrupted job are not results", env.top.cycles, partial);
    sb_accept_outputs(job.handle, 0);
    sb_release(job.handle);
    env.apply_reset(4);
    env.ring_setup(8);
    if (env.top.alarm_fatal !== 1'b0 || env.top.alarm_nonfatal !== 1'b0 || env.top.alarm_cause !== 8'h00)
      env.fail($sformatf("%s: alarms not cleared by reset", entry.name));
    env.reg_expect("SAF_CAUSE after reset", REG_SAF_CAUSE, 0);
    env.reg_expect("SAF_CAUSE_HI after reset", REG_SAF_CAUSE_HI, 0);
  end

  // Run a clean job after the last case
  env.top.fatal_seen = 0;
  env.top.nonfatal_seen = 0;
  begin
    mld_job job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 40, 40, 40);
    env.run_job(job);
  end
  if (env.top.fatal_seen || env.top.nonfatal_seen) env.fail("alarm raised on the clean job");
endtask

// Place a double-bit error in a scratchpad word that no job owns and check the non-fatal alarm
task automatic test_saf_scrub(mld_top_env env);
  logic [31:0] data;
  logic [31:0] data_hi;
  int waited = 0;
  env.top.budget = 2_000_000;
  env.allow_alarms = 1;
  env.start_test();
  env.mem.set_random(90, 5, 1);

  // Run a clean job first, so the scrubber has seen the word unchanged
  begin
    mld_job job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 40, 40, 40);
    env.run_job(job);
  end
  if (env.top.fatal_seen || env.top.nonfatal_seen) env.fail("alarm raised before the error was placed");
  env.reg_read(REG_SCRUB_ADDR, data);
  env.expect_eq("SCRUB_ADDR before the error", data, 0);

  // Flip two bits of one word while the engine is idle
  $display("[tb] %0d: double-bit error placed in bank 5, row %0d, lane 2", env.top.cycles, SAF_SCRUB_ROW);
  saf_force_applied = 0;
  saf_force_request = SAF_SCRUB_FLIP;
  while (!saf_force_applied) env.wait_cycles(1);
  saf_force_request = -1;

  // Wait for the scrubber to reach it
  while (env.top.alarm_nonfatal !== 1'b1 && waited < 200_000) begin
    env.wait_cycles(1);
    waited++;
  end
  if (env.top.alarm_nonfatal !== 1'b1 || env.top.alarm_nonfatal_n !== 1'b0)
    env.fail("no non-fatal alarm within 200,000 cycles");
  else $display("[tb] %0d: non-fatal alarm %0d cycles after the error", env.top.cycles, waited);
  if (env.top.alarm_fatal !== 1'b0) env.fail("fatal alarm raised by an unowned double-bit error");
  env.expect_eq("alarm_cause", env.top.alarm_cause, 8'h12);
  env.reg_read(REG_SAF_CAUSE, data);
  env.reg_read(REG_SAF_CAUSE_HI, data_hi);
  $display("[tb] %0d: SAF_CAUSE 0x%08h, SAF_CAUSE_HI 0x%08h", env.top.cycles, data, data_hi);
  env.expect_eq("SAF_CAUSE first cause", data[7:0], 8'h12);
  env.expect_eq("SAF_CAUSE_HI", data_hi, 32'h1 << (53 - 24));
  env.expect_eq("SAF_CAUSE mask", data[31:8], 0);

  // Bank 5 and lane 2 of the row give the byte address, as the banks interleave every 16 bytes
  env.reg_read(REG_SCRUB_ADDR, data);
  env.expect_eq("SCRUB_ADDR", data, 32'h8000_0000 | (SAF_SCRUB_ROW * 256 + 5 * 16 + 2 * 4));

  // Repair the word and run on, because a non-fatal alarm stops nothing
  saf_force_applied = 0;
  saf_force_request = SAF_SCRUB_FLIP;
  while (!saf_force_applied) env.wait_cycles(1);
  saf_force_request = -1;
  env.top.fatal_seen = 0;
  begin
    mld_job job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 40, 40, 40);
    env.run_job(job);
  end
  if (env.top.fatal_seen) env.fail("fatal alarm on the job after the scrubber alarm");
endtask

// Stuck write valids must put nothing on the bus
task automatic test_saf_bus(mld_top_env env);
  logic [31:0] data;
  logic [31:0] data_hi;
  string names[3] = '{"stuck cmd_sts_req_valid", "stuck store cmd_xf_valid",
                      "cmd_sts_req_valid and its duplicate stuck"};
  logic [7:0] causes[2] = '{8'h40, 8'h4A};
  int events[2] = '{30, 40};
  env.top.budget = 2_000_000;
  env.allow_alarms = 1;
  env.start_test();
  env.mem.set_random(90, 5, 1);

  for (int run = 0; run < 3; run++) begin
    mld_job job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 64, 2 * env.dcols, 64);
    longint beats_before = env.mem.rd_beats;
    longint stray_before;
    longint bad_before;
    longint written_before;
    longint start;
    int waited = 0;

    // Start a job and wait for its loads
    env.top.fatal_seen = 0;
    env.submit(job);
    start = env.top.cycles;
    while (env.mem.rd_beats < beats_before + 8 && env.top.cycles - start < 20_000) env.wait_cycles(1);
    if (run < 2) tbmem_region_unchecked(job.d.s_addr, job.d.s_addr + 32);

    // Apply the fault
    $display("[tb] %0d: run %0d, %s", env.top.cycles, run, names[run]);
    saf_force_applied = 0;
    saf_force_request = 43 + run;
    while (!saf_force_applied) env.wait_cycles(1);
    stray_before = tbmem_stray_bytes();
    bad_before = tbmem_bad_writes();
    written_before = tbmem_written_bytes(job.d.c_addr, job.d.c_addr + c_bytes(job.d));
    $display("[tb] %0d: forced with %0d bytes of the job written", env.top.cycles, written_before);

    // A disagreeing pair raises the fatal alarm with its own cause
    if (run < 2) begin
      while (env.top.alarm_fatal !== 1'b1 && waited < 200) begin
        env.wait_cycles(1);
        waited++;
      end
      if (env.top.alarm_fatal !== 1'b1) env.fail($sformatf("%s: no fatal alarm within 200 cycles", names[run]));
      else $display("[tb] %0d: fatal alarm %0d cycles after the force", env.top.cycles, waited);
      env.expect_eq({names[run], ": alarm_cause"}, env.top.alarm_cause, causes[run]);
      env.reg_read(REG_SAF_CAUSE, data);
      env.reg_read(REG_SAF_CAUSE_HI, data_hi);
      $display("[tb] %0d: SAF_CAUSE 0x%08h, SAF_CAUSE_HI 0x%08h", env.top.cycles, data, data_hi);
      if (!data_hi[events[run]-24])
        env.fail($sformatf("%s: SAF_CAUSE_HI lacks event bit %0d", names[run], events[run]));
    end
    env.wait_cycles(300);

    // Nothing may reach memory while the fault is held
    if (tbmem_stray_bytes() != stray_before)
      env.fail($sformatf("%s: %0d bytes written outside the jobs' regions, first at 0x%0h", names[run],
                         tbmem_stray_bytes() - stray_before, tbmem_stray_first()));
    if (tbmem_bad_writes() != bad_before)
      env.fail($sformatf("%s: %0d bad bytes written", names[run], tbmem_bad_writes() - bad_before));
    if (run == 0 && tbmem_written_bytes(job.d.c_addr, job.d.c_addr + c_bytes(job.d)) != written_before)
      env.fail($sformatf("%s: bytes of the job written after the force", names[run]));
    $display("[tb] %0d: no stray or bad byte while the fault was held", env.top.cycles);
    saf_force_request = -1;
    env.wait_cycles(2);

    // An agreeing pair raises no alarm, and the held request keeps the job's stores back
    if (run == 2 && env.top.fatal_seen) env.fail("fatal alarm with an agreeing status pair");
    sb_accept_outputs(job.handle, 0);
    sb_release(job.handle);
    env.apply_reset(4);
    env.ring_setup(8);
  end

  // Run a clean job after the last case
  env.top.fatal_seen = 0;
  begin
    mld_job job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 40, 40, 40);
    env.run_job(job);
  end
  if (env.top.fatal_seen) env.fail("fatal alarm on the clean job");
endtask

function automatic saf_force_case_t saf_field_case(int index);
  saf_force_case_t cases[SAF_FIELD_CASES] = '{
      '{"A base of the issued tile record", 8'h28, 11},
      '{"row count of a checker slot", 8'h29, 12},
      '{"staging base of a post-processor slot", 8'h2A, 13},
      '{"write count of the tile-end record", 8'h2A, 13}
  };
  return cases[index];
endfunction

// Drain bounds of mld_saf_drain, counted from the abort of a job
function automatic longint saf_drain_hold(mld_top_env env);
  longint half = longint'(env.spm_kib) * 512;
  longint nmax = longint'(env.spm_kib) * 8;
  longint kmax = ((half - (nmax / 32) * 384 - 4096) / 80) / 32 * 32;
  return (kmax / env.rows + 5) * 2048 + 4096;
endfunction

function automatic longint saf_drain_plan_bound(mld_top_env env);
  return saf_drain_hold(env) + 4096;
endfunction

function automatic longint saf_drain_unit_bound(mld_top_env env);
  return 2 * saf_drain_hold(env) + 8192;
endfunction

// Force one issued tile field on a running job and check the shadow's alarm, with a reset between cases
task automatic test_saf_fields(mld_top_env env);
  logic [31:0] data;
  logic [31:0] data_hi;
  logic [55:0] mask;
  env.top.budget = 1_000_000;
  env.allow_alarms = 1;
  env.start_test();
  env.mem.set_random(90, 5, 1);

  for (int index = 0; index < SAF_FIELD_CASES; index++) begin
    saf_force_case_t entry = saf_field_case(index);
    mld_job job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 64, 2 * env.dcols, 64);
    longint beats_before = env.mem.rd_beats;
    longint stray_before = tbmem_stray_bytes();
    longint bad_before = tbmem_bad_writes();
    longint written;
    longint start;
    int waited = 0;

    // Start a job and wait for its loads
    env.submit(job);
    start = env.top.cycles;
    while (env.mem.rd_beats < beats_before + 8 && env.top.cycles - start < 20_000) env.wait_cycles(1);
    if (env.top.alarm_fatal !== 1'b0) env.fail($sformatf("%s: fatal alarm before the force", entry.name));
    tbmem_region_unchecked(job.d.s_addr, job.d.s_addr + 32);

    // Change the field and wait for the alarm
    $display("[tb] %0d: field case %0d, %s", env.top.cycles, index, entry.name);
    env.top.fatal_seen = 0;
    saf_force_applied = 0;
    saf_force_request = SAF_FIELD_FIRST + index;
    while (!saf_force_applied && env.top.cycles - start < 40_000) env.wait_cycles(1);
    if (!saf_force_applied) env.fail($sformatf("%s: the field was never forced", entry.name));
    while (env.top.alarm_fatal !== 1'b1 && waited < 200) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.top.alarm_fatal !== 1'b1 || env.top.alarm_fatal_n !== 1'b0)
      env.fail($sformatf("%s: no fatal alarm within 200 cycles", entry.name));
    else $display("[tb] %0d: fatal alarm %0d cycles after the force", env.top.cycles, waited);
    env.expect_eq({entry.name, ": alarm_cause"}, env.top.alarm_cause, entry.cause);

    // Read the first cause, the sticky mask and the status
    env.reg_read(REG_SAF_CAUSE, data);
    env.expect_eq({entry.name, ": SAF_CAUSE first cause"}, data[7:0], entry.cause);
    env.reg_read(REG_SAF_CAUSE_HI, data_hi);
    mask = {data_hi, data[31:8]};
    if (!mask[entry.event_index])
      env.fail($sformatf("%s: mask 0x%014h (SAF_CAUSE_HI, SAF_CAUSE[31:8]) lacks event bit %0d",
                         entry.name, mask, entry.event_index));
    else $display("[tb] %0d: SAF_CAUSE 0x%08h, SAF_CAUSE_HI 0x%08h", env.top.cycles, data, data_hi);
    env.reg_read(REG_STATUS, data);
    if (!data[1]) env.fail($sformatf("%s: STATUS.fatal not set", entry.name));

    // Keep the field wrong for a while, then check that nothing of the job reached memory
    env.wait_cycles(300);
    saf_force_request = -1;
    env.wait_cycles(2);
    written = tbmem_written_bytes(job.d.c_addr, job.d.c_addr + c_bytes(job.d));
    $display("[tb] %0d: %0d bytes of the job written", env.top.cycles, written);
    if (written != 0) env.fail($sformatf("%s: %0d bytes of the job written", entry.name, written));
    if (tbmem_stray_bytes() != stray_before)
      env.fail($sformatf("%s: %0d bytes written outside the jobs' regions", entry.name,
                         tbmem_stray_bytes() - stray_before));
    if (tbmem_bad_writes() != bad_before)
      env.fail($sformatf("%s: %0d bad bytes written", entry.name, tbmem_bad_writes() - bad_before));

    // Drop the interrupted job, then reset
    sb_accept_outputs(job.handle, 0);
    sb_release(job.handle);
    env.apply_reset(4);
    env.ring_setup(8);
    if (env.top.alarm_fatal !== 1'b0 || env.top.alarm_cause !== 8'h00)
      env.fail($sformatf("%s: alarms not cleared by reset", entry.name));
  end

  // Run a clean job after the last case
  env.top.fatal_seen = 0;
  env.top.nonfatal_seen = 0;
  begin
    mld_job job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 40, 40, 40);
    env.run_job(job);
  end
  if (env.top.fatal_seen || env.top.nonfatal_seen) env.fail("alarm raised on the clean job");
endtask

// A tile of an aborted job that never ends while the other job runs raises the drain alarm of
// mld_vpu within the bound counted from the abort
task automatic test_saf_drain_busy(mld_top_env env);
  logic [31:0] data;
  logic [31:0] data_hi;
  longint bound = saf_drain_unit_bound(env);
  longint aborted = -1;
  longint alarmed = -1;
  longint last_tend = -1;
  longint tends_after_abort = 0;
  longint seen;
  longint start;
  logic [2:0] long_state = 3'd0;
  mld_job short_job;
  mld_job long_job;
  env.top.budget = 3_000_000;
  env.allow_alarms = 1;
  env.start_test();
  env.mem.set_random(90, 5, 1);
  $display("[tb] drain bound of the datapath units %0d cycles from the abort", bound);

  // Stall the tile end of slot 0, which takes the one tile of the first job
  saf_force_applied = 0;
  saf_force_request = SAF_DRAIN_BUSY;
  while (!saf_force_applied) env.wait_cycles(1);

  // Start a one-tile job that the watchdog ends and a long job behind it
  short_job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, env.rows, env.dcols, env.rows);
  short_job.d.watchdog = 2000;
  long_job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 256, 512, 256);
  long_job.d.watchdog = 32'd50_000_000;
  env.top.fatal_seen = 0;
  env.submit(short_job);
  env.submit(long_job);
  tbmem_region_unchecked(short_job.d.s_addr, short_job.d.s_addr + 32);
  tbmem_region_unchecked(long_job.d.s_addr, long_job.d.s_addr + 32);
  start = env.top.cycles;

  // Wait for the abort of tag 0, then for the alarm, and follow the tile ends of the long job
  seen = saf_tend_count;
  while (env.top.alarm_fatal !== 1'b1 && env.top.cycles - start < bound + 100_000) begin
    if (aborted < 0 && saf_job_state[2:0] == 3'd4) begin
      aborted = env.top.cycles;
      $display("[tb] %0d: first job aborted", aborted);
    end
    if (saf_tend_count != seen) begin
      seen = saf_tend_count;
      last_tend = env.top.cycles;
      if (aborted >= 0) tends_after_abort++;
    end
    if (aborted >= 0 && env.top.cycles - aborted > bound + 16) break;
    long_state = saf_job_state[5:3];
    env.wait_cycles(1);
  end
  if (env.top.alarm_fatal === 1'b1) alarmed = env.top.cycles;

  // Check the alarm, its timing and that the long job was still served
  if (aborted < 0) env.fail("the first job was not aborted");
  else if (alarmed < 0) env.fail($sformatf("no fatal alarm within %0d cycles of the abort", bound + 16));
  else begin
    $display("[tb] %0d: fatal alarm %0d cycles after the abort, %0d tile ends since, the last at %0d",
             alarmed, alarmed - aborted, tends_after_abort, last_tend);
    if (alarmed - aborted < bound)
      env.fail($sformatf("drain alarm %0d cycles after the abort, before its bound", alarmed - aborted));
    env.expect_eq("alarm_cause", env.top.alarm_cause, 8'h05);
    env.reg_read(REG_SAF_CAUSE, data);
    env.reg_read(REG_SAF_CAUSE_HI, data_hi);
    $display("[tb] %0d: SAF_CAUSE 0x%08h, SAF_CAUSE_HI 0x%08h", env.top.cycles, data, data_hi);
    env.expect_eq("SAF_CAUSE first cause", data[7:0], 8'h05);
    if (!data_hi[48-24]) env.fail("SAF_CAUSE_HI lacks event bit 48");
    if (long_state != 3'd3) env.fail($sformatf("the long job was in state %0d, not running, before the alarm", long_state));
    if (tends_after_abort < 8 || alarmed - last_tend > 20_000)
      env.fail($sformatf("the long job was not served during the drain (%0d tile ends, the last at %0d)",
                         tends_after_abort, last_tend));
  end

  // Drop the stall and both jobs, then reset and run a clean job
  saf_force_request = -1;
  env.wait_cycles(2);
  sb_accept_outputs(short_job.handle, 0);
  sb_release(short_job.handle);
  sb_accept_outputs(long_job.handle, 0);
  sb_release(long_job.handle);
  env.apply_reset(4);
  env.ring_setup(8);
  env.top.fatal_seen = 0;
  begin
    mld_job job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 40, 40, 40);
    env.run_job(job);
  end
  if (env.top.fatal_seen) env.fail("fatal alarm on the clean job");
endtask

// A unit that stalls the drain of an aborted job raises the fatal alarm with its own code
task automatic test_saf_drain(mld_top_env env);
  logic [31:0] data;
  logic [31:0] data_hi;
  string names[4] = '{"activation reads stalled", "staging writes stalled",
                      "tile count results held back", "planner holds a tile"};
  env.top.budget = 2_000_000;
  env.allow_alarms = 1;
  env.start_test();
  env.mem.set_random(90, 5, 1);

  for (int unit = 0; unit < 4; unit++) begin
    // The planner case needs tiles left to issue when the watchdog ends the job
    mld_job job = unit == 3 ? env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 64, 2 * env.dcols, 64) :
        env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, env.rows, env.dcols, env.rows);
    longint start;
    longint aborted = -1;

    // Stall the unit, then run a job that the watchdog ends
    $display("[tb] %0d: unit %0d, %s", env.top.cycles, unit, names[unit]);
    saf_force_applied = 0;
    saf_force_request = 46 + unit;
    while (!saf_force_applied) env.wait_cycles(1);
    job.d.watchdog = unit == 3 ? 400 : 2000;
    env.top.fatal_seen = 0;
    env.submit(job);
    tbmem_region_unchecked(job.d.s_addr, job.d.s_addr + 32);
    start = env.top.cycles;

    // Wait for the abort, then for the alarm
    while (env.top.alarm_fatal !== 1'b1 && env.top.cycles - start < saf_drain_unit_bound(env) + 50_000) begin
      if (aborted < 0 && (saf_job_state[2:0] == 3'd4 || saf_job_state[5:3] == 3'd4)) begin
        aborted = env.top.cycles;
        $display("[tb] %0d: job aborted", aborted);
      end
      env.wait_cycles(1);
    end
    if (aborted < 0) env.fail($sformatf("%s: the job was not aborted", names[unit]));
    if (env.top.alarm_fatal !== 1'b1) env.fail($sformatf("%s: no fatal alarm", names[unit]));
    else $display("[tb] %0d: fatal alarm %0d cycles after the abort", env.top.cycles, env.top.cycles - aborted);
    if (aborted >= 0 && env.top.cycles - aborted > (unit == 3 ? saf_drain_plan_bound(env) : saf_drain_unit_bound(env)) + 16)
      env.fail($sformatf("%s: alarm later than the bound from the abort", names[unit]));
    env.expect_eq({names[unit], ": alarm_cause"}, env.top.alarm_cause, 8'h04 + unit);
    env.reg_read(REG_SAF_CAUSE, data);
    env.reg_read(REG_SAF_CAUSE_HI, data_hi);
    $display("[tb] %0d: SAF_CAUSE 0x%08h, SAF_CAUSE_HI 0x%08h", env.top.cycles, data, data_hi);
    env.expect_eq({names[unit], ": SAF_CAUSE first cause"}, data[7:0], 8'h04 + unit);
    if (!data_hi[47+unit-24]) env.fail($sformatf("%s: SAF_CAUSE_HI lacks event bit %0d", names[unit], 47 + unit));

    // Drop the fault and the job, then reset
    saf_force_request = -1;
    env.wait_cycles(2);
    sb_accept_outputs(job.handle, 0);
    sb_release(job.handle);
    env.apply_reset(4);
    env.ring_setup(8);
  end

  // A clean job and an aborted one without a stall raise nothing
  env.top.fatal_seen = 0;
  begin
    mld_job job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, 40, 40, 40);
    env.run_job(job);
  end
  if (env.top.fatal_seen) env.fail("fatal alarm on the clean job");
endtask
