// SECDED correction over one lane word

module secded_top (
    input logic [31:0] data,
    input logic [ 5:0] first_pos,
    input logic [ 5:0] second_pos
);

  logic [38:0] code;
  logic [38:0] first_mask;
  logic [38:0] second_mask;
  logic [31:0] single_data;
  logic single_corrected;
  logic single_uncorrectable;
  logic [31:0] clean_data;
  logic clean_corrected;
  logic clean_uncorrectable;
  logic [31:0] double_data;
  logic double_corrected;
  logic double_uncorrectable;

  mld_secded_enc u_enc (
      .data(data),
      .code(code)
  );

  assign first_mask  = 39'd1 << first_pos;
  assign second_mask = 39'd1 << second_pos;

  // Decode the clean word, one flip and two flips
  mld_secded_dec u_clean (
      .code(code),
      .data(clean_data),
      .corrected(clean_corrected),
      .uncorrectable(clean_uncorrectable)
  );

  mld_secded_dec u_single (
      .code(code ^ first_mask),
      .data(single_data),
      .corrected(single_corrected),
      .uncorrectable(single_uncorrectable)
  );

  mld_secded_dec u_double (
      .code(code ^ first_mask ^ second_mask),
      .data(double_data),
      .corrected(double_corrected),
      .uncorrectable(double_uncorrectable)
  );

  // Check the three cases for every word and position pair
  always_comb begin
    assert (clean_data == data && !clean_corrected && !clean_uncorrectable);
    if (first_pos < 6'd39) begin
      assert (single_data == data);
      assert (single_corrected && !single_uncorrectable);
    end
    if (first_pos < 6'd39 && second_pos < 6'd39 && first_pos != second_pos) begin
      assert (double_uncorrectable && !double_corrected);
    end
  end

endmodule
