// Tile recovery and release

module mld_rcv (
    clk,
    rst_n,
    cmd_tile_valid,
    rcv_tile_ready,
    cmd_tile,
    cmd_vcfg,
    rcv_iss_valid,
    feed_iss_ready,
    chk_dump_busy,
    rcv_iss_slot,
    rcv_iss_tile,
    rcv_iss_role,
    rcv_iss_sel,
    rcv_iss_lane,
    chk_vrd_valid,
    chk_vrd_slot,
    chk_vrd_class,
    chk_vrd_role_fail,
    chk_vrd_obs_fail,
    chk_vrd_obs_eval,
    chk_vrd_first_row,
    chk_vrd_exc_count,
    vpu_tend_valid,
    vpu_tend_slot,
    vpu_tend_lane_ok,
    vpu_tend_wcount,
    vpu_tend_wacc,
    vpu_tend_poison,
    vpu_tend_lane,
    vpu_tend_dexc,
    saf_tcnt_valid,
    saf_tcnt_slot,
    saf_tcnt_ok,
    feed_poison_valid,
    feed_poison_slot,
    feed_poison_addr,
    spm_job_err_valid,
    spm_job_err_tag,
    spm_job_err_addr,
    rcv_rel_valid,
    cmd_rel_ready,
    rcv_rel_tag,
    rcv_rel_id,
    rcv_rel_class,
    rcv_fatal,
    rcv_fatal_lane,
    rcv_fatal_lane_tag,
    rcv_job_err_valid,
    rcv_job_err_tag,
    rcv_job_err_code,
    rcv_job_err_addr,
    cmd_fmap_we,
    cmd_fmap_wdata,
    rcv_fmap,
    rcv_cnt_retry,
    rcv_cnt_transient,
    rcv_cnt_repair,
    rcv_cnt_retry_tag,
    rcv_cnt_transient_tag,
    rcv_cnt_repair_tag,
    cmd_abort_valid,
    cmd_abort_tag,
    rcv_state,
    rcv_iss_valid_dup,
    rcv_rel_valid_dup,
    rcv_fsm_tap,
    rcv_job_err_valid_dup,
    rcv_slot_busy,
    rcv_slot_tag
);
  /* verilator lint_off UNUSEDPARAM */
  // Kept for a uniform unit header
  parameter ROWS = 32;
  /* verilator lint_on UNUSEDPARAM */
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;
  parameter AW = 40;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_rcv_defs.vh"
  `include "mld_vpu_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PCOLS = DCOLS + 3;
  localparam SPAW = $clog2(SPM_KIB * 1024);
  localparam SPARE = PCOLS - 1;
  localparam ROLE_BUS = PCOLS * MLD_ROLE_W;
  localparam SEL_BUS = PCOLS * MLD_SEL_W;
  localparam LANE_BUS = DCOLS * MLD_SEL_W;
  localparam integer NARROW_INT = DCOLS - 1;
  localparam [5:0] NARROW_COLS = NARROW_INT[5:0];

  input clk;
  input rst_n;
  input cmd_tile_valid;
  output rcv_tile_ready;
  input [MLD_TC_W-1:0] cmd_tile;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the output format and parameter base are read here
  input [2*MLD_VCFG_W-1:0] cmd_vcfg;
  /* verilator lint_on UNUSEDSIGNAL */
  output rcv_iss_valid;
  input feed_iss_ready;
  input chk_dump_busy;
  output [MLD_SLOT_W-1:0] rcv_iss_slot;
  output [MLD_TC_W-1:0] rcv_iss_tile;
  output [ROLE_BUS-1:0] rcv_iss_role;
  output [SEL_BUS-1:0] rcv_iss_sel;
  output [LANE_BUS-1:0] rcv_iss_lane;
  input chk_vrd_valid;
  input [MLD_SLOT_W-1:0] chk_vrd_slot;
  input [MLD_VC_W-1:0] chk_vrd_class;
  input [PCOLS-1:0] chk_vrd_role_fail;
  input [PCOLS-1:0] chk_vrd_obs_fail;
  input [PCOLS-1:0] chk_vrd_obs_eval;
  /* verilator lint_off UNUSEDSIGNAL */
  // Verdict details for the registers, not needed for the decision
  input [8:0] chk_vrd_first_row;
  input [15:0] chk_vrd_exc_count;
  /* verilator lint_on UNUSEDSIGNAL */
  input vpu_tend_valid;
  input [MLD_SLOT_W-1:0] vpu_tend_slot;
  input vpu_tend_lane_ok;
  input [15:0] vpu_tend_wcount;
  input vpu_tend_wacc;
  input vpu_tend_poison;
  input [7:0] vpu_tend_lane;
  input vpu_tend_dexc;
  input saf_tcnt_valid;
  input [MLD_SLOT_W-1:0] saf_tcnt_slot;
  input saf_tcnt_ok;
  input feed_poison_valid;
  input [MLD_SLOT_W-1:0] feed_poison_slot;
  input [SPAW-1:0] feed_poison_addr;
  input spm_job_err_valid;
  input spm_job_err_tag;
  input [SPAW-1:0] spm_job_err_addr;
  output rcv_rel_valid;
  input cmd_rel_ready;
  output rcv_rel_tag;
  output [MLD_TC_ID_W-1:0] rcv_rel_id;
  output [MLD_VC_W-1:0] rcv_rel_class;
  output rcv_fatal;
  output [7:0] rcv_fatal_lane;
  output rcv_fatal_lane_tag;
  output rcv_job_err_valid;
  output rcv_job_err_tag;
  output [MLD_ERR_W-1:0] rcv_job_err_code;
  output [AW-1:0] rcv_job_err_addr;
  input cmd_fmap_we;
  input [PCOLS-1:0] cmd_fmap_wdata;
  output [PCOLS-1:0] rcv_fmap;
  output rcv_cnt_retry;
  output rcv_cnt_transient;
  output rcv_cnt_repair;
  output rcv_cnt_retry_tag;
  output rcv_cnt_transient_tag;
  output rcv_cnt_repair_tag;
  input cmd_abort_valid;
  input cmd_abort_tag;
  output [MLD_RCV_ST_W-1:0] rcv_state;
  output rcv_iss_valid_dup;
  output rcv_rel_valid_dup;
  output [5:0] rcv_fsm_tap;
  output rcv_job_err_valid_dup;
  output [MLD_SLOTS-1:0] rcv_slot_busy;
  output [MLD_SLOTS-1:0] rcv_slot_tag;

  // Slot table
  reg [MLD_RCV_SL_W-1:0] sl_state_q[0:MLD_SLOTS-1];
  reg [MLD_TC_W-1:0] sl_tile_q[0:MLD_SLOTS-1];
  reg [ROLE_BUS-1:0] sl_role_q[0:MLD_SLOTS-1];
  reg [SEL_BUS-1:0] sl_sel_q[0:MLD_SLOTS-1];
  reg [15:0] sl_expw_q[0:MLD_SLOTS-1];
  reg [MLD_VC_W-1:0] sl_class_q[0:MLD_SLOTS-1];
  reg [PCOLS-1:0] sl_rfail_q[0:MLD_SLOTS-1];
  reg [PCOLS-1:0] sl_ofail_q[0:MLD_SLOTS-1];
  reg [PCOLS-1:0] sl_oeval_q[0:MLD_SLOTS-1];
  reg [MLD_SLOTS-1:0] sl_vrd_q;
  reg [MLD_SLOTS-1:0] sl_tend_q;
  reg [MLD_SLOTS-1:0] sl_tend_ok_q;
  reg [MLD_SLOTS-1:0] sl_tcnt_q;
  reg [MLD_SLOTS-1:0] sl_tcnt_ok_q;
  reg [MLD_SLOTS-1:0] sl_abort_q;
  reg [MLD_SLOTS-1:0] sl_poison_q;
  reg [MLD_SLOTS-1:0] sl_wit_q;
  reg [MLD_SLOTS-1:0] sl_colrun_q;
  reg [MLD_SLOTS-1:0] sl_win_q;
  reg [MLD_SLOTS-1:0] sl_third_q;
  reg [MLD_SLOTS-1:0] sl_plain_q;
  reg [PCOLS-1:0] sl_suspect_q[0:MLD_SLOTS-1];
  reg [7:0] sl_lane_q[0:MLD_SLOTS-1];
  reg [MLD_SLOT_W-1:0] sl_link_q[0:MLD_SLOTS-1];

  // Fault map and diagnosis
  reg [PCOLS-1:0] fmap_q;
  reg [PCOLS-1:0] prov_q;
  reg wit_own_q;
  reg [MLD_SLOT_W-1:0] wit_slot_q;
  reg [1:0] mirror_streak_q;
  reg [7:0] fatal_lane_q;
  reg fatal_tag_q;

  // Issue register
  reg iss_valid_q;
  reg [MLD_SLOT_W-1:0] iss_slot_q;
  reg [MLD_TC_W-1:0] iss_tile_q;
  reg [ROLE_BUS-1:0] iss_role_q;
  reg [SEL_BUS-1:0] iss_sel_q;
  reg [LANE_BUS-1:0] iss_lane_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker
  reg [PCOLS-1:0] iss_excl_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Release register
  reg rel_valid_q;
  reg [MLD_SLOT_W-1:0] rel_slot_q;
  reg rel_tag_q;
  reg [MLD_TC_ID_W-1:0] rel_id_q;
  reg [MLD_VC_W-1:0] rel_class_q;

  // Leave the suspects on the map of an own-map witness run
  wire [PCOLS-1:0] excl = fmap_q | (wit_own_q ? {PCOLS{1'b0}} : prov_q);
  wire [ROLE_BUS-1:0] map_role;
  wire [SEL_BUS-1:0] map_sel;
  wire [LANE_BUS-1:0] map_lane;
  wire map_narrow;
  wire map_bad;
  wire [PCOLS-1:0] map_excl;
  wire map_current = (map_excl == excl);

  wire fsm_busy;
  wire fsm_hold;
  wire fsm_dead;
  wire [MLD_RCV_ST_W-1:0] fsm_state;
  wire fsm_in_retry = (fsm_state == MLD_RCV_ST_RETRY) || (fsm_state == MLD_RCV_ST_RETRY_NARROW);

  integer s0;
  integer s1;
  integer s2;
  integer s3;

  // Window tiles run in the post-processor lanes only
  function automatic window_kind;
    input [MLD_TC_OPK_W-1:0] opk;
    begin
      window_kind = (opk == MLD_OPK_DW) || (opk == MLD_OPK_POOL);
    end
  endfunction

  // Tiles that leave a checksum dump
  function automatic dump_kind;
    input [MLD_TC_W-1:0] tile;
    begin
      dump_kind = tile[MLD_TC_DUMP] && tile[MLD_TC_CHKEN] &&
          !window_kind(tile[MLD_TC_OPK_LSB+:MLD_TC_OPK_W]);
    end
  endfunction

  // Output format of a job
  function automatic [2:0] job_ofmt;
    input tag;
    begin
      job_ofmt = tag ? cmd_vcfg[MLD_VCFG_W+MLD_VC_OFMT_LSB+:MLD_VC_OFMT_W] :
          cmd_vcfg[MLD_VC_OFMT_LSB+:MLD_VC_OFMT_W];
    end
  endfunction

  mld_rcv_map #(
      .DCOLS(DCOLS)
  ) u_map (
      .clk(clk),
      .rst_n(rst_n),
      .map_excl_in(excl),
      .map_role(map_role),
      .map_sel(map_sel),
      .map_lane(map_lane),
      .map_narrow(map_narrow),
      .map_bad(map_bad),
      .map_excl(map_excl)
  );

  // Flatten the slot table for the decision
  reg [MLD_SLOTS*MLD_RCV_SL_W-1:0] slot_state_bus;
  reg [MLD_SLOTS*MLD_TC_W-1:0] slot_tile_bus;
  reg [MLD_SLOTS*MLD_ROLE_W-1:0] slot_spare_role_bus;
  reg [MLD_SLOTS*MLD_VC_W-1:0] slot_class_bus;
  reg [MLD_SLOTS*PCOLS-1:0] slot_rfail_bus;
  reg [MLD_SLOTS*PCOLS-1:0] slot_ofail_bus;
  reg [MLD_SLOTS*PCOLS-1:0] slot_oeval_bus;
  reg [MLD_SLOTS*PCOLS-1:0] slot_suspect_bus;
  reg [MLD_SLOTS*PCOLS-1:0] slot_used_bus;
  integer u;

  always @* begin
    for (s0 = 0; s0 < MLD_SLOTS; s0 = s0 + 1) begin
      slot_state_bus[s0*MLD_RCV_SL_W+:MLD_RCV_SL_W] = sl_state_q[s0];
      slot_tile_bus[s0*MLD_TC_W+:MLD_TC_W] = sl_tile_q[s0];
      slot_spare_role_bus[s0*MLD_ROLE_W+:MLD_ROLE_W] = sl_role_q[s0][SPARE*MLD_ROLE_W+:MLD_ROLE_W];
      slot_class_bus[s0*MLD_VC_W+:MLD_VC_W] = sl_class_q[s0];
      slot_rfail_bus[s0*PCOLS+:PCOLS] = sl_rfail_q[s0];
      slot_ofail_bus[s0*PCOLS+:PCOLS] = sl_ofail_q[s0];
      slot_oeval_bus[s0*PCOLS+:PCOLS] = sl_oeval_q[s0];
      slot_suspect_bus[s0*PCOLS+:PCOLS] = sl_suspect_q[s0];

      // List the columns that computed a role of an array tile
      for (u = 0; u < PCOLS; u = u + 1) begin
        slot_used_bus[s0*PCOLS+u] = !sl_win_q[s0] &&
            ((sl_role_q[s0][u*MLD_ROLE_W+:MLD_ROLE_W] == MLD_ROLE_DATA) ||
             (sl_role_q[s0][u*MLD_ROLE_W+:MLD_ROLE_W] == MLD_ROLE_CSUM) ||
             (sl_role_q[s0][u*MLD_ROLE_W+:MLD_ROLE_W] == MLD_ROLE_MAG));
      end
    end
  end

  // Decide one finished run per cycle
  wire dec_valid;
  wire dec_early;
  wire [MLD_SLOT_W-1:0] dec_slot;
  wire [MLD_TC_W-1:0] dec_tile;
  wire [PCOLS-1:0] dec_new;
  wire do_free;
  wire do_rel;
  wire do_colrun;
  wire do_retry;
  wire do_rerun;
  wire do_keep;
  wire do_diag;
  wire do_third;
  wire do_again;
  wire do_fatal;
  wire diag_narrow;
  wire wit_done;
  wire wit_transient;
  wire mirror_seen;
  wire mirror_fail;
  wire [PCOLS-1:0] commit_cols;
  wire [PCOLS-1:0] fmap_next;

  mld_rcv_dec #(
      .DCOLS(DCOLS)
  ) u_dec (
      .slot_state(slot_state_bus),
      .slot_tile(slot_tile_bus),
      .slot_spare_role(slot_spare_role_bus),
      .slot_class(slot_class_bus),
      .slot_rfail(slot_rfail_bus),
      .slot_ofail(slot_ofail_bus),
      .slot_oeval(slot_oeval_bus),
      .slot_suspect(slot_suspect_bus),
      .slot_used(slot_used_bus),
      .slot_vrd(sl_vrd_q),
      .slot_tend(sl_tend_q),
      .slot_tend_ok(sl_tend_ok_q),
      .slot_tcnt(sl_tcnt_q),
      .slot_tcnt_ok(sl_tcnt_ok_q),
      .slot_abort(sl_abort_q),
      .slot_poison(sl_poison_q),
      .slot_wit(sl_wit_q),
      .slot_third(sl_third_q),
      .slot_plain(sl_plain_q),
      .slot_colrun(sl_colrun_q),
      .fmap(fmap_q),
      .prov(prov_q),
      .mirror_streak(mirror_streak_q),
      .fsm_busy(fsm_busy),
      .fsm_dead(fsm_dead),
      .wit_own(wit_own_q),
      .dec_valid(dec_valid),
      .dec_slot(dec_slot),
      .dec_early(dec_early),
      .dec_tile(dec_tile),
      .dec_new(dec_new),
      .do_free(do_free),
      .do_rel(do_rel),
      .do_colrun(do_colrun),
      .do_retry(do_retry),
      .do_rerun(do_rerun),
      .do_keep(do_keep),
      .do_diag(do_diag),
      .do_third(do_third),
      .do_again(do_again),
      .do_fatal(do_fatal),
      .diag_narrow(diag_narrow),
      .wit_done(wit_done),
      .wit_transient(wit_transient),
      .mirror_seen(mirror_seen),
      .mirror_fail(mirror_fail),
      .commit_cols(commit_cols),
      .fmap_next(fmap_next)
  );

  wire [1:0] dec_att = dec_tile[MLD_TC_ATT_LSB+:MLD_TC_ATT_W];

  // Mark the plain retry of an unlocated failure
  // A located failure retried plainly ran on columns already excluded, so its pass proves nothing.
  wire plain_retry = do_retry && (sl_class_q[dec_slot] != MLD_VC_LOCATED);
  wire dec_tag = dec_tile[MLD_TC_TAG];
  wire [MLD_TC_W-1:0] dec_colrun_tile;
  reg [MLD_TC_W-1:0] dec_retry_tile;

  // Count the run in the record of the retry
  // A failed own-map witness run runs again as the last run, also when it moves to a free slot.
  always @* begin
    dec_retry_tile = dec_tile;
    dec_retry_tile[MLD_TC_ATT_LSB+:MLD_TC_ATT_W] = do_again ? MLD_RCV_LAST_ATT : dec_att + 2'd1;
  end

  mld_rcv_colrun #(
      .DCOLS(DCOLS)
  ) u_colrun (
      .colrun_tile_in(dec_tile),
      .colrun_ofmt(job_ofmt(dec_tag)),
      .colrun_tile(dec_colrun_tile)
  );

  // Choose the next issue
  reg [MLD_SLOTS-1:0] retry_vec;
  reg [MLD_SLOTS-1:0] free_vec;
  reg retry_any;
  reg free_any;
  reg [MLD_SLOT_W-1:0] retry_slot;
  reg [MLD_SLOT_W-1:0] free_slot;
  reg load_ok;
  reg take_retry;
  reg take_new;
  reg dump_hold;
  reg witness_run;
  reg [MLD_TC_W-1:0] next_tile;
  reg [ROLE_BUS-1:0] next_role;
  reg [SEL_BUS-1:0] next_sel;
  reg next_clamped;
  reg next_window;
  reg [MLD_SLOT_W-1:0] next_slot;
  integer c;

  always @* begin
    retry_any  = 1'b0;
    free_any   = 1'b0;
    retry_slot = {MLD_SLOT_W{1'b0}};
    free_slot  = {MLD_SLOT_W{1'b0}};
    for (s1 = MLD_SLOTS - 1; s1 >= 0; s1 = s1 - 1) begin
      retry_vec[s1] = (sl_state_q[s1] == MLD_RCV_SL_RETRY);
      free_vec[s1]  = (sl_state_q[s1] == MLD_RCV_SL_FREE);
      if (retry_vec[s1]) begin
        retry_any  = 1'b1;
        retry_slot = s1[MLD_SLOT_W-1:0];
      end
      if (free_vec[s1]) begin
        free_any  = 1'b1;
        free_slot = s1[MLD_SLOT_W-1:0];
      end
    end
    if (retry_any) begin
      next_tile = sl_tile_q[retry_slot];
    end else begin
      next_tile = cmd_tile;
      next_tile[MLD_TC_ATT_LSB+:MLD_TC_ATT_W] = 2'd0;
    end

    // Keep a dumped tile back while the checker still owes the dump of another
    dump_hold = dump_kind(next_tile) && (chk_dump_busy || (iss_valid_q && dump_kind(iss_tile_q)));

    load_ok = (!iss_valid_q || feed_iss_ready) && map_current && !map_bad && !fsm_dead;
    take_retry = load_ok && retry_any && !dump_hold;
    take_new = load_ok && !retry_any && free_any && !fsm_hold && cmd_tile_valid && !dec_early && !dump_hold;
    witness_run = fsm_in_retry && (retry_slot == wit_slot_q);
    next_slot = take_retry ? retry_slot : free_slot;

    // Drop the last logical column on a narrowed map
    next_window = window_kind(next_tile[MLD_TC_OPK_LSB+:MLD_TC_OPK_W]);
    next_clamped = 1'b0;
    if (map_narrow && !next_window && (next_tile[MLD_TC_NCOLS_LSB+:MLD_TC_NCOLS_W] > NARROW_COLS)) begin
      next_tile[MLD_TC_NCOLS_LSB+:MLD_TC_NCOLS_W] = NARROW_COLS;
      next_clamped = 1'b1;
    end

    // Witnesses keep their old logical column
    next_role = map_role;
    next_sel  = map_sel;
    if (witness_run && !wit_own_q) begin
      for (c = 0; c < PCOLS; c = c + 1) begin
        if (prov_q[c]) begin
          next_role[c*MLD_ROLE_W+:MLD_ROLE_W] = MLD_ROLE_WIT;
          next_sel[c*MLD_SEL_W+:MLD_SEL_W] = sl_sel_q[retry_slot][c*MLD_SEL_W+:MLD_SEL_W];
        end
      end
    end
  end

  assign rcv_tile_ready = load_ok && !retry_any && free_any && !fsm_hold && !dec_early && !dump_hold;

  wire fsm_issue = take_retry && witness_run;
  wire abort_wit = cmd_abort_valid && fsm_in_retry &&
      (sl_tile_q[wit_slot_q][MLD_TC_TAG] == cmd_abort_tag) &&
      (sl_state_q[wit_slot_q] == MLD_RCV_SL_RETRY) && !(take_retry && (retry_slot == wit_slot_q));

  // Flag a narrowing diagnosis already in its decision cycle
  // The machine then waits in state 2 from the first cycle, and an ending own-map run does not count.
  wire fsm_narrow_in = (map_narrow && map_current) || (wit_own_q && !wit_done) || (do_diag && diag_narrow);

  mld_rcv_fsm u_fsm (
      .clk(clk),
      .rst_n(rst_n),
      .fsm_start(do_diag),
      .fsm_narrow(fsm_narrow_in),
      .fsm_issue(fsm_issue),
      .fsm_done(wit_done),
      .fsm_cancel(abort_wit),
      .fsm_fatal(do_fatal || (map_bad && map_current)),
      .fsm_busy(fsm_busy),
      .fsm_hold(fsm_hold),
      .fsm_dead(fsm_dead),
      .fsm_state(fsm_state)
  );

  // Pick a tile to release
  reg rel_any;
  reg [MLD_SLOT_W-1:0] rel_pick;
  always @* begin
    rel_any  = 1'b0;
    rel_pick = {MLD_SLOT_W{1'b0}};
    for (s2 = MLD_SLOTS - 1; s2 >= 0; s2 = s2 - 1) begin
      if (sl_state_q[s2] == MLD_RCV_SL_REL) begin
        rel_any  = 1'b1;
        rel_pick = s2[MLD_SLOT_W-1:0];
      end
    end
  end
  wire rel_fire = rel_valid_q && cmd_rel_ready;
  wire rel_load = rel_any && (!rel_valid_q || rel_fire) && !fsm_dead;

  // Find the retry of a drained run, which holds the same tile
  wire [MLD_SLOT_W-1:0] drain_link = sl_link_q[vpu_tend_slot];
  wire drain_linked = (sl_state_q[vpu_tend_slot] == MLD_RCV_SL_DRAIN) &&
      (sl_state_q[drain_link] != MLD_RCV_SL_FREE) &&
      (sl_tile_q[drain_link][MLD_TC_TAG] == sl_tile_q[vpu_tend_slot][MLD_TC_TAG]) &&
      (sl_tile_q[drain_link][MLD_TC_ID_LSB+:MLD_TC_ID_W] ==
       sl_tile_q[vpu_tend_slot][MLD_TC_ID_LSB+:MLD_TC_ID_W]);

  // Update the slot table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s3 = 0; s3 < MLD_SLOTS; s3 = s3 + 1) begin
        sl_state_q[s3] <= MLD_RCV_SL_FREE;
        sl_tile_q[s3] <= {MLD_TC_W{1'b0}};
        sl_role_q[s3] <= {ROLE_BUS{1'b0}};
        sl_sel_q[s3] <= {SEL_BUS{1'b0}};
        sl_expw_q[s3] <= 16'd0;
        sl_class_q[s3] <= MLD_VC_PASS;
        sl_rfail_q[s3] <= {PCOLS{1'b0}};
        sl_ofail_q[s3] <= {PCOLS{1'b0}};
        sl_oeval_q[s3] <= {PCOLS{1'b0}};
        sl_suspect_q[s3] <= {PCOLS{1'b0}};
        sl_lane_q[s3] <= MLD_RCV_NO_LANE;
        sl_link_q[s3] <= {MLD_SLOT_W{1'b0}};
      end
      sl_vrd_q     <= {MLD_SLOTS{1'b0}};
      sl_tend_q    <= {MLD_SLOTS{1'b0}};
      sl_tend_ok_q <= {MLD_SLOTS{1'b0}};
      sl_tcnt_q    <= {MLD_SLOTS{1'b0}};
      sl_tcnt_ok_q <= {MLD_SLOTS{1'b0}};
      sl_abort_q   <= {MLD_SLOTS{1'b0}};
      sl_poison_q  <= {MLD_SLOTS{1'b0}};
      sl_wit_q     <= {MLD_SLOTS{1'b0}};
      sl_colrun_q  <= {MLD_SLOTS{1'b0}};
      sl_win_q     <= {MLD_SLOTS{1'b0}};
      sl_third_q   <= {MLD_SLOTS{1'b0}};
      sl_plain_q   <= {MLD_SLOTS{1'b0}};
    end else begin
      // Capture results, a window tile has only its tile end
      if (chk_vrd_valid && !sl_win_q[chk_vrd_slot]) begin
        sl_vrd_q[chk_vrd_slot]   <= 1'b1;
        sl_class_q[chk_vrd_slot] <= chk_vrd_class;
        sl_rfail_q[chk_vrd_slot] <= chk_vrd_role_fail;
        sl_ofail_q[chk_vrd_slot] <= chk_vrd_obs_fail;
        sl_oeval_q[chk_vrd_slot] <= chk_vrd_obs_eval;
      end
      if (vpu_tend_valid) begin
        sl_tend_q[vpu_tend_slot] <= 1'b1;
        sl_tend_ok_q[vpu_tend_slot] <= vpu_tend_lane_ok && vpu_tend_wacc && !vpu_tend_poison &&
            (vpu_tend_wcount == sl_expw_q[vpu_tend_slot]);
        sl_lane_q[vpu_tend_slot] <= vpu_tend_lane_ok ? MLD_RCV_NO_LANE : vpu_tend_lane;
        if (sl_win_q[vpu_tend_slot]) begin
          sl_class_q[vpu_tend_slot] <= vpu_tend_dexc ? MLD_VC_DATAEXC : MLD_VC_PASS;
        end
        if (vpu_tend_poison) begin
          sl_poison_q[vpu_tend_slot] <= 1'b1;
        end

        // Hand the poison of a drained run on to its retry
        if (vpu_tend_poison && drain_linked) begin
          sl_poison_q[drain_link] <= 1'b1;
        end
      end
      if (saf_tcnt_valid && !sl_win_q[saf_tcnt_slot]) begin
        sl_tcnt_q[saf_tcnt_slot] <= 1'b1;
        sl_tcnt_ok_q[saf_tcnt_slot] <= saf_tcnt_ok;
      end
      if (feed_poison_valid) begin
        sl_poison_q[feed_poison_slot] <= 1'b1;
      end

      // Drop the tiles of an aborted job
      if (cmd_abort_valid) begin
        for (s3 = 0; s3 < MLD_SLOTS; s3 = s3 + 1) begin
          if ((sl_state_q[s3] != MLD_RCV_SL_FREE) && (sl_tile_q[s3][MLD_TC_TAG] == cmd_abort_tag)) begin
            sl_abort_q[s3] <= 1'b1;
            if ((sl_state_q[s3] == MLD_RCV_SL_RETRY) || (sl_state_q[s3] == MLD_RCV_SL_REL)) begin
              sl_state_q[s3] <= MLD_RCV_SL_FREE;
            end
          end
        end
      end

      // Free a drained run once its tile end and count are in
      for (s3 = 0; s3 < MLD_SLOTS; s3 = s3 + 1) begin
        if ((sl_state_q[s3] == MLD_RCV_SL_DRAIN) && sl_tend_q[s3] && sl_tcnt_q[s3]) begin
          sl_state_q[s3] <= MLD_RCV_SL_FREE;
        end
      end

      // Apply the decision
      if (dec_valid) begin
        sl_wit_q[dec_slot]   <= 1'b0;
        sl_third_q[dec_slot] <= do_third;
        sl_plain_q[dec_slot] <= 1'b0;
        if (do_third) begin
          sl_suspect_q[dec_slot] <= dec_new;
        end
        if (do_free || do_fatal) begin
          sl_state_q[dec_slot] <= MLD_RCV_SL_FREE;
        end else if (do_rel) begin
          sl_state_q[dec_slot] <= MLD_RCV_SL_REL;
        end else if (do_colrun) begin
          sl_state_q[dec_slot]  <= MLD_RCV_SL_RETRY;
          sl_colrun_q[dec_slot] <= 1'b0;
          sl_tile_q[dec_slot]   <= dec_colrun_tile;
        end else if (do_rerun) begin
          // Run a tile again on the map without a column committed after its issue
          sl_state_q[dec_slot] <= MLD_RCV_SL_RETRY;
        end else if (do_keep) begin
          // End the diagnosis of a witness run and decide the run itself later
          sl_state_q[dec_slot] <= MLD_RCV_SL_RUN;
        end else if (do_again && !dec_early) begin
          // Run a failed own-map witness run again on the new map as the last run
          sl_state_q[dec_slot] <= MLD_RCV_SL_RETRY;
          sl_tile_q[dec_slot][MLD_TC_ATT_LSB+:MLD_TC_ATT_W] <= MLD_RCV_LAST_ATT;
        end else if (dec_early) begin
          sl_state_q[dec_slot] <= MLD_RCV_SL_DRAIN;
          sl_third_q[dec_slot] <= 1'b0;
          sl_link_q[dec_slot] <= free_slot;

          // Move the retry to a free slot
          sl_state_q[free_slot] <= MLD_RCV_SL_RETRY;
          sl_tile_q[free_slot] <= dec_retry_tile;
          sl_sel_q[free_slot] <= sl_sel_q[dec_slot];
          sl_suspect_q[free_slot] <= dec_new;
          sl_third_q[free_slot] <= do_third;
          sl_plain_q[free_slot] <= plain_retry;
          sl_colrun_q[free_slot] <= sl_colrun_q[dec_slot];
          sl_abort_q[free_slot] <= cmd_abort_valid && (cmd_abort_tag == dec_tag);
          sl_poison_q[free_slot] <= 1'b0;
          sl_wit_q[free_slot] <= 1'b0;
          sl_win_q[free_slot] <= 1'b0;
        end else begin
          sl_state_q[dec_slot] <= MLD_RCV_SL_RETRY;
          sl_tile_q[dec_slot][MLD_TC_ATT_LSB+:MLD_TC_ATT_W] <= dec_att + 2'd1;
          sl_plain_q[dec_slot] <= plain_retry;
        end
      end

      // Load the issue register
      if (take_retry || take_new) begin
        sl_state_q[next_slot]   <= MLD_RCV_SL_RUN;
        sl_tile_q[next_slot]    <= next_tile;
        sl_role_q[next_slot]    <= next_role;
        sl_sel_q[next_slot]     <= next_sel;
        sl_expw_q[next_slot]    <= mld_vpu_writes(next_tile, job_ofmt(next_tile[MLD_TC_TAG]));
        sl_tend_q[next_slot]    <= 1'b0;
        sl_wit_q[next_slot]     <= witness_run && take_retry;
        sl_win_q[next_slot]     <= next_window;
        sl_lane_q[next_slot]    <= MLD_RCV_NO_LANE;

        // Stand in for the verdict and count that a window tile never gets
        sl_vrd_q[next_slot]     <= next_window;
        sl_tcnt_q[next_slot]    <= next_window;
        sl_tcnt_ok_q[next_slot] <= next_window;
        if (next_window) begin
          sl_class_q[next_slot] <= MLD_VC_PASS;
          sl_rfail_q[next_slot] <= {PCOLS{1'b0}};
          sl_ofail_q[next_slot] <= {PCOLS{1'b0}};
          sl_oeval_q[next_slot] <= {PCOLS{1'b0}};
        end
        if (take_new) begin
          sl_third_q[next_slot]  <= 1'b0;
          sl_plain_q[next_slot]  <= 1'b0;
          sl_abort_q[next_slot]  <= 1'b0;
          sl_poison_q[next_slot] <= 1'b0;
          sl_colrun_q[next_slot] <= next_clamped;
        end else if (next_clamped) begin
          sl_colrun_q[next_slot] <= 1'b1;
        end
      end

      // Present and retire releases
      if (rel_load) begin
        sl_state_q[rel_pick] <= MLD_RCV_SL_SHOW;
      end
      if (rel_fire || (rel_valid_q && fsm_dead)) begin
        sl_state_q[rel_slot_q] <= MLD_RCV_SL_FREE;
      end
    end
  end

  // Issue register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_valid_q <= 1'b0;
      iss_slot_q  <= {MLD_SLOT_W{1'b0}};
      iss_tile_q  <= {MLD_TC_W{1'b0}};
      iss_role_q  <= {ROLE_BUS{1'b0}};
      iss_sel_q   <= {SEL_BUS{1'b0}};
      iss_lane_q  <= {LANE_BUS{1'b0}};
      iss_excl_q  <= {PCOLS{1'b0}};
    end else begin
      if (take_retry || take_new) begin
        iss_valid_q <= 1'b1;
        iss_slot_q  <= next_slot;
        iss_tile_q  <= next_tile;
        iss_role_q  <= next_role;
        iss_sel_q   <= next_sel;
        iss_lane_q  <= map_lane;
        iss_excl_q  <= map_excl;
      end else if (feed_iss_ready || fsm_dead) begin
        iss_valid_q <= 1'b0;
      end
    end
  end

  assign rcv_iss_valid = iss_valid_q;
  assign rcv_iss_slot  = iss_slot_q;
  assign rcv_iss_tile  = iss_tile_q;
  assign rcv_iss_role  = iss_role_q;
  assign rcv_iss_sel   = iss_sel_q;
  assign rcv_iss_lane  = iss_lane_q;

  // Release register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid_q <= 1'b0;
      rel_slot_q  <= {MLD_SLOT_W{1'b0}};
      rel_tag_q   <= 1'b0;
      rel_id_q    <= {MLD_TC_ID_W{1'b0}};
      rel_class_q <= MLD_VC_PASS;
    end else begin
      if (rel_load) begin
        rel_valid_q <= 1'b1;
        rel_slot_q  <= rel_pick;
        rel_tag_q   <= sl_tile_q[rel_pick][MLD_TC_TAG];
        rel_id_q    <= sl_tile_q[rel_pick][MLD_TC_ID_LSB+:MLD_TC_ID_W];
        rel_class_q <= sl_class_q[rel_pick];
      end else if (rel_fire || fsm_dead) begin
        rel_valid_q <= 1'b0;
      end
    end
  end

  assign rcv_rel_valid = rel_valid_q;
  assign rcv_rel_tag   = rel_tag_q;
  assign rcv_rel_id    = rel_id_q;
  assign rcv_rel_class = rel_class_q;

  // Fault map and provisional exclusions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fmap_q          <= {PCOLS{1'b0}};
      prov_q          <= {PCOLS{1'b0}};
      wit_own_q       <= 1'b0;
      wit_slot_q      <= {MLD_SLOT_W{1'b0}};
      mirror_streak_q <= 2'd0;
      fatal_lane_q    <= MLD_RCV_NO_LANE;
      fatal_tag_q     <= 1'b0;
    end else begin
      fmap_q <= fmap_next;
      if (wit_done || abort_wit) begin
        prov_q    <= {PCOLS{1'b0}};
        wit_own_q <= 1'b0;
      end
      if (do_diag) begin
        prov_q     <= dec_new;
        wit_own_q  <= diag_narrow;
        wit_slot_q <= dec_early ? free_slot : dec_slot;
      end
      if (mirror_seen) begin
        if (!mirror_fail || commit_cols[SPARE]) begin
          mirror_streak_q <= 2'd0;
        end else begin
          mirror_streak_q <= mirror_streak_q + 2'd1;
        end
      end
      if (cmd_fmap_we) begin
        fmap_q <= cmd_fmap_wdata;
        prov_q <= {PCOLS{1'b0}};
        wit_own_q <= 1'b0;
        mirror_streak_q <= 2'd0;
      end
      if (do_fatal) begin
        fatal_lane_q <= sl_lane_q[dec_slot];
        fatal_tag_q  <= dec_tag;
      end
    end
  end

  assign rcv_fmap = fmap_q;
  assign rcv_fatal = fsm_dead;
  assign rcv_fatal_lane = fatal_lane_q;
  assign rcv_fatal_lane_tag = fatal_tag_q;
  assign rcv_state = fsm_state;

  // Counter events
  mld_rcv_cnt #(
      .DCOLS(DCOLS)
  ) u_cnt (
      .clk(clk),
      .rst_n(rst_n),
      .cnt_retry_event(do_retry || do_rerun || do_diag || do_third || do_again),
      .cnt_transient_event(wit_transient),
      .cnt_event_tag(dec_tag),
      .cnt_commit_cols(commit_cols),
      .cnt_fmap(fmap_q),
      .cnt_retry(rcv_cnt_retry),
      .cnt_retry_tag(rcv_cnt_retry_tag),
      .cnt_transient(rcv_cnt_transient),
      .cnt_transient_tag(rcv_cnt_transient_tag),
      .cnt_repair(rcv_cnt_repair),
      .cnt_repair_tag(rcv_cnt_repair_tag)
  );

  // Poison reports, one per cycle
  wire [MLD_SPA_W-1:0] pbase0 = cmd_vcfg[MLD_VC_PBASE_LSB+:MLD_SPA_W];
  wire [MLD_SPA_W-1:0] pbase1 = cmd_vcfg[MLD_VCFG_W+MLD_VC_PBASE_LSB+:MLD_SPA_W];
  wire feed_tag = sl_tile_q[feed_poison_slot][MLD_TC_TAG];
  wire vpu_tag = sl_tile_q[vpu_tend_slot][MLD_TC_TAG];
  wire feed_report = feed_poison_valid && !sl_abort_q[feed_poison_slot];
  wire vpu_report = vpu_tend_valid && vpu_tend_poison && !sl_abort_q[vpu_tend_slot];
  wire [AW-1:0] vpu_addr = {{(AW - MLD_SPA_W) {1'b0}}, vpu_tag ? pbase1 : pbase0};

  mld_rcv_err #(
      .SPM_KIB(SPM_KIB),
      .AW(AW)
  ) u_err (
      .clk(clk),
      .rst_n(rst_n),
      .err_feed_report(feed_report),
      .err_feed_tag(feed_tag),
      .feed_poison_addr(feed_poison_addr),
      .err_vpu_report(vpu_report),
      .err_vpu_tag(vpu_tag),
      .err_vpu_addr(vpu_addr),
      .spm_job_err_valid(spm_job_err_valid),
      .spm_job_err_tag(spm_job_err_tag),
      .spm_job_err_addr(spm_job_err_addr),
      .err_valid(rcv_job_err_valid),
      .err_tag(rcv_job_err_tag),
      .err_addr(rcv_job_err_addr),
      .err_valid_dup(rcv_job_err_valid_dup)
  );

  assign rcv_job_err_code = MLD_ERR_POISON;

  // Duplicate issue and release valids for mld_saf
  // Keep the duplicate inverted, because synthesis merges two flops with the same input and reset.
  (* keep *)
  reg iss_valid_dup_n_q;
  (* keep *)
  reg rel_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_valid_dup_n_q <= 1'b1;
      rel_valid_dup_n_q <= 1'b1;
    end else begin
      if (take_retry || take_new) begin
        iss_valid_dup_n_q <= 1'b0;
      end else if (feed_iss_ready || fsm_dead) begin
        iss_valid_dup_n_q <= 1'b1;
      end
      if (rel_load) begin
        rel_valid_dup_n_q <= 1'b0;
      end else if ((!rel_valid_dup_n_q && cmd_rel_ready) || fsm_dead) begin
        rel_valid_dup_n_q <= 1'b1;
      end
    end
  end

  assign rcv_iss_valid_dup = !iss_valid_dup_n_q;

  // Report the held slots and their job tags for the drain bound of mld_saf
  genvar drain_slot;
  generate
    for (drain_slot = 0; drain_slot < MLD_SLOTS; drain_slot = drain_slot + 1) begin : g_slot_busy
      assign rcv_slot_busy[drain_slot] = (sl_state_q[drain_slot] != MLD_RCV_SL_FREE);
      assign rcv_slot_tag[drain_slot]  = sl_tile_q[drain_slot][MLD_TC_TAG];
    end
  endgenerate
  assign rcv_rel_valid_dup = !rel_valid_dup_n_q;

  // Recovery machine inputs for the mld_saf shadow
  assign rcv_fsm_tap = {
    do_diag, fsm_narrow_in, fsm_issue, wit_done, abort_wit, do_fatal || (map_bad && map_current)
  };

endmodule
