// Scratchpad bank

module mld_spm_bank (
    clk,
    rst_n,
    op_valid,
    op_write,
    op_row,
    op_lane_en,
    op_wdata,
    rd_valid,
    rd_data,
    rd_corr,
    rd_unc
);
  parameter ROW_W = 11;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include carries constants this module does not need
  `include "mld_spm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DEPTH = 1 << ROW_W;

  input clk;
  input rst_n;
  input op_valid;
  input op_write;
  input [ROW_W-1:0] op_row;
  input [MLD_SPM_LANES-1:0] op_lane_en;
  input [MLD_SPM_WORD_W-1:0] op_wdata;
  output rd_valid;
  output [MLD_SPM_WORD_W-1:0] rd_data;
  output [MLD_SPM_LANES-1:0] rd_corr;
  output [MLD_SPM_LANES-1:0] rd_unc;

  reg op_valid_q1;
  reg op_write_q1;
  reg [ROW_W-1:0] op_row_q1;
  reg [MLD_SPM_LANES-1:0] op_lane_en_q1;
  reg [MLD_SPM_WORD_W-1:0] op_wdata_q1;
  reg rd_valid_q2;

  // Register the granted operation
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q1 <= 1'b0;
      op_write_q1 <= 1'b0;
      rd_valid_q2 <= 1'b0;
    end else begin
      op_valid_q1 <= op_valid;
      op_write_q1 <= op_write;
      rd_valid_q2 <= op_valid_q1 && !op_write_q1;
    end
  end

  always @(posedge clk) begin
    if (op_valid) begin
      op_row_q1     <= op_row;
      op_lane_en_q1 <= op_lane_en;
      op_wdata_q1   <= op_wdata;
    end
  end

  assign rd_valid = rd_valid_q2;

  // Encode, store and decode each lane
  genvar lane;
  generate
    for (lane = 0; lane < MLD_SPM_LANES; lane = lane + 1) begin : g_lane
      wire [MLD_SPM_CODE_W-1:0] wcode;
      wire [MLD_SPM_CODE_W-1:0] rcode;
      wire lane_ce = op_valid_q1 && (!op_write_q1 || op_lane_en_q1[lane]);

      mld_secded_enc u_enc (
          .data(op_wdata_q1[lane*MLD_SPM_LANE_W+:MLD_SPM_LANE_W]),
          .code(wcode)
      );

      mld_ram_sp #(
          .WIDTH(MLD_SPM_CODE_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .ce   (lane_ce),
          .we   (op_write_q1),
          .addr (op_row_q1),
          .wdata(wcode),
          .rdata(rcode)
      );

      mld_secded_dec u_dec (
          .code         (rcode),
          .data         (rd_data[lane*MLD_SPM_LANE_W+:MLD_SPM_LANE_W]),
          .corrected    (rd_corr[lane]),
          .uncorrectable(rd_unc[lane])
      );
    end
  endgenerate

endmodule
