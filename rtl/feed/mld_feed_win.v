// Window stream

module mld_feed_win (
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
    rsp_valid,
    rsp_data,
    rsp_poison,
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
    poison_valid,
    poison_slot,
    poison_addr,
    feed_win_valid_dup,
    req_valid_dup,
    feed_cse_win_valid_dup
);
  parameter ROWS = 32;
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;
  parameter L = 3;

  `include "mld_defs.vh"
  `include "mld_feed_defs.vh"
  `include "mld_feed_win_defs.vh"

  localparam RSP_W = 512 + 16;
  localparam BD = MLD_FWIN_BD_W;

  input clk;
  input rst_n;
  input iss_valid;
  output iss_ready;
  input [MLD_SLOT_W-1:0] iss_slot;
  input [MLD_TC_W-1:0] iss_tile;
  input [2*MLD_CCFG_W-1:0] cmd_ccfg;
  input [4*8-1:0] cmd_a_slices;
  output req_valid;
  input req_ready;
  output [MLD_FEED_AW-1:0] req_addr;
  input rsp_valid;
  input [511:0] rsp_data;
  input [15:0] rsp_poison;
  output reg feed_win_valid;
  output feed_win_valid_dup;
  output req_valid_dup;
  output feed_cse_win_valid_dup;
  input vpu_win_ready;
  output reg [MLD_SLOT_W-1:0] feed_win_slot;
  output reg [MLD_WK_W-1:0] feed_win_kind;
  output reg [MLD_WTAP_W-1:0] feed_win_tap;
  output reg feed_win_plast;
  output reg feed_win_rlast;
  output reg feed_win_tlast;
  output reg [DCOLS*MLD_WOP_W-1:0] feed_win_data;
  output reg [DCOLS-1:0] feed_win_par;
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
  output reg poison_valid;
  output reg [MLD_SLOT_W-1:0] poison_slot;
  output reg [MLD_FEED_AW-1:0] poison_addr;

  // Generate beats and their reads
  wire rsp_room;
  wire beat_valid;
  wire beat_room;
  wire [BD-1:0] beat_word;

  mld_feed_win_gen #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB),
      .L(L)
  ) u_gen (
      .clk(clk),
      .rst_n(rst_n),
      .iss_valid(iss_valid),
      .iss_ready(iss_ready),
      .iss_slot(iss_slot),
      .iss_tile(iss_tile),
      .cmd_ccfg(cmd_ccfg),
      .cmd_a_slices(cmd_a_slices),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_addr(req_addr),
      .rsp_room(rsp_room),
      .beat_valid(beat_valid),
      .beat_room(beat_room),
      .beat_word(beat_word),
      .req_valid_dup(req_valid_dup)
  );

  // Queue beats and read responses
  wire head_valid;
  wire [BD-1:0] head;
  wire head_pop;
  // Queue status used only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(MLD_FWIN_BDQ+1)-1:0] beat_count;
  wire data_in_ready;
  wire [$clog2(MLD_FWIN_RDQ+1)-1:0] data_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire data_valid;
  wire [RSP_W-1:0] data_word;
  wire data_pop;

  mld_fifo #(
      .WIDTH(BD),
      .DEPTH(MLD_FWIN_BDQ)
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_valid),
      .in_ready(beat_room),
      .in_data(beat_word),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data(head),
      .count(beat_count)
  );

  mld_fifo_ram #(
      .WIDTH(RSP_W),
      .DEPTH(MLD_FWIN_RDQ)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rsp_valid),
      .in_ready(data_in_ready),
      .in_data({rsp_poison, rsp_data}),
      .out_valid(data_valid),
      .out_ready(data_pop),
      .out_data(data_word),
      .count(data_count)
  );

  // Count reads in flight or queued, so responses always have room
  reg [MLD_FWIN_RDQ_W-1:0] inflight_q;
  wire req_fire = req_valid && req_ready;
  assign rsp_room = (inflight_q < MLD_FWIN_RDQ[MLD_FWIN_RDQ_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= {MLD_FWIN_RDQ_W{1'b0}};
    end else begin
      inflight_q <= inflight_q + {{(MLD_FWIN_RDQ_W - 1) {1'b0}}, req_fire}
                    - {{(MLD_FWIN_RDQ_W - 1) {1'b0}}, data_pop};
    end
  end

  // Fields of the queue head
  wire head_read = head[MLD_FWIN_BD_READ];
  wire head_half = head[MLD_FWIN_BD_HALF];
  wire head_wide = (head[MLD_FWIN_BD_FMT_LSB+:MLD_FMT_W] == MLD_FMT_BF16);
  wire [MLD_FWIN_BD_OFF_W-1:0] head_off = head[MLD_FWIN_BD_OFF_LSB+:MLD_FWIN_BD_OFF_W];
  wire [DCOLS-1:0] head_lanes = head[MLD_FWIN_BD_LANES_LSB+:DCOLS];
  wire [511:0] rsp_word = data_word[511:0];
  wire [15:0] rsp_lane_poison = data_word[512+:16];

  // Split the pixel row into its 32 elements
  reg [15:0] element[0:31];
  integer index;
  always @(*) begin
    for (index = 0; index < 32; index = index + 1) begin
      if (head_wide) begin
        element[index] = rsp_word[index*16+:16];
      end else if (head_half) begin
        element[index] = {8'd0, rsp_word[256+index*8+:8]};
      end else begin
        element[index] = {8'd0, rsp_word[index*8+:8]};
      end
    end
  end

  // Rotate the tile's channels onto lanes 0 and up
  reg [DCOLS*16-1:0] head_raw;
  reg [31:0] used_element;
  reg [4:0] source;
  integer lane;
  always @(*) begin
    used_element = 32'd0;
    for (lane = 0; lane < DCOLS; lane = lane + 1) begin
      source = head_off + lane[4:0];
      head_raw[lane*16+:16] = element[source];
      if (head_lanes[lane]) used_element[source] = 1'b1;
    end
  end

  // Find the 32-bit words that hold a used element
  reg [15:0] used_word;
  integer word;
  always @(*) begin
    for (word = 0; word < 16; word = word + 1) begin
      if (head_wide) begin
        used_word[word] = |used_element[word*2+:2];
      end else begin
        used_word[word] = (word[3] == head_half) && (|used_element[word[2:0]*4+:4]);
      end
    end
  end

  // Stage 1: the beat with its raw lanes
  reg s1_valid_q;
  reg [BD-1:0] s1_word_q;
  reg [DCOLS*16-1:0] s1_raw_q;

  wire [MLD_WK_W-1:0] s1_kind = s1_word_q[MLD_FWIN_BD_KIND_LSB+:MLD_WK_W];
  wire s1_sum_kind = (s1_kind == MLD_WK_WSUM) || (s1_kind == MLD_WK_WABS);
  wire s1_cse_data = (s1_kind == MLD_WK_DATA) && s1_word_q[MLD_FWIN_BD_CSE];
  wire s1_advance = s1_valid_q && (!feed_win_valid || vpu_win_ready)
                    && (!(s1_sum_kind || s1_cse_data) || cse_win_ready);
  wire head_ok = head_valid && (!head_read || data_valid);
  wire s1_load = head_ok && (!s1_valid_q || s1_advance);
  assign head_pop = s1_load;
  assign data_pop = s1_load && head_read;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (s1_load) begin
      s1_valid_q <= 1'b1;
    end else if (s1_advance) begin
      s1_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s1_load) begin
      s1_word_q <= head;
      s1_raw_q  <= head_raw;
    end
  end

  // Report poison on a word that holds a used element
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_valid <= 1'b0;
      poison_slot  <= {MLD_SLOT_W{1'b0}};
      poison_addr  <= {MLD_FEED_AW{1'b0}};
    end else begin
      poison_valid <= data_pop && (|(rsp_lane_poison & used_word));
      if (data_pop) begin
        poison_slot <= head[MLD_FWIN_BD_SLOT_LSB+:MLD_SLOT_W];
        poison_addr <= head[MLD_FWIN_BD_ADDR_LSB+:MLD_FEED_AW];
      end
    end
  end

  // Unpack the lanes of a data pixel
  wire [MLD_FMT_W-1:0] s1_format = s1_word_q[MLD_FWIN_BD_FMT_LSB+:MLD_FMT_W];
  wire s1_int = (s1_format == MLD_FMT_INT8);
  wire [DCOLS-1:0] s1_lanes = s1_word_q[MLD_FWIN_BD_LANES_LSB+:DCOLS];
  wire s1_read = s1_word_q[MLD_FWIN_BD_READ];
  wire [DCOLS*MLD_OP_W-1:0] s1_narrow;

  genvar gl;
  generate
    for (gl = 0; gl < DCOLS; gl = gl + 1) begin : g_unpack
      mld_feed_unpack #(
          .ROWS(ROWS),
          .DCOLS(DCOLS),
          .SPM_KIB(SPM_KIB),
          .L(L)
      ) u_unpack (
          .format(s1_format),
          .raw(s1_raw_q[gl*16+:16]),
          .skip(!(s1_read && s1_lanes[gl])),
          .operand(s1_narrow[gl*MLD_OP_W+:MLD_OP_W])
      );
    end
  endgenerate

  // Widen data lanes and pick the check pixel operands
  reg [DCOLS*MLD_WOP_W-1:0] s1_wide;
  reg [MLD_OP_W-1:0] narrow;
  reg [MLD_WOP_W-1:0] wide;
  integer column;
  always @(*) begin
    for (column = 0; column < DCOLS; column = column + 1) begin
      narrow = s1_narrow[column*MLD_OP_W+:MLD_OP_W];
      wide   = {MLD_WOP_W{1'b0}};
      case (s1_kind)
        MLD_WK_DATA: begin
          wide[MLD_WOP_NAN] = narrow[MLD_OP_NAN];
          wide[MLD_WOP_INF] = narrow[MLD_OP_INF];
          if (s1_int) begin
            wide[MLD_WOP_SIG_LSB+:MLD_WOP_SIG_W] = {
              {16{narrow[MLD_OP_SIG_LSB+7]}}, narrow[MLD_OP_SIG_LSB+:8]
            };
          end else begin
            wide[MLD_WOP_SIGN] = narrow[MLD_OP_SIGN];
            wide[MLD_WOP_EXP_LSB+:MLD_EXP_W] = narrow[MLD_OP_EXP_LSB+:MLD_EXP_W];
            wide[MLD_WOP_SIG_LSB+:MLD_WOP_SIG_W] = {narrow[MLD_OP_SIG_LSB+:MLD_OP_SIG_W], 16'd0};
          end
        end
        MLD_WK_ONES: begin
          if (s1_int) begin
            wide[MLD_WOP_SIG_LSB+:MLD_WOP_SIG_W] = 24'd1;
          end else begin
            wide[MLD_WOP_EXP_LSB+:MLD_EXP_W] = MLD_FWIN_ONE_EXP;
            wide[MLD_WOP_SIG_LSB+:MLD_WOP_SIG_W] = MLD_FWIN_ONE_SIG;
          end
        end
        default: begin
          wide = cse_win_sum[column*MLD_WOP_W+:MLD_WOP_W];
        end
      endcase
      wide[MLD_WOP_SKIP] = (s1_kind == MLD_WK_DATA) ? narrow[MLD_OP_SKIP] : !s1_lanes[column];
      s1_wide[column*MLD_WOP_W+:MLD_WOP_W] = wide;
    end
  end

  // Form the parity of every lane operand
  reg [DCOLS-1:0] s1_par;
  integer parity_lane;
  always @(*) begin
    for (parity_lane = 0; parity_lane < DCOLS; parity_lane = parity_lane + 1) begin
      s1_par[parity_lane] = ^s1_wide[parity_lane*MLD_WOP_W+:MLD_WOP_W];
    end
  end

  // Tap the data pixels for the window sums
  assign feed_cse_win_valid = s1_advance && (s1_kind == MLD_WK_DATA) && s1_word_q[MLD_FWIN_BD_CSE];
  assign feed_cse_win_data  = s1_narrow;
  assign feed_cse_win_tap   = s1_word_q[MLD_FWIN_BD_TAP_LSB+:MLD_WTAP_W];
  assign feed_cse_win_phase = s1_word_q[MLD_FWIN_BD_PHASE_LSB+:2];
  assign feed_cse_win_fresh = s1_word_q[MLD_FWIN_BD_FRESH];
  assign feed_cse_win_last  = s1_word_q[MLD_FWIN_BD_DLAST];
  assign feed_cse_win_int   = s1_int;
  assign feed_cse_win_rtap  = s1_word_q[MLD_FWIN_BD_TAP_LSB+:MLD_WTAP_W];
  assign feed_cse_win_rabs  = (s1_kind == MLD_WK_WABS);

  // Duplicate window sum valid for mld_saf
  (* keep *)
  wire cse_win_valid_dup_n = !s1_advance || (s1_kind != MLD_WK_DATA) || !s1_word_q[MLD_FWIN_BD_CSE];
  assign feed_cse_win_valid_dup = !cse_win_valid_dup_n;

  // Stage 2: the stream register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_win_valid <= 1'b0;
      feed_win_slot  <= {MLD_SLOT_W{1'b0}};
      feed_win_kind  <= MLD_WK_DATA;
      feed_win_tap   <= {MLD_WTAP_W{1'b0}};
      feed_win_plast <= 1'b0;
      feed_win_rlast <= 1'b0;
      feed_win_tlast <= 1'b0;
    end else if (s1_advance) begin
      feed_win_valid <= 1'b1;
      feed_win_slot  <= s1_word_q[MLD_FWIN_BD_SLOT_LSB+:MLD_SLOT_W];
      feed_win_kind  <= s1_kind;
      feed_win_tap   <= s1_word_q[MLD_FWIN_BD_TAP_LSB+:MLD_WTAP_W];
      feed_win_plast <= s1_word_q[MLD_FWIN_BD_PLAST];
      feed_win_rlast <= s1_word_q[MLD_FWIN_BD_RLAST];
      feed_win_tlast <= s1_word_q[MLD_FWIN_BD_TLAST];
    end else if (vpu_win_ready) begin
      feed_win_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s1_advance) begin
      feed_win_data <= s1_wide;
      feed_win_par  <= s1_par;
    end
  end

  // Duplicate window stream valid for mld_saf
  // Keep the duplicate inverted, because synthesis merges two flops with the same input and reset.
  (* keep *)
  reg win_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_dup_n_q <= 1'b1;
    end else if (s1_advance) begin
      win_valid_dup_n_q <= 1'b0;
    end else if (vpu_win_ready) begin
      win_valid_dup_n_q <= 1'b1;
    end
  end

  assign feed_win_valid_dup = !win_valid_dup_n_q;

endmodule
