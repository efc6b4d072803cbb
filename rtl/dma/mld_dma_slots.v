// DMA transfer slots and completions

module mld_dma_slots (
    clk,
    rst_n,
    ldq_valid,
    ldq_pop,
    ldq_xf,
    stq_valid,
    stq_pop,
    stq_xf,
    ld_gen_ready,
    st_gen_ready,
    ld_start,
    st_start,
    ld_free_slot,
    st_free_slot,
    ld_gen_done,
    ld_gen_done_slot,
    st_gen_done,
    st_gen_done_slot,
    ld_burst_take,
    ld_burst_slot,
    ld_burst_done,
    ld_burst_done_slot,
    st_burst_take,
    st_burst_slot,
    st_burst_done,
    st_burst_done_slot,
    drop_valid,
    drop_slot,
    w_beat_valid,
    w_beat_slot,
    rd_err_valid,
    rd_err_slot,
    rd_err_code,
    rd_err_addr,
    wr_err_valid,
    wr_err_slot,
    wr_err_code,
    wr_err_addr,
    poison_valid,
    poison_slot,
    poison_addr,
    refuse_valid,
    refuse_id,
    refuse_tag,
    refuse_dir,
    refuse_code,
    refuse_addr,
    accept_valid,
    accept_tag,
    cmd_abort_valid,
    cmd_abort_tag,
    tag_stop,
    ld_tag,
    st_slot_stop,
    st_strb,
    dma_xf_done_valid,
    dma_xf_done_id,
    dma_xf_done_tag,
    dma_xf_done_dir,
    dma_xf_done_err,
    dma_xf_done_addr,
    dma_st_beats_valid,
    dma_st_beats,
    dma_st_id,
    dma_st_tag,
    dma_abort_done,
    dma_xf_done_valid_dup,
    dma_st_beats_valid_dup,
    dma_abort_done_dup
);
  parameter AW = 40;
  parameter SPM_KIB = 512;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_dma_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPM_AW = $clog2(SPM_KIB * 1024);
  localparam OUT_W = 6;

  input clk;
  input rst_n;

  input ldq_valid;
  output ldq_pop;
  input [MLD_XF_W-1:0] ldq_xf;
  input stq_valid;
  output stq_pop;
  input [MLD_XF_W-1:0] stq_xf;
  input ld_gen_ready;
  input st_gen_ready;
  output ld_start;
  output st_start;
  output [MLD_DMA_SLOT_W-1:0] ld_free_slot;
  output [MLD_DMA_SLOT_W-1:0] st_free_slot;

  input ld_gen_done;
  input [MLD_DMA_SLOT_W-1:0] ld_gen_done_slot;
  input st_gen_done;
  input [MLD_DMA_SLOT_W-1:0] st_gen_done_slot;
  input ld_burst_take;
  input [MLD_DMA_SLOT_W-1:0] ld_burst_slot;
  input ld_burst_done;
  input [MLD_DMA_SLOT_W-1:0] ld_burst_done_slot;
  input st_burst_take;
  input [MLD_DMA_SLOT_W-1:0] st_burst_slot;
  input st_burst_done;
  input [MLD_DMA_SLOT_W-1:0] st_burst_done_slot;
  input drop_valid;
  input [MLD_DMA_SLOT_W-1:0] drop_slot;
  input w_beat_valid;
  input [MLD_DMA_SLOT_W-1:0] w_beat_slot;

  input rd_err_valid;
  input [MLD_DMA_SLOT_W-1:0] rd_err_slot;
  input [MLD_ERR_W-1:0] rd_err_code;
  input [AW-1:0] rd_err_addr;
  input wr_err_valid;
  input [MLD_DMA_SLOT_W-1:0] wr_err_slot;
  input [MLD_ERR_W-1:0] wr_err_code;
  input [AW-1:0] wr_err_addr;
  input poison_valid;
  input [MLD_DMA_SLOT_W-1:0] poison_slot;
  input [SPM_AW-1:0] poison_addr;

  input refuse_valid;
  input [MLD_XF_ID_W-1:0] refuse_id;
  input refuse_tag;
  input refuse_dir;
  input [MLD_ERR_W-1:0] refuse_code;
  input [AW-1:0] refuse_addr;

  input accept_valid;
  input accept_tag;
  input cmd_abort_valid;
  input cmd_abort_tag;

  output [1:0] tag_stop;
  output [MLD_DMA_SLOTS-1:0] ld_tag;
  output [MLD_DMA_SLOTS-1:0] st_slot_stop;
  output [MLD_DMA_SLOTS*MLD_XF_STRB_W-1:0] st_strb;

  output dma_xf_done_valid;
  output [MLD_XF_ID_W-1:0] dma_xf_done_id;
  output dma_xf_done_tag;
  output dma_xf_done_dir;
  output [MLD_ERR_W-1:0] dma_xf_done_err;
  output [AW-1:0] dma_xf_done_addr;
  output dma_st_beats_valid;
  output [15:0] dma_st_beats;
  output [MLD_XF_ID_W-1:0] dma_st_id;
  output dma_st_tag;
  output dma_abort_done;
  output dma_xf_done_valid_dup;
  output dma_st_beats_valid_dup;
  output dma_abort_done_dup;

  // Tags: halted after an error, aborting on request

  reg [1:0] halted_q;
  reg [1:0] aborting_q;
  reg [7:0] live_q[0:1];
  wire [1:0] tag_stop = halted_q | aborting_q;

  // Transfer slots, one table per direction

  reg [MLD_DMA_SLOTS-1:0] ld_used_q;
  reg [MLD_DMA_SLOTS-1:0] ld_issued_q;
  reg [MLD_DMA_SLOTS-1:0] ld_tag_q;
  reg [MLD_XF_ID_W-1:0] ld_id_q[0:MLD_DMA_SLOTS-1];
  reg [OUT_W-1:0] ld_out_q[0:MLD_DMA_SLOTS-1];
  reg [MLD_ERR_W-1:0] ld_err_q[0:MLD_DMA_SLOTS-1];
  reg [AW-1:0] ld_addr_q[0:MLD_DMA_SLOTS-1];

  reg [MLD_DMA_SLOTS-1:0] st_used_q;
  reg [MLD_DMA_SLOTS-1:0] st_issued_q;
  reg [MLD_DMA_SLOTS-1:0] st_tag_q;
  reg [MLD_XF_ID_W-1:0] st_id_q[0:MLD_DMA_SLOTS-1];
  reg [OUT_W-1:0] st_out_q[0:MLD_DMA_SLOTS-1];
  reg [MLD_ERR_W-1:0] st_err_q[0:MLD_DMA_SLOTS-1];
  reg [AW-1:0] st_addr_q[0:MLD_DMA_SLOTS-1];
  reg [15:0] st_beats_q[0:MLD_DMA_SLOTS-1];
  reg [MLD_DMA_SLOTS*MLD_XF_STRB_W-1:0] st_strb_q;

  reg [MLD_DMA_SLOT_W-1:0] ld_free_slot;
  reg [MLD_DMA_SLOT_W-1:0] st_free_slot;
  integer slot0;
  integer slot1;
  integer slot2;
  integer slot3;
  always @* begin
    ld_free_slot = {MLD_DMA_SLOT_W{1'b0}};
    st_free_slot = {MLD_DMA_SLOT_W{1'b0}};
    for (slot0 = MLD_DMA_SLOTS - 1; slot0 >= 0; slot0 = slot0 - 1) begin
      if (!ld_used_q[slot0]) begin
        ld_free_slot = slot0[MLD_DMA_SLOT_W-1:0];
      end
      if (!st_used_q[slot0]) begin
        st_free_slot = slot0[MLD_DMA_SLOT_W-1:0];
      end
    end
  end

  // Start transfers, dropping those of a stopped tag
  wire ld_gen_ready;
  wire st_gen_ready;
  wire ldq_tag = ldq_xf[MLD_XF_TAG];
  wire stq_tag = stq_xf[MLD_XF_TAG];
  wire ldq_drop = ldq_valid && tag_stop[ldq_tag];
  wire stq_drop = stq_valid && tag_stop[stq_tag];
  wire ld_start = ldq_valid && !ldq_drop && ld_gen_ready && !(&ld_used_q);
  wire st_start = stq_valid && !stq_drop && st_gen_ready && !(&st_used_q);

  assign ldq_pop = ldq_drop || ld_start;
  assign stq_pop = stq_drop || st_start;

  // Stop flags per store slot
  genvar gslot;
  generate
    for (gslot = 0; gslot < MLD_DMA_SLOTS; gslot = gslot + 1) begin : g_slot_stop
      assign st_slot_stop[gslot] = tag_stop[st_tag_q[gslot]];
    end
  endgenerate

  // Slot bookkeeping and completion


  reg [MLD_DMA_SLOTS-1:0] ld_retire;
  reg [MLD_DMA_SLOTS-1:0] st_retire;
  always @* begin
    for (slot1 = 0; slot1 < MLD_DMA_SLOTS; slot1 = slot1 + 1) begin
      ld_retire[slot1] = ld_used_q[slot1] && ld_issued_q[slot1] && (ld_out_q[slot1] == {OUT_W{1'b0}});
      st_retire[slot1] = st_used_q[slot1] && st_issued_q[slot1] && (st_out_q[slot1] == {OUT_W{1'b0}});
    end
  end

  // Pick one finished transfer per cycle: refusal, then loads, then stores
  reg pick_valid;
  reg pick_store_side;
  reg [MLD_DMA_SLOT_W-1:0] pick_slot;
  always @* begin
    pick_valid = 1'b0;
    pick_store_side = 1'b0;
    pick_slot = {MLD_DMA_SLOT_W{1'b0}};
    for (slot2 = MLD_DMA_SLOTS - 1; slot2 >= 0; slot2 = slot2 - 1) begin
      if (st_retire[slot2]) begin
        pick_valid = 1'b1;
        pick_store_side = 1'b1;
        pick_slot = slot2[MLD_DMA_SLOT_W-1:0];
      end
    end
    for (slot2 = MLD_DMA_SLOTS - 1; slot2 >= 0; slot2 = slot2 - 1) begin
      if (ld_retire[slot2]) begin
        pick_valid = 1'b1;
        pick_store_side = 1'b0;
        pick_slot = slot2[MLD_DMA_SLOT_W-1:0];
      end
    end
  end

  wire retire_now = pick_valid && !refuse_valid;
  wire retire_tag = pick_store_side ? st_tag_q[pick_slot] : ld_tag_q[pick_slot];
  wire [MLD_ERR_W-1:0] retire_err = pick_store_side ? st_err_q[pick_slot] : ld_err_q[pick_slot];
  wire retire_silent = tag_stop[retire_tag] && (retire_err == MLD_ERR_NONE);

  // Record the first error of a tag, ignoring later ones until the tag drains
  wire ld_err_event = rd_err_valid && !tag_stop[ld_tag_q[rd_err_slot]];
  wire st_werr_event = wr_err_valid && !tag_stop[st_tag_q[wr_err_slot]];
  wire st_perr_event = poison_valid && !tag_stop[st_tag_q[poison_slot]]
                     && !(st_werr_event && (st_tag_q[wr_err_slot] == st_tag_q[poison_slot]));
  wire ld_err_tag = ld_tag_q[rd_err_slot];
  wire st_werr_tag = st_tag_q[wr_err_slot];
  wire st_perr_tag = st_tag_q[poison_slot];
  wire st_werr_kept = st_werr_event && !(ld_err_event && (ld_err_tag == st_werr_tag));
  wire st_perr_kept = st_perr_event && !(ld_err_event && (ld_err_tag == st_perr_tag));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_used_q   <= {MLD_DMA_SLOTS{1'b0}};
      ld_issued_q <= {MLD_DMA_SLOTS{1'b0}};
      ld_tag_q    <= {MLD_DMA_SLOTS{1'b0}};
      st_used_q   <= {MLD_DMA_SLOTS{1'b0}};
      st_issued_q <= {MLD_DMA_SLOTS{1'b0}};
      st_tag_q    <= {MLD_DMA_SLOTS{1'b0}};
      for (slot3 = 0; slot3 < MLD_DMA_SLOTS; slot3 = slot3 + 1) begin
        ld_out_q[slot3]   <= {OUT_W{1'b0}};
        ld_err_q[slot3]   <= MLD_ERR_NONE;
        st_out_q[slot3]   <= {OUT_W{1'b0}};
        st_err_q[slot3]   <= MLD_ERR_NONE;
        st_beats_q[slot3] <= 16'd0;
      end
    end else begin
      for (slot3 = 0; slot3 < MLD_DMA_SLOTS; slot3 = slot3 + 1) begin
        ld_out_q[slot3] <= ld_out_q[slot3]
                        + {{(OUT_W - 1) {1'b0}}, ld_burst_take && (ld_burst_slot == slot3[MLD_DMA_SLOT_W-1:0])}
                        - {{(OUT_W - 1) {1'b0}}, ld_burst_done && (ld_burst_done_slot == slot3[MLD_DMA_SLOT_W-1:0])};
        st_out_q[slot3] <= st_out_q[slot3]
                        + {{(OUT_W - 1) {1'b0}}, st_burst_take && (st_burst_slot == slot3[MLD_DMA_SLOT_W-1:0])}
                        - {{(OUT_W - 1) {1'b0}}, st_burst_done && (st_burst_done_slot == slot3[MLD_DMA_SLOT_W-1:0])}
                        - {{(OUT_W - 1) {1'b0}}, drop_valid && (drop_slot == slot3[MLD_DMA_SLOT_W-1:0])};
        if (w_beat_valid && (w_beat_slot == slot3[MLD_DMA_SLOT_W-1:0])) begin
          st_beats_q[slot3] <= st_beats_q[slot3] + 16'd1;
        end
      end

      if (ld_gen_done) begin
        ld_issued_q[ld_gen_done_slot] <= 1'b1;
      end
      if (st_gen_done) begin
        st_issued_q[st_gen_done_slot] <= 1'b1;
      end

      if (ld_err_event) begin
        ld_err_q[rd_err_slot] <= rd_err_code;
      end
      if (st_werr_kept) begin
        st_err_q[wr_err_slot] <= wr_err_code;
      end else if (st_perr_kept) begin
        st_err_q[poison_slot] <= MLD_ERR_POISON;
      end

      if (retire_now && !pick_store_side) begin
        ld_used_q[pick_slot] <= 1'b0;
      end
      if (retire_now && pick_store_side) begin
        st_used_q[pick_slot] <= 1'b0;
      end

      if (ld_start) begin
        ld_used_q[ld_free_slot]   <= 1'b1;
        ld_issued_q[ld_free_slot] <= 1'b0;
        ld_tag_q[ld_free_slot]    <= ldq_tag;
        ld_err_q[ld_free_slot]    <= MLD_ERR_NONE;
      end
      if (st_start) begin
        st_used_q[st_free_slot]   <= 1'b1;
        st_issued_q[st_free_slot] <= 1'b0;
        st_tag_q[st_free_slot]    <= stq_tag;
        st_err_q[st_free_slot]    <= MLD_ERR_NONE;
        st_beats_q[st_free_slot]  <= 16'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (ld_err_event) begin
      ld_addr_q[rd_err_slot] <= rd_err_addr;
    end
    if (st_werr_kept) begin
      st_addr_q[wr_err_slot] <= wr_err_addr;
    end else if (st_perr_kept) begin
      st_addr_q[poison_slot] <= {{(AW - SPM_AW) {1'b0}}, poison_addr};
    end
    if (ld_start) begin
      ld_id_q[ld_free_slot] <= ldq_xf[MLD_XF_ID_LSB+:MLD_XF_ID_W];
    end
    if (st_start) begin
      st_id_q[st_free_slot] <= stq_xf[MLD_XF_ID_LSB+:MLD_XF_ID_W];
      st_strb_q[st_free_slot*MLD_XF_STRB_W+:MLD_XF_STRB_W] <= stq_xf[MLD_XF_STRB_LSB+:MLD_XF_STRB_W];
    end
  end

  // Report completions
  reg done_valid_q;
  reg [MLD_XF_ID_W-1:0] done_id_q;
  reg done_tag_q;
  reg done_dir_q;
  reg [MLD_ERR_W-1:0] done_err_q;
  reg [AW-1:0] done_addr_q;
  reg beats_valid_q;
  reg [15:0] beats_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q  <= 1'b0;
      done_id_q     <= {MLD_XF_ID_W{1'b0}};
      done_tag_q    <= 1'b0;
      done_dir_q    <= 1'b0;
      done_err_q    <= MLD_ERR_NONE;
      done_addr_q   <= {AW{1'b0}};
      beats_valid_q <= 1'b0;
      beats_q       <= 16'd0;
    end else begin
      done_valid_q  <= refuse_valid || (retire_now && !retire_silent);
      beats_valid_q <= !refuse_valid && retire_now && !retire_silent && pick_store_side;
      beats_q       <= st_beats_q[pick_slot];
      if (refuse_valid) begin
        done_id_q   <= refuse_id;
        done_tag_q  <= refuse_tag;
        done_dir_q  <= refuse_dir;
        done_err_q  <= refuse_code;
        done_addr_q <= refuse_addr;
      end else begin
        done_id_q <= pick_store_side ? st_id_q[pick_slot] : ld_id_q[pick_slot];
        done_tag_q <= retire_tag;
        done_dir_q <= pick_store_side;
        done_err_q <= retire_err;
        done_addr_q <= (retire_err == MLD_ERR_NONE) ? {AW{1'b0}}
                     : (pick_store_side ? st_addr_q[pick_slot] : ld_addr_q[pick_slot]);
      end
    end
  end

  assign dma_xf_done_valid = done_valid_q;
  assign dma_xf_done_id = done_id_q;
  assign dma_xf_done_tag = done_tag_q;
  assign dma_xf_done_dir = done_dir_q;
  assign dma_xf_done_err = done_err_q;
  assign dma_xf_done_addr = done_addr_q;
  assign dma_st_beats_valid = beats_valid_q;
  assign dma_st_beats = beats_q;
  assign dma_st_id = done_id_q;
  assign dma_st_tag = done_tag_q;

  // Tag life: count transfers from acceptance to retirement

  reg abort_done_q;
  wire [1:0] abort_ready;
  wire [1:0] abort_fire;

  // Finish one abort per cycle, tag 0 first
  assign abort_fire = {abort_ready[1] && !abort_ready[0], abort_ready[0]};

  genvar gtag;
  generate
    for (gtag = 0; gtag < 2; gtag = gtag + 1) begin : g_tag
      localparam [0:0] TAG = gtag;

      wire error_here = (ld_err_event && (ld_err_tag == TAG)) || (st_werr_kept && (st_werr_tag == TAG))
                      || (st_perr_kept && (st_perr_tag == TAG));

      assign abort_ready[gtag] = aborting_q[gtag] && (live_q[gtag] == 8'd0);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          halted_q[gtag]   <= 1'b0;
          aborting_q[gtag] <= 1'b0;
          live_q[gtag]     <= 8'd0;
        end else begin
          live_q[gtag] <= live_q[gtag]
                        + {7'd0, accept_valid && (accept_tag == TAG)}
                        - {7'd0, refuse_valid && (refuse_tag == TAG)}
                        - {7'd0, retire_now && (retire_tag == TAG)}
                        - {7'd0, ldq_drop && (ldq_tag == TAG)}
                        - {7'd0, stq_drop && (stq_tag == TAG)};
          if (error_here) begin
            halted_q[gtag] <= 1'b1;
          end else if (live_q[gtag] == 8'd0) begin
            halted_q[gtag] <= 1'b0;
          end
          if (cmd_abort_valid && (cmd_abort_tag == TAG)) begin
            aborting_q[gtag] <= 1'b1;
          end else if (abort_fire[gtag]) begin
            aborting_q[gtag] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_done_q <= 1'b0;
    end else begin
      abort_done_q <= |abort_fire;
    end
  end

  assign dma_abort_done = abort_done_q;

  assign ld_tag = ld_tag_q;
  assign st_strb = st_strb_q;

  // Duplicate completion valids for mld_saf
  // Keep the duplicate inverted, because synthesis merges two flops with the same input and reset.
  (* keep *)
  reg done_valid_dup_n_q;
  (* keep *)
  reg beats_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_dup_n_q  <= 1'b1;
      beats_valid_dup_n_q <= 1'b1;
    end else begin
      done_valid_dup_n_q  <= !(refuse_valid || (retire_now && !retire_silent));
      beats_valid_dup_n_q <= !(!refuse_valid && retire_now && !retire_silent && pick_store_side);
    end
  end

  assign dma_xf_done_valid_dup  = !done_valid_dup_n_q;
  assign dma_st_beats_valid_dup = !beats_valid_dup_n_q;

  // Duplicate abort answer for mld_saf
  (* keep *)
  reg abort_done_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_done_dup_n_q <= 1'b1;
    end else begin
      abort_done_dup_n_q <= !(abort_ready[0] || abort_ready[1]);
    end
  end

  assign dma_abort_done_dup = !abort_done_dup_n_q;

endmodule
