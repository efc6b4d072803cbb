// Post-processor checksum dump record

module mld_vpu_dump (
    clk,
    rst_n,
    chk_dump_valid,
    chk_dump_slot,
    chk_dump_index,
    chk_dump_data,
    dp_mrows,
    dp_ncols,
    dp_rbase,
    dp_take,
    dp_any,
    dp_slot,
    dp_addr,
    dp_data,
    dp_lost,
    dp_lost_slot
);
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_vpu_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPAW = $clog2(SPM_KIB * 1024);
  localparam DUMP_W = 512 + 6 + 1 + MLD_SLOT_W;
  localparam DUMP_DEPTH = 16;

  input clk;
  input rst_n;
  input chk_dump_valid;
  input [MLD_SLOT_W-1:0] chk_dump_slot;
  input [MLD_VPU_DUMP_IDX_W-1:0] chk_dump_index;
  input [31:0] chk_dump_data;
  input [MLD_SLOTS*9-1:0] dp_mrows;
  input [MLD_SLOTS*MLD_TC_NCOLS_W-1:0] dp_ncols;
  input [MLD_SLOTS*SPAW-1:0] dp_rbase;
  input dp_take;
  output dp_any;
  output [MLD_SLOT_W-1:0] dp_slot;
  output [SPAW-1:0] dp_addr;
  output [511:0] dp_data;
  output dp_lost;
  output [MLD_SLOT_W-1:0] dp_lost_slot;

  // Register the checker's dump word
  reg di_valid_q;
  reg [MLD_SLOT_W-1:0] di_slot_q;
  reg [MLD_VPU_DUMP_IDX_W-1:0] di_index_q;
  reg [31:0] di_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      di_valid_q <= 1'b0;
      di_slot_q  <= {MLD_SLOT_W{1'b0}};
      di_index_q <= {MLD_VPU_DUMP_IDX_W{1'b0}};
    end else begin
      di_valid_q <= chk_dump_valid;
      di_slot_q  <= chk_dump_slot;
      di_index_q <= chk_dump_index;
    end
  end

  always @(posedge clk) begin
    di_data_q <= chk_dump_data;
  end

  // Map the checker index to its record word
  wire [8:0] di_mrows = dp_mrows[di_slot_q*9+:9];
  wire [MLD_TC_NCOLS_W-1:0] di_ncols = dp_ncols[di_slot_q*MLD_TC_NCOLS_W+:MLD_TC_NCOLS_W];
  wire [9:0] di_rows = {1'b0, di_mrows};
  wire [9:0] di_two_rows = {di_mrows, 1'b0};
  wire [9:0] di_cols = {{(10 - MLD_TC_NCOLS_W) {1'b0}}, di_ncols};
  wire [9:0] di_column = di_index_q - di_two_rows;
  wire [9:0] di_magrow = di_column - di_cols - 10'd1;
  reg [9:0] di_offset;
  reg di_last;

  always @* begin
    di_last = 1'b0;
    if (di_index_q < di_rows) begin
      di_offset = di_index_q;
    end else if (di_index_q < di_two_rows) begin
      di_offset = MLD_VPU_REC_MAG_COL + di_index_q - di_rows;
    end else if (di_column < di_cols) begin
      di_offset = MLD_VPU_REC_CSUM_ROW + di_column;
    end else if (di_column == di_cols) begin
      di_offset = MLD_VPU_REC_CSUM_ROW + MLD_VPU_REC_CORNER;
    end else if (di_magrow < di_cols) begin
      di_offset = MLD_VPU_REC_MAG_ROW + di_magrow;
    end else if (di_magrow == di_cols) begin
      di_offset = MLD_VPU_REC_MAG_ROW + MLD_VPU_REC_CORNER;
    end else begin
      di_offset = MLD_VPU_REC_MAG_ROW + MLD_VPU_REC_CORNER + 10'd1;
      di_last   = 1'b1;
    end
  end

  reg dw_valid_q;
  reg dw_last_q;
  reg [MLD_SLOT_W-1:0] dw_slot_q;
  reg [9:0] dw_offset_q;
  reg [31:0] dw_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dw_valid_q  <= 1'b0;
      dw_last_q   <= 1'b0;
      dw_slot_q   <= {MLD_SLOT_W{1'b0}};
      dw_offset_q <= 10'd0;
    end else begin
      dw_valid_q  <= di_valid_q;
      dw_last_q   <= di_valid_q && di_last;
      dw_slot_q   <= di_slot_q;
      dw_offset_q <= di_offset;
    end
  end

  always @(posedge clk) begin
    dw_data_q <= di_data_q;
  end

  // Gather record words into lines, zero where no word lands
  reg dl_valid_q;
  reg dl_last_q;
  reg dl_parity_q;
  reg [MLD_SLOT_W-1:0] dl_slot_q;
  reg [5:0] dl_line_q;
  reg [511:0] dl_data_q;
  wire [5:0] dump_line = dw_offset_q[9:4];
  wire [3:0] dump_word = dw_offset_q[3:0];
  wire dl_other = (dl_slot_q != dw_slot_q) || (dl_line_q != dump_line);
  wire dl_flush = dl_valid_q && (dl_last_q || (dw_valid_q && dl_other));
  wire dl_fresh = !dl_valid_q || dl_flush;
  wire [511:0] dl_word_bits = {480'd0, dw_data_q} << {dump_word, 5'd0};
  wire dl_end = dl_flush && dl_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_valid_q  <= 1'b0;
      dl_last_q   <= 1'b0;
      dl_parity_q <= 1'b0;
      dl_slot_q   <= {MLD_SLOT_W{1'b0}};
      dl_line_q   <= 6'd0;
    end else begin
      if (dl_end) begin
        dl_parity_q <= !dl_parity_q;
      end
      if (dw_valid_q) begin
        dl_valid_q <= 1'b1;
        dl_last_q  <= dw_last_q;
        dl_slot_q  <= dw_slot_q;
        dl_line_q  <= dump_line;
      end else if (dl_flush) begin
        dl_valid_q <= 1'b0;
        dl_last_q  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (dw_valid_q) begin
      dl_data_q <= (dl_fresh ? 512'd0 : dl_data_q) | dl_word_bits;
    end
  end

  // Queue lines that carry words, the head pair in flops and the rest in a RAM
  wire dq_valid;
  wire dq_pop;
  wire dq_in_ready;
  wire [DUMP_W-1:0] dq_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is not needed, a full queue is caught by dl_lost
  wire [$clog2(DUMP_DEPTH+1)-1:0] dq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mld_fifo_ram #(
      .WIDTH(DUMP_W),
      .DEPTH(DUMP_DEPTH)
  ) u_dump (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dl_flush),
      .in_ready(dq_in_ready),
      .in_data({dl_slot_q, dl_parity_q, dl_line_q, dl_data_q}),
      .out_valid(dq_valid),
      .out_ready(dq_pop),
      .out_data(dq_data),
      .count(dq_count)
  );

  // Remember the slot of every record whose last word is in
  wire de_valid;
  wire de_pop;
  wire de_in_ready;
  wire [MLD_SLOT_W-1:0] de_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  // One entry per slot at most, so the count is not needed
  wire [$clog2(MLD_SLOTS+1)-1:0] de_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mld_fifo #(
      .WIDTH(MLD_SLOT_W),
      .DEPTH(MLD_SLOTS)
  ) u_dump_end (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dl_end),
      .in_ready(de_in_ready),
      .in_data(dl_slot_q),
      .out_valid(de_valid),
      .out_ready(de_pop),
      .out_data(de_slot),
      .count(de_count)
  );

  // A line that finds the queue full is dropped, so its words read as zero and the run fails
  wire dl_lost = dl_flush && !dq_in_ready;
  wire de_lost = dl_end && !de_in_ready;

  // Walk the record lines in order
  wire [511:0] dq_wdata = dq_data[511:0];
  wire [5:0] dq_line = dq_data[512+:6];
  wire dq_parity = dq_data[518];
  wire [MLD_SLOT_W-1:0] dq_slot = dq_data[519+:MLD_SLOT_W];
  reg [5:0] dz_line_q;
  reg dz_parity_q;
  wire dz_match = dq_valid && (dq_parity == dz_parity_q);
  wire dz_data = dz_match && (dq_line == dz_line_q);
  wire dz_zero = dz_match ? (dq_line != dz_line_q) : de_valid;
  wire dz_any = dz_data || dz_zero;
  wire [MLD_SLOT_W-1:0] dz_slot = dz_match ? dq_slot : de_slot;
  wire [SPAW-1:0] dz_addr = dp_rbase[dz_slot*SPAW+:SPAW] + ({{(SPAW - 6) {1'b0}}, dz_line_q} << 6);
  wire dz_end = dp_take && (dz_line_q == 6'd63);
  assign dq_pop = dp_take && dz_data;
  assign de_pop = dz_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dz_line_q   <= 6'd0;
      dz_parity_q <= 1'b0;
    end else if (dp_take) begin
      dz_line_q <= dz_line_q + 6'd1;
      if (dz_end) begin
        dz_parity_q <= !dz_parity_q;
      end
    end
  end

  assign dp_any = dz_any;
  assign dp_slot = dz_slot;
  assign dp_addr = dz_addr;
  assign dp_data = dz_data ? dq_wdata : 512'd0;
  assign dp_lost = dl_lost || de_lost;
  assign dp_lost_slot = dl_slot_q;

endmodule
