// Directed cases from random seeds, group f
package mld_top_rcase_f_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;
  import mld_top_random_pkg::*;

  class mld_top_rcase_f extends mld_top_random;
    function new(mld_top_tests env);
      super.new(env);
    endfunction

    // Run the named case, or leave found clear for a name of another group
    static task run(mld_top_tests env, string name, output bit found);
      mld_top_rcase_f test = new(env);
      found = 1;
      case (name)
        default: found = 0;
      endcase
    endtask
  endclass
endpackage
