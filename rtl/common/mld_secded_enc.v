// Hsiao SECDED encoder

module mld_secded_enc (
    data,
    code
);
  input [31:0] data;
  output [38:0] code;

  // Every data column has weight three and every row weight is 13 or 14
  localparam [31:0] CHECK_MASK0 = 32'h0000_1fff;
  localparam [31:0] CHECK_MASK1 = 32'h007f_e007;
  localparam [31:0] CHECK_MASK2 = 32'h1f81_e078;
  localparam [31:0] CHECK_MASK3 = 32'he38e_2388;
  localparam [31:0] CHECK_MASK4 = 32'h6cb2_4c91;
  localparam [31:0] CHECK_MASK5 = 32'hb554_9522;
  localparam [31:0] CHECK_MASK6 = 32'hda69_1a44;

  wire [6:0] check;

  assign check[0] = ^(data & CHECK_MASK0);
  assign check[1] = ^(data & CHECK_MASK1);
  assign check[2] = ^(data & CHECK_MASK2);
  assign check[3] = ^(data & CHECK_MASK3);
  assign check[4] = ^(data & CHECK_MASK4);
  assign check[5] = ^(data & CHECK_MASK5);
  assign check[6] = ^(data & CHECK_MASK6);

  assign code = {check, data};

endmodule
