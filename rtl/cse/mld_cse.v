// Checksum encoder

module mld_cse (
    clk,
    rst_n,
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
    cse_wsum_valid,
    cse_wsum_slot,
    cse_wsum,
    cse_wabs,
    cse_nonfinite,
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
    cse_wsum_valid_dup
);
  parameter ROWS = 32;
  parameter DCOLS = 32;

  `include "mld_defs.vh"
  `include "mld_cse_defs.vh"

  localparam NCH = DCOLS / MLD_CSE_NSUM;
  localparam WLAT = MLD_CSE_ADD_LAT * NCH + 2 * MLD_CSE_ADD_LAT;
  localparam WCOLS = DCOLS + 2;
  localparam ENTRY_W = 1 + MLD_SLOT_W + 2 * WCOLS * 32;

  input clk;
  input rst_n;
  input feed_cse_wrow_valid;
  input [DCOLS*MLD_OP_W-1:0] feed_cse_wrow;
  input feed_cse_wrow_int;
  input feed_cse_wrow_first;
  input feed_cse_wrow_last;
  input [MLD_SLOT_W-1:0] feed_cse_wrow_slot;
  input feed_cse_arow_valid;
  input [ROWS*MLD_OP_W-1:0] feed_cse_arow;
  input feed_cse_arow_int;
  input feed_cse_arow_first;
  input feed_cse_arow_last;
  input feed_cse_arow_chk;
  input feed_cse_arow_tend;
  output cse_wrow_ready;
  output reg cse_wide_valid;
  output reg [2*MLD_WOP_W-1:0] cse_wide;
  output reg cse_chk_valid;
  output [MLD_CSE_NROW*ROWS*MLD_OP_W-1:0] cse_chk_row;
  output reg cse_wsum_valid;
  output cse_wsum_valid_dup;
  output reg [MLD_SLOT_W-1:0] cse_wsum_slot;
  output reg [WCOLS*32-1:0] cse_wsum;
  output reg [WCOLS*32-1:0] cse_wabs;
  output reg cse_nonfinite;
  input feed_cse_win_valid;
  input [DCOLS*MLD_OP_W-1:0] feed_cse_win_data;
  input [MLD_WTAP_W-1:0] feed_cse_win_tap;
  input [1:0] feed_cse_win_phase;
  input feed_cse_win_fresh;
  input feed_cse_win_last;
  input feed_cse_win_int;
  input [MLD_WTAP_W-1:0] feed_cse_win_rtap;
  input feed_cse_win_rabs;
  output cse_win_ready;
  output [DCOLS*MLD_WOP_W-1:0] cse_win_sum;

  genvar gc;
  genvar gj;

  // ---------------------------------------------------------------------
  // Weight rows

  // Flag the skipped and nonfinite columns at the tap
  reg tap_any;
  reg tap_nonfinite;
  integer col;
  always @(*) begin
    tap_any = 1'b0;
    tap_nonfinite = 1'b0;
    for (col = 0; col < DCOLS; col = col + 1) begin
      if (!feed_cse_wrow[col*MLD_OP_W+MLD_OP_SKIP]) begin
        tap_any = 1'b1;
        tap_nonfinite = tap_nonfinite | feed_cse_wrow[col*MLD_OP_W+MLD_OP_NAN] | feed_cse_wrow[col*MLD_OP_W+MLD_OP_INF];
      end
    end
  end

  // Delay line beside the adder chains
  reg dl_valid[0:WLAT];
  reg [DCOLS*MLD_OP_W-1:0] dl_row[0:WLAT];
  reg dl_int[0:WLAT];
  reg dl_first[0:WLAT];
  reg dl_last[0:WLAT];
  reg dl_any[0:WLAT];
  reg [31:0] dl_isum[2:WLAT];
  integer stage0;
  integer stage1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage0 = 0; stage0 <= WLAT; stage0 = stage0 + 1) dl_valid[stage0] <= 1'b0;
    end else begin
      dl_valid[0] <= feed_cse_wrow_valid && cse_wrow_ready;
      for (stage0 = 1; stage0 <= WLAT; stage0 = stage0 + 1) dl_valid[stage0] <= dl_valid[stage0-1];
    end
  end

  always @(posedge clk) begin
    dl_row[0]   <= feed_cse_wrow;
    dl_int[0]   <= feed_cse_wrow_int;
    dl_first[0] <= feed_cse_wrow_first;
    dl_last[0]  <= feed_cse_wrow_last;
    dl_any[0]   <= tap_any;
    for (stage1 = 1; stage1 <= WLAT; stage1 = stage1 + 1) begin
      dl_row[stage1]   <= dl_row[stage1-1];
      dl_int[stage1]   <= dl_int[stage1-1];
      dl_first[stage1] <= dl_first[stage1-1];
      dl_last[stage1]  <= dl_last[stage1-1];
      dl_any[stage1]   <= dl_any[stage1-1];
    end
  end

  // Sum integer weights in two stages, a quarter of the row first
  // The sums enter the delay line at stage 2, because one sum over the whole row in front of stage 0 missed 400 MHz.
  localparam GROUP = DCOLS / 4;
  reg [15:0] group_isum[0:3];
  reg [15:0] group_imag[0:3];
  reg [15:0] part_isum_q[0:3];
  reg [15:0] part_imag_q[0:3];
  integer group;
  integer member;
  integer part;

  always @(*) begin
    for (group = 0; group < 4; group = group + 1) begin
      group_isum[group] = 16'd0;
      group_imag[group] = 16'd0;
      for (member = 0; member < GROUP; member = member + 1) begin
        if (!dl_row[0][(group*GROUP+member)*MLD_OP_W+MLD_OP_SKIP]) begin
          group_isum[group] = group_isum[group] + {{8{dl_row[0][(group*GROUP+member)*MLD_OP_W+7]}},
                                                   dl_row[0][(group*GROUP+member)*MLD_OP_W+:8]};
          group_imag[group] = group_imag[group] + (dl_row[0][(group*GROUP+member)*MLD_OP_W+7]
              ? 16'd0 - {{8{1'b1}}, dl_row[0][(group*GROUP+member)*MLD_OP_W+:8]}
              : {8'd0, dl_row[0][(group*GROUP+member)*MLD_OP_W+:8]});
        end
      end
    end
  end

  always @(posedge clk) begin
    for (part = 0; part < 4; part = part + 1) begin
      part_isum_q[part] <= group_isum[part];
      part_imag_q[part] <= group_imag[part];
    end
  end

  wire [15:0] row_isum = (part_isum_q[0] + part_isum_q[1]) + (part_isum_q[2] + part_isum_q[3]);
  wire [15:0] row_imag = (part_imag_q[0] + part_imag_q[1]) + (part_imag_q[2] + part_imag_q[3]);
  integer stage2;

  always @(posedge clk) begin
    dl_isum[2] <= {row_isum, row_imag};
    for (stage2 = 3; stage2 <= WLAT; stage2 = stage2 + 1) begin
      dl_isum[stage2] <= dl_isum[stage2-1];
    end
  end

  // Interleaved sums across the row, four chains
  wire [31:0] chain_sum[0:MLD_CSE_NSUM-1][0:NCH-1];
  wire [31:0] chain_abs[0:MLD_CSE_NSUM-1][0:NCH-1];

  generate
    for (gc = 0; gc < MLD_CSE_NSUM; gc = gc + 1) begin : g_chain
      for (gj = 0; gj < NCH; gj = gj + 1) begin : g_stage
        mld_cse_cstage u_stage (
            .clk(clk),
            .rst_n(rst_n),
            .cs_element(dl_row[MLD_CSE_ADD_LAT*gj][(4*gj+gc)*MLD_OP_W+:MLD_OP_W]),
            .cs_sum_in((gj == 0) ? MLD_CSE_FP_ZERO : chain_sum[gc][(gj>0)?gj-1 : 0]),
            .cs_abs_in((gj == 0) ? MLD_CSE_FP_ZERO : chain_abs[gc][(gj>0)?gj-1 : 0]),
            .cs_sum(chain_sum[gc][gj]),
            .cs_abs(chain_abs[gc][gj])
        );
      end
    end
  endgenerate

  // Combine the four chains as (S0 + S1) + (S2 + S3)
  wire [31:0] pair_sum[0:1];
  wire [31:0] pair_abs[0:1];
  wire [31:0] row_sum;
  wire [31:0] row_abs;

  generate
    for (gc = 0; gc < 2; gc = gc + 1) begin : g_pair
      /* verilator lint_off PINCONNECTEMPTY */
      // Fixed-latency adders, valid and tag unused
      mld_cse_fadd #(
          .ROUND_UP(0)
      ) u_sum (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(1'b1),
          .in_tag(1'b0),
          .in_bypass(1'b0),
          .in_a(chain_sum[2*gc][NCH-1]),
          .in_b(chain_sum[2*gc+1][NCH-1]),
          .out_valid(),
          .out_tag(),
          .out_sum(pair_sum[gc])
      );
      mld_cse_fadd #(
          .ROUND_UP(1)
      ) u_abs (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(1'b1),
          .in_tag(1'b0),
          .in_bypass(1'b0),
          .in_a(chain_abs[2*gc][NCH-1]),
          .in_b(chain_abs[2*gc+1][NCH-1]),
          .out_valid(),
          .out_tag(),
          .out_sum(pair_abs[gc])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  /* verilator lint_off PINCONNECTEMPTY */
  // Fixed-latency adders, valid and tag unused
  mld_cse_fadd #(
      .ROUND_UP(0)
  ) u_row_sum (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(1'b1),
      .in_tag(1'b0),
      .in_bypass(1'b0),
      .in_a(pair_sum[0]),
      .in_b(pair_sum[1]),
      .out_valid(),
      .out_tag(),
      .out_sum(row_sum)
  );
  mld_cse_fadd #(
      .ROUND_UP(1)
  ) u_row_abs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(1'b1),
      .in_tag(1'b0),
      .in_bypass(1'b0),
      .in_a(pair_abs[0]),
      .in_b(pair_abs[1]),
      .out_valid(),
      .out_tag(),
      .out_sum(row_abs)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Convert to wide weights
  function automatic [MLD_WOP_W-1:0] fp_to_wide;
    input [31:0] value;
    input skip;
    reg special;
    begin
      special = (value[30:23] == MLD_CSE_FP_EMAX);
      fp_to_wide = {MLD_WOP_W{1'b0}};
      fp_to_wide[MLD_WOP_SKIP] = skip;
      fp_to_wide[MLD_WOP_NAN] = special && (value[22:0] != 23'd0);
      fp_to_wide[MLD_WOP_INF] = special && (value[22:0] == 23'd0);
      fp_to_wide[MLD_WOP_SIGN] = value[31];
      fp_to_wide[MLD_WOP_EXP_LSB+:MLD_EXP_W] = ((value[30:23] == 8'd0) ? 9'd1 : {1'b0, value[30:23]})
                                               + MLD_CSE_WIDE_EXP_OFS[8:0];
      fp_to_wide[MLD_WOP_SIG_LSB+:MLD_WOP_SIG_W] = special ? 24'd0 : {value[30:23] != 8'd0, value[22:0]};
    end
  endfunction

  function automatic [MLD_WOP_W-1:0] int_to_wide;
    input [15:0] value;
    input skip;
    begin
      int_to_wide = {MLD_WOP_W{1'b0}};
      int_to_wide[MLD_WOP_SKIP] = skip;
      int_to_wide[MLD_WOP_SIG_LSB+:MLD_WOP_SIG_W] = {{8{value[15]}}, value};
    end
  endfunction

  wire out_valid = dl_valid[WLAT];
  wire out_int = dl_int[WLAT];
  wire out_skip = !dl_any[WLAT];
  wire [15:0] out_isum = dl_isum[WLAT][31:16];
  wire [15:0] out_imag = dl_isum[WLAT][15:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cse_wide_valid <= 1'b0;
    end else begin
      cse_wide_valid <= out_valid;
    end
  end

  always @(posedge clk) begin
    if (out_int) begin
      cse_wide <= {int_to_wide(out_imag, out_skip), int_to_wide(out_isum, out_skip)};
    end else begin
      cse_wide <= {fp_to_wide(row_abs, out_skip), fp_to_wide(row_sum, out_skip)};
    end
  end

  // ---------------------------------------------------------------------
  // Per-tile weight sums

  reg [1:0] tap_index_q;
  reg [1:0] out_index_q;
  wire [1:0] dl0_index = dl_first[0] ? 2'd0 : tap_index_q;
  wire [1:0] out_index = dl_first[WLAT] ? 2'd0 : out_index_q;
  reg tile_busy_q;
  reg tile_int_q;
  reg [MLD_SLOT_W-1:0] tile_slot_q;
  reg tile_nonfinite_q;
  reg [MLD_SLOT_W-1:0] tap_slot_q;
  reg tap_nonfinite_q;
  wire tile_finish = out_valid && dl_last[WLAT];

  // Tap index of the next cycle
  wire [1:0] tap_index_d = dl_valid[0] ? dl0_index + 2'd1 : tap_index_q;
  wire [1:0] dl0_index_d = feed_cse_wrow_first ? 2'd0 : tap_index_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_index_q <= 2'd0;
      out_index_q <= 2'd0;
    end else begin
      tap_index_q <= tap_index_d;
      if (out_valid) out_index_q <= out_index + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (feed_cse_wrow_valid && cse_wrow_ready) begin
      tap_slot_q <= feed_cse_wrow_slot;
      tap_nonfinite_q <= tap_nonfinite;
    end
    if (dl_valid[0]) begin
      tile_nonfinite_q <= (dl_first[0] ? 1'b0 : tile_nonfinite_q) | tap_nonfinite_q;
      if (dl_first[0]) begin
        tile_int_q  <= dl_int[0];
        tile_slot_q <= tap_slot_q;
      end
    end
  end

  wire [WCOLS*32-1:0] tile_fp_sum;
  wire [WCOLS*32-1:0] tile_fp_abs;
  // All accumulators share one schedule, so one done flag serves; the rest feed the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WCOLS-1:0] tile_sum_done;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WCOLS*32-1:0] tile_int_sum;
  wire [WCOLS*32-1:0] tile_int_abs;

  generate
    for (gj = 0; gj < WCOLS; gj = gj + 1) begin : g_tile
      wire column_valid;
      wire column_int_mode;
      wire [1:0] column_index;
      wire column_first;
      wire column_skip;
      wire [31:0] column_value;
      wire [31:0] column_int;
      wire [31:0] column_int_abs;

      if (gj < DCOLS) begin : g_data
        wire [MLD_OP_W-1:0] element = dl_row[0][gj*MLD_OP_W+:MLD_OP_W];
        wire [7:0] byte_value = element[7:0];
        mld_cse_n2f u_n2f (
            .operand(element),
            .value  (column_value)
        );
        // Register a copy of the tap index in every column
        // The copy is loaded from the next index, so it equals dl0_index in every cycle. One shared
        // index net cannot drive the index inputs of all data columns within the cycle.
        (* keep = "true" *) reg [1:0] column_index_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            column_index_q <= 2'd0;
          end else begin
            column_index_q <= dl0_index_d;
          end
        end

        assign column_valid = dl_valid[0];
        assign column_int_mode = dl_int[0];
        assign column_index = column_index_q;
        assign column_first = dl_first[0];
        assign column_skip = element[MLD_OP_SKIP];
        assign column_int = element[MLD_OP_SKIP] ? 32'd0 : {{24{byte_value[7]}}, byte_value};
        assign column_int_abs = element[MLD_OP_SKIP] ? 32'd0 : (byte_value[7] ? 32'd0 - column_int : column_int);
      end else begin : g_wide
        wire [15:0] int_value = (gj == DCOLS) ? out_isum : out_imag;
        assign column_valid = out_valid;
        assign column_int_mode = out_int;
        assign column_index = out_index;
        assign column_first = dl_first[WLAT];
        assign column_skip = out_skip;
        assign column_value = (gj == DCOLS) ? row_sum : row_abs;
        assign column_int = out_skip ? 32'd0 : {{16{int_value[15]}}, int_value};
        assign column_int_abs = out_skip ? 32'd0 : (int_value[15] ? 32'd0 - column_int : column_int);
      end

      mld_cse_wcol u_col (
          .clk(clk),
          .rst_n(rst_n),
          .wc_valid(column_valid),
          .wc_int_mode(column_int_mode),
          .wc_first(column_first),
          .wc_index(column_index),
          .wc_skip(column_skip),
          .wc_value(column_value),
          .wc_int(column_int),
          .wc_int_abs(column_int_abs),
          .wc_finish(tile_finish),
          .wc_done(tile_sum_done[gj]),
          .wc_fp_sum(tile_fp_sum[gj*32+:32]),
          .wc_fp_abs(tile_fp_abs[gj*32+:32]),
          .wc_int_sum(tile_int_sum[gj*32+:32]),
          .wc_int_abs_sum(tile_int_abs[gj*32+:32])
      );
    end
  endgenerate

  // Hold finished tiles until their last data row has gone by
  // All accumulators share one schedule, so one done flag serves; the rest feed the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire tile_push = tile_sum_done[0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ENTRY_W-1:0] tile_entry = tile_int_q
      ? {tile_nonfinite_q, tile_slot_q, tile_int_abs, tile_int_sum}
      : {tile_nonfinite_q, tile_slot_q, tile_fp_abs, tile_fp_sum};
  // All accumulators share one schedule, so one done flag serves; the rest feed the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire wq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire wq_valid;
  wire [ENTRY_W-1:0] wq_entry;
  wire [1:0] wq_count;
  // All accumulators share one schedule, so one done flag serves; the rest feed the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire tq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire tq_valid;
  wire tq_nonfinite;
  // All accumulators share one schedule, so one done flag serves; the rest feed the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] tq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire send = wq_valid && tq_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_busy_q <= 1'b0;
    end else if (feed_cse_wrow_valid && cse_wrow_ready && feed_cse_wrow_last) begin
      tile_busy_q <= 1'b1;
    end else if (tile_push) begin
      tile_busy_q <= 1'b0;
    end
  end

  assign cse_wrow_ready = !tile_busy_q && (wq_count < 2'd2);

  mld_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(2)
  ) u_wsum_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tile_push),
      .in_ready(wq_in_ready),
      .in_data(tile_entry),
      .out_valid(wq_valid),
      .out_ready(send),
      .out_data(wq_entry),
      .count(wq_count)
  );

  // ---------------------------------------------------------------------
  // Activation rows

  reg signed [15:0] lane_isum_q[0:ROWS-1];
  reg [ROWS-1:0] lane_any_q;
  reg [1:0] row_index_q;
  wire [1:0] row_index = feed_cse_arow_first ? 2'd0 : row_index_q;
  reg a_nonfinite_q;
  reg tap_a_nonfinite;
  integer lane0;
  integer lane1;

  always @(*) begin
    tap_a_nonfinite = 1'b0;
    for (lane0 = 0; lane0 < ROWS; lane0 = lane0 + 1) begin
      if (!feed_cse_arow[lane0*MLD_OP_W+MLD_OP_SKIP]) begin
        tap_a_nonfinite = tap_a_nonfinite | feed_cse_arow[lane0*MLD_OP_W+MLD_OP_NAN]
                          | feed_cse_arow[lane0*MLD_OP_W+MLD_OP_INF];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_index_q   <= 2'd0;
      a_nonfinite_q <= 1'b0;
    end else if (feed_cse_arow_valid) begin
      row_index_q   <= row_index + 2'd1;
      a_nonfinite_q <= feed_cse_arow_tend ? 1'b0 : (a_nonfinite_q | tap_a_nonfinite);
    end
  end

  // Sum integer columns at the tap
  always @(posedge clk) begin
    if (feed_cse_arow_valid) begin
      for (lane1 = 0; lane1 < ROWS; lane1 = lane1 + 1) begin
        lane_any_q[lane1] <= (feed_cse_arow_first ? 1'b0 : lane_any_q[lane1])
                            | !feed_cse_arow[lane1*MLD_OP_W+MLD_OP_SKIP];
        if (feed_cse_arow_chk && feed_cse_arow_int) begin
          lane_isum_q[lane1] <= (feed_cse_arow_first ? 16'sd0 : lane_isum_q[lane1])
              + (feed_cse_arow[lane1*MLD_OP_W+MLD_OP_SKIP] ? 16'sd0
                 : {{8{feed_cse_arow[lane1*MLD_OP_W+7]}}, feed_cse_arow[lane1*MLD_OP_W+:8]});
        end
      end
    end
  end

  // Register the FP lanes ahead of the running sums
  reg a0_valid;
  reg a0_first;
  reg a0_last;
  reg [1:0] a0_index;
  reg [ROWS*MLD_OP_W-1:0] a0_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a0_valid <= 1'b0;
    end else begin
      a0_valid <= feed_cse_arow_valid && feed_cse_arow_chk && !feed_cse_arow_int;
    end
  end

  always @(posedge clk) begin
    a0_first <= feed_cse_arow_first;
    a0_last  <= feed_cse_arow_last;
    a0_index <= row_index;
    a0_row   <= feed_cse_arow;
  end

  // All accumulators share one schedule, so one done flag serves; the rest feed the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ROWS-1:0] lane_done;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROWS*MLD_OP_W-1:0] fp_digit0;
  wire [ROWS*MLD_OP_W-1:0] fp_digit1;
  wire [ROWS*MLD_OP_W-1:0] fp_digit2;
  wire [ROWS*MLD_OP_W-1:0] fp_magnitude;

  generate
    for (gj = 0; gj < ROWS; gj = gj + 1) begin : g_lane
      mld_cse_alane u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .al_valid(a0_valid),
          .al_first(a0_first),
          .al_index(a0_index),
          .al_finish(a0_valid && a0_last),
          .al_element(a0_row[gj*MLD_OP_W+:MLD_OP_W]),
          .al_any(lane_any_q[gj]),
          .al_done(lane_done[gj]),
          .al_digit0(fp_digit0[gj*MLD_OP_W+:MLD_OP_W]),
          .al_digit1(fp_digit1[gj*MLD_OP_W+:MLD_OP_W]),
          .al_digit2(fp_digit2[gj*MLD_OP_W+:MLD_OP_W]),
          .al_magnitude(fp_magnitude[gj*MLD_OP_W+:MLD_OP_W])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cse_chk_valid <= 1'b0;
    end else if (feed_cse_arow_valid && feed_cse_arow_first) begin
      cse_chk_valid <= feed_cse_arow_last && feed_cse_arow_chk && feed_cse_arow_int;
    end else if (feed_cse_arow_valid && feed_cse_arow_last && feed_cse_arow_chk && feed_cse_arow_int) begin
      cse_chk_valid <= 1'b1;
    end else if (lane_done[0]) begin
      cse_chk_valid <= 1'b1;
    end
  end

  reg [4*ROWS*MLD_OP_W-1:0] fp_rows_q;
  always @(posedge clk) begin
    if (lane_done[0]) begin
      fp_rows_q <= {fp_magnitude, fp_digit2, fp_digit1, fp_digit0};
    end
  end

  // Build the check rows, each lane with its own copy of the pass format
  // The copies are kept apart, because one flop driving all 3,360 row bits left 160 outputs behind one buffer.
  localparam ROW_BITS = ROWS * MLD_OP_W;
  genvar gr;
  generate
    for (gr = 0; gr < ROWS; gr = gr + 1) begin : g_row
      (* keep = "true" *) reg pass_int_lane_q;
      wire [15:0] lane_isum = lane_isum_q[gr];
      // Only the high byte is a digit
      /* verilator lint_off UNUSEDSIGNAL */
      wire [15:0] high_part = lane_isum - {{8{lane_isum[7]}}, lane_isum[7:0]};
      /* verilator lint_on UNUSEDSIGNAL */
      wire lane_skip = !lane_any_q[gr];
      wire [MLD_OP_W-1:0] int_digit0 = {lane_skip, 12'd0, lane_isum[7:0]};
      wire [MLD_OP_W-1:0] int_digit1 = {lane_skip, 12'd0, high_part[15:8]};
      wire [MLD_OP_W-1:0] ones = pass_int_lane_q ? {lane_skip, 12'd0, 8'd1} : {lane_skip, 3'b000, 9'd153, 8'h80};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pass_int_lane_q <= 1'b0;
        end else if (feed_cse_arow_valid && feed_cse_arow_first) begin
          pass_int_lane_q <= feed_cse_arow_int;
        end
      end

      assign cse_chk_row[gr*MLD_OP_W+:MLD_OP_W] = pass_int_lane_q ? int_digit0 : fp_rows_q[gr*MLD_OP_W+:MLD_OP_W];
      assign cse_chk_row[ROW_BITS+gr*MLD_OP_W+:MLD_OP_W] = pass_int_lane_q ? int_digit1 :
          fp_rows_q[ROW_BITS+gr*MLD_OP_W+:MLD_OP_W];
      assign cse_chk_row[2*ROW_BITS+gr*MLD_OP_W+:MLD_OP_W] = pass_int_lane_q ? {MLD_OP_W{1'b0}} :
          fp_rows_q[2*ROW_BITS+gr*MLD_OP_W+:MLD_OP_W];
      assign cse_chk_row[3*ROW_BITS+gr*MLD_OP_W+:MLD_OP_W] = pass_int_lane_q ? {MLD_OP_W{1'b0}} :
          fp_rows_q[3*ROW_BITS+gr*MLD_OP_W+:MLD_OP_W];
      assign cse_chk_row[4*ROW_BITS+gr*MLD_OP_W+:MLD_OP_W] = ones;
    end
  endgenerate

  // Queue the activation nonfinite flag at each tile end
  mld_fifo #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_tend_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(feed_cse_arow_valid && feed_cse_arow_tend),
      .in_ready(tq_in_ready),
      .in_data(a_nonfinite_q | tap_a_nonfinite),
      .out_valid(tq_valid),
      .out_ready(send),
      .out_data(tq_nonfinite),
      .count(tq_count)
  );

  // Send the per-tile weight sums
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cse_wsum_valid <= 1'b0;
    end else begin
      cse_wsum_valid <= send;
    end
  end

  always @(posedge clk) begin
    if (send) begin
      cse_nonfinite <= wq_entry[ENTRY_W-1] | tq_nonfinite;
      cse_wsum_slot <= wq_entry[2*WCOLS*32+:MLD_SLOT_W];
      cse_wabs <= wq_entry[WCOLS*32+:WCOLS*32];
      cse_wsum <= wq_entry[0+:WCOLS*32];
    end
  end

  // ---------------------------------------------------------------------
  // Window sums

  mld_cse_win #(
      .DCOLS(DCOLS)
  ) u_win (
      .clk(clk),
      .rst_n(rst_n),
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
      .cse_win_sum(cse_win_sum)
  );

  // Duplicate weight sum valid for mld_saf
  // Keep the duplicate inverted, because synthesis merges two flops with the same input and reset.
  (* keep *)
  reg wsum_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wsum_valid_dup_n_q <= 1'b1;
    end else begin
      wsum_valid_dup_n_q <= !send;
    end
  end

  assign cse_wsum_valid_dup = !wsum_valid_dup_n_q;

endmodule
