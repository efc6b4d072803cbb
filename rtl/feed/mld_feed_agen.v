// Activation row addresses

module mld_feed_agen (
    clk,
    rst_n,
    pass_valid,
    pass_ready,
    pass_word,
    req_valid,
    req_ready,
    req_addr,
    req_half,
    row_step,
    row_masked,
    row_pop,
    req_valid_dup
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

  input clk;
  input rst_n;
  input pass_valid;
  output pass_ready;
  // The generator reads only the row fields of the pass
  /* verilator lint_off UNUSEDSIGNAL */
  input [MLD_FEED_PD_W-1:0] pass_word;
  /* verilator lint_on UNUSEDSIGNAL */
  output req_valid;
  input req_ready;
  output [MLD_FEED_AW-1:0] req_addr;
  output req_half;
  output req_valid_dup;
  output row_step;
  output row_masked;
  input row_pop;

  reg busy_q;
  reg [MLD_TC_MROWS_W-1:0] row_q;
  reg [MLD_TC_MROWS_W-1:0] last_row_q;
  // Addresses wrap inside the scratchpad, so the top bits of a record address are not used
  /* verilator lint_off UNUSEDSIGNAL */
  reg [MLD_SPA_W-1:0] addr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg wide_q;
  reg [MLD_FEED_RDQ_W-1:0] inflight_q;

  // Convolution window position
  reg conv_q;
  reg [MLD_CC_OW_W-1:0] ox_q;
  reg [MLD_CC_OW_W-1:0] last_ox_q;
  reg [MLD_FEED_PIX_W-1:0] iy_q;
  reg [MLD_FEED_PIX_W-1:0] ix_q;
  reg [MLD_FEED_PIX_W-1:0] ix_start_q;
  reg [MLD_SPA_W-1:0] line_addr_q;
  reg [MLD_SPA_W-1:0] y_step_q;
  reg [MLD_CC_F_W-1:0] stride_h_q;
  reg [MLD_CC_F_W-1:0] stride_w_q;
  reg [MLD_CC_HW_W-1:0] height_q;
  reg [MLD_CC_HW_W-1:0] width_q;

  // Keep room for every row in flight, read or masked
  wire room = (inflight_q < MLD_FEED_RDQ[MLD_FEED_RDQ_W-1:0]);

  // Mask rows whose input pixel lies in the padding
  wire iy_outside = iy_q[MLD_FEED_PIX_W-1]
                    || (iy_q[MLD_FEED_PIX_W-2:0] >= {{(MLD_FEED_PIX_W - 1 - MLD_CC_HW_W) {1'b0}}, height_q});
  wire ix_outside = ix_q[MLD_FEED_PIX_W-1]
                    || (ix_q[MLD_FEED_PIX_W-2:0] >= {{(MLD_FEED_PIX_W - 1 - MLD_CC_HW_W) {1'b0}}, width_q});
  assign row_masked = conv_q && (iy_outside || ix_outside);

  assign pass_ready = !busy_q;
  wire start = pass_valid && pass_ready;
  assign req_valid = busy_q && room && !row_masked;
  assign row_step  = busy_q && room && (row_masked || req_ready);

  // Duplicate request valid for mld_saf
  (* keep *)
  wire req_valid_dup_n = !busy_q || !room || row_masked;
  assign req_valid_dup = !req_valid_dup_n;

  // GEMM rows are contiguous in a K-slice
  wire [MLD_SPA_W-1:0] row_bytes = wide_q ? 20'd64 : 20'd32;
  wire [MLD_SPA_W-1:0] x_step = wide_q ? {11'd0, stride_w_q, 6'd0} : {12'd0, stride_w_q, 5'd0};
  wire line_end = (ox_q == last_ox_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      row_q <= {MLD_TC_MROWS_W{1'b0}};
      last_row_q <= {MLD_TC_MROWS_W{1'b0}};
      addr_q <= {MLD_SPA_W{1'b0}};
      wide_q <= 1'b0;
      inflight_q <= {MLD_FEED_RDQ_W{1'b0}};
    end else begin
      if (start) begin
        busy_q <= 1'b1;
        row_q <= {MLD_TC_MROWS_W{1'b0}};
        last_row_q <= pass_word[MLD_FEED_PD_MROWS_LSB+:MLD_TC_MROWS_W] - 1'b1;
        addr_q <= pass_word[MLD_FEED_PD_AROW_LSB+:MLD_SPA_W];
        wide_q <= (pass_word[MLD_FEED_PD_FMTA_LSB+:MLD_FMT_W] == MLD_FMT_BF16);
      end else if (row_step) begin
        row_q <= row_q + 1'b1;
        if (!conv_q) begin
          addr_q <= addr_q + row_bytes;
        end else if (line_end) begin
          addr_q <= line_addr_q + y_step_q;
        end else begin
          addr_q <= addr_q + x_step;
        end
        if (row_q == last_row_q) busy_q <= 1'b0;
      end
      inflight_q <= inflight_q + {{(MLD_FEED_RDQ_W - 1) {1'b0}}, row_step}
                    - {{(MLD_FEED_RDQ_W - 1) {1'b0}}, row_pop};
    end
  end

  // Step the output pixel and wrap to the next output row
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conv_q <= 1'b0;
      ox_q <= {MLD_CC_OW_W{1'b0}};
      last_ox_q <= {MLD_CC_OW_W{1'b0}};
      iy_q <= {MLD_FEED_PIX_W{1'b0}};
      ix_q <= {MLD_FEED_PIX_W{1'b0}};
      ix_start_q <= {MLD_FEED_PIX_W{1'b0}};
      line_addr_q <= {MLD_SPA_W{1'b0}};
      y_step_q <= {MLD_SPA_W{1'b0}};
      stride_h_q <= {MLD_CC_F_W{1'b0}};
      stride_w_q <= {MLD_CC_F_W{1'b0}};
      height_q <= {MLD_CC_HW_W{1'b0}};
      width_q <= {MLD_CC_HW_W{1'b0}};
    end else if (start) begin
      conv_q <= pass_word[MLD_FEED_PD_CONV];
      ox_q <= {MLD_CC_OW_W{1'b0}};
      last_ox_q <= pass_word[MLD_FEED_PD_OW_LSB+:MLD_CC_OW_W] - 1'b1;
      iy_q <= pass_word[MLD_FEED_PD_IY_LSB+:MLD_FEED_PIX_W];
      ix_q <= pass_word[MLD_FEED_PD_IX_LSB+:MLD_FEED_PIX_W];
      ix_start_q <= pass_word[MLD_FEED_PD_IX_LSB+:MLD_FEED_PIX_W];
      line_addr_q <= pass_word[MLD_FEED_PD_AROW_LSB+:MLD_SPA_W];
      y_step_q <= pass_word[MLD_FEED_PD_YSTEP_LSB+:MLD_SPA_W];
      stride_h_q <= pass_word[MLD_FEED_PD_SH_LSB+:MLD_CC_F_W];
      stride_w_q <= pass_word[MLD_FEED_PD_SW_LSB+:MLD_CC_F_W];
      height_q <= pass_word[MLD_FEED_PD_H_LSB+:MLD_CC_HW_W];
      width_q <= pass_word[MLD_FEED_PD_W_LSB+:MLD_CC_HW_W];
    end else if (row_step && conv_q) begin
      if (line_end) begin
        ox_q <= {MLD_CC_OW_W{1'b0}};
        iy_q <= iy_q + {{(MLD_FEED_PIX_W - MLD_CC_F_W) {1'b0}}, stride_h_q};
        ix_q <= ix_start_q;
        line_addr_q <= line_addr_q + y_step_q;
      end else begin
        ox_q <= ox_q + 1'b1;
        ix_q <= ix_q + {{(MLD_FEED_PIX_W - MLD_CC_F_W) {1'b0}}, stride_w_q};
      end
    end
  end

  assign req_addr = {addr_q[MLD_FEED_AW-1:6], 6'd0};
  assign req_half = addr_q[5];

endmodule
