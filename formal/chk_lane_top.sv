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
      .lane_row_mag_good(1'b1),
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
      .lane_recomb(),
      .lane_magrow()
  );

  // Follow each data row through the lane's adder stages
  logic [3:1] stage_valid;
  logic [8:0] stage_row[1:3];
  logic [31:0] stage_value[1:3];

  wire r0_data = valid_r0 && kind_r0 == MLD_RK_DATA;
  wire r0_end = valid_r0 && end_r0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_valid <= '0;
    else stage_valid <= r0_end ? 3'b000 : {stage_valid[2:1], r0_data};
  end

  always_ff @(posedge clk) begin
    stage_row[1] <= row_r0;
    stage_value[1] <= value_r0;
    for (int i = 2; i <= 3; i++) begin
      stage_row[i] <= stage_row[i-1];
      stage_value[i] <= stage_value[i-1];
    end
  end

  // Tie the wrapper's tile state to its own rules
  // A tile is open at the lane from its first row through the cycle its last row is taken.
  wire lane_open = row_q != 9'd0 || r0_end;
  wire [8:0] data_seen = row_q < rows_q ? row_q : rows_q;
  wire [8:0] lane_rows = row_q == 9'd0 ? rows_q : data_seen;
  wire [31:0] digit_recomb = {digit1_q[23:0], 8'd0} + digit0_q;

  always_comb begin
    if (rst_n) begin
      assert (rows_q >= 9'd1 && rows_q <= 9'(MAX_ROWS));
      assert (ckind_q == MLD_CHK_CK_DIGIT || ckind_q == MLD_CHK_CK_CORNER);
      assert (row_q <= rows_q + 9'd3);
      if (row_q != 9'd0 && row_q <= rows_q) assert (checks_seen_q == 4'd0);
      if (row_q > rows_q)
        assert (4'($countones(checks_seen_q)) == 4'(row_q - rows_q));
      if (r0_end) assert (row_q == 9'd0 && checks_seen_q == 4'hf && row_r0 == rows_q + 9'd3);
      if (valid_r0 && !end_r0) assert (row_q == row_r0 + 9'd1);
      if (valid_r0) assert (r0_data == (row_r0 < rows_q));
      for (int p = 0; p < 4; p++) begin
        if (row_q != 9'd0 && 9'(p) >= data_seen) assert (partial_q[p] == 32'd0);
      end
      if (lane_open && checks_seen_q[1:0] == 2'b11) assert (digit_recomb == data_sum);
    end
  end

  // Tie the lane's partial sums to the wrapper's, allowing for one row of each part in flight
  always_comb begin
    if (rst_n) begin
      assert (u_lane.pending_valid_q == stage_valid);
      for (int i = 1; i <= 3; i++) begin
        if (stage_valid[i]) begin
          assert (u_lane.pending_part_q[i-1] == stage_row[i][1:0]);
          assert (stage_row[i] < rows_q && stage_row[i] < row_q);
          assert (stage_row[i] + 9'(i) + 9'd1 >= row_q);
          if (valid_r0) assert (stage_row[i] < row_r0);
          for (int j = i + 1; j <= 3; j++) begin
            if (stage_valid[j]) assert (stage_row[j] < stage_row[i]);
          end
        end
      end
      if (stage_valid[1]) begin
        assert (u_lane.addend_int_q);
        assert (u_lane.addend_q == stage_value[1]);
        assert (u_lane.operand_q + u_lane.addend_q == partial_q[stage_row[1][1:0]]);
      end
      if (stage_valid[3]) assert (u_lane.running_sum == partial_q[stage_row[3][1:0]]);
      if (!lane_open) assert (u_lane.partial_used_q == 4'd0 && stage_valid == 3'b000);
      for (int p = 0; p < 4; p++) begin
        logic hit;
        logic fresh;
        logic [31:0] value;
        hit = 1'b0;
        fresh = 1'b0;
        value = '0;
        if (r0_data && row_r0[1:0] == 2'(p)) begin
          hit = 1'b1;
          fresh = row_r0 < 9'd4;
          value = value_r0;
        end
        for (int i = 1; i <= 3; i++) begin
          if (stage_valid[i] && stage_row[i][1:0] == 2'(p)) begin
            assert (!hit);
            hit = 1'b1;
            fresh = stage_row[i] < 9'd4;
            value = stage_value[i];
          end
        end
        if (hit && fresh) assert (!u_lane.partial_used_q[p] && partial_q[p] == value);
        if (hit && !fresh)
          assert (u_lane.partial_used_q[p] && u_lane.partial_q[p] + value == partial_q[p]);
        if (!hit && lane_open) begin
          assert (u_lane.partial_used_q[p] == (9'(p) < lane_rows));
          if (u_lane.partial_used_q[p]) assert (u_lane.partial_q[p] == partial_q[p]);
          else assert (partial_q[p] == 32'd0);
        end
      end
    end
  end

  // Tie the lane's check row registers to the rows given
  always_comb begin
    if (rst_n && lane_open) begin
      if (checks_seen_q[0] && !(valid_r0 && kind_r0 == MLD_RK_DIG0))
        assert (u_lane.digit0_q == digit0_q);
      if (checks_seen_q[1] && !(valid_r0 && kind_r0 == MLD_RK_DIG1))
        assert (u_lane.digit1_q == digit1_q);
      if (checks_seen_q[2] && !(valid_r0 && kind_r0 == MLD_RK_WCHK))
        assert (u_lane.wcheck_q == wsum_q);
      if (checks_seen_q[3] && !(valid_r0 && kind_r0 == MLD_RK_WABS))
        assert (u_lane.wabs_check_q == wabs_q);
    end
  end

  // Tie the row register to the wrapper's tile state
  always_comb begin
    if (rst_n && valid_r0) begin
      assert (wsum_r0 == wsum_q && wabs_r0 == wabs_q && ckind_r0 == ckind_q);
      if (kind_r0 == MLD_RK_DIG0) assert (value_r0 == digit0_q);
      if (kind_r0 == MLD_RK_DIG1) assert (value_r0 == digit1_q);
      if (kind_r0 == MLD_RK_WCHK) assert (value_r0 == wsum_q);
      if (kind_r0 == MLD_RK_WABS) assert (value_r0 == wabs_q);
    end
  end

  // Empty the adder stages before the last row of a tile
  always_comb begin
    if (rst_n) begin
      if (r0_end) assert (stage_valid == 3'b000);
      for (int i = 1; i <= 3; i++) begin
        if (row_q > rows_q && 9'(i) < row_q - rows_q) assert (!stage_valid[i]);
      end
    end
  end

  // Expect one result per tile a fixed time after its last row
  logic [RESULT_LAT:1] end_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) end_age <= '0;
    else end_age <= {end_age[RESULT_LAT-1:1], valid_r0 && end_r0};
  end

  // Tie the snapshot and the result pipeline to the tile that ended
  localparam SIDE_W = 6 + MLD_CHK_CK_W + MLD_CHK_KAPPA_W + MLD_CHK_NTERM_W + 32;
  localparam SIDE_VALID = SIDE_W - 1;
  localparam SIDE_INT = SIDE_W - 2;
  localparam SIDE_W_FAIL = SIDE_W - 4;
  localparam SIDE_CK = 32 + MLD_CHK_KAPPA_W + MLD_CHK_NTERM_W;

  wire [31:0] snap_sum = (u_lane.snap_partial_q[0] + u_lane.snap_partial_q[1]) +
      (u_lane.snap_partial_q[2] + u_lane.snap_partial_q[3]);

  always_comb begin
    if (rst_n) begin
      assert (u_lane.take_q == {4{valid_r0 && end_r0}});
      assert (u_lane.snap_valid_q == end_age[1]);
      if (u_lane.snap_valid_q) begin
        assert (u_lane.snap_int_q);
        assert (u_lane.snap_ckind_q == MLD_CHK_CK_DIGIT || u_lane.snap_ckind_q == MLD_CHK_CK_CORNER);
        assert (u_lane.snap_wcheck_q == u_lane.snap_wsum_q);
        assert (u_lane.snap_wabs_check_q == u_lane.snap_wabs_q);
        assert (snap_sum == u_lane.digit_first + u_lane.digit_second);
      end
      for (int i = 1; i <= 4; i++) begin
        assert (u_lane.side_q[i][SIDE_VALID] == end_age[i+1]);
        if (u_lane.side_q[i][SIDE_VALID]) begin
          assert (u_lane.side_q[i][SIDE_INT] && !u_lane.side_q[i][SIDE_W_FAIL]);
          assert (u_lane.side_q[i][SIDE_CK+:2] == MLD_CHK_CK_DIGIT ||
                  u_lane.side_q[i][SIDE_CK+:2] == MLD_CHK_CK_CORNER);
        end
      end
      if (u_lane.side_q[2][SIDE_VALID]) begin
        assert (u_lane.int_c2 && u_lane.digit2_c2 == 32'd0);
        assert (u_lane.pair_low + u_lane.pair_high == u_lane.digit_pair);
      end
      if (u_lane.side_q[4][SIDE_VALID]) assert (u_lane.column_sum == u_lane.recomb);
      for (int i = 1; i <= 5; i++) begin
        assert (u_lane.side_tail_q[i][SIDE_VALID] == end_age[i+5]);
        if (u_lane.side_tail_q[i][SIDE_VALID]) begin
          assert (u_lane.side_tail_q[i][SIDE_INT] && !u_lane.side_tail_q[i][SIDE_W_FAIL]);
          assert (u_lane.side_tail_q[i][SIDE_CK+:2] == MLD_CHK_CK_DIGIT ||
                  u_lane.side_tail_q[i][SIDE_CK+:2] == MLD_CHK_CK_CORNER);
          assert (u_lane.int_equal_tail_q[i]);
        end
      end
      assert (u_lane.u_column_cmp.valid_s1 == end_age[6]);
      assert (u_lane.u_column_cmp.valid_s2 == end_age[7]);
      assert (u_lane.u_column_cmp.valid_s3 == end_age[8]);
      assert (u_lane.u_column_cmp.valid_s4 == end_age[9]);
    end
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
