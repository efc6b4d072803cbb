// mld_top testbench
`include "mld_top_acct.svh"
`include "mld_top_cases.svh"
`include "mld_top_random.svh"
`include "mld_top_rcase_staging_stuck.svh"
`include "mld_top_rcase_staging_lag.svh"
`include "mld_top_rcase_padding_fatal.svh"
`include "mld_top_rcase_short_shapes.svh"
`include "mld_top_rcase_dump_overlap.svh"
`include "mld_top_rcase_odd_taps_k_edge.svh"
`include "mld_top_rcase_dump_witness.svh"
`include "mld_top_rcase_narrowing.svh"
`include "mld_top_rcase_last_pixel.svh"
`include "mld_top_rcase_third_column.svh"
`include "mld_top_rcase_tail_column.svh"
`include "mld_top_rcase_cover_paths.svh"
`include "mld_top_rcase_overflow.svh"
`include "mld_top_rcase_nonfinite.svh"
`include "mld_top_rcase_dw_walk.svh"
`include "mld_top_rcase_dw_review.svh"
`include "mld_top_rcase_stq_halt.svh"
`include "mld_top_rcase_row64k.svh"
`include "mld_top_falsealarm.svh"
`include "mld_top_cov_cases.svh"
module mld_top_tb;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;

  `include "mld_defs.vh"

  parameter int ROWS = 8;
  parameter int DCOLS = 8;
  parameter int SPM_KIB = 64;
  parameter int AW = 40;

  // Clock, reset and control
  logic clk = 1'b0;
  always #1250 clk = ~clk;

  mld_top_if top (.clk(clk));
  wire rst_n = top.rst_n;

  // Register port
  mld_axil_if axil (.clk(clk));

  // Memory port
  logic [   3:0] m_axi_awid;
  logic [AW-1:0] m_axi_awaddr;
  logic [   7:0] m_axi_awlen;
  logic [   2:0] m_axi_awsize;
  logic [   1:0] m_axi_awburst;
  logic [   3:0] m_axi_awcache;
  logic [   2:0] m_axi_awprot;
  logic          m_axi_awvalid;
  logic          m_axi_awready;
  logic [ 255:0] m_axi_wdata;
  logic [  31:0] m_axi_wstrb;
  logic          m_axi_wlast;
  logic          m_axi_wvalid;
  logic          m_axi_wready;
  logic [   3:0] m_axi_bid;
  logic [   1:0] m_axi_bresp;
  logic          m_axi_bvalid;
  logic          m_axi_bready;
  logic [   3:0] m_axi_arid;
  logic [AW-1:0] m_axi_araddr;
  logic [   7:0] m_axi_arlen;
  logic [   2:0] m_axi_arsize;
  logic [   1:0] m_axi_arburst;
  logic [   3:0] m_axi_arcache;
  logic [   2:0] m_axi_arprot;
  logic          m_axi_arvalid;
  logic          m_axi_arready;
  logic [   3:0] m_axi_rid;
  logic [ 255:0] m_axi_rdata;
  logic [   1:0] m_axi_rresp;
  logic          m_axi_rlast;
  logic          m_axi_rvalid;
  logic          m_axi_rready;

  logic          irq;
  logic          alarm_fatal;
  logic          alarm_fatal_n;
  logic          alarm_nonfatal;
  logic          alarm_nonfatal_n;
  logic [   7:0] alarm_cause;

  mld_top #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB),
      .AW(AW)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_awaddr(axil.awaddr),
      .s_axil_awprot(axil.awprot),
      .s_axil_wvalid(axil.wvalid),
      .s_axil_wready(axil.wready),
      .s_axil_wdata(axil.wdata),
      .s_axil_wstrb(axil.wstrb),
      .s_axil_bvalid(axil.bvalid),
      .s_axil_bready(axil.bready),
      .s_axil_bresp(axil.bresp),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_araddr(axil.araddr),
      .s_axil_arprot(axil.arprot),
      .s_axil_rvalid(axil.rvalid),
      .s_axil_rready(axil.rready),
      .s_axil_rdata(axil.rdata),
      .s_axil_rresp(axil.rresp),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .irq(irq),
      .alarm_fatal(alarm_fatal),
      .alarm_fatal_n(alarm_fatal_n),
      .alarm_nonfatal(alarm_nonfatal),
      .alarm_nonfatal_n(alarm_nonfatal_n),
      .alarm_cause(alarm_cause)
  );

  mld_axi_mem #(
      .AW(AW)
  ) mem (
      .clk(clk),
      .rst_n(rst_n),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot(m_axi_awprot),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot(m_axi_arprot),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready)
  );

  assign top.irq = irq;
  assign top.alarm_fatal = alarm_fatal;
  assign top.alarm_fatal_n = alarm_fatal_n;
  assign top.alarm_nonfatal = alarm_nonfatal;
  assign top.alarm_nonfatal_n = alarm_nonfatal_n;
  assign top.alarm_cause = alarm_cause;

  // Cycle count and watchdog
  always @(posedge clk) begin
    top.cycles++;
    if (top.cycles == top.budget) begin
      $display("[tb] WATCHDOG: the test exceeded its budget of %0d cycles", top.budget);
      $display("TEST FAILED");
      $fatal(1, "cycle budget exceeded");
    end
  end

  // Check that no port takes a transfer in reset or at the two edges after it
  always @(posedge clk) begin
    if (!rst_n) top.edges_since_release = 0;
    else if (top.edges_since_release < 3) top.edges_since_release++;
    // Skip the first edge, where flops with random initial state have not yet seen reset
    if ((!rst_n || top.edges_since_release <= 2) && top.cycles > 1) begin
      if (axil.awready !== 1'b0 || axil.wready !== 1'b0 || axil.arready !== 1'b0) begin
        if (top.guard_violations < 5)
          $display("[tb] ERROR %0d: register port ready (aw %b w %b ar %b) during reset",
                   top.cycles, axil.awready, axil.wready, axil.arready);
        top.guard_violations++;
      end
      if (m_axi_arvalid !== 1'b0 || m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0) begin
        if (top.guard_violations < 5)
          $display("[tb] ERROR %0d: memory port valid (ar %b aw %b w %b) during reset",
                   top.cycles, m_axi_arvalid, m_axi_awvalid, m_axi_wvalid);
        top.guard_violations++;
      end
    end
  end

  // Record alarms
  always @(posedge clk) begin
    if (rst_n && top.edges_since_release > 2) begin
      if (alarm_fatal !== ~alarm_fatal_n || alarm_nonfatal !== ~alarm_nonfatal_n) begin
        if (top.alarm_pair_errors < 5)
          $display("[tb] ERROR %0d: alarm pair out of step (fatal %b/%b, nonfatal %b/%b)",
                   top.cycles, alarm_fatal, alarm_fatal_n, alarm_nonfatal, alarm_nonfatal_n);
        top.alarm_pair_errors++;
      end
      if (alarm_fatal === 1'b1 && !top.fatal_seen) begin
        $display("[tb] %0d: fatal alarm, cause 0x%02h", top.cycles, alarm_cause);
        top.fatal_seen = 1;
      end
      if (alarm_nonfatal === 1'b1 && !top.nonfatal_seen) begin
        $display("[tb] %0d: non-fatal alarm, cause 0x%02h", top.cycles, alarm_cause);
        top.nonfatal_seen = 1;
      end
    end
  end

  // Force array result bits
  //
  // Forces need constant selects, so only the bits in FAULT_BITS of each physical column can be
  // hit. A flipped bit is forced from the falling edge to just after the rising edge where the
  // row is taken, then released so that the next row is seen unforced.
  localparam int FAULT_BITS[3] = '{5, 20, 30};

  for (genvar c = 0; c < DCOLS + 3; c++) begin : g_fault_col
    for (genvar b = 0; b < 3; b++) begin : g_fault_bit
      localparam int Index = 32 * c + FAULT_BITS[b];
      logic forced = 1'b0;
      logic value;
      bit   selected;
      bit   job_stuck;
      int   slot;

      always @(negedge clk) begin
        selected = top.fault_col == c && top.fault_bit == FAULT_BITS[b];

        // Start a delayed stuck fault on the first result row of the chosen tile
        slot = int'(dut.u_pea.pea_res_tag[MLD_RT_SLOT_LSB+:MLD_SLOT_W]);
        if (selected && top.fault_from_tile >= 0 && dut.u_pea.pea_res_valid === 1'b1 &&
            top.slot_tile[slot] == top.fault_from_tile && top.slot_att[slot] == 0 &&
            (top.fault_from_tag < 0 || top.slot_tag[slot] == top.fault_from_tag)) begin
          $display("[tb] %0d: fault mode %0d on bit %0d of column %0d starts on tile %0d", top.cycles,
                   top.fault_from_mode, FAULT_BITS[b], c, top.fault_from_tile);
          top.fault_from_tile = -1;
          top.fault_mode = top.fault_from_mode;
        end

        // Hold a bit stuck on the rows of one job tag only
        job_stuck = top.stuck_from_tag >= 0 && top.stuck_from_col == c && top.stuck_from_bit == FAULT_BITS[b] &&
            dut.u_pea.pea_res_valid === 1'b1 && top.slot_tag[slot] == top.stuck_from_tag;
        if (job_stuck) top.stuck_hits++;

        if ((selected && top.fault_mode == 1 && top.fault_from_tile < 0) || top.stuck_on[c][b] || job_stuck) begin
          if (!forced) begin
            value = job_stuck ? 1'b1 : top.stuck_on[c][b] ? top.stuck_value[c][b] : top.fault_value;
            force dut.u_pea.pea_res_data[Index] = value;
            forced = 1'b1;
          end
        end else if (selected && top.fault_mode == 2 && top.fault_rows_left > 0 &&
                     dut.u_pea.pea_res_valid === 1'b1) begin
          value = ~dut.u_pea.pea_res_data[Index];
          $display("[tb] %0d: bit %0d of column %0d flipped from %b", top.cycles, FAULT_BITS[b], c, ~value);
          force dut.u_pea.pea_res_data[Index] = value;
          forced = 1'b1;
          top.fault_rows_left--;
          @(posedge clk);
          #1;
          release dut.u_pea.pea_res_data[Index];
          forced = 1'b0;
        end else if (forced) begin
          release dut.u_pea.pea_res_data[Index];
          forced = 1'b0;
        end
      end
    end
  end

  // Record the first row and the verdict of every run (signals of doc/units.rst)
  always @(negedge clk) begin
    int slot;
    int id;
    int attempt;
    if (rst_n === 1'b1) begin
      if (dut.rcv_iss_valid === 1'b1 && dut.feed_iss_ready === 1'b1) begin
        slot = int'(dut.rcv_iss_slot);
        top.slot_tile[slot] = int'(dut.rcv_iss_tile[MLD_TC_ID_LSB+:MLD_TC_ID_W]);
        top.slot_att[slot] = int'(dut.rcv_iss_tile[MLD_TC_ATT_LSB+:MLD_TC_ATT_W]);
        top.slot_tag[slot] = int'(dut.rcv_iss_tile[MLD_TC_TAG]);
        top.slot_started[slot] = 1'b0;
        if (top.slot_att[slot] == 0) top.tiles_seen++;
        else top.reruns_seen++;
      end
      if (dut.feed_row_valid === 1'b1) begin
        slot = int'(dut.feed_row_tag[MLD_RT_SLOT_LSB+:MLD_SLOT_W]);
        id = top.slot_tile[slot];
        attempt = top.slot_att[slot];
        if (!top.slot_started[slot] && id >= 0 && id < top.TileMax && attempt < 3)
          top.first_row[id][attempt] = top.cycles;
        top.slot_started[slot] = 1'b1;
      end
      if (dut.chk_vrd_valid === 1'b1) begin
        slot = int'(dut.chk_vrd_slot);
        id = top.slot_tile[slot];
        attempt = top.slot_att[slot];
        if (id >= 0 && id < top.TileMax && attempt < 3) begin
          top.verdict_at[id][attempt] = top.cycles;
          top.verdict_class[id][attempt] = int'(dut.chk_vrd_class);
        end
        if (dut.chk_vrd_class != MLD_VC_PASS && dut.chk_vrd_class != MLD_VC_DATAEXC)
          $display("[tb] %0d: tile %0d run %0d: verdict class %0d, failing role columns 0x%0h", top.cycles, id,
                   attempt, dut.chk_vrd_class, dut.chk_vrd_role_fail);
      end

      // Report failing tile ends and counts of every run
      if (dut.vpu_tend_valid === 1'b1 && !(dut.vpu_tend_lane_ok === 1'b1 && dut.vpu_tend_wacc === 1'b1)) begin
        slot = int'(dut.vpu_tend_slot);
        $display("[tb] %0d: tile %0d run %0d: tile end lane ok %b (lane %0d), writes accepted %b, %0d writes",
                 top.cycles, top.slot_tile[slot], top.slot_att[slot], dut.vpu_tend_lane_ok, dut.vpu_tend_lane,
                 dut.vpu_tend_wacc, dut.vpu_tend_wcount);
      end
      if (dut.saf_tcnt_valid === 1'b1 && dut.saf_tcnt_ok !== 1'b1) begin
        slot = int'(dut.saf_tcnt_slot);
        $display("[tb] %0d: tile %0d run %0d: count check failed", top.cycles, top.slot_tile[slot],
                 top.slot_att[slot]);
      end
    end
  end

  // Print the checker inputs of the runs issued in the chosen cycles (signals of doc/units.rst)
  initial begin
    void'($value$plusargs("fin_from=%d", top.fin_show_from));
    void'($value$plusargs("fin_to=%d", top.fin_show_to));
  end

  always @(negedge clk) begin
    int slot;
    string line;
    if (rst_n === 1'b1 && top.fin_show_from >= 0) begin
      if (dut.rcv_iss_valid === 1'b1 && dut.feed_iss_ready === 1'b1) begin
        slot = int'(dut.rcv_iss_slot);
        top.fin_shown[slot] = top.cycles >= top.fin_show_from && top.cycles <= top.fin_show_to;
        if (top.fin_shown[slot]) begin
          line = "";
          for (int p = DCOLS + 2; p >= 0; p--)
            line = {line, $sformatf(" %0d/%0d", dut.rcv_iss_role[3*p+:3], dut.rcv_iss_sel[2*p+:2])};
          $display("[fin] %0d: issue slot %0d tile %0d run %0d tag %0d M0 %0d N0 %0d rows %0d cols %0d K %0d, map 0x%0h",
                   top.cycles, slot, dut.rcv_iss_tile[MLD_TC_ID_LSB+:MLD_TC_ID_W],
                   dut.rcv_iss_tile[MLD_TC_ATT_LSB+:MLD_TC_ATT_W], dut.rcv_iss_tile[MLD_TC_TAG],
                   dut.rcv_iss_tile[MLD_TC_M0_LSB+:MLD_TC_M0_W], dut.rcv_iss_tile[MLD_TC_N0_LSB+:MLD_TC_N0_W],
                   dut.rcv_iss_tile[MLD_TC_MROWS_LSB+:MLD_TC_MROWS_W],
                   dut.rcv_iss_tile[MLD_TC_NCOLS_LSB+:MLD_TC_NCOLS_W],
                   dut.rcv_iss_tile[MLD_TC_KLEN_LSB+:MLD_TC_KLEN_W], dut.rcv_fmap);
          $display("[fin] %0d: role/select from physical column %0d down to 0:%s", top.cycles, DCOLS + 2, line);
        end
      end
      if (dut.cse_wsum_valid === 1'b1 && top.fin_shown[int'(dut.cse_wsum_slot)]) begin
        $display("[fin] %0d: weight sums of slot %0d, non-finite operand %b", top.cycles, dut.cse_wsum_slot,
                 dut.cse_nonfinite);
        for (int l = 0; l < DCOLS + 2; l++)
          $display("[fin]   logical column %0d: sum %08h magnitude %08h", l, dut.cse_wsum[32*l+:32],
                   dut.cse_wabs[32*l+:32]);
      end
      if (dut.acc_fin_valid === 1'b1) begin
        slot = int'(dut.acc_fin_tag[MLD_RT_SLOT_LSB+:MLD_SLOT_W]);
        if (top.fin_shown[slot]) begin
          line = "";
          for (int p = 0; p < DCOLS + 3; p++) line = {line, $sformatf(" %08h", dut.acc_fin_data[32*p+:32])};
          $display("[fin] %0d: slot %0d kind %0d row %0d dbe 0x%0h:%s", top.cycles, slot,
                   dut.acc_fin_tag[MLD_RT_KIND_LSB+:MLD_RK_W], dut.acc_fin_tag[MLD_RT_ROW_LSB+:MLD_RT_ROW_W],
                   dut.acc_fin_dbe, line);
        end
      end
      if (dut.chk_vrd_valid === 1'b1 && top.fin_shown[int'(dut.chk_vrd_slot)])
        $display("[fin] %0d: verdict slot %0d class %0d, role columns 0x%0h, observers 0x%0h evaluated 0x%0h, first row %0d, %0d checks not evaluable",
                 top.cycles, dut.chk_vrd_slot, dut.chk_vrd_class, dut.chk_vrd_role_fail, dut.chk_vrd_obs_fail,
                 dut.chk_vrd_obs_eval, dut.chk_vrd_first_row, dut.chk_vrd_exc_count);
    end
  end

  // Poison one lane of a scratchpad read response (client signals of doc/units.rst)
  always @(negedge clk) begin
    bit hit;
    hit = 1'b0;
    case (top.poison_client)
      1: hit = dut.spm_act_rsp_valid === 1'b1;
      2: hit = dut.spm_wgt_rsp_valid === 1'b1;
      3: hit = dut.spm_vrd_rsp_valid === 1'b1;
      4: hit = dut.spm_dma_rsp_valid === 1'b1;
      default: ;
    endcase
    if (hit && top.poison_skip > 0) begin
      top.poison_skip--;
    end else if (hit) begin
      $display("[tb] %0d: poisoning lane 0 of a read response of client %0d", top.cycles,
               top.poison_client);
      case (top.poison_client)
        1: force dut.spm_act_rsp_poison[0] = 1'b1;
        2: force dut.spm_wgt_rsp_poison[0] = 1'b1;
        3: force dut.spm_vrd_rsp_poison[0] = 1'b1;
        default: force dut.spm_dma_rsp_poison[0] = 1'b1;
      endcase
      top.poison_hits++;
      @(posedge clk);
      #1;
      release dut.spm_act_rsp_poison[0];
      release dut.spm_wgt_rsp_poison[0];
      release dut.spm_vrd_rsp_poison[0];
      release dut.spm_dma_rsp_poison[0];
      top.poison_client = 0;
    end
  end

  // Report a lane mismatch in post-processor tile-end records (doc/units.rst)
  always @(negedge clk) begin
    if (top.lane_bad_left != 0 && dut.vpu_tend_valid === 1'b1) begin
      $display("[tb] %0d: lane mismatch forced on the tile end of slot %0d", top.cycles,
               dut.vpu_tend_slot);
      force dut.vpu_tend_lane_ok = 1'b0;
      if (top.lane_bad_left > 0) top.lane_bad_left--;
      top.lane_bad_hits++;
      @(posedge clk);
      #1;
      release dut.vpu_tend_lane_ok;
    end
  end

  // Hide one W beat from the port and from mld_saf, and let the memory take it without strobes
  always @(negedge clk) begin
    if (top.w_drop_skip >= 0 && m_axi_wvalid === 1'b1 && m_axi_wready === 1'b1) begin
      if (top.w_drop_skip > 0) begin
        top.w_drop_skip--;
      end else begin
        $display("[tb] %0d: dropping a W beat (last %b)", top.cycles, m_axi_wlast);
        mem.ctl.w_null_last = m_axi_wlast;
        mem.ctl.w_null_beats++;
        force dut.m_axi_wvalid = 1'b0;
        top.w_drop_skip = -1;
        top.w_drops++;
        @(posedge clk);
        #1;
        release dut.m_axi_wvalid;
      end
    end
  end
`ifdef MLD_TB_WIN_FAULT
  // Force one bit of one lane of the window stream
  //
  // Mode 1 holds bit 20 of the lane at one, mode 2 flips it on every transfer that ends a tile. The
  // lane width is MLD_WOP_W of mld_defs.vh.
  localparam int WinOpWidth = 37;
  localparam int WinFaultBit = 20;

  initial mld_top_tb_pkg::win_force_built = 1;

  for (genvar l = 0; l < DCOLS; l++) begin : g_win_fault
    localparam int Index = WinOpWidth * l + WinFaultBit;
    logic forced = 1'b0;
    logic value;

    always @(negedge clk) begin
      if (mld_top_tb_pkg::win_fault_mode == 1 && mld_top_tb_pkg::win_fault_lane == l) begin
        if (!forced) begin
          force dut.feed_win_data[Index] = 1'b1;
          forced = 1'b1;
        end
        if (dut.feed_win_valid === 1'b1 && dut.vpu_win_ready === 1'b1) mld_top_tb_pkg::win_fault_hits++;
      end else if (mld_top_tb_pkg::win_fault_mode == 2 && mld_top_tb_pkg::win_fault_lane == l &&
                   dut.feed_win_valid === 1'b1 && dut.feed_win_tlast === 1'b1) begin
        value = ~dut.feed_win_data[Index];
        dut.u_feed.u_win.u_win_chk.stream_hold_on = 1'b0;
        force dut.feed_win_data[Index] = value;
        forced = 1'b1;
        @(posedge clk);
        if (dut.vpu_win_ready === 1'b1) mld_top_tb_pkg::win_fault_hits++;
        #1;
        release dut.feed_win_data[Index];
        forced = 1'b0;

        // Check the hold again once the beat has its own bit back for one edge
        fork
          begin
            @(posedge clk);
            #1;
            dut.u_feed.u_win.u_win_chk.stream_hold_on = 1'b1;
          end
        join_none
      end else if (forced) begin
        release dut.feed_win_data[Index];
        forced = 1'b0;
      end
    end
  end
`endif

  // Flip bits of one scratchpad lane word in its RAM, so that ECC sees them on the next read
  localparam int SpmRowLsb = 8;
  for (genvar bank = 0; bank < 16; bank++) begin : g_spm_flip_bank
    for (genvar lane = 0; lane < 4; lane++) begin : g_spm_flip_lane
      always @(negedge clk) begin
        longint row;
        logic [38:0] code;
        if (top.spm_flip_addr >= 0 && top.spm_flip_addr[7:4] == bank && top.spm_flip_addr[3:2] == lane) begin
          row = top.spm_flip_addr >> SpmRowLsb;
          code = dut.u_spm.g_bank[bank].u_bank.g_lane[lane].u_ram.mem[row];
          for (int i = 0; i < top.spm_flip_bits; i++) code[3 + 7 * i] = ~code[3 + 7 * i];
          dut.u_spm.g_bank[bank].u_bank.g_lane[lane].u_ram.mem[row] = code;
          $display("[tb] %0d: %0d bits flipped in the scratchpad word at 0x%05h", top.cycles,
                   top.spm_flip_bits, top.spm_flip_addr);
          top.spm_flip_last = top.spm_flip_addr;
          top.spm_flip_addr = -1;
          top.spm_flips++;
        end
      end
    end
  end

  // Report issues and counter pulses by job tag
  always @(posedge clk) begin
    if (top.show_counts && rst_n === 1'b1) begin
      if (dut.rcv_iss_valid === 1'b1 && dut.feed_iss_ready === 1'b1)
        $display("[tb] %0d: issue slot %0d tile %0d attempt %0d tag %0d", top.cycles, dut.rcv_iss_slot,
                 dut.rcv_iss_tile[MLD_TC_ID_LSB+:MLD_TC_ID_W], dut.rcv_iss_tile[MLD_TC_ATT_LSB+:MLD_TC_ATT_W],
                 dut.rcv_iss_tile[MLD_TC_TAG]);
      if (dut.chk_vrd_valid === 1'b1)
        $display("[tb] %0d: verdict slot %0d class %0d, failing columns 0x%0h, observed 0x%0h", top.cycles,
                 dut.chk_vrd_slot, dut.chk_vrd_class, dut.chk_vrd_role_fail, dut.chk_vrd_obs_fail);
      if (dut.rcv_cnt_retry === 1'b1) $display("[tb] %0d: retry, tag %0d", top.cycles, dut.rcv_cnt_retry_tag);
      if (dut.rcv_cnt_transient === 1'b1)
        $display("[tb] %0d: transient, tag %0d", top.cycles, dut.rcv_cnt_transient_tag);
      if (dut.rcv_cnt_repair === 1'b1) $display("[tb] %0d: repair, tag %0d", top.cycles, dut.rcv_cnt_repair_tag);
      if (dut.rcv_rel_valid === 1'b1 && dut.cmd_rel_ready === 1'b1)
        $display("[tb] %0d: release tile %0d tag %0d class %0d", top.cycles, dut.rcv_rel_id, dut.rcv_rel_tag,
                 dut.rcv_rel_class);
    end
    if (rst_n === 1'b1 && dut.spm_job_err_valid === 1'b1) begin
      $display("[tb] %0d: scrubber reports 0x%05h to job tag %0d", top.cycles, dut.spm_job_err_addr,
               dut.spm_job_err_tag);
      top.spm_job_errs++;
    end
  end

  // Count the recovery paths and the first alarm cause after reset (signals of doc/units.rst)
  //
  // Witness runs are counted when issued (rcv_state 3 and 4), once whichever state they waited in.
  // Narrowing is a commit that leaves two columns excluded. A third column is a located verdict whose new
  // columns would exclude three with the map. The class of the last failing verdict or tile end tells an
  // unlocated fatal end from a located one.
  logic spare_before = 1'b0;
  logic [DCOLS+2:0] map_before = '0;
  bit map_written = 1'b0;
  bit fatal_before = 1'b0;
  bit alarm_before = 1'b0;
  int state_before = 0;
  int fail_class = -1;
  always @(negedge clk) begin
    logic [DCOLS+2:0] fresh;
    if (rst_n !== 1'b1) begin
      spare_before = 1'b0;
      map_before = '0;
      map_written = 1'b0;
      fatal_before = 1'b0;
      alarm_before = 1'b0;
      state_before = 0;
      fail_class = -1;
    end else begin
      fresh = dut.chk_vrd_role_fail & ~dut.rcv_fmap;
      if (dut.rcv_cnt_retry === 1'b1) top.path_seen[0]++;
      if (dut.rcv_cnt_transient === 1'b1) top.path_seen[1]++;
      if (dut.rcv_cnt_repair === 1'b1) top.path_seen[2]++;
      if (dut.rcv_fmap[DCOLS+2] === 1'b1 && spare_before !== 1'b1 && !map_written) top.path_seen[3]++;
      if (dut.rcv_state == 3 && state_before != 3) top.path_seen[4]++;
      if (dut.rcv_state == 4 && state_before != 4) top.path_seen[5]++;
      if ($countones(dut.rcv_fmap) == 2 && $countones(map_before) == 1 && !map_written) top.path_seen[6]++;
      if (dut.chk_vrd_valid === 1'b1 && dut.chk_vrd_class == MLD_VC_LOCATED && fresh != 0 &&
          $countones(dut.rcv_fmap | fresh) >= 3)
        top.path_seen[7]++;

      // Remember the class of the last failure
      if (dut.chk_vrd_valid === 1'b1 && (dut.chk_vrd_class == MLD_VC_LOCATED || dut.chk_vrd_class == MLD_VC_UNLOC))
        fail_class = int'(dut.chk_vrd_class);
      if (dut.vpu_tend_valid === 1'b1 && dut.vpu_tend_lane_ok !== 1'b1) fail_class = int'(MLD_VC_UNLOC);
      if (dut.rcv_fatal === 1'b1 && !fatal_before) begin
        if (fail_class == int'(MLD_VC_UNLOC)) top.path_seen[8]++;
        else if (fail_class == int'(MLD_VC_LOCATED)) top.path_seen[9]++;
      end
      if ((alarm_fatal === 1'b1 || alarm_nonfatal === 1'b1) && !alarm_before) begin
        top.alarm_cause_seen[alarm_cause]++;
        alarm_before = 1'b1;
      end
      if (top.show_counts && int'(dut.rcv_state) != state_before)
        $display("[tb] %0d: recovery state %0d, fault map 0x%0h", top.cycles, dut.rcv_state, dut.rcv_fmap);
      spare_before = dut.rcv_fmap[DCOLS+2];
      map_before = dut.rcv_fmap;
      map_written = dut.cmd_fmap_we === 1'b1;
      state_before = int'(dut.rcv_state);
      fatal_before = dut.rcv_fatal === 1'b1;
    end
  end

  // Flip a bit of an accumulator word one cycle after its write, so that the next pass corrects it
  for (genvar bank = 0; bank < 2; bank++) begin : g_acc_flip
    always @(negedge clk) begin
      int row;
      logic [38:0] code;
      if (dut.u_pea.pea_res_valid === 1'b1) top.res_slot = int'(dut.u_pea.pea_res_tag[MLD_RT_SLOT_LSB+:MLD_SLOT_W]);
      if (top.acc_flip_tag >= 0 && rst_n === 1'b1 && dut.u_acc.bank_write[bank] === 1'b1 &&
          top.slot_tag[top.res_slot] == top.acc_flip_tag) begin
        if (top.acc_flip_skip > 0) begin
          top.acc_flip_skip--;
        end else begin
          row = int'(dut.u_acc.bank_addr[bank]);
          top.acc_flip_tag = -1;
          @(negedge clk);
          code = dut.u_acc.g_bank[bank].u_ram.mem[row][38:0];
          code[3] = ~code[3];
          dut.u_acc.g_bank[bank].u_ram.mem[row][38:0] = code;
          top.acc_flips++;
          $display("[tb] %0d: one bit flipped in lane 0 of accumulator bank %0d word %0d", top.cycles, bank, row);
        end
      end
    end
  end

  // Pick the scratchpad word to flip for the armed trigger
  localparam int SpmAddrW = $clog2(SPM_KIB * 1024);
  localparam int SpmWords = SPM_KIB * 64;
  always @(negedge clk) begin
    int delay;
    int index;
    int flip_half;
    longint word;
    top.scrub_word = longint'(dut.u_spm.u_scrub.word_q);

    // Wait for the RAM write of the beat to land before the flip
    if (top.flip_write_addr >= 0) begin
      delay++;
      if (delay == 8) begin
        // Give up a word that the scrubber reached during the wait and take a later write, because a flip
        // behind the scrubber is reported by nothing until the next sweep
        if (top.flip_ahead != 0 && (top.flip_write_addr >> 4) <= top.scrub_word) begin
          $display("[tb] %0d: scrubber at word %0d reached word %0d before the flip, waiting for another write",
                   top.cycles, top.scrub_word, top.flip_write_addr >> 4);
          top.flip_write_half = flip_half;
        end else begin
          top.spm_flip_addr = top.flip_write_addr;
        end
        top.flip_write_addr = -1;
      end
    end
    if (top.flip_write_half >= 0 && rst_n === 1'b1 && dut.dma_spm_req_valid === 1'b1 &&
        dut.spm_dma_req_ready === 1'b1 && dut.dma_spm_req_write === 1'b1 &&
        int'(dut.dma_spm_req_addr[SpmAddrW-1]) == top.flip_write_half && dut.dma_spm_req_wmask != 8'd0) begin
      index = 0;
      while (!dut.dma_spm_req_wmask[index]) index++;
      word = (longint'(dut.dma_spm_req_addr) + 4 * index) >> 4;

      // With flip_ahead set, take only a word the scrubber reaches within that many words. Skip the next two
      // words, because the scrubber can read two more words in the eight cycles before the flip.
      if (top.flip_ahead == 0 || (word > top.scrub_word + 2 && word <= top.scrub_word + top.flip_ahead)) begin
        top.flip_write_addr = longint'(dut.dma_spm_req_addr) + 4 * index;
        flip_half = top.flip_write_half;
        top.flip_write_half = -1;
        delay = 0;
      end
    end

    // Place the flip in front of the scrubber, inside the running job's half
    if (top.flip_scrub_half >= 0 && rst_n === 1'b1 && dut.cmd_job_active[top.flip_scrub_half] === 1'b1) begin
      word = top.scrub_word + top.scrub_ahead;
      if (word < SpmWords && (word >= SpmWords / 2) == (top.flip_scrub_half == 1)) begin
        top.spm_flip_addr = word << 4;
        top.flip_scrub_half = -1;
      end
    end
  end

  // Send the safety monitor tests to their own tasks
  class mld_top_saf_tests extends mld_top_random_pkg::mld_top_random_tests;
    function new(virtual mld_axil_if axil, virtual mld_top_if top, int rows, int dcols, int spm_kib,
                 int aw);
      super.new(axil, top, rows, dcols, spm_kib, aw);
    endfunction

    virtual task run_test(string name);
      case (name)
        "saf_scrub": test_saf_scrub(this);
        "saf_bus": test_saf_bus(this);
        "saf_drain": test_saf_drain(this);
        "saf_fields": test_saf_fields(this);
        "saf_drain_busy": test_saf_drain_busy(this);
        default: begin
          bit found;
          mld_top_rcase_staging_stuck_pkg::mld_top_rcase_staging_stuck::run(this, name, found);
          if (!found) mld_top_rcase_staging_lag_pkg::mld_top_rcase_staging_lag::run(this, name, found);
          if (!found) mld_top_rcase_padding_fatal_pkg::mld_top_rcase_padding_fatal::run(this, name, found);
          if (!found) mld_top_rcase_short_shapes_pkg::mld_top_rcase_short_shapes::run(this, name, found);
          if (!found) mld_top_rcase_dump_overlap_pkg::mld_top_rcase_dump_overlap::run(this, name, found);
          if (!found) mld_top_rcase_odd_taps_k_edge_pkg::mld_top_rcase_odd_taps_k_edge::run(this, name, found);
          if (!found) mld_top_rcase_dump_witness_pkg::mld_top_rcase_dump_witness::run(this, name, found);
          if (!found) mld_top_rcase_narrowing_pkg::mld_top_rcase_narrowing::run(this, name, found);
          if (!found) mld_top_rcase_last_pixel_pkg::mld_top_rcase_last_pixel::run(this, name, found);
          if (!found) mld_top_rcase_third_column_pkg::mld_top_rcase_third_column::run(this, name, found);
          if (!found) mld_top_rcase_tail_column_pkg::mld_top_rcase_tail_column::run(this, name, found);
          if (!found) mld_top_rcase_cover_paths_pkg::mld_top_rcase_cover_paths::run(this, name, found);
          if (!found) mld_top_rcase_overflow_pkg::mld_top_rcase_overflow::run(this, name, found);
          if (!found) mld_top_rcase_nonfinite_pkg::mld_top_rcase_nonfinite::run(this, name, found);
          if (!found) mld_top_rcase_dw_walk_pkg::mld_top_rcase_dw_walk::run(this, name, found);
          if (!found) mld_top_rcase_dw_review_pkg::mld_top_rcase_dw_review::run(this, name, found);
          if (!found) mld_top_rcase_stq_halt_pkg::mld_top_rcase_stq_halt::run(this, name, found);
          if (!found) mld_top_rcase_row64k_pkg::mld_top_rcase_row64k::run(this, name, found);
          if (!found) mld_top_falsealarm_pkg::mld_top_falsealarm::run(this, name, found);
          if (!found) mld_top_cov_pkg::mld_top_cov_cases::run(this, name, found);
          if (!found) super.run_test(name);
        end
      endcase
    endtask
  endclass

  // Hold the assertions off until the first clock edge in reset. Before the reset edge at time 1
  // the flops keep their random initial values, and the checkers that test them every time step
  // would see those values.
  initial begin
    $assertoff;
    @(posedge clk);
    $asserton;
  end

  // Run the test named on the command line
  initial begin
    mld_top_saf_tests env;

    // Assert reset with an edge at time 0 so that asynchronous resets act at once
    top.rst_n = 1'b1;
    #1;
    top.rst_n = 1'b0;
    env = new(axil, top, ROWS, DCOLS, SPM_KIB, AW);
    env.main();
  end

endmodule
