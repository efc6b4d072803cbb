// Passing tiles beside a witness run
package mld_top_rcase_third_column_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;
  import mld_top_random_pkg::*;

  class mld_top_rcase_third_column extends mld_top_random;
    function new(mld_top_tests env);
      super.new(env);
    endfunction

    // Replay the listed jobs of the seed with every issue, verdict, release and counter shown
    task replay_shown(int keep[$]);
      mld_top_rcase_padding_fatal_pkg::mld_top_rcase_padding_fatal replayer = new(env);
      env.top.show_counts = 1;
      replayer.replay(40, keep);
      env.top.show_counts = 0;
    endtask

    // Seed 3136 job 21 on the map of columns 1 and 8 that jobs 12 and 17 commit
    //
    // Bit 5 of physical column 6 is stuck at 1, so it is the third column, and tile 3 ends FATAL after its
    // third-column witness run. Tile 4 was issued before the fault was located and computes logical column 5
    // on physical column 6. Its error lies below the check bound, so it passes and is released while the
    // witness run is out, and its stored bytes must equal the model's tile run with the stuck bit.
    task third_column_beside();
      int keep[$] = '{12, 17, 21};
      replay_shown(keep);
    endtask

    // The same job on the map of column 1 alone, where physical column 6 again computes logical column 5
    // and every tile passes, so the job ends NONE
    task second_column_beside();
      int keep[$] = '{12, 21};
      replay_shown(keep);
    endtask

    // Run the named case, or leave found clear for a name of another group
    static task run(mld_top_tests env, string name, output bit found);
      mld_top_rcase_third_column test = new(env);
      found = 1;
      case (name)
        "rand_third_column_beside": test.third_column_beside();
        "rand_second_column_beside": test.second_column_beside();
        default: found = 0;
      endcase
    endtask
  endclass
endpackage
