// Stuck-at-0 column on a narrowed map
package mld_top_rcase_narrowing_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;
  import mld_top_random_pkg::*;

  class mld_top_rcase_narrowing extends mld_top_random;
    function new(mld_top_tests env);
      super.new(env);
    endfunction

    // A stuck-at-0 column whose witness passes on a narrowed map, from seed 2070
    //
    // Job 29 commits column 2, so physical column 8 computes logical column DCOLS-1 in job 37. Bit 5 of
    // column 8 stuck at 0 then fails twelve tiles, and each witness retry on the narrowed map computes
    // zeros and passes. The column is never committed, and some tiles fail while another tile's diagnosis
    // of column 8 runs.
    task stuck_witness_zero();
      mld_top_rcase_padding_fatal_pkg::mld_top_rcase_padding_fatal replayer = new(env);
      int keep[$] = '{29, 37};
      env.top.show_counts = 1;
      replayer.replay(40, keep);
      env.top.show_counts = 0;
    endtask

    // Run the named case, or leave found clear for a name of another group
    static task run(mld_top_tests env, string name, output bit found);
      mld_top_rcase_narrowing test = new(env);
      found = 1;
      case (name)
        "rand_stuck_witness_zero": test.stuck_witness_zero();
        default: found = 0;
      endcase
    endtask
  endclass
endpackage
