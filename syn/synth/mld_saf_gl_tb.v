// Safety monitor netlist reset check
`timescale 1ps / 1ps

module mld_saf_gl_tb;
  reg clk;
  reg rst_n;
  reg [511:0] stimulus;
  integer cycle;
  integer failures;
  integer checks;

  wire saf_tcnt_valid;
  wire [1:0] saf_tcnt_slot;
  wire saf_tcnt_ok;
  wire saf_st_mismatch_valid;
  wire saf_st_mismatch_tag;
  wire saf_fatal;
  wire saf_nonfatal;
  wire [7:0] saf_cause;
  wire alarm_fatal;
  wire alarm_fatal_n;
  wire alarm_nonfatal;
  wire alarm_nonfatal_n;
  wire [7:0] alarm_cause;

  mld_saf dut (
      .clk(clk),
      .rst_n(rst_n),
      .rcv_iss_valid(stimulus[0]),
      .feed_iss_ready(stimulus[1]),
      .rcv_iss_slot(stimulus[3:2]),
      .rcv_iss_tile(stimulus[197:4]),
      .cmd_vcfg(stimulus[335:198]),
      .feed_row_valid(stimulus[336]),
      .feed_row_tag(stimulus[353:337]),
      .pea_res_valid(stimulus[354]),
      .pea_res_valid_dup(stimulus[355]),
      .pea_res_tag(stimulus[372:356]),
      .acc_fin_valid(stimulus[373]),
      .acc_fin_tag(stimulus[390:374]),
      .vpu_row_valid(stimulus[391]),
      .vpu_row_slot(stimulus[393:392]),
      .vpu_wr_req_valid(stimulus[394]),
      .spm_vwr_req_ready(stimulus[395]),
      .vpu_wr_slot(stimulus[397:396]),
      .chk_vrd_valid(stimulus[398]),
      .chk_vrd_slot(stimulus[400:399]),
      .vpu_tend_valid(stimulus[401]),
      .vpu_tend_slot(stimulus[403:402]),
      .m_axi_wvalid(stimulus[404]),
      .m_axi_wready(stimulus[405]),
      .dma_st_beats_valid(stimulus[406]),
      .dma_st_beats(stimulus[422:407]),
      .dma_st_id(stimulus[428:423]),
      .dma_st_tag(stimulus[429]),
      .cmd_st_exp_valid(stimulus[430]),
      .cmd_st_exp_beats(stimulus[446:431]),
      .cmd_st_exp_id(stimulus[452:447]),
      .cmd_st_exp_tag(stimulus[453]),
      .rcv_fatal(stimulus[454]),
      .saf_tcnt_valid(saf_tcnt_valid),
      .saf_tcnt_slot(saf_tcnt_slot),
      .saf_tcnt_ok(saf_tcnt_ok),
      .saf_st_mismatch_valid(saf_st_mismatch_valid),
      .saf_st_mismatch_tag(saf_st_mismatch_tag),
      .saf_fatal(saf_fatal),
      .saf_nonfatal(saf_nonfatal),
      .saf_cause(saf_cause),
      .alarm_fatal(alarm_fatal),
      .alarm_fatal_n(alarm_fatal_n),
      .alarm_nonfatal(alarm_nonfatal),
      .alarm_nonfatal_n(alarm_nonfatal_n),
      .alarm_cause(alarm_cause)
  );

  wire [22:0] control = {
    saf_tcnt_valid,
    saf_st_mismatch_valid,
    saf_fatal,
    saf_nonfatal,
    saf_cause,
    alarm_fatal,
    alarm_fatal_n,
    alarm_nonfatal,
    alarm_nonfatal_n,
    alarm_cause
  };

  always #1250 clk = !clk;

  // Check one sample of the control outputs
  task check_known;
    input [8*16-1:0] phase;
    begin
      checks = checks + 1;
      if (^control === 1'bx) begin
        failures = failures + 1;
        $display("[gl] FAIL %0s cycle %0d: control outputs %b", phase, cycle, control);
      end
    end
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    failures = 0;
    checks = 0;

    // Hold every input unknown, then idle, while reset is asserted
    stimulus = {512{1'bx}};
    for (cycle = 0; cycle < 4; cycle = cycle + 1) @(negedge clk);
    stimulus = 512'd0;
    for (cycle = 4; cycle < 8; cycle = cycle + 1) begin
      @(negedge clk);
      check_known("in reset");
    end
    $display("[gl] reset held for 8 cycles, alarms %b %b %b %b cause %h", alarm_fatal,
             alarm_fatal_n, alarm_nonfatal, alarm_nonfatal_n, alarm_cause);

    // Release reset and idle
    rst_n = 1'b1;
    for (cycle = 8; cycle < 40; cycle = cycle + 1) begin
      @(negedge clk);
      check_known("after reset");
    end

    // Expect the idle state to raise no alarm
    if (alarm_fatal !== 1'b0 || alarm_fatal_n !== 1'b1 || alarm_nonfatal !== 1'b0 ||
        alarm_nonfatal_n !== 1'b1 || saf_tcnt_valid !== 1'b0) begin
      failures = failures + 1;
      $display("[gl] FAIL idle state: alarms %b %b %b %b tcnt_valid %b", alarm_fatal,
               alarm_fatal_n, alarm_nonfatal, alarm_nonfatal_n, saf_tcnt_valid);
    end
    $display("[gl] %0d samples of %0d control bits, %0d failures", checks, 23, failures);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
