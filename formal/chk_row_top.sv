// Fault-free INT rows through the row check

module chk_row_top #(
    parameter DCOLS = 3
) (
    input logic clk,
    input logic rst_n,
    input logic row_valid,
    input logic row_int,
    input logic [DCOLS*32-1:0] row_lanes,
    input logic [31:0] row_csum,
    input logic [31:0] row_mag,
    input logic [16:0] kappa,
    input logic [20:0] nterm
);

  formal_reset u_formal_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Give every valid row a checksum lane equal to the sum of its data lanes modulo 2^32
  logic [31:0] lane_sum;

  always_comb begin
    lane_sum = '0;
    for (int j = 0; j < DCOLS; j++) lane_sum += row_lanes[j*32+:32];
  end

  always_comb begin
    if (rst_n && row_valid) assume (row_int && row_csum == lane_sum);
  end

  logic res_valid;
  logic row_res_eval;
  logic row_res_fail;

  mld_chk_row #(
      .DCOLS (DCOLS),
      .SIDE_W(1)
  ) u_row (
      .clk(clk),
      .rst_n(rst_n),
      .row_int_in(row_int),
      .row_lanes_in(row_lanes),
      .row_csum_in(row_csum),
      .row_mag_in(row_mag),
      .row_kappa_in(kappa),
      .row_nterm_in(nterm),
      .row_side_in(row_valid),
      .row_res_side(res_valid),
      .row_res_eval(row_res_eval),
      .row_res_fail(row_res_fail)
  );

  // Pass the row check of every valid row
  always_comb begin
    if (rst_n && res_valid) assert (row_res_eval && !row_res_fail);
  end

  always_ff @(posedge clk) begin
    cover (rst_n && res_valid);
  end

endmodule
