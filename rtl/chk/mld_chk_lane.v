// Column check lane

module mld_chk_lane (
    clk,
    rst_n,
    lane_valid,
    lane_int,
    lane_kind,
    lane_row,
    lane_end,
    lane_take_next,
    lane_value,
    lane_row_mag_good,
    lane_dbe,
    lane_wsum,
    lane_wabs,
    lane_snap_even,
    lane_snap_odd
);
  // The includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_acc_defs.vh"
  `include "mld_chk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input lane_valid;
  input lane_int;
  input [MLD_RK_W-1:0] lane_kind;
  input [MLD_RT_ROW_W-1:0] lane_row;
  input lane_end;
  input [1:0] lane_take_next;
  input [31:0] lane_value;
  input lane_row_mag_good;
  input lane_dbe;
  input [31:0] lane_wsum;
  input [31:0] lane_wabs;
  output [MLD_CHK_SNAP_W-1:0] lane_snap_even;
  output [MLD_CHK_SNAP_W-1:0] lane_snap_odd;
  wire is_data = lane_valid && (lane_kind == MLD_RK_DATA);
  wire value_nonfinite = (lane_value[30:23] == MLD_F32_EXP_MAX);

  // Count a non-finite value only on a row whose magnitude column value is finite and below
  // 2^127. Keep the weight check rows apart, because they also need a good weight magnitude sum.
  wire weight_row = (lane_kind == MLD_RK_WCHK) || (lane_kind == MLD_RK_WABS);
  wire nonfinite_row = value_nonfinite && lane_row_mag_good && !weight_row;
  wire nonfinite_weight = value_nonfinite && lane_row_mag_good && weight_row;

  // Running column sum, four partial sums by row index. Updates still in flight when a tile
  // ends come from a tile without check rows and are dropped.
  reg [31:0] partial_q[0:3];
  wire [1:0] part = lane_row[1:0];

  // Register the row value and the partial sum it adds to, so the adder starts from flops.
  // The update of row i - 4 lands in the cycle row i arrives.
  wire fresh = (lane_row[MLD_RT_ROW_W-1:2] == {(MLD_RT_ROW_W - 2) {1'b0}});
  reg [31:0] operand_q;
  reg [31:0] addend_q;
  reg addend_int_q;
  wire [31:0] running_sum;
  reg [2:0] pending_valid_q;
  reg [1:0] pending_part_q[0:2];

  mld_chk_add u_running (
      .clk    (clk),
      .add_int(addend_int_q),
      .add_a  (operand_q),
      .add_b  (addend_q),
      .add_sum(running_sum)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q   <= 3'b000;
      pending_part_q[0] <= 2'd0;
      pending_part_q[1] <= 2'd0;
      pending_part_q[2] <= 2'd0;
    end else begin
      pending_valid_q   <= (lane_valid && lane_end) ? 3'b000 : {pending_valid_q[1:0], is_data};
      pending_part_q[0] <= part;
      pending_part_q[1] <= pending_part_q[0];
      pending_part_q[2] <= pending_part_q[1];
    end
  end

  always @(posedge clk) begin
    operand_q <= fresh ? 32'd0 : partial_q[part];
    addend_q <= lane_value;
    addend_int_q <= lane_int;
  end

  always @(posedge clk) begin
    if (pending_valid_q[2]) begin
      partial_q[pending_part_q[2]] <= running_sum;
    end
  end

  // A tile with fewer than four data rows leaves some partial sums untouched
  reg [3:0] partial_used_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_used_q <= 4'd0;
    end else if (lane_valid && lane_end) begin
      partial_used_q <= 4'd0;
    end else if (pending_valid_q[2]) begin
      partial_used_q[pending_part_q[2]] <= 1'b1;
    end
  end

  // Exact wide sum for location in INT mode, added from the registered row value. The last
  // data row lands at least two cycles before the tile's last check row.
  reg wide_add_q;
  reg wide_first_q;
  reg [MLD_CHK_WIDE_W-1:0] wide_q;
  wire [MLD_CHK_WIDE_W-1:0] value_wide = {{(MLD_CHK_WIDE_W - 32) {addend_q[31]}}, addend_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wide_add_q   <= 1'b0;
      wide_first_q <= 1'b0;
    end else begin
      wide_add_q   <= is_data;
      wide_first_q <= (lane_row == {MLD_RT_ROW_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (wide_add_q) begin
      wide_q <= (wide_first_q ? {MLD_CHK_WIDE_W{1'b0}} : wide_q) + value_wide;
    end
  end

  // Check row values and sticky flags
  reg [31:0] digit0_q, digit1_q, digit2_q, magrow_q, wcheck_q, wabs_check_q;
  reg nonfinite_row_q;
  reg nonfinite_weight_q;
  reg dbe_q;

  always @(posedge clk) begin
    if (lane_valid) begin
      case (lane_kind)
        MLD_RK_DIG0: digit0_q <= lane_value;
        MLD_RK_DIG1: digit1_q <= lane_value;
        MLD_RK_DIG2: digit2_q <= lane_value;
        MLD_RK_MAG:  magrow_q <= lane_value;
        MLD_RK_WCHK: wcheck_q <= lane_value;
        MLD_RK_WABS: wabs_check_q <= lane_value;
        default:     ;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonfinite_row_q <= 1'b0;
      nonfinite_weight_q <= 1'b0;
      dbe_q <= 1'b0;
    end else if (lane_valid) begin
      nonfinite_row_q <= !lane_end && (nonfinite_row_q || nonfinite_row);
      nonfinite_weight_q <= !lane_end && (nonfinite_weight_q || nonfinite_weight);
      dbe_q <= !lane_end && (dbe_q || lane_dbe);
    end
  end

  // Take a snapshot of a checked tile at its last row, so the next tile can start at once.
  // Checked tiles alternate between two banks, because the walk of one bank still reads it
  // when the next tile ends.
  wire [MLD_CHK_SNAP_W-1:0] snap_bank[0:1];
  genvar bank;
  genvar copy;

  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      // Register the snapshot enable a cycle ahead in four copies, because together they drive
      // about 430 snapshot flops. Each copy is a separate kept register, since the synthesis
      // script keeps only flops whose own net is marked keep.
      wire [3:0] take_q;

      for (copy = 0; copy < 4; copy = copy + 1) begin : g_take
        (* keep = "true" *) reg take_copy_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            take_copy_q <= 1'b0;
          end else begin
            take_copy_q <= lane_take_next[bank];
          end
        end

        assign take_q[copy] = take_copy_q;
      end

      reg [31:0] snap_partial_q[0:3];
      reg [31:0] snap_digit0_q, snap_digit1_q, snap_digit2_q, snap_magrow_q, snap_wcheck_q;
      reg [31:0] snap_wabs_check_q;
      reg [31:0] snap_wsum_q, snap_wabs_q;
      reg [MLD_CHK_WIDE_W-1:0] snap_wide_q;
      reg snap_nonfinite_row_q;
      reg snap_nonfinite_weight_q;
      reg snap_dbe_q;

      // Snapshot the partial sums. The last data row's update is still at the adder output
      // when the tile's last check row arrives, so it is taken from there.
      always @(posedge clk) begin : snapshot_sums
        integer index;
        if (take_q[0]) begin
          for (index = 0; index < 4; index = index + 1) begin
            if (pending_valid_q[2] && (pending_part_q[2] == index[1:0])) begin
              snap_partial_q[index] <= running_sum;
            end else begin
              snap_partial_q[index] <= partial_used_q[index] ? partial_q[index] : 32'd0;
            end
          end
        end
      end

      // Snapshot the check row values
      always @(posedge clk) begin
        if (take_q[1]) begin
          snap_digit0_q <= (lane_kind == MLD_RK_DIG0) ? lane_value : digit0_q;
          snap_digit1_q <= (lane_kind == MLD_RK_DIG1) ? lane_value : digit1_q;
          snap_digit2_q <= (lane_kind == MLD_RK_DIG2) ? lane_value : digit2_q;
          snap_magrow_q <= (lane_kind == MLD_RK_MAG) ? lane_value : magrow_q;
          snap_wcheck_q <= (lane_kind == MLD_RK_WCHK) ? lane_value : wcheck_q;
          snap_wabs_check_q <= (lane_kind == MLD_RK_WABS) ? lane_value : wabs_check_q;
        end
      end

      // Snapshot the weight sums
      always @(posedge clk) begin
        if (take_q[2]) begin
          snap_wsum_q <= lane_wsum;
          snap_wabs_q <= lane_wabs;
        end
      end

      // Snapshot the wide sum and the flags
      always @(posedge clk) begin
        if (take_q[3]) begin
          snap_wide_q <= wide_q;
          snap_nonfinite_row_q <= nonfinite_row_q || nonfinite_row;
          snap_nonfinite_weight_q <= nonfinite_weight_q || nonfinite_weight;
          snap_dbe_q <= dbe_q || lane_dbe;
        end
      end

      assign snap_bank[bank] = {
        snap_dbe_q,
        snap_nonfinite_weight_q,
        snap_nonfinite_row_q,
        snap_wide_q,
        snap_wabs_q,
        snap_wsum_q,
        snap_wabs_check_q,
        snap_wcheck_q,
        snap_magrow_q,
        snap_digit2_q,
        snap_digit1_q,
        snap_digit0_q,
        snap_partial_q[3],
        snap_partial_q[2],
        snap_partial_q[1],
        snap_partial_q[0]
      };
    end
  endgenerate

  assign lane_snap_even = snap_bank[0];
  assign lane_snap_odd  = snap_bank[1];

endmodule
