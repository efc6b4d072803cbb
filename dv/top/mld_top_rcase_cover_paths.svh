// Directed cases for cover bins
package mld_top_rcase_cover_paths_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;
  import mld_top_random_pkg::*;

  class mld_top_rcase_cover_paths extends mld_top_random;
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

    // Give the number of paths of one kind counted so far
    function int paths(int path);
      return env.top.path_seen[path];
    endfunction

    // Print the paths of the last case and fail unless it took the one expected
    function void expect_path(string what, int path, int earlier[10], bit show = 1);
      foreach (earlier[kind])
        if (show && paths(kind) != earlier[kind])
          $display("[rand] %s: %0d %s paths", what, paths(kind) - earlier[kind], coverage.path_bins[kind]);
      if (paths(path) == earlier[path]) env.fail($sformatf("%s: no %s path seen", what, coverage.path_bins[path]));
    endfunction

    function void take_paths(output int earlier[10]);
      foreach (earlier[kind]) earlier[kind] = paths(kind);
    endfunction

    // INT8 GEMM to INT32, several tiles deep and wide
    function mld_rand_job int8_gemm(int m, int n, int k);
      mld_rand_job r = new();
      r.wj = new();
      r.wj.op = OP_GEMM;
      r.wj.job = env.make_gemm(FMT_INT8, FMT_INT8, OFMT_INT32, m, n, k);
      r.wj.job.expect_code = -1;
      return r;
    endfunction

    // Run a GEMM with bit 20 of one physical column stuck at 1 and keep the map the model gives
    task run_stuck(string what, int column);
      mld_rand_job r = int8_gemm(64, 3 * env.dcols, 64);
      longint map;
      env.stuck(column, 20, 1);
      sb_fault_stuck(column, 20, 1);
      r.retries_max = 4;
      r.wj.job.unchecked_words |= 1 << 5;
      run_case($sformatf("%s, bit 20 of physical column %0d stuck at 1", what, column), r);
      map = {32'(r.wj.job.st[14]), 32'(r.wj.job.st[13])};
      if (r.wj.job.model_code != ERR_FATAL) env.expect_map({"after ", what}, map);
      env.stuck_clear();
      sb_fault_clear();
    endtask

    // Start the next case from an empty map
    task clear_map();
      env.reg_write(REG_FAULT_MAP_LO, 0);
      env.reg_write(REG_FAULT_MAP_HI, 0);
      env.fmap_lo = 0;
      env.fmap_hi = 0;
    endtask

    // Stuck spare, then three stuck data columns one after another on the growing map
    task column_paths();
      int earlier[10];
      start();
      env.top.show_counts = 1;

      // Spare that fails as the mirror of the magnitude column on consecutive tiles
      take_paths(earlier);
      run_stuck("stuck spare", env.dcols + 2);
      expect_path("stuck spare", 3, earlier);
      clear_map();

      // First column, then a second that narrows the map, then a third
      take_paths(earlier);
      run_stuck("first column", 1);
      expect_path("first column", 4, earlier);
      take_paths(earlier);
      run_stuck("second column", 3);
      expect_path("second column", 5, earlier);
      expect_path("second column", 6, earlier, 0);
      take_paths(earlier);
      run_stuck("third column", 5);
      expect_path("third column", 7, earlier);
      expect_path("third column", 9, earlier, 0);
      clear_map();
    endtask

    // Lane mismatch on the tile end of a one-tile GEMM and of its retry
    task lane_twice();
      mld_rand_job r;
      int earlier[10];
      start();
      r = int8_gemm(env.rows, env.dcols, 32);
      take_paths(earlier);
      env.top.lane_bad_hits = 0;
      env.top.lane_bad_left = 2;
      r.wj.job.expect_code = ERR_FATAL;
      r.alarm_ok = 1;
      run_case("one-tile INT8 GEMM, lane mismatch on both runs", r);
      if (env.top.lane_bad_hits != 2) env.fail($sformatf("%0d tile ends forced, 2 expected", env.top.lane_bad_hits));
      env.top.lane_bad_left = 0;
      expect_path("lane mismatch twice", 8, earlier);
    endtask

    // Feature maps and output channels above 256
    task large_sizes();
      mld_rand_job r;
      start();
      r = window_case(OP_MAXPOOL, FMT_INT8, OFMT_INT8, 260, 1, 1, 1, 1, 1, 0, 0, 0, 0);
      run_case("INT8 max pooling, H 260", r);
      r = new();
      r.wj = conv.make_window(OP_AVGPOOL, FMT_BF16, OFMT_BF16, 1, 260, 1, 0, 1, 1, 1, 2, 1, 1, 0, 0, 0, 0);
      r.wj.job.expect_code = -1;
      run_case("BF16 average pooling, W 260, stride 2", r);
      r = new();
      r.wj = conv.make_window(OP_CONV, FMT_E4M3, OFMT_FP32, 1, 1, 1, 260, 1, 1, 1, 1, 1, 1, 0, 0, 0, 0);
      r.wj.job.expect_code = -1;
      run_case("E4M3 1x1 convolution, CO 260", r);
    endtask

    // Run the named case, or leave found clear for a name of another group
    static task run(mld_top_tests env, string name, output bit found);
      mld_top_rcase_cover_paths test = new(env);
      found = 1;
      case (name)
        "rand_column_paths": test.column_paths();
        "rand_lane_twice": test.lane_twice();
        "rand_large_sizes": test.large_sizes();
        default: found = 0;
      endcase
    endtask
  endclass
endpackage
