// Window beat generator

module mld_feed_win_gen (
    clk,
    rst_n,
    iss_valid,
    iss_ready,
    iss_slot,
    iss_tile,
    cmd_ccfg,
    cmd_a_slices,
    req_valid,
    req_ready,
    req_addr,
    rsp_room,
    beat_valid,
    beat_room,
    beat_word,
    req_valid_dup
);
  parameter ROWS = 32;
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;
  parameter L = 3;

  `include "mld_defs.vh"
  `include "mld_feed_defs.vh"
  `include "mld_feed_win_defs.vh"

  localparam GA = MLD_FWIN_GA_W;
  localparam CO = MLD_FWIN_CO_W;
  localparam F = MLD_CC_F_W;
  localparam PIX_W = MLD_TC_MROWS_W + 1;

  input clk;
  input rst_n;
  input iss_valid;
  output iss_ready;
  input [MLD_SLOT_W-1:0] iss_slot;
  // The generator reads only the window fields of the tile
  /* verilator lint_off UNUSEDSIGNAL */
  input [MLD_TC_W-1:0] iss_tile;
  input [2*MLD_CCFG_W-1:0] cmd_ccfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input [4*8-1:0] cmd_a_slices;
  output req_valid;
  input req_ready;
  output [MLD_FEED_AW-1:0] req_addr;
  input rsp_room;
  output beat_valid;
  input beat_room;
  output [MLD_FWIN_BD_W-1:0] beat_word;
  output req_valid_dup;

  reg [MLD_FWIN_ST_W-1:0] state_q;
  reg [MLD_FWIN_SU_W-1:0] setup_q;

  // Tile fields
  reg [MLD_TC_W-1:0] tile_q;
  // The kind and average flag of the geometry are for mld_vpu
  /* verilator lint_off UNUSEDSIGNAL */
  reg [MLD_CCFG_W-1:0] geom_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MLD_SLOT_W-1:0] slot_q;

  wire tag = tile_q[MLD_TC_TAG];
  wire [MLD_FMT_W-1:0] format = tile_q[MLD_TC_FMTA_LSB+:MLD_FMT_W];
  wire int_mode = (format == MLD_FMT_INT8);
  wire depthwise = (tile_q[MLD_TC_OPK_LSB+:MLD_TC_OPK_W] == MLD_OPK_DW);
  wire checks = depthwise && tile_q[MLD_TC_CHKEN];
  wire [MLD_TC_MROWS_W-1:0] mrows = tile_q[MLD_TC_MROWS_LSB+:MLD_TC_MROWS_W];
  wire [MLD_TC_NCOLS_W-1:0] ncols = tile_q[MLD_TC_NCOLS_LSB+:MLD_TC_NCOLS_W];
  wire [MLD_SPA_W-1:0] abase = tile_q[MLD_TC_ABASE_LSB+:MLD_SPA_W];
  wire [MLD_TC_N0_W-1:0] n0 = tile_q[MLD_TC_N0_LSB+:MLD_TC_N0_W];
  wire signed [MLD_TC_IY0_W-1:0] iy0 = tile_q[MLD_TC_IY0_LSB+:MLD_TC_IY0_W];
  wire [MLD_TC_IYLO_W-1:0] iylo = tile_q[MLD_TC_IYLO_LSB+:MLD_TC_IYLO_W];

  wire [MLD_CC_HW_W-1:0] height = geom_q[MLD_CC_H_LSB+:MLD_CC_HW_W];
  wire [MLD_CC_HW_W-1:0] width = geom_q[MLD_CC_W_LSB+:MLD_CC_HW_W];
  wire [MLD_CC_OW_W-1:0] out_width = geom_q[MLD_CC_OW_LSB+:MLD_CC_OW_W];
  wire [F-1:0] kernel_h = geom_q[MLD_CC_KH_LSB+:F];
  wire [F-1:0] kernel_w = geom_q[MLD_CC_KW_LSB+:F];
  wire [F-1:0] stride_h = geom_q[MLD_CC_SH_LSB+:F];
  wire [F-1:0] stride_w = geom_q[MLD_CC_SW_LSB+:F];
  wire [F-1:0] dilation_h = geom_q[MLD_CC_DH_LSB+:F];
  wire [F-1:0] dilation_w = geom_q[MLD_CC_DW_LSB+:F];
  wire [F-1:0] pad_left = geom_q[MLD_CC_PADL_LSB+:F];
  wire [MLD_CC_CG_W-1:0] groups = geom_q[MLD_CC_CG_LSB+:MLD_CC_CG_W];
  wire [MLD_CC_CLAST_W-1:0] clast = geom_q[MLD_CC_CLAST_LSB+:MLD_CC_CLAST_W];

  // Per-tile steps, formed once after the issue
  reg pixel_wide_q;
  reg [GA-1:0] line_bytes_q;
  reg [GA-1:0] step_dw_q;
  reg [GA-1:0] step_sw_q;
  reg [GA-1:0] step_dh_q;
  reg [GA-1:0] step_sh_q;
  reg [GA-1:0] pad_bytes_q;
  reg [GA-1:0] band_ofs_q;
  reg [PIX_W-1:0] two_rows_q;
  reg [DCOLS-1:0] lanes_q;

  // Window position
  reg signed [CO-1:0] row_iy_q;
  reg [GA-1:0] row_addr_q;
  reg signed [CO-1:0] pix_ix_q;
  reg [GA-1:0] pix_addr_q;
  reg signed [CO-1:0] line_iy_q;
  reg [GA-1:0] line_addr_q;
  reg signed [CO-1:0] tap_ix_q;
  reg [GA-1:0] tap_addr_q;
  reg [F-1:0] kh_q;
  reg [F-1:0] kw_q;
  reg [MLD_WTAP_W-1:0] tap_q;
  reg [MLD_WK_W-1:0] kind_q;
  reg [MLD_CC_OW_W-1:0] ox_q;
  reg [PIX_W-1:0] pixels_left_q;
  reg last_row_q;

  assign iss_ready = (state_q == MLD_FWIN_ST_IDLE);
  wire start = iss_valid && iss_ready;

  // Wait for the band of the tile
  wire [1:0] slice_index = {tag, tile_q[MLD_TC_ABUF]};
  wire band_ready = (cmd_a_slices[slice_index*8+:8] != 8'd0);

  // Classify the current beat
  wire data_kind = (kind_q == MLD_WK_DATA);
  wire signed [CO-1:0] height_limit = {2'b00, height};
  wire signed [CO-1:0] width_limit = {2'b00, width};
  wire row_inside = (line_iy_q >= 0) && (line_iy_q < height_limit);
  wire column_inside = (tap_ix_q >= 0) && (tap_ix_q < width_limit);
  wire in_image = row_inside && column_inside;
  wire need_read = data_kind && in_image;
  wire last_tap = (kh_q == kernel_h - 1'b1) && (kw_q == kernel_w - 1'b1);
  wire last_pixel = (ox_q == out_width - 1'b1);
  wire row_end = data_kind ? (last_pixel && !checks) : (kind_q == MLD_WK_ONES);
  wire running = (state_q == MLD_FWIN_ST_RUN);

  // Issue a beat, with its read when the tap is in_image the input
  assign req_valid = running && need_read && beat_room && rsp_room;

  // Duplicate request valid for mld_saf
  (* keep *)
  wire req_valid_dup_n = !running || !need_read || !beat_room || !rsp_room;
  assign req_valid_dup = !req_valid_dup_n;
  wire advance = running && beat_room && (!need_read || (rsp_room && req_ready));
  assign beat_valid = advance;
  assign req_addr   = {tap_addr_q[MLD_FEED_AW-1:6], 6'd0};

  // Next pixel kind after the last tap
  reg [MLD_WK_W-1:0] next_kind;
  always @(*) begin
    case (kind_q)
      MLD_WK_DATA: next_kind = MLD_WK_WSUM;
      MLD_WK_WSUM: next_kind = int_mode ? MLD_WK_ONES : MLD_WK_WABS;
      default: next_kind = MLD_WK_ONES;
    endcase
  end

  // Pack the beat
  reg [MLD_FWIN_BD_W-1:0] word;
  always @(*) begin
    word = {MLD_FWIN_BD_W{1'b0}};
    word[MLD_FWIN_BD_KIND_LSB+:MLD_WK_W] = kind_q;
    word[MLD_FWIN_BD_TAP_LSB+:MLD_WTAP_W] = tap_q;
    word[MLD_FWIN_BD_PLAST] = last_tap;
    word[MLD_FWIN_BD_RLAST] = last_tap && row_end;
    word[MLD_FWIN_BD_TLAST] = last_tap && row_end && last_row_q;
    word[MLD_FWIN_BD_PHASE_LSB+:2] = ox_q[1:0];
    word[MLD_FWIN_BD_FRESH] = (ox_q < 4);
    word[MLD_FWIN_BD_DLAST] = data_kind && last_tap && last_pixel;
    word[MLD_FWIN_BD_READ] = need_read;
    word[MLD_FWIN_BD_HALF] = tap_addr_q[5] && !pixel_wide_q;
    word[MLD_FWIN_BD_CSE] = checks;
    word[MLD_FWIN_BD_SLOT_LSB+:MLD_SLOT_W] = slot_q;
    word[MLD_FWIN_BD_FMT_LSB+:MLD_FMT_W] = format;
    word[MLD_FWIN_BD_OFF_LSB+:MLD_FWIN_BD_OFF_W] = n0[MLD_FWIN_BD_OFF_W-1:0];
    word[MLD_FWIN_BD_ADDR_LSB+:MLD_FEED_AW] = req_addr;
    word[MLD_FWIN_BD_LANES_LSB+:DCOLS] = lanes_q;
  end
  assign beat_word = word;

  // Valid lanes of the tile: below NCOLS and below C in the last group
  reg [DCOLS-1:0] lanes;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < DCOLS; lane = lane + 1) begin
      lanes[lane] = (lane < ncols)
          && (((n0 >> 5) != {{(MLD_TC_N0_W - MLD_CC_CG_W) {1'b0}}, groups - 1'b1})
              || (({1'b0, n0[4:0]} + lane[5:0]) < clast));
    end
  end

  // Step state and setup
  wire [GA-1:0] pixel_bytes = pixel_wide_q ? 24'd64 : 24'd32;
  // IY0 lies at most seven rows above IYLO, so five bits hold the difference
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MLD_TC_IY0_W-1:0] band_diff = iy0 - $signed({1'b0, iylo});
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [4:0] band_rows = band_diff[4:0];
  // Only the address bits of the band offset are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [GA:0] band_product = band_rows * $signed({1'b0, line_bytes_q});
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= MLD_FWIN_ST_IDLE;
      setup_q <= {MLD_FWIN_SU_W{1'b0}};
      kh_q <= {F{1'b0}};
      kw_q <= {F{1'b0}};
      tap_q <= {MLD_WTAP_W{1'b0}};
      kind_q <= MLD_WK_DATA;
      ox_q <= {MLD_CC_OW_W{1'b0}};
      pixels_left_q <= {PIX_W{1'b0}};
      last_row_q <= 1'b0;
    end else begin
      case (state_q)
        MLD_FWIN_ST_IDLE: begin
          if (start) begin
            state_q <= MLD_FWIN_ST_SETUP;
            setup_q <= {MLD_FWIN_SU_W{1'b0}};
          end
        end
        MLD_FWIN_ST_SETUP: begin
          setup_q <= setup_q + 1'b1;
          if (setup_q == MLD_FWIN_SU_LAST) begin
            state_q <= MLD_FWIN_ST_WAIT;
            kh_q <= {F{1'b0}};
            kw_q <= {F{1'b0}};
            tap_q <= {MLD_WTAP_W{1'b0}};
            kind_q <= MLD_WK_DATA;
            ox_q <= {MLD_CC_OW_W{1'b0}};
            pixels_left_q <= {1'b0, mrows};
            last_row_q <= ({1'b0, mrows} == {{(PIX_W - MLD_CC_OW_W) {1'b0}}, out_width});
          end
        end
        MLD_FWIN_ST_WAIT: begin
          if (band_ready) state_q <= MLD_FWIN_ST_RUN;
        end
        default: begin
          if (advance) begin
            if (!last_tap) begin
              tap_q <= tap_q + 1'b1;
              if (kw_q == kernel_w - 1'b1) begin
                kw_q <= {F{1'b0}};
                kh_q <= kh_q + 1'b1;
              end else begin
                kw_q <= kw_q + 1'b1;
              end
            end else begin
              tap_q <= {MLD_WTAP_W{1'b0}};
              kw_q  <= {F{1'b0}};
              kh_q  <= {F{1'b0}};
              if (data_kind && !last_pixel) begin
                ox_q <= ox_q + 1'b1;
              end else if (!row_end) begin
                kind_q <= next_kind;
              end else if (last_row_q) begin
                state_q <= MLD_FWIN_ST_IDLE;
              end else begin
                kind_q <= MLD_WK_DATA;
                ox_q <= {MLD_CC_OW_W{1'b0}};
                pixels_left_q <= pixels_left_q - {{(PIX_W - MLD_CC_OW_W) {1'b0}}, out_width};
                last_row_q <= (pixels_left_q == two_rows_q);
              end
            end
          end
        end
      endcase
    end
  end

  // Capture the tile and its job geometry
  always @(posedge clk) begin
    if (start) begin
      tile_q <= iss_tile;
      slot_q <= iss_slot;
      geom_q <= iss_tile[MLD_TC_TAG] ? cmd_ccfg[MLD_CCFG_W+:MLD_CCFG_W] : cmd_ccfg[0+:MLD_CCFG_W];
    end
  end

  // Form the per-tile steps: products of a 3-bit factor, once per tile
  always @(posedge clk) begin
    if ((state_q == MLD_FWIN_ST_SETUP) && (setup_q == {MLD_FWIN_SU_W{1'b0}})) begin
      pixel_wide_q <= (format == MLD_FMT_BF16);
      line_bytes_q <= {{(GA - MLD_CC_HW_W - 6) {1'b0}}, width, 6'd0} >> (format != MLD_FMT_BF16);
      two_rows_q <= {{(PIX_W - MLD_CC_OW_W) {1'b0}}, out_width} << 1;
      lanes_q <= lanes;
    end
    if ((state_q == MLD_FWIN_ST_SETUP) && (setup_q == 2'd1)) begin
      step_dw_q   <= dilation_w * pixel_bytes;
      step_sw_q   <= stride_w * pixel_bytes;
      pad_bytes_q <= pad_left * pixel_bytes;
      step_dh_q   <= dilation_h * line_bytes_q;
      step_sh_q   <= stride_h * line_bytes_q;
      band_ofs_q  <= band_product[GA-1:0];
    end
  end

  // Move the window, with one add per register and beat
  wire [GA-1:0] row_start = {{(GA - MLD_SPA_W) {1'b0}}, abase} + band_ofs_q;
  wire signed [CO-1:0] pad_ix = -$signed({{(CO - F) {1'b0}}, pad_left});

  always @(posedge clk) begin
    if ((state_q == MLD_FWIN_ST_SETUP) && (setup_q == MLD_FWIN_SU_LAST)) begin
      row_iy_q <= {{(CO - MLD_TC_IY0_W) {iy0[MLD_TC_IY0_W-1]}}, iy0};
      row_addr_q <= row_start;
      pix_ix_q <= pad_ix;
      pix_addr_q <= row_start - pad_bytes_q;
      line_iy_q <= {{(CO - MLD_TC_IY0_W) {iy0[MLD_TC_IY0_W-1]}}, iy0};
      line_addr_q <= row_start - pad_bytes_q;
      tap_ix_q <= pad_ix;
      tap_addr_q <= row_start - pad_bytes_q;
    end else if (advance) begin
      if (!last_tap) begin
        if (kw_q == kernel_w - 1'b1) begin
          line_iy_q <= line_iy_q + $signed({{(CO - F) {1'b0}}, dilation_h});
          line_addr_q <= line_addr_q + step_dh_q;
          tap_ix_q <= pix_ix_q;
          tap_addr_q <= line_addr_q + step_dh_q;
        end else begin
          tap_ix_q   <= tap_ix_q + $signed({{(CO - F) {1'b0}}, dilation_w});
          tap_addr_q <= tap_addr_q + step_dw_q;
        end
      end else if (data_kind && !last_pixel) begin
        pix_ix_q <= pix_ix_q + $signed({{(CO - F) {1'b0}}, stride_w});
        pix_addr_q <= pix_addr_q + step_sw_q;
        line_iy_q <= row_iy_q;
        line_addr_q <= pix_addr_q + step_sw_q;
        tap_ix_q <= pix_ix_q + $signed({{(CO - F) {1'b0}}, stride_w});
        tap_addr_q <= pix_addr_q + step_sw_q;
      end else if (row_end) begin
        row_iy_q <= row_iy_q + $signed({{(CO - F) {1'b0}}, stride_h});
        row_addr_q <= row_addr_q + step_sh_q;
        pix_ix_q <= pad_ix;
        pix_addr_q <= row_addr_q + step_sh_q - pad_bytes_q;
        line_iy_q <= row_iy_q + $signed({{(CO - F) {1'b0}}, stride_h});
        line_addr_q <= row_addr_q + step_sh_q - pad_bytes_q;
        tap_ix_q <= pad_ix;
        tap_addr_q <= row_addr_q + step_sh_q - pad_bytes_q;
      end
    end
  end

endmodule
