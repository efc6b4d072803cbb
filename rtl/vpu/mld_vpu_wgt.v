// Post-processor depthwise weights

module mld_vpu_wgt (
    clk,
    rst_n,
    wg_iss_valid,
    wg_iss_slot,
    wg_iss_need,
    wg_iss_base,
    wg_iss_taps,
    wg_iss_fmt,
    wg_iss_place,
    wg_iss_ncols,
    wg_req_valid,
    wg_req_ready,
    wg_req_addr,
    wg_rsp_valid,
    wg_rsp_data,
    wg_rsp_poison,
    wg_ready,
    wg_poison,
    wg_rd_slot,
    wg_rd_tap,
    wg_rd_weights,
    wg_ts_slot,
    wg_tapsum,
    wg_req_valid_dup
);
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_vpu_defs.vh"
  `include "mld_vpu_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPAW = $clog2(SPM_KIB * 1024);
  localparam JOB_W = MLD_SLOT_W + SPAW + MLD_WTAP_W + MLD_FMT_W + 5 + MLD_TC_NCOLS_W;
  localparam RSP_W = MLD_SLOT_W + MLD_WTAP_W + 1 + MLD_FMT_W + 5 + MLD_TC_NCOLS_W + 1;
  localparam RSP_DEPTH = 8;

  input clk;
  input rst_n;
  input wg_iss_valid;
  input [MLD_SLOT_W-1:0] wg_iss_slot;
  input wg_iss_need;
  input [SPAW-1:0] wg_iss_base;
  input [MLD_WTAP_W-1:0] wg_iss_taps;
  input [MLD_FMT_W-1:0] wg_iss_fmt;
  input [4:0] wg_iss_place;
  input [MLD_TC_NCOLS_W-1:0] wg_iss_ncols;
  output wg_req_valid;
  input wg_req_ready;
  output [SPAW-1:0] wg_req_addr;
  input wg_rsp_valid;
  input [511:0] wg_rsp_data;
  input [15:0] wg_rsp_poison;
  output [MLD_SLOTS-1:0] wg_ready;
  output [MLD_SLOTS-1:0] wg_poison;
  input [MLD_SLOT_W-1:0] wg_rd_slot;
  input [MLD_WTAP_W-1:0] wg_rd_tap;
  output [DCOLS*MLD_OP_W-1:0] wg_rd_weights;
  input [MLD_SLOT_W-1:0] wg_ts_slot;
  output [DCOLS*32-1:0] wg_tapsum;
  output wg_req_valid_dup;

  // Unpack a stored weight into the narrow operand
  function automatic [MLD_OP_W-1:0] unpack_weight;
    input [15:0] raw;
    input [MLD_FMT_W-1:0] fmt;
    reg [8:0] expo;
    reg [7:0] sig;
    reg is_nan;
    reg is_inf;
    begin
      expo = 9'd0;
      sig = 8'd0;
      is_nan = 1'b0;
      is_inf = 1'b0;
      case (fmt)
        MLD_FMT_E4M3: begin
          sig = {raw[6:3] != 4'd0, raw[2:0], 4'd0};
          expo = {5'd0, (raw[6:3] == 4'd0) ? 4'd1 : raw[6:3]} + 9'd146;
          is_nan = (raw[6:0] == 7'h7F);
        end
        MLD_FMT_E5M2: begin
          sig = {raw[6:2] != 5'd0, raw[1:0], 5'd0};
          expo = {4'd0, (raw[6:2] == 5'd0) ? 5'd1 : raw[6:2]} + 9'd138;
          is_nan = (raw[6:2] == 5'd31) && (raw[1:0] != 2'd0);
          is_inf = (raw[6:2] == 5'd31) && (raw[1:0] == 2'd0);
        end
        MLD_FMT_BF16: begin
          sig = {raw[14:7] != 8'd0, raw[6:0]};
          expo = {1'b0, (raw[14:7] == 8'd0) ? 8'd1 : raw[14:7]} + 9'd26;
          is_nan = (raw[14:7] == 8'hFF) && (raw[6:0] != 7'd0);
          is_inf = (raw[14:7] == 8'hFF) && (raw[6:0] == 7'd0);
        end
        default: begin
          sig = raw[7:0];
        end
      endcase
      unpack_weight = {
        1'b0,
        is_nan,
        is_inf,
        (fmt == MLD_FMT_BF16) ? raw[15] : (raw[7] && (fmt != MLD_FMT_INT8)),
        expo,
        sig
      };
    end
  endfunction

  // Widen a stored weight to FP32 or a 32-bit integer
  function automatic [31:0] weight_word;
    input [15:0] raw;
    input [MLD_FMT_W-1:0] fmt;
    begin
      case (fmt)
        MLD_FMT_INT8: weight_word = {{24{raw[7]}}, raw[7:0]};
        MLD_FMT_BF16: weight_word = {raw, 16'd0};
        default: weight_word = mld_vpu_widen({8'd0, raw[7:0]}, {1'b0, fmt});
      endcase
    end
  endfunction

  // Queue fetch jobs in issue order
  wire job_valid;
  wire job_ready;
  wire [JOB_W-1:0] job_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // One job per slot at most, so the queue never fills
  wire job_in_ready;
  wire [$clog2(MLD_SLOTS+1)-1:0] job_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mld_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(MLD_SLOTS)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(wg_iss_valid && wg_iss_need),
      .in_ready(job_in_ready),
      .in_data({wg_iss_ncols, wg_iss_place, wg_iss_fmt, wg_iss_taps, wg_iss_base, wg_iss_slot}),
      .out_valid(job_valid),
      .out_ready(job_ready),
      .out_data(job_data),
      .count(job_count)
  );

  wire [MLD_SLOT_W-1:0] job_slot = job_data[0+:MLD_SLOT_W];
  wire [SPAW-1:0] job_base = job_data[MLD_SLOT_W+:SPAW];
  wire [MLD_WTAP_W-1:0] job_taps = job_data[MLD_SLOT_W+SPAW+:MLD_WTAP_W];
  wire [MLD_FMT_W-1:0] job_fmt = job_data[MLD_SLOT_W+SPAW+MLD_WTAP_W+:MLD_FMT_W];
  wire [4:0] job_place = job_data[MLD_SLOT_W+SPAW+MLD_WTAP_W+MLD_FMT_W+:5];
  wire [MLD_TC_NCOLS_W-1:0] job_ncols = job_data[JOB_W-MLD_TC_NCOLS_W+:MLD_TC_NCOLS_W];

  // Read one weight row per tap
  reg [MLD_WTAP_W-1:0] tap_q;
  wire rsp_room;
  wire job_wide = (job_fmt == MLD_FMT_BF16);
  wire last_tap = (tap_q + 1'b1 == job_taps);
  wire req_fire = job_valid && rsp_room && wg_req_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Weight rows start on 32-byte boundaries
  wire [SPAW-1:0] tap_addr = job_base + ({{(SPAW - MLD_WTAP_W) {1'b0}}, tap_q} << (job_wide ? 6 : 5));
  /* verilator lint_on UNUSEDSIGNAL */
  assign job_ready = req_fire && last_tap;
  assign wg_req_valid = job_valid && rsp_room;

  // Duplicate request valid for mld_saf
  (* keep *)
  wire req_valid_dup_n = !job_valid || !rsp_room;
  assign wg_req_valid_dup = !req_valid_dup_n;
  assign wg_req_addr = {tap_addr[SPAW-1:6], 6'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_q <= {MLD_WTAP_W{1'b0}};
    end else if (req_fire) begin
      tap_q <= last_tap ? {MLD_WTAP_W{1'b0}} : tap_q + 1'b1;
    end
  end

  // Remember what each outstanding read is for
  wire rsp_valid;
  wire [RSP_W-1:0] rsp_data;
  wire rsp_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // The full flag alone limits outstanding reads
  wire [$clog2(RSP_DEPTH+1)-1:0] rsp_count;
  /* verilator lint_on UNUSEDSIGNAL */
  assign rsp_room = rsp_in_ready;

  mld_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(RSP_DEPTH)
  ) u_rsp (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(req_fire),
      .in_ready(rsp_in_ready),
      .in_data({last_tap, job_ncols, job_place, job_fmt, tap_addr[5], tap_q, job_slot}),
      .out_valid(rsp_valid),
      .out_ready(wg_rsp_valid),
      .out_data(rsp_data),
      .count(rsp_count)
  );

  wire [MLD_SLOT_W-1:0] rsp_slot = rsp_data[0+:MLD_SLOT_W];
  wire [MLD_WTAP_W-1:0] rsp_tap = rsp_data[MLD_SLOT_W+:MLD_WTAP_W];
  wire rsp_half = rsp_data[MLD_SLOT_W+MLD_WTAP_W];
  wire [MLD_FMT_W-1:0] rsp_fmt = rsp_data[MLD_SLOT_W+MLD_WTAP_W+1+:MLD_FMT_W];
  wire [4:0] rsp_place = rsp_data[MLD_SLOT_W+MLD_WTAP_W+1+MLD_FMT_W+:5];
  wire [MLD_TC_NCOLS_W-1:0] rsp_ncols = rsp_data[RSP_W-1-MLD_TC_NCOLS_W+:MLD_TC_NCOLS_W];
  wire rsp_last = rsp_data[RSP_W-1];
  wire rsp_take = wg_rsp_valid && rsp_valid;

  // Slot state
  reg [MLD_FMT_W-1:0] fmt_q[0:MLD_SLOTS-1];
  reg [MLD_WTAP_W-1:0] taps_q[0:MLD_SLOTS-1];
  reg [MLD_SLOTS-1:0] ready_q;
  reg [MLD_SLOTS-1:0] poison_q;

  // Queue slots whose rows are in for their tap sums
  wire sum_valid;
  wire sum_pop;
  wire [MLD_SLOT_W-1:0] sum_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  // One entry per slot at most
  wire sum_in_ready;
  wire [$clog2(MLD_SLOTS+1)-1:0] sum_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mld_fifo #(
      .WIDTH(MLD_SLOT_W),
      .DEPTH(MLD_SLOTS)
  ) u_sums (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rsp_take && rsp_last),
      .in_ready(sum_in_ready),
      .in_data(rsp_slot),
      .out_valid(sum_valid),
      .out_ready(sum_pop),
      .out_data(sum_slot),
      .count(sum_count)
  );

  // Add the taps of every lane in ascending order, one add every three cycles
  reg [MLD_WTAP_W-1:0] sum_tap_q;
  reg [1:0] sum_phase_q;
  reg sum_done_q;
  reg [MLD_SLOT_W-1:0] done_slot_q;
  wire [MLD_FMT_W-1:0] sum_fmt = fmt_q[sum_slot];
  wire sum_issue = sum_valid && (sum_phase_q == 2'd0) && !sum_done_q;
  wire sum_last = (sum_tap_q + 1'b1 == taps_q[sum_slot]);
  wire sum_store = sum_done_q && (sum_phase_q == 2'd0);
  assign sum_pop = sum_issue && sum_last;

  // Weight rows of every slot, one store per lane
  localparam ROW_W = 6;
  localparam ROWS_ALL = MLD_SLOTS * MLD_WTAPS_MAX;
  wire [ROW_W-1:0] rsp_row = {{(ROW_W - MLD_SLOT_W) {1'b0}}, rsp_slot} * 6'd9 + {2'd0, rsp_tap};
  wire [ROW_W-1:0] rd_row = {{(ROW_W - MLD_SLOT_W) {1'b0}}, wg_rd_slot} * 6'd9 + {2'd0, wg_rd_tap};
  wire [ROW_W-1:0] sum_row = {{(ROW_W - MLD_SLOT_W) {1'b0}}, sum_slot} * 6'd9 + {2'd0, sum_tap_q};
  wire [DCOLS-1:0] lane_bad;
  genvar g;

  generate
    for (g = 0; g < DCOLS; g = g + 1) begin : g_lane
      reg [15:0] raw_q[0:ROWS_ALL-1];
      reg [31:0] tapsum_q[0:MLD_SLOTS-1];
      wire [31:0] running;
      wire [4:0] position = rsp_place + g[4:0];
      wire rsp_wide = (rsp_fmt == MLD_FMT_BF16);
      wire [3:0] word_index = rsp_wide ? position[4:1] : {rsp_half, position[4:2]};
      wire [15:0] element = rsp_wide ? wg_rsp_data[position*16+:16] :
          {8'd0, wg_rsp_data[{rsp_half, position}*8+:8]};
      wire [15:0] sum_raw = raw_q[sum_row];
      assign lane_bad[g] = rsp_take && wg_rsp_poison[word_index] && (g < rsp_ncols);

      always @(posedge clk) begin
        if (rsp_take) begin
          raw_q[rsp_row] <= element;
        end
      end

      assign wg_rd_weights[g*MLD_OP_W+:MLD_OP_W] = unpack_weight(raw_q[rd_row], fmt_q[wg_rd_slot]);

      mld_vpu_fadd u_add (
          .clk(clk),
          .fadd_int(sum_fmt == MLD_FMT_INT8),
          .fadd_a((sum_tap_q == {MLD_WTAP_W{1'b0}}) ? 32'd0 : running),
          .fadd_b(weight_word(sum_raw, sum_fmt)),
          .fadd_sum(running)
      );

      always @(posedge clk) begin
        if (sum_store) begin
          tapsum_q[done_slot_q] <= running;
        end
      end

      assign wg_tapsum[g*32+:32] = tapsum_q[wg_ts_slot];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_tap_q   <= {MLD_WTAP_W{1'b0}};
      sum_phase_q <= 2'd0;
      sum_done_q  <= 1'b0;
      done_slot_q <= {MLD_SLOT_W{1'b0}};
    end else begin
      if (sum_issue) begin
        sum_phase_q <= 2'd1;
        sum_tap_q   <= sum_last ? {MLD_WTAP_W{1'b0}} : sum_tap_q + 1'b1;
        sum_done_q  <= sum_last;
        done_slot_q <= sum_slot;
      end else if (sum_phase_q != 2'd0) begin
        sum_phase_q <= (sum_phase_q == 2'd2) ? 2'd0 : sum_phase_q + 2'd1;
      end else begin
        sum_done_q <= 1'b0;
      end
    end
  end

  // Track each slot's weights
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q  <= {MLD_SLOTS{1'b0}};
      poison_q <= {MLD_SLOTS{1'b0}};
      for (s = 0; s < MLD_SLOTS; s = s + 1) begin
        fmt_q[s]  <= {MLD_FMT_W{1'b0}};
        taps_q[s] <= {MLD_WTAP_W{1'b0}};
      end
    end else begin
      if (sum_store) begin
        ready_q[done_slot_q] <= 1'b1;
      end
      if (rsp_take && (|lane_bad)) begin
        poison_q[rsp_slot] <= 1'b1;
      end
      if (wg_iss_valid) begin
        ready_q[wg_iss_slot]  <= !wg_iss_need;
        poison_q[wg_iss_slot] <= 1'b0;
        fmt_q[wg_iss_slot]    <= wg_iss_fmt;
        taps_q[wg_iss_slot]   <= wg_iss_taps;
      end
    end
  end

  assign wg_ready  = ready_q;
  assign wg_poison = poison_q;

endmodule
