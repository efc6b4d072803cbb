// Checker testbench

module mld_chk_tb;
  parameter ROWS = 8;
  parameter DCOLS = 8;

`include "mld_defs.vh"
`include "mld_chk_defs.vh"

  localparam PCOLS = DCOLS + 3;
  localparam WSUM_W = (DCOLS + 2) * 32;
  localparam VERDICT_LAT = DCOLS + 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rcv_iss_valid = 1'b0;
  logic feed_iss_ready = 1'b1;
  logic [MLD_SLOT_W-1:0] rcv_iss_slot = '0;
  logic [MLD_TC_W-1:0] rcv_iss_tile = '0;
  logic [PCOLS*MLD_ROLE_W-1:0] rcv_iss_role = '0;
  logic acc_fin_valid = 1'b0;
  logic [MLD_RT_W-1:0] acc_fin_tag = '0;
  logic [PCOLS*32-1:0] acc_fin_data = '0;
  logic [PCOLS-1:0] acc_fin_dbe = '0;
  logic cse_wsum_valid = 1'b0;
  logic [MLD_SLOT_W-1:0] cse_wsum_slot = '0;
  logic [WSUM_W-1:0] cse_wsum = '0;
  logic [WSUM_W-1:0] cse_wabs = '0;
  logic cse_nonfinite = 1'b0;
  logic chk_vrd_valid;
  logic [MLD_SLOT_W-1:0] chk_vrd_slot;
  logic [MLD_VC_W-1:0] chk_vrd_class;
  logic [PCOLS-1:0] chk_vrd_role_fail;
  logic [PCOLS-1:0] chk_vrd_obs_fail;
  logic [PCOLS-1:0] chk_vrd_obs_eval;
  logic [8:0] chk_vrd_first_row;
  logic [15:0] chk_vrd_exc_count;
  logic [31:0] chk_kappa;
  logic [31:0] chk_nterm;
  logic chk_dump_valid;
  logic [MLD_SLOT_W-1:0] chk_dump_slot;
  logic [9:0] chk_dump_index;
  logic [31:0] chk_dump_data;
  logic chk_dump_busy;
  logic chk_vrd_valid_dup;
  logic [MLD_SLOT_TAP_W-1:0] chk_slot_tap;
  logic [MLD_SLOT_STATE_W-1:0] chk_slot_state;

  mld_chk #(
      .ROWS (ROWS),
      .DCOLS(DCOLS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .rcv_iss_valid    (rcv_iss_valid),
      .feed_iss_ready   (feed_iss_ready),
      .rcv_iss_slot     (rcv_iss_slot),
      .rcv_iss_tile     (rcv_iss_tile),
      .rcv_iss_role     (rcv_iss_role),
      .acc_fin_valid    (acc_fin_valid),
      .acc_fin_tag      (acc_fin_tag),
      .acc_fin_data     (acc_fin_data),
      .acc_fin_dbe      (acc_fin_dbe),
      .cse_wsum_valid   (cse_wsum_valid),
      .cse_wsum_slot    (cse_wsum_slot),
      .cse_wsum         (cse_wsum),
      .cse_wabs         (cse_wabs),
      .cse_nonfinite    (cse_nonfinite),
      .chk_vrd_valid    (chk_vrd_valid),
      .chk_vrd_slot     (chk_vrd_slot),
      .chk_vrd_class    (chk_vrd_class),
      .chk_vrd_role_fail(chk_vrd_role_fail),
      .chk_vrd_obs_fail (chk_vrd_obs_fail),
      .chk_vrd_obs_eval (chk_vrd_obs_eval),
      .chk_vrd_first_row(chk_vrd_first_row),
      .chk_vrd_exc_count(chk_vrd_exc_count),
      .chk_kappa        (chk_kappa),
      .chk_nterm        (chk_nterm),
      .chk_dump_valid   (chk_dump_valid),
      .chk_dump_slot    (chk_dump_slot),
      .chk_dump_index   (chk_dump_index),
      .chk_dump_data    (chk_dump_data),
      .chk_dump_busy    (chk_dump_busy),
      .chk_vrd_valid_dup(chk_vrd_valid_dup),
      .chk_slot_tap     (chk_slot_tap),
      .chk_slot_state   (chk_slot_state)
  );

  // Follow the slot sequencing with the mld_saf shadow, as the engine does
  logic slot_mismatch;
  int slot_mismatches = 0;

  mld_saf_sh_slot u_slot_shadow (
      .clk           (clk),
      .rst_n         (rst_n),
      .chk_slot_tap  (chk_slot_tap),
      .chk_slot_state(chk_slot_state),
      .mismatch      (slot_mismatch)
  );

  always @(negedge clk) begin
    if (rst_n && slot_mismatch) slot_mismatches++;
    if (rst_n && (chk_vrd_valid_dup != chk_vrd_valid)) slot_mismatches++;
  end

  always #5 clk = !clk;

  // Threshold comparator on its own, against exact rationals
  logic [31:0] cmp_x = '0, cmp_y = '0, cmp_mag = '0;
  logic [MLD_CHK_KAPPA_W-1:0] cmp_kappa = '0;
  logic [MLD_CHK_NTERM_W-1:0] cmp_nterm = '0;
  logic cmp_onesided = 1'b0;
  logic cmp_res_valid, cmp_eval, cmp_pass;
  logic cmp_done = 1'b0;
  int cmp_checked = 0;

  mld_chk_cmp u_cmp_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmp_valid    (1'b1),
      .cmp_x        (cmp_x),
      .cmp_y        (cmp_y),
      .cmp_mag      (cmp_mag),
      .cmp_kappa    (cmp_kappa),
      .cmp_nterm    (cmp_nterm),
      .cmp_onesided (cmp_onesided),
      .cmp_res_valid(cmp_res_valid),
      .cmp_eval     (cmp_eval),
      .cmp_pass     (cmp_pass)
  );

  initial begin
    string path;
    int fd;
    logic [31:0] x, y, mag;
    logic [MLD_CHK_KAPPA_W-1:0] kappa;
    logic [MLD_CHK_NTERM_W-1:0] nterm;
    logic onesided, evaluable, passed;
    logic [1:0] expected[$];
    logic [1:0] result;
    if (!$value$plusargs("cmp=%s", path)) $fatal(1, "missing +cmp");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    wait (rst_n);
    while ($fscanf(fd, "%h %h %h %h %h %h %h %h", x, y, mag, kappa, nterm, onesided, evaluable, passed) == 8) begin
      @(negedge clk);
      {cmp_x, cmp_y, cmp_mag, cmp_kappa, cmp_nterm, cmp_onesided} = {x, y, mag, kappa, nterm, onesided};
      expected.push_back({evaluable, passed});
      if (expected.size() > MLD_CHK_CMP_LAT) begin
        result = expected.pop_front();
        cmp_checked++;
        if (cmp_eval !== result[1] || (result[1] && cmp_pass !== result[0])) begin
          if (errors < 20) $display("ERROR comparator gave %b%b, expected %b", cmp_eval, cmp_pass, result);
          errors++;
        end
      end
    end
    $display("[tb] threshold comparator: %0d checks compared", cmp_checked);
    cmp_done = 1'b1;
  end

  // Expected verdicts and dump words
  typedef struct {
    logic [1:0] slot;
    logic [1:0] cls;
    logic [PCOLS-1:0] role_fail;
    logic [PCOLS-1:0] obs_fail;
    logic [PCOLS-1:0] obs_eval;
    logic [8:0] first_row;
    logic [15:0] exc;
    logic [31:0] kappa;
    logic [31:0] nterm;
    string name;
  } verdict_t;

  typedef struct {
    logic [1:0] slot;
    logic [9:0] index;
    logic [31:0] data;
  } dump_t;

  verdict_t verdicts[$];
  dump_t dumps[$];
  longint end_cycles[$];
  longint cycle = 0;
  int errors = 0;
  int verdicts_seen = 0;
  int dumps_seen = 0;
  string class_names[4] = '{"pass", "dataexc", "located", "unlocated"};

  task automatic load_expected(string path);
    int fd;
    string command;
    verdict_t verdict;
    dump_t word;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    forever begin
      void'($fscanf(fd, "%s", command));
      if (command == "V") begin
        void'($fscanf(fd, "%h %h %h %h %h %h %h %h %h %s", verdict.slot, verdict.cls,
                      verdict.role_fail, verdict.obs_fail, verdict.obs_eval, verdict.first_row,
                      verdict.exc, verdict.kappa, verdict.nterm, verdict.name));
        verdicts.push_back(verdict);
      end else if (command == "D") begin
        void'($fscanf(fd, "%h %h %h", word.slot, word.index, word.data));
        dumps.push_back(word);
      end else begin
        break;
      end
    end
    $fclose(fd);
  endtask

  // Count cycles
  always @(posedge clk) cycle <= cycle + 1;

  // Compare every verdict with the model
  always @(posedge clk) begin
    check_kappa_q <= rst_n && chk_vrd_valid && (verdicts.size() > 0);
    if (rst_n && chk_vrd_valid) begin
      verdict_t expect_v;
      longint latency;
      if (verdicts.size() == 0) begin
        $display("ERROR unexpected verdict on slot %0d", chk_vrd_slot);
        errors++;
      end else begin
        expect_v = verdicts.pop_front();
        kappa_expect_q <= expect_v;
        latency = cycle - end_cycles.pop_front();
        verdicts_seen++;
        if (chk_vrd_slot !== expect_v.slot || chk_vrd_class !== expect_v.cls ||
            chk_vrd_role_fail !== expect_v.role_fail || chk_vrd_obs_fail !== expect_v.obs_fail ||
            chk_vrd_obs_eval !== expect_v.obs_eval || chk_vrd_first_row !== expect_v.first_row ||
            chk_vrd_exc_count !== expect_v.exc) begin
          $display("ERROR %s: got slot %0d %s role %h obs %h/%h row %h exc %0d, expected slot %0d %s role %h obs %h/%h row %h exc %0d",
                   expect_v.name, chk_vrd_slot, class_names[chk_vrd_class], chk_vrd_role_fail,
                   chk_vrd_obs_fail, chk_vrd_obs_eval, chk_vrd_first_row, chk_vrd_exc_count,
                   expect_v.slot, class_names[expect_v.cls], expect_v.role_fail,
                   expect_v.obs_fail, expect_v.obs_eval, expect_v.first_row, expect_v.exc);
          errors++;
        end else begin
          $display("[tb] verdict %-26s %-9s role_fail %h obs_fail %h first_row %h exc %0d", expect_v.name,
                   class_names[chk_vrd_class], chk_vrd_role_fail, chk_vrd_obs_fail,
                   chk_vrd_first_row, chk_vrd_exc_count);
        end
        if (latency != VERDICT_LAT) begin
          $display("ERROR %s: verdict %0d cycles after the last row, expected %0d", expect_v.name,
                   latency, VERDICT_LAT);
          errors++;
        end
      end
    end
  end

  // Kappa and n follow the last FP tile one cycle after its verdict
  logic check_kappa_q = 1'b0;
  verdict_t kappa_expect_q;
  always @(posedge clk) begin
    if (check_kappa_q && (chk_kappa !== kappa_expect_q.kappa || chk_nterm !== kappa_expect_q.nterm)) begin
      $display("ERROR %s: kappa %0d n %0d, expected %0d %0d", kappa_expect_q.name, chk_kappa, chk_nterm,
               kappa_expect_q.kappa, kappa_expect_q.nterm);
      errors++;
    end
  end

  // Compare dump words in order
  always @(posedge clk) begin
    if (rst_n && chk_dump_valid) begin
      dump_t expect_d;
      if (dumps.size() == 0) begin
        $display("ERROR unexpected dump word %0d", chk_dump_index);
        errors++;
      end else begin
        expect_d = dumps.pop_front();
        dumps_seen++;

        // Only the closing word of a record may leave after the busy flag drops
        if (!chk_dump_busy && dumps.size() != 0 && dumps[0].index != 0) begin
          $display("ERROR dump word %0d left with chk_dump_busy low", chk_dump_index);
          errors++;
        end
        if (chk_dump_slot !== expect_d.slot || chk_dump_index !== expect_d.index ||
            chk_dump_data !== expect_d.data) begin
          $display("ERROR dump word: got slot %0d index %0d data %h, expected slot %0d index %0d data %h",
                   chk_dump_slot, chk_dump_index, chk_dump_data, expect_d.slot, expect_d.index,
                   expect_d.data);
          errors++;
        end
      end
    end
  end

  // Drive the stimulus, one command per cycle
  initial begin
    string stim_path, exp_path, command;
    int fd;
    int gap;
    logic [MLD_TC_W-1:0] tile;
    logic [PCOLS*MLD_ROLE_W-1:0] role;
    logic [MLD_RT_W-1:0] tag;
    logic [PCOLS-1:0] dbe;
    logic [PCOLS*32-1:0] data;
    logic [WSUM_W-1:0] wsum, wabs;
    logic [1:0] slot;
    logic flag;

    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("exp=%s", exp_path)) begin
      $fatal(1, "missing +stim or +exp");
    end
    load_expected(exp_path);
    $display("[tb] DCOLS %0d, %0d verdicts and %0d dump words expected, verdict latency %0d",
             DCOLS, verdicts.size(), dumps.size(), VERDICT_LAT);
    fd = $fopen(stim_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", stim_path);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    forever begin
      void'($fscanf(fd, "%s", command));
      rcv_iss_valid = 1'b0;
      cse_wsum_valid = 1'b0;
      acc_fin_valid = 1'b0;
      if (command == "I") begin
        void'($fscanf(fd, "%h %h %h", slot, tile, role));
        rcv_iss_valid = 1'b1;
        rcv_iss_slot = slot;
        rcv_iss_tile = tile;
        rcv_iss_role = role;
        @(negedge clk);
      end else if (command == "W") begin
        void'($fscanf(fd, "%h %h %h %h", slot, flag, wsum, wabs));
        cse_wsum_valid = 1'b1;
        cse_wsum_slot = slot;
        cse_nonfinite = flag;
        cse_wsum = wsum;
        cse_wabs = wabs;
        @(negedge clk);
      end else if (command == "R") begin
        void'($fscanf(fd, "%h %h %h %h", tag, dbe, data, flag));
        acc_fin_valid = 1'b1;
        acc_fin_tag = tag;
        acc_fin_dbe = dbe;
        acc_fin_data = data;
        if (flag) end_cycles.push_back(cycle);
        @(negedge clk);
      end else if (command == "G") begin
        void'($fscanf(fd, "%h", gap));
        repeat (gap) @(negedge clk);
      end else begin
        break;
      end
    end
    rcv_iss_valid = 1'b0;
    cse_wsum_valid = 1'b0;
    acc_fin_valid = 1'b0;
    repeat (200) @(negedge clk);
    wait (cmp_done);

    if (slot_mismatches != 0) begin
      $display("ERROR slot sequencing or verdict valid differs from its shadow in %0d cycles", slot_mismatches);
      errors++;
    end
    if (chk_dump_busy) begin
      $display("ERROR chk_dump_busy still high after the last dump");
      errors++;
    end
    if (verdicts.size() != 0 || dumps.size() != 0) begin
      $display("ERROR %0d verdicts and %0d dump words never arrived", verdicts.size(), dumps.size());
      errors++;
    end
    $display("[tb] %0d verdicts and %0d dump words checked, %0d errors", verdicts_seen, dumps_seen,
             errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
