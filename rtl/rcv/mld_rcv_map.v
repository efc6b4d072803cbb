// Tile map generator

module mld_rcv_map (
    clk,
    rst_n,
    map_excl_in,
    map_role,
    map_sel,
    map_lane,
    map_narrow,
    map_bad,
    map_excl
);
  parameter DCOLS = 32;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PCOLS = DCOLS + 3;
  localparam integer DCOLS_INT = DCOLS;
  localparam [7:0] DATA_COLS = DCOLS_INT[7:0];

  input clk;
  input rst_n;
  input [PCOLS-1:0] map_excl_in;
  output reg [PCOLS*MLD_ROLE_W-1:0] map_role;
  output reg [PCOLS*MLD_SEL_W-1:0] map_sel;
  output reg [DCOLS*MLD_SEL_W-1:0] map_lane;
  output reg map_narrow;
  output reg map_bad;
  output reg [PCOLS-1:0] map_excl;

  reg [PCOLS-1:0] excl_q;
  reg [1:0] below_d[0:PCOLS-1];
  reg [1:0] total_d;
  reg [PCOLS-1:0] count_excl_q;
  reg [1:0] below[0:PCOLS-1];
  reg [1:0] total;
  reg [PCOLS*MLD_ROLE_W-1:0] role_d;
  reg [PCOLS*MLD_SEL_W-1:0] sel_d;
  reg [DCOLS*MLD_SEL_W-1:0] lane_d;
  reg [7:0] place;
  reg [7:0] logical;
  reg [1:0] offset;
  integer p0;
  integer p1;
  integer p2;
  integer l;
  integer k0;
  integer k1;

  // Register the exclusion mask
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excl_q <= {PCOLS{1'b0}};
    end else begin
      excl_q <= map_excl_in;
    end
  end

  // Count excluded columns below each column, saturating at three
  // Each level is a wide OR over the columns below, which keeps the depth logarithmic.
  reg [  PCOLS:0] one_below;
  reg [  PCOLS:0] two_below;
  reg [  PCOLS:0] three_below;
  reg [PCOLS-1:0] under;
  always @* begin
    for (p0 = 0; p0 <= PCOLS; p0 = p0 + 1) begin
      under = {PCOLS{1'b0}};
      for (k0 = 0; k0 < PCOLS; k0 = k0 + 1) begin
        under[k0] = (k0 < p0);
      end
      one_below[p0] = |(excl_q & under);
    end
    for (p0 = 0; p0 <= PCOLS; p0 = p0 + 1) begin
      under = {PCOLS{1'b0}};
      for (k0 = 0; k0 < PCOLS; k0 = k0 + 1) begin
        under[k0] = (k0 < p0) && one_below[k0];
      end
      two_below[p0] = |(excl_q & under);
    end
    for (p0 = 0; p0 <= PCOLS; p0 = p0 + 1) begin
      under = {PCOLS{1'b0}};
      for (k0 = 0; k0 < PCOLS; k0 = k0 + 1) begin
        under[k0] = (k0 < p0) && two_below[k0];
      end
      three_below[p0] = |(excl_q & under);
    end
    for (p0 = 0; p0 < PCOLS; p0 = p0 + 1) begin
      below_d[p0] = three_below[p0] ? 2'd3 : (two_below[p0] ? 2'd2 : {1'b0, one_below[p0]});
    end
    total_d = three_below[PCOLS] ? 2'd3 : (two_below[PCOLS] ? 2'd2 : {1'b0, one_below[PCOLS]});
  end

  // Register the counts, the serial count is too deep to share a cycle with the assignment
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_excl_q <= {PCOLS{1'b1}};
      total <= 2'd3;
      for (p1 = 0; p1 < PCOLS; p1 = p1 + 1) begin
        below[p1] <= 2'd0;
      end
    end else begin
      count_excl_q <= excl_q;
      total <= total_d;
      for (p1 = 0; p1 < PCOLS; p1 = p1 + 1) begin
        below[p1] <= below_d[p1];
      end
    end
  end

  // Assign enabled logical columns to healthy columns in order
  always @* begin
    role_d = {PCOLS * MLD_ROLE_W{1'b0}};
    sel_d  = {PCOLS * MLD_SEL_W{1'b0}};
    for (p2 = 0; p2 < PCOLS; p2 = p2 + 1) begin
      place   = p2[7:0] - {6'd0, below[p2]};
      logical = place;
      if ((total == 2'd2) && (place >= DATA_COLS - 8'd1)) begin
        logical = place + 8'd1;
      end
      offset = p2[1:0] - logical[1:0];
      if (count_excl_q[p2]) begin
        role_d[p2*MLD_ROLE_W+:MLD_ROLE_W] = MLD_ROLE_OFF;
      end else if ((total == 2'd0) && (p2 == PCOLS - 1)) begin
        role_d[p2*MLD_ROLE_W+:MLD_ROLE_W] = MLD_ROLE_MIR;
        sel_d[p2*MLD_SEL_W+:MLD_SEL_W] = MLD_SEL_M1;
      end else begin
        if (logical < DATA_COLS) begin
          role_d[p2*MLD_ROLE_W+:MLD_ROLE_W] = MLD_ROLE_DATA;
        end else if (logical == DATA_COLS) begin
          role_d[p2*MLD_ROLE_W+:MLD_ROLE_W] = MLD_ROLE_CSUM;
        end else begin
          role_d[p2*MLD_ROLE_W+:MLD_ROLE_W] = MLD_ROLE_MAG;
        end
        sel_d[p2*MLD_SEL_W+:MLD_SEL_W] = offset;
      end
    end
  end

  // Find the source of each output lane among three candidates
  always @* begin
    lane_d = {DCOLS * MLD_SEL_W{1'b0}};
    for (l = 0; l < DCOLS; l = l + 1) begin
      for (k1 = 2; k1 >= 0; k1 = k1 - 1) begin
        if (!count_excl_q[l+k1] && (below[l+k1] == k1[1:0])) begin
          lane_d[l*MLD_SEL_W+:MLD_SEL_W] = k1[1:0];
        end
      end
    end
  end

  // Register the map with the mask it belongs to
  // Reset to an all-excluded map that is also marked bad, so that a fault map
  // written in the first cycles after reset never issues with every column off.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_role   <= {PCOLS * MLD_ROLE_W{1'b0}};
      map_sel    <= {PCOLS * MLD_SEL_W{1'b0}};
      map_lane   <= {DCOLS * MLD_SEL_W{1'b0}};
      map_narrow <= 1'b0;
      map_bad    <= 1'b1;
      map_excl   <= {PCOLS{1'b1}};
    end else begin
      map_role   <= role_d;
      map_sel    <= sel_d;
      map_lane   <= lane_d;
      map_narrow <= (total == 2'd2);
      map_bad    <= (total == 2'd3);
      map_excl   <= count_excl_q;
    end
  end

endmodule
