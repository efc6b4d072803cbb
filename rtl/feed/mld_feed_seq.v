// Feed pass sequencer

module mld_feed_seq (
    clk,
    rst_n,
    rcv_iss_valid,
    feed_iss_ready,
    rcv_iss_slot,
    rcv_iss_tile,
    cmd_a_slices,
    cmd_b_slices,
    cmd_ccfg,
    launch_ready,
    pass_done,
    launch_valid,
    launch_pass,
    seq_state
);
  parameter ROWS = 32;
  // Every feed module takes the same parameter set, so some go unused
  /* verilator lint_off UNUSEDPARAM */
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;
  /* verilator lint_on UNUSEDPARAM */
  parameter L = 3;

  `include "mld_defs.vh"
  `include "mld_feed_defs.vh"

  localparam ROWS_LOG = $clog2(ROWS);

  input clk;
  input rst_n;
  input rcv_iss_valid;
  output feed_iss_ready;
  input [MLD_SLOT_W-1:0] rcv_iss_slot;
  input [MLD_TC_W-1:0] rcv_iss_tile;
  input [4*8-1:0] cmd_a_slices;
  input [8*8-1:0] cmd_b_slices;
  // The feed needs the array geometry only, not the post-processor fields
  /* verilator lint_off UNUSEDSIGNAL */
  input [2*MLD_CCFG_W-1:0] cmd_ccfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input launch_ready;
  input pass_done;
  output launch_valid;
  output [MLD_FEED_PD_W-1:0] launch_pass;
  output [MLD_FEED_ST_W-1:0] seq_state;

  reg [1:0] state_q;
  reg [MLD_TC_W-1:0] tile_q;
  reg [MLD_SLOT_W-1:0] slot_q;
  reg [12:0] k0_q;
  reg [MLD_SPA_W-1:0] slice_addr_q;
  reg buf_q;
  reg [1:0] outstanding_q;

  wire tag = tile_q[MLD_TC_TAG];
  wire abuf = tile_q[MLD_TC_ABUF];
  wire [1:0] bbuf = tile_q[MLD_TC_BBUF_LSB+:MLD_TC_BBUF_W];
  wire [1:0] fmta = tile_q[MLD_TC_FMTA_LSB+:MLD_FMT_W];
  wire [1:0] fmtb = tile_q[MLD_TC_FMTB_LSB+:MLD_FMT_W];
  wire [12:0] klen = tile_q[MLD_TC_KLEN_LSB+:MLD_TC_KLEN_W];
  wire [MLD_SPA_W-1:0] abase = tile_q[MLD_TC_ABASE_LSB+:MLD_SPA_W];
  wire [MLD_SPA_W-1:0] astr = tile_q[MLD_TC_ASTR_LSB+:MLD_SPA_W];
  wire [MLD_SPA_W-1:0] bbase = tile_q[MLD_TC_BBASE_LSB+:MLD_SPA_W];
  wire [MLD_SPA_W-1:0] bbase2 = tile_q[MLD_TC_BBASE2_LSB+:MLD_SPA_W];
  wire conv = (tile_q[MLD_TC_OPK_LSB+:MLD_TC_OPK_W] == MLD_OPK_CONV);
  // Only the column offset within a block is needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] n0 = tile_q[MLD_TC_N0_LSB+:MLD_TC_N0_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // Capture the job geometry with the tile
  // KH, the kind and the average flag are not needed, because KLEN ends the passes
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MLD_CCFG_W-1:0] iss_geometry = cmd_ccfg[rcv_iss_tile[MLD_TC_TAG]*MLD_CCFG_W+:MLD_CCFG_W];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MLD_CC_HW_W-1:0] height_q;
  reg [MLD_CC_HW_W-1:0] width_q;
  reg [MLD_CC_OW_W-1:0] out_width_q;
  reg [MLD_FEED_TAP_W-1:0] kernel_w_q;
  reg [MLD_CC_F_W-1:0] stride_h_q;
  reg [MLD_CC_F_W-1:0] stride_w_q;
  reg [MLD_CC_F_W-1:0] dilation_h_q;
  reg [MLD_CC_F_W-1:0] dilation_w_q;
  reg [MLD_CC_F_W-1:0] pad_left_q;
  reg [MLD_CC_CG_W-1:0] groups_q;
  reg [MLD_CC_CLAST_W-1:0] clast_q;

  // Precompute the byte steps of one tile
  wire pixel_shift = (fmta == MLD_FMT_BF16);
  wire [MLD_SPA_W-1:0] row_pitch = pixel_shift ? {2'b00, width_q, 6'd0} : {3'b000, width_q, 5'd0};
  wire [MLD_TC_IY0_W-1:0] iy0 = tile_q[MLD_TC_IY0_LSB+:MLD_TC_IY0_W];
  // The band starts at most PT rows below IY0, so three bits of the lead are enough
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MLD_TC_IY0_W-1:0] band_lead = {1'b0, tile_q[MLD_TC_IYLO_LSB+:MLD_TC_IYLO_W]} - iy0;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic [MLD_SPA_W-1:0] times_small;
    input [MLD_CC_F_W-1:0] factor;
    input [MLD_SPA_W-1:0] value;
    begin
      times_small = (factor[0] ? value : {MLD_SPA_W{1'b0}})
                    + (factor[1] ? {value[MLD_SPA_W-2:0], 1'b0} : {MLD_SPA_W{1'b0}})
                    + (factor[2] ? {value[MLD_SPA_W-3:0], 2'b00} : {MLD_SPA_W{1'b0}});
    end
  endfunction

  function automatic [MLD_SPA_W-1:0] pixels_to_bytes;
    input [MLD_CC_F_W-1:0] pixels;
    input wide;
    begin
      pixels_to_bytes = wide ? {11'd0, pixels, 6'd0} : {12'd0, pixels, 5'd0};
    end
  endfunction

  reg [MLD_SPA_W-1:0] y_step_q;
  reg [MLD_SPA_W-1:0] kh_step_q;
  reg [MLD_SPA_W-1:0] kw_step_q;
  reg [MLD_SPA_W-1:0] tap_row_q;
  reg [MLD_SPA_W-1:0] tap_addr_q;
  reg [MLD_SPA_W-1:0] group_offset_q;
  reg [MLD_FEED_PIX_W-1:0] tap_iy_q;
  reg [MLD_FEED_PIX_W-1:0] tap_ix_q;
  reg [MLD_CC_CG_W-1:0] group_q;
  reg [MLD_FEED_TAP_W-1:0] kw_q;

  wire [MLD_FEED_PIX_W-1:0] ix_origin = {MLD_FEED_PIX_W{1'b0}} - {{(MLD_FEED_PIX_W - MLD_CC_F_W) {1'b0}}, pad_left_q};
  wire [MLD_SPA_W-1:0] tap_origin = abase - times_small(
      band_lead[MLD_CC_F_W-1:0], row_pitch
  ) - pixels_to_bytes(
      pad_left_q, pixel_shift
  );

  // Check slice readiness
  // The counts are in K-slices of ROWS rows, so pass s needs both counts above s. Compare at
  // full width to avoid launching early when the pass index passes 255. A convolution pass needs
  // only its channel group of the band.
  wire [12:0] slice = k0_q >> ROWS_LOG;
  wire [12:0] a_need = conv ? {6'd0, group_q} : slice;
  wire [7:0] a_count = cmd_a_slices[{tag, abuf}*8+:8];
  wire [7:0] b_count = cmd_b_slices[{tag, bbuf}*8+:8];
  wire slices_ready = ({5'd0, a_count} > a_need) && ({5'd0, b_count} > slice);

  // Bound passes in flight, the third one only prefetching its weights
  wire gate_open = (outstanding_q != 2'd3);

  wire [12:0] k_remaining = klen - k0_q;
  wire last_pass = (k_remaining <= ROWS[12:0]);
  wire [MLD_FEED_PD_KVAL_W-1:0] k_valid = last_pass ? k_remaining[MLD_FEED_PD_KVAL_W-1:0]
                                                    : ROWS[MLD_FEED_PD_KVAL_W-1:0];

  // Mask the channels past C in the last group
  wire last_group = (group_q == groups_q - 1'b1);
  wire [MLD_CC_CLAST_W:0] channels_left = {1'b0, clast_q} - {2'b00, k0_q[4:0]};
  wire [MLD_FEED_PD_KVAL_W-1:0] channel_valid =
      channels_left[MLD_CC_CLAST_W] ? {MLD_FEED_PD_KVAL_W{1'b0}}
      : ((channels_left[MLD_CC_CLAST_W-1:0] > ROWS[MLD_CC_CLAST_W-1:0]) ? ROWS[MLD_FEED_PD_KVAL_W-1:0]
         : channels_left[MLD_FEED_PD_KVAL_W-1:0]);
  wire [MLD_FEED_PD_KVAL_W-1:0] pass_valid = (conv && last_group && (channel_valid < k_valid)) ? channel_valid
                                                                                            : k_valid;

  assign launch_valid = (state_q == MLD_FEED_ST_RUN) && gate_open && slices_ready;
  wire launch = launch_valid && launch_ready;
  assign feed_iss_ready = (state_q == MLD_FEED_ST_IDLE);
  wire accept = rcv_iss_valid && feed_iss_ready;

  // Pack the pass descriptor
  wire bf16_b = (fmtb == MLD_FMT_BF16);
  wire [MLD_SPA_W-1:0] b_offset = bf16_b ? {1'b0, k0_q, 6'd0} : {2'b00, k0_q, 5'd0};
  wire [MLD_SPA_W-1:0] a_row = conv ? tap_addr_q + group_offset_q : slice_addr_q;
  reg [MLD_FEED_PD_W-1:0] pass_word;
  always @(*) begin
    pass_word = {MLD_FEED_PD_W{1'b0}};
    pass_word[MLD_FEED_PD_SLOT_LSB+:MLD_SLOT_W] = slot_q;
    pass_word[MLD_FEED_PD_FIRST] = (k0_q == 13'd0);
    pass_word[MLD_FEED_PD_LAST] = last_pass;
    pass_word[MLD_FEED_PD_BUF] = buf_q;
    pass_word[MLD_FEED_PD_CHKEN] = tile_q[MLD_TC_CHKEN];
    pass_word[MLD_FEED_PD_FMTA_LSB+:MLD_FMT_W] = fmta;
    pass_word[MLD_FEED_PD_FMTB_LSB+:MLD_FMT_W] = fmtb;
    pass_word[MLD_FEED_PD_MROWS_LSB+:MLD_TC_MROWS_W] = tile_q[MLD_TC_MROWS_LSB+:MLD_TC_MROWS_W];
    pass_word[MLD_FEED_PD_KVAL_LSB+:MLD_FEED_PD_KVAL_W] = pass_valid;
    pass_word[MLD_FEED_PD_AROW_LSB+:MLD_SPA_W] = a_row;
    pass_word[MLD_FEED_PD_ASUB_LSB+:5] = k0_q[4:0];
    pass_word[MLD_FEED_PD_BROW_LSB+:MLD_SPA_W] = bbase + b_offset;
    pass_word[MLD_FEED_PD_BROW2_LSB+:MLD_SPA_W] = bbase2 + b_offset;
    pass_word[MLD_FEED_PD_NOFF_LSB+:5] = n0[4:0];
    pass_word[MLD_FEED_PD_NCOLS_LSB+:MLD_TC_NCOLS_W] = tile_q[MLD_TC_NCOLS_LSB+:MLD_TC_NCOLS_W];
    pass_word[MLD_FEED_PD_TAG] = tag;
    pass_word[MLD_FEED_PD_ABUF] = abuf;
    pass_word[MLD_FEED_PD_BBUF_LSB+:2] = bbuf;
    pass_word[MLD_FEED_PD_K0_LSB+:MLD_FEED_PD_K0_W] = k0_q;
    pass_word[MLD_FEED_PD_CONV] = conv;
    pass_word[MLD_FEED_PD_GRP_LSB+:MLD_CC_CG_W] = group_q;
    pass_word[MLD_FEED_PD_IY_LSB+:MLD_FEED_PIX_W] = tap_iy_q;
    pass_word[MLD_FEED_PD_IX_LSB+:MLD_FEED_PIX_W] = tap_ix_q;
    pass_word[MLD_FEED_PD_YSTEP_LSB+:MLD_SPA_W] = y_step_q;
    pass_word[MLD_FEED_PD_SH_LSB+:MLD_CC_F_W] = stride_h_q;
    pass_word[MLD_FEED_PD_SW_LSB+:MLD_CC_F_W] = stride_w_q;
    pass_word[MLD_FEED_PD_H_LSB+:MLD_CC_HW_W] = height_q;
    pass_word[MLD_FEED_PD_W_LSB+:MLD_CC_HW_W] = width_q;
    pass_word[MLD_FEED_PD_OW_LSB+:MLD_CC_OW_W] = out_width_q;
  end
  assign launch_pass = pass_word;

  // Advance tiles and passes
  wire slice_end = (((k0_q + ROWS[12:0]) & 13'd31) == 13'd0);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= MLD_FEED_ST_IDLE;
      k0_q <= 13'd0;
      buf_q <= 1'b0;
      outstanding_q <= 2'd0;
      slot_q <= {MLD_SLOT_W{1'b0}};
      tile_q <= {MLD_TC_W{1'b0}};
      slice_addr_q <= {MLD_SPA_W{1'b0}};
    end else begin
      if (accept) begin
        state_q <= MLD_FEED_ST_SETUP;
        tile_q <= rcv_iss_tile;
        slot_q <= rcv_iss_slot;
        k0_q <= 13'd0;
        slice_addr_q <= rcv_iss_tile[MLD_TC_ABASE_LSB+:MLD_SPA_W];
      end else if (state_q == MLD_FEED_ST_SETUP) begin
        state_q <= MLD_FEED_ST_RUN;
      end else if (launch) begin
        buf_q <= !buf_q;
        k0_q  <= k0_q + ROWS[12:0];
        if (last_pass) state_q <= MLD_FEED_ST_IDLE;
        if (slice_end) slice_addr_q <= slice_addr_q + astr;
      end
      outstanding_q <= outstanding_q + {1'b0, launch} - {1'b0, pass_done};
    end
  end

  // Hold the geometry of the tile's job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      height_q <= {MLD_CC_HW_W{1'b0}};
      width_q <= {MLD_CC_HW_W{1'b0}};
      out_width_q <= {MLD_CC_OW_W{1'b0}};
      kernel_w_q <= {MLD_FEED_TAP_W{1'b0}};
      stride_h_q <= {MLD_CC_F_W{1'b0}};
      stride_w_q <= {MLD_CC_F_W{1'b0}};
      dilation_h_q <= {MLD_CC_F_W{1'b0}};
      dilation_w_q <= {MLD_CC_F_W{1'b0}};
      pad_left_q <= {MLD_CC_F_W{1'b0}};
      groups_q <= {MLD_CC_CG_W{1'b0}};
      clast_q <= {MLD_CC_CLAST_W{1'b0}};
    end else if (accept) begin
      height_q <= iss_geometry[MLD_CC_H_LSB+:MLD_CC_HW_W];
      width_q <= iss_geometry[MLD_CC_W_LSB+:MLD_CC_HW_W];
      out_width_q <= iss_geometry[MLD_CC_OW_LSB+:MLD_CC_OW_W];
      kernel_w_q <= iss_geometry[MLD_CC_KW_LSB+:MLD_FEED_TAP_W];
      stride_h_q <= iss_geometry[MLD_CC_SH_LSB+:MLD_CC_F_W];
      stride_w_q <= iss_geometry[MLD_CC_SW_LSB+:MLD_CC_F_W];
      dilation_h_q <= iss_geometry[MLD_CC_DH_LSB+:MLD_CC_F_W];
      dilation_w_q <= iss_geometry[MLD_CC_DW_LSB+:MLD_CC_F_W];
      pad_left_q <= iss_geometry[MLD_CC_PADL_LSB+:MLD_CC_F_W];
      groups_q <= iss_geometry[MLD_CC_CG_LSB+:MLD_CC_CG_W];
      clast_q <= iss_geometry[MLD_CC_CLAST_LSB+:MLD_CC_CLAST_W];
    end
  end

  // Walk the taps and channel groups of a convolution
  // Channel groups are innermost, then kw, then kh, as in the reduction index. Every step is an
  // add of a step precomputed in the setup cycle, so no pass multiplies.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_step_q <= {MLD_SPA_W{1'b0}};
      kh_step_q <= {MLD_SPA_W{1'b0}};
      kw_step_q <= {MLD_SPA_W{1'b0}};
      tap_row_q <= {MLD_SPA_W{1'b0}};
      tap_addr_q <= {MLD_SPA_W{1'b0}};
      group_offset_q <= {MLD_SPA_W{1'b0}};
      tap_iy_q <= {MLD_FEED_PIX_W{1'b0}};
      tap_ix_q <= {MLD_FEED_PIX_W{1'b0}};
      group_q <= {MLD_CC_CG_W{1'b0}};
      kw_q <= {MLD_FEED_TAP_W{1'b0}};
    end else if (state_q == MLD_FEED_ST_SETUP) begin
      y_step_q <= times_small(stride_h_q, row_pitch);
      kh_step_q <= times_small(dilation_h_q, row_pitch);
      kw_step_q <= pixels_to_bytes(dilation_w_q, pixel_shift);
      tap_row_q <= tap_origin;
      tap_addr_q <= tap_origin;
      group_offset_q <= {MLD_SPA_W{1'b0}};
      tap_iy_q <= {iy0[MLD_TC_IY0_W-1], iy0};
      tap_ix_q <= ix_origin;
      group_q <= {MLD_CC_CG_W{1'b0}};
      kw_q <= {MLD_FEED_TAP_W{1'b0}};
    end else if (launch && slice_end) begin
      if (!last_group) begin
        group_q <= group_q + 1'b1;
        group_offset_q <= group_offset_q + astr;
      end else begin
        group_q <= {MLD_CC_CG_W{1'b0}};
        group_offset_q <= {MLD_SPA_W{1'b0}};
        if (kw_q != kernel_w_q - 1'b1) begin
          kw_q <= kw_q + 1'b1;
          tap_addr_q <= tap_addr_q + kw_step_q;
          tap_ix_q <= tap_ix_q + {{(MLD_FEED_PIX_W - MLD_CC_F_W) {1'b0}}, dilation_w_q};
        end else begin
          kw_q <= {MLD_FEED_TAP_W{1'b0}};
          tap_row_q <= tap_row_q + kh_step_q;
          tap_addr_q <= tap_row_q + kh_step_q;
          tap_ix_q <= ix_origin;
          tap_iy_q <= tap_iy_q + {{(MLD_FEED_PIX_W - MLD_CC_F_W) {1'b0}}, dilation_h_q};
        end
      end
    end
  end

  assign seq_state = {k0_q, outstanding_q, buf_q, state_q};

endmodule
