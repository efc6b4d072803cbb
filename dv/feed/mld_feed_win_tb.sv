// Window stream testbench

module mld_feed_win_tb;
  parameter ROWS = 8;
  parameter DCOLS = 8;
  parameter SPM_KIB = 64;
  parameter L = 3;
  localparam PCOLS = DCOLS + 3;
  localparam WORDS = SPM_KIB * 1024 / 64;
  localparam AW = $clog2(SPM_KIB * 1024);
  localparam MAX_TILES = 64;
  localparam WATCHDOG = 400000;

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
  logic feed_win_valid;
  logic vpu_win_ready;
  logic [MLD_SLOT_W-1:0] feed_win_slot;
  logic [MLD_WK_W-1:0] feed_win_kind;
  logic [MLD_WTAP_W-1:0] feed_win_tap;
  logic feed_win_plast;
  logic feed_win_rlast;
  logic feed_win_tlast;
  logic [DCOLS*MLD_WOP_W-1:0] feed_win_data;
  logic feed_cse_win_valid;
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
      .clk(clk),
      .rst_n(rst_n),
      .rcv_iss_valid(rcv_iss_valid),
      .feed_iss_ready(feed_iss_ready),
      .rcv_iss_slot(rcv_iss_slot),
      .rcv_iss_tile(rcv_iss_tile),
      .rcv_iss_role(rcv_iss_role),
      .rcv_iss_sel(rcv_iss_sel),
      .cmd_a_slices(cmd_a_slices),
      .cmd_b_slices(cmd_b_slices),
      .cmd_ccfg(cmd_ccfg),
      .feed_act_req_valid(feed_act_req_valid),
      .spm_act_req_ready(spm_act_req_ready),
      .feed_act_req_addr(feed_act_req_addr),
      .spm_act_rsp_valid(spm_act_rsp_valid),
      .spm_act_rsp_data(spm_act_rsp_data),
      .spm_act_rsp_poison(spm_act_rsp_poison),
      .feed_wgt_req_valid(feed_wgt_req_valid),
      .spm_wgt_req_ready(spm_wgt_req_ready),
      .feed_wgt_req_addr(feed_wgt_req_addr),
      .spm_wgt_rsp_valid(spm_wgt_rsp_valid),
      .spm_wgt_rsp_data(spm_wgt_rsp_data),
      .spm_wgt_rsp_poison(spm_wgt_rsp_poison),
      .vpu_credit(vpu_credit),
      .feed_act(feed_act),
      .feed_row_valid(feed_row_valid),
      .feed_row_tag(feed_row_tag),
      .feed_wld_valid(feed_wld_valid),
      .feed_wld_k(feed_wld_k),
      .feed_wld_buf(feed_wld_buf),
      .feed_wld_int(feed_wld_int),
      .feed_wld_narrow(feed_wld_narrow),
      .feed_wld_wide(feed_wld_wide),
      .feed_wld_sel(feed_wld_sel),
      .feed_poison_valid(feed_poison_valid),
      .feed_poison_slot(feed_poison_slot),
      .feed_poison_addr(feed_poison_addr),
      .feed_seq_state(feed_seq_state),
      .feed_cse_wrow_valid(feed_cse_wrow_valid),
      .feed_cse_wrow(feed_cse_wrow),
      .feed_cse_wrow_int(feed_cse_wrow_int),
      .feed_cse_wrow_first(feed_cse_wrow_first),
      .feed_cse_wrow_last(feed_cse_wrow_last),
      .feed_cse_wrow_slot(feed_cse_wrow_slot),
      .feed_cse_arow_valid(feed_cse_arow_valid),
      .feed_cse_arow(feed_cse_arow),
      .feed_cse_arow_int(feed_cse_arow_int),
      .feed_cse_arow_first(feed_cse_arow_first),
      .feed_cse_arow_last(feed_cse_arow_last),
      .feed_cse_arow_chk(feed_cse_arow_chk),
      .feed_cse_arow_tend(feed_cse_arow_tend),
      .cse_wrow_ready(cse_wrow_ready),
      .cse_wide_valid(cse_wide_valid),
      .cse_wide(cse_wide),
      .cse_chk_valid(cse_chk_valid),
      .cse_chk_row(cse_chk_row),
      .feed_win_valid(feed_win_valid),
      .vpu_win_ready(vpu_win_ready),
      .feed_win_slot(feed_win_slot),
      .feed_win_kind(feed_win_kind),
      .feed_win_tap(feed_win_tap),
      .feed_win_plast(feed_win_plast),
      .feed_win_rlast(feed_win_rlast),
      .feed_win_tlast(feed_win_tlast),
      .feed_win_data(feed_win_data),
      .feed_cse_win_valid(feed_cse_win_valid),
      .feed_cse_win_data(feed_cse_win_data),
      .feed_cse_win_tap(feed_cse_win_tap),
      .feed_cse_win_phase(feed_cse_win_phase),
      .feed_cse_win_fresh(feed_cse_win_fresh),
      .feed_cse_win_last(feed_cse_win_last),
      .feed_cse_win_int(feed_cse_win_int),
      .feed_cse_win_rtap(feed_cse_win_rtap),
      .feed_cse_win_rabs(feed_cse_win_rabs),
      .cse_win_ready(cse_win_ready),
      .cse_win_sum(cse_win_sum)
  );

  mld_cse #(
      .ROWS (ROWS),
      .DCOLS(DCOLS)
  ) u_cse (
      .clk(clk),
      .rst_n(rst_n),
      .feed_cse_wrow_valid(feed_cse_wrow_valid),
      .feed_cse_wrow(feed_cse_wrow),
      .feed_cse_wrow_int(feed_cse_wrow_int),
      .feed_cse_wrow_first(feed_cse_wrow_first),
      .feed_cse_wrow_last(feed_cse_wrow_last),
      .feed_cse_wrow_slot(feed_cse_wrow_slot),
      .feed_cse_arow_valid(feed_cse_arow_valid),
      .feed_cse_arow(feed_cse_arow),
      .feed_cse_arow_int(feed_cse_arow_int),
      .feed_cse_arow_first(feed_cse_arow_first),
      .feed_cse_arow_last(feed_cse_arow_last),
      .feed_cse_arow_chk(feed_cse_arow_chk),
      .feed_cse_arow_tend(feed_cse_arow_tend),
      .cse_wrow_ready(cse_wrow_ready),
      .cse_wide_valid(cse_wide_valid),
      .cse_wide(cse_wide),
      .cse_chk_valid(cse_chk_valid),
      .cse_chk_row(cse_chk_row),
      .cse_wsum_valid(cse_wsum_valid),
      .cse_wsum_slot(cse_wsum_slot),
      .cse_wsum(cse_wsum),
      .cse_wabs(cse_wabs),
      .cse_nonfinite(cse_nonfinite),
      .feed_cse_win_valid(feed_cse_win_valid),
      .feed_cse_win_data(feed_cse_win_data),
      .feed_cse_win_tap(feed_cse_win_tap),
      .feed_cse_win_phase(feed_cse_win_phase),
      .feed_cse_win_fresh(feed_cse_win_fresh),
      .feed_cse_win_last(feed_cse_win_last),
      .feed_cse_win_int(feed_cse_win_int),
      .feed_cse_win_rtap(feed_cse_win_rtap),
      .feed_cse_win_rabs(feed_cse_win_rabs),
      .cse_win_ready(cse_win_ready),
      .cse_win_sum(cse_win_sum)
  );

  // Case files
  logic [511:0] mem[WORDS];
  logic [15:0] poison[WORDS];
  logic [MLD_TC_W-1:0] tile_word[MAX_TILES];
  logic [MLD_CCFG_W-1:0] tile_geom[MAX_TILES];
  int tile_slot[MAX_TILES];
  int tile_hold[MAX_TILES];
  int tiles;
  int window_tiles;
  string case_dir;
  int out_fd;
  longint cycle;
  int ready_percent;
  bit full_rate;
  bit paced;
  longint first_cycle;
  bit tile_open;

  // Scratchpad model: in-order responses after 2 to 6 cycles
  logic [AW-1:0] pend_addr[$];
  longint pend_due[$];
  longint last_due;

  always @(posedge clk) begin
    if (!rst_n) begin
      spm_act_req_ready <= 1'b0;
      spm_act_rsp_valid <= 1'b0;
      last_due <= 0;
      spm_act_rsp_poison <= '0;
    end else begin
      spm_act_req_ready <= full_rate || ($urandom_range(99) < 75);
      if (feed_act_req_valid && spm_act_req_ready) begin
        longint due;
        due = cycle + (full_rate ? 4 : $urandom_range(6, 2));
        if (due <= last_due) due = last_due + 1;
        last_due <= due;
        pend_addr.push_back(feed_act_req_addr);
        pend_due.push_back(due);
      end
      spm_act_rsp_valid <= 1'b0;
      if (pend_due.size() > 0 && pend_due[0] <= cycle) begin
        spm_act_rsp_valid  <= 1'b1;
        spm_act_rsp_data   <= mem[pend_addr[0]>>6];
        spm_act_rsp_poison <= poison[pend_addr[0]>>6];
        void'(pend_addr.pop_front());
        void'(pend_due.pop_front());
      end
    end
  end

  // Weight port model for the array tiles, same timing
  logic [AW-1:0] wpend_addr[$];
  longint wpend_due[$];
  longint wlast_due;

  always @(posedge clk) begin
    if (!rst_n) begin
      spm_wgt_req_ready <= 1'b0;
      spm_wgt_rsp_valid <= 1'b0;
      spm_wgt_rsp_poison <= '0;
      wlast_due <= 0;
    end else begin
      spm_wgt_req_ready <= full_rate || ($urandom_range(99) < 75);
      if (feed_wgt_req_valid && spm_wgt_req_ready) begin
        longint due;
        due = cycle + (full_rate ? 4 : $urandom_range(6, 2));
        if (due <= wlast_due) due = wlast_due + 1;
        wlast_due <= due;
        wpend_addr.push_back(feed_wgt_req_addr);
        wpend_due.push_back(due);
      end
      spm_wgt_rsp_valid <= 1'b0;
      if (wpend_due.size() > 0 && wpend_due[0] <= cycle) begin
        spm_wgt_rsp_valid <= 1'b1;
        spm_wgt_rsp_data  <= mem[wpend_addr[0]>>6];
        void'(wpend_addr.pop_front());
        void'(wpend_due.pop_front());
      end
    end
  end

  // Return a post-processor credit for every last-pass data row, and count the data rows
  longint credit_due[$];
  int array_rows;
  always @(posedge clk) begin
    if (!rst_n) begin
      vpu_credit <= 1'b0;
      array_rows <= 0;
    end else begin
      if (feed_row_valid && feed_row_tag[MLD_RT_KIND_LSB+:MLD_RK_W] == MLD_RK_DATA) begin
        array_rows <= array_rows + 1;
        if (feed_row_tag[MLD_RT_LAST]) credit_due.push_back(cycle + $urandom_range(60, 20));
      end
      vpu_credit <= 1'b0;
      if (credit_due.size() > 0 && credit_due[0] <= cycle) begin
        void'(credit_due.pop_front());
        vpu_credit <= 1'b1;
      end
    end
  end

  // Count cycles in which array rows and windows both ask for the activation port
  int contended;
  always @(posedge clk) begin
    if (!rst_n) contended <= 0;
    else if (u_feed.row_req_valid && u_feed.win_req_valid) contended <= contended + 1;
  end

  // Random backpressure on the window stream, in phases of different pressure
  always @(posedge clk) begin
    if (!rst_n) begin
      vpu_win_ready <= 1'b0;
      ready_percent <= 50;
    end else begin
      if ((cycle % 500) == 0) ready_percent <= $urandom_range(100, 20);
      if (paced) vpu_win_ready <= u_feed.u_win.s1_int || (cycle % 3 == 0);
      else vpu_win_ready <= full_rate || ($urandom_range(99) < ready_percent);
    end
  end

  // Measure the wait of every row for its window sums, and the spacing of the beats they take
  int row_wait;
  longint row_end_cycle;
  bit row_closed;
  bit row_int;
  int int_data_waits;
  longint last_beat_cycle;
  bit last_beat_int;
  int int_gap_min;
  int fp_gap_min;
  always @(posedge clk) begin
    if (!rst_n) begin
      row_wait <= 0;
      row_closed <= 1'b0;
      int_data_waits <= 0;
      last_beat_cycle <= -100;
      int_gap_min <= 1000;
      fp_gap_min <= 1000;
    end else begin
      if (u_feed.u_win.s1_valid_q && u_feed.u_win.s1_sum_kind && !cse_win_ready)
        row_wait <= row_wait + 1;
      if (u_feed.u_win.s1_valid_q && u_feed.u_win.s1_cse_data && u_feed.u_win.s1_int && !cse_win_ready
          && u_cse.u_win.state_q == 3'd0) begin
        int_data_waits <= int_data_waits + 1;
      end
      if (feed_cse_win_valid) begin
        if (cycle - last_beat_cycle < 20 && feed_cse_win_int == last_beat_int) begin
          if (feed_cse_win_int && cycle - last_beat_cycle < int_gap_min)
            int_gap_min <= cycle - last_beat_cycle;
          if (!feed_cse_win_int && cycle - last_beat_cycle < fp_gap_min)
            fp_gap_min <= cycle - last_beat_cycle;
        end
        last_beat_cycle <= cycle;
        last_beat_int   <= feed_cse_win_int;
      end
      if (feed_cse_win_valid && feed_cse_win_last) begin
        row_wait <= 0;
        row_end_cycle <= cycle;
        row_closed <= 1'b1;
        row_int <= feed_cse_win_int;
      end
      if (row_closed && feed_win_valid && vpu_win_ready && feed_win_rlast) begin
        if (row_int)
          $display(
              "[tb] row wait %0d cycles, %0d taps, INT8, tail %0d",
              row_wait,
              feed_win_tap + 1,
              cycle - row_end_cycle
          );
        else
          $display(
              "[tb] row wait %0d cycles, %0d taps, FP, tail %0d",
              row_wait,
              feed_win_tap + 1,
              cycle - row_end_cycle
          );
        row_closed <= 1'b0;
      end
    end
  end

  // Record every stream beat
  int beats;
  int tiles_done;
  always @(posedge clk) begin
    if (rst_n && feed_win_valid && vpu_win_ready) begin
      $fwrite(out_fd, "B %0d %0d %0d %0d %0d %0d %h %0d\n", feed_win_slot, feed_win_kind,
              feed_win_tap, feed_win_plast, feed_win_rlast, feed_win_tlast, feed_win_data, cycle);
      beats <= beats + 1;
      if (!tile_open) first_cycle <= cycle;
      tile_open <= !feed_win_tlast;
      if (feed_win_tlast) begin
        $display("[tb] tile %0d from cycle %0d to %0d", tiles_done,
                 tile_open ? first_cycle : cycle, cycle + 1);
        tiles_done <= tiles_done + 1;
      end
    end
  end

  // Record poison reports, and the reports of the three readers that mld_feed merges
  always @(posedge clk) begin
    if (rst_n && feed_poison_valid) begin
      $fwrite(out_fd, "P %0d %h %0d\n", feed_poison_slot, feed_poison_addr, cycle);
    end
    if (rst_n && u_feed.row_poison_valid === 1'b1) begin
      $fwrite(out_fd, "R row %0d %h %0d\n", u_feed.row_poison_slot, u_feed.row_poison_addr, cycle);
    end
    if (rst_n && u_feed.win_poison_valid === 1'b1) begin
      $fwrite(out_fd, "R win %0d %h %0d\n", u_feed.win_poison_slot, u_feed.win_poison_addr, cycle);
    end
    if (rst_n && u_feed.wgt_poison_valid === 1'b1) begin
      $fwrite(out_fd, "R wgt %0d %h %0d\n", u_feed.wgt_poison_slot, u_feed.wgt_poison_addr, cycle);
    end
  end

  // Put an array poison report beside every window report, for the next slot
  //
  // The address has its low bits set, which no aligned read address has, so the reports can be told
  // apart in beats.txt.
  bit collide;
  int collisions;
  always @(negedge clk) begin
    if (collide && rst_n && u_feed.win_poison_valid === 1'b1) begin
      force u_feed.row_poison_valid = 1'b1;
      force u_feed.row_poison_slot = u_feed.win_poison_slot + 2'd1;
      force u_feed.row_poison_addr = {AW{1'b1}};
      collisions++;
    end
  end

  // Release on the sampling edge, before the row register's own update
  //
  // The simulator forces the mld_feed_row output register behind these nets, and a released
  // register keeps the forced value until its next assignment. A release on the falling edge held the report
  // for a second cycle, which mld_feed took as a second report whenever it had just sent the first.
  always @(posedge clk) begin
    release u_feed.row_poison_valid;
    release u_feed.row_poison_slot;
    release u_feed.row_poison_addr;
  end

  // No band read while the tile's band has not arrived
  logic band_held;
  always @(posedge clk) begin
    if (rst_n && band_held && u_feed.win_req_valid) begin
      $display("TEST FAILED: cycle %0d read before the band arrived", cycle);
      $fatal(1, "early read");
    end
  end

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display(
          "TEST FAILED: watchdog after %0d cycles, %0d beats, %0d of %0d window tiles, %0d array rows",
          cycle, beats, tiles_done, window_tiles, array_rows);
      $fatal(1, "watchdog");
    end
  end

  // Drive the tiles
  initial begin
    int fd;
    int slot;
    int hold;
    logic [MLD_TC_W-1:0] word;
    logic [MLD_CCFG_W-1:0] geom;
    logic [1:0] index;
    cycle = 0;
    beats = 0;
    tiles_done = 0;
    band_held = 1'b0;
    tile_open = 1'b0;
    rcv_iss_valid = 1'b0;
    rcv_iss_slot = '0;
    rcv_iss_tile = '0;
    rcv_iss_role = '0;
    rcv_iss_sel = '0;
    cmd_a_slices = '0;
    cmd_b_slices = '1;
    cmd_ccfg = '0;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "no +case");
    paced = $test$plusargs("paced");
    full_rate = $test$plusargs("full_rate") || paced;
    collide = $test$plusargs("collide");
    $readmemh({case_dir, "/mem.hex"}, mem);
    $readmemh({case_dir, "/poison.hex"}, poison);
    fd = $fopen({case_dir, "/tiles.txt"}, "r");
    out_fd = $fopen({case_dir, "/beats.txt"}, "w");
    if (fd == 0 || out_fd == 0) $fatal(1, "cannot open case files in %s", case_dir);
    tiles = 0;
    window_tiles = 0;
    while ($fscanf(
        fd, "%d %h %h %d\n", slot, word, geom, hold
    ) == 4) begin
      tile_slot[tiles] = slot;
      tile_word[tiles] = word;
      tile_geom[tiles] = geom;
      tile_hold[tiles] = hold;
      if (word[MLD_TC_OPK_LSB+:MLD_TC_OPK_W] != MLD_OPK_GEMM) window_tiles = window_tiles + 1;
      tiles = tiles + 1;
    end
    $fclose(fd);
    $display("[tb] %0d tiles read", tiles);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    for (int tile = 0; tile < tiles; tile++) begin
      word  = tile_word[tile];
      index = {word[MLD_TC_TAG], word[MLD_TC_ABUF]};
      repeat ($urandom_range(3)) @(posedge clk);
      // Wait until the previous window tile has left the generator
      @(negedge clk);
      while (!u_feed.win_iss_ready) @(negedge clk);
      @(posedge clk);
      if (full_rate) tile_hold[tile] = 0;
      if (word[MLD_TC_OPK_LSB+:MLD_TC_OPK_W] == MLD_OPK_GEMM) cmd_a_slices[index*8+:8] <= 8'hFF;
      else cmd_a_slices[index*8+:8] <= (tile_hold[tile] != 0) ? 8'd0 : 8'd1;
      if (word[MLD_TC_TAG]) cmd_ccfg[MLD_CCFG_W+:MLD_CCFG_W] <= tile_geom[tile];
      else cmd_ccfg[0+:MLD_CCFG_W] <= tile_geom[tile];
      rcv_iss_valid <= 1'b1;
      rcv_iss_slot  <= tile_slot[tile][MLD_SLOT_W-1:0];
      rcv_iss_tile  <= word;
      @(negedge clk);
      while (!feed_iss_ready) @(negedge clk);
      @(posedge clk);
      rcv_iss_valid <= 1'b0;
      band_held <= (tile_hold[tile] != 0);
      $display("[tb] cycle %0d issued tile %0d to slot %0d", cycle, tile, tile_slot[tile]);
      if (tile_hold[tile] != 0) begin
        repeat (tile_hold[tile]) @(posedge clk);
        band_held <= 1'b0;
        cmd_a_slices[index*8+:8] <= 8'd1;
      end
    end
    while (tiles_done < window_tiles || feed_seq_state[1:0] != 2'd0 || credit_due.size() != 0)
    @(posedge clk);
    repeat (100) @(posedge clk);
    if (feed_win_valid || feed_act_req_valid || feed_wgt_req_valid || pend_due.size() != 0
        || wpend_due.size() != 0) begin
      $display("TEST FAILED: activity after the last tile");
      $fatal(1, "trailing activity");
    end
    $fwrite(out_fd, "ROWS %0d\n", array_rows);
    $display("[tb] %0d cycles with array and window reads both waiting", contended);
    $display(
        "[tb] window sum beats: INT every %0d, FP every %0d cycles at the closest, %0d INT data waits",
        int_gap_min, fp_gap_min, int_data_waits);
    $fwrite(out_fd, "COLLISIONS %0d\n", collisions);
    $fwrite(out_fd, "DONE %0d\n", cycle);
    $fclose(out_fd);
    $display("[tb] cycle %0d done, %0d beats", cycle, beats);
    $finish;
  end

endmodule
