// FIFO test

module mld_fifo_tb;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;
  int checks = 0;
  int push_pct = 50;
  int pop_pct = 50;

  // Edge counters, summed over every FIFO
  int full_pushes = 0;
  int empty_pops = 0;
  int resets_busy = 0;
  bit streaming = 1'b0;
  int stream_cycles = 0;
  int stream_pops[10];

  // Leave the RAM FIFO out of netlist runs, which model no register file macro
`ifdef MLD_FIFO_TB_RAM
  localparam int SHAPES = 5;
  localparam int RAM_KINDS = 2;
`else
  localparam int SHAPES = 4;
  localparam int RAM_KINDS = 1;
`endif
  localparam int FIFOS = SHAPES + (RAM_KINDS - 1) * (SHAPES - 1);

  // One shape per depth, the flop FIFO and the RAM FIFO side by side on the same stimulus
  for (genvar shape = 0; shape < SHAPES; shape++) begin : g_shape
    localparam int DEPTH = (shape == 0) ? 1 : (shape == 1) ? 3 : (shape == 2) ? 4 : (shape == 3) ? 16 : 8;
    localparam int CNT_W = $clog2(DEPTH + 1);
    localparam int KINDS = (DEPTH > 2) ? RAM_KINDS : 1;

    logic in_valid;
    logic [11:0] in_data;
    logic out_ready;

    always @(negedge clk) begin
      in_valid  = rst_n && ($urandom_range(0, 99) < push_pct);
      in_data   = 12'($urandom);
      out_ready = ($urandom_range(0, 99) < pop_pct);
    end

    for (genvar kind = 0; kind < KINDS; kind++) begin : g_kind
      logic in_ready;
      logic out_valid;
      logic [11:0] out_data;
      logic [CNT_W-1:0] count;
      logic [11:0] model[$];
      string name = $sformatf("%s depth %0d", (kind == 0) ? "flop" : "ram", DEPTH);

      if (kind == 0) begin : g_flop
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
      end else begin : g_ram
        mld_fifo_ram #(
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
      end

      // Compare with the queue model, and empty the model on reset
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          if (model.size() != 0) resets_busy++;
          model.delete();
        end else begin
          checks++;
          if (int'(count) != model.size() || out_valid != (model.size() != 0) ||
              in_ready != (model.size() < DEPTH)) begin
            errors++;
            $display("ERROR %s: count %0d valid %0d ready %0d, model holds %0d", name, count,
                     out_valid, in_ready, model.size());
          end
          if (in_valid && model.size() == DEPTH) full_pushes++;
          if (out_ready && model.size() == 0) empty_pops++;
          if (out_valid && out_ready) begin
            if (out_data !== model[0]) begin
              errors++;
              $display("ERROR %s: popped %h expected %h", name, out_data, model[0]);
            end
            void'(model.pop_front());
            if (streaming) stream_pops[shape*2+kind]++;
          end
          if (in_valid && in_ready) model.push_back(in_data);
        end
      end
    end

    // Both FIFOs give the same handshake and head in every cycle
    if (KINDS == 2) begin : g_same
      always @(posedge clk) begin
        if (rst_n && (g_kind[0].count != g_kind[1].count || g_kind[0].out_valid != g_kind[1].out_valid ||
                      (g_kind[0].out_valid && g_kind[0].out_data != g_kind[1].out_data))) begin
          errors++;
          $display("ERROR depth %0d: flop and RAM FIFOs differ, count %0d and %0d", DEPTH,
                   g_kind[0].count, g_kind[1].count);
        end
      end
    end
  end

  // Run one random phase
  task automatic run_phase(input string label, input int push, input int pop, input int cycles);
    push_pct = push;
    pop_pct  = pop;
    repeat (cycles) @(posedge clk);
    $display("[fifo] %s: push %0d%%, pop %0d%%, %0d checks, %0d errors", label, push_pct, pop_pct,
             checks, errors);
  endtask

  initial begin
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;

    // Random traffic with backpressure on either side
    run_phase("filling", 80, 20, 20000);
    run_phase("draining", 20, 80, 20000);
    run_phase("balanced", 50, 50, 20000);

    // Fill every FIFO past full, then drain it past empty
    for (int round = 0; round < 20; round++) begin
      push_pct = 100;
      pop_pct  = 0;
      repeat (20) @(posedge clk);
      push_pct = 0;
      pop_pct  = 100;
      repeat (20) @(posedge clk);
    end
    $display("[fifo] full and empty edges: %0d checks, %0d errors", checks, errors);

    // Push and pop in every cycle: every FIFO but depth 1 pops once per cycle after its first word
    push_pct = 100;
    pop_pct  = 100;
    repeat (4) @(posedge clk);
    #0.1 streaming = 1'b1;
    repeat (1000) @(posedge clk);
    #0.1 streaming = 1'b0;
    for (int index = 2; index < 2 * SHAPES; index++) begin
      if ((index % 2 == 0 || RAM_KINDS == 2) && stream_pops[index] != 1000) begin
        errors++;
        $display("ERROR stream %0d: %0d pops in 1000 cycles", index, stream_pops[index]);
      end
    end
    $display("[fifo] streaming: %0d pops per 1000 cycles at depth 3, %0d at depth 16",
             stream_pops[2+RAM_KINDS-1], stream_pops[6+RAM_KINDS-1]);

    // Reset in mid-traffic, then carry on
    push_pct = 70;
    pop_pct  = 40;
    for (int round = 0; round < 10; round++) begin
      repeat (37 + round) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      repeat (2) @(posedge clk);
      #0.1 rst_n = 1'b1;
    end
    $display("[fifo] resets in traffic: %0d checks, %0d errors", checks, errors);
    run_phase("after resets", 50, 50, 5000);

    $display("[fifo] %0d pushes held at full, %0d pops held at empty, %0d resets with words queued",
             full_pushes, empty_pops, resets_busy);
    if (errors == 0 && checks > 1000 && full_pushes > 100 && empty_pops > 100 &&
        resets_busy > 5 * FIFOS)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
