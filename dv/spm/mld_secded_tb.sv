// SECDED encoder and decoder test

module mld_secded_tb;

  logic [31:0] data;
  logic [38:0] code;
  logic [38:0] received;
  logic [31:0] decoded;
  logic corrected;
  logic uncorrectable;
  int errors;
  int checks;

  mld_secded_enc u_enc (
      .data(data),
      .code(code)
  );

  mld_secded_dec u_dec (
      .code         (received),
      .data         (decoded),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

  task automatic expect_result(input string what, input logic [31:0] want_data,
                               input logic want_corrected, input logic want_uncorrectable);
    checks++;
    if (!want_uncorrectable && decoded !== want_data) begin
      errors++;
      if (errors < 10) $display("ERROR %s: data %h decoded %h", what, want_data, decoded);
    end
    if (corrected !== want_corrected || uncorrectable !== want_uncorrectable) begin
      errors++;
      if (errors < 10)
        $display("ERROR %s: flags corrected=%b uncorrectable=%b", what, corrected, uncorrectable);
    end
  endtask

  initial begin
    int word;
    errors = 0;
    checks = 0;

    for (word = 0; word < 400; word++) begin
      // Pick corner words first, then random ones
      case (word)
        0: data = 32'h0000_0000;
        1: data = 32'hffff_ffff;
        2: data = 32'haaaa_aaaa;
        3: data = 32'h5555_5555;
        default: data = $urandom;
      endcase
      #1;

      if (code[31:0] !== data) begin
        errors++;
        $display("ERROR code data field %h for data %h", code[31:0], data);
      end

      // Check the clean word
      received = code;
      #1;
      expect_result("clean", data, 1'b0, 1'b0);

      // Flip every single bit
      for (int first = 0; first < 39; first++) begin
        received = code ^ (39'd1 << first);
        #1;
        expect_result($sformatf("single %0d", first), data, 1'b1, 1'b0);
      end

      // Flip every pair of bits
      for (int first = 0; first < 39; first++) begin
        for (int second = first + 1; second < 39; second++) begin
          received = code ^ (39'd1 << first) ^ (39'd1 << second);
          #1;
          expect_result($sformatf("double %0d %0d", first, second), data, 1'b0, 1'b1);
        end
      end

      if (word % 100 == 99)
        $display("[secded] %0d words, %0d checks, %0d errors", word + 1, checks, errors);
    end

    if (errors == 0 && checks == 400 * (1 + 39 + 741)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
