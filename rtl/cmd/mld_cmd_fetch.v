// Descriptor fetch and CRC

module mld_cmd_fetch (
    clk,
    rst_n,
    fet_start,
    fet_addr,
    fet_busy,
    cmd_dsc_req_valid,
    dma_dsc_req_ready,
    cmd_dsc_req_addr,
    dma_dsc_rsp_valid,
    dma_dsc_rsp_data,
    dma_dsc_rsp_last,
    dma_dsc_rsp_err,
    fet_done,
    fet_dsc,
    fet_crc_ok,
    fet_err,
    cmd_dsc_req_valid_dup
);

  parameter AW = 40;

  // The includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_cmd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input fet_start;
  input [AW-1:0] fet_addr;
  output fet_busy;
  output reg cmd_dsc_req_valid;
  input dma_dsc_req_ready;
  output reg [AW-1:0] cmd_dsc_req_addr;
  input dma_dsc_rsp_valid;
  input [255:0] dma_dsc_rsp_data;
  input dma_dsc_rsp_last;
  input [7:0] dma_dsc_rsp_err;
  output reg fet_done;
  output reg [MLD_DSC_W-1:0] fet_dsc;
  output reg fet_crc_ok;
  output reg fet_err;
  output cmd_dsc_req_valid_dup;

  reg active;
  reg [2:0] beats;
  reg [4:0] word;
  reg [31:0] crc;

  assign fet_busy = active || fet_done;

  // Advance the CRC by one little-endian word, bit 0 first
  function [31:0] crc_word;
    input [31:0] state;
    input [31:0] data;
    integer b;
    reg [31:0] c;
    begin
      c = state;
      for (b = 0; b < 32; b = b + 1) c = (c >> 1) ^ ((c[0] ^ data[b]) ? MLD_CRC_POLY : 32'd0);
      crc_word = c;
    end
  endfunction

  wire [31:0] word_data = fet_dsc[{word, 5'd0}+:32];
  wire [31:0] crc_next = crc_word(crc, word_data);
  wire word_here = {1'b0, word[4:3]} < beats;
  wire crc_step = active && word < MLD_DSC_CRC_WORDS[4:0] && word_here;
  wire beat_take = active && dma_dsc_rsp_valid;
  wire beats_all = beats == MLD_DSC_BEATS[2:0];

  // Request the descriptor and collect beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      cmd_dsc_req_valid <= 1'b0;
      cmd_dsc_req_addr <= {AW{1'b0}};
      beats <= 3'd0;
      fet_err <= 1'b0;
      fet_dsc <= {MLD_DSC_W{1'b0}};
    end else begin
      if (fet_start && !active) begin
        active <= 1'b1;
        cmd_dsc_req_valid <= 1'b1;
        cmd_dsc_req_addr <= fet_addr;
        beats <= 3'd0;
        fet_err <= 1'b0;
      end else if (cmd_dsc_req_valid && dma_dsc_req_ready) begin
        cmd_dsc_req_valid <= 1'b0;
      end

      if (beat_take && !beats_all) begin
        fet_dsc[{beats[1:0], 8'd0}+:256] <= dma_dsc_rsp_data;
        beats <= dma_dsc_rsp_last ? MLD_DSC_BEATS[2:0] : beats + 3'd1;
        if (dma_dsc_rsp_err != 8'd0) fet_err <= 1'b1;
      end

      if (fet_done) active <= 1'b0;
    end
  end

  // Fold words into the CRC as their beats land
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word <= 5'd0;
      crc <= MLD_CRC_INIT;
      fet_done <= 1'b0;
      fet_crc_ok <= 1'b0;
    end else begin
      fet_done <= 1'b0;
      if (fet_start && !active) begin
        word <= 5'd0;
        crc  <= MLD_CRC_INIT;
      end else if (crc_step) begin
        word <= word + 5'd1;
        crc  <= crc_next;
      end else if (active && !fet_done && word == MLD_DSC_CRC_WORDS[4:0] && beats_all) begin
        fet_done <= 1'b1;
        fet_crc_ok <= ~crc == fet_dsc[MLD_DW_CRC*32+:32];
        word <= word + 5'd1;
      end
    end
  end

  // Duplicate descriptor request valid for mld_saf
  // Keep the duplicate inverted, because synthesis merges two flops with the same input and reset.
  (* keep *)
  reg dsc_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dsc_valid_dup_n_q <= 1'b1;
    end else if (fet_start && !active) begin
      dsc_valid_dup_n_q <= 1'b0;
    end else if (!dsc_valid_dup_n_q && dma_dsc_req_ready) begin
      dsc_valid_dup_n_q <= 1'b1;
    end
  end

  assign cmd_dsc_req_valid_dup = !dsc_valid_dup_n_q;

endmodule
