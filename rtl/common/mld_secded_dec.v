// Hsiao SECDED decoder

module mld_secded_dec (
    code,
    data,
    corrected,
    uncorrectable
);
  input [38:0] code;
  output [31:0] data;
  output corrected;
  output uncorrectable;

  localparam [31:0] CHECK_MASK0 = 32'h0000_1fff;
  localparam [31:0] CHECK_MASK1 = 32'h007f_e007;
  localparam [31:0] CHECK_MASK2 = 32'h1f81_e078;
  localparam [31:0] CHECK_MASK3 = 32'he38e_2388;
  localparam [31:0] CHECK_MASK4 = 32'h6cb2_4c91;
  localparam [31:0] CHECK_MASK5 = 32'hb554_9522;
  localparam [31:0] CHECK_MASK6 = 32'hda69_1a44;

  wire [31:0] raw_data = code[31:0];
  wire [6:0] syndrome;
  wire [31:0] flip;
  wire single;

  // Compute syndrome
  assign syndrome[0] = code[32] ^ (^(raw_data & CHECK_MASK0));
  assign syndrome[1] = code[33] ^ (^(raw_data & CHECK_MASK1));
  assign syndrome[2] = code[34] ^ (^(raw_data & CHECK_MASK2));
  assign syndrome[3] = code[35] ^ (^(raw_data & CHECK_MASK3));
  assign syndrome[4] = code[36] ^ (^(raw_data & CHECK_MASK4));
  assign syndrome[5] = code[37] ^ (^(raw_data & CHECK_MASK5));
  assign syndrome[6] = code[38] ^ (^(raw_data & CHECK_MASK6));

  // Match syndrome against data columns
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin : g_match
      assign flip[bit_index] = (syndrome == {CHECK_MASK6[bit_index],
                                             CHECK_MASK5[bit_index],
                                             CHECK_MASK4[bit_index],
                                             CHECK_MASK3[bit_index],
                                             CHECK_MASK2[bit_index],
                                             CHECK_MASK1[bit_index],
                                             CHECK_MASK0[bit_index]});
    end
  endgenerate

  // Classify: odd weight is a single error unless it names no column
  wire odd_weight = ^syndrome;
  wire check_bit_error = odd_weight && ((syndrome & (syndrome - 7'd1)) == 7'd0);

  assign single = (|flip) || check_bit_error;
  assign data = raw_data ^ flip;
  assign corrected = single;
  assign uncorrectable = (syndrome != 7'd0) && !single;

endmodule
