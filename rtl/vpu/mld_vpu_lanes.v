// Post-processor lanes

module mld_vpu_lanes (
    clk,
    rst_n,
    ln_go,
    ln_win_go,
    ln_pool,
    ln_pool_intm,
    ln_check_lane,
    ln_ib_data,
    ln_bias,
    ln_scale,
    ln_shift,
    ln_intm,
    ln_ofmt,
    ln_relu,
    ln_clip,
    ln_zp,
    ln_clo,
    ln_chi,
    ln_res_en,
    ln_res,
    ln_win_fire,
    ln_win_first,
    ln_win_last,
    ln_win_fp,
    ln_win_op,
    ln_win_kind,
    ln_win_pick,
    ln_win_data,
    ln_pool_tap,
    ln_pool_weight,
    ln_weights,
    ln_wc_part,
    ln_wc_fp,
    ln_wc_fresh,
    ln_wc_write,
    ln_wc_tapsum,
    ln_wc_load_right,
    ln_wc_load_mag,
    ln_wc_load_ones,
    ln_wc_snap,
    ln_wc_unused,
    ln_wc_shift,
    ln_out_valid,
    ln_result,
    ln_mac_valid,
    ln_mac_sum,
    ln_wc_head_part,
    ln_wc_head_right,
    ln_wc_head_mag,
    ln_wc_head_ones,
    ln_wc_head_nf
);
  parameter DCOLS = 32;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_vpu_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DATA_W = DCOLS * 32;
  localparam LANE_LOG = $clog2(DCOLS);

  input clk;
  input rst_n;
  input ln_go;
  input ln_win_go;
  input ln_pool;
  input ln_pool_intm;
  input [LANE_LOG-1:0] ln_check_lane;
  input [DATA_W-1:0] ln_ib_data;
  input [DATA_W-1:0] ln_bias;
  input [DATA_W-1:0] ln_scale;
  input [DCOLS*6-1:0] ln_shift;
  input ln_intm;
  input [2:0] ln_ofmt;
  input ln_relu;
  input ln_clip;
  input [7:0] ln_zp;
  input [7:0] ln_clo;
  input [7:0] ln_chi;
  input ln_res_en;
  input [DATA_W-1:0] ln_res;
  input ln_win_fire;
  input ln_win_first;
  input ln_win_last;
  input ln_win_fp;
  input [MLD_VPU_WOP_W-1:0] ln_win_op;
  input [MLD_WK_W-1:0] ln_win_kind;
  input [LANE_LOG-1:0] ln_win_pick;
  input [DCOLS*MLD_WOP_W-1:0] ln_win_data;
  input ln_pool_tap;
  input [MLD_OP_W-1:0] ln_pool_weight;
  input [DCOLS*MLD_OP_W-1:0] ln_weights;
  input [1:0] ln_wc_part;
  input ln_wc_fp;
  input [3:0] ln_wc_fresh;
  input [3:0] ln_wc_write;
  input [DCOLS*32-1:0] ln_wc_tapsum;
  input ln_wc_load_right;
  input ln_wc_load_mag;
  input ln_wc_load_ones;
  input ln_wc_snap;
  input [3:0] ln_wc_unused;
  input ln_wc_shift;
  output [DCOLS:0] ln_out_valid;
  output [(DCOLS+1)*32-1:0] ln_result;
  output [DCOLS:0] ln_mac_valid;
  output [(DCOLS+1)*32-1:0] ln_mac_sum;
  output [127:0] ln_wc_head_part;
  output [31:0] ln_wc_head_right;
  output [31:0] ln_wc_head_mag;
  output ln_wc_head_ones;
  output ln_wc_head_nf;

  wire [(DCOLS+1)*32-1:0] mac_scale;
  /* verilator lint_off UNUSEDSIGNAL */
  // The rotating check lane has no window check
  wire [DCOLS:0] mac_nonfinite;
  /* verilator lint_on UNUSEDSIGNAL */

  // Chain of the window checks toward lane 0, one entry past the last lane
  wire [(DCOLS+1)*128-1:0] chain_part;
  wire [(DCOLS+1)*32-1:0] chain_right;
  wire [(DCOLS+1)*32-1:0] chain_mag;
  wire [DCOLS:0] chain_ones;
  wire [DCOLS:0] chain_nf;

  assign chain_part[DCOLS*128+:128] = 128'd0;
  assign chain_right[DCOLS*32+:32] = 32'd0;
  assign chain_mag[DCOLS*32+:32] = 32'd0;
  assign chain_ones[DCOLS] = 1'b0;
  assign chain_nf[DCOLS] = 1'b0;
  assign ln_wc_head_part = chain_part[127:0];
  assign ln_wc_head_right = chain_right[31:0];
  assign ln_wc_head_mag = chain_mag[31:0];
  assign ln_wc_head_ones = chain_ones[0];
  assign ln_wc_head_nf = chain_nf[0];

  // Main lanes and the rotating check lane, each with its window MAC
  genvar g;
  generate
    for (g = 0; g <= DCOLS; g = g + 1) begin : g_lane
      wire [LANE_LOG-1:0] pick = (g == DCOLS) ? ln_check_lane : g[LANE_LOG-1:0];
      wire [LANE_LOG-1:0] source = (g == DCOLS) ? ln_win_pick : g[LANE_LOG-1:0];
      wire is_abs = (ln_win_kind == MLD_WK_WABS);
      wire [31:0] epi_acc = ln_win_go ? ln_mac_sum[g*32+:32] : ln_ib_data[pick*32+:32];
      wire [31:0] epi_bias = ln_pool ? (ln_pool_intm ? 32'd0 : MLD_VPU_F32_NEG_ZERO) : ln_bias[pick*32+:32];
      wire [31:0] epi_scale = ln_pool ? (ln_pool_intm ? 32'd1 : mac_scale[g*32+:32]) : ln_scale[pick*32+:32];

      mld_vpu_wmac u_wmac (
          .clk(clk),
          .rst_n(rst_n),
          .wm_valid(ln_win_fire),
          .wm_first(ln_win_first),
          .wm_last(ln_win_last),
          .wm_fp(ln_win_fp),
          .wm_op(ln_win_op),
          .wm_abs(is_abs),
          .wm_x(ln_win_data[source*MLD_WOP_W+:MLD_WOP_W]),
          .wm_w(ln_pool_tap ? ln_pool_weight : ln_weights[source*MLD_OP_W+:MLD_OP_W]),
          .wm_out_valid(ln_mac_valid[g]),
          .wm_sum(ln_mac_sum[g*32+:32]),
          .wm_scale(mac_scale[g*32+:32]),
          .wm_nonfinite(mac_nonfinite[g])
      );

      mld_vpu_lane u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .lane_valid(ln_go),
          .lane_intm(ln_intm),
          .lane_ofmt(ln_ofmt),
          .lane_relu(ln_relu && !ln_pool),
          .lane_clip(ln_clip && !ln_pool),
          .lane_zp(ln_pool ? 8'd0 : ln_zp),
          .lane_clo(ln_clo),
          .lane_chi(ln_chi),
          .lane_acc(epi_acc),
          .lane_bias(epi_bias),
          .lane_scale(epi_scale),
          .lane_shift(ln_pool ? 6'd0 : ln_shift[pick*6+:6]),
          .lane_res_en(ln_res_en),
          .lane_res(ln_res[pick*32+:32]),
          .lane_out_valid(ln_out_valid[g]),
          .lane_out(ln_result[g*32+:32])
      );

      if (g < DCOLS) begin : g_check
        mld_vpu_wchk u_wchk (
            .clk(clk),
            .rst_n(rst_n),
            .wc_fp(ln_wc_fp),
            .wc_part(ln_wc_part),
            .wc_fresh(ln_wc_fresh),
            .wc_write(ln_wc_write),
            .wc_value(ln_mac_sum[g*32+:32]),
            .wc_nonfinite(mac_nonfinite[g]),
            .wc_tapsum(ln_wc_tapsum[g*32+:32]),
            .wc_load_right(ln_wc_load_right),
            .wc_load_mag(ln_wc_load_mag),
            .wc_load_ones(ln_wc_load_ones),
            .wc_snap(ln_wc_snap),
            .wc_unused(ln_wc_unused),
            .wc_shift(ln_wc_shift),
            .wc_next_part(chain_part[(g+1)*128+:128]),
            .wc_next_right(chain_right[(g+1)*32+:32]),
            .wc_next_mag(chain_mag[(g+1)*32+:32]),
            .wc_next_ones(chain_ones[g+1]),
            .wc_next_nf(chain_nf[g+1]),
            .wc_chain_part(chain_part[g*128+:128]),
            .wc_chain_right(chain_right[g*32+:32]),
            .wc_chain_mag(chain_mag[g*32+:32]),
            .wc_chain_ones(chain_ones[g]),
            .wc_chain_nf(chain_nf[g])
        );
      end
    end
  endgenerate

endmodule
