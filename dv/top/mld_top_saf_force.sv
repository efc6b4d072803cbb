// Forced faults for the safety monitor test

module mld_top_saf_force (
    input logic clk
);
  import mld_top_tb_pkg::*;

  int active = -1;
  int checks_off_case = -1;
  logic [15:0] value;
  logic [220:0] record;

  // Apply the requested fault at a falling edge
  always @(negedge clk) begin
    if (saf_force_request >= 0 && active < 0) begin
      active = saf_force_request;
      case (active)
        0: force mld_top_tb.dut.u_feed.u_row.feed_row_valid = 1'b1;
        1: force mld_top_tb.dut.u_rcv.iss_valid_q = 1'b1;
        2: force mld_top_tb.dut.u_rcv.rel_valid_q = 1'b1;
        3: force mld_top_tb.dut.u_acc.fin_valid_q = 1'b1;
        4: force mld_top_tb.dut.u_acc.out_valid_q = 1'b1;
        5: force mld_top_tb.dut.u_chk.vrd_valid_q = 1'b1;
        6: force mld_top_tb.dut.u_vpu.u_tab.tend_valid_q = 1'b1;
        7: force mld_top_tb.dut.u_dma.u_slots.done_valid_q = 1'b1;
        8: force mld_top_tb.dut.u_dma.u_slots.beats_valid_q = 1'b1;
        9: force mld_top_tb.dut.u_pea.row_valid_q = '1;
        10: force mld_top_tb.dut.u_cmd.u_job.cmd_abort_valid = 1'b1;
        11: force mld_top_tb.dut.u_dma.u_slots.abort_done_q = 1'b1;
        12: begin
          value[0] = !mld_top_tb.dut.u_cmd.u_job.sts_wait;
          force mld_top_tb.dut.u_cmd.u_job.sts_wait = value[0];
        end
        13: begin
          value[0] = !mld_top_tb.dut.u_feed.u_seq.buf_q;
          force mld_top_tb.dut.u_feed.u_seq.buf_q = value[0];
        end
        14: begin
          value[7:0] = mld_top_tb.dut.u_rcv.u_fsm.state_q ^ 8'd1;
          force mld_top_tb.dut.u_rcv.u_fsm.state_q = value[7:0];
        end
        15: begin
          value = 16'(mld_top_tb.dut.u_dma.u_ar.free_q) ^ 16'd1;
          force mld_top_tb.dut.u_dma.u_ar.free_q = value;
        end
        16: begin
          value = 16'(mld_top_tb.dut.u_dma.u_r.failed_q) ^ 16'd1;
          force mld_top_tb.dut.u_dma.u_r.failed_q = value;
        end
        17: begin
          value[0] = !mld_top_tb.dut.u_dma.u_aw.sts_busy_q;
          force mld_top_tb.dut.u_dma.u_aw.sts_busy_q = value[0];
        end
        18: begin
          value = 16'(mld_top_tb.dut.u_dma.u_w.beat_q) ^ 16'd1;
          force mld_top_tb.dut.u_dma.u_w.beat_q = value;
        end
        19: begin
          value = 16'(mld_top_tb.dut.u_dma.u_b.pending_q) ^ 16'd1;
          force mld_top_tb.dut.u_dma.u_b.pending_q = value;
        end
        20: force mld_top_tb.dut.u_cmd.u_plan.u_issue.cmd_tile_valid = 1'b1;
        21: force mld_top_tb.dut.u_feed.u_win.feed_win_valid = 1'b1;
        22: force mld_top_tb.dut.u_feed.u_wld.feed_wld_valid = 1'b1;
        23: force mld_top_tb.dut.u_cse.cse_wsum_valid = 1'b1;
        24: force mld_top_tb.dut.u_feed.feed_poison_valid = 1'b1;
        25: force mld_top_tb.dut.u_cmd.u_job.sts_valid_dup_n_q = 1'b0;
        26: force mld_top_tb.dut.u_cmd.u_fetch.cmd_dsc_req_valid = 1'b1;
        27: force mld_top_tb.dut.u_vpu.u_wr.wr_valid_q = 1'b1;
        28: begin
          value = mld_top_tb.dut.u_cmd.u_plan.u_issue.it_id ^ 16'd1;
          force mld_top_tb.dut.u_cmd.u_plan.u_issue.it_id = value;
        end
        29: begin
          value = 16'(mld_top_tb.dut.u_chk.vrd_slot_q) ^ 16'd1;
          force mld_top_tb.dut.u_chk.vrd_slot_q = value;
        end
        30: begin
          value = 16'(mld_top_tb.dut.u_vpu.u_tab.sl_sent_q) ^ 16'd1;
          force mld_top_tb.dut.u_vpu.u_tab.sl_sent_q = value;
        end
        31: force mld_top_tb.dut.u_dma.u_b.sts_valid_q = 1'b1;
        32: force mld_top_tb.dut.u_dma.u_r.dsc_valid_q = 1'b1;
        33: force mld_top_tb.dut.u_dma.u_r.spm_req_valid = 1'b1;
        34: force mld_top_tb.dut.u_feed.u_row.u_agen.req_valid = 1'b1;
        35: force mld_top_tb.dut.u_feed.u_wld.feed_wgt_req_valid = 1'b1;
        36: force mld_top_tb.dut.u_vpu.u_param.vpu_rd_req_valid = 1'b1;
        37: force mld_top_tb.dut.u_feed.u_win.feed_cse_win_valid = 1'b1;
        38: force mld_top_tb.dut.u_cmd.u_plan.u_store.cmd_xf_valid = 1'b1;
        39: force mld_top_tb.dut.u_cmd.u_plan.u_store.cmd_st_exp_valid = 1'b1;
        40: force mld_top_tb.dut.u_dma.u_r.err_valid_q = 1'b1;
        41: force mld_top_tb.dut.u_spm.job_err_valid_q = 1'b1;
        42: force mld_top_tb.dut.u_rcv.u_err.err_valid_q = 1'b1;
        43: force mld_top_tb.dut.u_cmd.u_job.cmd_sts_req_valid = 1'b1;

        // Wait until a store has been taken, then raise its valid again
        44: begin
          while (mld_top_tb.dut.u_cmd.u_plan.u_store.cmd_xf_valid ||
                 !mld_top_tb.dut.u_cmd.u_plan.u_store.cmd_xf[1])
          @(negedge clk);
          force mld_top_tb.dut.u_cmd.u_plan.u_store.cmd_xf_valid = 1'b1;
        end

        // Raise a status write and its duplicate together, with no job at its status step
        45: begin
          force mld_top_tb.dut.u_cmd.u_job.cmd_sts_req_valid = 1'b1;
          force mld_top_tb.dut.u_cmd.u_job.sts_valid_dup_n_q = 1'b0;
        end

        // Stall one unit of the drain: activation reads, staging writes, verdicts, planner release
        46: force mld_top_tb.dut.spm_act_req_ready = 1'b0;
        47: force mld_top_tb.dut.spm_vwr_req_ready = 1'b0;
        48: force mld_top_tb.dut.saf_tcnt_valid = 1'b0;
        49: force mld_top_tb.dut.u_cmd.plan_tile_hold = 2'b11;

        // Change one issued field while the shadow keeps the right copy
        50: begin
          while (!mld_top_tb.dut.u_cmd.u_plan.u_issue.cmd_tile_valid) @(negedge clk);
          record = mld_top_tb.dut.u_cmd.u_plan.u_issue.cmd_tile ^ (221'd1 << 57);
          force mld_top_tb.dut.u_cmd.u_plan.u_issue.cmd_tile = record;
        end
        51: begin
          while (!mld_top_tb.dut.u_chk.derive_valid_q) @(negedge clk);
          value = 16'(mld_top_tb.dut.u_chk.tile_mrows_q[0]) ^ 16'd1;
          force mld_top_tb.dut.u_chk.tile_mrows_q[0] = value[8:0];
        end
        52: begin
          value = 16'(mld_top_tb.dut.u_vpu.u_tab.sl_sbase_q[0]) ^ 16'h0020;
          force mld_top_tb.dut.u_vpu.u_tab.sl_sbase_q[0] = value;
        end
        53: begin
          value = mld_top_tb.dut.u_vpu.u_tab.tend_wcount_q ^ 16'd1;
          force mld_top_tb.dut.u_vpu.u_tab.tend_wcount_q = value;
        end

        // Never end the tile of slot 0, while the tiles of the other slots end as usual
        54: force mld_top_tb.dut.u_vpu.u_tab.sl_streamed_q = 4'b1110;

        // Flip two bits of one code word in the upper half of the scratchpad
        SAF_SCRUB_FLIP: begin
          mld_top_tb.dut.u_spm.g_bank[5].u_bank.g_lane[2].u_ram.mem[SAF_SCRUB_ROW] =
              mld_top_tb.dut.u_spm.g_bank[5].u_bank.g_lane[2].u_ram.mem[SAF_SCRUB_ROW] ^ 39'h11;
        end
        default: $fatal(1, "unknown forced case %0d", active);
      endcase
      checks_off(active);
      saf_force_applied = 1;

      // Hold a flipped state for one edge only, so the unit runs on from the bad state
      if (saf_force_flip(active)) begin
        @(posedge clk);
        #1;
        release_all();
      end
    end else if (saf_force_request < 0 && active >= 0) begin
      release_all();
      active = -1;
    end
  end

  // Turn the checks back on with the reset that ends a case. Wait for a clock edge in reset,
  // because in the time step where reset falls the forced valids still show their old state.
  always @(negedge mld_top_tb.rst_n) begin
    @(posedge clk);
    if (active < 0) checks_on();
  end

  // Switch off the WLAST rule of the DMA checker while a W beat that the testbench hides leaves
  // its burst short. The checker counts beats in step again after the next WLAST, unless the
  // hidden beat was the last one, and then only after reset.
  always @(mld_top_tb.top.w_drops) begin
    if (mld_top_tb.top.w_drops > 0) begin
      mld_top_tb.dut.u_dma.u_axi_chk.wlast_on = 1'b0;
      @(posedge clk);
      if (!mld_top_tb.mem.ctl.w_null_last) begin
        do @(negedge clk);
        while (mld_top_tb.m_axi_wvalid !== 1'b1 || mld_top_tb.m_axi_wready !== 1'b1 ||
               mld_top_tb.m_axi_wlast !== 1'b1);
        @(negedge clk);
        mld_top_tb.dut.u_dma.u_axi_chk.wlast_on = 1'b1;
      end
    end
  end

  always @(negedge mld_top_tb.rst_n) begin
    @(posedge clk);
    mld_top_tb.dut.u_dma.u_axi_chk.wlast_on = 1'b1;
  end

  // Copy the job states and count the tile ends for the drain tests
  always @(negedge clk) saf_job_state = mld_top_tb.dut.cmd_job_state;
  always @(posedge clk) if (mld_top_tb.dut.vpu_tend_valid === 1'b1) saf_tend_count++;

  // Switch off the bound checks that a forced case breaks on purpose, until the next reset
  task automatic checks_off(int index);
    case (index)
      // Rows without a weight load, on one bank back to back
      0: begin
        mld_top_tb.dut.u_feed.u_feed_chk.bank_parity_on = 1'b0;
        mld_top_tb.dut.u_pea.u_pea_chk.load_trails_reader_on = 1'b0;
        mld_top_tb.dut.u_pea.u_pea_chk.load_before_reader_on = 1'b0;
      end

      // An issue whose role and select fields place no column
      1: mld_top_tb.dut.u_rcv.u_rcv_chk.placement_on = 1'b0;

      // Finished rows with no last-pass row behind them
      3: mld_top_tb.dut.u_acc.u_acc_sva.row_not_duplicated_on = 1'b0;

      // Verdicts with no tile end behind them
      5: mld_top_tb.dut.u_chk.u_chk_sva.verdict_has_end_on = 1'b0;

      // Tile ends of idle slots
      6: mld_top_tb.dut.u_vpu.u_vpu_chk.tend_slot_active_on = 1'b0;

      // A row valid apart from its duplicate, on one accumulator bank back to back
      9: begin
        mld_top_tb.dut.u_acc.u_acc_sva.bank_alternate_on = 1'b0;
        mld_top_tb.dut.u_pea.u_pea_chk.valid_dup_on = 1'b0;
      end

      // A second abort while the first is open
      10: mld_top_tb.dut.u_cmd.u_job.u_job_chk.one_abort_on = 1'b0;

      // A free read ID that still has beats to come, and so more reads open than IDs
      15: begin
        mld_top_tb.dut.u_dma.u_id_chk.r_busy_on = 1'b0;
        mld_top_tb.dut.u_dma.u_axi_chk.reads_open_on = 1'b0;
      end

      // Weight loads out of order, with whatever select code the idle bus holds
      22: begin
        mld_top_tb.dut.u_feed.u_feed_chk.load_in_order_on = 1'b0;
        mld_top_tb.dut.u_pea.u_pea_chk.wld_k_range_on = 1'b0;
        mld_top_tb.dut.u_pea.u_pea_chk.sel_legal_on = 1'b0;
        mld_top_tb.dut.u_pea.u_pea_chk.load_trails_reader_on = 1'b0;
        mld_top_tb.dut.u_pea.u_pea_chk.load_before_reader_on = 1'b0;
      end

      // Window beats with no row open, at any rate, on any tap and store entry
      37: begin
        mld_top_tb.dut.u_cse.u_win.u_win_chk.one_read_on = 1'b0;
        mld_top_tb.dut.u_cse.u_win.u_win_chk.read_after_write_on = 1'b0;
        mld_top_tb.dut.u_cse.u_win.u_win_chk.write_opened_on = 1'b0;
        mld_top_tb.dut.u_cse.u_win.u_win_chk.fp_rate_on = 1'b0;
        mld_top_tb.dut.u_cse.u_win.u_win_chk.tap_range_on = 1'b0;
      end

      // Store expectations past the depth of their queue
      39: mld_top_tb.dut.u_saf.u_saf_chk.tail_free_on = 1'b0;

      // Job error reports without a double-bit error
      41: mld_top_tb.dut.u_spm.u_chk.route_needs_report_on = 1'b0;

      // Status requests and a retaken store that the store expectation queue cannot hold
      43, 44: mld_top_tb.dut.u_saf.u_saf_chk.tail_free_on = 1'b0;

      // Activation reads that the scratchpad takes while mld_feed sees them refused
      46: begin
        mld_top_tb.dut.u_feed.u_share_chk.owner_known_on = 1'b0;
        mld_top_tb.dut.u_feed.u_feed_chk.act_room_on = 1'b0;
      end
      default: return;
    endcase
    checks_off_case = index;
    $display("[tb] %0d: bound checks broken by forced case %0d off until reset", mld_top_tb.top.cycles,
             index);
  endtask

  task automatic checks_on();
    if (checks_off_case >= 0)
      $display("[tb] %0d: bound checks of forced case %0d on again", mld_top_tb.top.cycles,
               checks_off_case);
    checks_off_case = -1;
    mld_top_tb.dut.u_feed.u_feed_chk.bank_parity_on = 1'b1;
    mld_top_tb.dut.u_feed.u_feed_chk.load_in_order_on = 1'b1;
    mld_top_tb.dut.u_rcv.u_rcv_chk.placement_on = 1'b1;
    mld_top_tb.dut.u_acc.u_acc_sva.row_not_duplicated_on = 1'b1;
    mld_top_tb.dut.u_acc.u_acc_sva.bank_alternate_on = 1'b1;
    mld_top_tb.dut.u_chk.u_chk_sva.verdict_has_end_on = 1'b1;
    mld_top_tb.dut.u_vpu.u_vpu_chk.tend_slot_active_on = 1'b1;
    mld_top_tb.dut.u_cmd.u_job.u_job_chk.one_abort_on = 1'b1;
    mld_top_tb.dut.u_dma.u_id_chk.r_busy_on = 1'b1;
    mld_top_tb.dut.u_dma.u_axi_chk.reads_open_on = 1'b1;
    mld_top_tb.dut.u_cse.u_win.u_win_chk.one_read_on = 1'b1;
    mld_top_tb.dut.u_cse.u_win.u_win_chk.read_after_write_on = 1'b1;
    mld_top_tb.dut.u_cse.u_win.u_win_chk.write_opened_on = 1'b1;
    mld_top_tb.dut.u_cse.u_win.u_win_chk.fp_rate_on = 1'b1;
    mld_top_tb.dut.u_cse.u_win.u_win_chk.tap_range_on = 1'b1;
    mld_top_tb.dut.u_spm.u_chk.route_needs_report_on = 1'b1;
    mld_top_tb.dut.u_feed.u_share_chk.owner_known_on = 1'b1;
    mld_top_tb.dut.u_feed.u_feed_chk.act_room_on = 1'b1;
    mld_top_tb.dut.u_pea.u_pea_chk.valid_dup_on = 1'b1;
    mld_top_tb.dut.u_pea.u_pea_chk.wld_k_range_on = 1'b1;
    mld_top_tb.dut.u_pea.u_pea_chk.sel_legal_on = 1'b1;
    mld_top_tb.dut.u_pea.u_pea_chk.load_trails_reader_on = 1'b1;
    mld_top_tb.dut.u_pea.u_pea_chk.load_before_reader_on = 1'b1;
    mld_top_tb.dut.u_saf.u_saf_chk.tail_free_on = 1'b1;
  endtask

  // Release every forced signal
  task automatic release_all();
    release mld_top_tb.dut.u_feed.u_row.feed_row_valid;
    release mld_top_tb.dut.u_rcv.iss_valid_q;
    release mld_top_tb.dut.u_rcv.rel_valid_q;
    release mld_top_tb.dut.u_acc.fin_valid_q;
    release mld_top_tb.dut.u_acc.out_valid_q;
    release mld_top_tb.dut.u_chk.vrd_valid_q;
    release mld_top_tb.dut.u_vpu.u_tab.tend_valid_q;
    release mld_top_tb.dut.u_dma.u_slots.done_valid_q;
    release mld_top_tb.dut.u_dma.u_slots.beats_valid_q;
    release mld_top_tb.dut.u_pea.row_valid_q;
    release mld_top_tb.dut.u_cmd.u_job.cmd_abort_valid;
    release mld_top_tb.dut.u_dma.u_slots.abort_done_q;
    release mld_top_tb.dut.u_cmd.u_job.sts_wait;
    release mld_top_tb.dut.u_feed.u_seq.buf_q;
    release mld_top_tb.dut.u_rcv.u_fsm.state_q;
    release mld_top_tb.dut.u_dma.u_ar.free_q;
    release mld_top_tb.dut.u_dma.u_r.failed_q;
    release mld_top_tb.dut.u_dma.u_aw.sts_busy_q;
    release mld_top_tb.dut.u_dma.u_w.beat_q;
    release mld_top_tb.dut.u_dma.u_b.pending_q;
    release mld_top_tb.dut.u_cmd.u_plan.u_issue.cmd_tile_valid;
    release mld_top_tb.dut.u_feed.u_win.feed_win_valid;
    release mld_top_tb.dut.u_feed.u_wld.feed_wld_valid;
    release mld_top_tb.dut.u_cse.cse_wsum_valid;
    release mld_top_tb.dut.u_feed.feed_poison_valid;
    release mld_top_tb.dut.u_cmd.u_job.sts_valid_dup_n_q;
    release mld_top_tb.dut.u_dma.u_b.sts_valid_q;
    release mld_top_tb.dut.u_dma.u_r.dsc_valid_q;
    release mld_top_tb.dut.u_cmd.u_fetch.cmd_dsc_req_valid;
    release mld_top_tb.dut.u_vpu.u_wr.wr_valid_q;
    release mld_top_tb.dut.u_cmd.u_plan.u_issue.it_id;
    release mld_top_tb.dut.u_chk.vrd_slot_q;
    release mld_top_tb.dut.u_vpu.u_tab.sl_sent_q;
    release mld_top_tb.dut.u_dma.u_r.spm_req_valid;
    release mld_top_tb.dut.u_feed.u_row.u_agen.req_valid;
    release mld_top_tb.dut.u_feed.u_wld.feed_wgt_req_valid;
    release mld_top_tb.dut.u_vpu.u_param.vpu_rd_req_valid;
    release mld_top_tb.dut.u_feed.u_win.feed_cse_win_valid;
    release mld_top_tb.dut.u_cmd.u_plan.u_store.cmd_xf_valid;
    release mld_top_tb.dut.u_cmd.u_plan.u_store.cmd_st_exp_valid;
    release mld_top_tb.dut.u_dma.u_r.err_valid_q;
    release mld_top_tb.dut.u_spm.job_err_valid_q;
    release mld_top_tb.dut.u_rcv.u_err.err_valid_q;
    release mld_top_tb.dut.u_cmd.u_job.cmd_sts_req_valid;
    release mld_top_tb.dut.spm_act_req_ready;
    release mld_top_tb.dut.spm_vwr_req_ready;
    release mld_top_tb.dut.saf_tcnt_valid;
    release mld_top_tb.dut.u_cmd.plan_tile_hold;
    release mld_top_tb.dut.u_cmd.u_plan.u_issue.cmd_tile;
    release mld_top_tb.dut.u_chk.tile_mrows_q[0];
    release mld_top_tb.dut.u_vpu.u_tab.sl_sbase_q[0];
    release mld_top_tb.dut.u_vpu.u_tab.tend_wcount_q;
    release mld_top_tb.dut.u_vpu.u_tab.sl_streamed_q;
  endtask

endmodule

bind mld_top_tb mld_top_saf_force u_saf_force (.clk(clk));
