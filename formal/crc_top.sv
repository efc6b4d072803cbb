// Descriptor CRC step against a bytewise CRC-32

module crc_top (
    input logic clk,
    input logic rst_n,
    input logic fet_start,
    input logic [39:0] fet_addr,
    input logic dma_dsc_req_ready,
    input logic dma_dsc_rsp_valid,
    input logic [255:0] dma_dsc_rsp_data,
    input logic dma_dsc_rsp_last,
    input logic [7:0] dma_dsc_rsp_err
);

  logic fet_busy;
  logic cmd_dsc_req_valid;
  logic [39:0] cmd_dsc_req_addr;
  logic fet_done;
  logic [1023:0] fet_dsc;
  logic fet_crc_ok;
  logic fet_err;
  logic cmd_dsc_req_valid_dup;

  mld_cmd_fetch #(
      .AW(40)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .fet_start(fet_start),
      .fet_addr(fet_addr),
      .fet_busy(fet_busy),
      .cmd_dsc_req_valid(cmd_dsc_req_valid),
      .dma_dsc_req_ready(dma_dsc_req_ready),
      .cmd_dsc_req_addr(cmd_dsc_req_addr),
      .dma_dsc_rsp_valid(dma_dsc_rsp_valid),
      .dma_dsc_rsp_data(dma_dsc_rsp_data),
      .dma_dsc_rsp_last(dma_dsc_rsp_last),
      .dma_dsc_rsp_err(dma_dsc_rsp_err),
      .fet_done(fet_done),
      .fet_dsc(fet_dsc),
      .fet_crc_ok(fet_crc_ok),
      .fet_err(fet_err),
      .cmd_dsc_req_valid_dup(cmd_dsc_req_valid_dup)
  );

  // Fold four bytes, lowest first, as zlib does
  function automatic logic [31:0] zlib_word(input logic [31:0] state, input logic [31:0] data);
    logic [31:0] c;
    c = state;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      c = c ^ {24'd0, data[byte_index*8+:8]};
      for (int k = 0; k < 8; k++) begin
        if (c[0]) c = (c >> 1) ^ 32'hEDB88320;
        else c = c >> 1;
      end
    end
    return c;
  endfunction

  // Start from reset
  logic initial_step = 1'b1;

  always_ff @(posedge clk) initial_step <= 1'b0;

  always_comb begin
    if (initial_step) assume (!rst_n);
  end

  // Track the CRC of the words folded since the fetch started
  logic [31:0] ref_crc;
  logic past_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_crc <= 32'hFFFFFFFF;
      past_valid <= 1'b0;
    end else begin
      past_valid <= 1'b1;
      if (fet_start && !u_fetch.active) ref_crc <= 32'hFFFFFFFF;
      else if (u_fetch.crc_step) ref_crc <= zlib_word(ref_crc, u_fetch.word_data);
    end
  end

  // Check one step for every state and word, and the running value
  always_comb begin
    assert (u_fetch.crc_next == zlib_word(u_fetch.crc, u_fetch.word_data));
  end

  always_ff @(posedge clk) begin
    if (rst_n && past_valid) begin
      assert (u_fetch.crc == ref_crc);
      if (fet_done) assert (fet_crc_ok == (~ref_crc == fet_dsc[1023:992]));
    end
  end

endmodule
