// Recovery decision

module mld_rcv_dec (
    slot_state,
    slot_tile,
    slot_spare_role,
    slot_class,
    slot_rfail,
    slot_ofail,
    slot_oeval,
    slot_suspect,
    slot_used,
    slot_vrd,
    slot_tend,
    slot_tend_ok,
    slot_tcnt,
    slot_tcnt_ok,
    slot_abort,
    slot_poison,
    slot_wit,
    slot_third,
    slot_plain,
    slot_colrun,
    fmap,
    prov,
    mirror_streak,
    fsm_busy,
    fsm_dead,
    wit_own,
    dec_valid,
    dec_slot,
    dec_early,
    dec_tile,
    dec_new,
    do_free,
    do_rel,
    do_colrun,
    do_retry,
    do_rerun,
    do_keep,
    do_diag,
    do_third,
    do_again,
    do_fatal,
    diag_narrow,
    wit_done,
    wit_transient,
    mirror_seen,
    mirror_fail,
    commit_cols,
    fmap_next
);
  parameter DCOLS = 32;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_rcv_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PCOLS = DCOLS + 3;
  localparam SPARE = PCOLS - 1;
  localparam STATE_BUS = MLD_SLOTS * MLD_RCV_SL_W;
  localparam TILE_BUS = MLD_SLOTS * MLD_TC_W;
  localparam COL_BUS = MLD_SLOTS * PCOLS;

  input [STATE_BUS-1:0] slot_state;
  input [TILE_BUS-1:0] slot_tile;
  input [MLD_SLOTS*MLD_ROLE_W-1:0] slot_spare_role;
  input [MLD_SLOTS*MLD_VC_W-1:0] slot_class;
  input [COL_BUS-1:0] slot_rfail;
  input [COL_BUS-1:0] slot_ofail;
  input [COL_BUS-1:0] slot_oeval;
  input [COL_BUS-1:0] slot_suspect;
  input [COL_BUS-1:0] slot_used;
  input [MLD_SLOTS-1:0] slot_vrd;
  input [MLD_SLOTS-1:0] slot_tend;
  input [MLD_SLOTS-1:0] slot_tend_ok;
  input [MLD_SLOTS-1:0] slot_tcnt;
  input [MLD_SLOTS-1:0] slot_tcnt_ok;
  input [MLD_SLOTS-1:0] slot_abort;
  input [MLD_SLOTS-1:0] slot_poison;
  input [MLD_SLOTS-1:0] slot_wit;
  input [MLD_SLOTS-1:0] slot_third;
  input [MLD_SLOTS-1:0] slot_plain;
  input [MLD_SLOTS-1:0] slot_colrun;
  input [PCOLS-1:0] fmap;
  input [PCOLS-1:0] prov;
  input [1:0] mirror_streak;
  input fsm_busy;
  input fsm_dead;
  input wit_own;
  output reg dec_valid;
  output reg [MLD_SLOT_W-1:0] dec_slot;
  output reg dec_early;
  output reg [MLD_TC_W-1:0] dec_tile;
  output reg [PCOLS-1:0] dec_new;
  output reg do_free;
  output reg do_rel;
  output reg do_colrun;
  output reg do_retry;
  output reg do_rerun;
  output reg do_keep;
  output reg do_diag;
  output reg do_third;
  output reg do_again;
  output reg do_fatal;
  output reg diag_narrow;
  output reg wit_done;
  output reg wit_transient;
  output reg mirror_seen;
  output reg mirror_fail;
  output reg [PCOLS-1:0] commit_cols;
  output reg [PCOLS-1:0] fmap_next;

  wire [PCOLS-1:0] excl = fmap | prov;

  integer s;

  // Count set bits in a pairwise tree, saturating at three
  function automatic [1:0] count_sat3;
    input [PCOLS-1:0] bits;
    reg [127:0] level;
    reg [2:0] sum;
    integer width;
    integer i;
    begin
      level = 128'd0;
      for (i = 0; i < PCOLS; i = i + 1) begin
        level[2*i+:2] = {1'b0, bits[i]};
      end
      for (width = 64; width > 1; width = width >> 1) begin
        for (i = 0; i < (width >> 1); i = i + 1) begin
          sum = {1'b0, level[4*i+:2]} + {1'b0, level[4*i+2+:2]};
          level[2*i+:2] = sum[2] ? 2'd3 : sum[1:0];
        end
        for (i = (width >> 1); i < width; i = i + 1) begin
          level[2*i+:2] = 2'd0;
        end
      end
      count_sat3 = level[1:0];
    end
  endfunction

  // Pick the tile to decide, one per cycle
  reg [MLD_SLOTS-1:0] done_vec;
  reg [MLD_SLOTS-1:0] needs_fsm;
  reg [MLD_SLOTS-1:0] early_vec;
  reg [1:0] att_s;
  reg early_room;
  reg [1:0] dec_att;
  reg dec_dead;
  reg dec_good;
  reg dec_located;
  reg dec_clean;
  reg [MLD_VC_W-1:0] dec_class;
  reg [MLD_VC_W-1:0] class_s;
  reg [PCOLS-1:0] slot_new;
  reg slot_good;
  reg [MLD_SLOTS-1:0] good_vec;
  reg [MLD_SLOTS-1:0] stale_wait;
  reg [MLD_SLOTS-1:0] diag_next;
  reg [MLD_SLOTS-1:0] diag_wait;
  reg [MLD_SLOTS-1:0] pend_wait;
  reg [MLD_SLOTS-1:0] own_wait;
  reg [MLD_SLOTS-1:0] hold;
  reg [PCOLS-1:0] pend_cols;
  reg dec_stale;
  reg dec_pend;
  reg dec_fail_stale;
  reg [PCOLS-1:0] dec_rfail;

  always @* begin
    early_room = 1'b0;
    for (s = 0; s < MLD_SLOTS; s = s + 1) begin
      if (slot_state[s*MLD_RCV_SL_W+:MLD_RCV_SL_W] == MLD_RCV_SL_FREE) begin
        early_room = 1'b1;
      end
    end
    for (s = 0; s < MLD_SLOTS; s = s + 1) begin
      class_s = slot_class[s*MLD_VC_W+:MLD_VC_W];
      att_s = slot_tile[s*MLD_TC_W+MLD_TC_ATT_LSB+:MLD_TC_ATT_W];
      slot_new = slot_rfail[s*PCOLS+:PCOLS] & ~excl;

      // Decide a failed run that will run again without its tile end and count
      // Its retry takes a free slot, because mld_vpu and mld_saf still hold the old run's state.
      early_vec[s] = early_room && !(slot_tend[s] && slot_tcnt[s]) && !slot_abort[s] &&
          !slot_poison[s] && !fsm_dead && (att_s != MLD_RCV_LAST_ATT) &&
          ((class_s == MLD_VC_LOCATED) || (class_s == MLD_VC_UNLOC)) &&
          !(slot_third[s] && ((slot_rfail[s*PCOLS+:PCOLS] & slot_suspect[s*PCOLS+:PCOLS]) !=
          {PCOLS{1'b0}})) &&
          (((class_s == MLD_VC_LOCATED) && (slot_new != {PCOLS{1'b0}})) || (att_s == 2'd0));
      done_vec[s] = (slot_state[s*MLD_RCV_SL_W+:MLD_RCV_SL_W] == MLD_RCV_SL_RUN) && slot_vrd[s] &&
          ((slot_tend[s] && slot_tcnt[s]) || early_vec[s]);
      slot_good = ((class_s == MLD_VC_PASS) || (class_s == MLD_VC_DATAEXC)) &&
          slot_tend_ok[s] && slot_tcnt_ok[s];
      good_vec[s] = slot_good;
      needs_fsm[s] = !slot_abort[s] && !slot_poison[s] && !slot_good &&
          (slot_tile[s*MLD_TC_W+MLD_TC_ATT_LSB+:MLD_TC_ATT_W] != MLD_RCV_LAST_ATT) &&
          (class_s == MLD_VC_LOCATED) && (slot_new != {PCOLS{1'b0}});

      // Hold a passing run that computed on a column under diagnosis
      stale_wait[s] = slot_good && !slot_wit[s] && ((slot_used[s*PCOLS+:PCOLS] & prov) != {PCOLS{1'b0}});

      // Hold a second run that failed on a column under diagnosis until its outcome is known
      diag_wait[s] = !slot_abort[s] && !slot_poison[s] && !slot_wit[s] &&
          (class_s == MLD_VC_LOCATED) && (att_s != 2'd0) && (att_s != MLD_RCV_LAST_ATT) &&
          ((slot_rfail[s*PCOLS+:PCOLS] & prov) != {PCOLS{1'b0}});

      // Hold every other failed run while an own-map witness run is out
      // Its retry would run on the suspects again, because they stay on the map.
      own_wait[s] = wit_own && !slot_abort[s] && !slot_poison[s] && !slot_wit[s] && !slot_good;

      // List the columns of located failures that will start a diagnosis
      diag_next[s] = (slot_state[s*MLD_RCV_SL_W+:MLD_RCV_SL_W] == MLD_RCV_SL_RUN) && slot_vrd[s] &&
          needs_fsm[s];
    end

    pend_cols = {PCOLS{1'b0}};
    for (s = 0; s < MLD_SLOTS; s = s + 1) begin
      if (diag_next[s]) begin
        pend_cols = pend_cols | (slot_rfail[s*PCOLS+:PCOLS] & ~excl);
      end
    end

    // Keep a passing run back while a failure on one of its columns is undecided
    // A witness run is still decided, because the failure may wait for the end of its diagnosis.
    for (s = 0; s < MLD_SLOTS; s = s + 1) begin
      pend_wait[s] = good_vec[s] && ((slot_used[s*PCOLS+:PCOLS] & pend_cols) != {PCOLS{1'b0}});
      hold[s] = (needs_fsm[s] && fsm_busy && !slot_wit[s]) ||
          ((stale_wait[s] || diag_wait[s] || own_wait[s]) && fsm_busy) || (pend_wait[s] && !slot_wit[s]);
    end

    dec_valid = 1'b0;
    dec_slot  = {MLD_SLOT_W{1'b0}};
    for (s = MLD_SLOTS - 1; s >= 0; s = s - 1) begin
      if (done_vec[s] && !hold[s]) begin
        dec_valid = 1'b1;
        dec_slot  = s[MLD_SLOT_W-1:0];
      end
    end
    dec_early = dec_valid && !(slot_tend[dec_slot] && slot_tcnt[dec_slot]);
    dec_tile = slot_tile[dec_slot*MLD_TC_W+:MLD_TC_W];
    dec_att = dec_tile[MLD_TC_ATT_LSB+:MLD_TC_ATT_W];
    dec_class = slot_class[dec_slot*MLD_VC_W+:MLD_VC_W];
    dec_dead = slot_abort[dec_slot] || slot_poison[dec_slot] || fsm_dead;
    dec_good = ((dec_class == MLD_VC_PASS) || (dec_class == MLD_VC_DATAEXC)) &&
        slot_tend_ok[dec_slot] && slot_tcnt_ok[dec_slot];
    dec_located = (dec_class == MLD_VC_LOCATED);
    dec_clean = (dec_class == MLD_VC_PASS) && slot_tend_ok[dec_slot] && slot_tcnt_ok[dec_slot];
    dec_new = slot_rfail[dec_slot*PCOLS+:PCOLS] & ~excl;
    dec_stale = (slot_used[dec_slot*PCOLS+:PCOLS] & fmap) != {PCOLS{1'b0}};
    dec_pend = (slot_used[dec_slot*PCOLS+:PCOLS] & pend_cols) != {PCOLS{1'b0}};
    dec_rfail = slot_rfail[dec_slot*PCOLS+:PCOLS];
    dec_fail_stale = dec_located && ((dec_rfail & fmap) != {PCOLS{1'b0}}) &&
        ((dec_rfail & ~fmap) == {PCOLS{1'b0}});
  end

  // Weigh witness and mirror evidence
  reg third_done;
  reg plain_done;
  reg own_done;
  reg own_all;
  reg dec_pass;
  reg third_again;
  reg third_new;
  reg [PCOLS-1:0] perm_cols;
  reg [PCOLS-1:0] dec_ofail;
  reg [PCOLS-1:0] dec_oeval;

  always @* begin
    dec_ofail = slot_ofail[dec_slot*PCOLS+:PCOLS];
    dec_oeval = slot_oeval[dec_slot*PCOLS+:PCOLS];
    wit_done = dec_valid && slot_wit[dec_slot];
    third_done = dec_valid && slot_third[dec_slot];
    plain_done = dec_valid && slot_plain[dec_slot];
    own_done = wit_done && wit_own;

    // Judge an own-map witness run on the role checks of its suspects
    // A data exception left some of those checks unevaluated, so it condemns every suspect.
    own_all = !dec_located && !dec_clean;
    dec_pass = dec_good && !(own_done && !dec_clean);

    // Treat a witness whose check could not be evaluated as failing
    // A plain retry of an unlocated failure that passes was a transient as well.
    if (own_done) begin
      perm_cols = prov & (own_all ? {PCOLS{1'b1}} : slot_rfail[dec_slot*PCOLS+:PCOLS]);
    end else begin
      perm_cols = prov & (dec_ofail | ~dec_oeval);
    end
    wit_transient = (wit_done && ((prov & ~perm_cols) != {PCOLS{1'b0}})) ||
        ((third_done || plain_done) && dec_good && !dec_dead);

    // Condemn the spare after mirror failures on consecutive tiles
    mirror_seen = dec_valid && (slot_spare_role[dec_slot*MLD_ROLE_W+:MLD_ROLE_W] == MLD_ROLE_MIR) &&
        dec_oeval[SPARE];
    mirror_fail = mirror_seen && dec_ofail[SPARE];

    commit_cols = {PCOLS{1'b0}};
    if (wit_done) begin
      commit_cols = perm_cols;
    end
    if (mirror_fail && (mirror_streak == MLD_RCV_MIRROR_LIMIT - 2'd1)) begin
      commit_cols[SPARE] = 1'b1;
    end
    fmap_next = fmap | commit_cols;

    // Check whether new columns would leave too few for the map
    third_again = (slot_rfail[dec_slot*PCOLS+:PCOLS] & slot_suspect[dec_slot*PCOLS+:PCOLS]) !=
        {PCOLS{1'b0}};
    third_new = (count_sat3(fmap_next | dec_new) == 2'd3);
    diag_narrow = (count_sat3(fmap_next | dec_new) == 2'd2);
  end

  // Decide release, retry, diagnosis or fatal
  always @* begin
    do_free = 1'b0;
    do_rel = 1'b0;
    do_colrun = 1'b0;
    do_retry = 1'b0;
    do_rerun = 1'b0;
    do_keep = 1'b0;
    do_diag = 1'b0;
    do_third = 1'b0;
    do_again = 1'b0;
    do_fatal = 1'b0;
    if (dec_valid) begin
      if (dec_dead) begin
        do_free = 1'b1;
      end else if (dec_pass && dec_pend) begin
        do_keep = 1'b1;
      end else if (dec_pass && dec_stale) begin
        do_rerun = 1'b1;
      end else if (dec_pass) begin
        do_colrun = slot_colrun[dec_slot];
        do_rel = !slot_colrun[dec_slot];
      end else if (own_done && !(dec_located && (dec_new != {PCOLS{1'b0}}))) begin
        do_again = 1'b1;
      end else if (dec_att == MLD_RCV_LAST_ATT) begin
        do_fatal = 1'b1;
      end else if (third_done && third_again) begin
        do_fatal = 1'b1;
      end else if (dec_fail_stale && (dec_att != 2'd0)) begin
        do_rerun = 1'b1;
      end else if (dec_located && (dec_new != {PCOLS{1'b0}}) && third_new) begin
        do_third = 1'b1;
      end else if (dec_located && (dec_new != {PCOLS{1'b0}})) begin
        do_diag = 1'b1;
      end else if (dec_att == 2'd0) begin
        do_retry = 1'b1;
      end else begin
        do_fatal = 1'b1;
      end
    end
  end

endmodule
