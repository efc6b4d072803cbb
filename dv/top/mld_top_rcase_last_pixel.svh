// Window output rows that hold their result
package mld_top_rcase_last_pixel_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;
  import mld_top_random_pkg::*;

  class mld_top_rcase_last_pixel extends mld_top_random;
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

    // Max pooling of seed 2075 job 12, E5M2 H 5 W 8 C 33, kernel 1x2, dilation 1,3, padding 1,0,0,0. Channel 32
    // of every input pixel holds 1.0, so that the last pixel of the second block gives 1.0.
    function mld_rand_job last_pixel_case(bit fill_equal);
      mld_rand_job r = new();
      mld_job job;
      longint last;
      int one = 8'h3C;
      r.wj = conv.make_window(OP_MAXPOOL, FMT_E5M2, OFMT_E5M2, 5, 8, 33, 0, 1, 2, 1, 1, 1, 3, 1, 0, 0, 0);
      r.wj.job.expect_code = -1;
      job = r.wj.job;
      for (int p = 0; p < r.wj.h * r.wj.w; p++) tbgen_element(job.d.a_addr, FMT_E5M2, r.wj.h * r.wj.w, p, 32, one);

      // Put the result or another code into the output byte before the job
      last = job.d.c_addr + r.wj.out_size() - 32;
      tbmem_wr8(last, fill_equal ? one : one ^ 8'h01);
      return r;
    endfunction

    // Run one case and name the writes that the write check refused during it
    task run_checked(string what, mld_rand_job r);
      longint bad_before = tbmem_bad_writes();
      longint out_lo;
      longint out_hi;
      run_case(what, r);
      out_lo = r.wj.job.d.c_addr;
      out_hi = out_lo + r.wj.out_size();
      $display("[rand] %0d: output tensor 0x%0h to 0x%0h, byte 0x%0h holds 0x%02h", env.top.cycles, out_lo, out_hi,
               out_hi - 32, tbmem_rd8(out_hi - 32));
      if (tbmem_bad_writes() != bad_before)
        env.fail($sformatf("%s: %0d bytes refused by the write check, the first at 0x%0h", what,
                           tbmem_bad_writes() - bad_before, tbmem_bad_write_first()));
    endtask

    // A window output whose last row already holds the result before the job
    //
    // The write check takes a window job's C region from the bytes that the model changed, so an output row that
    // already holds its result falls outside it, although the engine must write it. The variant with another
    // byte in that row runs first.
    task pool_last_pixel();
      start();
      run_checked("MAXPOOL E5M2 5x8x33, last pixel of block 1 differs from the result", last_pixel_case(0));
      run_checked("MAXPOOL E5M2 5x8x33, last pixel of block 1 equals the result", last_pixel_case(1));
    endtask

    // Seed 2075 job 12 alone, with the seed's operands, output fill and memory timing
    task pool_last_pixel_replay();
      mld_top_rcase_padding_fatal_pkg::mld_top_rcase_padding_fatal replayer = new(env);
      int keep[$] = '{12};
      replayer.replay(40, keep);
    endtask

    // Run the named case, or leave found clear for a name of another group
    static task run(mld_top_tests env, string name, output bit found);
      mld_top_rcase_last_pixel test = new(env);
      found = 1;
      case (name)
        "rand_pool_last_pixel": test.pool_last_pixel();
        "rand_pool_last_pixel_replay": test.pool_last_pixel_replay();
        default: found = 0;
      endcase
    endtask
  endclass
endpackage
