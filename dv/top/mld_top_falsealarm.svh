// False-alarm run through the design
package mld_top_falsealarm_pkg;
  import mld_tb_pkg::*;
  import mld_top_tb_pkg::*;

  class mld_top_falsealarm;
    localparam int Sets = 4;
    localparam int BatchJobs = 4;

    mld_top_tests env;
    longint tiles_target = 1000;
    longint jobs;
    longint tiles[Sets];
    longint retries[Sets];
    longint transients[Sets];
    longint repairs[Sets];
    longint data_exceptions;

    function new(mld_top_tests env);
      this.env = env;
    endfunction

    // Run the named case, or leave found clear for a name of another group
    static task run(mld_top_tests env, string name, output bit found);
      mld_top_falsealarm test;
      found = name == "falsealarm";
      if (!found) return;
      test = new(env);
      test.main();
    endtask

    // Draw from the C generator, which the memory model leaves alone
    function int pick(int count);
      return int'(tbgen_random() % count);
    endfunction

    function string set_name(int set);
      case (set)
        0: return "(-1,1)";
        1: return "(-100,100)";
        2: return "cancelling A columns";
        default: return "cancelling B rows";
      endcase
    endfunction

    function longint total(longint counts[Sets]);
      longint sum = 0;
      foreach (counts[i]) sum += counts[i];
      return sum;
    endfunction

    function longint elem_addr(longint base, int fmt, int rows, int row, int col);
      return base + ((longint'(col / 32) * rows + row) * 32 + col % 32) * elem_bytes(fmt);
    endfunction

    function int read_code(longint base, int fmt, int rows, int row, int col);
      longint addr = elem_addr(base, fmt, rows, row, col);
      int code = tbmem_rd8(addr) & 8'hFF;
      if (fmt == FMT_BF16) code |= (tbmem_rd8(addr + 1) & 8'hFF) << 8;
      return code;
    endfunction

    function int sign_bit(int fmt);
      return fmt == FMT_BF16 ? 32'h8000 : 32'h80;
    endfunction

    // Leave one unit in the last place in about half of the cancelled sums
    function int nudge(int code);
      return pick(2) ? code ^ 1 : code;
    endfunction

    // Pair the columns of every stripe of B so that each row of a stripe sums to near zero
    function void cancel_b_rows(desc_t d);
      int width = env.stripe_width();
      for (int k = 0; k < d.k; k++)
        for (int first = 0; first < d.n; first += width) begin
          int half = width / 2;
          for (int col = first; col < first + half; col++) begin
            int code = read_code(d.b_addr, d.fmt_b, d.k, k, col);
            tbgen_element(d.b_addr, d.fmt_b, d.k, k, col + half, code ^ sign_bit(d.fmt_b));
          end
          tbgen_element(d.b_addr, d.fmt_b, d.k, k, first, nudge(read_code(d.b_addr, d.fmt_b, d.k, k, first)));
        end
    endfunction

    // Build one fault-free FP job of the given set
    function mld_job draw_job(int set);
      int formats[3] = '{FMT_E4M3, FMT_E5M2, FMT_BF16};
      int outputs[4] = '{OFMT_E4M3, OFMT_E5M2, OFMT_BF16, OFMT_FP32};
      int fmt_a = formats[pick(3)];
      int fmt_b = pick(2) ? fmt_a : formats[pick(3)];
      int ofmt = outputs[pick(4)];
      int m = 2 * (1 + pick(6));
      int k = 2 + pick(23);
      int n = env.stripe_width() * (24 + pick(9));
      real range = set == 1 || (set >= 2 && pick(2)) ? 100.0 : 1.0;
      mld_job job;

      // Mirror the rows of A in pairs for the cancelling columns
      if (set == 2) begin
        job = env.make_gemm(fmt_a, fmt_b, ofmt, m, n, k, GEN_CANCEL, range, GEN_RANDOM, range);
        for (int col = 0; col < k; col++)
          tbgen_element(job.d.a_addr, fmt_a, m, 0, col, nudge(read_code(job.d.a_addr, fmt_a, m, 0, col)));
      end else begin
        job = env.make_gemm(fmt_a, fmt_b, ofmt, m, n, k, GEN_RANDOM, range, GEN_RANDOM, range);
        if (set == 3) cancel_b_rows(job.d);
      end
      return job;
    endfunction

    // Add the design's record of a checked job to the counts of its set
    function void count_record(mld_job job, int set);
      int word3 = tbmem_rd32(job.d.s_addr + 12);
      int job_retries = tbmem_rd32(job.d.s_addr + 20);
      tiles[set] += tbmem_rd32(job.d.s_addr + 16);
      retries[set] += job_retries;
      transients[set] += (word3 >> 8) & 8'hFF;
      repairs[set] += (word3 >> 16) & 8'hFF;
      data_exceptions += tbmem_rd32(job.d.s_addr + 24);
      if (job_retries != 0 || word3[23:8] != 0)
        env.fail($sformatf("job %0d of set %s: %0d retries, %0d transients, %0d columns committed", job.index,
                           set_name(set), job_retries, (word3 >> 8) & 8'hFF, (word3 >> 16) & 8'hFF));
    endfunction

    // Run batches of jobs until the chunk has its tiles
    task main();
      mld_job batch[$];
      int sets[$];
      int counters[5];
      void'($value$plusargs("tiles=%d", tiles_target));
      env.top.budget = 500_000 + 400 * tiles_target;
      env.start_test();
      env.clear_repairs();
      env.reg_write(REG_CNT_DATAEXC, 0);
      $display("[fa] seed %0d: %0d fault-free FP tiles", env.seed, tiles_target);

      while (total(tiles) < tiles_target) begin
        // Reuse the heap, the status slots and the write regions of the last batch
        env.heap_next = HEAP_BASE;
        env.status_next = STATUS_BASE;
        tbmem_region_clear();

        // Submit a batch so that the jobs run back to back
        for (int i = 0; i < BatchJobs; i++) begin
          int set = int'(jobs % Sets);
          batch.push_back(draw_job(set));
          sets.push_back(set);
          env.submit(batch[i]);
          jobs++;
        end
        env.wait_idle();

        // Check every job against the model, then count its record
        foreach (batch[i]) begin
          env.check_job(batch[i]);
          count_record(batch[i], sets[i]);
        end
        batch.delete();
        sets.delete();
        if (jobs % 100 == 0)
          $display("[fa] %0d: %0d jobs, %0d tiles, %0d retries", env.top.cycles, jobs, total(tiles), total(retries));
      end

      // Compare the counter registers with the records
      env.reg_value(REG_CNT_TILES, counters[0]);
      env.reg_value(REG_CNT_RETRIES, counters[1]);
      env.reg_value(REG_CNT_TRANSIENT, counters[2]);
      env.reg_value(REG_CNT_REPAIRS, counters[3]);
      env.reg_value(REG_CNT_DATAEXC, counters[4]);
      env.expect_eq("CNT_TILES against the records", counters[0], total(tiles));
      env.expect_eq("CNT_RETRIES", counters[1], 0);
      env.expect_eq("CNT_TRANSIENT", counters[2], 0);
      env.expect_eq("CNT_REPAIRS", counters[3], 0);
      env.expect_eq("CNT_DATAEXC against the records", counters[4], data_exceptions);
      env.expect_map("after the run", 0);

      // Report per set and in total for the sum over the chunks
      foreach (tiles[set])
        $display("[fa] set %s: %0d tiles, %0d retries, %0d transients, %0d repairs", set_name(set), tiles[set],
                 retries[set], transients[set], repairs[set]);
      $display("[fa] total: %0d tiles %0d jobs %0d retries %0d transients %0d repairs %0d data-exceptions",
               counters[0], jobs, counters[1], counters[2], counters[3], counters[4]);
    endtask
  endclass
endpackage
