// Recovery unit testbench

module mld_rcv_tb;
  parameter ROWS = 8;
  parameter DCOLS = 8;
  parameter SPM_KIB = 64;
  parameter AW = 40;

  `include "mld_defs.vh"

  localparam PCOLS = DCOLS + 3;
  localparam SPAW = $clog2(SPM_KIB * 1024);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic cmd_tile_valid;
  logic rcv_tile_ready;
  logic [MLD_TC_W-1:0] cmd_tile;
  logic [2*MLD_VCFG_W-1:0] cmd_vcfg;
  logic rcv_iss_valid;
  logic feed_iss_ready;
  logic chk_dump_busy;
  logic [MLD_SLOT_W-1:0] rcv_iss_slot;
  logic [MLD_TC_W-1:0] rcv_iss_tile;
  logic [PCOLS*MLD_ROLE_W-1:0] rcv_iss_role;
  logic [PCOLS*MLD_SEL_W-1:0] rcv_iss_sel;
  logic [DCOLS*MLD_SEL_W-1:0] rcv_iss_lane;
  logic chk_vrd_valid;
  logic [MLD_SLOT_W-1:0] chk_vrd_slot;
  logic [MLD_VC_W-1:0] chk_vrd_class;
  logic [PCOLS-1:0] chk_vrd_role_fail;
  logic [PCOLS-1:0] chk_vrd_obs_fail;
  logic [PCOLS-1:0] chk_vrd_obs_eval;
  logic vpu_tend_valid;
  logic [MLD_SLOT_W-1:0] vpu_tend_slot;
  logic vpu_tend_lane_ok;
  logic [15:0] vpu_tend_wcount;
  logic vpu_tend_wacc;
  logic vpu_tend_poison;
  logic [7:0] vpu_tend_lane;
  logic vpu_tend_dexc;
  logic spm_job_err_valid;
  logic spm_job_err_tag;
  logic [SPAW-1:0] spm_job_err_addr;
  logic [7:0] rcv_fatal_lane;
  logic rcv_fatal_lane_tag;
  logic rcv_cnt_retry_tag;
  logic rcv_cnt_transient_tag;
  logic rcv_cnt_repair_tag;
  logic saf_tcnt_valid;
  logic [MLD_SLOT_W-1:0] saf_tcnt_slot;
  logic saf_tcnt_ok;
  logic feed_poison_valid;
  logic [MLD_SLOT_W-1:0] feed_poison_slot;
  logic [SPAW-1:0] feed_poison_addr;
  logic rcv_rel_valid;
  logic cmd_rel_ready;
  logic rcv_rel_tag;
  logic [MLD_TC_ID_W-1:0] rcv_rel_id;
  logic [MLD_VC_W-1:0] rcv_rel_class;
  logic rcv_fatal;
  logic rcv_job_err_valid;
  logic rcv_job_err_tag;
  logic [MLD_ERR_W-1:0] rcv_job_err_code;
  logic [AW-1:0] rcv_job_err_addr;
  logic cmd_fmap_we;
  logic [PCOLS-1:0] cmd_fmap_wdata;
  logic [PCOLS-1:0] rcv_fmap;
  logic rcv_cnt_retry;
  logic rcv_cnt_transient;
  logic rcv_cnt_repair;
  logic cmd_abort_valid;
  logic cmd_abort_tag;
  logic [7:0] rcv_state;

  mld_rcv #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB),
      .AW(AW)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_tile_valid(cmd_tile_valid),
      .rcv_tile_ready(rcv_tile_ready),
      .cmd_tile(cmd_tile),
      .cmd_vcfg(cmd_vcfg),
      .rcv_iss_valid(rcv_iss_valid),
      .feed_iss_ready(feed_iss_ready),
      .chk_dump_busy(chk_dump_busy),
      .rcv_iss_slot(rcv_iss_slot),
      .rcv_iss_tile(rcv_iss_tile),
      .rcv_iss_role(rcv_iss_role),
      .rcv_iss_sel(rcv_iss_sel),
      .rcv_iss_lane(rcv_iss_lane),
      .chk_vrd_valid(chk_vrd_valid),
      .chk_vrd_slot(chk_vrd_slot),
      .chk_vrd_class(chk_vrd_class),
      .chk_vrd_role_fail(chk_vrd_role_fail),
      .chk_vrd_obs_fail(chk_vrd_obs_fail),
      .chk_vrd_obs_eval(chk_vrd_obs_eval),
      .chk_vrd_first_row(9'd0),
      .chk_vrd_exc_count(16'd0),
      .vpu_tend_valid(vpu_tend_valid),
      .vpu_tend_slot(vpu_tend_slot),
      .vpu_tend_lane_ok(vpu_tend_lane_ok),
      .vpu_tend_wcount(vpu_tend_wcount),
      .vpu_tend_wacc(vpu_tend_wacc),
      .vpu_tend_poison(vpu_tend_poison),
      .vpu_tend_lane(vpu_tend_lane),
      .vpu_tend_dexc(vpu_tend_dexc),
      .saf_tcnt_valid(saf_tcnt_valid),
      .saf_tcnt_slot(saf_tcnt_slot),
      .saf_tcnt_ok(saf_tcnt_ok),
      .feed_poison_valid(feed_poison_valid),
      .feed_poison_slot(feed_poison_slot),
      .feed_poison_addr(feed_poison_addr),
      .spm_job_err_valid(spm_job_err_valid),
      .spm_job_err_tag(spm_job_err_tag),
      .spm_job_err_addr(spm_job_err_addr),
      .rcv_rel_valid(rcv_rel_valid),
      .cmd_rel_ready(cmd_rel_ready),
      .rcv_rel_tag(rcv_rel_tag),
      .rcv_rel_id(rcv_rel_id),
      .rcv_rel_class(rcv_rel_class),
      .rcv_fatal(rcv_fatal),
      .rcv_fatal_lane(rcv_fatal_lane),
      .rcv_fatal_lane_tag(rcv_fatal_lane_tag),
      .rcv_job_err_valid(rcv_job_err_valid),
      .rcv_job_err_tag(rcv_job_err_tag),
      .rcv_job_err_code(rcv_job_err_code),
      .rcv_job_err_addr(rcv_job_err_addr),
      .cmd_fmap_we(cmd_fmap_we),
      .cmd_fmap_wdata(cmd_fmap_wdata),
      .rcv_fmap(rcv_fmap),
      .rcv_cnt_retry(rcv_cnt_retry),
      .rcv_cnt_transient(rcv_cnt_transient),
      .rcv_cnt_repair(rcv_cnt_repair),
      .rcv_cnt_retry_tag(rcv_cnt_retry_tag),
      .rcv_cnt_transient_tag(rcv_cnt_transient_tag),
      .rcv_cnt_repair_tag(rcv_cnt_repair_tag),
      .cmd_abort_valid(cmd_abort_valid),
      .cmd_abort_tag(cmd_abort_tag),
      .rcv_state(rcv_state)
  );

  int errors = 0;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    if (errors < 100) $display("ERROR: %s", msg);
  endtask

  // Expected map by listing the healthy columns and dealing out the logical ones
  task automatic expected_map(
      input logic [PCOLS-1:0] excl, output logic [PCOLS*MLD_ROLE_W-1:0] role,
      output logic [PCOLS*MLD_SEL_W-1:0] sel, output logic [DCOLS*MLD_SEL_W-1:0] lane,
      output int narrow, output int bad);
    int healthy[$];
    int logical[$];
    role = '0;
    sel  = '0;
    lane = '0;
    for (int p = 0; p < PCOLS; p++) if (!excl[p]) healthy.push_back(p);
    bad = (healthy.size() < PCOLS - 2);
    narrow = (healthy.size() == PCOLS - 2);
    if (bad) return;
    for (int c = 0; c < DCOLS + 2; c++) if (!(narrow && c == DCOLS - 1)) logical.push_back(c);
    foreach (logical[i]) begin
      automatic int p = healthy[i];
      automatic int c = logical[i];
      role[p*MLD_ROLE_W+:MLD_ROLE_W] = (c < DCOLS) ? MLD_ROLE_DATA : ((c == DCOLS) ? MLD_ROLE_CSUM : MLD_ROLE_MAG);
      sel[p*MLD_SEL_W+:MLD_SEL_W] = 2'((p - c) & 3);
      if (c < DCOLS) lane[c*MLD_SEL_W+:MLD_SEL_W] = 2'(p - c);
    end
    if (healthy.size() == PCOLS) begin
      role[(PCOLS-1)*MLD_ROLE_W+:MLD_ROLE_W] = MLD_ROLE_MIR;
      sel[(PCOLS-1)*MLD_SEL_W+:MLD_SEL_W] = MLD_SEL_M1;
    end
  endtask

  function automatic int count_ones(input logic [PCOLS-1:0] v);
    int n = 0;
    for (int p = 0; p < PCOLS; p++) n += v[p];
    return n;
  endfunction

  function automatic logic [MLD_TC_W-1:0] make_tile(input int id, input int tag, input int ncols,
                                                    input int n0, input logic [1:0] opk);
    logic [MLD_TC_W-1:0] t;
    t = '0;
    t[MLD_TC_OPK_LSB+:MLD_TC_OPK_W] = opk;
    t[MLD_TC_TAG] = tag[0];
    t[MLD_TC_ID_LSB+:MLD_TC_ID_W] = id[15:0];
    t[MLD_TC_FMTA_LSB+:2] = MLD_FMT_INT8;
    t[MLD_TC_MROWS_LSB+:9] = 9'(5 + id % 7);
    t[MLD_TC_KLEN_LSB+:13] = 13'd64;
    t[MLD_TC_NCOLS_LSB+:6] = ncols[5:0];
    t[MLD_TC_BBASE_LSB+:20] = 20'h01000;
    t[MLD_TC_BBASE2_LSB+:20] = 20'h02000;
    t[MLD_TC_SBASE_LSB+:20] = 20'h04000;
    t[MLD_TC_N0_LSB+:16] = n0[15:0];
    t[MLD_TC_CHKEN] = 1'b1;
    t[MLD_TC_DUMP] = dumps && (opk == MLD_OPK_GEMM);
    return t;
  endfunction

  // Planned columns and kind of each tile, every second odd tile is a window tile when enabled
  function automatic int planned_cols(input int id);
    return (id % 3 == 0) ? DCOLS : DCOLS - (id % 3);
  endfunction

  function automatic logic [1:0] planned_kind(input int id);
    if (!windows || id % 2 == 0) return MLD_OPK_GEMM;
    return (id % 4 == 1) ? MLD_OPK_DW : MLD_OPK_POOL;
  endfunction

  function automatic logic is_window(input logic [MLD_TC_W-1:0] t);
    return t[MLD_TC_OPK_LSB+:MLD_TC_OPK_W] == MLD_OPK_DW ||
        t[MLD_TC_OPK_LSB+:MLD_TC_OPK_W] == MLD_OPK_POOL;
  endfunction

  function automatic logic is_dumped(input logic [MLD_TC_W-1:0] t);
    return t[MLD_TC_DUMP] && t[MLD_TC_CHKEN] && !is_window(t);
  endfunction

  // Write count the post-processor would report for a tile
  function automatic int writes_of(input logic [MLD_TC_W-1:0] t);
    int blocks = ((t[MLD_TC_N0_LSB+:5] + t[MLD_TC_NCOLS_LSB+:6]) > 32) ? 2 : 1;
    return t[MLD_TC_MROWS_LSB+:9] * blocks + (is_dumped(t) ? 64 : 0);
  endfunction

  // Scenario state
  logic [PCOLS-1:0] perm_faults;
  int trans_id;
  int trans_col;
  int trans2_id;
  int trans2_col;
  int unloc_id;
  int unloc_times;
  int mirror_bad_tiles[$];
  int lane_bad_id;
  int lane_times;
  int noeval_id;
  int dexc_id;
  bit windows;
  bit dumps;
  int dump_end;
  int dump_runs;
  int retry_tags[2];
  int reissue_tags[2];
  int issued_runs[int];
  int transient_tags[2];
  int repair_tag_bad;
  int last_wit_tag;
  int repair_tag_want;
  int exc_released;
  int window_runs;
  logic [AW-1:0] err_addr_want;
  int err_tag_want;
  int poison_id;
  int abort_id;
  int ntiles;
  int sent;
  int released[int];
  int doomed[int];
  int retries, transients, repairs, job_errs;
  int colruns;
  int iss_count;
  int check_maps;

  typedef struct {
    int slot;
    int due;
    logic [MLD_TC_W-1:0] tile;
    logic [PCOLS*MLD_ROLE_W-1:0] role;
    logic [PCOLS*MLD_SEL_W-1:0] sel;
  } run_t;
  run_t runs[$];
  run_t issue_log[$];
  bit directed;
  int release_cycle[int];
  int last_retry_cycle;

  // Tile ends and counts, which mld_vpu can send long after the verdict
  typedef struct {
    int due;
    int slot;
    logic lane_ok;
    logic [7:0] lane;
    logic dexc;
    logic [15:0] wcount;
    logic window;
  } tend_t;
  tend_t ends[$];
  int end_due;
  int late_ends;
  int early_retries;

  // Count retries decided before the tile end of the failed run
  always @(posedge clk) begin
    if (rst_n && dut.dec_early) early_retries++;
  end

  // Source of planned tiles
  always @(posedge clk) begin
    if (rst_n && cmd_tile_valid && rcv_tile_ready) sent <= sent + 1;
  end
  always @(negedge clk) begin
    if (!directed) begin
      cmd_tile_valid = rst_n && (sent < ntiles) && (($urandom % 3) != 0);
      cmd_tile = make_tile(sent, sent % 2, planned_cols(sent), 32 * (sent % 4), planned_kind(sent));
      feed_iss_ready = ($urandom % 4) != 0;
      cmd_rel_ready = ($urandom % 3) != 0;
    end
  end

  // Play the checker's dump flag, which drops some cycles after the dumped tile's verdict
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_dump_busy <= 1'b0;
      dump_end = -1;
    end else if (rcv_iss_valid && feed_iss_ready && is_dumped(rcv_iss_tile)) begin
      if (chk_dump_busy) fail("dumped tile issued while the checker owes a dump");
      dump_runs++;
      chk_dump_busy <= 1'b1;
    end else if (dump_end >= 0 && cycle >= dump_end) begin
      chk_dump_busy <= 1'b0;
      dump_end = -1;
    end
  end

  // Check every issued map against the exclusions of the cycle it was loaded in
  logic [PCOLS-1:0] load_excl;
  logic load_own;
  always @(posedge clk) begin
    if (rst_n && rcv_iss_valid && feed_iss_ready) begin
      automatic run_t r;
      automatic logic [PCOLS*MLD_ROLE_W-1:0] role;
      automatic logic [PCOLS*MLD_SEL_W-1:0] sel;
      automatic logic [DCOLS*MLD_SEL_W-1:0] lane;
      automatic int narrow, bad;
      automatic logic [PCOLS-1:0] wit = '0;
      automatic int ncols = rcv_iss_tile[MLD_TC_NCOLS_LSB+:6];
      automatic int id = int'(rcv_iss_tile[MLD_TC_ID_LSB+:16]);
      automatic int n0 = int'(rcv_iss_tile[MLD_TC_N0_LSB+:16]);
      // A tail run is the only record that leaves the planned first column
      automatic logic tail = !is_window(rcv_iss_tile) && n0 != 32 * (id % 4);
      for (int p = 0; p < PCOLS; p++)
      if (rcv_iss_role[p*MLD_ROLE_W+:MLD_ROLE_W] == MLD_ROLE_WIT) wit[p] = 1'b1;
      expected_map(load_excl, role, sel, lane, narrow, bad);
      if (bad) fail("tile issued on an impossible map");
      for (int p = 0; p < PCOLS; p++) begin
        if (!wit[p] && (rcv_iss_role[p*MLD_ROLE_W+:MLD_ROLE_W] != role[p*MLD_ROLE_W+:MLD_ROLE_W] ||
                        rcv_iss_sel[p*MLD_SEL_W+:MLD_SEL_W] != sel[p*MLD_SEL_W+:MLD_SEL_W]))
          fail($sformatf(
               "column %0d role %0d sel %0d, expected %0d %0d (excluded %b)",
               p,
               rcv_iss_role[p*MLD_ROLE_W+:MLD_ROLE_W],
               rcv_iss_sel[p*MLD_SEL_W+:MLD_SEL_W],
               role[p*MLD_ROLE_W+:MLD_ROLE_W],
               sel[p*MLD_SEL_W+:MLD_SEL_W],
               load_excl
               ));
        if (wit[p] && !dut.prov_q[p])
          fail($sformatf("witness on column %0d outside the diagnosis", p));
      end
      for (int l = 0; l < (is_window(rcv_iss_tile) ? 0 : ncols); l++)
      if (rcv_iss_lane[l*MLD_SEL_W+:MLD_SEL_W] != lane[l*MLD_SEL_W+:MLD_SEL_W])
        fail($sformatf(
             "lane %0d select %0d, expected %0d",
             l,
             rcv_iss_lane[l*MLD_SEL_W+:MLD_SEL_W],
             lane[l*MLD_SEL_W+:MLD_SEL_W]
             ));
      if (narrow && ncols > DCOLS - 1 && !is_window(rcv_iss_tile))
        fail("narrowed tile keeps all columns");
      if ((narrow || load_own) && dut.prov_q != 0 && rcv_iss_tile[MLD_TC_ATT_LSB+:2] == 0 && !tail)
        fail("new tile issued while a narrowing diagnosis runs");

      // Check that a tail run covers the 32-bit staging word of the dropped column (INT8 on tag 0, BF16 on tag 1)
      if (tail) begin
        automatic int word = rcv_iss_tile[MLD_TC_TAG] ? 2 : 4;
        colruns++;
        if (ncols != word || n0 != 32 * (id % 4) + DCOLS - word ||
            rcv_iss_tile[MLD_TC_BOFF_LSB+:MLD_TC_BOFF_W] != n0 % 32)
          fail($sformatf("tail run of tile %0d at column %0d with %0d columns and BOFF %0d", id, n0, ncols,
                         rcv_iss_tile[MLD_TC_BOFF_LSB+:MLD_TC_BOFF_W]));
      end
      if (is_window(rcv_iss_tile)) begin
        window_runs++;
        if (ncols != planned_cols(int'(rcv_iss_tile[MLD_TC_ID_LSB+:16])))
          fail($sformatf(
               "window tile %0d issued with %0d columns", rcv_iss_tile[MLD_TC_ID_LSB+:16], ncols));
      end
      // Count a retry, and a second run with the same ATT of a tile that ran on a committed column
      if ((rcv_iss_tile[MLD_TC_ATT_LSB+:2] != 0 || issued_runs.exists(id)) && !tail)
        reissue_tags[rcv_iss_tile[MLD_TC_TAG]]++;
      if (!tail) issued_runs[id] = 1;
      if (wit != 0 || dut.sl_wit_q[rcv_iss_slot]) last_wit_tag = rcv_iss_tile[MLD_TC_TAG];
      check_maps++;
      iss_count++;
      r.slot = rcv_iss_slot;
      r.due  = cycle + 10 + ($urandom % 30);
      r.tile = rcv_iss_tile;
      r.role = rcv_iss_role;
      r.sel  = rcv_iss_sel;
      if (directed) issue_log.push_back(r);
      else runs.push_back(r);
    end
    if (!rcv_iss_valid || feed_iss_ready) begin
      load_own  = dut.wit_own_q;
      load_excl = rcv_fmap | (load_own ? '0 : dut.prov_q);
    end
  end

  // Play the checker, post-processor and counters for finished runs
  always @(negedge clk) begin
    if (!directed) begin
      chk_vrd_valid = 1'b0;
      vpu_tend_valid = 1'b0;
      saf_tcnt_valid = 1'b0;
      feed_poison_valid = 1'b0;
      if (runs.size() > 0 && runs[0].due <= cycle) begin
        automatic run_t r = runs.pop_front();
        automatic int id = r.tile[MLD_TC_ID_LSB+:16];
        automatic int att = r.tile[MLD_TC_ATT_LSB+:2];
        automatic logic [PCOLS-1:0] rfail = '0;
        automatic logic [PCOLS-1:0] ofail = '0;
        automatic logic [PCOLS-1:0] oeval = '0;
        for (int p = 0; p < PCOLS; p++) begin
          automatic logic [2:0] ro = r.role[p*MLD_ROLE_W+:MLD_ROLE_W];
          automatic
          logic
          broken = perm_faults[p] || (id == trans_id && att == 0 && p == trans_col) ||
              (id == trans2_id && att == 0 && p == trans2_col);
          if (ro == MLD_ROLE_MIR) begin
            foreach (mirror_bad_tiles[k]) if (mirror_bad_tiles[k] == id) broken = 1'b1;
          end
          if (ro == MLD_ROLE_DATA || ro == MLD_ROLE_CSUM || ro == MLD_ROLE_MAG) rfail[p] = broken;
          if (ro == MLD_ROLE_MIR || ro == MLD_ROLE_WIT) begin
            oeval[p] = !(ro == MLD_ROLE_WIT && id == noeval_id);
            ofail[p] = broken && oeval[p];
          end
        end
        if (is_dumped(r.tile)) dump_end = cycle + 20 + int'($urandom % 40);

        // Window tiles get neither a verdict nor a count result
        chk_vrd_valid = !is_window(r.tile);
        chk_vrd_slot = r.slot[1:0];
        chk_vrd_role_fail = rfail;
        chk_vrd_obs_fail = ofail;
        chk_vrd_obs_eval = oeval;
        if (id == unloc_id && att < unloc_times) chk_vrd_class = MLD_VC_UNLOC;
        else if (count_ones(rfail) > 2) chk_vrd_class = MLD_VC_UNLOC;
        else if (rfail != 0) chk_vrd_class = MLD_VC_LOCATED;
        else chk_vrd_class = MLD_VC_PASS;
        begin
          // Delay every other tile end by up to 80 cycles, in order
          automatic tend_t e;
          e.slot = r.slot;
          e.lane_ok = !(id == lane_bad_id && att < lane_times);
          e.lane = e.lane_ok ? 8'h00 : 8'(3 + id % 4);
          e.dexc = is_window(r.tile) && (id == dexc_id);
          e.wcount = 16'(writes_of(r.tile));
          e.window = is_window(r.tile);
          e.due = cycle + ((($urandom % 2) == 0) ? 0 : int'($urandom % 80));
          if (e.due <= end_due) e.due = end_due + 1;
          end_due = e.due;
          if (e.due > cycle) late_ends++;
          ends.push_back(e);
        end
        if (id == poison_id) begin
          feed_poison_valid = 1'b1;
          feed_poison_slot  = r.slot[1:0];
          feed_poison_addr  = SPAW'(16'h1240);
        end
      end
      if (ends.size() > 0 && ends[0].due <= cycle) begin
        automatic tend_t e = ends.pop_front();
        vpu_tend_valid = 1'b1;
        vpu_tend_slot = e.slot[1:0];
        vpu_tend_lane_ok = e.lane_ok;
        vpu_tend_lane = e.lane;
        vpu_tend_dexc = e.dexc;
        vpu_tend_wcount = e.wcount;
        vpu_tend_wacc = 1'b1;
        vpu_tend_poison = 1'b0;
        saf_tcnt_valid = !e.window;
        saf_tcnt_slot = e.slot[1:0];
        saf_tcnt_ok = 1'b1;
      end
    end
  end

  // Record releases, counters and job errors
  always @(posedge clk) begin
    if (rst_n) begin
      if (rcv_rel_valid && cmd_rel_ready) begin
        if (released.exists(int'(rcv_rel_id)))
          fail($sformatf("tile %0d released twice", rcv_rel_id));
        released[int'(rcv_rel_id)] = 1;
        release_cycle[int'(rcv_rel_id)] = cycle;
        if (rcv_rel_tag != rcv_rel_id[0])
          fail($sformatf("tile %0d released with tag %0d", rcv_rel_id, rcv_rel_tag));
        if (rcv_rel_class != ((int'(rcv_rel_id) == dexc_id) ? MLD_VC_DATAEXC : MLD_VC_PASS))
          fail($sformatf("tile %0d released with class %0d", rcv_rel_id, rcv_rel_class));
        if (rcv_rel_class == MLD_VC_DATAEXC) exc_released++;
      end
      retries += rcv_cnt_retry;
      transients += rcv_cnt_transient;
      repairs += rcv_cnt_repair;
      if (rcv_cnt_retry) retry_tags[rcv_cnt_retry_tag]++;
      if (rcv_cnt_retry) last_retry_cycle = cycle;
      if (rcv_cnt_transient) transient_tags[rcv_cnt_transient_tag]++;
      if (rcv_cnt_repair &&
          int'(rcv_cnt_repair_tag) != ((repair_tag_want >= 0) ? repair_tag_want : last_wit_tag))
        repair_tag_bad++;
      if (rcv_job_err_valid) begin
        job_errs++;
        if (rcv_job_err_code != MLD_ERR_POISON || rcv_job_err_addr != err_addr_want ||
            (err_tag_want >= 0 && int'(rcv_job_err_tag) != err_tag_want))
          fail("poison report with the wrong code, address or tag");
      end
    end
  end

  typedef struct {
    string name;
    logic [PCOLS-1:0] preload;
    logic [PCOLS-1:0] perm;
    int trans_id,
        trans_col, unloc_id, unloc_times, mirror_a, mirror_b, lane_bad_id, poison_id, abort_id
    ;
    logic [PCOLS-1:0] exp_fmap;
    int exp_fatal, exp_retries, exp_transients, exp_repairs, exp_colruns;
  } case_t;

  // Settings added for window tiles, witnesses without a result and scrubber errors
  typedef struct {
    bit windows;
    bit dumps;
    int lane_times;
    int noeval_id;
    int dexc_id;
    int scrub_tag;
    int exp_lane;
    int trans2_id;
    int trans2_col;
  } knob_t;

  function automatic knob_t plain();
    knob_t k;
    k.windows = 0;
    k.dumps = 0;
    k.lane_times = 1;
    k.noeval_id = -1;
    k.dexc_id = -1;
    k.scrub_tag = -1;
    k.exp_lane = -1;
    k.trans2_id = -1;
    k.trans2_col = 0;
    return k;
  endfunction

  task automatic run_case(input case_t c, input knob_t k);
    int waited;
    int missing;
    int scrub_sent;
    rst_n = 1'b0;
    runs.delete();
    ends.delete();
    end_due = 0;
    released.delete();
    mirror_bad_tiles.delete();
    perm_faults = c.perm;
    trans_id = c.trans_id;
    trans_col = c.trans_col;
    unloc_id = c.unloc_id;
    unloc_times = c.unloc_times;
    if (c.mirror_a >= 0) mirror_bad_tiles.push_back(c.mirror_a);
    if (c.mirror_b >= 0) mirror_bad_tiles.push_back(c.mirror_b);
    lane_bad_id = c.lane_bad_id;
    lane_times = k.lane_times;
    noeval_id = k.noeval_id;
    trans2_id = k.trans2_id;
    trans2_col = k.trans2_col;
    dexc_id = k.dexc_id;
    windows = k.windows;
    dumps = k.dumps;
    dump_runs = 0;
    retry_tags = '{0, 0};
    reissue_tags = '{0, 0};
    issued_runs.delete();
    transient_tags = '{0, 0};
    repair_tag_bad = 0;
    last_wit_tag = -1;
    repair_tag_want = (c.mirror_b >= 0) ? c.mirror_b % 2 : -1;
    exc_released = 0;
    window_runs = 0;
    scrub_sent = 0;
    err_addr_want = (k.scrub_tag >= 0) ? AW'(16'h5a40) : AW'(16'h1240);
    err_tag_want = (k.scrub_tag >= 0) ? k.scrub_tag : c.poison_id % 2;
    poison_id = c.poison_id;
    abort_id = c.abort_id;
    retries = 0;
    transients = 0;
    repairs = 0;
    job_errs = 0;
    colruns = 0;
    sent = 0;
    ntiles = 0;
    cmd_fmap_we = 1'b0;
    cmd_abort_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    cmd_fmap_we = 1'b1;
    cmd_fmap_wdata = c.preload;
    @(negedge clk);
    cmd_fmap_we = 1'b0;
    ntiles = 12;
    waited = 0;
    doomed.delete();
    while (waited < 4000 && !(sent == ntiles && runs.size() == 0 && ends.size() == 0 &&
                              released.size() + doomed.size() + (c.poison_id >= 0) >= ntiles)) begin
      @(negedge clk);
      waited++;
      if (rcv_fatal && waited > 300) break;

      // Report a scrubber double-bit error for one job while tiles run
      if (k.scrub_tag >= 0 && scrub_sent == 0 && sent > 4) begin
        spm_job_err_valid = 1'b1;
        spm_job_err_tag = k.scrub_tag[0];
        spm_job_err_addr = SPAW'(16'h5a40);
        scrub_sent = 1;
        @(negedge clk);
        spm_job_err_valid = 1'b0;
      end

      // Abort the job of the chosen tile right after it was taken
      if (abort_id >= 0 && sent > abort_id) begin
        for (int id = 0; id < sent; id++)
        if (id % 2 == abort_id % 2 && !released.exists(id) && !(rcv_rel_valid && rcv_rel_id == id))
          doomed[id] = 1;
        cmd_abort_valid = 1'b1;
        cmd_abort_tag = abort_id[0];
        abort_id = -1;
        @(negedge clk);
        cmd_abort_valid = 1'b0;
      end
    end
    repeat (100) @(negedge clk);

    // Compare with the expected outcome
    if (rcv_fatal != c.exp_fatal)
      fail($sformatf("%s: fatal %0d, expected %0d", c.name, rcv_fatal, c.exp_fatal));
    if (rcv_fmap != c.exp_fmap)
      fail($sformatf("%s: fault map %b, expected %b", c.name, rcv_fmap, c.exp_fmap));
    // Tiles in flight behind a located fault add their own plain retries
    if (retries < c.exp_retries || retries > c.exp_retries + 3)
      fail($sformatf(
           "%s: %0d retries, expected %0d to %0d", c.name, retries, c.exp_retries, c.exp_retries + 3
           ));
    if (transients != c.exp_transients)
      fail($sformatf("%s: %0d transients, expected %0d", c.name, transients, c.exp_transients));
    if (repairs != c.exp_repairs)
      fail($sformatf("%s: %0d repairs, expected %0d", c.name, repairs, c.exp_repairs));
    if ((c.exp_colruns == 0) != (colruns == 0) || colruns < c.exp_colruns)
      fail($sformatf(
           "%s: %0d tail runs, expected at least %0d", c.name, colruns, c.exp_colruns));
    if ((c.poison_id >= 0 || k.scrub_tag >= 0) && job_errs != 1)
      fail($sformatf("%s: %0d poison reports", c.name, job_errs));
    if (c.poison_id < 0 && k.scrub_tag < 0 && job_errs != 0)
      fail($sformatf("%s: %0d unexpected job errors", c.name, job_errs));

    // Compare counter tags with the tiles they belong to
    if (!c.exp_fatal && c.abort_id < 0 && retry_tags != reissue_tags)
      fail($sformatf(
           "%s: retries by tag %0d %0d, runs issued again %0d %0d",
           c.name,
           retry_tags[0],
           retry_tags[1],
           reissue_tags[0],
           reissue_tags[1]
           ));
    if (k.trans2_id >= 0 && (transient_tags[0] != (c.trans_id % 2 == 0) + (k.trans2_id % 2 == 0) ||
                             transient_tags[1] != (c.trans_id % 2 == 1) + (k.trans2_id % 2 == 1)))
      fail($sformatf("%s: transients by tag %0d %0d", c.name, transient_tags[0], transient_tags[1]
           ));
    if (c.trans_id >= 0 && k.trans2_id < 0 && transient_tags[c.trans_id%2] != c.exp_transients)
      fail($sformatf(
           "%s: %0d transients on tag %0d", c.name, transient_tags[c.trans_id%2], c.trans_id % 2));
    if (c.unloc_id >= 0 && c.unloc_times == 1 && transient_tags[c.unloc_id%2] != 1)
      fail($sformatf("%s: %0d transients on tag %0d", c.name, transient_tags[c.unloc_id%2],
                     c.unloc_id % 2));
    if (c.lane_bad_id >= 0 && k.lane_times == 1 && transient_tags[c.lane_bad_id%2] != 1)
      fail($sformatf("%s: %0d transients on tag %0d", c.name, transient_tags[c.lane_bad_id%2],
                     c.lane_bad_id % 2));
    if (repair_tag_bad != 0)
      fail($sformatf("%s: %0d repairs with the wrong tag", c.name, repair_tag_bad));
    if (rcv_fatal && rcv_fatal_lane != ((k.exp_lane >= 0) ? 8'(k.exp_lane) : 8'hff))
      fail($sformatf("%s: fatal lane %0d", c.name, rcv_fatal_lane));
    if (k.windows && window_runs == 0) fail($sformatf("%s: no window tile issued", c.name));
    if (k.dumps && dump_runs < 6) fail($sformatf("%s: %0d dumped runs issued", c.name, dump_runs));
    if (!c.exp_fatal && (k.dexc_id >= 0) != (exc_released == 1))
      fail($sformatf("%s: %0d tiles released as data exceptions", c.name, exc_released));
    if (!c.exp_fatal) begin
      missing = 0;
      for (int id = 0; id < ntiles; id++) begin
        automatic int dropped = (id == c.poison_id) || doomed.exists(id);
        if (released.exists(id) && dropped)
          fail($sformatf("%s: tile %0d released after poison or abort", c.name, id));
        if (!released.exists(id) && !dropped) missing++;
      end
      if (missing != 0) fail($sformatf("%s: %0d tiles never released", c.name, missing));
    end else if (released.size() >= ntiles) begin
      fail($sformatf("%s: every tile released despite the fatal error", c.name));
    end
    if (c.abort_id >= 0 && doomed.size() == 0) fail($sformatf("%s: abort caught no tile", c.name));
    $display(
        "[rcv] case %-22s fmap %b fatal %0d retries %0d transients %0d repairs %0d released %0d, %0d errors so far",
        c.name, rcv_fmap, rcv_fatal, retries, transients, repairs, released.size(), errors);
    if (doomed.size() != 0)
      $display("[rcv] case %-22s %0d tiles dropped by the abort", c.name, doomed.size());
  endtask


  // Step through every fault map of up to two columns and a set of three-column maps
  task automatic sweep_maps();
    logic [PCOLS-1:0] masks[$];
    int fatals = 0;
    masks.push_back('0);
    for (int a = 0; a < PCOLS; a++) begin
      masks.push_back(PCOLS'(1) << a);
      for (int b = a + 1; b < PCOLS; b++) begin
        masks.push_back((PCOLS'(1) << a) | (PCOLS'(1) << b));
        if (b + 1 < PCOLS && (PCOLS < 16 || b == a + 1))
          for (int d = b + 1; d < PCOLS; d++)
          masks.push_back((PCOLS'(1) << a) | (PCOLS'(1) << b) | (PCOLS'(1) << d));
      end
    end
    foreach (masks[i]) begin
      automatic int issued_before = check_maps;
      rst_n = 1'b0;
      runs.delete();
      ends.delete();
      end_due = 0;
      released.delete();
      perm_faults = '0;
      ntiles = 0;
      sent = 0;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      cmd_fmap_we = 1'b1;
      cmd_fmap_wdata = masks[i];
      @(negedge clk);
      cmd_fmap_we = 1'b0;
      ntiles = 2;
      repeat (40) @(negedge clk);
      if (count_ones(masks[i]) >= 3) begin
        fatals++;
        if (!rcv_fatal) fail($sformatf("map %b not fatal", masks[i]));
        if (check_maps != issued_before) fail($sformatf("map %b issued a tile", masks[i]));
      end else if (check_maps == issued_before) begin
        fail($sformatf("map %b issued nothing", masks[i]));
      end
    end
    $display("[rcv] swept %0d fault maps, %0d of them fatal, %0d errors so far", masks.size(),
             fatals, errors);
  endtask

  // Directed cases drive the checker, post-processor and counter results cycle by cycle
  int directed_retries[2];
  int directed_transients[2];
  int directed_repairs;
  always @(posedge clk) begin
    if (rst_n && directed) begin
      if (rcv_cnt_retry) directed_retries[rcv_cnt_retry_tag]++;
      if (rcv_cnt_transient) directed_transients[rcv_cnt_transient_tag]++;
      directed_repairs += rcv_cnt_repair;
    end
  end

  // Record every change of the recovery state, and new tiles taken while that is forbidden
  int state_trail[$];
  logic [7:0] state_seen;
  bit no_take;
  always @(negedge clk) begin
    if (!rst_n) begin
      state_seen = 8'd0;
    end else if (directed && rcv_state != state_seen) begin
      state_trail.push_back(int'(rcv_state));
      state_seen = rcv_state;
    end
  end
  always @(posedge clk) begin
    if (rst_n && directed && no_take && cmd_tile_valid && rcv_tile_ready)
      fail($sformatf("new tile %0d taken in recovery state %0d", cmd_tile[MLD_TC_ID_LSB+:16], rcv_state));
  end

  function automatic string trail_text(input int states[$]);
    string text = "";
    foreach (states[i]) text = {text, $sformatf(" %0d", states[i])};
    return text;
  endfunction

  // Compare the state changes of the case so far
  task automatic expect_trail(input string name, input int want[$]);
    if (state_trail != want)
      fail($sformatf("%s: recovery states%s, expected%s", name, trail_text(state_trail), trail_text(want)));
    else $display("[rcv]   recovery states%s", trail_text(state_trail));
  endtask

  task automatic directed_start(input string name);
    $display("[rcv] directed case %s", name);
    directed = 1'b1;
    state_trail.delete();
    no_take = 1'b0;
    rst_n = 1'b0;
    runs.delete();
    ends.delete();
    issue_log.delete();
    released.delete();
    release_cycle.delete();
    directed_retries = '{0, 0};
    directed_transients = '{0, 0};
    directed_repairs = 0;
    repair_tag_bad = 0;
    dumps = 0;
    windows = 0;
    dexc_id = -1;
    repair_tag_want = -1;
    last_wit_tag = -1;
    cmd_tile_valid = 1'b0;
    chk_vrd_valid = 1'b0;
    vpu_tend_valid = 1'b0;
    saf_tcnt_valid = 1'b0;
    feed_poison_valid = 1'b0;
    feed_iss_ready = 1'b1;
    cmd_rel_ready = 1'b1;
    cmd_fmap_we = 1'b0;
    cmd_abort_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // Offer one full-width GEMM tile until it is taken
  task automatic send_tile(input int id);
    bit taken = 1'b0;
    cmd_tile = make_tile(id, id % 2, DCOLS, 32 * (id % 4), MLD_OPK_GEMM);
    cmd_tile_valid = 1'b1;
    for (int n = 0; n < 200 && !taken; n++) begin
      @(posedge clk);
      taken = rcv_tile_ready;
    end
    if (!taken) fail($sformatf("tile %0d not taken", id));
    @(negedge clk);
    cmd_tile_valid = 1'b0;
  endtask

  // Wait for the issue of a tile run and return it
  task automatic find_issue(input int id, input int att, input int limit, output run_t r, output bit seen);
    seen = 1'b0;
    for (int n = 0; n < limit && !seen; n++) begin
      foreach (issue_log[i]) begin
        if (!seen && int'(issue_log[i].tile[MLD_TC_ID_LSB+:16]) == id &&
            int'(issue_log[i].tile[MLD_TC_ATT_LSB+:2]) == att) begin
          r = issue_log[i];
          issue_log.delete(i);
          seen = 1'b1;
        end
      end
      if (!seen) @(negedge clk);
    end
  endtask

  task automatic expect_issue(input string name, input int id, input int att, output run_t r);
    bit seen;
    find_issue(id, att, 200, r, seen);
    if (!seen) fail($sformatf("%s: tile %0d never issued with ATT %0d", name, id, att));
    else $display("[rcv]   tile %0d issued with ATT %0d on slot %0d at cycle %0d", id, att, r.slot, cycle);
  endtask

  // Set one result for the coming clock edge, send_results sends them
  task automatic put_verdict(input int slot, input logic [MLD_VC_W-1:0] cls, input logic [PCOLS-1:0] rfail,
                           input logic [PCOLS-1:0] ofail, input logic [PCOLS-1:0] oeval);
    chk_vrd_valid = 1'b1;
    chk_vrd_slot = slot[1:0];
    chk_vrd_class = cls;
    chk_vrd_role_fail = rfail;
    chk_vrd_obs_fail = ofail;
    chk_vrd_obs_eval = oeval;
  endtask

  task automatic put_tile_end(input int slot, input logic ok, input logic [MLD_TC_W-1:0] tile);
    vpu_tend_valid = 1'b1;
    vpu_tend_slot = slot[1:0];
    vpu_tend_lane_ok = ok;
    vpu_tend_lane = ok ? 8'h00 : 8'h03;
    vpu_tend_dexc = 1'b0;
    vpu_tend_wcount = 16'(writes_of(tile));
    vpu_tend_wacc = 1'b1;
    vpu_tend_poison = 1'b0;
  endtask

  task automatic put_count(input int slot, input logic ok);
    saf_tcnt_valid = 1'b1;
    saf_tcnt_slot = slot[1:0];
    saf_tcnt_ok = ok;
  endtask

  task automatic send_results(input int n = 1);
    @(negedge clk);
    chk_vrd_valid = 1'b0;
    vpu_tend_valid = 1'b0;
    saf_tcnt_valid = 1'b0;
    if (n > 1) repeat (n - 1) @(negedge clk);
  endtask

  // Pass a run with a clean tile end and count
  task automatic pass_run(input run_t r);
    put_verdict(r.slot, MLD_VC_PASS, '0, '0, '0);
    send_results();
    put_tile_end(r.slot, 1'b1, r.tile);
    put_count(r.slot, 1'b1);
    send_results();
  endtask

  // Give a witness run its verdict, the failing witnesses are committed
  task automatic end_witness(input run_t r, input logic [PCOLS-1:0] wit_fail);
    logic [PCOLS-1:0] wit = '0;
    for (int p = 0; p < PCOLS; p++) wit[p] = (r.role[p*MLD_ROLE_W+:MLD_ROLE_W] == MLD_ROLE_WIT);
    put_verdict(r.slot, MLD_VC_PASS, '0, wit_fail & wit, wit);
    send_results();
    put_tile_end(r.slot, 1'b1, r.tile);
    put_count(r.slot, 1'b1);
    send_results();
  endtask

  task automatic wait_release(input string name, input int id);
    for (int n = 0; n < 100 && !released.exists(id); n++) @(negedge clk);
    if (!released.exists(id)) fail($sformatf("%s: tile %0d never released", name, id));
  endtask

  function automatic logic role_on(input run_t r, input int p);
    automatic logic [2:0] ro = r.role[p*MLD_ROLE_W+:MLD_ROLE_W];
    return ro == MLD_ROLE_DATA || ro == MLD_ROLE_CSUM || ro == MLD_ROLE_MAG;
  endfunction

  task automatic directed_finish(input string name, input logic [PCOLS-1:0] exp_fmap, input int exp_retries[2],
                          input int exp_transients[2], input int exp_repairs);
    send_results(20);
    if (rcv_fatal) fail($sformatf("%s: fatal", name));
    if (rcv_fmap != exp_fmap) fail($sformatf("%s: fault map %b, expected %b", name, rcv_fmap, exp_fmap));
    if (directed_retries != exp_retries)
      fail($sformatf("%s: retries by tag %0d %0d, expected %0d %0d", name, directed_retries[0], directed_retries[1],
                     exp_retries[0], exp_retries[1]));
    if (directed_transients != exp_transients)
      fail($sformatf("%s: transients by tag %0d %0d, expected %0d %0d", name, directed_transients[0],
                     directed_transients[1], exp_transients[0], exp_transients[1]));
    if (directed_repairs != exp_repairs) fail($sformatf("%s: %0d repairs, expected %0d", name, directed_repairs, exp_repairs));
    if (repair_tag_bad != 0) fail($sformatf("%s: %0d repairs with the wrong tag", name, repair_tag_bad));
    if (issue_log.size() != 0) fail($sformatf("%s: %0d unexpected runs issued", name, issue_log.size()));
    foreach (released[id]) if (id > 2) fail($sformatf("%s: unknown tile %0d released", name, id));
    $display("[rcv] directed case %s: fmap %b retries %0d %0d transients %0d %0d repairs %0d, %0d errors so far",
             name, rcv_fmap, directed_retries[0], directed_retries[1], directed_transients[0], directed_transients[1], directed_repairs, errors);
    directed = 1'b0;
  endtask

  // A later tile's passing run and a failing run on one of its columns are decided in one cycle
  task automatic case_same_cycle();
    string name = "pass beside a new diagnosis";
    logic [PCOLS-1:0] col2 = PCOLS'(1) << 2;
    run_t a, b, d, w, again;
    directed_start(name);
    send_tile(0);
    expect_issue(name, 0, 0, a);
    send_tile(1);
    expect_issue(name, 1, 0, b);
    pass_run(a);
    wait_release(name, 0);
    send_tile(2);
    expect_issue(name, 2, 0, d);
    if (d.slot > b.slot) fail($sformatf("%s: tile 2 on slot %0d above slot %0d", name, d.slot, b.slot));

    // Send the last result of tile 2 with the located verdict of tile 1
    put_verdict(d.slot, MLD_VC_PASS, '0, '0, '0);
    send_results();
    put_tile_end(d.slot, 1'b1, d.tile);
    send_results();
    put_count(d.slot, 1'b1);
    put_verdict(b.slot, MLD_VC_LOCATED, col2, '0, '0);
    send_results();
    expect_issue(name, 1, 1, w);
    if (w.role[2*MLD_ROLE_W+:MLD_ROLE_W] != MLD_ROLE_WIT) fail($sformatf("%s: column 2 is no witness", name));
    put_tile_end(b.slot, 1'b1, b.tile);
    put_count(b.slot, 1'b1);
    send_results(30);
    if (released.exists(2)) fail($sformatf("%s: tile 2 released while column 2 was under diagnosis", name));

    // Commit column 2, tile 2 must run again without it
    end_witness(w, col2);
    expect_issue(name, 2, 0, again);
    if (role_on(again, 2)) fail($sformatf("%s: tile 2 ran again on column 2", name));
    if (released.exists(2) && release_cycle[2] < cycle - 1)
      fail($sformatf("%s: tile 2 released before its second run", name));
    pass_run(again);
    wait_release(name, 1);
    wait_release(name, 2);
    directed_finish(name, col2, '{1, 1}, '{0, 0}, 1);
  endtask

  // A passing run uses the column of a located failure that waits for another diagnosis
  task automatic case_behind_waiting();
    string name = "pass behind a waiting diagnosis";
    logic [PCOLS-1:0] col2 = PCOLS'(1) << 2;
    logic [PCOLS-1:0] col5 = PCOLS'(1) << 5;
    run_t a, b, d, w0, w1, again;
    directed_start(name);
    send_tile(0);
    expect_issue(name, 0, 0, a);
    send_tile(1);
    expect_issue(name, 1, 0, b);
    put_verdict(a.slot, MLD_VC_LOCATED, col2, '0, '0);
    send_results();
    expect_issue(name, 0, 1, w0);
    put_tile_end(a.slot, 1'b1, a.tile);
    put_count(a.slot, 1'b1);
    send_results();

    // Tile 2 runs without column 2 while tile 1 waits to diagnose column 5
    send_tile(2);
    expect_issue(name, 2, 0, d);
    if (!role_on(d, 5) || role_on(d, 2)) fail($sformatf("%s: tile 2 map", name));
    put_verdict(b.slot, MLD_VC_LOCATED, col5, '0, '0);
    send_results();
    put_tile_end(b.slot, 1'b1, b.tile);
    put_count(b.slot, 1'b1);
    send_results();
    pass_run(d);
    send_results(30);
    if (released.exists(2)) fail($sformatf("%s: tile 2 released before column 5 was diagnosed", name));

    // Clear column 2 as transient, tile 0 used column 5 as well
    end_witness(w0, '0);
    expect_issue(name, 1, 1, w1);
    if (w1.role[5*MLD_ROLE_W+:MLD_ROLE_W] != MLD_ROLE_WIT) fail($sformatf("%s: column 5 is no witness", name));
    send_results(20);
    if (released.exists(2)) fail($sformatf("%s: tile 2 released while column 5 was under diagnosis", name));
    if (released.exists(0)) fail($sformatf("%s: tile 0 released while column 5 was under diagnosis", name));

    // Commit column 5, the witness run of tile 0 and tile 2 run again without it
    end_witness(w1, col5);
    expect_issue(name, 2, 0, again);
    if (role_on(again, 5)) fail($sformatf("%s: tile 2 ran again on column 5", name));
    pass_run(again);
    expect_issue(name, 0, 1, again);
    if (role_on(again, 5)) fail($sformatf("%s: tile 0 ran again on column 5", name));
    pass_run(again);
    wait_release(name, 0);
    wait_release(name, 1);
    wait_release(name, 2);
    directed_finish(name, col5, '{3, 1}, '{1, 0}, 1);
  endtask

  // A second run fails on the column that another tile's diagnosis holds
  task automatic case_second_on_diag(input bit commit);
    string name = commit ? "second run on a committed diagnosis" : "second run on a transient diagnosis";
    logic [PCOLS-1:0] col2 = PCOLS'(1) << 2;
    run_t a, e, b, w, w2, again;
    directed_start(name);
    send_tile(0);
    expect_issue(name, 0, 0, a);
    put_verdict(a.slot, MLD_VC_UNLOC, '0, '0, '0);
    send_results();
    expect_issue(name, 0, 1, e);
    put_tile_end(a.slot, 1'b1, a.tile);
    put_count(a.slot, 1'b1);
    send_results();
    send_tile(1);
    expect_issue(name, 1, 0, b);
    put_verdict(b.slot, MLD_VC_LOCATED, col2, '0, '0);
    send_results();
    expect_issue(name, 1, 1, w);
    put_tile_end(b.slot, 1'b1, b.tile);
    put_count(b.slot, 1'b1);
    send_results();

    // The second run of tile 0 computed on column 2 before the diagnosis began
    if (!role_on(e, 2)) fail($sformatf("%s: second run of tile 0 without column 2", name));
    put_verdict(e.slot, MLD_VC_LOCATED, col2, '0, '0);
    send_results();
    put_tile_end(e.slot, 1'b1, e.tile);
    put_count(e.slot, 1'b1);
    send_results(30);
    if (rcv_fatal) fail($sformatf("%s: fatal while column 2 was under diagnosis", name));
    if (issue_log.size() != 0) fail($sformatf("%s: run issued before the diagnosis ended", name));
    end_witness(w, commit ? col2 : '0);
    if (commit) begin
      // Run tile 0 again on the new map, its attempt count unchanged
      expect_issue(name, 0, 1, again);
      if (role_on(again, 2)) fail($sformatf("%s: tile 0 ran again on column 2", name));
      pass_run(again);
    end else begin
      // Diagnose column 2 again with the failure of tile 0
      expect_issue(name, 0, 2, w2);
      if (w2.role[2*MLD_ROLE_W+:MLD_ROLE_W] != MLD_ROLE_WIT) fail($sformatf("%s: column 2 is no witness", name));
      end_witness(w2, '0);
    end
    wait_release(name, 0);
    wait_release(name, 1);
    if (commit) directed_finish(name, col2, '{2, 1}, '{0, 0}, 1);
    else directed_finish(name, '0, '{2, 1}, '{1, 1}, 0);
  endtask

  // A run that passed its check but failed its tile end or count is retried at once during a diagnosis
  task automatic case_bad_end_during_diag();
    string name = "bad tile end during a diagnosis";
    logic [PCOLS-1:0] col2 = PCOLS'(1) << 2;
    run_t a, b, c, w, b1, c1;
    bit b1_seen, c1_seen;
    int at;
    directed_start(name);
    send_tile(0);
    expect_issue(name, 0, 0, a);
    send_tile(1);
    expect_issue(name, 1, 0, b);
    send_tile(2);
    expect_issue(name, 2, 0, c);
    put_verdict(a.slot, MLD_VC_LOCATED, col2, '0, '0);
    send_results();
    expect_issue(name, 0, 1, w);
    put_tile_end(a.slot, 1'b1, a.tile);
    put_count(a.slot, 1'b1);
    send_results();
    if (!role_on(b, 2) || !role_on(c, 2)) fail($sformatf("%s: tiles 1 and 2 without column 2", name));

    // Fail the count of tile 1, its retry must not wait for the witness verdict
    put_verdict(b.slot, MLD_VC_PASS, '0, '0, '0);
    send_results();
    put_tile_end(b.slot, 1'b1, b.tile);
    put_count(b.slot, 1'b0);
    at = cycle;
    send_results();
    find_issue(1, 1, 12, b1, b1_seen);
    if (!b1_seen || rcv_state == 0)
      fail($sformatf("%s: tile 1 with a failed count not retried during the diagnosis", name));
    else if (last_retry_cycle > at + 3)
      fail($sformatf("%s: retry of tile 1 counted %0d cycles after its count", name, last_retry_cycle - at));
    else $display("[rcv]   tile 1 retried %0d cycles after its count, diagnosis state %0d", last_retry_cycle - at, rcv_state);

    // Fail the tile end of tile 2 in the same way
    put_verdict(c.slot, MLD_VC_PASS, '0, '0, '0);
    send_results();
    put_tile_end(c.slot, 1'b0, c.tile);
    put_count(c.slot, 1'b1);
    at = cycle;
    send_results();
    find_issue(2, 1, 12, c1, c1_seen);
    if (!c1_seen || rcv_state == 0)
      fail($sformatf("%s: tile 2 with a failed tile end not retried during the diagnosis", name));
    else if (last_retry_cycle > at + 3)
      fail($sformatf("%s: retry of tile 2 counted %0d cycles after its tile end", name, last_retry_cycle - at));
    else $display("[rcv]   tile 2 retried %0d cycles after its tile end, diagnosis state %0d", last_retry_cycle - at, rcv_state);
    if (released.exists(1) || released.exists(2)) fail($sformatf("%s: failed run released", name));

    // End the diagnosis as transient and pass the retries
    end_witness(w, '0);
    if (!b1_seen) expect_issue(name, 1, 1, b1);
    if (!c1_seen) expect_issue(name, 2, 1, c1);
    pass_run(b1);
    pass_run(c1);
    wait_release(name, 0);
    wait_release(name, 1);
    wait_release(name, 2);
    directed_finish(name, '0, '{2, 1}, '{2, 1}, 0);
  endtask

  // Load a fault map in a directed case and let the map settle
  task automatic directed_preload(input logic [PCOLS-1:0] fmap);
    cmd_fmap_we = 1'b1;
    cmd_fmap_wdata = fmap;
    @(negedge clk);
    cmd_fmap_we = 1'b0;
    repeat (5) @(negedge clk);
  endtask

  // Offer a new tile for some cycles and check that it is not taken
  task automatic expect_no_take(input string name, input int id, input int cycles);
    cmd_tile = make_tile(id, id % 2, DCOLS, 32 * (id % 4), MLD_OPK_GEMM);
    cmd_tile_valid = 1'b1;
    for (int n = 0; n < cycles; n++) begin
      @(posedge clk);
      if (rcv_tile_ready) fail($sformatf("%s: tile %0d taken while the diagnosis runs", name, id));
    end
    @(negedge clk);
    cmd_tile_valid = 1'b0;
  endtask

  // A diagnosis that would narrow the map repeats the failed run on its own map
  task automatic case_own_map(input bit again);
    string name = again ? "own-map witness fails again" : "own-map witness passes";
    logic [PCOLS-1:0] col2 = PCOLS'(1) << 2;
    logic [PCOLS-1:0] col8 = PCOLS'(1) << 8;
    run_t a, w, g, tl, d;
    directed_start(name);
    directed_preload(col2);
    send_tile(0);
    expect_issue(name, 0, 0, a);
    if (a.role[8*MLD_ROLE_W+:MLD_ROLE_W] != MLD_ROLE_DATA || a.sel[8*MLD_SEL_W+:MLD_SEL_W] != 2'd1)
      fail($sformatf("%s: column 8 does not compute logical column 7", name));
    put_verdict(a.slot, MLD_VC_LOCATED, col8, '0, '0);
    send_results();
    expect_issue(name, 0, 1, w);
    expect_trail(name, '{2, 4});

    // Check that the witness run repeats the failed computation
    if (w.role != a.role || w.sel != a.sel)
      fail($sformatf("%s: witness run map differs from the failed run (column 8 role %0d sel %0d)", name,
                     w.role[8*MLD_ROLE_W+:MLD_ROLE_W], w.sel[8*MLD_SEL_W+:MLD_SEL_W]));
    if (int'(w.tile[MLD_TC_NCOLS_LSB+:6]) != DCOLS)
      fail($sformatf("%s: witness run with %0d columns", name, w.tile[MLD_TC_NCOLS_LSB+:6]));
    put_tile_end(a.slot, 1'b1, a.tile);
    put_count(a.slot, 1'b1);
    send_results();
    expect_no_take(name, 1, 20);

    if (again) begin
      // Fail column 8 again, the run is not released and the tile runs on the narrowed map
      put_verdict(w.slot, MLD_VC_LOCATED, col8, '0, '0);
      send_results();
      put_tile_end(w.slot, 1'b1, w.tile);
      put_count(w.slot, 1'b1);
      send_results();
      expect_issue(name, 0, 2, g);
      if (int'(g.tile[MLD_TC_NCOLS_LSB+:6]) != DCOLS - 1 || role_on(g, 8) || role_on(g, 2))
        fail($sformatf("%s: third run with %0d columns on the old map", name, g.tile[MLD_TC_NCOLS_LSB+:6]));
      if (released.exists(0)) fail($sformatf("%s: failed witness run released", name));
      pass_run(g);
      if (released.exists(0)) fail($sformatf("%s: tile 0 released before its tail run", name));
      expect_issue(name, 0, 2, tl);
      if (int'(tl.tile[MLD_TC_N0_LSB+:16]) != DCOLS - 4) fail($sformatf("%s: no tail run after the third run", name));
      pass_run(tl);
      wait_release(name, 0);
      send_tile(1);
      expect_issue(name, 1, 0, d);
      if (role_on(d, 8)) fail($sformatf("%s: tile 1 on column 8", name));
      pass_run(d);
      expect_issue(name, 1, 0, tl);
      pass_run(tl);
      wait_release(name, 1);
      directed_finish(name, col2 | col8, '{2, 0}, '{0, 0}, 1);
    end else begin
      // Pass the witness run, it is released and the map is unchanged
      pass_run(w);
      wait_release(name, 0);
      send_tile(1);
      expect_issue(name, 1, 0, d);
      if (!role_on(d, 8)) fail($sformatf("%s: tile 1 without column 8", name));
      pass_run(d);
      wait_release(name, 1);
      directed_finish(name, col2, '{1, 0}, '{1, 0}, 0);
    end
  endtask

  // Keep the own-map witness run waiting for issue behind a tile in the issue register
  task automatic case_own_map_wait();
    string name = "own-map witness waits for issue";
    logic [PCOLS-1:0] col2 = PCOLS'(1) << 2;
    logic [PCOLS-1:0] col8 = PCOLS'(1) << 8;
    run_t a, b, w, d;
    bit taken = 1'b0;
    directed_start(name);
    directed_preload(col2);
    send_tile(0);
    expect_issue(name, 0, 0, a);

    // Park tile 1 in the issue register and offer tile 2 from here on
    feed_iss_ready = 1'b0;
    send_tile(1);
    cmd_tile = make_tile(2, 0, DCOLS, 64, MLD_OPK_GEMM);
    cmd_tile_valid = 1'b1;
    no_take = 1'b1;

    // Locate column 8, the witness run waits in state 2 from the cycle after the decision
    put_verdict(a.slot, MLD_VC_LOCATED, col8, '0, '0);
    send_results();
    for (int n = 1; n <= 12; n++) begin
      @(negedge clk);
      if (rcv_state != 8'd2)
        fail($sformatf("%s: recovery state %0d in cycle %0d after the decision", name, rcv_state, n));
    end
    expect_trail(name, '{2});
    if (issue_log.size() != 0) fail($sformatf("%s: run issued while the issue register was held", name));

    // Let tile 1 go, the witness run follows it
    feed_iss_ready = 1'b1;
    expect_issue(name, 1, 0, b);
    expect_issue(name, 0, 1, w);
    if (w.role != a.role || w.sel != a.sel || int'(w.tile[MLD_TC_NCOLS_LSB+:6]) != DCOLS)
      fail($sformatf("%s: witness run is not the failed run on its own map", name));
    put_tile_end(a.slot, 1'b1, a.tile);
    put_count(a.slot, 1'b1);
    send_results();

    // Pass tile 1, it is held until the witness verdict because it computed on column 8
    pass_run(b);
    send_results(10);
    if (released.exists(1)) fail($sformatf("%s: tile 1 released during the diagnosis of column 8", name));
    expect_trail(name, '{2, 4});

    // Pass the witness run, the diagnosis ends and tile 2 may enter
    pass_run(w);
    no_take = 1'b0;
    for (int n = 0; n < 50 && !taken; n++) begin
      @(posedge clk);
      taken = rcv_tile_ready;
    end
    @(negedge clk);
    cmd_tile_valid = 1'b0;
    if (!taken) fail($sformatf("%s: tile 2 not taken after the diagnosis", name));
    expect_trail(name, '{2, 4, 0});
    expect_issue(name, 2, 0, d);
    if (!role_on(d, 8)) fail($sformatf("%s: tile 2 without column 8", name));
    pass_run(d);
    wait_release(name, 0);
    wait_release(name, 1);
    wait_release(name, 2);
    directed_finish(name, col2, '{1, 0}, '{1, 0}, 0);
  endtask

  // Take a new tile in the decision cycle of a narrowing diagnosis
  task automatic case_own_map_decision_take();
    string name = "tile taken in the own-map decision cycle";
    logic [PCOLS-1:0] col2 = PCOLS'(1) << 2;
    logic [PCOLS-1:0] col8 = PCOLS'(1) << 8;
    run_t a, b, w, g, b2, tl0, tl1;
    bit taken;
    bit deciding;
    directed_start(name);
    directed_preload(col2);
    send_tile(0);
    expect_issue(name, 0, 0, a);

    // Send the tile end and count first, so the failure is decided in its own slot
    put_tile_end(a.slot, 1'b1, a.tile);
    put_count(a.slot, 1'b1);
    send_results();
    put_verdict(a.slot, MLD_VC_LOCATED, col8, '0, '0);
    send_results();

    // Offer tile 1 in exactly the decision cycle
    cmd_tile = make_tile(1, 1, DCOLS, 32, MLD_OPK_GEMM);
    cmd_tile_valid = 1'b1;
    @(posedge clk);
    taken = rcv_tile_ready;
    deciding = dut.do_diag && dut.diag_narrow;
    @(negedge clk);
    cmd_tile_valid = 1'b0;
    if (!deciding) fail($sformatf("%s: the narrowing diagnosis was not decided with the offer", name));
    if (!taken) fail($sformatf("%s: tile 1 not taken in the decision cycle", name));
    expect_issue(name, 1, 0, b);
    expect_issue(name, 0, 1, w);
    expect_trail(name, '{2, 4});
    if (!role_on(b, 8)) fail($sformatf("%s: tile 1 without column 8", name));

    // Pass tile 1, it waits for the witness verdict
    pass_run(b);
    send_results(10);
    if (released.exists(1)) fail($sformatf("%s: tile 1 released during the diagnosis of column 8", name));

    // Fail column 8 again, both tiles run on the narrowed map with their tail runs
    put_verdict(w.slot, MLD_VC_LOCATED, col8, '0, '0);
    send_results();
    put_tile_end(w.slot, 1'b1, w.tile);
    put_count(w.slot, 1'b1);
    send_results();
    expect_issue(name, 0, 2, g);
    expect_issue(name, 1, 0, b2);
    if (role_on(g, 8) || role_on(b2, 8)) fail($sformatf("%s: run again on column 8", name));
    if (released.exists(1)) fail($sformatf("%s: tile 1 released from its run on column 8", name));
    pass_run(g);
    pass_run(b2);
    expect_issue(name, 0, 2, tl0);
    expect_issue(name, 1, 0, tl1);
    pass_run(tl0);
    pass_run(tl1);
    wait_release(name, 0);
    wait_release(name, 1);
    expect_trail(name, '{2, 4, 0});
    directed_finish(name, col2 | col8, '{2, 1}, '{0, 0}, 1);
  endtask

  // End an own-map witness run with a failure that starts a plain witness retry
  task automatic case_own_map_to_witness();
    string name = "own-map witness run starts a witness retry";
    logic [PCOLS-1:0] col3 = PCOLS'(1) << 3;
    logic [PCOLS-1:0] col5 = PCOLS'(1) << 5;
    logic [PCOLS-1:0] col6 = PCOLS'(1) << 6;
    run_t a, w, w2;
    directed_start(name);
    send_tile(0);
    expect_issue(name, 0, 0, a);
    put_tile_end(a.slot, 1'b1, a.tile);
    put_count(a.slot, 1'b1);
    send_results();
    put_verdict(a.slot, MLD_VC_LOCATED, col3 | col5, '0, '0);
    send_results();
    expect_issue(name, 0, 1, w);
    if (w.role != a.role) fail($sformatf("%s: witness run map differs from the failed run", name));

    // Columns 3 and 5 pass, column 6 fails, which leaves one excluded column
    put_tile_end(w.slot, 1'b1, w.tile);
    put_count(w.slot, 1'b1);
    send_results();
    put_verdict(w.slot, MLD_VC_LOCATED, col6, '0, '0);
    send_results();
    expect_issue(name, 0, 2, w2);
    if (w2.role[6*MLD_ROLE_W+:MLD_ROLE_W] != MLD_ROLE_WIT) fail($sformatf("%s: column 6 is no witness", name));
    if (!role_on(w2, 3) || !role_on(w2, 5)) fail($sformatf("%s: cleared columns left off the map", name));
    end_witness(w2, '0);
    wait_release(name, 0);
    expect_trail(name, '{2, 4, 1, 3, 0});
    directed_finish(name, '0, '{2, 0}, '{2, 0}, 0);
  endtask

  // Check whether a stuck bit in a column shows, only non-zero weights expose it
  function automatic logic stuck_shows(input run_t r, input int p);
    automatic logic [2:0] ro = r.role[p*MLD_ROLE_W+:MLD_ROLE_W];
    automatic logic [1:0] code = r.sel[p*MLD_SEL_W+:MLD_SEL_W];
    automatic int logical = (code == 2'd3) ? p + 1 : p - int'(code);
    automatic int ncols = r.tile[MLD_TC_NCOLS_LSB+:6];
    if (ro == MLD_ROLE_OFF || ro == MLD_ROLE_MIR) return 1'b0;
    return logical >= DCOLS || logical < ncols;
  endfunction

  // Play the checker for every issued run with one stuck column until a tile is released
  int played_fails;
  task automatic play_stuck(input string name, input int id, input int p, input int limit);
    for (int n = 0; n < limit && !released.exists(id) && !rcv_fatal; n++) begin
      if (issue_log.size() > 0) begin
        automatic run_t r = issue_log.pop_front();
        automatic logic [PCOLS-1:0] rfail = '0;
        automatic logic [PCOLS-1:0] ofail = '0;
        automatic logic [PCOLS-1:0] oeval = '0;
        automatic logic shows = stuck_shows(r, p);
        automatic string outcome = shows ? "fails" : "passes";
        for (int q = 0; q < PCOLS; q++)
        if (r.role[q*MLD_ROLE_W+:MLD_ROLE_W] == MLD_ROLE_WIT) oeval[q] = 1'b1;
        if (shows && r.role[p*MLD_ROLE_W+:MLD_ROLE_W] == MLD_ROLE_WIT) ofail[p] = 1'b1;
        else if (shows) rfail[p] = 1'b1;
        played_fails += (rfail != 0);
        $display("[rcv]   tile %0d ATT %0d N0 %0d NCOLS %0d, column %0d role %0d %s", r.tile[MLD_TC_ID_LSB+:16],
                 r.tile[MLD_TC_ATT_LSB+:2], r.tile[MLD_TC_N0_LSB+:16], r.tile[MLD_TC_NCOLS_LSB+:6], p,
                 r.role[p*MLD_ROLE_W+:MLD_ROLE_W], outcome);
        put_verdict(r.slot, (rfail != 0) ? MLD_VC_LOCATED : MLD_VC_PASS, rfail, ofail, oeval);
        send_results();
        put_tile_end(r.slot, 1'b1, r.tile);
        put_count(r.slot, 1'b1);
        send_results();
      end else begin
        @(negedge clk);
      end
    end
    if (!released.exists(id)) fail($sformatf("%s: tile %0d never released", name, id));
  endtask

  // Column 2 committed, a bit of column 8 stuck at 0 shows only where the weights are not zero
  task automatic case_seed_shape();
    string name = "stuck bit beside a committed column";
    logic [PCOLS-1:0] col2 = PCOLS'(1) << 2;
    logic [PCOLS-1:0] col8 = PCOLS'(1) << 8;
    directed_start(name);
    directed_preload(col2);
    played_fails = 0;
    for (int id = 0; id < 3; id++) begin
      send_tile(id);
      play_stuck(name, id, 8, 600);
    end
    if (played_fails != 2)
      fail($sformatf("%s: %0d failing runs, expected the first run and its witness run", name, played_fails));
    directed_finish(name, col2 | col8, '{2, 0}, '{0, 0}, 1);
  endtask

  initial begin
    case_t cases[$];
    case_t c;
    knob_t k;
    logic [PCOLS-1:0] none = '0;
    logic [PCOLS-1:0] col2 = PCOLS'(1) << 2;
    logic [PCOLS-1:0] col5 = PCOLS'(1) << 5;
    logic [PCOLS-1:0] csum = PCOLS'(1) << DCOLS;
    logic [PCOLS-1:0] spare = PCOLS'(1) << (PCOLS - 1);
    logic [PCOLS-1:0] wide2 = (PCOLS'(1) << DCOLS) | (PCOLS'(1) << (DCOLS + 2));
    cmd_tile_valid = 1'b0;
    chk_vrd_valid = 1'b0;
    vpu_tend_valid = 1'b0;
    saf_tcnt_valid = 1'b0;
    feed_poison_valid = 1'b0;
    vpu_tend_lane = 8'd0;
    vpu_tend_dexc = 1'b0;
    spm_job_err_valid = 1'b0;
    spm_job_err_tag = 1'b0;
    spm_job_err_addr = '0;
    cmd_fmap_we = 1'b0;
    cmd_abort_valid = 1'b0;
    cmd_abort_tag = 1'b0;
    cmd_vcfg = '0;
    // Give tag 1 BF16 output, so its tail runs are two columns wide
    cmd_vcfg[MLD_VCFG_W+MLD_VC_OFMT_LSB+:MLD_VC_OFMT_W] = MLD_OFMT_BF16;
    windows = 0;
    dumps = 0;
    noeval_id = -1;
    trans2_id = -1;
    dexc_id = -1;
    lane_times = 1;
    err_addr_want = AW'(16'h1240);
    err_tag_want = -1;
    check_maps = 0;
    iss_count = 0;

    sweep_maps();

    // name, preload, permanent faults, transient (tile, column), unlocated (tile, times),
    // mirror failures (two tiles), lane failure, poison, abort, expected fmap, fatal, retries,
    // transients, repairs, tail runs
    cases.push_back('{"clean", none, none, -1, 0, -1, 0, -1, -1, -1, -1, -1, none, 0, 0, 0, 0, 0});
    cases.push_back('{"transient", none, none, 3, 2, -1, 0, -1, -1, -1, -1, -1, none, 0, 1, 1, 0, 0
                    });
    cases.push_back('{"permanent data", none, col5, -1, 0, -1, 0, -1, -1, -1, -1, -1, col5, 0, 1, 0,
                    1, 0});
    cases.push_back('{"permanent checksum", none, csum, -1, 0, -1, 0, -1, -1, -1, -1, -1, csum, 0,
                    1, 0, 1, 0});
    cases.push_back('{"second permanent", col2, col5 | col2, -1, 0, -1, 0, -1, -1, -1, -1, -1,
                    col5 | col2, 0, 2, 0, 1, 1});
    cases.push_back('{"third permanent", wide2, wide2 | col2, -1, 0, -1, 0, -1, -1, -1, -1, -1,
                    wide2, 1, 1, 0, 0, 0});
    cases.push_back('{"unlocated once", none, none, -1, 0, 4, 1, -1, -1, -1, -1, -1, none, 0, 1, 1,
                    0, 0});
    cases.push_back('{"unlocated twice", none, none, -1, 0, 4, 2, -1, -1, -1, -1, -1, none, 1, 1, 0,
                    0, 0});
    cases.push_back('{"lane mismatch", none, none, -1, 0, -1, 0, -1, -1, 6, -1, -1, none, 0, 1, 1,
                    0, 0});
    cases.push_back('{"mirror twice", none, none, -1, 0, -1, 0, 3, 4, -1, -1, -1, spare, 0, 0, 0, 1,
                    0});
    cases.push_back('{"mirror apart", none, none, -1, 0, -1, 0, 3, 6, -1, -1, -1, none, 0, 0, 0, 0,
                    0});
    cases.push_back('{"poison", none, none, -1, 0, -1, 0, -1, -1, -1, 5, -1, none, 0, 0, 0, 0, 0});
    cases.push_back('{"abort", none, none, -1, 0, -1, 0, -1, -1, -1, -1, 5, none, 0, 0, 0, 0, 0});
    cases.push_back('{"wide pair", wide2, wide2, -1, 0, -1, 0, -1, -1, -1, -1, -1, wide2, 0, 0, 0,
                    0, 4});
    foreach (cases[i]) run_case(cases[i], plain());

    // Witness without a result, third column, window tiles and scrubber errors
    // A second fault located while the first diagnosis runs waits for its own
    k = plain();
    k.trans2_id = 4;
    k.trans2_col = 5;
    run_case('{"two transients", none, none, 3, 2, -1, 0, -1, -1, -1, -1, -1, none, 0, 2, 2, 0, 0},
             k);
    k = plain();
    k.noeval_id = 3;
    run_case(
        '{"unevaluable witness", none, none, 3, 2, -1, 0, -1, -1, -1, -1, -1, col2, 0, 1, 0, 1, 0},
        k);
    run_case(
        '{
            "third column transient",
            wide2,
            none,
            3,
            2,
            -1,
            0,
            -1,
            -1,
            -1,
            -1,
            -1,
            wide2,
            0,
            1,
            1,
            0,
            4
        },
        plain());
    k = plain();
    k.windows = 1;
    run_case('{"window clean", none, none, -1, 0, -1, 0, -1, -1, -1, -1, -1, none, 0, 0, 0, 0, 0},
             k);
    run_case(
        '{
            "window narrowed",
            col2 | col5,
            none,
            -1,
            0,
            -1,
            0,
            -1,
            -1,
            -1,
            -1,
            -1,
            col2 | col5,
            0,
            0,
            0,
            0,
            2
        },
        k);
    run_case(
        '{"window lane once", none, none, -1, 0, -1, 0, -1, -1, 5, -1, -1, none, 0, 1, 1, 0, 0}, k);
    k.lane_times = 2;
    k.exp_lane   = 3 + 5 % 4;
    run_case(
        '{"window lane twice", none, none, -1, 0, -1, 0, -1, -1, 5, -1, -1, none, 1, 1, 0, 0, 0},
        k);
    k = plain();
    k.windows = 1;
    k.dexc_id = 7;
    run_case(
        '{"window exception", none, none, -1, 0, -1, 0, -1, -1, -1, -1, -1, none, 0, 0, 0, 0, 0},
        k);
    k = plain();
    k.scrub_tag = 1;
    run_case('{"scrub error", none, none, -1, 0, -1, 0, -1, -1, -1, -1, -1, none, 0, 0, 0, 0, 0},
             k);

    // Dumped tiles wait for the checker's dump flag, also on retries and tail runs
    k = plain();
    k.dumps = 1;
    run_case('{"dump clean", none, none, -1, 0, -1, 0, -1, -1, -1, -1, -1, none, 0, 0, 0, 0, 0}, k);
    run_case('{"dump transient", none, none, 3, 2, -1, 0, -1, -1, -1, -1, -1, none, 0, 1, 1, 0, 0},
             k);
    run_case('{"dump second permanent", col2, col5 | col2, -1, 0, -1, 0, -1, -1, -1, -1, -1,
               col5 | col2, 0, 2, 0, 1, 1}, k);

    // Decisions in one cycle and results held back during a diagnosis
    case_same_cycle();
    case_behind_waiting();
    case_second_on_diag(1'b1);
    case_second_on_diag(1'b0);
    case_bad_end_during_diag();
    case_own_map(1'b1);
    case_own_map(1'b0);
    case_own_map_wait();
    case_own_map_decision_take();
    case_own_map_to_witness();
    case_seed_shape();

    $display("[rcv] %0d maps checked on issue", check_maps);
    $display("[rcv] %0d late tile ends, %0d retries decided before their tile end", late_ends,
             early_retries);
    if (early_retries == 0) fail("no retry was decided before its tile end");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
