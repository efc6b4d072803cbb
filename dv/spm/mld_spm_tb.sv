// Scratchpad unit testbench

module mld_spm_tb;

  localparam int SPM_KIB = 64;
  localparam int SPM_AW = $clog2(SPM_KIB * 1024);
  localparam int LANES = SPM_KIB * 256;
  localparam int WORDS = SPM_KIB * 64;
  localparam int ROWS = SPM_KIB * 4;
  localparam int CLIENTS = 5;
  localparam int ACT = 0;
  localparam int WGT = 1;
  localparam int DMA = 2;
  localparam int VWR = 3;
  localparam int VRD = 4;
  localparam int URGENT_WAIT = 4;
  localparam int SCRUB_INTERVAL = 16;
  localparam string NAMES[CLIENTS] = '{"act", "wgt", "dma", "vwr", "vrd"};
  // Waiting clients are served in the order dma, vwr, vrd, act, wgt
  localparam int WAIT_BOUND[CLIENTS] = '{
      URGENT_WAIT + 4,
      URGENT_WAIT + 5,
      URGENT_WAIT + 1,
      URGENT_WAIT + 2,
      URGENT_WAIT + 3
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Client request state
  logic [CLIENTS-1:0] req_valid;
  logic [CLIENTS-1:0] req_write;
  logic [SPM_AW-1:0] req_addr[CLIENTS];
  logic [511:0] req_wdata[CLIENTS];
  logic [15:0] req_wmask[CLIENTS];
  logic [CLIENTS-1:0] req_ready;

  logic dma_rsp_valid;
  logic [255:0] dma_rsp_data;
  logic [7:0] dma_rsp_poison;
  logic act_rsp_valid;
  logic [511:0] act_rsp_data;
  logic [15:0] act_rsp_poison;
  logic wgt_rsp_valid;
  logic [511:0] wgt_rsp_data;
  logic [15:0] wgt_rsp_poison;
  logic vrd_rsp_valid;
  logic [511:0] vrd_rsp_data;
  logic [15:0] vrd_rsp_poison;
  logic [3:0] ecc_corr;
  logic [7:0] ecc_corr_job;
  logic dbe_valid;
  logic [SPM_AW-1:0] dbe_addr;
  logic [1:0] job_active = 2'b00;
  logic job_err_valid;
  logic job_err_tag;
  logic [SPM_AW-1:0] job_err_addr;
  logic scrub_alarm;

  mld_spm #(
      .SPM_KIB(SPM_KIB)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .dma_spm_req_valid  (req_valid[DMA]),
      .spm_dma_req_ready  (req_ready[DMA]),
      .dma_spm_req_write  (req_write[DMA]),
      .dma_spm_req_addr   (req_addr[DMA]),
      .dma_spm_req_wdata  (req_wdata[DMA][255:0]),
      .dma_spm_req_wmask  (req_wmask[DMA][7:0]),
      .spm_dma_rsp_valid  (dma_rsp_valid),
      .spm_dma_rsp_data   (dma_rsp_data),
      .spm_dma_rsp_poison (dma_rsp_poison),
      .feed_act_req_valid (req_valid[ACT]),
      .spm_act_req_ready  (req_ready[ACT]),
      .feed_act_req_addr  (req_addr[ACT]),
      .spm_act_rsp_valid  (act_rsp_valid),
      .spm_act_rsp_data   (act_rsp_data),
      .spm_act_rsp_poison (act_rsp_poison),
      .feed_wgt_req_valid (req_valid[WGT]),
      .spm_wgt_req_ready  (req_ready[WGT]),
      .feed_wgt_req_addr  (req_addr[WGT]),
      .spm_wgt_rsp_valid  (wgt_rsp_valid),
      .spm_wgt_rsp_data   (wgt_rsp_data),
      .spm_wgt_rsp_poison (wgt_rsp_poison),
      .vpu_rd_req_valid   (req_valid[VRD]),
      .spm_vrd_req_ready  (req_ready[VRD]),
      .vpu_rd_req_addr    (req_addr[VRD]),
      .spm_vrd_rsp_valid  (vrd_rsp_valid),
      .spm_vrd_rsp_data   (vrd_rsp_data),
      .spm_vrd_rsp_poison (vrd_rsp_poison),
      .vpu_wr_req_valid   (req_valid[VWR]),
      .spm_vwr_req_ready  (req_ready[VWR]),
      .vpu_wr_req_addr    (req_addr[VWR]),
      .vpu_wr_req_wdata   (req_wdata[VWR]),
      .vpu_wr_req_wmask   (req_wmask[VWR]),
      .spm_ecc_corr       (ecc_corr),
      .spm_ecc_corr_job   (ecc_corr_job),
      .spm_scrub_dbe_valid(dbe_valid),
      .spm_scrub_dbe_addr (dbe_addr),
      .cmd_job_active     (job_active),
      .spm_job_err_valid  (job_err_valid),
      .spm_job_err_tag    (job_err_tag),
      .spm_job_err_addr   (job_err_addr),
      .spm_scrub_alarm    (scrub_alarm)
  );

  // Reference memory: one 32-bit word per lane and its injected error state
  logic [31:0] model[LANES];
  int lane_err[LANES];

  typedef struct {
    logic [511:0] data;
    logic [15:0]  poison;
    int           lanes;
  } expect_t;
  expect_t expect_q[CLIENTS][$];

  int errors = 0;
  int checks = 0;
  int reads_done[CLIENTS];
  int accepted[CLIENTS];
  int wait_now[CLIENTS];
  int wait_max[CLIENTS];
  longint ecc_total = 0;
  longint ecc_job_total[2] = '{0, 0};
  int job_reports[2] = '{0, 0};
  int alarms = 0;
  int routing_bad = 0;
  int lowest_bad = 0;
  bit check_lowest = 1'b0;
  logic [1:0] job_active_seen = 2'b00;
  int dbe_reports = 0;
  int dbe_bad = 0;
  bit dbe_seen[int];
  longint cycle = 0;

  // Traffic controls
  int mode;  // 0 random, 1 hammer one bank group, 2 feed streams
  int rate[CLIENTS];
  int region_rows;
  logic [SPM_AW-1:0] stream_addr[CLIENTS];
  logic traffic_on = 1'b0;

  function automatic int client_lanes(int client);
    return (client == DMA) ? 8 : 16;
  endfunction

  function automatic logic [SPM_AW-1:0] random_addr(int client);
    logic [SPM_AW-1:0] addr;
    addr = SPM_AW'($urandom_range(0, SPM_KIB * 1024 - 1));
    if (region_rows > 0) addr[SPM_AW-1:8] = (SPM_AW - 8)'($urandom_range(0, region_rows - 1));
    if (mode == 1) addr[7:6] = 2'd0;
    if (client == DMA) addr[4:0] = 5'd0;
    else addr[5:0] = 6'd0;
    return addr;
  endfunction

  task automatic new_request(int client);
    req_valid[client] = 1'b1;
    req_write[client] = (client == VWR) || (client == DMA && $urandom_range(0, 1) == 1);
    if (mode == 2 && (client == ACT || client == WGT)) begin
      req_addr[client] = stream_addr[client];
      stream_addr[client] = stream_addr[client] + 64;
    end else begin
      req_addr[client] = random_addr(client);
    end
    for (int word = 0; word < 16; word++) req_wdata[client][word*32+:32] = $urandom;
    req_wmask[client] = 16'($urandom);
    if ($urandom_range(0, 3) == 0) req_wmask[client] = 16'hffff;
  endtask

  // Drive requests between clock edges
  always @(negedge clk) begin
    for (int client = 0; client < CLIENTS; client++) begin
      if (!traffic_on) begin
        if (!req_valid[client] || req_ready[client]) req_valid[client] = 1'b0;
      end else if (!req_valid[client] || req_ready[client]) begin
        req_valid[client] = 1'b0;
        if ($urandom_range(0, 99) < rate[client]) new_request(client);
      end
    end
  end

  // Check accepted requests against the reference
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      ecc_total += ecc_corr;
      ecc_job_total[0] += ecc_corr_job[3:0];
      ecc_job_total[1] += ecc_corr_job[7:4];
      if (ecc_corr != 4'd15 && ecc_corr != ecc_corr_job[3:0] + ecc_corr_job[7:4]) begin
        errors++;
        $display("ERROR corrections %0d split into %0d and %0d", ecc_corr, ecc_corr_job[3:0],
                 ecc_corr_job[7:4]);
      end

      for (int client = 0; client < CLIENTS; client++) begin
        if (req_valid[client] && !req_ready[client]) begin
          wait_now[client]++;
          if (wait_now[client] > wait_max[client]) wait_max[client] = wait_now[client];
        end else begin
          wait_now[client] = 0;
        end
      end

      // Reads see every write accepted in an earlier cycle
      for (int client = 0; client < CLIENTS; client++) begin
        if (req_valid[client] && req_ready[client] && !req_write[client]) begin
          expect_t item;
          int base;
          item.lanes = client_lanes(client);
          base = int'(req_addr[client] >> 2);
          item.data = '0;
          item.poison = '0;
          for (int lane = 0; lane < item.lanes; lane++) begin
            item.data[lane*32+:32] = model[base+lane];
            item.poison[lane] = (lane_err[base+lane] == 2);
          end
          expect_q[client].push_back(item);
          accepted[client]++;
        end
      end

      for (int client = 0; client < CLIENTS; client++) begin
        if (req_valid[client] && req_ready[client] && req_write[client]) begin
          int base;
          base = int'(req_addr[client] >> 2);
          for (int lane = 0; lane < client_lanes(client); lane++) begin
            if (req_wmask[client][lane]) begin
              model[base+lane] = req_wdata[client][lane*32+:32];
              lane_err[base+lane] = 0;
            end
          end
          accepted[client]++;
        end
      end

      if (dma_rsp_valid) check_response(DMA, {256'd0, dma_rsp_data}, {8'd0, dma_rsp_poison});
      if (act_rsp_valid) check_response(ACT, act_rsp_data, act_rsp_poison);
      if (wgt_rsp_valid) check_response(WGT, wgt_rsp_data, wgt_rsp_poison);
      if (vrd_rsp_valid) check_response(VRD, vrd_rsp_data, vrd_rsp_poison);

      // Scrubber reports must name a lane that holds a double error
      if (dbe_valid) begin
        dbe_reports++;
        dbe_seen[int'(dbe_addr>>4)] = 1'b1;
        if (lane_err[int'(dbe_addr>>2)] != 2) begin
          dbe_bad++;
          errors++;
          $display("ERROR scrub reported %h, lane state %0d", dbe_addr,
                   lane_err[int'(dbe_addr>>2)]);
        end

        // With no client traffic the report names the lowest double-bit lane of the word
        if (check_lowest) begin
          int lowest;
          lowest = -1;
          for (int lane = 3; lane >= 0; lane--) begin
            if (lane_err[int'(dbe_addr>>4)*4+lane] == 2) lowest = lane;
          end
          if (int'(dbe_addr[3:2]) != lowest) begin
            lowest_bad++;
            errors++;
            $display("ERROR scrub reported lane %0d of word %h, lowest double-bit lane %0d",
                     dbe_addr[3:2], dbe_addr >> 4, lowest);
          end
        end
      end

      // Every report goes to the job that owns its half or raises the alarm
      if (job_err_valid || scrub_alarm) begin
        if (!dbe_valid || (job_err_valid && scrub_alarm)) begin
          routing_bad++;
          errors++;
          $display("ERROR job error %0d and alarm %0d without one scrub report", job_err_valid,
                   scrub_alarm);
        end else if (job_err_valid) begin
          job_reports[job_err_tag]++;
          if (job_err_tag != dbe_addr[SPM_AW-1] || !job_active_seen[job_err_tag] ||
              job_err_addr != dbe_addr) begin
            routing_bad++;
            errors++;
            $display("ERROR report %h routed to tag %0d with jobs %b", dbe_addr, job_err_tag,
                     job_active);
          end
        end else begin
          alarms++;
          if (job_active_seen[dbe_addr[SPM_AW-1]]) begin
            routing_bad++;
            errors++;
            $display("ERROR report %h raised the alarm while its job runs", dbe_addr);
          end
        end
      end else if (dbe_valid) begin
        routing_bad++;
        errors++;
        $display("ERROR report %h reached neither a job nor the alarm", dbe_addr);
      end
      job_active_seen = job_active;
    end
  end

  task automatic check_response(int client, logic [511:0] data, logic [15:0] poison);
    expect_t item;
    checks++;
    if (expect_q[client].size() == 0) begin
      errors++;
      $display("ERROR %s: response with nothing outstanding", NAMES[client]);
      return;
    end
    item = expect_q[client].pop_front();
    reads_done[client]++;
    if (poison !== item.poison) begin
      errors++;
      if (errors < 20)
        $display("ERROR %s: poison %h expected %h", NAMES[client], poison, item.poison);
    end
    for (int lane = 0; lane < item.lanes; lane++) begin
      if (!item.poison[lane] && data[lane*32+:32] !== item.data[lane*32+:32]) begin
        errors++;
        if (errors < 20)
          $display(
              "ERROR %s: lane %0d data %h expected %h",
              NAMES[client],
              lane,
              data[lane*32+:32],
              item.data[lane*32+:32]
          );
      end
    end
  endtask

  // Flip bits of one lane's stored code word
  logic inject_do = 1'b0;
  int inject_lane;
  logic [38:0] inject_mask;

  for (genvar bank = 0; bank < 16; bank++) begin : g_inject_bank
    for (genvar lane = 0; lane < 4; lane++) begin : g_inject_lane
      always @(negedge clk) begin
        if (inject_do && inject_lane[5:2] == bank && inject_lane[1:0] == lane) begin
          dut.g_bank[bank].u_bank.g_lane[lane].u_ram.mem[inject_lane>>6] =
              dut.g_bank[bank].u_bank.g_lane[lane].u_ram.mem[inject_lane>>6] ^ inject_mask;
        end
      end
    end
  end

  task automatic inject(int lane, int bits);
    int first;
    int second;
    first = $urandom_range(0, 38);
    do second = $urandom_range(0, 38); while (second == first);
    inject_lane = lane;
    inject_mask = 39'd1 << first;
    if (bits == 2) inject_mask |= 39'd1 << second;
    inject_do = 1'b1;
    @(negedge clk);
    #0.1 inject_do = 1'b0;
    lane_err[lane] = bits;
  endtask

  task automatic quiesce();
    traffic_on = 1'b0;
    repeat (10) @(posedge clk);
  endtask

  task automatic run_traffic(int cycles);
    traffic_on = 1'b1;
    repeat (cycles) @(posedge clk);
    quiesce();
  endtask

  // Issue a single read from one client and wait for its response
  task automatic read_once(int client, logic [SPM_AW-1:0] addr);
    @(negedge clk);
    req_valid[client] = 1'b1;
    req_write[client] = 1'b0;
    req_addr[client]  = addr;
    do @(posedge clk); while (!req_ready[client]);
    @(negedge clk);
    req_valid[client] = 1'b0;
    repeat (6) @(posedge clk);
  endtask

  // Double-bit lanes of the multi-lane words and the running jobs of each sweep
  localparam logic [3:0] MULTI_DOUBLE[4] = '{4'b0101, 4'b0011, 4'b1001, 4'b1111};
  localparam logic [1:0] JOB_PATTERN[4] = '{2'b01, 2'b10, 2'b00, 2'b11};

  function automatic int clean_word();
    int word;
    do
    word = $urandom_range(0, WORDS - 1);
    while (lane_err[word*4] != 0 || lane_err[word*4+1] != 0 || lane_err[word*4+2] != 0 ||
           lane_err[word*4+3] != 0);
    return word;
  endfunction

  // Pick a clean 64-byte block well away from the row under scrub
  function automatic int far_block();
    int block;
    int scrub_row;
    int distance;
    bit clean;
    scrub_row = int'(dut.u_scrub.word_q >> 4);
    do begin
      block = $urandom_range(0, LANES / 16 - 1);
      distance = ((block >> 2) - scrub_row + ROWS) % ROWS;
      clean = 1'b1;
      for (int index = 0; index < 16; index++) if (lane_err[block*16+index] != 0) clean = 1'b0;
    end while (!clean || distance < 2 || distance > ROWS - 6);
    return block;
  endfunction

  function automatic int clean_lane();
    int lane;
    do lane = $urandom_range(0, LANES - 1); while (lane_err[lane] != 0);
    return lane;
  endfunction

  initial begin
    int lane;
    bit first_sweep;
    int sweep_cycles;
    int sweep_max;
    int sweeps;
    longint start;
    longint feed_start;
    int feed_accepts;
    int single_reads;
    longint ecc_before;
    int doubles[$];
    int singles[$];
    int exact_bad;

    req_valid = '0;
    req_write = '0;
    for (int client = 0; client < CLIENTS; client++) begin
      req_addr[client] = '0;
      req_wdata[client] = '0;
      req_wmask[client] = '0;
      rate[client] = 0;
    end
    for (int index = 0; index < LANES; index++) begin
      model[index] = 32'd0;
      lane_err[index] = 0;
    end
    mode = 0;
    region_rows = 0;

    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Wait out the reset sweep
    start = cycle;
    while (!req_ready[ACT]) begin
      @(negedge clk);
      req_valid[ACT] = 1'b1;
      req_addr[ACT]  = '0;
      @(posedge clk);
    end
    @(negedge clk);
    req_valid[ACT] = 1'b0;
    $display("[spm] reset sweep done after %0d cycles", cycle - start);
    repeat (6) @(posedge clk);

    // Random traffic from every client
    $display("[spm] phase 1: random traffic on a small region");
    region_rows = 4;
    for (int client = 0; client < CLIENTS; client++) rate[client] = 50;
    run_traffic(20000);
    $display("[spm]   %0d checks, %0d errors", checks, errors);

    $display("[spm] phase 2: random traffic over the whole scratchpad");
    region_rows = 0;
    run_traffic(20000);
    $display("[spm]   %0d checks, %0d errors", checks, errors);
    if (ecc_total != 0) begin
      errors++;
      $display("ERROR %0d corrections counted without injected errors", ecc_total);
    end

    // Single-bit errors are corrected and counted on every client
    $display("[spm] phase 3: single-bit injection");
    ecc_before   = ecc_total;
    single_reads = 0;
    for (int round = 0; round < 40; round++) begin
      int client;
      client = (round % 4 == 0) ? ACT : (round % 4 == 1) ? WGT : (round % 4 == 2) ? VRD : DMA;
      lane   = clean_lane();
      inject(lane, 1);
      read_once(client, (client == DMA) ? SPM_AW'((lane & ~7) * 4) : SPM_AW'((lane & ~15) * 4));
      single_reads++;
    end
    repeat (10) @(posedge clk);
    $display("[spm]   %0d corrections counted for %0d reads of corrupted words",
             ecc_total - ecc_before, single_reads);
    if (ecc_total - ecc_before < longint'(single_reads)) begin
      errors++;
      $display("ERROR corrections under-counted");
    end

    // Double-bit errors poison the lane on every client
    $display("[spm] phase 4: double-bit injection");
    for (int round = 0; round < 40; round++) begin
      int client;
      client = (round % 4 == 0) ? ACT : (round % 4 == 1) ? WGT : (round % 4 == 2) ? VRD : DMA;
      lane   = clean_lane();
      inject(lane, 2);
      read_once(client, (client == DMA) ? SPM_AW'((lane & ~7) * 4) : SPM_AW'((lane & ~15) * 4));
    end
    for (int client = 0; client < CLIENTS; client++) begin
      if (client != VWR && reads_done[client] == 0) begin
        errors++;
        $display("ERROR %s never read", NAMES[client]);
      end
    end
    $display("[spm]   %0d checks, %0d errors", checks, errors);

    // Traffic over corrupted memory: poison follows lanes until they are rewritten
    $display("[spm] phase 5: random traffic with corrupted lanes");
    run_traffic(20000);
    $display("[spm]   %0d checks, %0d errors", checks, errors);

    // Scrubber repairs single errors and reports double errors within one sweep
    $display("[spm] phase 6: scrub sweep");
    for (int round = 0; round < 8; round++) begin
      lane = clean_lane();
      inject(lane, 2);
    end

    // Put several double-bit lanes into one word, lane 0 among them
    foreach (MULTI_DOUBLE[pattern]) begin
      int word;
      word = clean_word();
      for (int lane_in_word = 0; lane_in_word < 4; lane_in_word++) begin
        if (MULTI_DOUBLE[pattern][lane_in_word]) inject(word * 4 + lane_in_word, 2);
      end
    end
    for (int index = 0; index < LANES; index++) begin
      if (lane_err[index] == 2) doubles.push_back(index);
    end
    dbe_seen.delete();
    for (int round = 0; round < 64; round++) begin
      lane = clean_lane();
      inject(lane, 1);
      singles.push_back(lane);
    end
    dbe_reports = 0;
    sweeps = 0;
    sweep_max = 0;
    first_sweep = 1;
    start = cycle;
    check_lowest = 1'b1;
    @(negedge clk);
    job_active = JOB_PATTERN[0];
    while (sweeps < 4) begin
      @(posedge clk);
      if (dut.scrub_sweep_done) begin
        sweep_cycles = int'(cycle - start);
        if (!first_sweep && sweep_cycles > sweep_max) sweep_max = sweep_cycles;
        first_sweep = 0;
        start = cycle;
        sweeps++;
        @(negedge clk);
        job_active = JOB_PATTERN[sweeps%4];
      end
    end
    check_lowest = 1'b0;
    job_active   = 2'b00;
    $display("[spm]   reports to job 0: %0d, to job 1: %0d, alarms: %0d", job_reports[0],
             job_reports[1], alarms);
    if (job_reports[0] == 0 || job_reports[1] == 0 || alarms == 0) begin
      errors++;
      $display("ERROR double-bit reports did not reach both jobs and the alarm");
    end
    $display("[spm]   %0d reports named a lane above the lowest double-bit lane", lowest_bad);
    $display("[spm]   longest full sweep %0d cycles, bound %0d", sweep_max, WORDS * SCRUB_INTERVAL);
    if (sweep_max > WORDS * SCRUB_INTERVAL || sweep_max == 0) begin
      errors++;
      $display("ERROR sweep exceeded its bound");
    end
    $display("[spm]   %0d double-bit reports for %0d corrupted lanes", dbe_reports, doubles.size());
    foreach (doubles[index]) begin
      if (!dbe_seen.exists(doubles[index] >> 2)) begin
        errors++;
        $display("ERROR double-bit error at lane %0d never reported", doubles[index]);
      end
    end

    // Words repaired by the scrubber read back with no correction
    ecc_before = ecc_total;
    foreach (singles[index]) begin
      lane_err[singles[index]] = 0;
      read_once(DMA, SPM_AW'((singles[index] & ~7) * 4));
    end
    repeat (10) @(posedge clk);
    $display("[spm]   %0d corrections on re-read of %0d scrubbed lanes", ecc_total - ecc_before,
             singles.size());
    if (ecc_total != ecc_before) begin
      errors++;
      $display("ERROR scrubbed lanes still needed correction");
    end

    // Count corrections of one read exactly, split by scratchpad half
    $display("[spm] phase 7: correction count per read");
    exact_bad = 0;
    for (int round = 0; round < 48; round++) begin
      int block;
      logic [15:0] mask;
      longint total_before;
      longint job_before[2];
      int expected;
      int half;
      block = far_block();
      mask  = 16'($urandom);
      if (round < 16) mask = 16'h0002 << (round & 14);
      if (mask == 16'h0000 || mask == 16'hffff) mask = 16'h0202;
      expected = $countones(mask);
      for (int index = 0; index < 16; index++) if (mask[index]) inject(block * 16 + index, 1);
      total_before = ecc_total;
      job_before   = ecc_job_total;
      read_once(ACT, SPM_AW'(block * 64));
      half = (block * 64) / (SPM_KIB * 512);
      if (ecc_total - total_before != longint'(expected) ||
          ecc_job_total[half] - job_before[half] != longint'(expected) ||
          ecc_job_total[1-half] != job_before[1-half]) begin
        exact_bad++;
        errors++;
        $display("ERROR block %0d mask %h: %0d corrections (%0d and %0d by half), expected %0d",
                 block, mask, ecc_total - total_before, ecc_job_total[0] - job_before[0],
                 ecc_job_total[1] - job_before[1], expected);
      end
    end
    $display("[spm]   48 reads, %0d with a wrong correction count", exact_bad);

    // Worst-case wait with every client pressing on one bank group
    $display("[spm] phase 8: hammer one bank group");
    for (int index = 0; index < LANES; index++) lane_err[index] = (lane_err[index] == 2) ? 2 : 0;
    for (int client = 0; client < CLIENTS; client++) begin
      rate[client] = 100;
      wait_max[client] = 0;
    end
    mode = 1;
    region_rows = 0;
    run_traffic(20000);
    for (int client = 0; client < CLIENTS; client++) begin
      $display("[spm]   %s: longest wait %0d cycles, bound %0d, %0d accepted", NAMES[client],
               wait_max[client], WAIT_BOUND[client], accepted[client]);
      if (wait_max[client] > WAIT_BOUND[client]) begin
        errors++;
        $display("ERROR %s waited past its bound", NAMES[client]);
      end
    end

    // Feed streams next to DMA and post-processor writes
    $display("[spm] phase 9: feed streams with DMA and VPU writes");
    mode = 2;
    rate[ACT] = 100;
    rate[WGT] = 100;
    rate[DMA] = 100;
    rate[VWR] = 25;
    rate[VRD] = 0;
    stream_addr[ACT] = '0;
    stream_addr[WGT] = SPM_AW'(SPM_KIB * 512 + 128);
    feed_start = cycle;
    feed_accepts = accepted[ACT] + accepted[WGT];
    run_traffic(20000);
    $display(
        "[spm]   feed rows per cycle %0.3f per port (%0d rows in %0d cycles)",
        real'(accepted[ACT] + accepted[WGT] - feed_accepts) / 2.0 / real'(cycle - feed_start - 10),
        accepted[ACT] + accepted[WGT] - feed_accepts, cycle - feed_start - 10);
    $display("[spm]   dma accepted %0d, vwr accepted %0d", accepted[DMA], accepted[VWR]);

    repeat (10) @(posedge clk);
    for (int client = 0; client < CLIENTS; client++) begin
      if (expect_q[client].size() != 0) begin
        errors++;
        $display("ERROR %s: %0d responses missing", NAMES[client], expect_q[client].size());
      end
    end

    $display("[spm] %0d response checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 1000) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
