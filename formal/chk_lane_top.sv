// Fault-free INT tiles through one checker lane

module chk_lane_top #(
    parameter MAX_ROWS = 8,
    parameter RESULT_LAT = 10
) (
    input logic clk,
    input logic rst_n,
    input logic fin_valid,
    input logic [31:0] fin_value,
    input logic [2:0] fin_check_kind,
    input logic [8:0] tile_rows,
    input logic [1:0] tile_ckind,
    input logic [31:0] tile_wsum,
    input logic [31:0] tile_wabs,
    input logic fin_dbe,
    input logic [16:0] kappa,
    input logic [20:0] nterm
);

  `include "mld_defs.vh"
  `include "mld_chk_defs.vh"

  formal_reset u_formal_reset (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Number the rows of each tile in order, data rows first
  logic [8:0] row_q;
  logic [8:0] rows_q;
  logic [1:0] ckind_q;
  logic [31:0] wsum_q;
  logic [31:0] wabs_q;
  logic [31:0] partial_q[4];
  logic [31:0] digit0_q;
  logic [31:0] digit1_q;
  logic [3:0] checks_seen_q;

  wire first_row = row_q == 9'd0;
  wire [8:0] rows = first_row ? tile_rows : rows_q;
  wire [1:0] ckind = first_row ? tile_ckind : ckind_q;
  wire [31:0] wsum = first_row ? tile_wsum : wsum_q;
  wire [31:0] wabs = first_row ? tile_wabs : wabs_q;
  wire [3:0] checks_seen = first_row ? 4'd0 : checks_seen_q;
  wire [8:0] end_row = rows + 9'd3;

  // Sum the data rows in four partial sums by row index, paired as in the lane
  wire [31:0] data_sum = (partial_q[0] + partial_q[1]) + (partial_q[2] + partial_q[3]);
  wire fin_data = row_q < rows;
  wire [2:0] fin_kind = fin_data ? MLD_RK_DATA : fin_check_kind;
  wire fin_end = fin_valid && row_q == end_row;

  // Keep every tile's shape and check kinds legal
  always_comb begin
    if (rst_n && first_row) begin
      assume (tile_rows >= 9'd1 && tile_rows <= 9'(MAX_ROWS));
      assume (tile_ckind != MLD_CHK_CK_NONE && tile_ckind != 2'd3);
    end
  end

  // Give each check row once, in any order, with the values of a fault-free tile
  // The digit rows hold any pair whose recombination matches the data rows modulo 2^32, so
  // every tile of exact INT8 products is among the cases.
  always_comb begin
    if (rst_n && fin_valid && !fin_data) begin
      assume (fin_check_kind == MLD_RK_DIG0 || fin_check_kind == MLD_RK_DIG1 ||
              fin_check_kind == MLD_RK_WCHK || fin_check_kind == MLD_RK_WABS);
      case (fin_check_kind)
        MLD_RK_DIG0: begin
          assume (!checks_seen[0]);
          if (checks_seen[1]) assume ({digit1_q[23:0], 8'd0} + fin_value == data_sum);
        end
        MLD_RK_DIG1: begin
          assume (!checks_seen[1]);
          if (checks_seen[0]) assume ({fin_value[23:0], 8'd0} + digit0_q == data_sum);
        end
        MLD_RK_WCHK: assume (!checks_seen[2] && fin_value == wsum);
        MLD_RK_WABS: assume (!checks_seen[3] && fin_value == wabs);
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= '0;
      rows_q <= 9'd1;
      ckind_q <= MLD_CHK_CK_DIGIT;
      wsum_q <= '0;
      wabs_q <= '0;
      for (int p = 0; p < 4; p++) partial_q[p] <= '0;
      digit0_q <= '0;
      digit1_q <= '0;
      checks_seen_q <= '0;
    end else if (fin_valid) begin
      row_q <= fin_end ? 9'd0 : row_q + 9'd1;
      rows_q <= rows;
      ckind_q <= ckind;
      wsum_q <= wsum;
      wabs_q <= wabs;
      for (int p = 0; p < 4; p++) begin
        if (first_row) partial_q[p] <= '0;
      end
      if (fin_data)
        partial_q[row_q[1:0]] <= (first_row ? 32'd0 : partial_q[row_q[1:0]]) + fin_value;
      checks_seen_q <= checks_seen;
      case (fin_kind)
        MLD_RK_DIG0: begin
          digit0_q <= fin_value;
          checks_seen_q <= checks_seen | 4'b0001;
        end
        MLD_RK_DIG1: begin
          digit1_q <= fin_value;
          checks_seen_q <= checks_seen | 4'b0010;
        end
        MLD_RK_WCHK: checks_seen_q <= checks_seen | 4'b0100;
        MLD_RK_WABS: checks_seen_q <= checks_seen | 4'b1000;
        default: ;
      endcase
    end
  end

  // Register the row into the lane as mld_chk does
  logic valid_r0;
  logic end_r0;
  logic [2:0] kind_r0;
  logic [8:0] row_r0;
  logic [31:0] value_r0;
  logic dbe_r0;
  logic [1:0] ckind_r0;
  logic [31:0] wsum_r0;
  logic [31:0] wabs_r0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r0 <= 1'b0;
      end_r0 <= 1'b0;
    end else begin
      valid_r0 <= fin_valid;
      end_r0 <= fin_end;
    end
  end

  always_ff @(posedge clk) begin
    kind_r0 <= fin_kind;
    row_r0 <= row_q;
    value_r0 <= fin_value;
    dbe_r0 <= fin_dbe;
    if (fin_valid) begin
      ckind_r0 <= ckind;
      wsum_r0 <= wsum;
      wabs_r0 <= wabs;
    end
  end

  logic lane_res_valid;
  logic lane_col_eval;
  logic lane_col_fail;
  logic lane_w_eval;
  logic lane_w_fail;

  mld_chk_lane u_lane (
      .clk(clk),
      .rst_n(rst_n),
      .lane_valid(valid_r0),
      .lane_int(1'b1),
      .lane_kind(kind_r0),
      .lane_row(row_r0),
      .lane_end(end_r0),
      .lane_end_next(fin_end),
      .lane_value(value_r0),
      .lane_dbe(dbe_r0),
      .lane_ckind(ckind_r0),
      .lane_wsum(wsum_r0),
      .lane_wabs(wabs_r0),
      .lane_kappa(kappa),
      .lane_nterm(nterm),
      .lane_res_valid(lane_res_valid),
      .lane_col_eval(lane_col_eval),
      .lane_col_fail(lane_col_fail),
      .lane_w_eval(lane_w_eval),
      .lane_w_fail(lane_w_fail),
      .lane_wide_fail(),
      .lane_nonfinite(),
      .lane_dbe_seen(),
      .lane_mag_small(),
      .lane_recomb(),
      .lane_magrow()
  );

  // Expect one result per tile a fixed time after its last row
  logic [RESULT_LAT:1] end_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) end_age <= '0;
    else end_age <= {end_age[RESULT_LAT-1:1], valid_r0 && end_r0};
  end

  // Pass the column and both weight checks of every tile
  always_comb begin
    if (rst_n) begin
      assert (lane_res_valid == end_age[RESULT_LAT]);
      if (lane_res_valid) begin
        assert (lane_col_eval && !lane_col_fail);
        assert (lane_w_eval && !lane_w_fail);
      end
    end
  end

  // Show the result of a second tile
  logic [1:0] results;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) results <= '0;
    else if (lane_res_valid && results != 2'd3) results <= results + 2'd1;
  end

  always_ff @(posedge clk) begin
    cover (rst_n && lane_res_valid && results == 2'd1);
  end

endmodule
