// Job error reports

module mld_rcv_err (
    clk,
    rst_n,
    err_feed_report,
    err_feed_tag,
    feed_poison_addr,
    err_vpu_report,
    err_vpu_tag,
    err_vpu_addr,
    spm_job_err_valid,
    spm_job_err_tag,
    spm_job_err_addr,
    err_valid,
    err_tag,
    err_addr,
    err_valid_dup
);
  parameter SPM_KIB = 512;
  parameter AW = 40;

  localparam SPAW = $clog2(SPM_KIB * 1024);

  input clk;
  input rst_n;
  input err_feed_report;
  input err_feed_tag;
  input [SPAW-1:0] feed_poison_addr;
  input err_vpu_report;
  input err_vpu_tag;
  input [AW-1:0] err_vpu_addr;
  input spm_job_err_valid;
  input spm_job_err_tag;
  input [SPAW-1:0] spm_job_err_addr;
  output err_valid;
  output err_tag;
  output [AW-1:0] err_addr;
  output err_valid_dup;

  reg err_feed_q;
  reg err_feed_tag_q;
  reg [AW-1:0] err_feed_addr_q;
  reg err_vpu_q;
  reg err_vpu_tag_q;
  reg [AW-1:0] err_vpu_addr_q;
  reg err_spm_q;
  reg err_spm_tag_q;
  reg [AW-1:0] err_spm_addr_q;
  reg err_valid_q;
  reg err_tag_q;
  reg [AW-1:0] err_addr_q;

  // Queue one report per source, send one per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_feed_q      <= 1'b0;
      err_feed_tag_q  <= 1'b0;
      err_feed_addr_q <= {AW{1'b0}};
      err_vpu_q       <= 1'b0;
      err_vpu_tag_q   <= 1'b0;
      err_vpu_addr_q  <= {AW{1'b0}};
      err_spm_q       <= 1'b0;
      err_spm_tag_q   <= 1'b0;
      err_spm_addr_q  <= {AW{1'b0}};
      err_valid_q     <= 1'b0;
      err_tag_q       <= 1'b0;
      err_addr_q      <= {AW{1'b0}};
    end else begin
      err_valid_q <= 1'b0;
      if (err_feed_q) begin
        err_valid_q <= 1'b1;
        err_tag_q   <= err_feed_tag_q;
        err_addr_q  <= err_feed_addr_q;
        err_feed_q  <= 1'b0;
      end else if (err_vpu_q) begin
        err_valid_q <= 1'b1;
        err_tag_q   <= err_vpu_tag_q;
        err_addr_q  <= err_vpu_addr_q;
        err_vpu_q   <= 1'b0;
      end else if (err_spm_q) begin
        err_valid_q <= 1'b1;
        err_tag_q   <= err_spm_tag_q;
        err_addr_q  <= err_spm_addr_q;
        err_spm_q   <= 1'b0;
      end
      if (err_feed_report && !err_feed_q) begin
        err_feed_q      <= 1'b1;
        err_feed_tag_q  <= err_feed_tag;
        err_feed_addr_q <= {{(AW - SPAW) {1'b0}}, feed_poison_addr};
      end
      if (err_vpu_report && !err_vpu_q) begin
        err_vpu_q      <= 1'b1;
        err_vpu_tag_q  <= err_vpu_tag;
        err_vpu_addr_q <= err_vpu_addr;
      end
      if (spm_job_err_valid && !err_spm_q) begin
        err_spm_q      <= 1'b1;
        err_spm_tag_q  <= spm_job_err_tag;
        err_spm_addr_q <= {{(AW - SPAW) {1'b0}}, spm_job_err_addr};
      end
    end
  end

  assign err_valid = err_valid_q;
  assign err_tag   = err_tag_q;
  assign err_addr  = err_addr_q;

  // Duplicate report valid for mld_saf
  // Keep the duplicate inverted, because synthesis merges two flops with the same input and reset.
  (* keep *)
  reg err_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_dup_n_q <= 1'b1;
    end else begin
      err_valid_dup_n_q <= !(err_feed_q || err_vpu_q || err_spm_q);
    end
  end

  assign err_valid_dup = !err_valid_dup_n_q;

endmodule
