// FIFO test

module mld_fifo_tb;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;
  int checks = 0;
  int push_pct = 50;
  int pop_pct = 50;

  // One FIFO per depth, each against its own queue
  for (genvar shape = 0; shape < 4; shape++) begin : g_fifo
    localparam int DEPTH = (shape == 0) ? 1 : (shape == 1) ? 3 : (shape == 2) ? 4 : 16;
    localparam int CNT_W = $clog2(DEPTH + 1);

    logic in_valid;
    logic in_ready;
    logic [11:0] in_data;
    logic out_valid;
    logic out_ready;
    logic [11:0] out_data;
    logic [CNT_W-1:0] count;
    logic [11:0] model[$];

    mld_fifo #(
        .WIDTH(12),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );

    always @(negedge clk) begin
      in_valid  = rst_n && ($urandom_range(0, 99) < push_pct);
      in_data   = 12'($urandom);
      out_ready = ($urandom_range(0, 99) < pop_pct);
    end

    always @(posedge clk) begin
      if (rst_n) begin
        checks++;
        if (int'(count) != model.size() || out_valid != (model.size() != 0) || in_ready != (model.size() < DEPTH)) begin
          errors++;
          $display("ERROR depth %0d: count %0d valid %0d ready %0d, model holds %0d", DEPTH, count,
                   out_valid, in_ready, model.size());
        end
        if (out_valid && out_ready) begin
          if (out_data !== model[0]) begin
            errors++;
            $display("ERROR depth %0d: popped %h expected %h", DEPTH, out_data, model[0]);
          end
          void'(model.pop_front());
        end
        if (in_valid && in_ready) model.push_back(in_data);
      end
    end
  end

  initial begin
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;
    for (int phase = 0; phase < 3; phase++) begin
      push_pct = (phase == 0) ? 80 : (phase == 1) ? 20 : 50;
      pop_pct  = (phase == 0) ? 20 : (phase == 1) ? 80 : 50;
      repeat (20000) @(posedge clk);
      $display("[fifo] phase %0d: push %0d%%, pop %0d%%, %0d checks, %0d errors", phase, push_pct,
               pop_pct, checks, errors);
    end
    if (errors == 0 && checks > 1000) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
