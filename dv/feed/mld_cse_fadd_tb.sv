// FP32 adder testbench

module mld_cse_fadd_tb;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  logic [31:0] in_a = 32'd0;
  logic [31:0] in_b = 32'd0;
  logic [31:0] sum_rne;
  logic [31:0] sum_rup;
  logic valid_rne;
  logic valid_rup;
  logic [0:0] tag_rne;
  logic [0:0] tag_rup;

  always #1 clk = ~clk;

  mld_cse_fadd #(
      .ROUND_UP(0)
  ) u_rne (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_tag(1'b0),
      .in_bypass(1'b0),
      .in_a(in_a),
      .in_b(in_b),
      .out_valid(valid_rne),
      .out_tag(tag_rne),
      .out_sum(sum_rne)
  );

  mld_cse_fadd #(
      .ROUND_UP(1)
  ) u_rup (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_tag(1'b0),
      .in_bypass(1'b0),
      .in_a(in_a),
      .in_b(in_b),
      .out_valid(valid_rup),
      .out_tag(tag_rup),
      .out_sum(sum_rup)
  );

  int fd;
  int count;
  int errors;
  logic [31:0] vec_a[$];
  logic [31:0] vec_b[$];
  logic [31:0] exp_rne[$];
  logic [31:0] exp_rup[$];
  string path;

  // Compare results as they leave the pipeline
  int checked = 0;
  always @(posedge clk) begin
    if (rst_n && valid_rne) begin
      if (sum_rne !== exp_rne[checked] || sum_rup !== exp_rup[checked]) begin
        errors++;
        if (errors < 10)
          $display(
              "MISMATCH %08x + %08x: rne %08x exp %08x, rup %08x exp %08x",
              vec_a[checked],
              vec_b[checked],
              sum_rne,
              exp_rne[checked],
              sum_rup,
              exp_rup[checked]
          );
      end
      checked++;
    end
  end

  initial begin
    logic [31:0] a, b, r, u;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        fd, "%h %h %h %h", a, b, r, u
    ) == 4) begin
      vec_a.push_back(a);
      vec_b.push_back(b);
      exp_rne.push_back(r);
      exp_rup.push_back(u);
    end
    $fclose(fd);
    $display("loaded %0d vectors", vec_a.size());
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    foreach (vec_a[i]) begin
      in_valid <= 1'b1;
      in_a <= vec_a[i];
      in_b <= vec_b[i];
      @(posedge clk);
    end
    in_valid <= 1'b0;
    repeat (6) @(posedge clk);
    $display("checked %0d sums, %0d errors", checked, errors);
    if (checked == vec_a.size() && errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
