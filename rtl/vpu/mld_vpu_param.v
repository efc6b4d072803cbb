// Post-processor parameter fetch

module mld_vpu_param (
    clk,
    rst_n,
    par_iss_valid,
    par_iss_slot,
    par_iss_place,
    par_iss_ncols,
    par_iss_base,
    par_iss_need,
    par_iss_fp,
    vpu_rd_req_valid,
    spm_vrd_req_ready,
    vpu_rd_req_addr,
    spm_vrd_rsp_valid,
    spm_vrd_rsp_data,
    spm_vrd_rsp_poison,
    par_ready,
    par_poison,
    par_bias,
    par_scale,
    par_shift,
    vpu_rd_req_valid_dup
);
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_vpu_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPAW = $clog2(SPM_KIB * 1024);
  localparam JOB_W = MLD_SLOT_W + 5 + MLD_TC_NCOLS_W + SPAW + 2;
  localparam RSP_W = MLD_SLOT_W + 5 + MLD_TC_NCOLS_W + 5;
  localparam RSP_DEPTH = 16;
  localparam PAR_BUS = MLD_SLOTS * DCOLS * 32;
  localparam SHIFT_BUS = MLD_SLOTS * DCOLS * 6;

  input clk;
  input rst_n;
  input par_iss_valid;
  input [MLD_SLOT_W-1:0] par_iss_slot;
  input [4:0] par_iss_place;
  input [MLD_TC_NCOLS_W-1:0] par_iss_ncols;
  input [SPAW-1:0] par_iss_base;
  input par_iss_need;
  input par_iss_fp;
  output vpu_rd_req_valid;
  input spm_vrd_req_ready;
  output [SPAW-1:0] vpu_rd_req_addr;
  input spm_vrd_rsp_valid;
  input [511:0] spm_vrd_rsp_data;
  input [15:0] spm_vrd_rsp_poison;
  output [MLD_SLOTS-1:0] par_ready;
  output [MLD_SLOTS-1:0] par_poison;
  output [PAR_BUS-1:0] par_bias;
  output [PAR_BUS-1:0] par_scale;
  output [SHIFT_BUS-1:0] par_shift;
  output vpu_rd_req_valid_dup;

  // Queue fetch jobs in issue order
  wire job_valid;
  wire job_ready;
  wire [JOB_W-1:0] job_data;
  wire [JOB_W-1:0] job_in = {
    par_iss_fp,
    mld_vpu_two_blocks(par_iss_place, par_iss_ncols),
    par_iss_base,
    par_iss_ncols,
    par_iss_place,
    par_iss_slot
  };
  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy and a full queue are not needed, one job per slot at most
  wire job_in_ready;
  wire [$clog2(MLD_SLOTS+1)-1:0] job_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mld_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(MLD_SLOTS)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(par_iss_valid && par_iss_need),
      .in_ready(job_in_ready),
      .in_data(job_in),
      .out_valid(job_valid),
      .out_ready(job_ready),
      .out_data(job_data),
      .count(job_count)
  );

  wire [MLD_SLOT_W-1:0] job_slot = job_data[0+:MLD_SLOT_W];
  wire [4:0] job_place = job_data[MLD_SLOT_W+:5];
  wire [MLD_TC_NCOLS_W-1:0] job_ncols = job_data[MLD_SLOT_W+5+:MLD_TC_NCOLS_W];
  wire [SPAW-1:0] job_base = job_data[MLD_SLOT_W+5+MLD_TC_NCOLS_W+:SPAW];
  wire job_two = job_data[JOB_W-2];
  wire job_fp = job_data[JOB_W-1];

  // Walk group, vector and half of the current job
  reg grp_q;
  reg [1:0] vec_q;
  reg half_q;
  wire rsp_room;
  wire last_vec = job_fp ? (vec_q == 2'd1) : (vec_q == 2'd2);
  wire last_req = half_q && last_vec && (grp_q == job_two);
  wire req_fire = job_valid && rsp_room && spm_vrd_req_ready;
  assign job_ready = req_fire && last_req;

  wire [SPAW-1:0] grp_off = grp_q ? MLD_VPU_PGROUP_BYTES[SPAW-1:0] : {SPAW{1'b0}};
  wire [SPAW-1:0] vec_off = {{(SPAW - 2) {1'b0}}, vec_q} << 7;
  wire [SPAW-1:0] half_off = half_q ? MLD_VPU_PORT_BYTES[SPAW-1:0] : {SPAW{1'b0}};

  assign vpu_rd_req_valid = job_valid && rsp_room;
  assign vpu_rd_req_addr  = job_base + grp_off + vec_off + half_off;

  // Duplicate request valid for mld_saf
  (* keep *)
  wire rd_req_valid_dup_n = !job_valid || !rsp_room;
  assign vpu_rd_req_valid_dup = !rd_req_valid_dup_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_q  <= 1'b0;
      vec_q  <= 2'd0;
      half_q <= 1'b0;
    end else if (req_fire) begin
      half_q <= !half_q;
      if (half_q) begin
        if (last_vec) begin
          vec_q <= 2'd0;
          grp_q <= last_req ? 1'b0 : !grp_q;
        end else begin
          vec_q <= vec_q + 2'd1;
        end
      end
    end
  end

  // Remember what each outstanding read is for
  wire rsp_valid;
  wire [RSP_W-1:0] rsp_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // The full flag alone limits outstanding reads
  wire [$clog2(RSP_DEPTH+1)-1:0] rsp_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rsp_in_ready;
  assign rsp_room = rsp_in_ready;

  mld_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(RSP_DEPTH)
  ) u_rsp (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(req_fire),
      .in_ready(rsp_in_ready),
      .in_data({last_req, half_q, vec_q, grp_q, job_ncols, job_place, job_slot}),
      .out_valid(rsp_valid),
      .out_ready(spm_vrd_rsp_valid),
      .out_data(rsp_data),
      .count(rsp_count)
  );

  wire [MLD_SLOT_W-1:0] rsp_slot = rsp_data[0+:MLD_SLOT_W];
  wire [4:0] rsp_place = rsp_data[MLD_SLOT_W+:5];
  wire [MLD_TC_NCOLS_W-1:0] rsp_ncols = rsp_data[MLD_SLOT_W+5+:MLD_TC_NCOLS_W];
  wire rsp_grp = rsp_data[MLD_SLOT_W+5+MLD_TC_NCOLS_W];
  wire [1:0] rsp_vec = rsp_data[MLD_SLOT_W+5+MLD_TC_NCOLS_W+1+:2];
  wire rsp_half = rsp_data[RSP_W-2];
  wire rsp_last = rsp_data[RSP_W-1];
  wire rsp_take = spm_vrd_rsp_valid && rsp_valid;

  // Scatter each response word to the lane whose block position it holds
  reg [31:0] bias_q[0:MLD_SLOTS*DCOLS-1];
  reg [31:0] scale_q[0:MLD_SLOTS*DCOLS-1];
  reg [5:0] shift_q[0:MLD_SLOTS*DCOLS-1];
  reg [MLD_SLOTS-1:0] ready_q;
  reg [MLD_SLOTS-1:0] poison_q;
  reg rsp_bad;
  integer j;
  wire [DCOLS-1:0] lane_hit;
  wire [DCOLS-1:0] lane_bad;

  genvar g;
  generate
    for (g = 0; g < DCOLS; g = g + 1) begin : g_scatter
      wire [ 5:0] place = {1'b0, rsp_place} + g[5:0];
      wire [31:0] word = spm_vrd_rsp_data[place[3:0]*32+:32];
      assign lane_hit[g] = rsp_take && (place[5:4] == {rsp_grp, rsp_half});
      assign lane_bad[g] = lane_hit[g] && spm_vrd_rsp_poison[place[3:0]] && (g < rsp_ncols);

      always @(posedge clk) begin
        if (lane_hit[g] && (rsp_vec == 2'd0)) begin
          bias_q[rsp_slot*DCOLS+g] <= word;
        end
        if (lane_hit[g] && (rsp_vec == 2'd1)) begin
          scale_q[rsp_slot*DCOLS+g] <= word;
        end
        if (lane_hit[g] && (rsp_vec == 2'd2)) begin
          shift_q[rsp_slot*DCOLS+g] <= word[5:0];
        end
      end
    end
  endgenerate

  always @* begin
    rsp_bad = 1'b0;
    for (j = 0; j < DCOLS; j = j + 1) begin
      rsp_bad = rsp_bad | lane_bad[j];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q  <= {MLD_SLOTS{1'b0}};
      poison_q <= {MLD_SLOTS{1'b0}};
    end else begin
      if (rsp_take && rsp_last) begin
        ready_q[rsp_slot] <= 1'b1;
      end
      if (rsp_take && rsp_bad) begin
        poison_q[rsp_slot] <= 1'b1;
      end
      if (par_iss_valid) begin
        ready_q[par_iss_slot]  <= !par_iss_need;
        poison_q[par_iss_slot] <= 1'b0;
      end
    end
  end

  generate
    for (g = 0; g < MLD_SLOTS * DCOLS; g = g + 1) begin : g_out
      assign par_bias[g*32+:32]  = bias_q[g];
      assign par_scale[g*32+:32] = scale_q[g];
      assign par_shift[g*6+:6]   = shift_q[g];
    end
  endgenerate

  assign par_ready  = ready_q;
  assign par_poison = poison_q;

endmodule
