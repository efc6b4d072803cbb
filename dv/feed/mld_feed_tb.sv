// Feed and checksum encoder testbench

module mld_feed_tb;
  parameter ROWS = 8;
  parameter DCOLS = 8;
  parameter SPM_KIB = 64;
  localparam L = 3;
  localparam PCOLS = DCOLS + 3;
  localparam WORDS = SPM_KIB * 1024 / 64;
  localparam AW = $clog2(SPM_KIB * 1024);
  localparam HIST = 4 * L * ROWS;

  `include "mld_defs.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic rcv_iss_valid;
  logic feed_iss_ready;
  logic [MLD_SLOT_W-1:0] rcv_iss_slot;
  logic [MLD_TC_W-1:0] rcv_iss_tile;
  logic [PCOLS*MLD_ROLE_W-1:0] rcv_iss_role;
  logic [PCOLS*MLD_SEL_W-1:0] rcv_iss_sel;
  logic [4*8-1:0] cmd_a_slices;
  logic [8*8-1:0] cmd_b_slices;
  logic [2*MLD_CCFG_W-1:0] cmd_ccfg;
  logic feed_act_req_valid;
  logic spm_act_req_ready;
  logic [AW-1:0] feed_act_req_addr;
  logic spm_act_rsp_valid;
  logic [511:0] spm_act_rsp_data;
  logic [15:0] spm_act_rsp_poison;
  logic feed_wgt_req_valid;
  logic spm_wgt_req_ready;
  logic [AW-1:0] feed_wgt_req_addr;
  logic spm_wgt_rsp_valid;
  logic [511:0] spm_wgt_rsp_data;
  logic [15:0] spm_wgt_rsp_poison;
  logic vpu_credit;
  logic [ROWS*MLD_ACT_W-1:0] feed_act;
  logic feed_row_valid;
  logic [MLD_RT_W-1:0] feed_row_tag;
  logic feed_wld_valid;
  logic [$clog2(ROWS)-1:0] feed_wld_k;
  logic feed_wld_buf;
  logic feed_wld_int;
  logic [DCOLS*MLD_OP_W-1:0] feed_wld_narrow;
  logic [2*MLD_WOP_W-1:0] feed_wld_wide;
  logic [PCOLS*MLD_SEL_W-1:0] feed_wld_sel;
  logic feed_poison_valid;
  logic [MLD_SLOT_W-1:0] feed_poison_slot;
  logic [AW-1:0] feed_poison_addr;
  logic [17:0] feed_seq_state;
  // Safety monitor taps, not checked here
  logic feed_row_valid_dup;
  logic feed_win_valid_dup;
  logic feed_wld_valid_dup;
  logic feed_poison_valid_dup;
  logic cse_wsum_valid_dup;
  logic [MLD_TC_W+MLD_SLOT_W+2*MLD_CCFG_W+98:0] feed_seq_tap;
  logic feed_cse_wrow_valid;
  logic [DCOLS*MLD_OP_W-1:0] feed_cse_wrow;
  logic feed_cse_wrow_int;
  logic feed_cse_wrow_first;
  logic feed_cse_wrow_last;
  logic [MLD_SLOT_W-1:0] feed_cse_wrow_slot;
  logic feed_cse_arow_valid;
  logic [ROWS*MLD_OP_W-1:0] feed_cse_arow;
  logic feed_cse_arow_int;
  logic feed_cse_arow_first;
  logic feed_cse_arow_last;
  logic feed_cse_arow_chk;
  logic feed_cse_arow_tend;
  logic cse_wrow_ready;
  logic cse_wide_valid;
  logic [2*MLD_WOP_W-1:0] cse_wide;
  logic cse_chk_valid;
  logic [5*ROWS*MLD_OP_W-1:0] cse_chk_row;
  logic cse_wsum_valid;
  logic [MLD_SLOT_W-1:0] cse_wsum_slot;
  logic [(DCOLS+2)*32-1:0] cse_wsum;
  logic [(DCOLS+2)*32-1:0] cse_wabs;
  logic cse_nonfinite;

  // Window stream, idle in this bench
  logic feed_win_valid;
  logic vpu_win_ready = 1'b1;
  logic [MLD_SLOT_W-1:0] feed_win_slot;
  logic [MLD_WK_W-1:0] feed_win_kind;
  logic [MLD_WTAP_W-1:0] feed_win_tap;
  logic feed_win_plast;
  logic feed_win_rlast;
  logic feed_win_tlast;
  logic [DCOLS*MLD_WOP_W-1:0] feed_win_data;
  logic [DCOLS-1:0] feed_win_par;
  logic feed_cse_win_valid;
  logic feed_act_req_valid_dup;
  logic feed_wgt_req_valid_dup;
  logic feed_cse_win_valid_dup;
  logic [DCOLS*MLD_OP_W-1:0] feed_cse_win_data;
  logic [MLD_WTAP_W-1:0] feed_cse_win_tap;
  logic [1:0] feed_cse_win_phase;
  logic feed_cse_win_fresh;
  logic feed_cse_win_last;
  logic feed_cse_win_int;
  logic [MLD_WTAP_W-1:0] feed_cse_win_rtap;
  logic feed_cse_win_rabs;
  logic cse_win_ready;
  logic [DCOLS*MLD_WOP_W-1:0] cse_win_sum;

  mld_feed #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB),
      .L(L)
  ) u_feed (
      .*
  );

  mld_cse #(
      .ROWS (ROWS),
      .DCOLS(DCOLS)
  ) u_cse (
      .*
  );

  // Scratchpad image
  logic [511:0] mem[0:WORDS-1];
  logic [15:0] poison[0:WORDS-1];
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // In-order read port with random ready and latency
  class read_port;
    int due[$];
    int addr[$];
    int last_due = 0;
  endclass

  // Run the ports and credits at full rate to measure throughput
  bit full_rate = $test$plusargs("full_rate");

  read_port act_port = new();
  read_port wgt_port = new();

  always @(posedge clk) begin
    spm_act_req_ready <= full_rate || ($urandom_range(0, 9) < 8);
    spm_wgt_req_ready <= full_rate || ($urandom_range(0, 9) < 7);
  end

  task automatic port_step(read_port port, input logic req_valid, input logic req_ready,
                           input logic [AW-1:0] req_addr, output logic rsp_valid,
                           output logic [511:0] rsp_data, output logic [15:0] rsp_poison);
    int when;
    if (req_valid && req_ready) begin
      when = cycle + ($test$plusargs("fixed_latency") ? 4 : $urandom_range(3, 6));
      if (when <= port.last_due) when = port.last_due + 1;
      port.last_due = when;
      port.due.push_back(when);
      port.addr.push_back(req_addr >> 6);
    end
    rsp_valid  = 1'b0;
    rsp_data   = 512'd0;
    rsp_poison = 16'd0;
    if (port.due.size() > 0 && port.due[0] <= cycle) begin
      void'(port.due.pop_front());
      rsp_valid  = 1'b1;
      rsp_data   = mem[port.addr[0]];
      rsp_poison = poison[port.addr[0]];
      void'(port.addr.pop_front());
    end
  endtask

  always @(posedge clk) begin
    logic v;
    logic [511:0] d;
    logic [15:0] p;
    if (!rst_n) begin
      spm_act_rsp_valid <= 1'b0;
      spm_wgt_rsp_valid <= 1'b0;
    end else begin
      port_step(act_port, feed_act_req_valid, spm_act_req_ready, feed_act_req_addr, v, d, p);
      spm_act_rsp_valid  <= v;
      spm_act_rsp_data   <= d;
      spm_act_rsp_poison <= p;
      port_step(wgt_port, feed_wgt_req_valid, spm_wgt_req_ready, feed_wgt_req_addr, v, d, p);
      spm_wgt_rsp_valid  <= v;
      spm_wgt_rsp_data   <= d;
      spm_wgt_rsp_poison <= p;
    end
  end

  // Post-processor credits come back slowly
  int credit_due[$];
  always @(posedge clk) begin
    if (!rst_n) begin
      vpu_credit <= 1'b0;
    end else begin
      if (feed_row_valid && feed_row_tag[MLD_RT_LAST]
          && feed_row_tag[MLD_RT_KIND_LSB+:MLD_RK_W] == MLD_RK_DATA)
        credit_due.push_back(cycle + (full_rate ? 40 : $urandom_range(30, 120)));
      vpu_credit <= 1'b0;
      if (credit_due.size() > 0 && credit_due[0] <= cycle && (full_rate || $urandom_range(0, 2) != 0)) begin
        void'(credit_due.pop_front());
        vpu_credit <= 1'b1;
      end
    end
  end

  // Slices arrive one at a time, or are all present when measuring throughput
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_a_slices <= '0;
      cmd_b_slices <= '0;
    end else if (full_rate) begin
      cmd_a_slices <= '1;
      cmd_b_slices <= '1;
    end else if (cycle % 37 == 0) begin
      for (int b = 0; b < 4; b++)
      if (cmd_a_slices[b*8+:8] != 8'hFF) cmd_a_slices[b*8+:8] <= cmd_a_slices[b*8+:8] + 1;
      for (int b = 0; b < 8; b++)
      if (cmd_b_slices[b*8+:8] != 8'hFF) cmd_b_slices[b*8+:8] <= cmd_b_slices[b*8+:8] + 1;
    end
  end

  // Reassemble skewed rows
  logic hist_valid[HIST];
  logic [MLD_RT_W-1:0] hist_tag[HIST];
  int hist_cycle[HIST];
  logic [MLD_ACT_W-1:0] hist_lane[HIST][ROWS];
  int fd;
  int rows_seen = 0;
  int last_activity = 0;

  initial begin
    for (int index = 0; index < HIST; index++) begin
      hist_valid[index] = 1'b0;
      hist_cycle[index] = -1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      int slot_index;
      slot_index = cycle % HIST;
      hist_valid[slot_index] = feed_row_valid;
      hist_tag[slot_index] = feed_row_tag;
      hist_cycle[slot_index] = cycle;
      for (int k = 0; k < ROWS; k++) begin
        int source;
        source = (cycle - L * k + HIST) % HIST;
        if (cycle >= L * k && hist_valid[source] && hist_cycle[source] == cycle - L * k)
          hist_lane[source][k] = feed_act[k*MLD_ACT_W+:MLD_ACT_W];
      end
      begin
        int done_index;
        done_index = (cycle - L * (ROWS - 1) + HIST) % HIST;
        if (cycle >= L * (ROWS - 1) && hist_valid[done_index]
            && hist_cycle[done_index] == cycle - L * (ROWS - 1)) begin
          $fwrite(fd, "ROW %0d %05x", hist_cycle[done_index], hist_tag[done_index]);
          for (int k = 0; k < ROWS; k++) $fwrite(fd, " %06x", hist_lane[done_index][k]);
          $fwrite(fd, "\n");
          rows_seen++;
          last_activity = cycle;
        end
      end
      if (feed_wld_valid) begin
        $fwrite(fd, "WLD %0d %0d %0d %0d %x %x %x\n", cycle, feed_wld_k, feed_wld_buf,
                feed_wld_int, feed_wld_narrow, feed_wld_wide, feed_wld_sel);
        last_activity = cycle;
      end
      if (cse_wsum_valid) begin
        $fwrite(fd, "WSUM %0d %0d %0d %x %x\n", cycle, cse_wsum_slot, cse_nonfinite, cse_wsum,
                cse_wabs);
        last_activity = cycle;
      end
      if (feed_poison_valid)
        $fwrite(fd, "POISON %0d %0d %x\n", cycle, feed_poison_slot, feed_poison_addr);
    end
  end

  // Fail on a stall instead of running into the wall-clock limit
  localparam WATCHDOG = 5000;
  always @(posedge clk) begin
    if (rst_n && (cycle - last_activity > WATCHDOG)) begin
      $display("[tb] cycle %0d watchdog: no row, weight load or issue for %0d cycles", cycle, WATCHDOG);
      $display("TEST FAILED: watchdog");
      $fatal(1, "feed stalled");
    end
  end

  // Compare the duplicated valids with their primaries
  always @(posedge clk) begin
    if (rst_n && ({feed_act_req_valid_dup, feed_wgt_req_valid_dup, feed_cse_win_valid_dup} !==
                  {feed_act_req_valid, feed_wgt_req_valid, feed_cse_win_valid})) begin
      $display("[tb] cycle %0d duplicated valid differs from its primary", cycle);
      $display("TEST FAILED: duplicate");
      $fatal(1, "duplicate mismatch");
    end
  end

  // Log every accepted tile
  always @(posedge clk) begin
    if ($test$plusargs("trace") && cycle > 670 && cycle < 690)
      $display(
          "[trace] %0d valid %0d ready %0d state %x",
          cycle,
          rcv_iss_valid,
          feed_iss_ready,
          feed_seq_state
      );
    if (rst_n && rcv_iss_valid && feed_iss_ready)
      $display(
          "[tb] cycle %0d feed accepted slot %0d, K %0d, M %0d",
          cycle,
          rcv_iss_slot,
          rcv_iss_tile[MLD_TC_KLEN_LSB+:MLD_TC_KLEN_W],
          rcv_iss_tile[MLD_TC_MROWS_LSB+:MLD_TC_MROWS_W]
      );
  end

  // Issue tiles from the case file
  initial begin
    string case_dir;
    int tf;
    int slot;
    logic [MLD_TC_W-1:0] tile;
    logic [PCOLS*MLD_SEL_W-1:0] sel;
    logic [MLD_CCFG_W-1:0] geometry;
    int tag;
    int issued = 0;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "no +case");
    $readmemh({case_dir, "/mem.hex"}, mem);
    $readmemh({case_dir, "/poison.hex"}, poison);
    fd = $fopen({case_dir, "/sim.log"}, "w");
    tf = $fopen({case_dir, "/tiles.txt"}, "r");
    if (fd == 0 || tf == 0) $fatal(1, "cannot open case files in %s", case_dir);
    rcv_iss_valid = 1'b0;
    rcv_iss_role  = '0;
    rcv_iss_slot  = '0;
    rcv_iss_tile  = '0;
    rcv_iss_sel   = '0;
    cmd_ccfg      = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    while ($fscanf(
        tf, "%d %h %h %h", slot, tile, sel, geometry
    ) == 4) begin
      repeat ($urandom_range(1, 20)) @(posedge clk);
      // Change a job's geometry only once the feed has drained, as mld_cmd does between jobs
      tag = int'(tile[MLD_TC_TAG]);
      if (cmd_ccfg[tag*MLD_CCFG_W+:MLD_CCFG_W] != geometry) begin
        while (feed_seq_state[1:0] != 2'd0 || feed_seq_state[4:3] != 2'd0) @(posedge clk);
        cmd_ccfg[tag*MLD_CCFG_W+:MLD_CCFG_W] <= geometry;
        @(posedge clk);
      end
      rcv_iss_valid <= 1'b1;
      rcv_iss_slot  <= slot[MLD_SLOT_W-1:0];
      rcv_iss_tile  <= tile;
      rcv_iss_sel   <= sel;
      @(negedge clk);
      while (!feed_iss_ready) @(negedge clk);
      @(posedge clk);
      rcv_iss_valid <= 1'b0;
      issued++;
      $display("[tb] cycle %0d issued tile %0d to slot %0d", cycle, issued, slot);
      last_activity = cycle;
    end
    while (cycle - last_activity < 1500 && cycle < 400000) @(posedge clk);
    $display("[tb] cycle %0d idle, %0d rows seen", cycle, rows_seen);
    $fwrite(fd, "DONE %0d\n", cycle);
    $fclose(fd);
    $finish;
  end

endmodule
