// Depthwise identity partial sums of one lane

module mld_vpu_wchk (
    clk,
    rst_n,
    wc_fp,
    wc_part,
    wc_fresh,
    wc_write,
    wc_value,
    wc_nonfinite,
    wc_tapsum,
    wc_load_right,
    wc_load_mag,
    wc_load_ones,
    wc_snap,
    wc_unused,
    wc_shift,
    wc_next_part,
    wc_next_right,
    wc_next_mag,
    wc_next_ones,
    wc_next_nf,
    wc_chain_part,
    wc_chain_right,
    wc_chain_mag,
    wc_chain_ones,
    wc_chain_nf
);

  localparam PARTS = 4;
  localparam UPDATE = 3;

  input clk;
  input rst_n;
  input wc_fp;
  input [1:0] wc_part;
  input [PARTS-1:0] wc_fresh;
  input [PARTS-1:0] wc_write;
  input [31:0] wc_value;
  input wc_nonfinite;
  input [31:0] wc_tapsum;
  input wc_load_right;
  input wc_load_mag;
  input wc_load_ones;
  input wc_snap;
  input [PARTS-1:0] wc_unused;
  input wc_shift;
  input [PARTS*32-1:0] wc_next_part;
  input [31:0] wc_next_right;
  input [31:0] wc_next_mag;
  input wc_next_ones;
  input wc_next_nf;
  output [PARTS*32-1:0] wc_chain_part;
  output [31:0] wc_chain_right;
  output [31:0] wc_chain_mag;
  output wc_chain_ones;
  output wc_chain_nf;

  // Add each data pixel into its partial sum
  reg [31:0] part_q[0:PARTS-1];
  reg [PARTS-1:0] part_nf_q;
  reg [UPDATE-1:0] upd_nf;
  wire [31:0] part_sum;
  wire fresh = wc_fresh[wc_part];
  integer p;
  integer q;

  mld_vpu_fadd u_part (
      .clk(clk),
      .fadd_int(!wc_fp),
      .fadd_a(fresh ? 32'd0 : part_q[wc_part]),
      .fadd_b(wc_value),
      .fadd_sum(part_sum)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_nf_q <= {PARTS{1'b0}};
    end else begin
      for (p = 0; p < PARTS; p = p + 1) begin
        if (wc_write[p]) begin
          part_nf_q[p] <= upd_nf[UPDATE-1];
        end
      end
    end
  end

  always @(posedge clk) begin
    upd_nf <= {upd_nf[UPDATE-2:0], wc_nonfinite || (!fresh && part_nf_q[wc_part])};
    for (q = 0; q < PARTS; q = q + 1) begin
      if (wc_write[q]) begin
        part_q[q] <= part_sum;
      end
    end
  end

  // Copy the partial sums at the snapshot, then pass them one lane down every cycle
  // The snapshot is merged with an OR, because the chain has shifted zeros into every lane since the last walk.
  reg [PARTS*32-1:0] chain_part_q;

  always @(posedge clk) begin
    chain_part_q <= ({part_q[3], part_q[2], part_q[1], part_q[0]} & {(PARTS * 32) {wc_snap}}) | wc_next_part;
  end

  // Hold the check pixel results until the walk shifts them out
  reg [31:0] chain_right_q;
  reg [31:0] chain_mag_q;
  reg chain_ones_q;
  reg chain_nf_q;

  always @(posedge clk) begin
    if (wc_load_right) begin
      chain_right_q <= wc_value;
    end else if (wc_shift) begin
      chain_right_q <= wc_next_right;
    end
    if (wc_load_mag) begin
      chain_mag_q <= wc_value;
    end else if (wc_shift) begin
      chain_mag_q <= wc_next_mag;
    end
    if (wc_load_ones) begin
      chain_ones_q <= (wc_value != wc_tapsum);
    end else if (wc_shift) begin
      chain_ones_q <= wc_next_ones;
    end
    if (wc_snap) begin
      chain_nf_q <= |(part_nf_q & ~wc_unused);
    end else if (wc_shift) begin
      chain_nf_q <= wc_next_nf;
    end
  end

  assign wc_chain_part  = chain_part_q;
  assign wc_chain_right = chain_right_q;
  assign wc_chain_mag   = chain_mag_q;
  assign wc_chain_ones  = chain_ones_q;
  assign wc_chain_nf    = chain_nf_q;

endmodule
