// Post-processor read port

module mld_vpu_rd (
    clk,
    rst_n,
    par_req_valid,
    par_req_ready,
    par_req_addr,
    par_req_valid_dup,
    par_rsp_valid,
    wg_req_valid,
    wg_req_ready,
    wg_req_addr,
    wg_req_valid_dup,
    wg_rsp_valid,
    rs_req_valid,
    rs_req_ready,
    rs_req_addr,
    rs_req_valid_dup,
    rs_rsp_valid,
    vpu_rd_req_valid,
    spm_vrd_req_ready,
    vpu_rd_req_addr,
    spm_vrd_rsp_valid,
    vpu_rd_req_valid_dup,
    rd_src_valid
);
  parameter SPM_KIB = 512;

  localparam SPAW = $clog2(SPM_KIB * 1024);
  localparam SRC_DEPTH = 16;
  localparam [1:0] RD_PARAM = 2'd0;
  localparam [1:0] RD_WEIGHT = 2'd1;
  localparam [1:0] RD_RES = 2'd2;

  input clk;
  input rst_n;
  input par_req_valid;
  output par_req_ready;
  input [SPAW-1:0] par_req_addr;
  input par_req_valid_dup;
  output par_rsp_valid;
  input wg_req_valid;
  output wg_req_ready;
  input [SPAW-1:0] wg_req_addr;
  input wg_req_valid_dup;
  output wg_rsp_valid;
  input rs_req_valid;
  output rs_req_ready;
  input [SPAW-1:0] rs_req_addr;
  input rs_req_valid_dup;
  output rs_rsp_valid;
  output vpu_rd_req_valid;
  input spm_vrd_req_ready;
  output [SPAW-1:0] vpu_rd_req_addr;
  input spm_vrd_rsp_valid;
  output vpu_rd_req_valid_dup;
  output rd_src_valid;

  // Grant parameters first, then weights, then residual rows
  wire src_room;
  wire [1:0] src_client;
  /* verilator lint_off UNUSEDSIGNAL */
  // The full flag alone limits outstanding reads
  wire [$clog2(SRC_DEPTH+1)-1:0] src_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] pick = par_req_valid ? RD_PARAM : (wg_req_valid ? RD_WEIGHT : RD_RES);
  wire fire = vpu_rd_req_valid && spm_vrd_req_ready;
  assign vpu_rd_req_valid = src_room && (par_req_valid || wg_req_valid || rs_req_valid);
  assign vpu_rd_req_addr = par_req_valid ? par_req_addr : (wg_req_valid ? wg_req_addr : rs_req_addr);
  assign par_req_ready = spm_vrd_req_ready && src_room;
  assign wg_req_ready = spm_vrd_req_ready && src_room && !par_req_valid;
  assign rs_req_ready = spm_vrd_req_ready && src_room && !par_req_valid && !wg_req_valid;

  // Duplicate read valid for mld_saf, a separate OR of the requester copies
  (* keep *)
  wire rd_req_valid_dup_n = !src_room || !(par_req_valid_dup || wg_req_valid_dup || rs_req_valid_dup);
  assign vpu_rd_req_valid_dup = !rd_req_valid_dup_n;

  // Record the client of every read, since responses return in request order
  mld_fifo #(
      .WIDTH(2),
      .DEPTH(SRC_DEPTH)
  ) u_src (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fire),
      .in_ready(src_room),
      .in_data(pick),
      .out_valid(rd_src_valid),
      .out_ready(spm_vrd_rsp_valid),
      .out_data(src_client),
      .count(src_count)
  );

  // Route the response to its client
  assign par_rsp_valid = spm_vrd_rsp_valid && rd_src_valid && (src_client == RD_PARAM);
  assign wg_rsp_valid = spm_vrd_rsp_valid && rd_src_valid && (src_client == RD_WEIGHT);
  assign rs_rsp_valid = spm_vrd_rsp_valid && rd_src_valid && (src_client == RD_RES);

endmodule
