// Feed row issue

module mld_feed_row (
    clk,
    rst_n,
    pass_push_valid,
    pass_push_word,
    pass_loaded,
    feed_act_req_valid,
    spm_act_req_ready,
    feed_act_req_addr,
    spm_act_rsp_valid,
    spm_act_rsp_data,
    spm_act_rsp_poison,
    vpu_credit,
    cse_chk_valid,
    cse_chk_row,
    feed_act,
    feed_row_valid,
    feed_row_tag,
    feed_cse_arow_valid,
    feed_cse_arow,
    feed_cse_arow_int,
    feed_cse_arow_first,
    feed_cse_arow_last,
    feed_cse_arow_chk,
    feed_cse_arow_tend,
    pass_done,
    poison_valid,
    poison_slot,
    poison_addr,
    feed_row_valid_dup,
    feed_act_req_valid_dup
);
  parameter ROWS = 32;
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;
  parameter L = 3;

  `include "mld_defs.vh"
  `include "mld_feed_defs.vh"
  `include "mld_cse_defs.vh"

  // First FP row after a summed FP pass, and check rows of that pass, in cycles after its last row
  localparam MLD_FEED_FP_GAP = MLD_CSE_CMB_FIN + 1;
  localparam MLD_FEED_FP_LAT = MLD_CSE_CMB_FIN + MLD_CSE_ADD_LAT + 2;
  localparam MLD_FEED_GAP_W = $clog2(MLD_FEED_FP_LAT + 1);

  localparam RSP_W = 512 + 16;
  localparam INFO_W = MLD_FEED_AW + 2;

  input clk;
  input rst_n;
  input pass_push_valid;
  input [MLD_FEED_PD_W-1:0] pass_push_word;
  input pass_loaded;
  output feed_act_req_valid;
  input spm_act_req_ready;
  output [MLD_FEED_AW-1:0] feed_act_req_addr;
  input spm_act_rsp_valid;
  input [511:0] spm_act_rsp_data;
  input [15:0] spm_act_rsp_poison;
  input vpu_credit;
  input cse_chk_valid;
  input [MLD_FEED_NCHK*ROWS*MLD_OP_W-1:0] cse_chk_row;
  output [ROWS*MLD_ACT_W-1:0] feed_act;
  output reg feed_row_valid;
  output reg [MLD_RT_W-1:0] feed_row_tag;
  output feed_cse_arow_valid;
  output [ROWS*MLD_OP_W-1:0] feed_cse_arow;
  output feed_cse_arow_int;
  output feed_cse_arow_first;
  output feed_cse_arow_last;
  output feed_cse_arow_chk;
  output feed_cse_arow_tend;
  output reg pass_done;
  output reg poison_valid;
  output reg [MLD_SLOT_W-1:0] poison_slot;
  output reg [MLD_FEED_AW-1:0] poison_addr;
  output feed_row_valid_dup;
  output feed_act_req_valid_dup;

  // Passes waiting for reads, then for issue
  // Queue status used only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire rq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rq_valid;
  wire [MLD_FEED_PD_W-1:0] rq_word;
  // Queue status used only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] rq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire iq_in_ready;
  wire iq_valid;
  wire [MLD_FEED_PD_W-1:0] iq_word;
  // Queue status used only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] iq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire agen_ready;
  wire iq_pop;

  mld_fifo #(
      .WIDTH(MLD_FEED_PD_W),
      .DEPTH(2)
  ) u_read_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pass_push_valid),
      .in_ready(rq_in_ready),
      .in_data(pass_push_word),
      .out_valid(rq_valid),
      .out_ready(agen_ready && iq_in_ready),
      .out_data(rq_word),
      .count(rq_count)
  );

  mld_fifo #(
      .WIDTH(MLD_FEED_PD_W),
      .DEPTH(2)
  ) u_issue_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rq_valid && agen_ready),
      .in_ready(iq_in_ready),
      .in_data(rq_word),
      .out_valid(iq_valid),
      .out_ready(iq_pop),
      .out_data(iq_word),
      .count(iq_count)
  );

  // Request rows
  wire req_half;
  wire row_step;
  wire row_masked;
  wire rsp_pop;
  wire info_pop;

  mld_feed_agen #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB),
      .L(L)
  ) u_agen (
      .clk(clk),
      .rst_n(rst_n),
      .pass_valid(rq_valid && iq_in_ready),
      .pass_ready(agen_ready),
      .pass_word(rq_word),
      .req_valid(feed_act_req_valid),
      .req_ready(spm_act_req_ready),
      .req_addr(feed_act_req_addr),
      .req_half(req_half),
      .row_step(row_step),
      .row_masked(row_masked),
      .row_pop(info_pop),
      .req_valid_dup(feed_act_req_valid_dup)
  );

  // Queue status used only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire info_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire info_valid;
  wire [INFO_W-1:0] info_word;
  // Queue status used only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MLD_FEED_RDQ_W-1:0] info_count;
  /* verilator lint_on UNUSEDSIGNAL */
  // Queue status used only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire data_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire data_valid;
  wire [RSP_W-1:0] data_word;
  // Queue status used only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MLD_FEED_RDQ_W-1:0] data_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mld_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(MLD_FEED_RDQ)
  ) u_info (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(row_step),
      .in_ready(info_in_ready),
      .in_data({feed_act_req_addr, req_half, row_masked}),
      .out_valid(info_valid),
      .out_ready(info_pop),
      .out_data(info_word),
      .count(info_count)
  );

  mld_fifo_ram #(
      .WIDTH(RSP_W),
      .DEPTH(MLD_FEED_RDQ)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(spm_act_rsp_valid),
      .in_ready(data_in_ready),
      .in_data({spm_act_rsp_poison, spm_act_rsp_data}),
      .out_valid(data_valid),
      .out_ready(rsp_pop),
      .out_data(data_word),
      .count(data_count)
  );

  // Current pass
  wire [MLD_SLOT_W-1:0] slot = iq_word[MLD_FEED_PD_SLOT_LSB+:MLD_SLOT_W];
  wire first_pass = iq_word[MLD_FEED_PD_FIRST];
  wire last_pass = iq_word[MLD_FEED_PD_LAST];
  wire bufsel = iq_word[MLD_FEED_PD_BUF];
  wire chken = iq_word[MLD_FEED_PD_CHKEN];
  wire [MLD_FMT_W-1:0] fmta = iq_word[MLD_FEED_PD_FMTA_LSB+:MLD_FMT_W];
  wire [MLD_TC_MROWS_W-1:0] mrows = iq_word[MLD_FEED_PD_MROWS_LSB+:MLD_TC_MROWS_W];
  wire [MLD_FEED_PD_KVAL_W-1:0] kval = iq_word[MLD_FEED_PD_KVAL_LSB+:MLD_FEED_PD_KVAL_W];
  wire [4:0] asub = iq_word[MLD_FEED_PD_ASUB_LSB+:5];
  wire int_mode = (fmta == MLD_FMT_INT8);
  wire wide_elem = (fmta == MLD_FMT_BF16);

  reg [MLD_TC_MROWS_W-1:0] row_q;
  reg [ROWS-1:0] lane_any_q;
  reg [MLD_FEED_CRD_W-1:0] credit_q;

  // Check rows of the pass whose data rows are done
  reg check_busy_q;
  reg [MLD_SLOT_W-1:0] check_slot_q;
  reg check_first_q;
  reg check_last_q;
  reg check_buf_q;
  reg check_int_q;
  reg [MLD_TC_MROWS_W-1:0] check_mrows_q;
  reg [2:0] check_q;
  reg [ROWS-1:0] check_any_q;
  reg [ROWS-1:0] check_wgt_q;
  reg [MLD_FEED_GAP_W-1:0] fp_gap_q;
  reg [1:0] loaded_q;

  wire last_data = (row_q == mrows - 1'b1);
  wire first_data = (row_q == {MLD_TC_MROWS_W{1'b0}});
  wire have_credit = (credit_q != {MLD_FEED_CRD_W{1'b0}}) || !last_pass;
  wire read_masked = info_word[0];
  wire row_ready = info_valid && (read_masked || data_valid);

  // Keep consecutive rows in different accumulator banks
  wire previous_bank = feed_row_tag[MLD_RT_ROW_LSB];
  wire data_bank_free = !feed_row_valid || (previous_bank != row_q[0]);
  wire check_bank_free = !feed_row_valid || (previous_bank != (check_mrows_q[0] ^ check_q[0]));

  // Gate the next pass while check rows are pending
  // mld_cse takes no FP term while it combines the previous pass's sums, and switches its check
  // rows to INT8 on the first INT8 row. An FP pass of the same tile can therefore start under
  // pending FP check rows once the combine has ended. A tile's last check rows go before the
  // next tile's rows, so mld_acc never forwards rows of two tiles interleaved.
  wire fp_gap_open = (fp_gap_q >= MLD_FEED_FP_GAP[MLD_FEED_GAP_W-1:0]);
  wire next_fp_ok = !int_mode && (!chken || fp_gap_open);
  wire first_open = check_busy_q ? (!check_int_q && !check_last_q && next_fp_ok)
                                  : (int_mode || !chken || fp_gap_open);
  wire last_open = !chken || !check_busy_q;
  wire [2:0] check_total = check_int_q ? MLD_FEED_NCHK_INT[2:0] : MLD_FEED_NCHK_FP[2:0];
  wire check_ready = check_int_q ? cse_chk_valid : (fp_gap_q >= MLD_FEED_FP_LAT[MLD_FEED_GAP_W-1:0]);
  wire last_check = (check_q == check_total - 1'b1);

  // Issue check rows first so that their buffer is freed early
  wire check_go = check_busy_q && check_ready && check_bank_free;
  wire weights_ready = (loaded_q != 2'd0);
  wire data_go = !check_go && iq_valid && row_ready && have_credit && data_bank_free
                 && (!first_data || (first_open && weights_ready)) && (!last_data || last_open);
  wire hand_over = data_go && last_data && chken;

  assign info_pop = data_go;
  assign rsp_pop  = data_go && !read_masked;
  assign iq_pop   = data_go && last_data;

  // Step through data rows and collect the lanes that carry a term
  wire [ROWS-1:0] data_any;
  wire [ROWS-1:0] wgt_lanes;
  wire [ROWS-1:0] pass_any = (first_data ? {ROWS{1'b0}} : lane_any_q) | data_any;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= {MLD_TC_MROWS_W{1'b0}};
      lane_any_q <= {ROWS{1'b0}};
      pass_done <= 1'b0;
    end else begin
      pass_done <= (data_go && last_data && !chken) || (check_go && last_check);
      if (data_go) begin
        row_q <= last_data ? {MLD_TC_MROWS_W{1'b0}} : row_q + 1'b1;
        lane_any_q <= pass_any;
      end
    end
  end

  // Hold the finished pass until its check rows have gone
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_busy_q <= 1'b0;
      check_slot_q <= {MLD_SLOT_W{1'b0}};
      check_first_q <= 1'b0;
      check_last_q <= 1'b0;
      check_buf_q <= 1'b0;
      check_int_q <= 1'b0;
      check_mrows_q <= {MLD_TC_MROWS_W{1'b0}};
      check_q <= 3'd0;
      check_any_q <= {ROWS{1'b0}};
      check_wgt_q <= {ROWS{1'b0}};
    end else if (hand_over) begin
      check_busy_q <= 1'b1;
      check_slot_q <= slot;
      check_first_q <= first_pass;
      check_last_q <= last_pass;
      check_buf_q <= bufsel;
      check_int_q <= int_mode;
      check_mrows_q <= mrows;
      check_q <= 3'd0;
      check_any_q <= pass_any;
      check_wgt_q <= wgt_lanes;
    end else if (check_go) begin
      check_q <= check_q + 1'b1;
      if (last_check) check_busy_q <= 1'b0;
    end
  end

  // Count passes whose weights are loaded and whose data rows have not started
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 2'd0;
    end else begin
      loaded_q <= loaded_q + {1'b0, pass_loaded} - {1'b0, data_go && first_data};
    end
  end

  // Count cycles since the last FP row that mld_cse sums
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fp_gap_q <= MLD_FEED_FP_LAT[MLD_FEED_GAP_W-1:0];
    end else if (hand_over && !int_mode) begin
      fp_gap_q <= {{(MLD_FEED_GAP_W - 1) {1'b0}}, 1'b1};
    end else if (fp_gap_q != MLD_FEED_FP_LAT[MLD_FEED_GAP_W-1:0]) begin
      fp_gap_q <= fp_gap_q + 1'b1;
    end
  end

  // Count post-processor credits for last-pass data rows
  wire spend = data_go && last_pass;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= MLD_VPU_CREDITS[MLD_FEED_CRD_W-1:0];
    end else begin
      credit_q <= credit_q + {{(MLD_FEED_CRD_W - 1) {1'b0}}, vpu_credit}
                  - {{(MLD_FEED_CRD_W - 1) {1'b0}}, spend};
    end
  end

  // Unpack the activation row
  wire read_half = info_word[1];
  wire [MLD_FEED_AW-1:0] read_addr = info_word[INFO_W-1:2];
  wire [511:0] read_data = data_word[511:0];
  wire [15:0] read_poison = data_word[RSP_W-1:512];
  wire [ROWS*MLD_OP_W-1:0] data_lanes;

  genvar lane;
  generate
    for (lane = 0; lane < ROWS; lane = lane + 1) begin : g_unpack
      wire [ 4:0] element = asub + lane[4:0];
      wire [ 5:0] byte_index = {read_half, element};
      wire [15:0] raw = wide_elem ? read_data[element*16+:16] : {8'd0, read_data[byte_index*8+:8]};
      mld_feed_unpack #(
          .ROWS(ROWS),
          .DCOLS(DCOLS),
          .SPM_KIB(SPM_KIB),
          .L(L)
      ) u_unpack (
          .format(fmta),
          .raw(raw),
          .skip(read_masked || (lane >= kval)),
          .operand(data_lanes[lane*MLD_OP_W+:MLD_OP_W])
      );
      assign data_any[lane]  = !data_lanes[lane*MLD_OP_W+MLD_OP_SKIP];
      assign wgt_lanes[lane] = !(lane >= kval);
    end
  endgenerate

  // Select the check row
  reg [2:0] check_index;
  reg [MLD_RK_W-1:0] check_kind;
  always @(*) begin
    check_index = check_q;
    if (check_int_q && (check_q >= 3'd2)) check_index = check_q + 3'd2;
    case (check_index)
      3'd0: check_kind = MLD_RK_DIG0;
      3'd1: check_kind = MLD_RK_DIG1;
      3'd2: check_kind = MLD_RK_DIG2;
      3'd3: check_kind = MLD_RK_MAG;
      3'd4: check_kind = MLD_RK_WCHK;
      default: check_kind = MLD_RK_WABS;
    endcase
  end

  // The magnitude weight check row takes the ones of the weight check row
  wire [2:0] check_source = (check_index > MLD_FEED_ROW_WCHK) ? MLD_FEED_ROW_WCHK : check_index;
  wire [ROWS*MLD_OP_W-1:0] check_lanes = cse_chk_row[check_source*ROWS*MLD_OP_W+:ROWS*MLD_OP_W];

  // Assemble the row entering row 0
  // A check lane skips when no data row of its own pass had a term there. The skip bit of mld_cse
  // is not used, because its lane flags already follow the next pass's rows.
  // A lane of either weight check row skips only without a weight, because the weight sums of
  // mld_cse hold every loaded weight, also those of a pass whose rows all read padding.
  reg [ROWS*MLD_ACT_W-1:0] issue_lanes;
  reg issue_valid;
  reg [MLD_RT_W-1:0] issue_tag;
  reg [MLD_OP_W-1:0] check_operand;
  integer index0;
  integer index1;
  always @(*) begin
    issue_valid = data_go || check_go;
    issue_tag = {MLD_RT_W{1'b0}};
    issue_tag[MLD_RT_SLOT_LSB+:MLD_SLOT_W] = check_go ? check_slot_q : slot;
    issue_tag[MLD_RT_KIND_LSB+:MLD_RK_W] = check_go ? check_kind : MLD_RK_DATA;
    issue_tag[MLD_RT_ROW_LSB+:MLD_RT_ROW_W] = check_go ? check_mrows_q + {6'd0, check_q} : row_q;
    issue_tag[MLD_RT_FIRST] = check_go ? check_first_q : first_pass;
    issue_tag[MLD_RT_LAST] = check_go ? check_last_q : last_pass;
    issue_tag[MLD_RT_INTM] = check_go ? check_int_q : int_mode;
    for (index0 = 0; index0 < ROWS; index0 = index0 + 1) begin
      check_operand = check_lanes[index0*MLD_OP_W+:MLD_OP_W];
      check_operand[MLD_OP_SKIP] = ((check_kind == MLD_RK_WCHK) || (check_kind == MLD_RK_WABS))
          ? !check_wgt_q[index0] : !check_any_q[index0];
      issue_lanes[index0*MLD_ACT_W+:MLD_ACT_W] = check_go
          ? {check_buf_q, (check_kind == MLD_RK_MAG) || (check_kind == MLD_RK_WABS), check_operand}
          : {bufsel, 1'b0, data_lanes[index0*MLD_OP_W+:MLD_OP_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_row_valid <= 1'b0;
      feed_row_tag   <= {MLD_RT_W{1'b0}};
    end else begin
      feed_row_valid <= issue_valid;
      feed_row_tag   <= issue_tag;
    end
  end

  mld_feed_skew #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB),
      .L(L)
  ) u_skew (
      .clk(clk),
      .lanes_in(issue_lanes),
      .lanes_out(feed_act)
  );

  // Tap data rows for the checksum encoder
  assign feed_cse_arow_valid = data_go;
  assign feed_cse_arow = data_lanes;
  assign feed_cse_arow_int = int_mode;
  assign feed_cse_arow_first = first_data;
  assign feed_cse_arow_last = last_data;
  assign feed_cse_arow_chk = chken;
  assign feed_cse_arow_tend = last_data && last_pass;

  // Report poisoned lanes that hold valid elements
  wire [ 5:0] first_byte = wide_elem ? {asub, 1'b0} : {read_half, asub};
  wire [ 6:0] last_byte = {1'b0, first_byte} + (wide_elem ? {kval, 1'b0} : {1'b0, kval}) - 7'd1;
  reg  [15:0] used_lanes;
  always @(*) begin
    for (index1 = 0; index1 < 16; index1 = index1 + 1) begin
      used_lanes[index1] = (index1 * 4 + 3 >= first_byte) && (index1 * 4 <= last_byte);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_valid <= 1'b0;
      poison_slot  <= {MLD_SLOT_W{1'b0}};
      poison_addr  <= {MLD_FEED_AW{1'b0}};
    end else begin
      poison_valid <= rsp_pop && ((read_poison & used_lanes) != 16'd0);
      poison_slot  <= slot;
      poison_addr  <= read_addr;
    end
  end

  // Duplicate row valid for mld_saf
  // Keep the duplicate inverted, because synthesis merges two flops with the same input and reset.
  (* keep *)
  reg row_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_dup_n_q <= 1'b1;
    end else begin
      row_valid_dup_n_q <= !(data_go || check_go);
    end
  end

  assign feed_row_valid_dup = !row_valid_dup_n_q;

endmodule
