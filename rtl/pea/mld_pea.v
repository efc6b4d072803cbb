// Weight-stationary array

module mld_pea (
    clk,
    rst_n,
    feed_act,
    feed_row_valid,
    feed_row_tag,
    feed_wld_valid,
    feed_wld_k,
    feed_wld_buf,
    feed_wld_int,
    feed_wld_narrow,
    feed_wld_wide,
    feed_wld_sel,
    pea_res_valid,
    pea_res_valid_dup,
    pea_res_tag,
    pea_res_data
);
  parameter ROWS = 32;
  parameter DCOLS = 32;
  parameter L = 3;

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_pea_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PCOLS = DCOLS + 3;
  localparam KW = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam MLD_PEA_LAT = mld_pea_lat(ROWS, L);
  localparam LAT = MLD_PEA_LAT;

  input clk;
  input rst_n;
  input [ROWS*MLD_ACT_W-1:0] feed_act;
  input feed_row_valid;
  input [MLD_RT_W-1:0] feed_row_tag;
  input feed_wld_valid;
  input [KW-1:0] feed_wld_k;
  input feed_wld_buf;
  input feed_wld_int;
  input [DCOLS*MLD_OP_W-1:0] feed_wld_narrow;
  input [2*MLD_WOP_W-1:0] feed_wld_wide;
  input [PCOLS*MLD_SEL_W-1:0] feed_wld_sel;
  output pea_res_valid;
  output pea_res_valid_dup;
  output [MLD_RT_W-1:0] pea_res_tag;
  output [PCOLS*32-1:0] pea_res_data;

  // Logical column reached by select code sel from physical column p, or -1
  function integer logical_col;
    input integer p;
    input integer sel;
    integer l;
    begin
      case (sel)
        0: l = p;
        1: l = p - 1;
        2: l = p - 2;
        default: l = ((p == DCOLS - 1) || (p == DCOLS)) ? p + 1 : -1;
      endcase
      logical_col = ((l >= 0) && (l <= DCOLS + 1)) ? l : -1;
    end
  endfunction

  function [3:0] cand_use;
    input integer p;
    integer s;
    begin
      for (s = 0; s < 4; s = s + 1) begin
        cand_use[s] = logical_col(p, s) >= 0;
      end
    end
  endfunction

  function [3:0] cand_mag;
    input integer p;
    integer s;
    begin
      for (s = 0; s < 4; s = s + 1) begin
        cand_mag[s] = logical_col(p, s) == DCOLS + 1;
      end
    end
  endfunction

  // Widen the three narrow weights that a wide column can select
  localparam WIDEN_LO = DCOLS - 3;
  wire [3*MLD_WOP_W-1:0] wld_widened;
  genvar n;
  generate
    for (n = 0; n < 3; n = n + 1) begin : g_widen
      wire [MLD_OP_W-1:0] op = feed_wld_narrow[(WIDEN_LO+n)*MLD_OP_W+:MLD_OP_W];
      wire [7:0] sig = op[MLD_OP_SIG_LSB+:MLD_OP_SIG_W];
      wire [MLD_WOP_SIG_W-1:0] wsig = feed_wld_int ? {{16{sig[7]}}, sig} : {sig, 16'd0};
      assign wld_widened[n*MLD_WOP_W+:MLD_WOP_W] = {op[MLD_OP_W-1:MLD_OP_EXP_LSB], wsig};
    end
  endgenerate

  // Activation broadcast
  wire [PCOLS*ROWS*MLD_ACT_W-1:0] bc_act;

  mld_pea_bcast #(
      .ROWS (ROWS),
      .PCOLS(PCOLS)
  ) u_bcast (
      .clk(clk),
      .bc_act_in(feed_act),
      .bc_act_out(bc_act)
  );

  // Columns with their remap candidates
  genvar p;
  genvar s;
  generate
    for (p = 0; p < PCOLS; p = p + 1) begin : g_col
      localparam WIDE = (p >= DCOLS - 1) ? 1 : 0;
      localparam WW = WIDE ? MLD_WOP_W : MLD_OP_W;
      wire [4*WW-1:0] cand;

      for (s = 0; s < 4; s = s + 1) begin : g_cand
        localparam integer LCOL = logical_col(p, s);
        if (LCOL < 0) begin : g_none
          assign cand[s*WW+:WW] = {WW{1'b0}};
        end else if (LCOL >= DCOLS) begin : g_wide
          assign cand[s*WW+:WW] = feed_wld_wide[(LCOL-DCOLS)*MLD_WOP_W+:MLD_WOP_W];
        end else if (WIDE) begin : g_widened
          assign cand[s*WW+:WW] = wld_widened[(LCOL-WIDEN_LO)*MLD_WOP_W+:MLD_WOP_W];
        end else begin : g_narrow
          assign cand[s*WW+:WW] = feed_wld_narrow[LCOL*MLD_OP_W+:MLD_OP_W];
        end
      end

      mld_pea_col #(
          .ROWS(ROWS),
          .L(L),
          .WIDE(WIDE),
          .CAND_USE(cand_use(p)),
          .CAND_MAG(cand_mag(p))
      ) u_col (
          .clk(clk),
          .rst_n(rst_n),
          .col_act(bc_act[p*ROWS*MLD_ACT_W+:ROWS*MLD_ACT_W]),
          .col_wld_valid(feed_wld_valid),
          .col_wld_k(feed_wld_k),
          .col_wld_buf(feed_wld_buf),
          .col_wld_int(feed_wld_int),
          .col_wld_sel(feed_wld_sel[p*MLD_SEL_W+:MLD_SEL_W]),
          .col_wld_cand(cand),
          .col_res(pea_res_data[p*32+:32])
      );
    end
  endgenerate

  // Row valid and tag pipeline
  reg [LAT-1:0] row_valid_q;
  reg [MLD_RT_W-1:0] row_tag_q[0:LAT-1];

  // Keep the duplicate inverted, because synthesis merges two flops with the same input and reset.
  (* keep *) reg [LAT-1:0] row_valid_dup_n_q;

  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_q <= {LAT{1'b0}};
      row_valid_dup_n_q <= {LAT{1'b1}};
      for (i = 0; i < LAT; i = i + 1) begin
        row_tag_q[i] <= {MLD_RT_W{1'b0}};
      end
    end else begin
      row_valid_q <= {row_valid_q[LAT-2:0], feed_row_valid};
      row_valid_dup_n_q <= {row_valid_dup_n_q[LAT-2:0], !feed_row_valid};
      row_tag_q[0] <= feed_row_tag;
      for (i = 1; i < LAT; i = i + 1) begin
        row_tag_q[i] <= row_tag_q[i-1];
      end
    end
  end

  assign pea_res_valid = row_valid_q[LAT-1];
  assign pea_res_valid_dup = !row_valid_dup_n_q[LAT-1];
  assign pea_res_tag = row_tag_q[LAT-1];

endmodule
