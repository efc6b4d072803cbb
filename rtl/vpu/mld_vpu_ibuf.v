// Post-processor input buffer

module mld_vpu_ibuf (
    clk,
    rst_n,
    in_valid,
    in_tag,
    in_data,
    out_valid,
    out_ready,
    out_tag,
    out_data,
    buf_credit,
    buf_count,
    buf_overflow
);
  parameter DCOLS = 32;
  parameter ROWS = 32;
  parameter L = 3;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include carries constants this module does not need
  `include "mld_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CREDITS = 2 * L * ROWS + 64;
  localparam DATA_W = DCOLS * 32;
  localparam SLICE_W = 256;
  localparam SLICES = (DATA_W + SLICE_W - 1) / SLICE_W;

  // Bank shapes that map onto the ASAP7 macros behind the RAM wrapper
  localparam BANK_DEPTH = (CREDITS <= 128) ? 64 : 256;
  localparam TAG_RAM_W = (BANK_DEPTH == 64) ? 21 : 32;
  localparam BANK_AW = $clog2(BANK_DEPTH);
  localparam PTR_W = BANK_AW + 1;
  localparam CNT_W = $clog2(CREDITS + 2);
  localparam integer WRAP_INT = 2 * BANK_DEPTH - 1;
  localparam [PTR_W-1:0] PTR_LAST = WRAP_INT[PTR_W-1:0];

  input clk;
  input rst_n;
  input in_valid;
  input [MLD_RT_W-1:0] in_tag;
  input [DATA_W-1:0] in_data;
  output out_valid;
  input out_ready;
  output [MLD_RT_W-1:0] out_tag;
  output [DATA_W-1:0] out_data;
  output buf_credit;
  output [CNT_W-1:0] buf_count;
  output buf_overflow;

  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [CNT_W-1:0] count_q;
  reg skid_valid_q;
  reg [PTR_W-1:0] skid_ptr_q;
  reg [MLD_RT_W-1:0] skid_tag_q;
  reg [DATA_W-1:0] skid_data_q;
  reg out_valid_q;
  reg out_bank_q;

  // Read the next row when it sits in a bank and the output is free
  wire pop = out_valid_q && out_ready;
  wire [CNT_W-1:0] unread = count_q - {{(CNT_W - 1) {1'b0}}, out_valid_q};
  wire row_stored = (unread != {CNT_W{1'b0}}) && !(skid_valid_q && (skid_ptr_q == rd_ptr_q));
  wire rd_en = row_stored && (!out_valid_q || pop);
  wire rd_bank = rd_ptr_q[0];

  // Reads win a bank, the skid entry drains next, and a blocked row waits in the skid
  wire skid_write = skid_valid_q && !(rd_en && (rd_bank == skid_ptr_q[0]));
  wire in_bank = wr_ptr_q[0];
  wire in_direct = in_valid && !(rd_en && (rd_bank == in_bank)) &&
      !(skid_write && (skid_ptr_q[0] == in_bank));
  wire in_skid = in_valid && !in_direct;

  reg [1:0] bank_ce;
  reg [1:0] bank_we;
  reg [BANK_AW-1:0] bank_addr[0:1];
  reg [MLD_RT_W-1:0] bank_wtag[0:1];
  reg [DATA_W-1:0] bank_wdata[0:1];
  integer b;

  always @* begin
    for (b = 0; b < 2; b = b + 1) begin
      bank_ce[b] = 1'b0;
      bank_we[b] = 1'b0;
      bank_addr[b] = rd_ptr_q[PTR_W-1:1];
      bank_wtag[b] = in_tag;
      bank_wdata[b] = in_data;
      if (rd_en && (rd_bank == b[0])) begin
        bank_ce[b] = 1'b1;
      end else if (skid_write && (skid_ptr_q[0] == b[0])) begin
        bank_ce[b] = 1'b1;
        bank_we[b] = 1'b1;
        bank_addr[b] = skid_ptr_q[PTR_W-1:1];
        bank_wtag[b] = skid_tag_q;
        bank_wdata[b] = skid_data_q;
      end else if (in_direct && (in_bank == b[0])) begin
        bank_ce[b]   = 1'b1;
        bank_we[b]   = 1'b1;
        bank_addr[b] = wr_ptr_q[PTR_W-1:1];
      end
    end
  end

  wire [TAG_RAM_W-1:0] tag_rdata[0:1];
  wire [SLICES*SLICE_W-1:0] data_rdata[0:1];

  genvar g;
  genvar k;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_bank
      wire [SLICES*SLICE_W-1:0] wide_wdata = {{(SLICES * SLICE_W - DATA_W) {1'b0}}, bank_wdata[g]};

      mld_ram_sp #(
          .WIDTH(TAG_RAM_W),
          .DEPTH(BANK_DEPTH)
      ) u_tag (
          .clk(clk),
          .ce(bank_ce[g]),
          .we(bank_we[g]),
          .addr(bank_addr[g]),
          .wdata({{(TAG_RAM_W - MLD_RT_W) {1'b0}}, bank_wtag[g]}),
          .rdata(tag_rdata[g])
      );

      for (k = 0; k < SLICES; k = k + 1) begin : g_slice
        mld_ram_sp #(
            .WIDTH(SLICE_W),
            .DEPTH(BANK_DEPTH)
        ) u_data (
            .clk(clk),
            .ce(bank_ce[g]),
            .we(bank_we[g]),
            .addr(bank_addr[g]),
            .wdata(wide_wdata[k*SLICE_W+:SLICE_W]),
            .rdata(data_rdata[g][k*SLICE_W+:SLICE_W])
        );
      end
    end
  endgenerate

  // Pointers, skid entry and occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= {PTR_W{1'b0}};
      rd_ptr_q     <= {PTR_W{1'b0}};
      count_q      <= {CNT_W{1'b0}};
      skid_valid_q <= 1'b0;
      skid_ptr_q   <= {PTR_W{1'b0}};
      out_valid_q  <= 1'b0;
      out_bank_q   <= 1'b0;
    end else begin
      if (in_valid) begin
        wr_ptr_q <= (wr_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (rd_en) begin
        rd_ptr_q   <= (rd_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
        out_bank_q <= rd_bank;
      end
      if (in_skid) begin
        skid_valid_q <= 1'b1;
        skid_ptr_q   <= wr_ptr_q;
      end else if (skid_write) begin
        skid_valid_q <= 1'b0;
      end
      if (rd_en) begin
        out_valid_q <= 1'b1;
      end else if (pop) begin
        out_valid_q <= 1'b0;
      end
      if (in_valid && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !in_valid) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (in_skid) begin
      skid_tag_q  <= in_tag;
      skid_data_q <= in_data;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The tag RAM is wider than the tag to match a macro
  wire [TAG_RAM_W-1:0] tag_word = tag_rdata[out_bank_q];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLICES*SLICE_W-1:0] data_word = data_rdata[out_bank_q];

  assign out_valid = out_valid_q;
  assign out_tag = tag_word[MLD_RT_W-1:0];
  assign out_data = data_word[DATA_W-1:0];
  assign buf_credit = pop;
  assign buf_count = count_q;
  assign buf_overflow = in_valid && (count_q == CREDITS[CNT_W-1:0]) && !pop;

endmodule
