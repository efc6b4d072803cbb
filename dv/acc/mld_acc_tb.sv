// Accumulator testbench

module mld_acc_tb;
  parameter ROWS = 8;
  parameter DCOLS = 8;

`include "mld_defs.vh"

  localparam PCOLS = DCOLS + 3;
  localparam CORR_W = $clog2(PCOLS + 1);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rcv_iss_valid = 1'b0;
  logic feed_iss_ready = 1'b1;
  logic [MLD_SLOT_W-1:0] rcv_iss_slot = '0;
  logic [DCOLS*MLD_SEL_W-1:0] rcv_iss_lane = '0;
  logic pea_res_valid = 1'b0;
  logic [MLD_RT_W-1:0] pea_res_tag = '0;
  logic [PCOLS*32-1:0] pea_res_data = '0;
  logic acc_fin_valid;
  logic [MLD_RT_W-1:0] acc_fin_tag;
  logic [PCOLS*32-1:0] acc_fin_data;
  logic [PCOLS-1:0] acc_fin_dbe;
  logic acc_out_valid;
  logic [MLD_RT_W-1:0] acc_out_tag;
  logic [DCOLS*32-1:0] acc_out_data;
  logic [CORR_W-1:0] acc_ecc_corr;
  logic acc_ecc_corr_tag;
  logic rcv_iss_job = 1'b0;

  mld_acc #(
      .ROWS (ROWS),
      .DCOLS(DCOLS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .rcv_iss_valid (rcv_iss_valid),
      .feed_iss_ready(feed_iss_ready),
      .rcv_iss_slot  (rcv_iss_slot),
      .rcv_iss_lane  (rcv_iss_lane),
      .rcv_iss_job   (rcv_iss_job),
      .pea_res_valid (pea_res_valid),
      .pea_res_tag   (pea_res_tag),
      .pea_res_data  (pea_res_data),
      .acc_fin_valid (acc_fin_valid),
      .acc_fin_tag   (acc_fin_tag),
      .acc_fin_data  (acc_fin_data),
      .acc_fin_dbe   (acc_fin_dbe),
      .acc_out_valid (acc_out_valid),
      .acc_out_tag   (acc_out_tag),
      .acc_out_data  (acc_out_data),
      .acc_ecc_corr  (acc_ecc_corr),
      .acc_ecc_corr_tag(acc_ecc_corr_tag)
  );

  always #5 clk = !clk;

  // FP32 adder on its own, against softfloat vectors
  logic [31:0] fadd_a = '0;
  logic [31:0] fadd_b = '0;
  logic [31:0] fadd_sum;
  logic fadd_done = 1'b0;
  int fadd_checked = 0;

  mld_acc_fadd u_fadd_check (
      .clk     (clk),
      .fadd_int(1'b0),
      .fadd_a  (fadd_a),
      .fadd_b  (fadd_b),
      .fadd_sum(fadd_sum)
  );

  initial begin
    string path;
    int fd;
    logic [31:0] a, b, sum;
    logic [31:0] expected[$];
    if (!$value$plusargs("fadd=%s", path)) $fatal(1, "missing +fadd");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%h %h %h", a, b, sum) == 3) begin
      @(negedge clk);
      fadd_a = a;
      fadd_b = b;
      expected.push_back(sum);
      if (expected.size() > 2) begin
        sum = expected.pop_front();
        fadd_checked++;
        if (fadd_sum !== sum) begin
          if (errors < 20) $display("ERROR adder gave %h, expected %h", fadd_sum, sum);
          errors++;
        end
      end
    end
    $display("[tb] FP32 adder: %0d sums compared", fadd_checked);
    fadd_done = 1'b1;
  end

  typedef struct {
    logic [MLD_RT_W-1:0] tag;
    logic [PCOLS-1:0] dbe;
    logic [PCOLS*32-1:0] data;
  } row_t;

  row_t fin_rows[$];
  row_t out_rows[$];
  int corrections_expected = 0;
  int corrections_seen = 0;
  int job_corrections_expected[2] = '{0, 0};
  int job_corrections_seen[2] = '{0, 0};
  int fin_seen = 0;
  int out_seen = 0;
  int errors = 0;
  int queued_writes = 0;

  // Flip stored bits through the RAM model
  logic inject = 1'b0;
  logic inject_bank;
  logic [7:0] inject_addr;
  int inject_lane;
  logic [38:0] inject_mask;

  for (genvar lane = 0; lane < PCOLS; lane++) begin : g_inject
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      always @(negedge clk) begin
        if (inject && inject_lane == lane && inject_bank == bank) begin
          dut.g_bank[bank].u_ram.mem[inject_addr][lane*39+:39] =
              dut.g_bank[bank].u_ram.mem[inject_addr][lane*39+:39] ^ inject_mask;
        end
      end
    end
  end

  // Compare finished rows; lanes with a double-bit error carry no defined value
  function automatic logic [PCOLS*32-1:0] lane_mask(logic [PCOLS-1:0] dbe, int lanes);
    logic [PCOLS*32-1:0] mask = '1;
    for (int lane = 0; lane < lanes; lane++) if (dbe[lane]) mask[lane*32+:32] = '0;
    return mask;
  endfunction

  always @(posedge clk) begin
    if (rst_n && acc_fin_valid) begin
      row_t expect_row;
      if (fin_rows.size() == 0) begin
        $display("ERROR unexpected finished row, tag %h", acc_fin_tag);
        errors++;
      end else begin
        expect_row = fin_rows.pop_front();
        fin_seen++;
        if (acc_fin_tag !== expect_row.tag || acc_fin_dbe !== expect_row.dbe ||
            ((acc_fin_data ^ expect_row.data) & lane_mask(expect_row.dbe, PCOLS)) != '0) begin
          $display("ERROR finished row %0d tag %h dbe %h, expected tag %h dbe %h", fin_seen, acc_fin_tag,
                   acc_fin_dbe, expect_row.tag, expect_row.dbe);
          for (int lane = 0; lane < PCOLS; lane++) begin
            if (acc_fin_data[lane*32+:32] !== expect_row.data[lane*32+:32])
              $display("      lane %0d got %h expected %h", lane, acc_fin_data[lane*32+:32],
                       expect_row.data[lane*32+:32]);
          end
          errors++;
        end
        if (fin_seen % 1000 == 0) $display("[tb] %0d finished rows compared", fin_seen);
      end
    end
    if (rst_n && acc_out_valid) begin
      row_t expect_row;
      if (out_rows.size() == 0) begin
        $display("ERROR unexpected output row, tag %h", acc_out_tag);
        errors++;
      end else begin
        expect_row = out_rows.pop_front();
        out_seen++;
        if (acc_out_tag !== expect_row.tag ||
            ((acc_out_data ^ expect_row.data[DCOLS*32-1:0]) & lane_mask(expect_row.dbe, DCOLS)[DCOLS*32-1:0]) != '0) begin
          $display("ERROR output row %0d tag %h, expected %h", out_seen, acc_out_tag, expect_row.tag);
          errors++;
        end
      end
    end
    if (rst_n) corrections_seen += int'(acc_ecc_corr);
    if (rst_n) job_corrections_seen[acc_ecc_corr_tag] += int'(acc_ecc_corr);
    if (rst_n) queued_writes += $countones(dut.queue_push);
  end

  task automatic load_expected(string path);
    int fd;
    string command;
    row_t row;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    forever begin
      void'($fscanf(fd, "%s", command));
      if (command == "F") begin
        void'($fscanf(fd, "%h %h %h", row.tag, row.dbe, row.data));
        fin_rows.push_back(row);
      end else if (command == "O") begin
        row.data = '0;
        void'($fscanf(fd, "%h %h %h", row.tag, row.dbe, row.data));
        out_rows.push_back(row);
      end else if (command == "C") begin
        void'($fscanf(fd, "%h", corrections_expected));
      end else if (command == "J") begin
        void'($fscanf(fd, "%h %h", job_corrections_expected[0], job_corrections_expected[1]));
      end else begin
        break;
      end
    end
    $fclose(fd);
  endtask

  initial begin
    string stim_path, exp_path, command;
    int fd, gap, rows_sent;
    logic [1:0] slot;
    logic job;
    logic [DCOLS*MLD_SEL_W-1:0] lanes;
    logic [MLD_RT_W-1:0] tag;
    logic [PCOLS*32-1:0] data;

    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("exp=%s", exp_path)) begin
      $fatal(1, "missing +stim or +exp");
    end
    load_expected(exp_path);
    $display("[tb] DCOLS %0d, %0d finished rows, %0d output rows, %0d corrections expected", DCOLS,
             fin_rows.size(), out_rows.size(), corrections_expected);
    fd = $fopen(stim_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", stim_path);
    rows_sent = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    forever begin
      void'($fscanf(fd, "%s", command));
      rcv_iss_valid = 1'b0;
      pea_res_valid = 1'b0;
      if (command == "L") begin
        void'($fscanf(fd, "%h %h %h", slot, lanes, job));
        rcv_iss_valid = 1'b1;
        rcv_iss_slot = slot;
        rcv_iss_lane = lanes;
        rcv_iss_job = job;
        @(negedge clk);
      end else if (command == "R") begin
        void'($fscanf(fd, "%h %h", tag, data));
        pea_res_valid = 1'b1;
        pea_res_tag = tag;
        pea_res_data = data;
        rows_sent++;
        @(negedge clk);
      end else if (command == "G") begin
        void'($fscanf(fd, "%h", gap));
        repeat (gap) @(negedge clk);
      end else if (command == "X") begin
        void'($fscanf(fd, "%h %h %h %h", inject_bank, inject_addr, inject_lane, inject_mask));
        $display("[tb] flip bits %h of lane %0d, bank %0d, word %0d", inject_mask, inject_lane,
                 inject_bank, inject_addr);
        inject = 1'b1;
        @(negedge clk);
        inject = 1'b0;
      end else begin
        break;
      end
    end
    pea_res_valid = 1'b0;
    repeat (30) @(negedge clk);
    wait (fadd_done);

    if (fin_rows.size() != 0 || out_rows.size() != 0) begin
      $display("ERROR %0d finished and %0d output rows never arrived", fin_rows.size(), out_rows.size());
      errors++;
    end
    if (corrections_seen != corrections_expected) begin
      $display("ERROR %0d corrections counted, expected %0d", corrections_seen, corrections_expected);
      errors++;
    end
    for (int job_tag = 0; job_tag < 2; job_tag++) begin
      $display("[tb] job tag %0d: %0d corrections counted, %0d expected", job_tag, job_corrections_seen[job_tag],
               job_corrections_expected[job_tag]);
      if (job_corrections_seen[job_tag] != job_corrections_expected[job_tag]) errors++;
    end
    if (job_corrections_expected[0] == 0 || job_corrections_expected[1] == 0) begin
      $display("ERROR the corrections do not cover both job tags");
      errors++;
    end
    $display("[tb] %0d writes went through the write queues", queued_writes);
    if (queued_writes == 0) begin
      $display("ERROR no bank conflict was exercised");
      errors++;
    end
    $display("[tb] %0d rows sent, %0d finished and %0d output rows compared, %0d corrections, %0d errors",
             rows_sent, fin_seen, out_seen, corrections_seen, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
