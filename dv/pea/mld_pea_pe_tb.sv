// PE numerics testbench

module mld_pea_pe_tb;
  import mld_pea_tb_pkg::*;

  `include "mld_defs.vh"

  localparam int L = 3;
  localparam int DEPTH = 2 + L;

  typedef struct {
    int int_mode;
    int fa;
    int abits;
    int fb;
    int bbits;
    int absa;
    int magrow;
    int skipa;
    int skipb;
    int psum;
    int expect_bits;
  } vec_t;

  logic clk = 0;
  always #5 clk = ~clk;

  logic [MLD_ACT_W-1:0] n_act, w_act;
  logic n_wld_valid, w_wld_valid;
  logic n_wld_buf, w_wld_buf;
  logic n_wld_int, w_wld_int;
  logic n_wld_absa, w_wld_absa;
  logic [ MLD_OP_W-1:0] n_wld_weight;
  logic [MLD_WOP_W-1:0] w_wld_weight;
  logic [31:0] n_psum_in, w_psum_in;
  logic [31:0] n_psum_out, w_psum_out;

  mld_pe_narrow #(
      .L(L)
  ) u_narrow (
      .clk(clk),
      .pe_act(n_act),
      .pe_wld_valid(n_wld_valid),
      .pe_wld_buf(n_wld_buf),
      .pe_wld_int(n_wld_int),
      .pe_wld_absa(n_wld_absa),
      .pe_wld_weight(n_wld_weight),
      .pe_psum_in(n_psum_in),
      .pe_psum_out(n_psum_out)
  );

  mld_pe_wide #(
      .L(L)
  ) u_wide (
      .clk(clk),
      .pe_act(w_act),
      .pe_wld_valid(w_wld_valid),
      .pe_wld_buf(w_wld_buf),
      .pe_wld_int(w_wld_int),
      .pe_wld_absa(w_wld_absa),
      .pe_wld_weight(w_wld_weight),
      .pe_psum_in(w_psum_in),
      .pe_psum_out(w_psum_out)
  );

  vec_t nv[$];
  vec_t wv[$];
  int errors = 0;
  int checked = 0;

  // Read one vector file
  task automatic load(string path, ref vec_t q[$]);
    int   fd;
    int   n;
    vec_t v;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    void'($fscanf(fd, "%d", n));
    for (int i = 0; i < n; i++) begin
      if ($fscanf(
              fd,
              "%h %h %h %h %h %h %h %h %h %h %h",
              v.int_mode,
              v.fa,
              v.abits,
              v.fb,
              v.bbits,
              v.absa,
              v.magrow,
              v.skipa,
              v.skipb,
              v.psum,
              v.expect_bits
          ) != 11)
        $fatal(1, "bad vector %0d in %s", i, path);
      q.push_back(v);
    end
    $fclose(fd);
    $display("[pe_tb] %s: %0d vectors", path, n);
  endtask

  function automatic logic [MLD_ACT_W-1:0] act_of(vec_t v, int buf_index);
    return {buf_index[0], v.magrow[0], unpack_narrow(v.fa, v.abits, v.skipa[0])};
  endfunction

  // Compare one result
  task automatic check(string name, int index, vec_t v, logic [31:0] got);
    checked++;
    if (got !== v.expect_bits[31:0]) begin
      errors++;
      if (errors <= 20)
        $display(
            "[pe_tb] %s vector %0d MISMATCH int=%0d fa=%0d a=%h fb=%0d b=%h absa=%0d magrow=%0d skip=%0d%0d c=%h got %h expected %h",
            name,
            index,
            v.int_mode,
            v.fa,
            v.abits,
            v.fb,
            v.bbits,
            v.absa,
            v.magrow,
            v.skipa,
            v.skipb,
            v.psum,
            got,
            v.expect_bits
        );
    end
  endtask

  initial begin
    string dir;
    int total;
    if (!$value$plusargs("vecdir=%s", dir)) dir = "build/pea";
    load({dir, "/pe_narrow.vec"}, nv);
    load({dir, "/pe_wide.vec"}, wv);
    total = (nv.size() > wv.size()) ? nv.size() : wv.size();

    // Vector i loads its weight in cycle i, reads it in cycle i+1 and meets its partial sum in cycle i+3
    for (int cyc = 0; cyc < total + DEPTH + 2; cyc++) begin
      @(posedge clk);
      #1;
      if (cyc >= DEPTH + 1 && cyc - DEPTH - 1 < nv.size())
        check("narrow", cyc - DEPTH - 1, nv[cyc-DEPTH-1], n_psum_out);
      if (cyc >= DEPTH + 1 && cyc - DEPTH - 1 < wv.size())
        check("wide", cyc - DEPTH - 1, wv[cyc-DEPTH-1], w_psum_out);

      n_wld_valid = cyc < nv.size();
      w_wld_valid = cyc < wv.size();
      n_wld_buf = cyc[0];
      w_wld_buf = cyc[0];
      n_wld_weight = $urandom;
      w_wld_weight = {$urandom, $urandom};
      n_wld_int = $urandom;
      w_wld_int = $urandom;
      n_wld_absa = $urandom;
      w_wld_absa = $urandom;
      if (cyc < nv.size()) begin
        vec_t v;
        v = nv[cyc];
        n_wld_int = v.int_mode[0];
        n_wld_absa = v.absa[0];
        n_wld_weight = pe_narrow_weight(unpack_narrow(v.fb, v.bbits, v.skipb[0]), v.int_mode[0]);
      end
      if (cyc < wv.size()) begin
        vec_t v;
        wop_t w;
        v = wv[cyc];
        w_wld_int = v.int_mode[0];
        w_wld_absa = v.absa[0];
        if (v.fb == FMT_FP32 || v.fb == FMT_INT16) w = unpack_wide(v.fb, v.bbits, v.skipb[0]);
        else w = widen(unpack_narrow(v.fb, v.bbits, v.skipb[0]), v.int_mode[0]);
        w_wld_weight = pe_wide_weight(w, v.int_mode[0]);
      end

      n_act = {$urandom, $urandom};
      w_act = {$urandom, $urandom};
      if (cyc >= 1 && cyc - 1 < nv.size()) n_act = act_of(nv[cyc-1], cyc - 1);
      if (cyc >= 1 && cyc - 1 < wv.size()) w_act = act_of(wv[cyc-1], cyc - 1);

      n_psum_in = $urandom;
      w_psum_in = $urandom;
      if (cyc >= 3 && cyc - 3 < nv.size()) n_psum_in = nv[cyc-3].psum;
      if (cyc >= 3 && cyc - 3 < wv.size()) w_psum_in = wv[cyc-3].psum;

      if (cyc > 0 && cyc % 5000 == 0)
        $display("[pe_tb] cycle %0d, %0d checked, %0d errors", cyc, checked, errors);
    end

    $display("[pe_tb] %0d results checked, %0d mismatches", checked, errors);
    if (checked != nv.size() + wv.size())
      $fatal(1, "checked %0d of %0d vectors", checked, nv.size() + wv.size());
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
