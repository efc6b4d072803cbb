// Scratchpad scrubber

module mld_spm_scrub (
    clk,
    rst_n,
    scrub_enable,
    scrub_grant,
    scrub_snoop_lanes,
    bank_rd_data,
    bank_rd_corr,
    bank_rd_unc,
    scrub_want,
    scrub_forced,
    scrub_bank,
    scrub_row,
    scrub_write,
    scrub_lane_en,
    scrub_wdata,
    scrub_dbe_valid,
    scrub_dbe_addr,
    scrub_sweep_done
);
  parameter ROW_W = 11;
  parameter SCRUB_INTERVAL = 16;

  /* verilator lint_off UNUSEDPARAM */
  // The shared include carries constants this module does not need
  `include "mld_spm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_W = ROW_W + MLD_SPM_BANK_W;
  localparam ADDR_W = WORD_W + MLD_SPM_BANK_LSB;
  localparam GAP_W = $clog2(SCRUB_INTERVAL + 1);
  localparam integer HALF_INTERVAL = SCRUB_INTERVAL / 2;
  localparam integer FULL_INTERVAL = SCRUB_INTERVAL;
  localparam [GAP_W-1:0] GAP_SOFT = HALF_INTERVAL[GAP_W-1:0];
  localparam [GAP_W-1:0] GAP_HARD = FULL_INTERVAL[GAP_W-1:0];

  input clk;
  input rst_n;
  input scrub_enable;
  input scrub_grant;
  input [MLD_SPM_LANES-1:0] scrub_snoop_lanes;
  input [MLD_SPM_WORD_W-1:0] bank_rd_data;
  input [MLD_SPM_LANES-1:0] bank_rd_corr;
  input [MLD_SPM_LANES-1:0] bank_rd_unc;
  output scrub_want;
  output scrub_forced;
  output [MLD_SPM_BANK_W-1:0] scrub_bank;
  output [ROW_W-1:0] scrub_row;
  output scrub_write;
  output [MLD_SPM_LANES-1:0] scrub_lane_en;
  output [MLD_SPM_WORD_W-1:0] scrub_wdata;
  output scrub_dbe_valid;
  output [ADDR_W-1:0] scrub_dbe_addr;
  output scrub_sweep_done;

  reg [MLD_SPM_SCRUB_ST_W-1:0] state_q;
  reg [WORD_W-1:0] word_q;
  reg [GAP_W-1:0] gap_q;
  reg rd_q1;
  reg rd_q2;
  reg [MLD_SPM_LANES-1:0] fix_lanes_q;
  reg [MLD_SPM_LANES-1:0] snoop_q;
  reg [MLD_SPM_WORD_W-1:0] fix_data_q;
  reg dbe_valid_q;
  reg [ADDR_W-1:0] dbe_addr_q;
  reg sweep_done_q;

  wire in_read = (state_q == MLD_SPM_SCRUB_READ);
  wire in_write = (state_q == MLD_SPM_SCRUB_WRITE);
  wire [MLD_SPM_LANES-1:0] write_lanes = fix_lanes_q & ~snoop_q;
  wire write_empty = in_write && (write_lanes == {MLD_SPM_LANES{1'b0}});
  // End the word in the cycle a client write covers its last pending lane, so the next read can still take the forced slot one cycle later.
  wire write_covered = in_write && ((write_lanes & ~scrub_snoop_lanes) == {MLD_SPM_LANES{1'b0}});
  wire word_end = (in_write && (scrub_grant || write_covered));
  wire [WORD_W-1:0] last_word = {WORD_W{1'b1}};

  assign scrub_want = scrub_enable && (in_read || (in_write && !write_empty)) && (gap_q >= GAP_SOFT);
  assign scrub_forced = scrub_want && (gap_q >= GAP_HARD);
  assign scrub_bank = word_q[MLD_SPM_BANK_W-1:0];
  assign scrub_row = word_q[WORD_W-1:MLD_SPM_BANK_W];
  assign scrub_write = in_write;
  assign scrub_lane_en = write_lanes;
  assign scrub_wdata = fix_data_q;
  assign scrub_dbe_valid = dbe_valid_q;
  assign scrub_dbe_addr = dbe_addr_q;
  assign scrub_sweep_done = sweep_done_q;

  // Pick the lowest uncorrectable lane for the report
  reg [1:0] dbe_lane;
  integer lane;
  always @* begin
    dbe_lane = 2'd0;
    for (lane = MLD_SPM_LANES - 1; lane >= 0; lane = lane - 1) begin
      if (bank_rd_unc[lane]) begin
        dbe_lane = lane[1:0];
      end
    end
  end

  // Step through read, wait and write-back
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= MLD_SPM_SCRUB_READ;
      word_q       <= {WORD_W{1'b0}};
      gap_q        <= {GAP_W{1'b0}};
      rd_q1        <= 1'b0;
      rd_q2        <= 1'b0;
      fix_lanes_q  <= {MLD_SPM_LANES{1'b0}};
      snoop_q      <= {MLD_SPM_LANES{1'b0}};
      dbe_valid_q  <= 1'b0;
      dbe_addr_q   <= {ADDR_W{1'b0}};
      sweep_done_q <= 1'b0;
    end else begin
      rd_q1        <= scrub_grant && in_read;
      rd_q2        <= rd_q1;
      dbe_valid_q  <= 1'b0;
      sweep_done_q <= 1'b0;

      if (scrub_grant) begin
        gap_q <= {{(GAP_W - 1) {1'b0}}, 1'b1};
      end else if (gap_q != GAP_HARD) begin
        gap_q <= gap_q + 1'b1;
      end

      // Collect client writes that land on the word after its read
      if (scrub_grant && in_read) begin
        snoop_q <= {MLD_SPM_LANES{1'b0}};
      end else begin
        snoop_q <= snoop_q | scrub_snoop_lanes;
      end

      case (state_q)
        MLD_SPM_SCRUB_READ: begin
          if (scrub_grant) begin
            state_q <= MLD_SPM_SCRUB_WAIT;
          end
        end
        MLD_SPM_SCRUB_WAIT: begin
          if (rd_q2) begin
            fix_lanes_q <= bank_rd_corr;
            dbe_valid_q <= |bank_rd_unc;
            dbe_addr_q  <= {word_q, dbe_lane, 2'b00};
            state_q     <= MLD_SPM_SCRUB_WRITE;
          end
        end
        default: begin
          if (word_end) begin
            word_q       <= word_q + 1'b1;
            sweep_done_q <= (word_q == last_word);
            state_q      <= MLD_SPM_SCRUB_READ;
          end
        end
      endcase
    end
  end

  // Hold the corrected word for write-back
  always @(posedge clk) begin
    if (state_q == MLD_SPM_SCRUB_WAIT && rd_q2) begin
      fix_data_q <= bank_rd_data;
    end
  end

endmodule
