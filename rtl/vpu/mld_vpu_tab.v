// Post-processor tile table

module mld_vpu_tab (
    clk,
    rst_n,
    tab_iss_valid,
    tab_iss_slot,
    tab_iss_intm,
    tab_iss_relu,
    tab_iss_clip,
    tab_iss_two,
    tab_iss_place,
    tab_iss_ncols,
    tab_iss_mrows,
    tab_iss_sbase,
    tab_iss_rbase,
    tab_iss_ofmt,
    tab_iss_zp,
    tab_iss_clo,
    tab_iss_chi,
    tab_iss_dump,
    tab_iss_pool,
    tab_iss_avg,
    tab_iss_wcheck,
    tab_iss_res,
    tab_iss_streamed,
    tab_iss_kappa,
    tab_iss_nterm,
    tab_check_fail,
    tab_check_slot,
    tab_check_lane,
    tab_mac_fail,
    tab_mac_slot,
    tab_mac_lane,
    tab_chk_done,
    tab_chk_fail,
    tab_chk_dexc,
    tab_chk_slot,
    tab_chk_lane,
    tab_par_fail,
    tab_par_slot,
    tab_par_lane,
    tab_par_tlast,
    tab_win_row,
    tab_win_slot,
    tab_wr_made,
    tab_wr_made_slot,
    tab_dump_lost,
    tab_dump_lost_slot,
    tab_wr_accepted,
    tab_wr_acc_slot,
    tab_wr_acc_dump,
    tab_wr_acc_row_end,
    tab_poison,
    tab_active,
    tab_intm,
    tab_relu,
    tab_clip,
    tab_two,
    tab_pool,
    tab_avg,
    tab_wcheck,
    tab_res,
    tab_place,
    tab_ncols,
    tab_mrows,
    tab_sbase,
    tab_rbase,
    tab_ofmt,
    tab_zp,
    tab_clo,
    tab_chi,
    tab_kappa,
    tab_nterm,
    vpu_tend_valid,
    vpu_tend_slot,
    vpu_tend_lane_ok,
    vpu_tend_wcount,
    vpu_tend_wacc,
    vpu_tend_poison,
    vpu_tend_lane,
    vpu_tend_dexc,
    vpu_tend_valid_dup,
    vpu_tend_tap,
    vpu_tend_state
);
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_vpu_lane.vh"
  `include "mld_chk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPAW = $clog2(SPM_KIB * 1024);
  localparam LANE_LOG = $clog2(DCOLS);

  input clk;
  input rst_n;
  input tab_iss_valid;
  input [MLD_SLOT_W-1:0] tab_iss_slot;
  input tab_iss_intm;
  input tab_iss_relu;
  input tab_iss_clip;
  input tab_iss_two;
  input [4:0] tab_iss_place;
  input [MLD_TC_NCOLS_W-1:0] tab_iss_ncols;
  input [8:0] tab_iss_mrows;
  input [SPAW-1:0] tab_iss_sbase;
  input [SPAW-1:0] tab_iss_rbase;
  input [2:0] tab_iss_ofmt;
  input [7:0] tab_iss_zp;
  input [7:0] tab_iss_clo;
  input [7:0] tab_iss_chi;
  input [15:0] tab_iss_dump;
  input tab_iss_pool;
  input tab_iss_avg;
  input tab_iss_wcheck;
  input tab_iss_res;
  input tab_iss_streamed;
  input [MLD_CHK_KAPPA_W-1:0] tab_iss_kappa;
  input [MLD_CHK_NTERM_W-1:0] tab_iss_nterm;
  input tab_check_fail;
  input [MLD_SLOT_W-1:0] tab_check_slot;
  input [LANE_LOG-1:0] tab_check_lane;
  input tab_mac_fail;
  input [MLD_SLOT_W-1:0] tab_mac_slot;
  input [LANE_LOG-1:0] tab_mac_lane;
  input tab_chk_done;
  input tab_chk_fail;
  input tab_chk_dexc;
  input [MLD_SLOT_W-1:0] tab_chk_slot;
  input [7:0] tab_chk_lane;
  input tab_par_fail;
  input [MLD_SLOT_W-1:0] tab_par_slot;
  input [7:0] tab_par_lane;
  input tab_par_tlast;
  input tab_win_row;
  input [MLD_SLOT_W-1:0] tab_win_slot;
  input tab_wr_made;
  input [MLD_SLOT_W-1:0] tab_wr_made_slot;
  input tab_dump_lost;
  input [MLD_SLOT_W-1:0] tab_dump_lost_slot;
  input tab_wr_accepted;
  input [MLD_SLOT_W-1:0] tab_wr_acc_slot;
  input tab_wr_acc_dump;
  input tab_wr_acc_row_end;
  input [MLD_SLOTS-1:0] tab_poison;
  output [MLD_SLOTS-1:0] tab_active;
  output [MLD_SLOTS-1:0] tab_intm;
  output [MLD_SLOTS-1:0] tab_relu;
  output [MLD_SLOTS-1:0] tab_clip;
  output [MLD_SLOTS-1:0] tab_two;
  output [MLD_SLOTS-1:0] tab_pool;
  output [MLD_SLOTS-1:0] tab_avg;
  output [MLD_SLOTS-1:0] tab_wcheck;
  output [MLD_SLOTS-1:0] tab_res;
  output [MLD_SLOTS*5-1:0] tab_place;
  output [MLD_SLOTS*MLD_TC_NCOLS_W-1:0] tab_ncols;
  output [MLD_SLOTS*9-1:0] tab_mrows;
  output [MLD_SLOTS*SPAW-1:0] tab_sbase;
  output [MLD_SLOTS*SPAW-1:0] tab_rbase;
  output [MLD_SLOTS*3-1:0] tab_ofmt;
  output [MLD_SLOTS*8-1:0] tab_zp;
  output [MLD_SLOTS*8-1:0] tab_clo;
  output [MLD_SLOTS*8-1:0] tab_chi;
  output [MLD_SLOTS*MLD_CHK_KAPPA_W-1:0] tab_kappa;
  output [MLD_SLOTS*MLD_CHK_NTERM_W-1:0] tab_nterm;
  output vpu_tend_valid;
  output [MLD_SLOT_W-1:0] vpu_tend_slot;
  output vpu_tend_lane_ok;
  output [15:0] vpu_tend_wcount;
  output vpu_tend_wacc;
  output vpu_tend_poison;
  output [7:0] vpu_tend_lane;
  output vpu_tend_dexc;
  output vpu_tend_valid_dup;
  output [MLD_TEND_TAP_W-1:0] vpu_tend_tap;
  output [MLD_TEND_STATE_W-1:0] vpu_tend_state;

  integer s0;
  integer s1;

  // Tile table, captured on the issue handshake
  reg [MLD_SLOTS-1:0] sl_active_q;
  reg [MLD_SLOTS-1:0] sl_sent_q;
  reg [MLD_SLOTS-1:0] sl_lane_ok_q;
  reg [MLD_SLOTS-1:0] sl_intm_q;
  reg [MLD_SLOTS-1:0] sl_relu_q;
  reg [MLD_SLOTS-1:0] sl_clip_q;
  reg [MLD_SLOTS-1:0] sl_two_q;
  reg [MLD_SLOTS-1:0] sl_lost_q;
  reg [4:0] sl_place_q[0:MLD_SLOTS-1];
  reg [MLD_TC_NCOLS_W-1:0] sl_ncols_q[0:MLD_SLOTS-1];
  reg [8:0] sl_mrows_q[0:MLD_SLOTS-1];
  reg [SPAW-1:0] sl_sbase_q[0:MLD_SLOTS-1];
  reg [SPAW-1:0] sl_rbase_q[0:MLD_SLOTS-1];
  reg [2:0] sl_ofmt_q[0:MLD_SLOTS-1];
  reg [7:0] sl_zp_q[0:MLD_SLOTS-1];
  reg [7:0] sl_clo_q[0:MLD_SLOTS-1];
  reg [7:0] sl_chi_q[0:MLD_SLOTS-1];
  reg [15:0] sl_dump_q[0:MLD_SLOTS-1];
  reg [8:0] sl_rows_done_q[0:MLD_SLOTS-1];
  reg [15:0] sl_dump_done_q[0:MLD_SLOTS-1];
  reg [15:0] sl_wr_gen_q[0:MLD_SLOTS-1];
  reg [15:0] sl_wr_acc_q[0:MLD_SLOTS-1];
  reg [MLD_SLOTS-1:0] sl_pool_q;
  reg [MLD_SLOTS-1:0] sl_avg_q;
  reg [MLD_SLOTS-1:0] sl_wcheck_q;
  reg [MLD_SLOTS-1:0] sl_res_q;
  reg [MLD_SLOTS-1:0] sl_streamed_q;
  reg [MLD_SLOTS-1:0] sl_dexc_q;
  reg [7:0] sl_fail_lane_q[0:MLD_SLOTS-1];
  reg [8:0] sl_checks_q[0:MLD_SLOTS-1];
  reg [MLD_CHK_KAPPA_W-1:0] sl_kappa_q[0:MLD_SLOTS-1];
  reg [MLD_CHK_NTERM_W-1:0] sl_nterm_q[0:MLD_SLOTS-1];

  // Flatten the table for the pipelines
  assign tab_active = sl_active_q;
  assign tab_intm   = sl_intm_q;
  assign tab_relu   = sl_relu_q;
  assign tab_clip   = sl_clip_q;
  assign tab_two    = sl_two_q;
  assign tab_pool   = sl_pool_q;
  assign tab_avg    = sl_avg_q;
  assign tab_wcheck = sl_wcheck_q;
  assign tab_res    = sl_res_q;

  genvar g;
  generate
    for (g = 0; g < MLD_SLOTS; g = g + 1) begin : g_flat
      assign tab_place[g*5+:5] = sl_place_q[g];
      assign tab_ncols[g*MLD_TC_NCOLS_W+:MLD_TC_NCOLS_W] = sl_ncols_q[g];
      assign tab_mrows[g*9+:9] = sl_mrows_q[g];
      assign tab_sbase[g*SPAW+:SPAW] = sl_sbase_q[g];
      assign tab_rbase[g*SPAW+:SPAW] = sl_rbase_q[g];
      assign tab_ofmt[g*3+:3] = sl_ofmt_q[g];
      assign tab_zp[g*8+:8] = sl_zp_q[g];
      assign tab_clo[g*8+:8] = sl_clo_q[g];
      assign tab_chi[g*8+:8] = sl_chi_q[g];
      assign tab_kappa[g*MLD_CHK_KAPPA_W+:MLD_CHK_KAPPA_W] = sl_kappa_q[g];
      assign tab_nterm[g*MLD_CHK_NTERM_W+:MLD_CHK_NTERM_W] = sl_nterm_q[g];
    end
  endgenerate

  // Pick a finished tile for its tile-end record
  reg tend_any;
  reg [MLD_SLOT_W-1:0] tend_pick;
  always @* begin
    tend_any  = 1'b0;
    tend_pick = {MLD_SLOT_W{1'b0}};
    for (s0 = MLD_SLOTS - 1; s0 >= 0; s0 = s0 - 1) begin
      if (sl_active_q[s0] && !sl_sent_q[s0] && (sl_rows_done_q[s0] == sl_mrows_q[s0]) &&
          (sl_dump_done_q[s0] == sl_dump_q[s0]) && sl_streamed_q[s0] && (sl_checks_q[s0] == 9'd0)) begin
        tend_any  = 1'b1;
        tend_pick = s0[MLD_SLOT_W-1:0];
      end
    end
  end

  reg tend_valid_q;
  reg [MLD_SLOT_W-1:0] tend_slot_q;
  reg tend_lane_ok_q;
  reg [15:0] tend_wcount_q;
  reg tend_wacc_q;
  reg tend_poison_q;
  reg [7:0] tend_lane_q;
  reg tend_dexc_q;

  // Rows whose identity check starts or ends this cycle
  reg [MLD_SLOTS-1:0] check_add;
  reg [MLD_SLOTS-1:0] check_sub;
  always @* begin
    check_add = {MLD_SLOTS{1'b0}};
    check_sub = {MLD_SLOTS{1'b0}};
    check_add[tab_win_slot] = tab_win_row && sl_wcheck_q[tab_win_slot];
    check_sub[tab_chk_slot] = tab_chk_done;
  end

  // Update the tile table
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_active_q  <= {MLD_SLOTS{1'b0}};
      sl_sent_q    <= {MLD_SLOTS{1'b0}};
      sl_lane_ok_q <= {MLD_SLOTS{1'b0}};
      sl_intm_q    <= {MLD_SLOTS{1'b0}};
      sl_relu_q    <= {MLD_SLOTS{1'b0}};
      sl_clip_q    <= {MLD_SLOTS{1'b0}};
      sl_two_q     <= {MLD_SLOTS{1'b0}};
      sl_lost_q    <= {MLD_SLOTS{1'b0}};
      for (s1 = 0; s1 < MLD_SLOTS; s1 = s1 + 1) begin
        sl_place_q[s1]     <= 5'd0;
        sl_ncols_q[s1]     <= {MLD_TC_NCOLS_W{1'b0}};
        sl_mrows_q[s1]     <= 9'd0;
        sl_sbase_q[s1]     <= {SPAW{1'b0}};
        sl_rbase_q[s1]     <= {SPAW{1'b0}};
        sl_ofmt_q[s1]      <= 3'd0;
        sl_zp_q[s1]        <= 8'd0;
        sl_clo_q[s1]       <= 8'd0;
        sl_chi_q[s1]       <= 8'd0;
        sl_dump_q[s1]      <= 16'd0;
        sl_rows_done_q[s1] <= 9'd0;
        sl_dump_done_q[s1] <= 16'd0;
        sl_wr_gen_q[s1]    <= 16'd0;
        sl_wr_acc_q[s1]    <= 16'd0;
      end
      tend_valid_q   <= 1'b0;
      tend_slot_q    <= {MLD_SLOT_W{1'b0}};
      tend_lane_ok_q <= 1'b0;
      tend_wcount_q  <= 16'd0;
      tend_wacc_q    <= 1'b0;
      tend_poison_q  <= 1'b0;
      tend_lane_q    <= MLD_VPU_NO_LANE;
      tend_dexc_q    <= 1'b0;
      sl_pool_q      <= {MLD_SLOTS{1'b0}};
      sl_avg_q       <= {MLD_SLOTS{1'b0}};
      sl_wcheck_q    <= {MLD_SLOTS{1'b0}};
      sl_res_q       <= {MLD_SLOTS{1'b0}};
      sl_streamed_q  <= {MLD_SLOTS{1'b0}};
      sl_dexc_q      <= {MLD_SLOTS{1'b0}};
      for (s1 = 0; s1 < MLD_SLOTS; s1 = s1 + 1) begin
        sl_fail_lane_q[s1] <= MLD_VPU_NO_LANE;
        sl_checks_q[s1]    <= 9'd0;
        sl_kappa_q[s1]     <= {MLD_CHK_KAPPA_W{1'b0}};
        sl_nterm_q[s1]     <= {MLD_CHK_NTERM_W{1'b0}};
      end
    end else begin
      // Record failed checks, the first failing lane of each tile
      if (tab_check_fail) begin
        sl_lane_ok_q[tab_check_slot] <= 1'b0;
        if (sl_fail_lane_q[tab_check_slot] == MLD_VPU_NO_LANE) begin
          sl_fail_lane_q[tab_check_slot] <= {{(8 - LANE_LOG) {1'b0}}, tab_check_lane};
        end
      end
      if (tab_mac_fail) begin
        sl_lane_ok_q[tab_mac_slot] <= 1'b0;
        if ((sl_fail_lane_q[tab_mac_slot] == MLD_VPU_NO_LANE) &&
            !(tab_check_fail && (tab_check_slot == tab_mac_slot))) begin
          sl_fail_lane_q[tab_mac_slot] <= {{(8 - LANE_LOG) {1'b0}}, tab_mac_lane};
        end
      end
      if (tab_chk_done && tab_chk_fail) begin
        sl_lane_ok_q[tab_chk_slot] <= 1'b0;
        if ((sl_fail_lane_q[tab_chk_slot] == MLD_VPU_NO_LANE) &&
            !(tab_check_fail && (tab_check_slot == tab_chk_slot)) &&
            !(tab_mac_fail && (tab_mac_slot == tab_chk_slot))) begin
          sl_fail_lane_q[tab_chk_slot] <= tab_chk_lane;
        end
      end
      if (tab_par_fail) begin
        sl_lane_ok_q[tab_par_slot] <= 1'b0;
        if ((sl_fail_lane_q[tab_par_slot] == MLD_VPU_NO_LANE) &&
            !(tab_check_fail && (tab_check_slot == tab_par_slot)) &&
            !(tab_mac_fail && (tab_mac_slot == tab_par_slot)) &&
            !(tab_chk_done && tab_chk_fail && (tab_chk_slot == tab_par_slot))) begin
          sl_fail_lane_q[tab_par_slot] <= tab_par_lane;
        end
      end
      if (tab_chk_done && tab_chk_dexc) begin
        sl_dexc_q[tab_chk_slot] <= 1'b1;
      end

      // Count the rows whose checks are still on their way
      for (s1 = 0; s1 < MLD_SLOTS; s1 = s1 + 1) begin
        if (check_add[s1] && !check_sub[s1]) begin
          sl_checks_q[s1] <= sl_checks_q[s1] + 9'd1;
        end else if (check_sub[s1] && !check_add[s1]) begin
          sl_checks_q[s1] <= sl_checks_q[s1] - 9'd1;
        end
      end
      if (tab_par_tlast) begin
        sl_streamed_q[tab_par_slot] <= 1'b1;
      end

      // Count progress
      if (tab_wr_made) begin
        sl_wr_gen_q[tab_wr_made_slot] <= sl_wr_gen_q[tab_wr_made_slot] + 16'd1;
      end
      if (tab_dump_lost) begin
        sl_lost_q[tab_dump_lost_slot] <= 1'b1;
      end
      if (tab_wr_accepted) begin
        sl_wr_acc_q[tab_wr_acc_slot] <= sl_wr_acc_q[tab_wr_acc_slot] + 16'd1;
        if (tab_wr_acc_dump) begin
          sl_dump_done_q[tab_wr_acc_slot] <= sl_dump_done_q[tab_wr_acc_slot] + 16'd1;
        end
        if (tab_wr_acc_row_end) begin
          sl_rows_done_q[tab_wr_acc_slot] <= sl_rows_done_q[tab_wr_acc_slot] + 9'd1;
        end
      end

      // Send one tile-end record per cycle
      tend_valid_q <= tend_any;
      tend_slot_q <= tend_pick;
      tend_lane_ok_q <= sl_lane_ok_q[tend_pick];
      tend_wcount_q <= sl_wr_acc_q[tend_pick];
      tend_wacc_q <= (sl_wr_acc_q[tend_pick] == sl_wr_gen_q[tend_pick]) && !sl_lost_q[tend_pick];
      tend_poison_q <= tab_poison[tend_pick];
      tend_lane_q <= sl_fail_lane_q[tend_pick];
      tend_dexc_q <= sl_dexc_q[tend_pick];
      if (tend_any) begin
        sl_sent_q[tend_pick] <= 1'b1;
      end

      // Capture a new tile
      if (tab_iss_valid) begin
        sl_active_q[tab_iss_slot]    <= 1'b1;
        sl_sent_q[tab_iss_slot]      <= 1'b0;
        sl_lane_ok_q[tab_iss_slot]   <= 1'b1;
        sl_intm_q[tab_iss_slot]      <= tab_iss_intm;
        sl_relu_q[tab_iss_slot]      <= tab_iss_relu;
        sl_clip_q[tab_iss_slot]      <= tab_iss_clip;
        sl_two_q[tab_iss_slot]       <= tab_iss_two;
        sl_lost_q[tab_iss_slot]      <= 1'b0;
        sl_place_q[tab_iss_slot]     <= tab_iss_place;
        sl_ncols_q[tab_iss_slot]     <= tab_iss_ncols;
        sl_mrows_q[tab_iss_slot]     <= tab_iss_mrows;
        sl_sbase_q[tab_iss_slot]     <= tab_iss_sbase;
        sl_rbase_q[tab_iss_slot]     <= tab_iss_rbase;
        sl_ofmt_q[tab_iss_slot]      <= tab_iss_ofmt;
        sl_zp_q[tab_iss_slot]        <= tab_iss_zp;
        sl_clo_q[tab_iss_slot]       <= tab_iss_clo;
        sl_chi_q[tab_iss_slot]       <= tab_iss_chi;
        sl_dump_q[tab_iss_slot]      <= tab_iss_dump;
        sl_rows_done_q[tab_iss_slot] <= 9'd0;
        sl_dump_done_q[tab_iss_slot] <= 16'd0;
        sl_wr_gen_q[tab_iss_slot]    <= 16'd0;
        sl_wr_acc_q[tab_iss_slot]    <= 16'd0;
        sl_pool_q[tab_iss_slot]      <= tab_iss_pool;
        sl_avg_q[tab_iss_slot]       <= tab_iss_avg;
        sl_wcheck_q[tab_iss_slot]    <= tab_iss_wcheck;
        sl_res_q[tab_iss_slot]       <= tab_iss_res;
        sl_streamed_q[tab_iss_slot]  <= tab_iss_streamed;
        sl_dexc_q[tab_iss_slot]      <= 1'b0;
        sl_fail_lane_q[tab_iss_slot] <= MLD_VPU_NO_LANE;
        sl_checks_q[tab_iss_slot]    <= 9'd0;
        sl_kappa_q[tab_iss_slot]     <= tab_iss_kappa;
        sl_nterm_q[tab_iss_slot]     <= tab_iss_nterm;
      end
    end
  end

  assign vpu_tend_valid   = tend_valid_q;
  assign vpu_tend_slot    = tend_slot_q;
  assign vpu_tend_lane_ok = tend_lane_ok_q;
  assign vpu_tend_wcount  = tend_wcount_q;
  assign vpu_tend_wacc    = tend_wacc_q;
  assign vpu_tend_poison  = tend_poison_q;
  assign vpu_tend_lane    = tend_lane_q;
  assign vpu_tend_dexc    = tend_dexc_q;

  // Duplicate tile-end valid for mld_saf
  // Keep the duplicate inverted, because synthesis merges two flops with the same input and reset.
  (* keep *)
  reg tend_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tend_valid_dup_n_q <= 1'b1;
    end else begin
      tend_valid_dup_n_q <= !(tend_any);
    end
  end

  assign vpu_tend_valid_dup = !tend_valid_dup_n_q;

  // Tile-end inputs and state for the mld_saf shadow
  localparam TEND_ROW_W = 117;
  reg [MLD_SLOTS-1:0] stream_done;
  reg [MLD_SLOTS*TEND_ROW_W-1:0] tend_table;
  always @* begin : tend_table_pack
    integer slot_index;
    for (slot_index = 0; slot_index < MLD_SLOTS; slot_index = slot_index + 1) begin
      stream_done[slot_index] = sl_streamed_q[slot_index] && (sl_checks_q[slot_index] == 9'd0);
      tend_table[slot_index*TEND_ROW_W+:TEND_ROW_W] = {
        sl_mrows_q[slot_index],
        sl_dump_q[slot_index],
        sl_ncols_q[slot_index],
        sl_place_q[slot_index],
        {{(MLD_SPA_W - SPAW) {1'b0}}, sl_sbase_q[slot_index]},
        {{(MLD_SPA_W - SPAW) {1'b0}}, sl_rbase_q[slot_index]},
        sl_rows_done_q[slot_index],
        sl_dump_done_q[slot_index],
        sl_wr_acc_q[slot_index]
      };
    end
  end

  assign vpu_tend_tap = {
    tab_iss_valid,
    tab_iss_slot,
    stream_done,
    tab_iss_mrows,
    tab_iss_dump,
    tab_iss_ncols,
    tab_iss_place,
    {{(MLD_SPA_W - SPAW) {1'b0}}, tab_iss_sbase},
    {{(MLD_SPA_W - SPAW) {1'b0}}, tab_iss_rbase},
    tab_wr_accepted,
    tab_wr_acc_slot,
    tab_wr_acc_dump,
    tab_wr_acc_row_end
  };
  assign vpu_tend_state = {sl_active_q, sl_sent_q, tend_valid_q, tend_slot_q, tend_table, tend_wcount_q};

endmodule
