// Exact INT8 products through the array

module checksum_top #(
    parameter ROWS  = 2,
    parameter DCOLS = 3,
    parameter MROWS = 2
) (
    input logic clk,
    input logic [MROWS*ROWS*8-1:0] a_in,
    input logic [ROWS*DCOLS*8-1:0] b_in
);

  `include "mld_defs.vh"
  `include "mld_pea_defs.vh"

  localparam PCOLS = DCOLS + 3;
  localparam KW = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam L = 3;
  localparam LAT = mld_pea_lat(ROWS, L);
  localparam NROWS = MROWS + 3;
  localparam WLOAD = 2;
  localparam FIRST_ROW = WLOAD + ROWS;
  localparam LAST_RESULT = FIRST_ROW + NROWS - 1 + LAT;
  localparam CHECK_CYCLE = LAST_RESULT + 1;

  // Reset once, then run one tile on a fixed schedule
  logic [7:0] cycle = 8'd0;
  logic rst_n;

  always_ff @(posedge clk) if (cycle != 8'hff) cycle <= cycle + 8'd1;

  assign rst_n = cycle != 8'd0;

  // Hold one A and one B for the whole trace
  logic [MROWS*ROWS*8-1:0] a_q;
  logic [ROWS*DCOLS*8-1:0] b_q;

  always_ff @(posedge clk) begin
    a_q <= a_in;
    b_q <= b_in;
  end

  always_comb begin
    if (cycle != 8'd0) assume (a_in == a_q && b_in == b_q);
  end

  function automatic logic signed [7:0] a_elem(input int i, input int k);
    return a_in[(i*ROWS+k)*8+:8];
  endfunction

  function automatic logic signed [7:0] b_elem(input int k, input int j);
    return b_in[(k*DCOLS+j)*8+:8];
  endfunction

  // Multiply magnitudes and apply the sign, so that the solver meets the same multipliers
  function automatic logic [31:0] narrow_product(input logic signed [7:0] a,
                                                 input logic signed [7:0] b);
    logic [ 7:0] a_mag;
    logic [ 7:0] b_mag;
    logic [15:0] mag;
    a_mag = a[7] ? 8'(-a) : 8'(a);
    b_mag = b[7] ? 8'(-b) : 8'(b);
    mag   = a_mag * b_mag;
    return (a[7] ^ b[7]) ? -32'(mag) : 32'(mag);
  endfunction

  function automatic logic [31:0] wide_product(input logic signed [7:0] a,
                                               input logic signed [23:0] b);
    logic [ 7:0] a_mag;
    logic [23:0] b_mag;
    logic [31:0] mag;
    a_mag = a[7] ? 8'(-a) : 8'(a);
    b_mag = b[23] ? 24'(-b) : 24'(b);
    mag   = a_mag * b_mag;
    return (a[7] ^ b[23]) ? -mag : mag;
  endfunction

  // Form the digit rows, the weight check row and the checksum weights
  logic signed [15:0] col_sum[ROWS];
  logic signed [7:0] digit0[ROWS];
  logic signed [7:0] digit1[ROWS];
  logic signed [15:0] csum_weight[ROWS];
  logic signed [15:0] mag_weight[ROWS];
  logic signed [7:0] row_act[NROWS][ROWS];

  always_comb begin
    for (int k = 0; k < ROWS; k++) begin
      col_sum[k] = '0;
      for (int i = 0; i < MROWS; i++) col_sum[k] += 16'(a_elem(i, k));
      digit0[k] = col_sum[k][7:0];
      digit1[k] = 8'((col_sum[k] - 16'(digit0[k])) >>> 8);
      csum_weight[k] = '0;
      mag_weight[k] = '0;
      for (int j = 0; j < DCOLS; j++) begin
        csum_weight[k] += 16'(b_elem(k, j));
        mag_weight[k] += (b_elem(k, j) < 0) ? -16'(b_elem(k, j)) : 16'(b_elem(k, j));
      end
      for (int i = 0; i < MROWS; i++) row_act[i][k] = a_elem(i, k);
      row_act[MROWS][k]   = digit0[k];
      row_act[MROWS+1][k] = digit1[k];
      row_act[MROWS+2][k] = 8'sd1;
    end
  end

  // Drive the weight rows, then the skewed activation lanes
  logic feed_wld_valid;
  logic [KW-1:0] feed_wld_k;
  logic [DCOLS*MLD_OP_W-1:0] feed_wld_narrow;
  logic [2*MLD_WOP_W-1:0] feed_wld_wide;
  logic [PCOLS*MLD_SEL_W-1:0] feed_wld_sel;
  logic [ROWS*MLD_ACT_W-1:0] feed_act;
  logic feed_row_valid;

  always_comb begin
    int k;
    feed_wld_valid = cycle >= WLOAD && cycle < WLOAD + ROWS;
    k = feed_wld_valid ? int'(cycle) - WLOAD : 0;
    feed_wld_k = KW'(k);
    feed_wld_narrow = '0;
    for (int j = 0; j < DCOLS; j++) feed_wld_narrow[j*MLD_OP_W+:8] = b_elem(k, j);
    feed_wld_wide = '0;
    feed_wld_wide[0+:24] = 24'(csum_weight[k]);
    feed_wld_wide[MLD_WOP_W+:24] = 24'(mag_weight[k]);
    feed_wld_sel = '0;
    feed_wld_sel[(PCOLS-1)*MLD_SEL_W+:MLD_SEL_W] = MLD_SEL_M1;
    feed_row_valid = cycle >= FIRST_ROW && cycle < FIRST_ROW + NROWS;
    feed_act = '0;
    for (int lane = 0; lane < ROWS; lane++) begin
      int r;
      r = int'(cycle) - FIRST_ROW - L * lane;
      if (r >= 0 && r < NROWS) feed_act[lane*MLD_ACT_W+:8] = row_act[r][lane];
    end
  end

  logic pea_res_valid;
  logic pea_res_valid_dup;
  logic [MLD_RT_W-1:0] pea_res_tag;
  logic [PCOLS*32-1:0] pea_res_data;

  mld_pea #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .L(L)
  ) u_pea (
      .clk(clk),
      .rst_n(rst_n),
      .feed_act(feed_act),
      .feed_row_valid(feed_row_valid),
      .feed_row_tag({MLD_RT_W{1'b0}}),
      .feed_wld_valid(feed_wld_valid),
      .feed_wld_k(feed_wld_k),
      .feed_wld_buf(1'b0),
      .feed_wld_int(1'b1),
      .feed_wld_narrow(feed_wld_narrow),
      .feed_wld_wide(feed_wld_wide),
      .feed_wld_sel(feed_wld_sel),
      .pea_res_valid(pea_res_valid),
      .pea_res_valid_dup(pea_res_valid_dup),
      .pea_res_tag(pea_res_tag),
      .pea_res_data(pea_res_data)
  );

  // Collect the result rows in order
  logic [31:0] result  [NROWS][DCOLS+1];
  logic [ 3:0] results;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      results <= '0;
    end else if (pea_res_valid) begin
      for (int p = 0; p <= DCOLS; p++) result[results][p] <= pea_res_data[p*32+:32];
      results <= results + 4'd1;
    end
  end

  // Expect the exact INT32 sum of products in every data and checksum column
  always_ff @(posedge clk) begin
    if (cycle == CHECK_CYCLE) begin
      assert (results == NROWS);
      for (int r = 0; r < NROWS; r++) begin
        for (int p = 0; p <= DCOLS; p++) begin
          logic [31:0] expected;
          expected = '0;
          for (int k = 0; k < ROWS; k++) begin
            if (p < DCOLS - 1) expected += narrow_product(row_act[r][k], b_elem(k, p));
            else if (p < DCOLS) expected += wide_product(row_act[r][k], 24'(b_elem(k, p)));
            else expected += wide_product(row_act[r][k], 24'(csum_weight[k]));
          end
          assert (result[r][p] == expected);
        end
      end
    end
  end

endmodule
