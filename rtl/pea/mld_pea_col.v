// Array column

module mld_pea_col (
    clk,
    rst_n,
    col_act,
    col_wld_valid,
    col_wld_k,
    col_wld_buf,
    col_wld_int,
    col_wld_sel,
    col_wld_cand,
    col_res
);
  parameter ROWS = 32;
  parameter L = 3;
  parameter WIDE = 0;
  parameter [3:0] CAND_USE = 4'b0111;
  parameter [3:0] CAND_MAG = 4'b0000;

  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_pea_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam KW = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam WSIG_W = WIDE ? MLD_WOP_SIG_W : MLD_OP_SIG_W;
  localparam WW = WSIG_W + MLD_EXP_W + 4;
  localparam STAGES = MLD_PEA_WTOP + L * (ROWS - 1);

  input clk;
  input rst_n;
  input [ROWS*MLD_ACT_W-1:0] col_act;
  input col_wld_valid;
  input [KW-1:0] col_wld_k;
  input col_wld_buf;
  input col_wld_int;
  input [MLD_SEL_W-1:0] col_wld_sel;
  input [4*WW-1:0] col_wld_cand;
  output [31:0] col_res;

  // Remap multiplexer
  wire [WW-1:0] cand = col_wld_cand[col_wld_sel*WW+:WW];
  wire cand_use = CAND_USE[col_wld_sel];
  wire cand_mag = CAND_MAG[col_wld_sel];

  // Store INT weights as sign and magnitude, so that the PE negates only the activation.
  wire [WSIG_W-1:0] cand_sig = cand[WSIG_W-1:0];
  wire cand_neg = cand_sig[WSIG_W-1];
  wire [WSIG_W-1:0] cand_mag_int = cand_neg ? -cand_sig : cand_sig;
  wire [WW-1:0] cand_int = {cand[WW-1], 2'b00, cand_neg, cand[WSIG_W+:MLD_EXP_W], cand_mag_int};
  wire [WW-1:0] cand_conv = col_wld_int ? cand_int : cand;

  // Skip the weight of an out-of-range select
  wire [WW-1:0] wld_top = {cand_conv[WW-1] | ~cand_use, cand_conv[WW-2:0]};

  reg [STAGES-1:0] lp_valid_q;
  reg [KW-1:0] lp_k_q[0:STAGES-1];
  reg [STAGES-1:0] lp_buf_q;
  reg [STAGES-1:0] lp_int_q;
  reg [STAGES-1:0] lp_absa_q;
  reg [WW-1:0] lp_weight_q[0:STAGES-1];

  // Load pipeline valid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_valid_q <= {STAGES{1'b0}};
    end else begin
      lp_valid_q <= {lp_valid_q[STAGES-2:0], col_wld_valid};
    end
  end

  // Load pipeline payload
  integer s;
  always @(posedge clk) begin
    lp_k_q[0] <= col_wld_k;
    lp_buf_q[0] <= col_wld_buf;
    lp_int_q[0] <= col_wld_int;
    lp_absa_q[0] <= cand_mag;
    lp_weight_q[0] <= wld_top;
    for (s = 1; s < STAGES; s = s + 1) begin
      lp_k_q[s] <= lp_k_q[s-1];
      lp_buf_q[s] <= lp_buf_q[s-1];
      lp_int_q[s] <= lp_int_q[s-1];
      lp_absa_q[s] <= lp_absa_q[s-1];
      lp_weight_q[s] <= lp_weight_q[s-1];
    end
  end

  wire [ROWS-1:0] pe_cap;
  wire [ROWS-1:0] pe_cap_buf;
  wire [32*(ROWS+1)-1:0] psum;

  assign psum[31:0] = 32'd0;

  // Processing elements, one per row
  genvar j;
  generate
    for (j = 0; j < ROWS; j = j + 1) begin : g_pe
      localparam integer TAP = MLD_PEA_WTOP - 1 + L * j;
      localparam [KW-1:0] ROW_INDEX = j;

      assign pe_cap[j] = lp_valid_q[TAP] && (lp_k_q[TAP] == ROW_INDEX);
      assign pe_cap_buf[j] = lp_buf_q[TAP];

      if (WIDE) begin : g_wide
        mld_pe_wide #(
            .L(L)
        ) u_pe (
            .clk(clk),
            .pe_act(col_act[j*MLD_ACT_W+:MLD_ACT_W]),
            .pe_wld_valid(pe_cap[j]),
            .pe_wld_buf(pe_cap_buf[j]),
            .pe_wld_int(lp_int_q[TAP]),
            .pe_wld_absa(lp_absa_q[TAP]),
            .pe_wld_weight(lp_weight_q[TAP]),
            .pe_psum_in(psum[32*j+:32]),
            .pe_psum_out(psum[32*(j+1)+:32])
        );
      end else begin : g_narrow
        mld_pe_narrow #(
            .L(L)
        ) u_pe (
            .clk(clk),
            .pe_act(col_act[j*MLD_ACT_W+:MLD_ACT_W]),
            .pe_wld_valid(pe_cap[j]),
            .pe_wld_buf(pe_cap_buf[j]),
            .pe_wld_int(lp_int_q[TAP]),
            .pe_wld_absa(lp_absa_q[TAP]),
            .pe_wld_weight(lp_weight_q[TAP]),
            .pe_psum_in(psum[32*j+:32]),
            .pe_psum_out(psum[32*(j+1)+:32])
        );
      end
    end
  endgenerate

  assign col_res = psum[32*ROWS+:32];

endmodule
