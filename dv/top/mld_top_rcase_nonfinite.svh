// Non-finite rule of the checker
package mld_top_rcase_nonfinite_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;
  import mld_top_random_pkg::*;

  class mld_top_rcase_nonfinite extends mld_top_random;
    // Every tile is one BF16 GEMM tile of K 8 and N 8 with raw FP32 output, so K is one pass at both sizes
    localparam int Depth = 8;
    localparam int Width = 8;
    localparam int Column = 3;
    localparam int Infinity = 16'h7F80;

    // Class of the tile that the non-finite rule gives
    typedef enum int {
      EXPECT_PASS,
      EXPECT_DATA_EXCEPTION,
      EXPECT_LOCATED
    } expect_e;

    function new(mld_top_tests env);
      super.new(env);
    endfunction

    task start();
      env.top.budget = 3_000_000;
      env.allow_alarms = 1;
      env.start_test(8);
      env.reg_write(REG_IRQ_ENABLE, 32'hF);
      env.mem.set_random(80, 10, 1);
    endtask

    // BF16 code of plus or minus 2^exponent
    function int pow2(int exponent, bit negative = 0);
      return (int'(negative) << 15) | ((exponent + 127) << 7);
    endfunction

    function void set_a(mld_rand_job r, int row, int k, int code);
      tbgen_element(r.wj.job.d.a_addr, FMT_BF16, r.wj.job.d.m, row, k, code);
    endfunction

    function void set_b(mld_rand_job r, int k, int column, int code);
      tbgen_element(r.wj.job.d.b_addr, FMT_BF16, Depth, k, column, code);
    endfunction

    // Start a GEMM with random operands in [-1, 1], or with A and B all zero
    function mld_rand_job gemm(int m, bit zero);
      mld_rand_job r = new();
      r.wj = new();
      r.wj.op = OP_GEMM;
      r.wj.job = env.make_gemm(FMT_BF16, FMT_BF16, OFMT_FP32, m, Width, Depth);
      r.wj.job.expect_code = -1;
      if (zero) begin
        for (int row = 0; row < m; row++)
          for (int k = 0; k < Depth; k++) set_a(r, row, k, 0);
        for (int k = 0; k < Depth; k++)
          for (int column = 0; column < Width; column++) set_b(r, k, column, 0);
      end
      return r;
    endfunction

    // Give A column sums of 1028 + 2^-6 + 2 in every k, so the three digit rows are nonzero, and row 5 only
    // 2^-8 in k 0. With weights of 256 or more in the column every value but row 5's has bit 30 set, so bit 30
    // stuck at 1 turns the 1.0 of row 5 into infinity and changes nothing else.
    function void stuck_rows(mld_rand_job r);
      int codes[8] = '{16'h4480, 16'h4000, 16'h3C80, 16'h3F00, 16'h3F00, 16'h0000, 16'h3F00, 16'h3F00};
      for (int row = 0; row < 8; row++)
        for (int k = 0; k < Depth; k++) set_a(r, row, k, codes[row]);
      set_a(r, 5, 0, pow2(-8));
    endfunction

    // Column weights of 256, and with big set a row 5 of 2^27 against a weight of 2^100 in column 6 at k 1.
    // The magnitude column value of row 5 is then 2^127 while the magnitude row value of the column stays near
    // 2^18.
    function mld_rand_job row_magnitude_tile(bit big);
      mld_rand_job r = gemm(8, 0);
      stuck_rows(r);
      for (int k = 0; k < Depth; k++) set_b(r, k, Column, 16'h4380);
      if (big) begin
        set_a(r, 5, 1, pow2(27));
        set_b(r, 1, Column, 0);
        set_b(r, 1, 6, pow2(100));
      end
      return r;
    endfunction

    // Column weights of 2^114 and row 5 of 2^-114, so the magnitude row value of the column is 1.008 * 2^127
    // while row 5 keeps a magnitude column value near 1.0
    function mld_rand_job column_magnitude_tile();
      mld_rand_job r = gemm(8, 0);
      stuck_rows(r);
      for (int k = 0; k < Depth; k++) set_b(r, k, Column, pow2(114));
      set_a(r, 5, 0, pow2(-114));
      return r;
    endfunction

    // Weights +-c, +-b, +-a and 1 in k order, with a, b, c of 255 * 2^118, 2^110 and 2^102 and every other
    // weight zero. The weight check row adds them to exactly 1.0. Their magnitudes add to 2^127 - 2^103 + 1,
    // which the array rounds to nearest as 2^127 - 2^103 on both magnitude rows while cse_wabs, rounded up,
    // is 2^127. Three rows of A with alternating scales keep every other value of the column at 2 or more
    // and its magnitude row value near 2^122.
    function mld_rand_job weight_magnitude_tile();
      int weights[Depth] = '{16'h767F, 16'hF67F, 16'h7A7F, 16'hFA7F, 16'h7E7F, 16'hFE7F, 16'h3F80, 16'h0000};
      mld_rand_job r = gemm(3, 1);
      for (int k = 0; k < Depth; k++) begin
        int odd = k % 2;
        set_a(r, 0, k, pow2(-4 - odd));
        set_a(r, 1, k, pow2(-13 - odd));
        set_a(r, 2, k, pow2(-22 - odd));
        set_b(r, k, Column, weights[k]);
      end
      return r;
    endfunction

    // A row 0 of 2^64 in k 0 against weights of 2^61 in columns 0 to 3 and -2^61 in columns 4 to 7. The
    // data and checksum values stay finite and only the magnitude column (and its mirror) overflows.
    function mld_rand_job magnitude_column_tile();
      mld_rand_job r = gemm(8, 1);
      set_a(r, 0, 0, pow2(64));
      for (int column = 0; column < Width; column++) set_b(r, 0, column, pow2(61, column >= 4));
      return r;
    endfunction

    // Rows of +-2^64 in k 0 against a weight of 2^62 in the column. Every data value is finite and the column
    // sums of A cancel, so only the magnitude row overflows.
    function mld_rand_job magnitude_row_overflow_tile();
      mld_rand_job r = gemm(8, 0);
      for (int row = 0; row < 8; row++)
        for (int k = 0; k < Depth; k++) set_a(r, row, k, k == 0 ? pow2(64, row % 2 == 1) : 0);
      set_b(r, 0, Column, pow2(62));
      return r;
    endfunction

    // Print the design's verdict of every run of the last job's tiles
    function void report_verdicts(string what);
      for (int id = 0; id < env.top.TileMax; id++)
        for (int attempt = 0; attempt < 3; attempt++)
          if (env.top.verdict_at[id][attempt] >= 0)
            $display("[nonfinite] %s: tile %0d run %0d verdict class %0d", what, id, attempt,
                     env.top.verdict_class[id][attempt]);
    endfunction

    // Check that the model ends the job as the rule requires, run it, and put the map back to empty
    task run_expect(string what, mld_rand_job r, expect_e expected, bit stuck);
      longint map;
      longint want_map = expected == EXPECT_LOCATED ? 64'd1 << Column : 64'd0;
      int want_exceptions = expected == EXPECT_DATA_EXCEPTION ? 1 : 0;
      if (stuck) begin
        what = $sformatf("%s, bit 30 of physical column %0d stuck at 1", what, Column);
        env.stuck(Column, 30, 1);
        sb_fault_stuck(Column, 30, 1);
      end
      run_case(what, r);
      report_verdicts(what);
      env.stuck_clear();
      sb_fault_clear();

      // Compare the model with the class the rule gives
      map = {32'(r.wj.job.st[14]), 32'(r.wj.job.st[13])};
      if (r.wj.job.model_code != ERR_NONE || map != want_map || r.wj.job.st[6] != want_exceptions ||
          (expected != EXPECT_LOCATED && r.wj.job.st[5] != 0))
        env.fail($sformatf("%s: the model ends with code 0x%02h, map 0x%0h, %0d retries and %0d data exceptions",
                           what, r.wj.job.model_code, map, r.wj.job.st[5], r.wj.job.st[6]));
      env.expect_map({"after ", what}, map);

      // Start the next case from an empty map whatever the design committed
      env.reg_write(REG_FAULT_MAP_LO, 0);
      env.reg_write(REG_FAULT_MAP_HI, 0);
      env.fmap_lo = 0;
      env.fmap_hi = 0;
    endtask

    // Tiles that hold a non-finite value or an overflowing magnitude with no fault
    task data();
      mld_rand_job r;
      start();
      run_expect("row magnitude tile, no fault", row_magnitude_tile(1), EXPECT_PASS, 0);
      run_expect("column magnitude tile, no fault", column_magnitude_tile(), EXPECT_PASS, 0);
      run_expect("weight magnitude tile, no fault", weight_magnitude_tile(), EXPECT_PASS, 0);
      run_expect("magnitude column overflow alone", magnitude_column_tile(), EXPECT_DATA_EXCEPTION, 0);
      run_expect("magnitude row overflow with finite data", magnitude_row_overflow_tile(), EXPECT_DATA_EXCEPTION, 0);

      // Give the column magnitude tile an infinite weight in k 2
      r = column_magnitude_tile();
      set_b(r, 2, Column, Infinity);
      run_expect("column magnitude tile with an infinite weight", r, EXPECT_DATA_EXCEPTION, 0);
    endtask

    // A stuck bit that turns one finite result into infinity, held back by one magnitude each, then located
    task fault();
      start();
      run_expect("row magnitude 2^127", row_magnitude_tile(1), EXPECT_DATA_EXCEPTION, 1);
      run_expect("column magnitude row 2^127", column_magnitude_tile(), EXPECT_DATA_EXCEPTION, 1);
      run_expect("cse_wabs 2^127 on the weight check row", weight_magnitude_tile(), EXPECT_DATA_EXCEPTION, 1);
      run_expect("every magnitude small, no fault", row_magnitude_tile(0), EXPECT_PASS, 0);
      run_expect("every magnitude small", row_magnitude_tile(0), EXPECT_LOCATED, 1);
    endtask

    // Run the named case, or leave found clear for a name of another group
    static task run(mld_top_tests env, string name, output bit found);
      mld_top_rcase_nonfinite test = new(env);
      found = 1;
      case (name)
        "nonfinite_data": test.data();
        "nonfinite_fault": test.fault();
        default: found = 0;
      endcase
    endtask
  endclass
endpackage
