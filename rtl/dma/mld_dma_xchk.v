// DMA transfer check and queues

module mld_dma_xchk (
    clk,
    rst_n,
    cmd_xf_valid,
    dma_xf_ready,
    cmd_xf,
    cmd_win_base,
    cmd_win_limit,
    refuse_valid,
    refuse_id,
    refuse_tag,
    refuse_dir,
    refuse_code,
    refuse_addr,
    ldq_valid,
    ldq_pop,
    ldq_xf,
    ldq_count,
    stq_valid,
    stq_pop,
    stq_xf,
    stq_count
);
  parameter AW = 40;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_dma_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

  input cmd_xf_valid;
  output dma_xf_ready;
  input [MLD_XF_W-1:0] cmd_xf;
  input [2*AW-1:0] cmd_win_base;
  input [2*AW-1:0] cmd_win_limit;

  output refuse_valid;
  output [MLD_XF_ID_W-1:0] refuse_id;
  output refuse_tag;
  output refuse_dir;
  output [MLD_ERR_W-1:0] refuse_code;
  output [AW-1:0] refuse_addr;

  output ldq_valid;
  input ldq_pop;
  output [MLD_XF_W-1:0] ldq_xf;
  output [1:0] ldq_count;
  output stq_valid;
  input stq_pop;
  output [MLD_XF_W-1:0] stq_xf;
  output [1:0] stq_count;

  reg [2:0] chk_step_q;
  reg [MLD_XF_W-1:0] chk_xf_q;
  reg [31:0] prod_lo_q[0:2];
  reg [31:0] prod_hi_q[0:2];
  reg [47:0] extent_q[0:2];
  reg [48:0] sum01_q;
  reg [48:0] sum2r_q;
  reg [49:0] span_q;
  reg [50:0] end_q;

  wire [15:0] chk_run = chk_xf_q[MLD_XF_RUN_LSB+:16];
  wire [15:0] chk_cnt[0:2];
  wire [31:0] chk_mstr[0:2];
  wire [AW-1:0] chk_mbase = chk_xf_q[MLD_XF_MBASE_LSB+:AW];
  wire chk_tag = chk_xf_q[MLD_XF_TAG];
  wire chk_dir = chk_xf_q[MLD_XF_DIR];

  wire [15:0] chk_span[0:2];
  assign chk_span[0] = chk_cnt[0] - 16'd1;
  assign chk_span[1] = chk_cnt[1] - 16'd1;
  assign chk_span[2] = chk_cnt[2] - 16'd1;
  assign chk_cnt[0]  = chk_xf_q[MLD_XF_CNT0_LSB+:MLD_XF_CNT_W];
  assign chk_cnt[1]  = chk_xf_q[MLD_XF_CNT1_LSB+:MLD_XF_CNT_W];
  assign chk_cnt[2]  = chk_xf_q[MLD_XF_CNT2_LSB+:MLD_XF_CNT_W];
  assign chk_mstr[0] = chk_xf_q[MLD_XF_MSTR0_LSB+:MLD_XF_MSTR_W];
  assign chk_mstr[1] = chk_xf_q[MLD_XF_MSTR1_LSB+:MLD_XF_MSTR_W];
  assign chk_mstr[2] = chk_xf_q[MLD_XF_MSTR2_LSB+:MLD_XF_MSTR_W];

  wire chk_empty = (chk_run[15:2] == 14'd0) || (chk_cnt[0] == 16'd0) || (chk_cnt[1] == 16'd0) || (chk_cnt[2] == 16'd0);
  wire chk_misaligned = (chk_mbase[4:0] != 5'd0) || (chk_mstr[0][4:0] != 5'd0) || (chk_mstr[1][4:0] != 5'd0)
                      || (chk_mstr[2][4:0] != 5'd0) || (chk_xf_q[MLD_XF_SBASE_LSB+:5] != 5'd0)
                      || (chk_xf_q[MLD_XF_SSTR0_LSB+:5] != 5'd0) || (chk_xf_q[MLD_XF_SSTR1_LSB+:5] != 5'd0)
                      || (chk_xf_q[MLD_XF_SSTR2_LSB+:5] != 5'd0) || (chk_run[1:0] != 2'd0);
  wire [AW-1:0] win_base = cmd_win_base[chk_tag*AW+:AW];
  wire [AW-1:0] win_limit = cmd_win_limit[chk_tag*AW+:AW];
  wire chk_outside = (chk_mbase < win_base) || (end_q > {11'd0, win_limit});

  wire chk_last = (chk_step_q == 3'd6);
  wire chk_refuse = !chk_empty && (chk_misaligned || chk_outside);
  wire [MLD_ERR_W-1:0] chk_code = chk_misaligned ? MLD_ERR_ALIGN : MLD_ERR_XF_WINDOW;
  wire ldq_in_ready;
  wire stq_in_ready;
  wire queue_ready = chk_dir ? stq_in_ready : ldq_in_ready;
  reg refuse_valid_q;
  wire chk_finish = chk_last && (chk_refuse ? !refuse_valid_q : queue_ready);

  assign dma_xf_ready = (chk_step_q == 3'd0);

  // Extents take five registered steps: products, halves, pairs, span, end
  integer dim;
  always @(posedge clk) begin
    if (cmd_xf_valid && dma_xf_ready) begin
      chk_xf_q <= cmd_xf;
    end
    for (dim = 0; dim < 3; dim = dim + 1) begin
      prod_lo_q[dim] <= chk_span[dim] * chk_mstr[dim][15:0];
      prod_hi_q[dim] <= chk_span[dim] * chk_mstr[dim][31:16];
      extent_q[dim]  <= {prod_hi_q[dim], 16'd0} + {16'd0, prod_lo_q[dim]};
    end
    sum01_q <= {1'b0, extent_q[0]} + {1'b0, extent_q[1]};
    sum2r_q <= {1'b0, extent_q[2]} + {33'd0, chk_run};
    span_q  <= {1'b0, sum01_q} + {1'b0, sum2r_q};
    end_q   <= {11'd0, chk_mbase} + {1'b0, span_q};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_step_q <= 3'd0;
    end else if (cmd_xf_valid && dma_xf_ready) begin
      chk_step_q <= 3'd1;
    end else if (chk_step_q != 3'd0 && !chk_last) begin
      chk_step_q <= chk_step_q + 3'd1;
    end else if (chk_finish) begin
      chk_step_q <= 3'd0;
    end
  end

  // Hold a refusal until it is reported
  reg [MLD_XF_ID_W-1:0] refuse_id_q;
  reg refuse_tag_q;
  reg refuse_dir_q;
  reg [MLD_ERR_W-1:0] refuse_code_q;
  reg [AW-1:0] refuse_addr_q;
  wire refuse_taken = refuse_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refuse_valid_q <= 1'b0;
      refuse_id_q    <= {MLD_XF_ID_W{1'b0}};
      refuse_tag_q   <= 1'b0;
      refuse_dir_q   <= 1'b0;
      refuse_code_q  <= MLD_ERR_NONE;
      refuse_addr_q  <= {AW{1'b0}};
    end else if (chk_finish && chk_refuse) begin
      refuse_valid_q <= 1'b1;
      refuse_id_q    <= chk_xf_q[MLD_XF_ID_LSB+:MLD_XF_ID_W];
      refuse_tag_q   <= chk_tag;
      refuse_dir_q   <= chk_dir;
      refuse_code_q  <= chk_code;
      refuse_addr_q  <= chk_mbase;
    end else if (refuse_taken) begin
      refuse_valid_q <= 1'b0;
    end
  end

  // Transfer queues

  mld_fifo #(
      .WIDTH(MLD_XF_W),
      .DEPTH(2)
  ) u_ldq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chk_finish && !chk_refuse && !chk_dir),
      .in_ready (ldq_in_ready),
      .in_data  (chk_xf_q),
      .out_valid(ldq_valid),
      .out_ready(ldq_pop),
      .out_data (ldq_xf),
      .count    (ldq_count)
  );

  mld_fifo #(
      .WIDTH(MLD_XF_W),
      .DEPTH(2)
  ) u_stq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chk_finish && !chk_refuse && chk_dir),
      .in_ready (stq_in_ready),
      .in_data  (chk_xf_q),
      .out_valid(stq_valid),
      .out_ready(stq_pop),
      .out_data (stq_xf),
      .count    (stq_count)
  );

  assign refuse_valid = refuse_valid_q;
  assign refuse_id = refuse_id_q;
  assign refuse_tag = refuse_tag_q;
  assign refuse_dir = refuse_dir_q;
  assign refuse_code = refuse_code_q;
  assign refuse_addr = refuse_addr_q;

endmodule
