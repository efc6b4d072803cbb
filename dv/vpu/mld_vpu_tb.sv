// Post-processor unit testbench

module mld_vpu_tb;
  parameter ROWS = 8;
  parameter DCOLS = 8;
  parameter SPM_KIB = 64;
  parameter L = 3;

  `include "mld_defs.vh"
  `include "mld_chk_defs.vh"

  localparam SPAW = $clog2(SPM_KIB * 1024);
  localparam CREDITS = 2 * L * ROWS + 64;
  localparam SLOTS = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT ports
  logic rcv_iss_valid;
  logic feed_iss_ready;
  logic [MLD_SLOT_W-1:0] rcv_iss_slot;
  logic [MLD_TC_W-1:0] rcv_iss_tile;
  logic [2*MLD_VCFG_W-1:0] cmd_vcfg;
  logic [2*MLD_CCFG_W-1:0] cmd_ccfg;
  logic feed_win_valid;
  logic vpu_win_ready;
  logic [MLD_SLOT_W-1:0] feed_win_slot;
  logic [MLD_WK_W-1:0] feed_win_kind;
  logic [MLD_WTAP_W-1:0] feed_win_tap;
  logic feed_win_plast;
  logic feed_win_rlast;
  logic feed_win_tlast;
  logic [DCOLS*MLD_WOP_W-1:0] feed_win_data;
  logic [DCOLS-1:0] feed_win_par;
  logic [7:0] vpu_tend_lane;
  logic vpu_tend_dexc;
  logic acc_out_valid;
  logic [MLD_RT_W-1:0] acc_out_tag;
  logic [DCOLS*32-1:0] acc_out_data;
  logic vpu_credit;
  logic chk_dump_valid;
  logic [MLD_SLOT_W-1:0] chk_dump_slot;
  logic [9:0] chk_dump_index;
  logic [31:0] chk_dump_data;
  logic vpu_rd_req_valid;
  logic spm_vrd_req_ready;
  logic [SPAW-1:0] vpu_rd_req_addr;
  logic spm_vrd_rsp_valid;
  logic [511:0] spm_vrd_rsp_data;
  logic [15:0] spm_vrd_rsp_poison;
  logic vpu_wr_req_valid;
  logic spm_vwr_req_ready;
  logic [SPAW-1:0] vpu_wr_req_addr;
  logic [511:0] vpu_wr_req_wdata;
  logic [15:0] vpu_wr_req_wmask;
  logic vpu_tend_valid;
  logic [MLD_SLOT_W-1:0] vpu_tend_slot;
  logic vpu_tend_lane_ok;
  logic [15:0] vpu_tend_wcount;
  logic vpu_tend_wacc;
  logic vpu_tend_poison;
  logic vpu_row_valid;
  logic [MLD_SLOT_W-1:0] vpu_row_slot;
  logic [MLD_SLOT_W-1:0] vpu_wr_slot;

  mld_vpu #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB),
      .L(L)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rcv_iss_valid(rcv_iss_valid),
      .feed_iss_ready(feed_iss_ready),
      .rcv_iss_slot(rcv_iss_slot),
      .rcv_iss_tile(rcv_iss_tile),
      .cmd_vcfg(cmd_vcfg),
      .cmd_ccfg(cmd_ccfg),
      .acc_out_valid(acc_out_valid),
      .acc_out_tag(acc_out_tag),
      .acc_out_data(acc_out_data),
      .vpu_credit(vpu_credit),
      .chk_dump_valid(chk_dump_valid),
      .chk_dump_slot(chk_dump_slot),
      .chk_dump_index(chk_dump_index),
      .chk_dump_data(chk_dump_data),
      .feed_win_valid(feed_win_valid),
      .vpu_win_ready(vpu_win_ready),
      .feed_win_slot(feed_win_slot),
      .feed_win_kind(feed_win_kind),
      .feed_win_tap(feed_win_tap),
      .feed_win_plast(feed_win_plast),
      .feed_win_rlast(feed_win_rlast),
      .feed_win_tlast(feed_win_tlast),
      .feed_win_data(feed_win_data),
      .feed_win_par(feed_win_par),
      .vpu_rd_req_valid(vpu_rd_req_valid),
      .spm_vrd_req_ready(spm_vrd_req_ready),
      .vpu_rd_req_addr(vpu_rd_req_addr),
      .spm_vrd_rsp_valid(spm_vrd_rsp_valid),
      .spm_vrd_rsp_data(spm_vrd_rsp_data),
      .spm_vrd_rsp_poison(spm_vrd_rsp_poison),
      .vpu_wr_req_valid(vpu_wr_req_valid),
      .spm_vwr_req_ready(spm_vwr_req_ready),
      .vpu_wr_req_addr(vpu_wr_req_addr),
      .vpu_wr_req_wdata(vpu_wr_req_wdata),
      .vpu_wr_req_wmask(vpu_wr_req_wmask),
      .vpu_tend_valid(vpu_tend_valid),
      .vpu_tend_slot(vpu_tend_slot),
      .vpu_tend_lane_ok(vpu_tend_lane_ok),
      .vpu_tend_wcount(vpu_tend_wcount),
      .vpu_tend_wacc(vpu_tend_wacc),
      .vpu_tend_poison(vpu_tend_poison),
      .vpu_tend_lane(vpu_tend_lane),
      .vpu_tend_dexc(vpu_tend_dexc),
      .vpu_row_valid(vpu_row_valid),
      .vpu_row_slot(vpu_row_slot),
      .vpu_wr_slot(vpu_wr_slot)
  );

  // Follow the tile ends with the mld_saf shadow and compare the duplicated valids, as the engine does
  logic tend_mismatch;
  int   shadow_mismatches = 0;

  mld_saf_sh_tend u_tend_shadow (
      .clk           (clk),
      .rst_n         (rst_n),
      .vpu_tend_tap  (dut.vpu_tend_tap),
      .vpu_tend_state(dut.vpu_tend_state),
      .mismatch      (tend_mismatch)
  );

  always @(posedge clk) begin
    if (rst_n && (tend_mismatch || dut.vpu_tend_valid_dup !== vpu_tend_valid ||
                  dut.vpu_wr_req_valid_dup !== vpu_wr_req_valid)) begin
      shadow_mismatches++;
    end
  end

  // Test tiles read from the case file
  typedef struct {
    int slot, tag, intm, ofmt, relu, clip, zp, clo, chi;
    int pbase, dbase, n0, ncols, mrows, sbase, dump, chken, poison_addr, mismatch, expw;
    int lo0, hi0, lo1, hi1;
    int opk,
        res,
        rofs,
        fmta,
        fmtb,
        bbase,
        avg,
        kh,
        kw,
        ow,
        exp_lane,
        exp_dexc,
        fault,
        fault_lane,
        fault_bit,
        rate,
        ones_caught
    ;
    int tr_kind[$];
    int tr_tap[$];
    int tr_flags[$];
    logic [DCOLS*MLD_WOP_W-1:0] tr_data[$];
    logic [31:0] rows[$];
    logic [31:0] words[$];
    int exp_addr[$];
    byte exp_byte[$];
  } tile_t;

  tile_t group[$];
  logic [31:0] pmem[int];
  byte wmem[int];
  int errors = 0;
  int credits = CREDITS;
  int min_credits = CREDITS;
  int tend_seen[SLOTS];
  logic [15:0] tend_wcount[SLOTS];
  logic tend_lane_ok[SLOTS];
  logic tend_wacc[SLOTS];
  logic tend_poison[SLOTS];
  logic [7:0] tend_lane[SLOTS];
  logic tend_dexc[SLOTS];
  int rows_seen[SLOTS];
  int fd;

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("ERROR: %s", msg);
  endtask

  task automatic read_tile(output tile_t t);
    int n;
    int addr;
    logic [31:0] word;
    int value;
    void'($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d",
        t.slot,
        t.tag,
        t.intm,
        t.ofmt,
        t.relu,
        t.clip,
        t.zp,
        t.clo,
        t.chi
    ));
    void'($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d",
        t.pbase,
        t.dbase,
        t.n0,
        t.ncols,
        t.mrows,
        t.sbase,
        t.dump,
        t.chken,
        t.poison_addr,
        t.mismatch,
        t.expw
    ));
    void'($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        t.opk,
        t.res,
        t.rofs,
        t.fmta,
        t.fmtb,
        t.bbase,
        t.avg,
        t.kh,
        t.kw,
        t.ow,
        t.exp_lane,
        t.exp_dexc,
        t.fault,
        t.fault_lane,
        t.fault_bit,
        t.rate,
        t.ones_caught
    ));
    void'($fscanf(fd, "%d %d %d %d", t.lo0, t.hi0, t.lo1, t.hi1));
    void'($fscanf(fd, "%d", n));
    for (int i = 0; i < n; i++) begin
      void'($fscanf(fd, "%d %h", addr, word));
      pmem[addr] = word;
    end
    if (t.opk >= 2) begin
      void'($fscanf(fd, "%d", n));
      for (int i = 0; i < n; i++) begin
        int kind, tap, plast, rlast, tlast;
        logic [DCOLS*MLD_WOP_W-1:0] lanes;
        logic [39:0] operand;
        void'($fscanf(fd, "%d %d %d %d %d", kind, tap, plast, rlast, tlast));
        for (int j = 0; j < DCOLS; j++) begin
          void'($fscanf(fd, "%h", operand));
          lanes[j*MLD_WOP_W+:MLD_WOP_W] = operand[MLD_WOP_W-1:0];
        end
        t.tr_kind.push_back(kind);
        t.tr_tap.push_back(tap);
        t.tr_flags.push_back(plast | (rlast << 1) | (tlast << 2));
        t.tr_data.push_back(lanes);
      end
    end else begin
      for (int i = 0; i < t.mrows * DCOLS; i++) begin
        void'($fscanf(fd, "%h", word));
        t.rows.push_back(word);
      end
    end
    void'($fscanf(fd, "%d", n));
    for (int i = 0; i < n; i++) begin
      void'($fscanf(fd, "%h", word));
      t.words.push_back(word);
    end
    void'($fscanf(fd, "%d", n));
    for (int i = 0; i < n; i++) begin
      void'($fscanf(fd, "%d %h", addr, value));
      t.exp_addr.push_back(addr);
      t.exp_byte.push_back(byte'(value));
    end
  endtask

  // Scratchpad read port with in-order responses
  int rd_queue  [$];
  int rd_delay  [$];
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    spm_vrd_rsp_valid  <= 1'b0;
    spm_vrd_rsp_poison <= 16'd0;
    if (rst_n && vpu_rd_req_valid && spm_vrd_req_ready) begin
      rd_queue.push_back(int'(vpu_rd_req_addr));
      rd_delay.push_back(cycle + 3 + ($urandom % 3));
    end
    if (rd_queue.size() > 0 && rd_delay[0] <= cycle) begin
      automatic int base = rd_queue.pop_front();
      void'(rd_delay.pop_front());
      spm_vrd_rsp_valid <= 1'b1;
      for (int l = 0; l < 16; l++) begin
        spm_vrd_rsp_data[l*32+:32] <= pmem.exists(base + 4 * l) ? pmem[base+4*l] : 32'hDEAD0000 + l;
        foreach (group[g]) begin
          if (group[g].poison_addr != 0 && group[g].poison_addr == base + 4 * l)
            spm_vrd_rsp_poison[l] <= 1'b1;
        end
      end
    end
    spm_vrd_req_ready <= ($urandom % 4) != 0;
  end

  // Scratchpad write port, held off now and then so that rows pile up
  logic hold_writes = 1'b0;
  always @(posedge clk) begin
    spm_vwr_req_ready <= !hold_writes && (($urandom % 4) != 0);
    if (rst_n && vpu_wr_req_valid && spm_vwr_req_ready) begin
      if (vpu_wr_req_addr[5:0] != 6'd0)
        fail($sformatf("unaligned write address %h", vpu_wr_req_addr));
      for (int l = 0; l < 16; l++) begin
        if (vpu_wr_req_wmask[l]) begin
          for (int b = 0; b < 4; b++)
          wmem[int'(vpu_wr_req_addr)+4*l+b] = vpu_wr_req_wdata[l*32+b*8+:8];
        end
      end
    end
  end

  // Credits and tile-end records
  always @(posedge clk) begin
    if (rst_n) begin
      if (vpu_credit) credits++;
      if (credits > CREDITS) fail("more credits returned than rows sent");
      if (vpu_tend_valid) begin
        tend_seen[vpu_tend_slot]++;
        tend_wcount[vpu_tend_slot] = vpu_tend_wcount;
        tend_lane_ok[vpu_tend_slot] = vpu_tend_lane_ok;
        tend_wacc[vpu_tend_slot] = vpu_tend_wacc;
        tend_poison[vpu_tend_slot] = vpu_tend_poison;
        tend_lane[vpu_tend_slot] = vpu_tend_lane;
        tend_dexc[vpu_tend_slot] = vpu_tend_dexc;
      end
      if (vpu_row_valid) rows_seen[vpu_row_slot]++;
    end
  end

  // Track the deepest dump line queue
  int max_dump_queue = 0;
  always @(posedge clk) begin
    if (rst_n && int'(dut.u_dump.dq_count) > max_dump_queue)
      max_dump_queue = int'(dut.u_dump.dq_count);
  end

  // Spoil the check lane once on a marked tile
  int mismatch_slot = -1;
  int mismatch_lane[SLOTS];
  always @(negedge clk) begin
    if (mismatch_slot >= 0 && dut.out_row && (int'(dut.out_slot) == mismatch_slot) && dut.u_rchk.check_used) begin
      force dut.u_rchk.check_result = ~dut.lane_result[dut.out_check*32+:32];
      mismatch_lane[mismatch_slot] = int'(dut.out_check);
      mismatch_slot = -1;
      @(negedge clk);
      release dut.u_rchk.check_result;
    end
  end

  task automatic issue(input tile_t t);
    logic [MLD_VCFG_W-1:0] cfg;
    logic [  MLD_TC_W-1:0] rec;
    logic [MLD_CCFG_W-1:0] ccfg;
    cfg = '0;
    cfg[MLD_VC_OFMT_LSB+:3] = t.ofmt[2:0];
    cfg[MLD_VC_RELU] = t.relu[0];
    cfg[MLD_VC_CLIP] = t.clip[0];
    cfg[MLD_VC_ZP_LSB+:8] = t.zp[7:0];
    cfg[MLD_VC_CLO_LSB+:8] = t.clo[7:0];
    cfg[MLD_VC_CHI_LSB+:8] = t.chi[7:0];
    cfg[MLD_VC_PBASE_LSB+:20] = t.pbase[19:0];
    cfg[MLD_VC_DBASE_LSB+:20] = t.dbase[19:0];
    cfg[MLD_VC_RES] = t.res[0];
    cfg[MLD_VC_ROFS_LSB+:20] = t.rofs[19:0];
    ccfg = '0;
    ccfg[MLD_CC_OPK_LSB+:2] = t.opk[1:0];
    ccfg[MLD_CC_AVG] = t.avg[0];
    ccfg[MLD_CC_KH_LSB+:3] = t.kh[2:0];
    ccfg[MLD_CC_KW_LSB+:3] = t.kw[2:0];
    ccfg[MLD_CC_OW_LSB+:9] = t.ow[8:0];
    rec = '0;
    rec[MLD_TC_TAG] = t.tag[0];
    rec[MLD_TC_FMTA_LSB+:2] = t.fmta[1:0];
    rec[MLD_TC_FMTB_LSB+:2] = t.fmtb[1:0];
    rec[MLD_TC_OPK_LSB+:2] = t.opk[1:0];
    rec[MLD_TC_BBASE_LSB+:20] = t.bbase[19:0];
    rec[MLD_TC_CHKEN] = t.chken[0];
    rec[MLD_TC_DUMP] = t.dump[0];
    rec[MLD_TC_MROWS_LSB+:9] = t.mrows[8:0];
    rec[MLD_TC_KLEN_LSB+:13] = 13'd64;
    rec[MLD_TC_NCOLS_LSB+:6] = t.ncols[5:0];
    rec[MLD_TC_SBASE_LSB+:20] = t.sbase[19:0];
    rec[MLD_TC_N0_LSB+:16] = t.n0[15:0];
    @(negedge clk);
    // Put the wrong job first in the other tag to catch a tag mix-up
    cmd_vcfg[(1-t.tag)*MLD_VCFG_W+:MLD_VCFG_W] = ~cfg;
    cmd_vcfg[t.tag*MLD_VCFG_W+:MLD_VCFG_W] = cfg;
    cmd_ccfg[(1-t.tag)*MLD_CCFG_W+:MLD_CCFG_W] = ~ccfg;
    cmd_ccfg[t.tag*MLD_CCFG_W+:MLD_CCFG_W] = ccfg;
    rcv_iss_valid = 1'b1;
    rcv_iss_slot = t.slot[1:0];
    rcv_iss_tile = rec;
    @(negedge clk);
    rcv_iss_valid = 1'b0;
    cmd_vcfg = ~cmd_vcfg;
    cmd_ccfg = ~cmd_ccfg;
  endtask

  task automatic send_rows();
    foreach (group[g]) begin
      if (group[g].opk >= 2) continue;
      for (int r = 0; r < group[g].mrows; r++) begin
        while (credits == 0 || ($urandom % 5) == 0) begin
          acc_out_valid = 1'b0;
          @(negedge clk);
        end
        acc_out_valid = 1'b1;
        acc_out_tag = '0;
        acc_out_tag[MLD_RT_SLOT_LSB+:2] = group[g].slot[1:0];
        acc_out_tag[MLD_RT_ROW_LSB+:9] = r[8:0];
        acc_out_tag[MLD_RT_LAST] = 1'b1;
        for (int j = 0; j < DCOLS; j++) acc_out_data[j*32+:32] = group[g].rows[r*DCOLS+j];
        credits--;
        if (credits < min_credits) min_credits = credits;
        @(negedge clk);
        acc_out_valid = 1'b0;
      end
    end
  endtask

  // Stuck-at bits forced on one lane's window MAC inputs
  logic [DCOLS-1:0] stuck_weight_on = '0;
  logic [DCOLS-1:0] stuck_data_on = '0;
  logic [MLD_OP_W-1:0] weight_mask = '0;
  logic [MLD_WOP_W-1:0] data_mask = '0;

  for (genvar k = 0; k < DCOLS; k++) begin : g_stuck
    initial begin
      forever begin
        @(posedge stuck_weight_on[k] or posedge stuck_data_on[k]);
        if (stuck_weight_on[k]) begin
          force dut.u_lanes.g_lane[k].u_wmac.weight_in = dut.u_lanes.g_lane[k].u_wmac.wm_w | weight_mask;
          @(negedge stuck_weight_on[k]);
          release dut.u_lanes.g_lane[k].u_wmac.weight_in;
        end else begin
          force dut.u_lanes.g_lane[k].u_wmac.data_in = dut.u_lanes.g_lane[k].u_wmac.wm_x | data_mask;
          @(negedge stuck_data_on[k]);
          release dut.u_lanes.g_lane[k].u_wmac.data_in;
        end
      end
    end
  end

  // Identity and weight check results of every lane, per slot
  logic [DCOLS-1:0] id_fails[SLOTS];
  logic [DCOLS-1:0] ones_fails[SLOTS];
  int rows_checked[SLOTS];
  always @(posedge clk) begin
    if (rst_n && dut.u_wwalk.cmp_valid && dut.u_wwalk.lane_used) begin
      automatic int walk_slot = int'(dut.u_wwalk.res_slot[MLD_CHK_CMP_LAT-1]);
      id_fails[walk_slot][dut.u_wwalk.res_lane_q] |= dut.u_wwalk.id_fail;
      ones_fails[walk_slot][dut.u_wwalk.res_lane_q] |= dut.u_wwalk.ones_fail;
    end
    if (rst_n && dut.chk_done) rows_checked[dut.chk_slot]++;
  end

  // Check the wait of every checked row's check taps behind the identity walk
  localparam int WALK_HOLD = DCOLS + 8;
  int walk_last_end = -1000000;
  int walk_shown = -1;
  int walk_wait = 0;
  int walk_rows = 0;
  int walk_rows_waited = 0;
  int walk_wait_total = 0;
  int walk_wait_max = 0;
  int walk_full_rate = 0;
  int walk_wait_by_width[int];
  int walk_rows_by_width[int];
  int walk_width = 0;
  always @(posedge clk) begin
    if (rst_n && feed_win_valid && feed_win_kind != MLD_WK_DATA) begin
      if (walk_shown < 0) walk_shown = cycle;
      if (dut.walk_hold) walk_wait++;
      if (feed_win_rlast && vpu_win_ready) begin
        automatic int bound = walk_last_end + WALK_HOLD - walk_shown;
        if (bound < 0) bound = 0;
        if (walk_wait != bound)
          fail($sformatf(
               "check taps waited %0d cycles behind the walk, the bound gives %0d", walk_wait, bound
               ));
        walk_rows++;
        walk_wait_total += walk_wait;
        if (walk_wait > 0) walk_rows_waited++;
        if (walk_wait > walk_wait_max) walk_wait_max = walk_wait;
        if (walk_full_rate) begin
          walk_wait_by_width[walk_width] += walk_wait;
          walk_rows_by_width[walk_width]++;
        end
        walk_last_end = cycle;
        walk_shown = -1;
        walk_wait = 0;
      end
    end
  end

  // Stream the window tiles of the group in issue order
  task automatic send_windows();
    foreach (group[g]) begin
      automatic tile_t t = group[g];
      if (t.opk < 2) continue;
      walk_full_rate = t.rate;
      walk_width = t.ow;
      // Let the force loops of the last tile's faults rearm before this tile's faults are set
      if (t.fault != 0) @(negedge clk);
      if (t.fault == 1) begin
        weight_mask = '0;
        weight_mask[t.fault_bit] = 1'b1;
        stuck_weight_on[t.fault_lane] = 1'b1;
      end else if (t.fault == 2) begin
        data_mask = '0;
        data_mask[t.fault_bit] = 1'b1;
        stuck_data_on[t.fault_lane] = 1'b1;
      end else if (t.fault == 5 || t.fault == 6) begin
        data_mask = '0;
        data_mask[t.fault_bit] = 1'b1;
        stuck_data_on = DCOLS'(t.fault_lane);
      end
      foreach (t.tr_kind[i]) begin
        while (!t.rate && ($urandom % 4) == 0) begin
          feed_win_valid = 1'b0;
          @(negedge clk);
        end
        feed_win_valid = 1'b1;
        feed_win_slot  = t.slot[1:0];
        feed_win_kind  = t.tr_kind[i][1:0];
        feed_win_tap   = t.tr_tap[i][3:0];
        feed_win_plast = t.tr_flags[i][0];
        feed_win_rlast = t.tr_flags[i][1];
        feed_win_tlast = t.tr_flags[i][2];
        feed_win_data  = t.tr_data[i];
        for (int j = 0; j < DCOLS; j++) feed_win_par[j] = ^t.tr_data[i][j*MLD_WOP_W+:MLD_WOP_W];
        // Flip one bit after the parity is formed, as a fault on the stream would
        if (t.fault == 4 && i == t.tr_kind.size() / 2)
          feed_win_data[t.fault_lane*MLD_WOP_W+t.fault_bit] = !feed_win_data[t.fault_lane*MLD_WOP_W+t.fault_bit];
        @(posedge clk);
        while (!vpu_win_ready) @(posedge clk);
        @(negedge clk);
        feed_win_valid = 1'b0;
      end
      // Keep a fault until the tile's last pixel has left the MACs
      repeat (20) @(negedge clk);
      stuck_weight_on = '0;
      stuck_data_on   = '0;
    end
  endtask

  task automatic send_dumps();
    while (hold_writes) @(negedge clk);
    foreach (group[g]) begin
      // Space records as the checker does, the next tile's rows and its latency in between
      if (group[g].words.size() > 0) repeat (group[g].mrows + 12) @(negedge clk);
      for (int i = 0; i < group[g].words.size(); i++) begin
        while (($urandom % 3) == 0) begin
          chk_dump_valid = 1'b0;
          @(negedge clk);
        end
        chk_dump_valid = 1'b1;
        chk_dump_slot  = group[g].slot[1:0];
        chk_dump_index = i[9:0];
        chk_dump_data  = group[g].words[i];
        @(negedge clk);
        chk_dump_valid = 1'b0;
      end
    end
  endtask

  int stuck_weight_seen = 0;
  int stuck_data_seen = 0;
  int stream_flip_seen = 0;
  int walked_faults = 0;
  int stuck_weight_hidden = 0;

  task automatic check_group(input int first);
    int all_done;
    int waited;
    int expect_ok;
    int expect_lane;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      all_done = 1;
      foreach (group[g]) if (tend_seen[group[g].slot] == 0) all_done = 0;
    end while (!all_done && waited < 20000);
    repeat (20) @(posedge clk);
    foreach (group[g]) begin
      automatic tile_t t = group[g];
      automatic int bad = 0;
      if (tend_seen[t.slot] != 1)
        fail($sformatf("tile %0d: %0d tile-end records", first + g, tend_seen[t.slot]));
      if (tend_wcount[t.slot] != t.expw[15:0])
        fail($sformatf(
             "tile %0d: write count %0d, expected %0d", first + g, tend_wcount[t.slot], t.expw));
      if (!tend_wacc[t.slot]) fail($sformatf("tile %0d: writes not all accepted", first + g));
      expect_ok   = (t.mismatch == 0) && (t.exp_lane == 255);
      expect_lane = t.mismatch ? mismatch_lane[t.slot] : t.exp_lane;
      if (tend_lane_ok[t.slot] != expect_ok)
        fail($sformatf(
             "tile %0d: lane check %0d with mismatch %0d, expected lane %0d",
             first + g,
             tend_lane_ok[t.slot],
             t.mismatch,
             t.exp_lane
             ));
      if (tend_lane[t.slot] != expect_lane[7:0])
        fail($sformatf(
             "tile %0d: failing lane %0d, expected %0d", first + g, tend_lane[t.slot], expect_lane
             ));
      if (tend_dexc[t.slot] != t.exp_dexc[0])
        fail($sformatf("tile %0d: data exception %0d", first + g, tend_dexc[t.slot]));
      if (t.fault == 1) begin
        if (id_fails[t.slot][t.fault_lane] || ones_fails[t.slot][t.fault_lane] != t.ones_caught[0])
          fail($sformatf(
               "tile %0d: stuck weight bit on lane %0d, identity %b, weight check %b",
               first + g,
               t.fault_lane,
               id_fails[t.slot],
               ones_fails[t.slot]
               ));
        else if (t.ones_caught) stuck_weight_seen++;
        else stuck_weight_hidden++;
      end
      if (t.fault == 2) begin
        if (!id_fails[t.slot][t.fault_lane])
          fail($sformatf(
               "tile %0d: stuck data bit on lane %0d not caught by the identity",
               first + g,
               t.fault_lane
               ));
        else stuck_data_seen++;
      end
      if (t.fault == 4 && !tend_lane_ok[t.slot] && tend_lane[t.slot] == t.fault_lane[7:0])
        stream_flip_seen++;
      if ((t.fault == 5 || t.fault == 6) && t.exp_lane != 255 && tend_lane[t.slot] == t.exp_lane[7:0]) begin
        walked_faults++;
        $display("[vpu] tile %0d: stuck lanes %b, lane %0d reported, data exception %0d",
                 first + g, t.fault_lane[DCOLS-1:0], tend_lane[t.slot], tend_dexc[t.slot]);
      end
      if (t.opk == 2 && t.chken && rows_checked[t.slot] != t.mrows / t.ow)
        fail($sformatf(
             "tile %0d: %0d rows checked, expected %0d",
             first + g,
             rows_checked[t.slot],
             t.mrows / t.ow
             ));
      if (tend_poison[t.slot] != (t.poison_addr != 0))
        fail($sformatf("tile %0d: poison flag %0d", first + g, tend_poison[t.slot]));
      if (rows_seen[t.slot] != t.mrows)
        fail($sformatf("tile %0d: %0d output rows", first + g, rows_seen[t.slot]));
      // A tile with a planted fault fails, so its bytes are never stored
      foreach (t.exp_addr[i]) begin
        if (t.fault == 1 || t.fault == 2 || t.fault >= 4) break;
        if (!wmem.exists(t.exp_addr[i]) || wmem[t.exp_addr[i]] !== t.exp_byte[i]) begin
          bad++;
          if (bad < 4)
            fail($sformatf(
                 "tile %0d ofmt %0d: byte at %h is %h, expected %h",
                 first + g,
                 t.ofmt,
                 t.exp_addr[i],
                 wmem.exists(
                     t.exp_addr[i]
                 ) ? wmem[t.exp_addr[i]] : 8'hxx,
                 t.exp_byte[i]
                 ));
        end
      end
      if (bad >= 4) fail($sformatf("tile %0d: %0d bytes differ", first + g, bad));
    end

    // Every written byte must fall covered a tile image or dump window
    foreach (wmem[a]) begin
      automatic int covered = 0;
      foreach (group[g]) begin
        if ((a >= group[g].lo0 && a < group[g].hi0) || (a >= group[g].lo1 && a < group[g].hi1))
          covered = 1;
      end
      if (!covered) fail($sformatf("stray write at %h", a));
    end
    if (credits != CREDITS)
      fail($sformatf("credits %0d after the group, expected %0d", credits, CREDITS));
  endtask

  initial begin
    int ntiles;
    int first;
    tile_t t;
    string path;
    rcv_iss_valid = 1'b0;
    feed_iss_ready = 1'b1;
    acc_out_valid = 1'b0;
    chk_dump_valid = 1'b0;
    cmd_vcfg = '0;
    cmd_ccfg = '0;
    feed_win_valid = 1'b0;
    feed_win_slot = '0;
    feed_win_kind = '0;
    feed_win_tap = '0;
    feed_win_plast = 1'b0;
    feed_win_rlast = 1'b0;
    feed_win_tlast = 1'b0;
    feed_win_data = '0;
    feed_win_par = '0;
    if (!$value$plusargs("cases=%s", path)) path = "cases.txt";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: cannot open %s", path);
      $finish;
    end
    void'($fscanf(fd, "%d", ntiles));
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    first = 0;
    while (first < ntiles) begin
      group.delete();
      wmem.delete();
      for (int s = 0; s < SLOTS; s++) begin
        tend_seen[s] = 0;
        rows_seen[s] = 0;
        id_fails[s] = '0;
        ones_fails[s] = '0;
        rows_checked[s] = 0;
      end
      for (int i = 0; i < SLOTS && first + i < ntiles; i++) begin
        read_tile(t);
        group.push_back(t);
      end
      foreach (group[g]) issue(group[g]);
      foreach (group[g]) if (group[g].mismatch) mismatch_slot = group[g].slot;
      if ((first / SLOTS) % 5 == 2) hold_writes = 1'b1;
      fork
        send_rows();
        send_windows();
        send_dumps();
        begin
          repeat (600) @(posedge clk);
          hold_writes = 1'b0;
        end
      join
      check_group(first);
      $display("[vpu] tiles %0d to %0d checked, %0d errors so far", first,
               first + group.size() - 1, errors);
      first += group.size();
    end
    $display("[vpu] lowest credit count %0d of %0d", min_credits, CREDITS);
    $display("[vpu] deepest dump line queue %0d of 16", max_dump_queue);
    $display(
        "[vpu] stuck weight bits caught by the weight check only: %0d, stuck data bits caught by the identity: %0d",
        stuck_weight_seen, stuck_data_seen);
    $display(
        "[vpu] stuck weight bits that leave the tap sum unchanged, caught by the check lane only: %0d",
        stuck_weight_hidden);
    $display("[vpu] stream bits flipped and caught by the stream parity: %0d", stream_flip_seen);
    $display(
        "[vpu] checked rows %0d, %0d of them waited for the walk, %0d cycles in all, at most %0d (bound %0d)",
        walk_rows, walk_rows_waited, walk_wait_total, walk_wait_max, WALK_HOLD - 1);
    foreach (walk_rows_by_width[w])
    $display(
        "[vpu] full-rate rows of width %0d: %0d rows, %0d cycles of walk wait",
        w,
        walk_rows_by_width[w],
        walk_wait_by_width[w]
    );
    if (walk_rows_waited == 0) fail("no checked row waited for the walk");
    if (walk_wait_max > WALK_HOLD - 1) fail("a row waited longer than the walk bound");
    if (walked_faults == 0) fail("no stuck lane on the walk ran");
    if (stuck_weight_seen == 0 || stuck_data_seen == 0) fail("a stuck-at case did not run");
    if (stream_flip_seen == 0) fail("no stream parity case ran");
    $display("[vpu] tile-end shadow or duplicated valids differ in %0d cycles", shadow_mismatches);
    if (shadow_mismatches != 0) fail("the tile-end shadow or a duplicated valid differs");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  localparam int WATCHDOG_CYCLES = 2000000;
  always @(posedge clk) begin
    if (cycle >= WATCHDOG_CYCLES) begin
      $display("ERROR: watchdog, %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

endmodule
