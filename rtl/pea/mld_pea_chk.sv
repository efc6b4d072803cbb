// Array checker

// The assertions disable on rst_n synchronously while the flops reset on it asynchronously
/* verilator lint_off SYNCASYNCNET */

module mld_pea_chk #(
    parameter int ROWS = 32,
    parameter int DCOLS = 32,
    parameter int L = 3,
    parameter bit RELOAD_CHECK = 1
) (
    input logic clk,
    input logic rst_n,
    input logic feed_row_valid,
    input logic feed_row_check,
    input logic feed_wld_valid,
    input logic [$clog2(ROWS)-1:0] feed_wld_k,
    // The two columns that may take p+1 have no select assertion
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [(DCOLS+3)*2-1:0] feed_wld_sel,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [(DCOLS+3)*ROWS*23-1:0] bc_act,
    input logic pea_res_valid,
    input logic pea_res_valid_dup
);
  // Only part of the shared constants is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_pea_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int PCOLS = DCOLS + 3;
  localparam int HIST = MLD_PEA_BC + L * (ROWS - 1);
  localparam int PASS_W = 2;
  localparam int PASS_HIST = (ROWS > 1) ? L * (ROWS - 1) : 1;

  initial begin
    assert (L >= MLD_PEA_ADD)
    else $error("mld_pea needs L >= %0d, got %0d", MLD_PEA_ADD, L);
    assert (DCOLS >= 3)
    else $error("mld_pea needs DCOLS >= 3, got %0d", DCOLS);
  end

  // Switches for the forced-fault tests, which break these rules on purpose
  bit valid_dup_on = 1'b1;
  bit wld_k_range_on = 1'b1;
  bit sel_legal_on = 1'b1;
  bit load_trails_reader_on = 1'b1;
  bit load_before_reader_on = 1'b1;

  // Duplicate row valid
  a_valid_dup :
  assert property (@(posedge clk) disable iff (!rst_n || !valid_dup_on) pea_res_valid == pea_res_valid_dup);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {feed_row_valid, feed_wld_valid}
  ));

  a_wld_k_range :
  assert property (@(posedge clk) disable iff (!rst_n || !wld_k_range_on)
      feed_wld_valid |-> 32'(feed_wld_k) < ROWS);

  // Select codes
  genvar c;
  genvar j;
  generate
    for (c = 0; c < PCOLS; c = c + 1) begin : g_sel
      if (c != DCOLS - 1 && c != DCOLS) begin : g_no_p1
        a_sel_legal :
        assert property (@(posedge clk) disable iff (!rst_n || !sel_legal_on)
            feed_wld_valid |-> feed_wld_sel[c*MLD_SEL_W+:MLD_SEL_W] != MLD_SEL_P1);
      end
    end
  endgenerate

  // Delay the row valid to the read cycle of each lane
  logic [HIST-1:0] row_hist_q;
  logic [MLD_PEA_BC-1:0] check_hist_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_hist_q   <= '0;
      check_hist_q <= '0;
    end else begin
      row_hist_q   <= {row_hist_q[HIST-2:0], feed_row_valid};
      check_hist_q <= {check_hist_q[MLD_PEA_BC-2:0], feed_row_check};
    end
  end

  // Number the passes of each buffer at row 0
  // Check rows of a pass can enter among the data rows of the next pass, so only a data row on
  // the other buffer starts a pass, and a check row belongs to the last pass on its own buffer.
  wire row0_read = row_hist_q[MLD_PEA_BC-1];
  wire row0_check = check_hist_q[MLD_PEA_BC-1];
  wire row0_buf = bc_act[MLD_ACT_BUFSEL];
  logic data_seen_q;
  logic data_buf_q;
  logic [PASS_W-1:0] row_pass_q[2];
  logic [PASS_W-1:0] row0_pass[2];
  logic new_pass;

  always_comb begin
    new_pass = row0_read && !row0_check && (!data_seen_q || data_buf_q != row0_buf);
    row0_pass[0] = row_pass_q[0];
    row0_pass[1] = row_pass_q[1];
    if (new_pass) row0_pass[row0_buf] = row_pass_q[row0_buf] + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_seen_q <= 1'b0;
      data_buf_q <= 1'b0;
      row_pass_q[0] <= '0;
      row_pass_q[1] <= '0;
    end else begin
      if (row0_read && !row0_check) begin
        data_seen_q <= 1'b1;
        data_buf_q  <= row0_buf;
      end
      row_pass_q[0] <= row0_pass[0];
      row_pass_q[1] <= row0_pass[1];
    end
  end

  // Carry the pass numbers of each row down with it
  logic [2*PASS_W-1:0] pass_hist_q[PASS_HIST];
  always_ff @(posedge clk) begin
    pass_hist_q[0] <= {row0_pass[1], row0_pass[0]};
    for (int i = 1; i < PASS_HIST; i++) pass_hist_q[i] <= pass_hist_q[i-1];
  end

  // Track reads and captures of both buffers at every PE
  generate
    for (c = 0; c < PCOLS; c = c + 1) begin : g_col
      wire [ROWS-1:0] cap = mld_pea.g_col[c].u_col.pe_cap;
      wire [ROWS-1:0] cap_buf = mld_pea.g_col[c].u_col.pe_cap_buf;

      for (j = 0; j < ROWS; j = j + 1) begin : g_pe
        localparam int READ_DELAY = MLD_PEA_BC + L * j;
        wire read = row_hist_q[READ_DELAY-1];
        wire read_buf = bc_act[(c*ROWS+j)*MLD_ACT_W+MLD_ACT_BUFSEL];
        wire [2*PASS_W-1:0] pass_pair;
        wire [PASS_W-1:0] read_pass = pass_pair[read_buf*PASS_W+:PASS_W];
        logic [1:0] loaded_q;
        logic [1:0] current_q;
        logic [1:0] armed_q;
        logic [PASS_W-1:0] load_pass_q[2];
        logic [PASS_W-1:0] lag;
        logic overtaken;
        logic stale;

        if (j == 0) begin : g_top
          assign pass_pair = {row0_pass[1], row0_pass[0]};
        end else begin : g_down
          assign pass_pair = pass_hist_q[L*j-1];
        end

        // Compare the pass of the row with the loads of its buffer
        // The lag is 0 on a legal read. It is 1 when the row's weights have not arrived yet and
        // -1 when the pass two later has already overwritten them. A load that lands while its
        // buffer is still current must also see a row of the other pass first.
        always_comb begin
          lag = read_pass - load_pass_q[read_buf];
          overtaken = read && (armed_q[read_buf] || (RELOAD_CHECK && lag == '1));
          stale = read && (!loaded_q[read_buf] || (RELOAD_CHECK && lag != '0 && lag != '1));
        end

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            loaded_q <= '0;
            current_q <= '0;
            armed_q <= '0;
            load_pass_q[0] <= '0;
            load_pass_q[1] <= '0;
          end else begin
            if (read) begin
              current_q[read_buf] <= 1'b1;
              current_q[!read_buf] <= 1'b0;
              armed_q[read_buf] <= 1'b0;
              armed_q[!read_buf] <= 1'b0;
            end
            if (cap[j]) begin
              loaded_q[cap_buf[j]] <= 1'b1;
              load_pass_q[cap_buf[j]] <= load_pass_q[cap_buf[j]] + 1'b1;
              armed_q[cap_buf[j]] <= read ? (read_buf == cap_buf[j]) : current_q[cap_buf[j]];
            end
          end
        end

        a_load_trails_reader :
        assert property (@(posedge clk) disable iff (!rst_n || !load_trails_reader_on) !overtaken)
        else
          $error(
              "column %0d row %0d: weight load overtook a row reading buffer %0d", c, j, read_buf
          );

        a_load_before_reader :
        assert property (@(posedge clk) disable iff (!rst_n || !load_before_reader_on) !stale)
        else
          $error(
              "column %0d row %0d: row read buffer %0d before its weights arrived", c, j, read_buf
          );
      end
    end
  endgenerate

endmodule

bind mld_pea mld_pea_chk #(
    .ROWS (ROWS),
    .DCOLS(DCOLS),
    .L    (L)
) u_pea_chk (
    .clk(clk),
    .rst_n(rst_n),
    .feed_row_valid(feed_row_valid),
    .feed_row_check(feed_row_tag[MLD_RT_KIND_LSB+:MLD_RK_W] != MLD_RK_DATA),
    .feed_wld_valid(feed_wld_valid),
    .feed_wld_k(feed_wld_k),
    .feed_wld_sel(feed_wld_sel),
    .bc_act(bc_act),
    .pea_res_valid(pea_res_valid),
    .pea_res_valid_dup(pea_res_valid_dup)
);
