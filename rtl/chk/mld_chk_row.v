// Row check, sum of the data lanes against the checksum lane

module mld_chk_row (
    clk,
    rst_n,
    row_int_in,
    row_lanes_in,
    row_csum_in,
    row_mag_in,
    row_kappa_in,
    row_nterm_in,
    row_side_in,
    row_res_side,
    row_res_eval,
    row_res_fail
);
  parameter DCOLS = 32;
  parameter SIDE_W = 8;

  // The includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_chk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CHAIN = (DCOLS + 3) / 4;
  localparam SUM_LAT = 2 * CHAIN + 4;

  input clk;
  input rst_n;
  input row_int_in;
  input [DCOLS*32-1:0] row_lanes_in;
  input [31:0] row_csum_in;
  input [31:0] row_mag_in;
  input [MLD_CHK_KAPPA_W-1:0] row_kappa_in;
  input [MLD_CHK_NTERM_W-1:0] row_nterm_in;
  input [SIDE_W-1:0] row_side_in;
  output [SIDE_W-1:0] row_res_side;
  output row_res_eval;
  output row_res_fail;

  // Register the gathered lanes before the first adder
  reg row_int;
  reg [DCOLS*32-1:0] row_lanes;
  reg [31:0] row_csum;
  reg [31:0] row_mag;
  reg [MLD_CHK_KAPPA_W-1:0] row_kappa;
  reg [MLD_CHK_NTERM_W-1:0] row_nterm;
  reg [SIDE_W-1:0] row_side;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_side <= {SIDE_W{1'b0}};
    end else begin
      row_side <= row_side_in;
    end
  end

  always @(posedge clk) begin
    row_int   <= row_int_in;
    row_lanes <= row_lanes_in;
    row_csum  <= row_csum_in;
    row_mag   <= row_mag_in;
    row_kappa <= row_kappa_in;
    row_nterm <= row_nterm_in;
  end

  genvar chain;
  genvar stage;

  // Mode beside the chain
  reg int_q[1:SUM_LAT];
  always @(posedge clk) begin : mode_delay
    integer stage_index;
    int_q[1] <= row_int;
    for (stage_index = 2; stage_index <= SUM_LAT; stage_index = stage_index + 1) begin
      int_q[stage_index] <= int_q[stage_index-1];
    end
  end

  // Four chains, lane j joins chain j mod 4 at step j / 4
  wire [31:0] chain_sum[0:3][0:CHAIN];

  generate
    for (chain = 0; chain < 4; chain = chain + 1) begin : g_chain
      assign chain_sum[chain][0] = 32'd0;

      for (stage = 0; stage < CHAIN; stage = stage + 1) begin : g_step
        localparam integer LANE = chain + 4 * stage;
        wire [31:0] lane_value;

        if (LANE >= DCOLS) begin : g_empty
          assign lane_value = 32'd0;
        end else if (stage == 0) begin : g_now
          assign lane_value = row_lanes[LANE*32+:32];
        end else begin : g_delay
          reg [31:0] delay_q[1:2*stage];
          always @(posedge clk) begin : value_delay
            integer stage_index;
            delay_q[1] <= row_lanes[LANE*32+:32];
            for (stage_index = 2; stage_index <= 2 * stage; stage_index = stage_index + 1) begin
              delay_q[stage_index] <= delay_q[stage_index-1];
            end
          end
          assign lane_value = delay_q[2*stage];
        end

        mld_chk_add u_add (
            .clk    (clk),
            .add_int((stage == 0) ? row_int : int_q[2*stage]),
            .add_a  (chain_sum[chain][stage]),
            .add_b  (lane_value),
            .add_sum(chain_sum[chain][stage+1])
        );
      end
    end
  endgenerate

  // Combine as (S0 + S1) + (S2 + S3)
  wire [31:0] pair_low, pair_high, row_sum;

  mld_chk_add u_pair_low (
      .clk    (clk),
      .add_int(int_q[2*CHAIN]),
      .add_a  (chain_sum[0][CHAIN]),
      .add_b  (chain_sum[1][CHAIN]),
      .add_sum(pair_low)
  );

  mld_chk_add u_pair_high (
      .clk    (clk),
      .add_int(int_q[2*CHAIN]),
      .add_a  (chain_sum[2][CHAIN]),
      .add_b  (chain_sum[3][CHAIN]),
      .add_sum(pair_high)
  );

  mld_chk_add u_total (
      .clk    (clk),
      .add_int(int_q[2*CHAIN+2]),
      .add_a  (pair_low),
      .add_b  (pair_high),
      .add_sum(row_sum)
  );

  // Delay the checksum, magnitude and sideband to the sum
  localparam CARRY_W = SIDE_W + 64 + MLD_CHK_KAPPA_W + MLD_CHK_NTERM_W;
  reg [CARRY_W-1:0] carry_q[1:SUM_LAT];

  always @(posedge clk or negedge rst_n) begin : carry_delay
    integer stage_index;
    if (!rst_n) begin
      for (stage_index = 1; stage_index <= SUM_LAT; stage_index = stage_index + 1) begin
        carry_q[stage_index] <= {CARRY_W{1'b0}};
      end
    end else begin
      carry_q[1] <= {row_side, row_csum, row_mag, row_kappa, row_nterm};
      for (stage_index = 2; stage_index <= SUM_LAT; stage_index = stage_index + 1) begin
        carry_q[stage_index] <= carry_q[stage_index-1];
      end
    end
  end

  wire [CARRY_W-1:0] carry_sum = carry_q[SUM_LAT];
  wire [31:0] csum_at_sum = carry_sum[32+MLD_CHK_KAPPA_W+MLD_CHK_NTERM_W+:32];
  wire [31:0] mag_at_sum = carry_sum[MLD_CHK_KAPPA_W+MLD_CHK_NTERM_W+:32];

  // Compare
  wire cmp_eval, cmp_pass;
  /* verilator lint_off UNUSEDSIGNAL */
  wire cmp_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  mld_chk_cmp u_cmp (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmp_valid    (1'b1),
      .cmp_x        (row_sum),
      .cmp_y        (csum_at_sum),
      .cmp_mag      (mag_at_sum),
      .cmp_kappa    (carry_sum[MLD_CHK_NTERM_W+:MLD_CHK_KAPPA_W]),
      .cmp_nterm    (carry_sum[0+:MLD_CHK_NTERM_W]),
      .cmp_onesided (1'b0),
      .cmp_res_valid(cmp_valid),
      .cmp_eval     (cmp_eval),
      .cmp_pass     (cmp_pass)
  );

  localparam TAIL = MLD_CHK_CMP_LAT;
  reg [SIDE_W-1:0] side_tail_q[1:TAIL];
  reg [TAIL:1] int_tail_q;
  reg [TAIL:1] equal_tail_q;

  always @(posedge clk or negedge rst_n) begin : side_tail
    integer stage_index;
    if (!rst_n) begin
      for (stage_index = 1; stage_index <= TAIL; stage_index = stage_index + 1) begin
        side_tail_q[stage_index] <= {SIDE_W{1'b0}};
      end
    end else begin
      side_tail_q[1] <= carry_sum[CARRY_W-1-:SIDE_W];
      for (stage_index = 2; stage_index <= TAIL; stage_index = stage_index + 1) begin
        side_tail_q[stage_index] <= side_tail_q[stage_index-1];
      end
    end
  end

  always @(posedge clk) begin
    int_tail_q   <= {int_tail_q[TAIL-1:1], int_q[SUM_LAT]};
    equal_tail_q <= {equal_tail_q[TAIL-1:1], row_sum == csum_at_sum};
  end

  assign row_res_side = side_tail_q[TAIL];
  assign row_res_eval = int_tail_q[TAIL] || cmp_eval;
  assign row_res_fail = int_tail_q[TAIL] ? !equal_tail_q[TAIL] : (cmp_eval && !cmp_pass);

endmodule
