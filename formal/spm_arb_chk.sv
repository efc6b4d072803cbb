// Scratchpad grant bounds

module spm_arb_chk #(
    parameter logic [4:0] CHECK_CLIENTS = 5'b11111,
    parameter CHECK_SCRUB = 1,
    parameter logic [19:0] BOUNDS = {4'd7, 4'd6, 4'd5, 4'd9, 4'd8}
) (
    input logic clk,
    input logic rst_n,
    input logic [4:0] req_valid,
    input logic [4:0] grant,
    input logic init_active,
    input logic scrub_grant,
    input logic [15:0] scrub_banks,
    input logic [15:0] client_banks,
    input logic [5*16-1:0] req_addr,
    input logic dma_write
);

  // Worst-case waits of act, wgt, dma, vpu write and vpu read, lowest first
  localparam logic [4:0] SCRUB_INTERVAL = 5'd16;

  logic [3:0] waited[5];
  logic [4:0] since_scrub;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < 5; c++) waited[c] <= 4'd0;
      since_scrub <= 5'd0;
    end else begin
      for (int c = 0; c < 5; c++) begin
        if (req_valid[c] && !grant[c] && !init_active) begin
          if (waited[c] != 4'hf) waited[c] <= waited[c] + 4'd1;
        end else begin
          waited[c] <= 4'd0;
        end
      end
      if (init_active || scrub_grant) since_scrub <= 5'd1;
      else if (since_scrub != 5'h1f) since_scrub <= since_scrub + 5'd1;
    end
  end

  // Every client holds its request until it is taken
  logic [4:0] held_valid;
  logic [5*16-1:0] held_addr;
  logic held_write;

  always_ff @(posedge clk) begin
    held_valid <= req_valid & ~grant;
    held_addr  <= req_addr;
    held_write <= dma_write;
  end

  always_comb begin
    if (rst_n && !init_active) begin
      for (int c = 0; c < 5; c++) begin
        if (held_valid[c]) assume (req_valid[c] && req_addr[c*16+:16] == held_addr[c*16+:16]);
      end
      if (held_valid[2]) assume (dma_write == held_write);
    end
  end

  // Check every client bound and the scrubber interval
  always_ff @(posedge clk) begin
    if (rst_n && !init_active) begin
      for (int c = 0; c < 5; c++) begin
        if (CHECK_CLIENTS[c] && req_valid[c] && !grant[c]) assert (waited[c] < BOUNDS[c*4+:4]);
      end
      if (CHECK_SCRUB) begin
        assert (since_scrub < SCRUB_INTERVAL || scrub_grant);
        if (scrub_grant) assert ((scrub_banks & client_banks) == 16'h0000);
      end
    end
  end

endmodule
