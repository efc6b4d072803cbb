// Safety monitor testbench

module mld_saf_tb;
  parameter ROWS = 8;
  parameter DCOLS = 8;

  `include "mld_defs.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic rcv_iss_valid;
  logic feed_iss_ready;
  logic [1:0] rcv_iss_slot;
  logic [MLD_TC_W-1:0] rcv_iss_tile;
  logic [2*MLD_VCFG_W-1:0] cmd_vcfg;
  logic feed_row_valid;
  logic [MLD_RT_W-1:0] feed_row_tag;
  logic pea_res_valid;
  logic pea_res_valid_dup;
  logic [MLD_RT_W-1:0] pea_res_tag;
  logic acc_fin_valid;
  logic [MLD_RT_W-1:0] acc_fin_tag;
  logic vpu_row_valid;
  logic [1:0] vpu_row_slot;
  logic vpu_wr_req_valid;
  logic spm_vwr_req_ready;
  logic [1:0] vpu_wr_slot;
  logic chk_vrd_valid;
  logic [1:0] chk_vrd_slot;
  logic vpu_tend_valid;
  logic [1:0] vpu_tend_slot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic dma_st_beats_valid;
  logic [15:0] dma_st_beats;
  logic [5:0] dma_st_id;
  logic dma_st_tag;
  logic cmd_st_exp_valid;
  logic [15:0] cmd_st_exp_beats;
  logic [5:0] cmd_st_exp_id;
  logic cmd_st_exp_tag;
  logic rcv_fatal;
  logic saf_tcnt_valid;
  logic [1:0] saf_tcnt_slot;
  logic saf_tcnt_ok;
  logic saf_st_mismatch_valid;
  logic saf_st_mismatch_tag;
  logic saf_fatal;
  logic saf_nonfatal;
  logic [7:0] saf_cause;
  logic alarm_fatal;
  logic alarm_fatal_n;
  logic alarm_nonfatal;
  logic alarm_nonfatal_n;
  logic [7:0] alarm_cause;

  mld_saf #(
      .ROWS (ROWS),
      .DCOLS(DCOLS)
  ) dut (
      .*
  );

  int errors = 0;
  int tcnt_seen[4];
  logic tcnt_ok[4];
  int mismatches = 0;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR: %s", msg);
  endtask

  always @(posedge clk) begin
    if (rst_n && saf_tcnt_valid) begin
      tcnt_seen[saf_tcnt_slot]++;
      tcnt_ok[saf_tcnt_slot] = saf_tcnt_ok;
    end
    if (rst_n && saf_st_mismatch_valid) mismatches++;
  end

  function automatic logic [MLD_RT_W-1:0] tag_of(input int slot);
    logic [MLD_RT_W-1:0] t = '0;
    t[MLD_RT_SLOT_LSB+:2] = slot[1:0];
    return t;
  endfunction

  // Run one tile through every tap, dropping one element at the chosen tap
  task automatic run_tile(input int slot, input int mrows, input int klen, input int fp,
                          input int chken, input int drop_tap);
    int passes = (klen + ROWS - 1) / ROWS;
    int checks = (chken != 0) ? ((fp != 0) ? 5 : 3) : 0;
    int per_pass = mrows + checks;
    logic [MLD_TC_W-1:0] t = '0;
    t[MLD_TC_FMTA_LSB+:2] = (fp != 0) ? MLD_FMT_BF16 : MLD_FMT_INT8;
    t[MLD_TC_CHKEN] = chken[0];
    t[MLD_TC_MROWS_LSB+:9] = mrows[8:0];
    t[MLD_TC_KLEN_LSB+:13] = klen[12:0];
    t[MLD_TC_NCOLS_LSB+:6] = 6'd8;
    @(negedge clk);
    rcv_iss_valid = 1'b1;
    rcv_iss_slot  = slot[1:0];
    rcv_iss_tile  = t;
    @(negedge clk);
    rcv_iss_valid = 1'b0;
    for (int i = 0; i < passes * per_pass; i++) begin
      feed_row_valid = !(drop_tap == 0 && i == 3);
      feed_row_tag = tag_of(slot);
      pea_res_valid = !(drop_tap == 1 && i == 5);
      pea_res_valid_dup = pea_res_valid;
      pea_res_tag = tag_of(slot);
      acc_fin_valid = (i >= (passes - 1) * per_pass) && !(drop_tap == 2 && i == passes * per_pass - 1);
      acc_fin_tag = tag_of(slot);
      vpu_row_valid = (i < mrows) && !(drop_tap == 3 && i == 0);
      vpu_row_slot = slot[1:0];
      vpu_wr_req_valid = (i < mrows) && !(drop_tap == 4 && i == 1);
      vpu_wr_slot = slot[1:0];
      @(negedge clk);
    end
    feed_row_valid = 1'b0;
    pea_res_valid = 1'b0;
    pea_res_valid_dup = 1'b0;
    acc_fin_valid = 1'b0;
    vpu_row_valid = 1'b0;
    vpu_wr_req_valid = 1'b0;
    chk_vrd_valid = 1'b1;
    chk_vrd_slot = slot[1:0];
    @(negedge clk);
    chk_vrd_valid = 1'b0;
    repeat (3) @(negedge clk);
    vpu_tend_valid = 1'b1;
    vpu_tend_slot  = slot[1:0];
    @(negedge clk);
    vpu_tend_valid = 1'b0;
    repeat (4) @(negedge clk);
    if (tcnt_seen[slot] != 1) fail($sformatf("slot %0d: %0d count results", slot, tcnt_seen[slot]));
    if (tcnt_ok[slot] != (drop_tap < 0))
      fail($sformatf(
           "slot %0d: count result %0d with drop at tap %0d", slot, tcnt_ok[slot], drop_tap));
    tcnt_seen[slot] = 0;
    $display("[saf] tile in slot %0d, %0d rows over %0d passes, drop at tap %0d: count ok %0d",
             slot, mrows, passes, drop_tap, tcnt_ok[slot]);
  endtask

  // One store with its expectation, beats and completion report
  task automatic run_store(input int id, input int expect_beats, input int sent_beats,
                           input int reported);
    @(negedge clk);
    cmd_st_exp_valid = 1'b1;
    cmd_st_exp_beats = expect_beats[15:0];
    cmd_st_exp_id = id[5:0];
    cmd_st_exp_tag = id[0];
    @(negedge clk);
    cmd_st_exp_valid = 1'b0;
    for (int b = 0; b < sent_beats; b++) begin
      m_axi_wvalid = 1'b1;
      m_axi_wready = ($urandom % 3) != 0;
      @(negedge clk);
      while (!m_axi_wready) begin
        m_axi_wready = 1'b1;
        @(negedge clk);
      end
    end
    m_axi_wvalid = 1'b0;
    repeat (2) @(negedge clk);
    dma_st_beats_valid = 1'b1;
    dma_st_beats = reported[15:0];
    dma_st_id = id[5:0];
    dma_st_tag = id[0];
    @(negedge clk);
    dma_st_beats_valid = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  initial begin
    rcv_iss_valid = 0;
    feed_iss_ready = 1;
    cmd_vcfg = '0;
    feed_row_valid = 0;
    pea_res_valid = 0;
    pea_res_valid_dup = 0;
    acc_fin_valid = 0;
    vpu_row_valid = 0;
    vpu_wr_req_valid = 0;
    spm_vwr_req_ready = 1;
    chk_vrd_valid = 0;
    vpu_tend_valid = 0;
    m_axi_wvalid = 0;
    m_axi_wready = 0;
    dma_st_beats_valid = 0;
    cmd_st_exp_valid = 0;
    rcv_fatal = 0;
    for (int s = 0; s < 4; s++) tcnt_seen[s] = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    repeat (2) @(negedge clk);

    // Clean tiles, then one dropped element at each tap
    run_tile(0, 5, 20, 0, 1, -1);
    run_tile(1, 3, 8, 1, 1, -1);
    run_tile(2, 7, 33, 1, 0, -1);
    for (int tap = 0; tap < 5; tap++) run_tile(tap % 4, 6, 17, tap % 2, 1, tap);
    if (alarm_fatal || alarm_nonfatal) fail("alarm raised by tile counts");

    // Stores with matching and short beat counts
    run_store(1, 4, 4, 4);
    run_store(2, 3, 3, 3);
    if (mismatches != 0 || alarm_nonfatal) fail("mismatch on a clean store");
    run_store(3, 4, 3, 3);
    if (mismatches != 1) fail($sformatf("%0d mismatches after a short store", mismatches));
    if (!alarm_nonfatal || alarm_nonfatal_n || alarm_cause != 8'h10)
      fail("non-fatal alarm or cause wrong");
    $display("[saf] stores checked, %0d mismatch, cause %h", mismatches, alarm_cause);

    // Duplicated row valid disagrees once
    @(negedge clk);
    pea_res_valid = 1'b1;
    pea_res_valid_dup = 1'b0;
    @(negedge clk);
    pea_res_valid = 1'b0;
    repeat (3) @(negedge clk);
    if (!alarm_fatal || alarm_fatal_n || !saf_fatal)
      fail("fatal alarm missing after a row valid mismatch");
    if (alarm_cause != 8'h10) fail("first cause overwritten");
    $display("[saf] duplicate row valid mismatch raised fatal %0d, cause %h", alarm_fatal,
             alarm_cause);

    // A recovery fatal after reset sets its own cause
    rst_n = 0;
    repeat (2) @(negedge clk);
    rst_n = 1;
    if (alarm_fatal || !alarm_fatal_n || alarm_cause != 8'h00) fail("alarms not cleared by reset");
    rcv_fatal = 1;
    repeat (3) @(negedge clk);
    if (!alarm_fatal || alarm_cause != 8'h01) fail("recovery fatal not reported");
    $display("[saf] recovery fatal raised fatal %0d, cause %h", alarm_fatal, alarm_cause);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
