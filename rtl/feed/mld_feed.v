// Operand feed

module mld_feed (
    clk,
    rst_n,
    rcv_iss_valid,
    feed_iss_ready,
    rcv_iss_slot,
    rcv_iss_tile,
    rcv_iss_role,
    rcv_iss_sel,
    cmd_a_slices,
    cmd_b_slices,
    cmd_ccfg,
    feed_act_req_valid,
    spm_act_req_ready,
    feed_act_req_addr,
    spm_act_rsp_valid,
    spm_act_rsp_data,
    spm_act_rsp_poison,
    feed_wgt_req_valid,
    spm_wgt_req_ready,
    feed_wgt_req_addr,
    spm_wgt_rsp_valid,
    spm_wgt_rsp_data,
    spm_wgt_rsp_poison,
    vpu_credit,
    feed_act,
    feed_row_valid,
    feed_row_tag,
    feed_wld_valid,
    feed_wld_k,
    feed_wld_buf,
    feed_wld_int,
    feed_wld_narrow,
    feed_wld_wide,
    feed_wld_sel,
    feed_poison_valid,
    feed_poison_slot,
    feed_poison_addr,
    feed_seq_state,
    feed_cse_wrow_valid,
    feed_cse_wrow,
    feed_cse_wrow_int,
    feed_cse_wrow_first,
    feed_cse_wrow_last,
    feed_cse_wrow_slot,
    feed_cse_arow_valid,
    feed_cse_arow,
    feed_cse_arow_int,
    feed_cse_arow_first,
    feed_cse_arow_last,
    feed_cse_arow_chk,
    feed_cse_arow_tend,
    cse_wrow_ready,
    cse_wide_valid,
    cse_wide,
    cse_chk_valid,
    cse_chk_row,
    feed_win_valid,
    vpu_win_ready,
    feed_win_slot,
    feed_win_kind,
    feed_win_tap,
    feed_win_plast,
    feed_win_rlast,
    feed_win_tlast,
    feed_win_data,
    feed_win_par,
    feed_cse_win_valid,
    feed_cse_win_data,
    feed_cse_win_tap,
    feed_cse_win_phase,
    feed_cse_win_fresh,
    feed_cse_win_last,
    feed_cse_win_int,
    feed_cse_win_rtap,
    feed_cse_win_rabs,
    cse_win_ready,
    cse_win_sum,
    feed_row_valid_dup,
    feed_seq_tap,
    feed_win_valid_dup,
    feed_wld_valid_dup,
    feed_poison_valid_dup,
    feed_act_req_valid_dup,
    feed_wgt_req_valid_dup,
    feed_cse_win_valid_dup
);
  parameter ROWS = 32;
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;
  parameter L = 3;

  `include "mld_defs.vh"
  `include "mld_feed_defs.vh"

  localparam PCOLS = DCOLS + 3;

  input clk;
  input rst_n;
  input rcv_iss_valid;
  output feed_iss_ready;
  input [MLD_SLOT_W-1:0] rcv_iss_slot;
  input [MLD_TC_W-1:0] rcv_iss_tile;
  // Roles are used downstream; the feed needs only the weight remap
  /* verilator lint_off UNUSEDSIGNAL */
  input [PCOLS*MLD_ROLE_W-1:0] rcv_iss_role;
  /* verilator lint_on UNUSEDSIGNAL */
  input [PCOLS*MLD_SEL_W-1:0] rcv_iss_sel;
  input [4*8-1:0] cmd_a_slices;
  input [8*8-1:0] cmd_b_slices;
  input [2*MLD_CCFG_W-1:0] cmd_ccfg;
  output feed_act_req_valid;
  input spm_act_req_ready;
  output [MLD_FEED_AW-1:0] feed_act_req_addr;
  input spm_act_rsp_valid;
  input [511:0] spm_act_rsp_data;
  input [15:0] spm_act_rsp_poison;
  output feed_wgt_req_valid;
  input spm_wgt_req_ready;
  output [MLD_FEED_AW-1:0] feed_wgt_req_addr;
  input spm_wgt_rsp_valid;
  input [511:0] spm_wgt_rsp_data;
  input [15:0] spm_wgt_rsp_poison;
  input vpu_credit;
  output [ROWS*MLD_ACT_W-1:0] feed_act;
  output feed_row_valid;
  output [MLD_RT_W-1:0] feed_row_tag;
  output feed_wld_valid;
  output [MLD_FEED_KI_W-1:0] feed_wld_k;
  output feed_wld_buf;
  output feed_wld_int;
  output [DCOLS*MLD_OP_W-1:0] feed_wld_narrow;
  output [2*MLD_WOP_W-1:0] feed_wld_wide;
  output [PCOLS*MLD_SEL_W-1:0] feed_wld_sel;
  output reg feed_poison_valid;
  output reg [MLD_SLOT_W-1:0] feed_poison_slot;
  output reg [MLD_FEED_AW-1:0] feed_poison_addr;
  output [MLD_FEED_ST_W-1:0] feed_seq_state;
  output feed_cse_wrow_valid;
  output [DCOLS*MLD_OP_W-1:0] feed_cse_wrow;
  output feed_cse_wrow_int;
  output feed_cse_wrow_first;
  output feed_cse_wrow_last;
  output [MLD_SLOT_W-1:0] feed_cse_wrow_slot;
  output feed_cse_arow_valid;
  output [ROWS*MLD_OP_W-1:0] feed_cse_arow;
  output feed_cse_arow_int;
  output feed_cse_arow_first;
  output feed_cse_arow_last;
  output feed_cse_arow_chk;
  output feed_cse_arow_tend;
  input cse_wrow_ready;
  input cse_wide_valid;
  input [2*MLD_WOP_W-1:0] cse_wide;
  input cse_chk_valid;
  input [MLD_FEED_NCHK*ROWS*MLD_OP_W-1:0] cse_chk_row;
  output feed_win_valid;
  input vpu_win_ready;
  output [MLD_SLOT_W-1:0] feed_win_slot;
  output [MLD_WK_W-1:0] feed_win_kind;
  output [MLD_WTAP_W-1:0] feed_win_tap;
  output feed_win_plast;
  output feed_win_rlast;
  output feed_win_tlast;
  output [DCOLS*MLD_WOP_W-1:0] feed_win_data;
  output [DCOLS-1:0] feed_win_par;
  output feed_cse_win_valid;
  output [DCOLS*MLD_OP_W-1:0] feed_cse_win_data;
  output [MLD_WTAP_W-1:0] feed_cse_win_tap;
  output [1:0] feed_cse_win_phase;
  output feed_cse_win_fresh;
  output feed_cse_win_last;
  output feed_cse_win_int;
  output [MLD_WTAP_W-1:0] feed_cse_win_rtap;
  output feed_cse_win_rabs;
  input cse_win_ready;
  input [DCOLS*MLD_WOP_W-1:0] cse_win_sum;
  output feed_row_valid_dup;
  output [MLD_TC_W+MLD_SLOT_W+2*MLD_CCFG_W+98:0] feed_seq_tap;
  output feed_win_valid_dup;
  output feed_wld_valid_dup;
  output feed_poison_valid_dup;
  output feed_act_req_valid_dup;
  output feed_wgt_req_valid_dup;
  output feed_cse_win_valid_dup;

  // Capture the weight remap with the tile
  reg [PCOLS*MLD_SEL_W-1:0] sel_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_q <= {PCOLS * MLD_SEL_W{1'b0}};
    end else if (rcv_iss_valid && feed_iss_ready) begin
      sel_q <= rcv_iss_sel;
    end
  end

  // ---------------------------------------------------------------------
  // Window tiles

  // Steer window tiles away from the pass sequencer
  wire window_tile = (rcv_iss_tile[MLD_TC_OPK_LSB+:MLD_TC_OPK_W] == MLD_OPK_DW)
                     || (rcv_iss_tile[MLD_TC_OPK_LSB+:MLD_TC_OPK_W] == MLD_OPK_POOL);
  wire array_iss_valid = rcv_iss_valid && !window_tile;
  wire array_iss_ready;
  wire win_iss_ready;
  assign feed_iss_ready = window_tile ? win_iss_ready : array_iss_ready;

  // Share the activation port, array rows first
  wire row_req_valid;
  wire row_req_ready;
  wire [MLD_FEED_AW-1:0] row_req_addr;
  wire row_rsp_valid;
  wire win_req_valid;
  wire win_req_ready;
  wire [MLD_FEED_AW-1:0] win_req_addr;
  wire win_rsp_valid;
  wire win_poison_valid;
  wire [MLD_SLOT_W-1:0] win_poison_slot;
  wire [MLD_FEED_AW-1:0] win_poison_addr;

  assign feed_act_req_valid = row_req_valid || win_req_valid;
  assign feed_act_req_addr = row_req_valid ? row_req_addr : win_req_addr;
  assign row_req_ready = spm_act_req_ready;
  assign win_req_ready = spm_act_req_ready && !row_req_valid;

  // Duplicate for mld_saf, a separate OR of the requester copies
  wire row_req_valid_dup;
  wire win_req_valid_dup;
  (* keep *)
  wire act_req_valid_dup_n = !(row_req_valid_dup || win_req_valid_dup);
  assign feed_act_req_valid_dup = !act_req_valid_dup_n;

  // Return each response to the reader that asked, in request order
  wire owner_push = feed_act_req_valid && spm_act_req_ready;
  // Queue status used only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire owner_in_ready;
  wire owner_valid;
  wire [$clog2(2*MLD_FEED_RDQ+1)-1:0] owner_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire owner_window;

  mld_fifo #(
      .WIDTH(1),
      .DEPTH(2 * MLD_FEED_RDQ)
  ) u_owner (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(owner_push),
      .in_ready(owner_in_ready),
      .in_data(!row_req_valid),
      .out_valid(owner_valid),
      .out_ready(spm_act_rsp_valid),
      .out_data(owner_window),
      .count(owner_count)
  );

  assign row_rsp_valid = spm_act_rsp_valid && !owner_window;
  assign win_rsp_valid = spm_act_rsp_valid && owner_window;

  mld_feed_win #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB),
      .L(L)
  ) u_win (
      .clk(clk),
      .rst_n(rst_n),
      .iss_valid(rcv_iss_valid && window_tile),
      .iss_ready(win_iss_ready),
      .iss_slot(rcv_iss_slot),
      .iss_tile(rcv_iss_tile),
      .cmd_ccfg(cmd_ccfg),
      .cmd_a_slices(cmd_a_slices),
      .req_valid(win_req_valid),
      .req_ready(win_req_ready),
      .req_addr(win_req_addr),
      .rsp_valid(win_rsp_valid),
      .rsp_data(spm_act_rsp_data),
      .rsp_poison(spm_act_rsp_poison),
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
      .cse_win_sum(cse_win_sum),
      .poison_valid(win_poison_valid),
      .poison_slot(win_poison_slot),
      .poison_addr(win_poison_addr),
      .feed_win_valid_dup(feed_win_valid_dup),
      .req_valid_dup(win_req_valid_dup),
      .feed_cse_win_valid_dup(feed_cse_win_valid_dup)
  );

  // Poison reports of the array rows
  wire row_poison_valid;
  wire [MLD_SLOT_W-1:0] row_poison_slot;
  wire [MLD_FEED_AW-1:0] row_poison_addr;

  // ---------------------------------------------------------------------
  // Array tiles

  // Sequence passes
  wire launch_valid;
  wire launch_ready;
  wire [MLD_FEED_PD_W-1:0] launch_pass;
  wire pass_done;

  mld_feed_seq #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB),
      .L(L)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .rcv_iss_valid(array_iss_valid),
      .feed_iss_ready(array_iss_ready),
      .rcv_iss_slot(rcv_iss_slot),
      .rcv_iss_tile(rcv_iss_tile),
      .cmd_a_slices(cmd_a_slices),
      .cmd_b_slices(cmd_b_slices),
      .cmd_ccfg(cmd_ccfg),
      .launch_ready(launch_ready),
      .pass_done(pass_done),
      .launch_valid(launch_valid),
      .launch_pass(launch_pass),
      .seq_state(feed_seq_state)
  );

  // Load weights
  wire pass_push_valid;
  wire [MLD_FEED_PD_W-1:0] pass_push_word;
  wire pass_loaded;
  wire wgt_poison_valid;
  wire [MLD_SLOT_W-1:0] wgt_poison_slot;
  wire [MLD_FEED_AW-1:0] wgt_poison_addr;

  mld_feed_wld #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB),
      .L(L)
  ) u_wld (
      .clk(clk),
      .rst_n(rst_n),
      .launch_valid(launch_valid),
      .launch_ready(launch_ready),
      .launch_pass(launch_pass),
      .launch_sel(sel_q),
      .feed_wgt_req_valid(feed_wgt_req_valid),
      .spm_wgt_req_ready(spm_wgt_req_ready),
      .feed_wgt_req_addr(feed_wgt_req_addr),
      .spm_wgt_rsp_valid(spm_wgt_rsp_valid),
      .spm_wgt_rsp_data(spm_wgt_rsp_data),
      .spm_wgt_rsp_poison(spm_wgt_rsp_poison),
      .feed_cse_wrow_valid(feed_cse_wrow_valid),
      .feed_cse_wrow(feed_cse_wrow),
      .feed_cse_wrow_int(feed_cse_wrow_int),
      .feed_cse_wrow_first(feed_cse_wrow_first),
      .feed_cse_wrow_last(feed_cse_wrow_last),
      .feed_cse_wrow_slot(feed_cse_wrow_slot),
      .cse_wrow_ready(cse_wrow_ready),
      .cse_wide_valid(cse_wide_valid),
      .cse_wide(cse_wide),
      .feed_wld_valid(feed_wld_valid),
      .feed_wld_k(feed_wld_k),
      .feed_wld_buf(feed_wld_buf),
      .feed_wld_int(feed_wld_int),
      .feed_wld_narrow(feed_wld_narrow),
      .feed_wld_wide(feed_wld_wide),
      .feed_wld_sel(feed_wld_sel),
      .pass_push_valid(pass_push_valid),
      .pass_push_word(pass_push_word),
      .pass_loaded(pass_loaded),
      .pass_done(pass_done),
      .poison_valid(wgt_poison_valid),
      .poison_slot(wgt_poison_slot),
      .poison_addr(wgt_poison_addr),
      .feed_wld_valid_dup(feed_wld_valid_dup),
      .feed_wgt_req_valid_dup(feed_wgt_req_valid_dup)
  );

  // Issue rows
  mld_feed_row #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB),
      .L(L)
  ) u_row (
      .clk(clk),
      .rst_n(rst_n),
      .pass_push_valid(pass_push_valid),
      .pass_push_word(pass_push_word),
      .pass_loaded(pass_loaded),
      .feed_act_req_valid(row_req_valid),
      .spm_act_req_ready(row_req_ready),
      .feed_act_req_addr(row_req_addr),
      .spm_act_rsp_valid(row_rsp_valid),
      .spm_act_rsp_data(spm_act_rsp_data),
      .spm_act_rsp_poison(spm_act_rsp_poison),
      .vpu_credit(vpu_credit),
      .cse_chk_valid(cse_chk_valid),
      .cse_chk_row(cse_chk_row),
      .feed_act(feed_act),
      .feed_row_valid(feed_row_valid),
      .feed_row_tag(feed_row_tag),
      .feed_cse_arow_valid(feed_cse_arow_valid),
      .feed_cse_arow(feed_cse_arow),
      .feed_cse_arow_int(feed_cse_arow_int),
      .feed_cse_arow_first(feed_cse_arow_first),
      .feed_cse_arow_last(feed_cse_arow_last),
      .feed_cse_arow_chk(feed_cse_arow_chk),
      .feed_cse_arow_tend(feed_cse_arow_tend),
      .pass_done(pass_done),
      .poison_valid(row_poison_valid),
      .poison_slot(row_poison_slot),
      .poison_addr(row_poison_addr),
      .feed_row_valid_dup(feed_row_valid_dup),
      .feed_act_req_valid_dup(row_req_valid_dup)
  );

  // Merge poison reports by slot
  //
  // Reports of one slot that wait together leave as one report with the first address, because the
  // slot is poisoned either way. The rotating pick bounds the wait to MLD_SLOTS - 1 cycles.
  reg [MLD_SLOTS-1:0] poison_wait_q;
  reg [MLD_FEED_AW-1:0] poison_wait_addr_q[0:MLD_SLOTS-1];
  reg [MLD_SLOT_W-1:0] poison_next_q;
  reg [MLD_SLOTS-1:0] poison_open;
  reg [MLD_FEED_AW-1:0] poison_addr[0:MLD_SLOTS-1];
  integer ps;
  integer pr;

  // Collect this cycle's reports, array rows first
  always @(*) begin
    for (ps = 0; ps < MLD_SLOTS; ps = ps + 1) begin
      poison_open[ps] = poison_wait_q[ps];
      poison_addr[ps] = poison_wait_addr_q[ps];
      if (!poison_wait_q[ps]) begin
        if (row_poison_valid && (row_poison_slot == ps[MLD_SLOT_W-1:0])) begin
          poison_open[ps] = 1'b1;
          poison_addr[ps] = row_poison_addr;
        end else if (win_poison_valid && (win_poison_slot == ps[MLD_SLOT_W-1:0])) begin
          poison_open[ps] = 1'b1;
          poison_addr[ps] = win_poison_addr;
        end else if (wgt_poison_valid && (wgt_poison_slot == ps[MLD_SLOT_W-1:0])) begin
          poison_open[ps] = 1'b1;
          poison_addr[ps] = wgt_poison_addr;
        end
      end
    end
  end

  // Pick one slot, starting after the last one sent
  reg poison_pick_any;
  reg [MLD_SLOT_W-1:0] poison_pick;
  reg [MLD_SLOT_W-1:0] poison_candidate;
  integer poison_offset;
  always @(*) begin
    poison_pick_any = 1'b0;
    poison_pick = {MLD_SLOT_W{1'b0}};
    for (poison_offset = MLD_SLOTS - 1; poison_offset >= 0; poison_offset = poison_offset - 1) begin
      poison_candidate = poison_next_q + poison_offset[MLD_SLOT_W-1:0];
      if (poison_open[poison_candidate]) begin
        poison_pick_any = 1'b1;
        poison_pick = poison_candidate;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_poison_valid <= 1'b0;
      feed_poison_slot <= {MLD_SLOT_W{1'b0}};
      feed_poison_addr <= {MLD_FEED_AW{1'b0}};
      poison_wait_q <= {MLD_SLOTS{1'b0}};
      poison_next_q <= {MLD_SLOT_W{1'b0}};
      for (pr = 0; pr < MLD_SLOTS; pr = pr + 1) begin
        poison_wait_addr_q[pr] <= {MLD_FEED_AW{1'b0}};
      end
    end else begin
      feed_poison_valid <= poison_pick_any;
      if (poison_pick_any) begin
        feed_poison_slot <= poison_pick;
        feed_poison_addr <= poison_addr[poison_pick];
        poison_next_q <= poison_pick + 1'b1;
      end
      for (pr = 0; pr < MLD_SLOTS; pr = pr + 1) begin
        poison_wait_q[pr] <= poison_open[pr] &&
            !(poison_pick_any && (poison_pick == pr[MLD_SLOT_W-1:0]));
        poison_wait_addr_q[pr] <= poison_addr[pr];
      end
    end
  end

  // Sequencer inputs for the mld_saf shadow
  assign feed_seq_tap = {
    array_iss_valid,
    rcv_iss_slot,
    rcv_iss_tile,
    cmd_a_slices,
    cmd_b_slices,
    launch_ready,
    pass_done,
    cmd_ccfg
  };

  // Duplicate poison valid for mld_saf
  // Keep the duplicate inverted, because synthesis merges two flops with the same input and reset.
  (* keep *)
  reg poison_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_valid_dup_n_q <= 1'b1;
    end else begin
      poison_valid_dup_n_q <= !poison_pick_any;
    end
  end

  assign feed_poison_valid_dup = !poison_valid_dup_n_q;

endmodule
