// Feed weight loader

module mld_feed_wld (
    clk,
    rst_n,
    launch_valid,
    launch_ready,
    launch_pass,
    launch_sel,
    feed_wgt_req_valid,
    spm_wgt_req_ready,
    feed_wgt_req_addr,
    spm_wgt_rsp_valid,
    spm_wgt_rsp_data,
    spm_wgt_rsp_poison,
    feed_cse_wrow_valid,
    feed_cse_wrow,
    feed_cse_wrow_int,
    feed_cse_wrow_first,
    feed_cse_wrow_last,
    feed_cse_wrow_slot,
    cse_wrow_ready,
    cse_wide_valid,
    cse_wide,
    feed_wld_valid,
    feed_wld_k,
    feed_wld_buf,
    feed_wld_int,
    feed_wld_narrow,
    feed_wld_wide,
    feed_wld_sel,
    pass_push_valid,
    pass_push_word,
    pass_loaded,
    pass_done,
    poison_valid,
    poison_slot,
    poison_addr,
    feed_wld_valid_dup,
    feed_wgt_req_valid_dup
);
  parameter ROWS = 32;
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;
  parameter L = 3;

  `include "mld_defs.vh"
  `include "mld_feed_defs.vh"

  localparam SEL_W = (DCOLS + 3) * MLD_SEL_W;
  localparam PASS_W = MLD_FEED_PD_W + SEL_W;
  localparam RSP_W = 512 + 16;
  localparam INFO_W = 2 + 2 * (MLD_FEED_AW + 1) + MLD_FEED_KI_W;
  localparam PEND_W = MLD_FEED_KI_W + 1 + DCOLS * MLD_OP_W;

  input clk;
  input rst_n;
  input launch_valid;
  output launch_ready;
  input [MLD_FEED_PD_W-1:0] launch_pass;
  input [SEL_W-1:0] launch_sel;
  output feed_wgt_req_valid;
  input spm_wgt_req_ready;
  output [MLD_FEED_AW-1:0] feed_wgt_req_addr;
  input spm_wgt_rsp_valid;
  input [511:0] spm_wgt_rsp_data;
  input [15:0] spm_wgt_rsp_poison;
  output feed_cse_wrow_valid;
  output [DCOLS*MLD_OP_W-1:0] feed_cse_wrow;
  output feed_cse_wrow_int;
  output feed_cse_wrow_first;
  output feed_cse_wrow_last;
  output [MLD_SLOT_W-1:0] feed_cse_wrow_slot;
  input cse_wrow_ready;
  input cse_wide_valid;
  input [2*MLD_WOP_W-1:0] cse_wide;
  output reg feed_wld_valid;
  output feed_wld_valid_dup;
  output feed_wgt_req_valid_dup;
  output reg [MLD_FEED_KI_W-1:0] feed_wld_k;
  output reg feed_wld_buf;
  output reg feed_wld_int;
  output reg [DCOLS*MLD_OP_W-1:0] feed_wld_narrow;
  output reg [2*MLD_WOP_W-1:0] feed_wld_wide;
  output reg [SEL_W-1:0] feed_wld_sel;
  output reg pass_push_valid;
  output reg [MLD_FEED_PD_W-1:0] pass_push_word;
  output reg pass_loaded;
  input pass_done;
  output reg poison_valid;
  output reg [MLD_SLOT_W-1:0] poison_slot;
  output reg [MLD_FEED_AW-1:0] poison_addr;

  // ---------------------------------------------------------------------
  // Read requests

  reg busy_q;
  reg [MLD_FEED_KI_W-1:0] k_q;
  reg part_q;
  reg [MLD_SPA_W-1:0] addr1_q;
  reg [MLD_SPA_W-1:0] addr2_q;
  reg [MLD_FEED_AW:0] first_read_q;
  reg [MLD_FEED_PD_KVAL_W-1:0] kval_q;
  reg split_q;
  reg wide_q;
  reg [MLD_FEED_RDQ_W-1:0] inflight_q;

  wire pa_in_ready;
  wire pa_valid;
  wire [PASS_W-1:0] pa_word;
  // Queue status used only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] pa_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire info_in_ready;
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
  wire data_pop;
  wire assemble;
  wire pa_pop;

  assign launch_ready = !busy_q && pa_in_ready;
  wire start = launch_valid && launch_ready;

  // Rows past K need no read
  wire [MLD_FEED_PD_KVAL_W-1:0] k_ext = {{(MLD_FEED_PD_KVAL_W - MLD_FEED_KI_W) {1'b0}}, k_q};
  wire row_reads = (k_ext < kval_q);
  wire room = (inflight_q < MLD_FEED_RDQ[MLD_FEED_RDQ_W-1:0]) && info_in_ready;
  assign feed_wgt_req_valid = busy_q && row_reads && room;

  // Duplicate request valid for mld_saf
  (* keep *)
  wire wgt_req_valid_dup_n = !busy_q || !row_reads || !room;
  assign feed_wgt_req_valid_dup = !wgt_req_valid_dup_n;
  wire fire = feed_wgt_req_valid && spm_wgt_req_ready;
  wire row_step = busy_q && room && (!row_reads || (fire && (part_q || !split_q)));
  wire [MLD_SPA_W-1:0] row_bytes = wide_q ? 20'd64 : 20'd32;
  // Low address bits and poison bits of the held word are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MLD_SPA_W-1:0] read_addr = part_q ? addr2_q : addr1_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign feed_wgt_req_addr = {read_addr[MLD_FEED_AW-1:6], 6'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      k_q <= {MLD_FEED_KI_W{1'b0}};
      part_q <= 1'b0;
      addr1_q <= {MLD_SPA_W{1'b0}};
      addr2_q <= {MLD_SPA_W{1'b0}};
      kval_q <= {MLD_FEED_PD_KVAL_W{1'b0}};
      split_q <= 1'b0;
      wide_q <= 1'b0;
      first_read_q <= {(MLD_FEED_AW + 1) {1'b0}};
      inflight_q <= {MLD_FEED_RDQ_W{1'b0}};
    end else begin
      if (start) begin
        busy_q <= 1'b1;
        k_q <= {MLD_FEED_KI_W{1'b0}};
        part_q <= 1'b0;
        addr1_q <= launch_pass[MLD_FEED_PD_BROW_LSB+:MLD_SPA_W];
        addr2_q <= launch_pass[MLD_FEED_PD_BROW2_LSB+:MLD_SPA_W];
        kval_q <= launch_pass[MLD_FEED_PD_KVAL_LSB+:MLD_FEED_PD_KVAL_W];
        split_q <= ({1'b0, launch_pass[MLD_FEED_PD_NOFF_LSB+:5]}
                    + launch_pass[MLD_FEED_PD_NCOLS_LSB+:MLD_TC_NCOLS_W]) > 6'd32;
        wide_q <= (launch_pass[MLD_FEED_PD_FMTB_LSB+:MLD_FMT_W] == MLD_FMT_BF16);
      end else if (row_step) begin
        k_q <= k_q + 1'b1;
        part_q <= 1'b0;
        addr1_q <= addr1_q + row_bytes;
        addr2_q <= addr2_q + row_bytes;
        if (k_q == ROWS[MLD_FEED_KI_W-1:0] - 1'b1) busy_q <= 1'b0;
      end else if (fire) begin
        part_q <= 1'b1;
      end
      if (fire && !part_q) first_read_q <= {feed_wgt_req_addr, read_addr[5]};
      inflight_q <= inflight_q + {{(MLD_FEED_RDQ_W - 1) {1'b0}}, fire}
                    - {{(MLD_FEED_RDQ_W - 1) {1'b0}}, data_pop};
    end
  end

  // Row record: reads, both block addresses and halves, k
  wire [1:0] row_count = !row_reads ? 2'd0 : (split_q ? 2'd2 : 2'd1);
  // Low address bits and poison bits of the held word are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MLD_FEED_AW:0] this_read = {feed_wgt_req_addr, read_addr[5]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MLD_FEED_AW:0] block1_read = (split_q && part_q) ? first_read_q : this_read;

  mld_fifo #(
      .WIDTH(PASS_W),
      .DEPTH(2)
  ) u_pass_front (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(start),
      .in_ready(pa_in_ready),
      .in_data({launch_sel, launch_pass}),
      .out_valid(pa_valid),
      .out_ready(pa_pop),
      .out_data(pa_word),
      .count(pa_count)
  );

  mld_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(MLD_FEED_RDQ)
  ) u_info (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(row_step),
      .in_ready(info_in_ready),
      .in_data({row_count, block1_read, this_read, k_q}),
      .out_valid(info_valid),
      .out_ready(assemble),
      .out_data(info_word),
      .count(info_count)
  );

  mld_fifo_ram #(
      .WIDTH(RSP_W),
      .DEPTH(MLD_FEED_RDQ)
  ) u_data (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(spm_wgt_rsp_valid),
      .in_ready(data_in_ready),
      .in_data({spm_wgt_rsp_poison, spm_wgt_rsp_data}),
      .out_valid(data_valid),
      .out_ready(data_pop),
      .out_data(data_word),
      .count(data_count)
  );

  // ---------------------------------------------------------------------
  // Row assembly

  wire [MLD_FEED_PD_W-1:0] pa_pass = pa_word[MLD_FEED_PD_W-1:0];
  wire [1:0] info_reads = info_word[INFO_W-1-:2];
  wire [MLD_FEED_AW:0] info_block1 = info_word[MLD_FEED_KI_W+MLD_FEED_AW+1+:MLD_FEED_AW+1];
  wire [MLD_FEED_AW:0] info_block2 = info_word[MLD_FEED_KI_W+:MLD_FEED_AW+1];
  wire [MLD_FEED_KI_W-1:0] info_k = info_word[MLD_FEED_KI_W-1:0];
  wire [MLD_FMT_W-1:0] fmtb = pa_pass[MLD_FEED_PD_FMTB_LSB+:MLD_FMT_W];
  wire [4:0] noff = pa_pass[MLD_FEED_PD_NOFF_LSB+:5];
  wire [MLD_TC_NCOLS_W-1:0] ncols = pa_pass[MLD_FEED_PD_NCOLS_LSB+:MLD_TC_NCOLS_W];
  wire [MLD_FEED_PD_KVAL_W-1:0] pa_kval = pa_pass[MLD_FEED_PD_KVAL_LSB+:MLD_FEED_PD_KVAL_W];
  wire wide_elem = (fmtb == MLD_FMT_BF16);
  wire last_row = (info_k == ROWS[MLD_FEED_KI_W-1:0] - 1'b1);

  reg hold_valid_q;
  // Low address bits and poison bits of the held word are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  reg [RSP_W-1:0] hold_q;
  /* verilator lint_on UNUSEDSIGNAL */

  wire pend_in_ready;
  wire row_ready = (info_reads == 2'd0) || ((info_reads == 2'd1) && data_valid)
                   || ((info_reads == 2'd2) && hold_valid_q && data_valid);
  assign assemble = info_valid && pa_valid && row_ready && cse_wrow_ready && pend_in_ready;
  wire hold_load = info_valid && (info_reads == 2'd2) && !hold_valid_q && data_valid;
  assign pa_pop   = assemble && last_row;
  assign data_pop = hold_load || (assemble && (info_reads != 2'd0));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (hold_load) begin
      hold_valid_q <= 1'b1;
    end else if (assemble) begin
      hold_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (hold_load) hold_q <= data_word;
  end

  // Low address bits and poison bits of the held word are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [511:0] block1 = (info_reads == 2'd2) ? hold_q[511:0] : data_word[511:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [511:0] block2 = data_word[511:0];
  wire half1 = info_block1[0];
  wire half2 = info_block2[0];
  wire [DCOLS*MLD_OP_W-1:0] weight_row;

  genvar column;
  generate
    for (column = 0; column < DCOLS; column = column + 1) begin : g_unpack
      wire [5:0] element = {1'b0, noff} + column[5:0];
      wire from_second = element[5];
      wire [511:0] source = from_second ? block2 : block1;
      wire half = from_second ? half2 : half1;
      wire [5:0] byte_index = {half, element[4:0]};
      wire [15:0] raw = wide_elem ? source[element[4:0]*16+:16] : {8'd0, source[byte_index*8+:8]};
      mld_feed_unpack #(
          .ROWS(ROWS),
          .DCOLS(DCOLS),
          .SPM_KIB(SPM_KIB),
          .L(L)
      ) u_unpack (
          .format(fmtb),
          .raw(raw),
          .skip((column >= ncols) || ({{(MLD_FEED_PD_KVAL_W - MLD_FEED_KI_W) {1'b0}}, info_k} >= pa_kval)),
          .operand(weight_row[column*MLD_OP_W+:MLD_OP_W])
      );
    end
  endgenerate

  // Tap weight rows for the checksum encoder
  assign feed_cse_wrow_valid = assemble;
  assign feed_cse_wrow = weight_row;
  assign feed_cse_wrow_int = (fmtb == MLD_FMT_INT8);
  assign feed_cse_wrow_first = pa_pass[MLD_FEED_PD_FIRST] && (info_k == {MLD_FEED_KI_W{1'b0}});
  assign feed_cse_wrow_last = pa_pass[MLD_FEED_PD_LAST] && last_row;
  assign feed_cse_wrow_slot = pa_pass[MLD_FEED_PD_SLOT_LSB+:MLD_SLOT_W];

  // Report poisoned lanes that hold valid columns
  reg [15:0] lanes1;
  reg [15:0] lanes2;
  integer index;
  reg [5:0] position;
  // Low address bits and poison bits of the held word are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  reg [5:0] byte_position;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(*) begin
    lanes1 = 16'd0;
    lanes2 = 16'd0;
    for (index = 0; index < DCOLS; index = index + 1) begin
      position = {1'b0, noff} + index[5:0];
      byte_position = wide_elem ? {position[4:0], 1'b0} : {position[5] ? half2 : half1, position[4:0]};
      if (index < ncols) begin
        if (position[5]) lanes2[byte_position[5:2]] = 1'b1;
        else lanes1[byte_position[5:2]] = 1'b1;
      end
    end
  end

  wire second_pop = assemble && (info_reads == 2'd2);
  wire [15:0] pop_lanes = second_pop ? lanes2 : lanes1;
  // Low address bits and poison bits of the held word are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MLD_FEED_AW:0] pop_read = second_pop ? info_block2 : info_block1;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_valid <= 1'b0;
      poison_slot  <= {MLD_SLOT_W{1'b0}};
      poison_addr  <= {MLD_FEED_AW{1'b0}};
    end else begin
      poison_valid <= data_pop && ((data_word[RSP_W-1:512] & pop_lanes) != 16'd0);
      poison_slot  <= feed_cse_wrow_slot;
      poison_addr  <= pop_read[MLD_FEED_AW:1];
    end
  end

  // ---------------------------------------------------------------------
  // Pair rows with the checksum weights and load them

  wire pend_valid;
  wire [PEND_W-1:0] pend_word;
  // Queue status used only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(ROWS+1)-1:0] pend_count;
  /* verilator lint_on UNUSEDSIGNAL */
  // Queue status used only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire pb_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  // Queue status used only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire pb_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PASS_W-1:0] pb_word;
  // Queue status used only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] pb_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire pend_last = pend_word[PEND_W-MLD_FEED_KI_W-1];
  wire [MLD_FEED_KI_W-1:0] pend_k = pend_word[PEND_W-1-:MLD_FEED_KI_W];
  // Queue status used only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire wide_in_ready;
  wire [$clog2(ROWS+1)-1:0] wide_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire wide_valid;
  wire [2*MLD_WOP_W-1:0] wide_word;
  wire load;

  // Hold a prefetched pass until the pass two earlier on its buffer is done
  // A pass starts loading only while fewer than two loaded passes are unfinished. The pass that
  // finishes in this cycle counts as done, because its last row entered row 0 one cycle earlier.
  reg [1:0] active_q;
  wire load_open = (pend_k != {MLD_FEED_KI_W{1'b0}}) || (active_q < 2'd2) || pass_done;
  assign load = pend_valid && wide_valid && load_open;
  wire load_start = load && (pend_k == {MLD_FEED_KI_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 2'd0;
    end else begin
      active_q <= active_q + {1'b0, load_start} - {1'b0, pass_done};
    end
  end

  mld_fifo #(
      .WIDTH(2 * MLD_WOP_W),
      .DEPTH(ROWS)
  ) u_wide (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cse_wide_valid),
      .in_ready(wide_in_ready),
      .in_data(cse_wide),
      .out_valid(wide_valid),
      .out_ready(load),
      .out_data(wide_word),
      .count(wide_count)
  );

  mld_fifo #(
      .WIDTH(PEND_W),
      .DEPTH(ROWS)
  ) u_pending (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(assemble),
      .in_ready(pend_in_ready),
      .in_data({info_k, last_row, weight_row}),
      .out_valid(pend_valid),
      .out_ready(load),
      .out_data(pend_word),
      .count(pend_count)
  );

  mld_fifo #(
      .WIDTH(PASS_W),
      .DEPTH(2)
  ) u_pass_back (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(assemble && (info_k == {MLD_FEED_KI_W{1'b0}})),
      .in_ready(pb_in_ready),
      .in_data(pa_word),
      .out_valid(pb_valid),
      .out_ready(load && pend_last),
      .out_data(pb_word),
      .count(pb_count)
  );

  wire [MLD_FEED_PD_W-1:0] pb_pass = pb_word[MLD_FEED_PD_W-1:0];

  // Hand the pass to the row unit when its load starts, so that its A reads overlap the load
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_wld_valid <= 1'b0;
      pass_push_valid <= 1'b0;
      pass_loaded <= 1'b0;
    end else begin
      feed_wld_valid <= load;
      pass_push_valid <= load_start;
      pass_loaded <= load && pend_last;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      feed_wld_k <= pend_k;
      feed_wld_buf <= pb_pass[MLD_FEED_PD_BUF];
      feed_wld_int <= (pb_pass[MLD_FEED_PD_FMTB_LSB+:MLD_FMT_W] == MLD_FMT_INT8);
      feed_wld_narrow <= pend_word[DCOLS*MLD_OP_W-1:0];
      feed_wld_wide <= wide_word;
      feed_wld_sel <= pb_word[PASS_W-1-:SEL_W];
      pass_push_word <= pb_pass;
    end
  end

  // Duplicate weight load valid for mld_saf
  // Keep the duplicate inverted, because synthesis merges two flops with the same input and reset.
  (* keep *)
  reg wld_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wld_valid_dup_n_q <= 1'b1;
    end else begin
      wld_valid_dup_n_q <= !load;
    end
  end

  assign feed_wld_valid_dup = !wld_valid_dup_n_q;

endmodule
