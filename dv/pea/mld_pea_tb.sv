// Array testbench

module mld_pea_tb;
  import mld_pea_tb_pkg::*;

  parameter int ROWS = 8;
  parameter int DCOLS = 8;
  parameter int L = 3;

  `include "mld_defs.vh"
  `include "mld_pea_defs.vh"

  localparam int PCOLS = DCOLS + 3;
  localparam int KW = $clog2(ROWS);
  localparam int LAT_DOC = 4 + L * ROWS;

  typedef int sel_t[PCOLS];
  typedef int wrow_t[DCOLS+2];
  typedef int lane_t[ROWS];
  typedef logic [31:0] res_t[PCOLS];

  logic clk = 0;
  always #5 clk = ~clk;
  logic rst_n;

  logic [ROWS*MLD_ACT_W-1:0] feed_act;
  logic feed_row_valid;
  logic [MLD_RT_W-1:0] feed_row_tag;
  logic feed_wld_valid;
  logic [KW-1:0] feed_wld_k;
  logic feed_wld_buf;
  logic feed_wld_int;
  logic [DCOLS*MLD_OP_W-1:0] feed_wld_narrow;
  logic [2*MLD_WOP_W-1:0] feed_wld_wide;
  logic [PCOLS*MLD_SEL_W-1:0] feed_wld_sel;
  logic pea_res_valid;
  logic pea_res_valid_dup;
  logic [MLD_RT_W-1:0] pea_res_tag;
  logic [PCOLS*32-1:0] pea_res_data;

  mld_pea #(
      .ROWS (ROWS),
      .DCOLS(DCOLS),
      .L    (L)
  ) u_pea (
      .clk(clk),
      .rst_n(rst_n),
      .feed_act(feed_act),
      .feed_row_valid(feed_row_valid),
      .feed_row_tag(feed_row_tag),
      .feed_wld_valid(feed_wld_valid),
      .feed_wld_k(feed_wld_k),
      .feed_wld_buf(feed_wld_buf),
      .feed_wld_int(feed_wld_int),
      .feed_wld_narrow(feed_wld_narrow),
      .feed_wld_wide(feed_wld_wide),
      .feed_wld_sel(feed_wld_sel),
      .pea_res_valid(pea_res_valid),
      .pea_res_valid_dup(pea_res_valid_dup),
      .pea_res_tag(pea_res_tag),
      .pea_res_data(pea_res_data)
  );

  // Program
  int p_w0[$], p_buf[$], p_int[$], p_fa[$], p_fb[$], p_fw[$];
  sel_t p_sel[$];
  wrow_t w_skip[$], w_bits[$];
  int r_cycle[$], r_pass[$], r_tag[$], r_magrow[$];
  lane_t a_skip[$], a_bits[$];
  res_t r_expect[$];
  int wld_at[int];
  int row_at[int];
  int r_order[$];
  int last_cycle = 0;

  task automatic load(string path);
    int fd, rows, dcols, npass, nrows, v0, v1;
    sel_t sel;
    wrow_t ws, wb;
    lane_t as, ab;
    res_t ex;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    void'($fscanf(fd, "%d %d %d", rows, dcols, npass));
    if (rows != ROWS || dcols != DCOLS)
      $fatal(1, "program is %0dx%0d, bench is %0dx%0d", rows, dcols, ROWS, DCOLS);
    for (int p = 0; p < npass; p++) begin
      int w0, b, im, fa, fb, fw;
      void'($fscanf(fd, "%d %d %d %d %d %d %d", w0, b, im, fa, fb, fw, nrows));
      p_w0.push_back(w0);
      p_buf.push_back(b);
      p_int.push_back(im);
      p_fa.push_back(fa);
      p_fb.push_back(fb);
      p_fw.push_back(fw);
      for (int c = 0; c < PCOLS; c++) void'($fscanf(fd, "%d", sel[c]));
      p_sel.push_back(sel);
      for (int k = 0; k < ROWS; k++) begin
        for (int l = 0; l < DCOLS + 2; l++) begin
          if ($fscanf(fd, "%d %h", v0, v1) != 2) $fatal(1, "bad weight row in pass %0d", p);
          ws[l] = v0;
          wb[l] = v1;
        end
        w_skip.push_back(ws);
        w_bits.push_back(wb);
        if (wld_at.exists(w0 + k)) $fatal(1, "two weight rows at cycle %0d", w0 + k);
        wld_at[w0+k] = p * ROWS + k;
      end
      for (int r = 0; r < nrows; r++) begin
        int cyc, tag, mag;
        void'($fscanf(fd, "%d %h %d", cyc, tag, mag));
        for (int k = 0; k < ROWS; k++) begin
          if ($fscanf(fd, "%d %h", v0, v1) != 2) $fatal(1, "bad data row in pass %0d", p);
          as[k] = v0;
          ab[k] = v1;
        end
        for (int c = 0; c < PCOLS; c++)
        if ($fscanf(fd, "%h", ex[c]) != 1) $fatal(1, "bad expected row in pass %0d", p);
        if (row_at.exists(cyc)) $fatal(1, "two rows at cycle %0d", cyc);
        row_at[cyc] = r_cycle.size();
        r_cycle.push_back(cyc);
        r_pass.push_back(p);
        r_tag.push_back(tag);
        r_magrow.push_back(mag);
        a_skip.push_back(as);
        a_bits.push_back(ab);
        r_expect.push_back(ex);
        if (cyc > last_cycle) last_cycle = cyc;
      end
    end
    $fclose(fd);

    // Expect the results in entry order, as check rows can enter among the next pass's rows
    for (int cyc = 0; cyc <= last_cycle; cyc++)
      if (row_at.exists(cyc)) r_order.push_back(row_at[cyc]);
    $display("[pea_tb] %s: %0d passes, %0d rows, last row at cycle %0d", path, npass,
             r_cycle.size(), last_cycle);
  endtask

  // Drive one cycle of stimulus, with random values wherever nothing is valid
  task automatic drive(int cyc);
    feed_wld_valid = 0;
    feed_wld_k = KW'($urandom);
    feed_wld_buf = 1'($urandom);
    feed_wld_int = 1'($urandom);
    for (int l = 0; l < DCOLS; l++)
      feed_wld_narrow[l*MLD_OP_W+:MLD_OP_W] = MLD_OP_W'({$urandom, $urandom});
    feed_wld_wide = {$urandom, $urandom, $urandom};
    feed_wld_sel  = {$urandom, $urandom, $urandom};
    if (wld_at.exists(cyc)) begin
      int p, k;
      p = wld_at[cyc] / ROWS;
      k = wld_at[cyc] % ROWS;
      feed_wld_valid = 1;
      feed_wld_k = KW'(k);
      feed_wld_buf = p_buf[p][0];
      feed_wld_int = p_int[p][0];
      for (int l = 0; l < DCOLS; l++)
      feed_wld_narrow[l*MLD_OP_W+:MLD_OP_W] =
          unpack_narrow(p_fb[p], w_bits[wld_at[cyc]][l], w_skip[wld_at[cyc]][l][0]);
      for (int l = 0; l < 2; l++)
      feed_wld_wide[l*MLD_WOP_W+:MLD_WOP_W] =
          unpack_wide(p_fw[p], w_bits[wld_at[cyc]][DCOLS+l], w_skip[wld_at[cyc]][DCOLS+l][0]);
      for (int c = 0; c < PCOLS; c++)
      feed_wld_sel[c*MLD_SEL_W+:MLD_SEL_W] = MLD_SEL_W'(p_sel[p][c]);
    end

    feed_row_valid = 0;
    feed_row_tag   = MLD_RT_W'($urandom);
    if (row_at.exists(cyc)) begin
      feed_row_valid = 1;
      feed_row_tag   = MLD_RT_W'(r_tag[row_at[cyc]]);
    end

    // Skew lane k by L*k cycles
    for (int k = 0; k < ROWS; k++) begin
      feed_act[k*MLD_ACT_W+:MLD_ACT_W] = MLD_ACT_W'({$urandom, $urandom});
      if (row_at.exists(cyc - L * k)) begin
        int r, p;
        r = row_at[cyc-L*k];
        p = r_pass[r];
        feed_act[k*MLD_ACT_W+:MLD_ACT_W] = {
          p_buf[p][0], r_magrow[r][0], unpack_narrow(p_fa[p], a_bits[r][k], a_skip[r][k][0])
        };
      end
    end
  endtask

  int next_row = 0;
  int errors = 0;
  int words = 0;

  // Compare one result row
  task automatic check(int cyc);
    int r;
    if (pea_res_valid_dup !== pea_res_valid) begin
      errors++;
      $display("[pea_tb] cycle %0d: duplicate valid %b differs from valid %b", cyc,
               pea_res_valid_dup, pea_res_valid);
    end
    if (pea_res_valid !== 1'b1) return;
    if (next_row >= r_cycle.size()) begin
      errors++;
      $display("[pea_tb] cycle %0d: unexpected result row", cyc);
      return;
    end
    r = r_order[next_row++];
    if (cyc - r_cycle[r] != LAT_DOC) begin
      errors++;
      $display("[pea_tb] row %0d: latency %0d, expected %0d", r, cyc - r_cycle[r], LAT_DOC);
    end
    if (pea_res_tag !== MLD_RT_W'(r_tag[r])) begin
      errors++;
      $display("[pea_tb] row %0d: tag %h, expected %h", r, pea_res_tag, r_tag[r]);
    end
    for (int c = 0; c < PCOLS; c++) begin
      words++;
      if (pea_res_data[c*32+:32] !== r_expect[r][c]) begin
        errors++;
        if (errors <= 20)
          $display(
              "[pea_tb] row %0d pass %0d column %0d sel %0d int %0d fa %0d fb %0d: got %h expected %h",
              r,
              r_pass[r],
              c,
              p_sel[r_pass[r]][c],
              p_int[r_pass[r]],
              p_fa[r_pass[r]],
              p_fb[r_pass[r]],
              pea_res_data[c*32+:32],
              r_expect[r][c]
          );
      end
    end
    if (next_row % 100 == 0) $display("[pea_tb] %0d rows checked, %0d errors", next_row, errors);
  endtask

  initial begin
    string prog;
    if (!$value$plusargs("prog=%s", prog)) prog = "build/pea/array_r8.prog";
    if (mld_pea_lat(ROWS, L) != LAT_DOC)
      $fatal(1, "mld_pea_lat gives %0d, expected %0d", mld_pea_lat(ROWS, L), LAT_DOC);
    load(prog);
    rst_n = 0;
    drive(-100);
    repeat (2) @(posedge clk);
    #1 rst_n = 1;
    for (int cyc = 2; cyc <= last_cycle + LAT_DOC + 8; cyc++) begin
      check(cyc);
      drive(cyc);
      @(posedge clk);
      #1;
    end
    $display("[pea_tb] %0d of %0d rows, %0d result words checked, %0d errors", next_row,
             r_cycle.size(), words, errors);
    if (next_row != r_cycle.size())
      $fatal(1, "only %0d of %0d rows came out", next_row, r_cycle.size());
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
