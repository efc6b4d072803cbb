// Command unit testbench

`timescale 1ns / 1ps

module mld_cmd_tb;

  parameter ROWS = 32;
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;
  parameter AW = 40;

  `include "mld_defs.vh"
  `include "mld_cmd_defs.vh"

  localparam PCOLS = DCOLS + 3;
  localparam ECC_W = $clog2(DCOLS + 4);

  logic clk = 0;
  logic rst_n = 1;
  initial #0.5 rst_n = 0;
  always #1.25 clk = ~clk;

  // DUT ports
  logic
      s_axil_awvalid = 0,
      s_axil_wvalid = 0,
      s_axil_bready = 0,
      s_axil_arvalid = 0,
      s_axil_rready = 0;
  logic [11:0] s_axil_awaddr = 0, s_axil_araddr = 0;
  logic [31:0] s_axil_wdata = 0;
  logic [ 3:0] s_axil_wstrb = 0;
  wire s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid;
  wire [1:0] s_axil_bresp, s_axil_rresp;
  wire [31:0] s_axil_rdata;
  wire irq;
  wire cmd_xf_valid;
  logic dma_xf_ready = 0;
  wire [MLD_XF_W-1:0] cmd_xf;
  logic dma_xf_done_valid = 0;
  logic [5:0] dma_xf_done_id = 0;
  logic dma_xf_done_tag = 0, dma_xf_done_dir = 0;
  logic [7:0] dma_xf_done_err = 0;
  logic [AW-1:0] dma_xf_done_addr = 0;
  wire [2*AW-1:0] cmd_win_base, cmd_win_limit;
  wire cmd_abort_valid, cmd_abort_tag;
  logic dma_abort_done = 0;
  wire cmd_dsc_req_valid;
  logic dma_dsc_req_ready = 0;
  wire [AW-1:0] cmd_dsc_req_addr;
  logic dma_dsc_rsp_valid = 0, dma_dsc_rsp_last = 0;
  logic [255:0] dma_dsc_rsp_data = 0;
  logic [7:0] dma_dsc_rsp_err = 0;
  wire cmd_sts_req_valid;
  logic dma_sts_req_ready = 0;
  wire [AW-1:0] cmd_sts_req_addr;
  wire [255:0] cmd_sts_req_data;
  wire [31:0] cmd_sts_req_strb;
  logic dma_sts_done_valid = 0;
  logic [7:0] dma_sts_done_err = 0;
  wire cmd_tile_valid;
  logic rcv_tile_ready = 0;
  wire [MLD_TC_W-1:0] cmd_tile;
  wire [4*8-1:0] cmd_a_slices;
  wire [8*8-1:0] cmd_b_slices;
  wire [2*MLD_VCFG_W-1:0] cmd_vcfg;
  wire [2*MLD_CCFG_W-1:0] cmd_ccfg;
  logic rcv_rel_valid = 0, rcv_rel_tag = 0;
  wire cmd_rel_ready;
  logic [MLD_TC_ID_W-1:0] rcv_rel_id = 0;
  logic [MLD_VC_W-1:0] rcv_rel_class = 0;
  logic rcv_fatal = 0, rcv_job_err_valid = 0, rcv_job_err_tag = 0;
  logic [7:0] rcv_job_err_code = 0;
  logic [AW-1:0] rcv_job_err_addr = 0;
  wire cmd_fmap_we;
  wire [PCOLS-1:0] cmd_fmap_wdata;
  logic [PCOLS-1:0] rcv_fmap = 0;
  logic rcv_cnt_retry = 0, rcv_cnt_transient = 0, rcv_cnt_repair = 0;
  logic rcv_cnt_retry_tag = 0, rcv_cnt_transient_tag = 0, rcv_cnt_repair_tag = 0;
  logic [7:0] rcv_fatal_lane = 8'hFF;
  logic rcv_fatal_lane_tag = 1'b0;
  logic spm_scrub_dbe_valid = 1'b0;
  logic [19:0] spm_scrub_dbe_addr = 20'd0;
  logic [7:0] spm_ecc_corr_job = 0;
  logic acc_ecc_corr_tag = 0;
  logic [31:0] chk_kappa = 32'h1234, chk_nterm = 32'h99;
  logic [3:0] spm_ecc_corr = 0;
  logic [ECC_W-1:0] acc_ecc_corr = 0;
  wire cmd_st_exp_valid, cmd_st_exp_tag;
  wire cmd_xf_valid_dup;
  wire cmd_st_exp_valid_dup;
  wire [2*AW-1:0] cmd_sts_base;
  wire [1:0] cmd_sts_live;
  wire [15:0] cmd_st_exp_beats;
  wire [ 5:0] cmd_st_exp_id;
  logic saf_st_mismatch_valid = 0, saf_st_mismatch_tag = 0;
  logic [7:0] saf_cause = 8'h5A;
  logic [31:0] saf_cause_hi = 32'h0000_05A5;
  logic saf_fatal = 0, saf_nonfatal = 0;
  wire [1:0] cmd_job_active;
  wire [7:0] cmd_job_state;
  // Safety monitor taps, not checked here
  wire [3*AW+MLD_JR_W+MLD_VC_W+130:0] cmd_job_tap;
  wire cmd_abort_valid_dup;
  wire cmd_sts_req_valid_dup;
  wire cmd_dsc_req_valid_dup;
  wire cmd_tile_valid_dup;
  wire [MLD_ISSUE_TAP_W-1:0] cmd_issue_tap;
  wire [MLD_ISSUE_STATE_W-1:0] cmd_issue_state;

  mld_cmd #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB),
      .AW(AW)
  ) dut (
      .s_axil_awprot(3'd0),
      .s_axil_arprot(3'd0),
      .*
  );

  // Test bookkeeping
  int errors = 0;

  // Compare the duplicated transfer and announcement valids with their primaries
  always @(posedge clk) begin
    if (rst_n && ({cmd_xf_valid_dup, cmd_st_exp_valid_dup} !== {cmd_xf_valid, cmd_st_exp_valid})) begin
      $display("ERROR duplicated planner valid differs at time %0t", $time);
      errors++;
    end
  end
  int checks = 0;
  bit [31:0] mem[bit [37:0]];
  int njobs, nphase0, nphase1;
  int n_rel = 0, n_dexc = 0, n_retry = 0, n_trans = 0, n_repair = 0, n_ecc = 0;

  // Counts of each job tag while its job is active, and the failing lane of the fatal error
  longint tag_retry[2] = '{0, 0}, tag_ecc[2] = '{0, 0};
  int tag_trans[2] = '{0, 0}, tag_repair[2] = '{0, 0};
  int fatal_lane = -1;
  int lane_records = 0;
  int fmap_writes = 0;
  bit pulses_on = 0;
  logic [PCOLS-1:0] fmap_last;
  int first_kinds[128][$];
  int dsc_reqs = 0;
  localparam longint HALF = longint'(SPM_KIB) * 512;
  longint ring_base;
  int ring_size;
  int
      j_stsw[128],
      j_code[128],
      j_m[128],
      j_n[128],
      j_k[128],
      j_ob[128],
      j_tiles[128],
      j_inj[128],
      j_mt[128],
      j_flags[128];
  longint j_c[128], j_s[128], j_d[128], j_a[128], j_b[128];
  int j_ea[128], j_eb[128];
  int j_op[128], j_afull[128], j_bfull[128], j_planned[128];

  // Expected plan of each job from the case generator
  typedef struct {
    int m0;
    int mrows;
    int n0;
    int ncols;
    int iy0;
    int iylo;
    longint amem;
    longint plane;
  } exp_tile_t;
  typedef struct {
    longint mem;
    longint bytes;
  } exp_xf_t;
  exp_tile_t exp_tiles[128][$];
  exp_xf_t exp_bands[128][$];
  exp_xf_t exp_res[128][$];
  logic [MLD_CCFG_W-1:0] exp_ccfg[128];
  int exp_bloads[128];
  int bloads_seen[128];
  longint band_mem[2][longint];
  bit res_done[2][longint];
  int tile_nonzero = 0;
  bit tile_seen = 0;
  longint spm_a_m0[2][longint];
  longint spm_b_blk[2][longint];
  bit [31:0] j_cookie[128];
  int sts_seen[128];
  int sts_order[$];
  int first_load_seen[128];
  int stores_seen[128];
  int dumps_seen[128];
  int byte_cover[longint];

  task automatic check(input bit cond, input string msg);
    checks++;
    if (!cond) begin
      errors++;
      $display("ERROR %0t: %s", $time, msg);
    end
  endtask

  // Register port tasks
  task automatic reg_write(input [11:0] addr, input [31:0] data, input [3:0] strb,
                           output [1:0] resp);
    @(negedge clk);
    s_axil_awvalid = 1;
    s_axil_awaddr  = addr;
    s_axil_wvalid  = 1;
    s_axil_wdata   = data;
    s_axil_wstrb   = strb;
    s_axil_bready  = 1;
    do @(posedge clk); while (!(s_axil_awready && s_axil_wready));
    @(negedge clk);
    s_axil_awvalid = 0;
    s_axil_wvalid  = 0;
    while (!s_axil_bvalid) @(negedge clk);
    resp = s_axil_bresp;
    @(posedge clk);
    @(negedge clk);
    s_axil_bready = 0;
  endtask

  task automatic reg_read(input [11:0] addr, output [31:0] data, output [1:0] resp);
    @(negedge clk);
    s_axil_arvalid = 1;
    s_axil_araddr  = addr;
    s_axil_rready  = 1;
    do @(posedge clk); while (!s_axil_arready);
    @(negedge clk);
    s_axil_arvalid = 0;
    while (!s_axil_rvalid) @(negedge clk);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    @(posedge clk);
    @(negedge clk);
    s_axil_rready = 0;
  endtask

  task automatic wr(input [11:0] addr, input [31:0] data);
    logic [1:0] r;
    reg_write(addr, data, 4'hF, r);
    check(r == MLD_RESP_OKAY, $sformatf("write to 0x%03x answered %0d", addr, r));
  endtask

  task automatic rd_expect(input [11:0] addr, input [31:0] exp, input [1:0] exp_resp);
    logic [31:0] d;
    logic [ 1:0] r;
    reg_read(addr, d, r);
    check(d == exp && r == exp_resp, $sformatf(
          "read 0x%03x gave 0x%08x resp %0d, expected 0x%08x resp %0d", addr, d, r, exp, exp_resp));
  endtask

  // Ring index of the job that owns a tag
  function automatic int job_of_tag(input bit tag);
    return int'(dut.u_job.index[tag]);
  endfunction

  // Descriptor fetch responder
  initial begin
    forever begin
      @(posedge clk);
      if (cmd_dsc_req_valid && dma_dsc_req_ready) begin
        automatic longint a = cmd_dsc_req_addr;
        automatic int idx = int'((a - ring_base) / 128);
        repeat (20) @(posedge clk);
        for (int bt = 0; bt < 4; bt++) begin
          @(negedge clk);
          dma_dsc_rsp_valid = 1;
          dma_dsc_rsp_last  = bt == 3;
          dma_dsc_rsp_err   = (j_inj[idx] == 1 && bt == 2) ? 8'h10 : 8'h00;
          for (int w = 0; w < 8; w++) begin
            automatic bit [37:0] wa = 38'((a >> 2) + bt * 8 + w);
            dma_dsc_rsp_data[w*32+:32] = mem.exists(wa) ? mem[wa] : 32'hDEAD_BEEF;
          end
        end
        @(negedge clk);
        dma_dsc_rsp_valid = 0;
        dma_dsc_rsp_last  = 0;
        dma_dsc_rsp_err   = 0;
      end
    end
  end

  // Status writes land in memory and are checked against the expected results
  initial begin
    forever begin
      @(posedge clk);
      if (cmd_sts_req_valid && dma_sts_req_ready) begin
        automatic longint a = cmd_sts_req_addr;
        automatic logic [255:0] d = cmd_sts_req_data;
        automatic int idx = int'(d[31:16]);
        check(cmd_sts_req_strb == 32'hFFFF_FFFF, "status strobe not full");
        for (int w = 0; w < 8; w++) mem[38'((a>>2)+w)] = d[w*32+:32];
        check(a == j_s[idx], $sformatf("job %0d status written to 0x%0x", idx, a));
        check(d[8] == 1'b1, $sformatf("job %0d status done bit clear", idx));
        check(j_stsw[idx] != 0, $sformatf("job %0d wrote a status it should not have", idx));
        check(d[7:0] == 8'(j_code[idx]), $sformatf(
              "job %0d ended with code 0x%02x, expected 0x%02x", idx, d[7:0], j_code[idx]));
        check(d[63:32] == j_cookie[idx], $sformatf("job %0d cookie 0x%08x", idx, d[63:32]));
        begin
          automatic int t = int'(dut.sts_tag);
          automatic int trans = tag_trans[t] > 255 ? 255 : tag_trans[t];
          automatic int repair = tag_repair[t] > 255 ? 255 : tag_repair[t];
          check(d[191:160] == 32'(tag_retry[t]), $sformatf("job %0d: %0d retries, expected %0d", idx,
                d[191:160], tag_retry[t]));
          check(d[255:224] == 32'(tag_ecc[t]), $sformatf("job %0d: %0d corrections, expected %0d", idx,
                d[255:224], tag_ecc[t]));
          check(d[111:104] == 8'(trans) && d[119:112] == 8'(repair), $sformatf(
                "job %0d: %0d transients and %0d repairs, expected %0d and %0d", idx, d[111:104],
                d[119:112], trans, repair));
          check(d[126] == 1'b0, $sformatf("job %0d: reserved bit 30 of word 3 set", idx));
          if (d[127]) begin
            lane_records++;
            check(fatal_lane >= 0 && d[125:120] == 6'(fatal_lane), $sformatf(
                  "job %0d: failing lane %0d, injected %0d", idx, d[125:120], fatal_lane));
          end
          tag_retry[t] = 0;
          tag_trans[t] = 0;
          tag_repair[t] = 0;
          tag_ecc[t] = 0;
        end
        if (j_code[idx] == 0) begin
          check(d[159:128] == 32'(j_tiles[idx]), $sformatf(
                "job %0d released %0d tiles, expected %0d", idx, d[159:128], j_tiles[idx]));
          check_cover(idx);
          if (j_op[idx] >= 4)
            check(first_kinds[idx].size() >= 1 && first_kinds[idx][0] == MLD_XK_A, $sformatf(
                  "job %0d first load is not its band", idx));
          else
            check(
                first_kinds[idx].size() >= 2 && first_kinds[idx][0] == MLD_XK_B &&
                  first_kinds[idx][1] == MLD_XK_A &&
                  (j_ob[idx] == 4 || (first_kinds[idx].size() == 3 && first_kinds[idx][2] == MLD_XK_PARAM)),
                $sformatf("job %0d first loads out of order", idx));
          foreach (first_kinds[idx][q])
          check((j_ob[idx] != 4 && j_op[idx] < 4) || first_kinds[idx][q] != MLD_XK_PARAM, $sformatf(
                "job %0d loads parameters for raw output or pooling", idx));
          if (j_planned[idx])
            check(bloads_seen[idx] == exp_bloads[idx], $sformatf(
                  "job %0d sent %0d B loads, expected %0d", idx, bloads_seen[idx], exp_bloads[idx]));
          if (j_planned[idx])
            check(exp_tiles[idx].size() == 0 && exp_bands[idx].size() == 0 && exp_res[idx].size() == 0,
                  $sformatf("job %0d left %0d tiles, %0d bands and %0d residual loads unplanned", idx,
                            exp_tiles[idx].size(), exp_bands[idx].size(), exp_res[idx].size()));
          if (j_flags[idx][3])
            check(dumps_seen[idx] == j_tiles[idx], $sformatf(
                  "job %0d stored %0d dumps", idx, dumps_seen[idx]));
        end
        if (j_code[idx] >= 1 && j_code[idx] <= 'h0F && j_code[idx] != 'h0A)
          check(d[103:64] == 40'(ring_base + idx * 128), $sformatf(
                "job %0d error address 0x%0x", idx, d[103:64]));
        if (j_code[idx] == 8'h20)
          check(d[103:64] == 40'h1234, $sformatf("job %0d poison address 0x%0x", idx, d[103:64]));
        if (j_code[idx] == 8'h10)
          check(d[103:64] >= 40'(j_c[idx]) - 40'h100000, $sformatf("job %0d read error address", idx
                ));
        check(sts_order.size() == 0 || sts_order[$] < idx || idx == 0, $sformatf(
              "job %0d status out of ring order", idx));
        sts_order.push_back(idx);
        sts_seen[idx]++;
        for (int i = tiles.size() - 1; i >= 0; i--) if (tiles[i].job == idx) tiles.delete(i);
        $display("[tb] %0t job %0d status code 0x%02x tiles %0d", $time, idx, d[7:0], d[159:128]);
        repeat (4) @(posedge clk);
        @(negedge clk);
        dma_sts_done_valid = 1;
        @(negedge clk);
        dma_sts_done_valid = 0;
      end
    end
  end

  // Every valid byte of C written exactly once and no other byte
  task automatic check_cover(input int idx);
    automatic int bad = 0;
    automatic int nb = (j_n[idx] + 31) / 32;
    for (int blk = 0; blk < nb; blk++)
      for (int r = 0; r < j_m[idx]; r++)
        for (int col = 0; col < 32; col++)
          for (int by = 0; by < j_ob[idx]; by++) begin
            automatic
            longint
            a = j_c[idx] + ((longint'(blk) * j_m[idx] + r) * 32 + col) * j_ob[idx] + by;
            automatic int want = (blk * 32 + col < j_n[idx]) ? 1 : 0;
            automatic int got = byte_cover.exists(a) ? byte_cover[a] : 0;
            if (got != want) bad++;
          end
    check(bad == 0, $sformatf("job %0d: %0d bytes of C written a wrong number of times", idx, bad));
  endtask

  // Fake recovery unit: accept tiles, wait for their slices, release in shuffled order
  typedef struct {
    bit tag;
    int id;
    int job;
    int sbase;
    int abuf;
    int bbuf;
    bit released;
    bit stored;
    int ready_at;
    longint abase;
    longint astr;
    longint bbase;
    int m0;
    int n0;
    exp_tile_t want;
  } tile_t;
  tile_t tiles[$];
  int cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  initial begin
    forever begin
      @(negedge clk);
      rcv_rel_valid  = 0;
      rcv_tile_ready = ($urandom_range(0, 3) != 0);
      // Pick one tile whose slices are all in
      foreach (tiles[i]) begin
        automatic tile_t t = tiles[i];
        automatic int na = j_afull[t.job];
        automatic int nb = j_bfull[t.job];
        automatic int ac = int'(cmd_a_slices[(t.tag*2+t.abuf)*8+:8]);
        automatic int bc = int'(cmd_b_slices[(t.tag*4+t.bbuf)*8+:8]);
        check((ac <= na && (bc <= nb || nb == 0)) || (ac == 255 && bc == 255), $sformatf(
              "slice count above %0d %0d (%0d %0d)", na, nb, ac, bc));
        if (!t.released && ac >= na && bc >= nb && cyc >= t.ready_at && $urandom_range(
                0, 2
            ) == 0 && !rcv_fatal) begin
          check_resident(t);
          rcv_rel_valid = 1;
          rcv_rel_tag = t.tag;
          rcv_rel_id = 16'(t.id);
          rcv_rel_class = ($urandom_range(0, 7) == 0) ? MLD_VC_DATAEXC : MLD_VC_PASS;
          n_rel++;
          if (rcv_rel_class == MLD_VC_DATAEXC) n_dexc++;
          tiles[i].released = 1;
          break;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cmd_tile_valid && rcv_tile_ready) begin
      automatic tile_t t;
      t.tag = cmd_tile[MLD_TC_TAG];
      t.id = int'(cmd_tile[MLD_TC_ID_LSB+:MLD_TC_ID_W]);
      t.job = job_of_tag(t.tag);
      t.sbase = int'(cmd_tile[MLD_TC_SBASE_LSB+:MLD_SPA_W]);
      t.abuf = int'(cmd_tile[MLD_TC_ABUF]);
      t.bbuf = int'(cmd_tile[MLD_TC_BBUF_LSB+:2]);
      t.released = 0;
      t.stored = 0;
      t.ready_at = cyc + $urandom_range(10, 80);
      t.abase = longint'(cmd_tile[MLD_TC_ABASE_LSB+:MLD_SPA_W]);
      t.astr = longint'(cmd_tile[MLD_TC_ASTR_LSB+:MLD_SPA_W]);
      t.bbase = longint'(cmd_tile[MLD_TC_BBASE_LSB+:MLD_SPA_W]);
      t.m0 = int'(cmd_tile[MLD_TC_M0_LSB+:16]);
      t.n0 = int'(cmd_tile[MLD_TC_N0_LSB+:16]);
      check_tile_plan(t);
      check(int'(cmd_tile[MLD_TC_MROWS_LSB+:MLD_TC_MROWS_W]) <= j_mt[t.job],
            "tile taller than its job's height");
      check(int'(cmd_tile[MLD_TC_NCOLS_LSB+:MLD_TC_NCOLS_W]) <= DCOLS, "tile wider than the array");
      check(int'(cmd_tile[MLD_TC_KLEN_LSB+:MLD_TC_KLEN_W]) == j_k[t.job],
            "tile depth differs from K");
      check(
          int'(cmd_tile[MLD_TC_N0_LSB+:16]) < j_n[t.job] && int'(cmd_tile[MLD_TC_M0_LSB+:16]) < j_m[t.job],
          "tile starts outside the output");
      for (int f = 0; f < 5; f++) begin
        automatic
        longint
        sa = longint'(cmd_tile[(f == 0 ? MLD_TC_ABASE_LSB : f == 1 ? MLD_TC_BBASE_LSB :
                                                  f == 2 ? MLD_TC_BBASE2_LSB : f == 3 ? MLD_TC_SBASE_LSB :
                                                  MLD_TC_SBASE_LSB)+:MLD_SPA_W]);
        check(sa >= t.tag * HALF && sa < (t.tag + 1) * HALF, $sformatf(
              "tile buffer 0x%0x outside its half", sa));
      end
      begin
        automatic longint ab = longint'(cmd_tile[MLD_TC_ABASE_LSB+:MLD_SPA_W]);
        automatic longint bb = longint'(cmd_tile[MLD_TC_BBASE_LSB+:MLD_SPA_W]);
        automatic longint bb2 = longint'(cmd_tile[MLD_TC_BBASE2_LSB+:MLD_SPA_W]);
        automatic int n0 = int'(cmd_tile[MLD_TC_N0_LSB+:16]);
        automatic int nc = int'(cmd_tile[MLD_TC_NCOLS_LSB+:MLD_TC_NCOLS_W]);
        if (j_op[t.job] == 1)
          check(spm_a_m0[t.tag].exists(ab
                ) && spm_a_m0[t.tag][ab] == longint'(cmd_tile[MLD_TC_M0_LSB+:16]), $sformatf(
                "tile %0d of job %0d reads the wrong A rows", t.id, t.job));
        if (j_op[t.job] < 4)
          check(spm_b_blk[t.tag].exists(bb) && spm_b_blk[t.tag][bb] == longint'(n0 / 32), $sformatf(
                "tile %0d of job %0d reads the wrong B block", t.id, t.job));
        if ((n0 % 32) + nc > 32)
          check(spm_b_blk[t.tag].exists(bb2) && spm_b_blk[t.tag][bb2] == longint'(n0 / 32 + 1),
                $sformatf("tile %0d of job %0d reads the wrong second B block", t.id, t.job));
        check(int'(cmd_tile[MLD_TC_BOFF_LSB+:MLD_TC_BOFF_W]) == n0 % 32,
              "BOFF differs from N0 mod 32");
      end
      if (tiles.size() == 0 || tiles[$].job != t.job) begin
        if (j_inj[t.job] == 3) fork_poison(t.tag);
        if (j_inj[t.job] == 6) begin
          fatal_lane = $urandom_range(0, DCOLS - 1);
          rcv_fatal_lane <= 8'(fatal_lane);
          rcv_fatal_lane_tag <= t.tag;
          rcv_fatal <= 1'b1;
        end
      end
      tiles.push_back(t);
    end
  end

  // Compare a tile with the generator's plan and check its bands and residual rows
  task automatic check_tile_plan(inout tile_t t);
    automatic int op = j_op[t.job];
    automatic int opk = int'(cmd_tile[MLD_TC_OPK_LSB+:MLD_TC_OPK_W]);
    automatic int iy0 = int'($signed(cmd_tile[MLD_TC_IY0_LSB+:MLD_TC_IY0_W]));
    automatic int iylo = int'(cmd_tile[MLD_TC_IYLO_LSB+:MLD_TC_IYLO_W]);
    automatic int mrows = int'(cmd_tile[MLD_TC_MROWS_LSB+:MLD_TC_MROWS_W]);
    automatic int ncols = int'(cmd_tile[MLD_TC_NCOLS_LSB+:MLD_TC_NCOLS_W]);
    automatic exp_tile_t e;
    if (!j_planned[t.job]) return;
    check(exp_tiles[t.job].size() > 0, $sformatf("job %0d issued more tiles than planned", t.job));
    if (exp_tiles[t.job].size() == 0) return;
    e = exp_tiles[t.job].pop_front();
    t.want = e;
    check(opk == (op <= 3 ? op - 1 : 3), $sformatf("job %0d tile kind %0d", t.job, opk));
    check(t.m0 == e.m0 && mrows == e.mrows && t.n0 == e.n0 && ncols == e.ncols, $sformatf(
          "job %0d tile %0d covers rows %0d+%0d columns %0d+%0d, expected %0d+%0d and %0d+%0d", t.job,
          t.id, t.m0, mrows, t.n0, ncols, e.m0, e.mrows, e.n0, e.ncols));
    if (op != 1) begin
      check(iy0 == e.iy0 && iylo == e.iylo, $sformatf(
            "job %0d tile %0d input rows from %0d (band %0d), expected %0d (%0d)", t.job, t.id, iy0, iylo,
            e.iy0, e.iylo));
      check_bands(t, "issue");
    end
    if (t.id == 0)
      check(cmd_ccfg[t.tag*MLD_CCFG_W+:MLD_CCFG_W] == exp_ccfg[t.job], $sformatf(
            "job %0d window geometry 0x%0x, expected 0x%0x", t.job, cmd_ccfg[t.tag*MLD_CCFG_W+:MLD_CCFG_W],
            exp_ccfg[t.job]));
    if (j_flags[t.job][6]) begin
      automatic longint rofs = longint'(cmd_vcfg[t.tag*MLD_VCFG_W+MLD_VC_ROFS_LSB+:MLD_SPA_W]);
      automatic longint ra = longint'(t.sbase) + rofs;
      check(cmd_vcfg[t.tag*MLD_VCFG_W+MLD_VC_RES] == 1'b1, $sformatf("job %0d residual flag clear", t.job));
      check(res_done[t.tag].exists(ra) && res_done[t.tag][ra], $sformatf(
            "job %0d tile %0d issued before its residual rows arrived", t.job, t.id));
      res_done[t.tag][ra] = 0;
    end
  endtask

  // The bands of a window tile hold the input rows it reads
  task automatic check_bands(input tile_t t, input string when);
    // A convolution tile may be issued once its first group has arrived
    automatic int groups = (j_op[t.job] == 2 && when != "issue") ? j_afull[t.job] : 1;
    for (int g = 0; g < groups; g++) begin
      automatic longint sa = t.abase + g * t.astr;
      automatic longint want = t.want.amem + g * t.want.plane;
      check(band_mem[t.tag].exists(sa) && band_mem[t.tag][sa] == want, $sformatf(
            "job %0d tile %0d at %s: band %0d at 0x%0x holds 0x%0x, expected 0x%0x", t.job, t.id, when, g, sa,
            band_mem[t.tag].exists(sa) ? band_mem[t.tag][sa] : -1, want));
    end
  endtask

  // A tile's operands stay in the scratchpad until it is released
  task automatic check_resident(input tile_t t);
    if (j_op[t.job] == 1)
      check(spm_a_m0[t.tag].exists(t.abase) && spm_a_m0[t.tag][t.abase] == longint'(t.m0), $sformatf(
            "A rows of tile %0d of job %0d overwritten before its release", t.id, t.job));
    else if (j_planned[t.job]) check_bands(t, "release");
    if (j_op[t.job] < 4)
      check(spm_b_blk[t.tag].exists(t.bbase) && spm_b_blk[t.tag][t.bbase] == longint'(t.n0 / 32),
            $sformatf("B block of tile %0d of job %0d overwritten before its release", t.id, t.job));
  endtask

  task automatic fork_poison(input bit tag);
    fork
      begin
        repeat (15) @(negedge clk);
        rcv_job_err_valid = 1;
        rcv_job_err_tag   = tag;
        rcv_job_err_code  = MLD_ERR_POISON;
        rcv_job_err_addr  = 40'h1234;
        @(negedge clk);
        rcv_job_err_valid = 0;
      end
    join_none
  endtask

  task automatic fork_stcount(input bit tag);
    fork
      begin
        repeat (25) @(negedge clk);
        saf_st_mismatch_valid = 1;
        saf_st_mismatch_tag   = tag;
        @(negedge clk);
        saf_st_mismatch_valid = 0;
      end
    join_none
  endtask

  // Counter pulses from the recovery, scratchpad and accumulator units
  initial begin
    forever begin
      @(negedge clk);
      rcv_cnt_retry = pulses_on && $urandom_range(0, 300) == 0;
      rcv_cnt_transient = pulses_on && $urandom_range(0, 300) == 0;
      rcv_cnt_repair = pulses_on && $urandom_range(0, 300) == 0;
      rcv_cnt_retry_tag = 1'($urandom);
      rcv_cnt_transient_tag = 1'($urandom);
      rcv_cnt_repair_tag = 1'($urandom);
      spm_ecc_corr_job = (pulses_on && $urandom_range(0, 100) == 0) ? {4'($urandom_range(0, 7)), 4'($urandom_range(0, 8))} : 8'd0;
      spm_ecc_corr = spm_ecc_corr_job[3:0] + spm_ecc_corr_job[7:4];
      acc_ecc_corr = (pulses_on && $urandom_range(0, 100) == 0) ? ECC_W'($urandom_range(1, 3)) : '0;
      acc_ecc_corr_tag = 1'($urandom);
      n_retry += int'(rcv_cnt_retry);
      n_trans += int'(rcv_cnt_transient);
      n_repair += int'(rcv_cnt_repair);
      n_ecc += int'(spm_ecc_corr) + int'(acc_ecc_corr);
    end
  end

  // Count the pulses of each tag while its job runs, and start over when a job of the tag starts
  always @(posedge clk) begin
    for (int t = 0; t < 2; t++) begin
      if (dut.plan_start && dut.plan_tag == 1'(t)) begin
        tag_retry[t] = 0;
        tag_trans[t] = 0;
        tag_repair[t] = 0;
        tag_ecc[t] = 0;
      end else if (cmd_job_active[t]) begin
        tag_retry[t] += int'(rcv_cnt_retry && rcv_cnt_retry_tag == 1'(t));
        tag_trans[t] += int'(rcv_cnt_transient && rcv_cnt_transient_tag == 1'(t));
        tag_repair[t] += int'(rcv_cnt_repair && rcv_cnt_repair_tag == 1'(t));
        tag_ecc[t] += int'(spm_ecc_corr_job[4*t+:4]) + (acc_ecc_corr_tag == 1'(t) ? int'(acc_ecc_corr) : 0);
      end
    end
  end

  always @(posedge clk) begin
    if (cmd_fmap_we) begin
      fmap_writes++;
      fmap_last = cmd_fmap_wdata;
    end
    if (cmd_dsc_req_valid && dma_dsc_req_ready) dsc_reqs++;
  end

  // Fake DMA transfers with random latency and completion order
  typedef struct {
    bit tag;
    bit dir;
    bit [5:0] id;
    int due;
    bit [7:0] err;
    longint addr;
    longint sb;
  } xf_t;
  xf_t xfs[$];
  int exp_beats[$];
  int exp_ids[$];
  bit abort_pending = 0;
  int open_writes = 0;
  int stores_open = 0;
  int sts_taken = 0;
  bit abort_tag;

  always @(posedge clk) begin
    // Announcements follow the DMA taking the write, status writes included
    if (cmd_st_exp_valid) begin
      if (cmd_st_exp_id == MLD_XID_STATUS) begin
        check(cmd_st_exp_beats == 16'd1, "status write announced with more than one beat");
        check(sts_taken > 0, "status write announced before it was taken");
        sts_taken--;
      end else begin
        check(exp_beats.size() > 0, "store announced before it was taken");
        if (exp_beats.size() > 0) begin
          check(exp_beats[0] == int'(cmd_st_exp_beats) && exp_ids[0] == int'(cmd_st_exp_id),
                $sformatf(
                "store of %0d beats id %0d announced as %0d beats id %0d",
                exp_beats[0],
                exp_ids[0],
                cmd_st_exp_beats,
                cmd_st_exp_id
                ));
          void'(exp_beats.pop_front());
          void'(exp_ids.pop_front());
        end
      end
      open_writes++;
      check(open_writes <= 8, $sformatf("%0d writes announced and open", open_writes));
    end
    if (dma_xf_done_valid && dma_xf_done_dir) open_writes--;
    if (dma_sts_done_valid) open_writes--;
    if (cmd_sts_req_valid && dma_sts_req_ready) begin
      sts_taken++;
      check(stores_open == 0, $sformatf("status write taken with %0d stores open", stores_open));
    end
    if (dma_xf_done_valid && dma_xf_done_dir) stores_open--;
    if (cmd_xf_valid && dma_xf_ready) begin
      automatic xf_t x;
      automatic int job;
      automatic longint mb = longint'(cmd_xf[MLD_XF_MBASE_LSB+:40]);
      automatic int run = int'(cmd_xf[MLD_XF_RUN_LSB+:16]);
      automatic int cnt0 = int'(cmd_xf[MLD_XF_CNT0_LSB+:16]);
      automatic longint mstr0 = longint'(cmd_xf[MLD_XF_MSTR0_LSB+:32]);
      automatic logic [127:0] strb = cmd_xf[MLD_XF_STRB_LSB+:128];
      x.tag = cmd_xf[MLD_XF_TAG];
      x.dir = cmd_xf[MLD_XF_DIR];
      x.id = cmd_xf[MLD_XF_ID_LSB+:6];
      x.due = cyc + $urandom_range(5, 60);
      x.err = 0;
      x.addr = mb;
      x.sb = longint'(cmd_xf[MLD_XF_SBASE_LSB+:MLD_SPA_W]);
      job = job_of_tag(x.tag);
      check(
          mb >= longint'(cmd_win_base[x.tag*AW+:AW]) && mb + run <= longint'(cmd_win_limit[x.tag*AW+:AW]),
          $sformatf("transfer of job %0d outside its window", job));
      if (!x.dir && first_kinds[job].size() < 3 && !(x.id[5:4] == MLD_XK_PARAM && x.id[1:0] != 2'd0))
        first_kinds[job].push_back(int'(x.id[5:4]));
      // Note which block of A or B each buffer receives
      if (!x.dir) begin
        automatic longint sb = longint'(cmd_xf[MLD_XF_SBASE_LSB+:MLD_SPA_W]);
        if (x.id[5:4] == MLD_XK_B) begin
          automatic longint blk_bytes = longint'(j_k[job]) * 32 * j_eb[job];
          automatic longint slice_bytes = longint'(ROWS) * 32 * j_eb[job];
          automatic longint off = mb - j_b[job];
          spm_b_blk[x.tag][sb-((off%blk_bytes)/slice_bytes)*slice_bytes] = off / blk_bytes;
          bloads_seen[job]++;
        end
        if (x.id[5:4] == MLD_XK_A && j_op[job] == 1 && (mb - j_a[job]) < longint'(j_m[job]) * 32 * j_ea[job])
          spm_a_m0[x.tag][sb] = (mb - j_a[job]) / (32 * j_ea[job]);
        // Window bands and residual rows against the generator's list
        if (x.id[5:4] == MLD_XK_A && j_op[job] != 1) begin
          automatic longint bytes = longint'(run) * cnt0 * longint'(cmd_xf[MLD_XF_CNT1_LSB+:16]);
          band_mem[x.tag][sb] = mb;
          if (j_planned[job]) begin
            check(exp_bands[job].size() > 0, $sformatf("job %0d loads more bands than planned", job));
            if (exp_bands[job].size() > 0) begin
              automatic exp_xf_t e = exp_bands[job].pop_front();
              check(mb == e.mem && bytes == e.bytes, $sformatf(
                    "job %0d band load of 0x%0x bytes from 0x%0x, expected 0x%0x from 0x%0x", job, bytes,
                    mb, e.bytes, e.mem));
            end
          end
        end
        if (x.id[5:4] == MLD_XK_PARAM && x.id[1:0] != 2'd0) begin
          check(j_flags[job][6] && exp_res[job].size() > 0, $sformatf(
                "job %0d loads residual rows it should not", job));
          if (exp_res[job].size() > 0) begin
            automatic exp_xf_t e = exp_res[job].pop_front();
            check(mb == e.mem && longint'(run) * cnt0 == e.bytes, $sformatf(
                  "job %0d residual load of 0x%0x bytes from 0x%0x, expected 0x%0x from 0x%0x", job,
                  run * cnt0, mb, e.bytes, e.mem));
          end
          if (x.id[1:0] == 2'd1) res_done[x.tag][sb] = 0;
        end
      end
      if (x.dir && stores_seen[job] == 0 && dumps_seen[job] == 0) begin
        if (j_inj[job] == 4) x.err = MLD_ERR_WR_SLV;
        if (j_inj[job] == 5) fork_stcount(x.tag);
      end
      if (!x.dir) begin
        if (!first_load_seen[job]) begin
          first_load_seen[job] = 1;
          if (j_inj[job] == 2) begin
            x.err = MLD_ERR_RD_SLV;
            x.due = cyc + 30;
          end
          if (j_flags[job][1])
            for (int p = 0; p < job; p++)
            check(sts_seen[p] == 1 || !j_stsw[p], $sformatf(
                  "barrier job %0d loaded before job %0d finished", job, p));
        end
      end else begin
        // A store must follow the release of its tile
        automatic int sb = int'(cmd_xf[MLD_XF_SBASE_LSB+:MLD_SPA_W]);
        automatic bit found = 0;
        exp_beats.push_back(cnt0 * run / 32);
        exp_ids.push_back(int'(x.id));
        stores_open++;
        if (x.id[1:0] == MLD_XP_DUMP) begin
          dumps_seen[job]++;
          check(mb >= j_d[job], "dump below its address");
        end else begin
          foreach (tiles[i])
          if (!found && tiles[i].tag == x.tag && tiles[i].job == job && tiles[i].released &&
                ((x.id[1:0] == MLD_XP_IMG0 && tiles[i].sbase == sb && !tiles[i].stored) ||
                 (x.id[1:0] == MLD_XP_IMG1 && tiles[i].sbase < sb && tiles[i].stored))) begin
            found = 1;
            tiles[i].stored = 1;
          end
          check(found, $sformatf("store of job %0d from 0x%0x before its tile was released", job, sb
                ));
          stores_seen[job]++;
          for (int r = 0; r < cnt0; r++)
          for (int by = 0; by < run; by++)
          if (strb[by]) begin
            automatic longint a = mb + r * mstr0 + by;
            byte_cover[a] = byte_cover.exists(a) ? byte_cover[a] + 1 : 1;
          end
        end
      end
      xfs.push_back(x);
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      dma_xf_done_valid = 0;
      dma_abort_done = 0;
      dma_xf_ready = ($urandom_range(0, 4) != 0);
      if (abort_pending) begin
        for (int i = xfs.size() - 1; i >= 0; i--)
        if (xfs[i].tag == abort_tag) begin
          if (xfs[i].dir) begin
            open_writes--;
            stores_open--;
          end
          xfs.delete(i);
        end
        abort_pending  = 0;
        dma_abort_done = 1;
        continue;
      end
      foreach (xfs[i]) begin
        if (xfs[i].due <= cyc) begin
          dma_xf_done_valid = 1;
          dma_xf_done_id = xfs[i].id;
          dma_xf_done_tag = xfs[i].tag;
          dma_xf_done_dir = xfs[i].dir;
          dma_xf_done_err = xfs[i].err;
          dma_xf_done_addr = xfs[i].addr[AW-1:0];
          if (!xfs[i].dir && xfs[i].id[5:4] == MLD_XK_PARAM && xfs[i].id[1:0] == 2'd1)
            res_done[xfs[i].tag][xfs[i].sb] = 1;
          xfs.delete(i);
          break;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cmd_abort_valid) begin
      abort_tag <= cmd_abort_tag;
      abort_pending <= 1;
      $display("[tb] %0t abort of tag %0d", $time, cmd_abort_tag);
      // The recovery unit drops every unreleased tile of an aborted job
      for (int i = tiles.size() - 1; i >= 0; i--)
      if (tiles[i].tag == cmd_abort_tag && !tiles[i].released) tiles.delete(i);
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      dma_dsc_req_ready = ($urandom_range(0, 1) == 1);
      dma_sts_req_ready = ($urandom_range(0, 1) == 1);
    end
  end

  // Read the planned tiles, bands and residual loads of one job
  task automatic read_plan(input string case_dir, input int idx);
    int fd, n;
    string kind;
    fd = $fopen($sformatf("%s/plan_%0d.txt", case_dir, idx), "r");
    if (fd == 0) $fatal(1, "missing plan of job %0d", idx);
    forever begin
      n = $fscanf(fd, "%s", kind);
      if (n != 1 || kind == "E") break;
      if (kind == "C") n = $fscanf(fd, "%h", exp_ccfg[idx]);
      else if (kind == "B") n = $fscanf(fd, "%d", exp_bloads[idx]);
      else if (kind == "T") begin
        exp_tile_t t;
        n = $fscanf(fd, "%d %d %d %d %d %d %h %h", t.m0, t.mrows, t.n0, t.ncols, t.iy0, t.iylo, t.amem,
                    t.plane);
        exp_tiles[idx].push_back(t);
      end else begin
        exp_xf_t x;
        n = $fscanf(fd, "%h %h", x.mem, x.bytes);
        if (kind == "A") exp_bands[idx].push_back(x);
        else exp_res[idx].push_back(x);
      end
    end
    $fclose(fd);
  endtask

  // The tile record reads zero from reset until the first tile
  always @(posedge clk) begin
    if (rst_n && cmd_tile_valid) tile_seen <= 1;
    if (rst_n && !tile_seen && !cmd_tile_valid && cmd_tile != '0) tile_nonzero++;
  end

  // Load the cases
  initial begin
    int fd, idx, n;
    string case_dir;
    longint a;
    bit [31:0] d;
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "build/cmd/case";
    fd = $fopen({case_dir, "/mem.txt"}, "r");
    if (fd == 0) $fatal(1, "missing %s/mem.txt", case_dir);
    while ($fscanf(fd, "%h %h", a, d) == 2) mem[38'(a)] = d;
    $fclose(fd);
    fd = $fopen({case_dir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "missing %s/jobs.txt", case_dir);
    n = $fscanf(fd, "%d %h %d %d %d", njobs, ring_base, ring_size, nphase0, nphase1);
    for (int i = 0; i < njobs; i++) begin
      n = $fscanf(
          fd,
          "%d %h %d %d %d %d %d %h %h %d %h %h %d %d %d %h %h %d %d %d %d %d %d",
          idx,
          j_code[i],
          j_m[i],
          j_n[i],
          j_k[i],
          j_ob[i],
          j_tiles[i],
          j_c[i],
          j_s[i],
          j_inj[i],
          j_cookie[i],
          j_d[i],
          j_mt[i],
          j_flags[i],
          j_stsw[i],
          j_a[i],
          j_b[i],
          j_ea[i],
          j_eb[i],
          j_op[i],
          j_afull[i],
          j_bfull[i],
          j_planned[i]
      );
      if (j_planned[i]) read_plan(case_dir, i);
    end
    $fclose(fd);
  end

  // Main sequence
  initial begin
    logic [31:0] d;
    logic [1:0] r;
    int timeout;
    #0;
    repeat (5) @(posedge clk);
    check(!s_axil_awready && !s_axil_arready, "register port ready during reset");
    rst_n = 1;
    pulses_on = 1;

    $display("[tb] register checks");
    rd_expect(MLD_REG_ID, MLD_ID_VALUE, MLD_RESP_OKAY);
    rd_expect(MLD_REG_VERSION, MLD_VERSION_VALUE, MLD_RESP_OKAY);
    rd_expect(MLD_REG_BUILD, {16'(SPM_KIB), 8'(DCOLS), 8'(ROWS)}, MLD_RESP_OKAY);
    rd_expect(MLD_REG_BUILD2, {16'd0, 8'd4, 8'(AW)}, MLD_RESP_OKAY);
    rd_expect(MLD_REG_WDOG_DEFAULT, 32'h0010_0000, MLD_RESP_OKAY);
    rd_expect(12'h018, 32'd0, MLD_RESP_SLVERR);
    rd_expect(MLD_REG_SAF_CAUSE, 32'h5A, MLD_RESP_OKAY);
    rd_expect(MLD_REG_SAF_CAUSE_HI, 32'h0000_05A5, MLD_RESP_OKAY);
    rd_expect(MLD_REG_KAPPA, 32'h1234, MLD_RESP_OKAY);
    reg_write(12'h01C, 32'h1, 4'hF, r);
    check(r == MLD_RESP_SLVERR, "unmapped write not answered with SLVERR");
    reg_write(MLD_REG_IRQ_ENABLE, 32'hF, 4'h3, r);
    check(r == MLD_RESP_SLVERR, "partial strobe not answered with SLVERR");
    rd_expect(MLD_REG_IRQ_ENABLE, 32'd0, MLD_RESP_OKAY);
    wr(MLD_REG_RING_BASE_LO, 32'(ring_base) | 32'h7F);
    rd_expect(MLD_REG_RING_BASE_LO, 32'(ring_base), MLD_RESP_OKAY);
    wr(MLD_REG_FAULT_MAP_LO, 32'h5);
    repeat (2) @(posedge clk);
    check(fmap_writes == 1 && fmap_last == PCOLS'(5),
          "fault map write not passed to the recovery unit");
    rd_expect(MLD_REG_FAULT_MAP_LO, 32'h0, MLD_RESP_OKAY);

    // Write and read in the same cycle: the read sees the new value
    @(negedge clk);
    s_axil_awvalid = 1;
    s_axil_awaddr  = MLD_REG_WDOG_DEFAULT;
    s_axil_wvalid  = 1;
    s_axil_wdata   = 32'h00ABCDEF;
    s_axil_wstrb   = 4'hF;
    s_axil_bready  = 1;
    s_axil_arvalid = 1;
    s_axil_araddr  = MLD_REG_WDOG_DEFAULT;
    s_axil_rready  = 1;
    @(posedge clk);
    @(negedge clk);
    s_axil_awvalid = 0;
    s_axil_wvalid  = 0;
    while (!s_axil_arready) @(negedge clk);
    @(negedge clk);
    s_axil_arvalid = 0;
    while (!s_axil_rvalid) @(negedge clk);
    check(s_axil_rdata == 32'h00ABCDEF, $sformatf("same-cycle read returned 0x%08x", s_axil_rdata));
    @(negedge clk);
    s_axil_rready = 0;
    s_axil_bready = 0;

    $display("[tb] ring of %0d descriptors, %0d in the first phase", njobs, nphase0);
    wr(MLD_REG_RING_SIZE, ring_size);
    wr(MLD_REG_IRQ_ENABLE, 32'h3);
    wr(MLD_REG_CTRL, 1);
    wr(MLD_REG_DOORBELL, nphase0);
    do reg_read(MLD_REG_STATUS, d, r); while (d[0] == 1'b0);
    wr(MLD_REG_FAULT_MAP_HI, 32'h7);
    repeat (2) @(posedge clk);
    check(fmap_writes == 1, "fault map written while a job was in the engine");
    timeout = 0;
    do begin
      repeat (200) @(posedge clk);
      reg_read(MLD_REG_RING_TAIL, d, r);
      timeout++;
    end while (d != 32'(nphase0) && timeout < 4000);
    if (d != 32'(nphase0))
      $display(
          "[tb] stuck: job state %02x, %0d tiles held, %0d transfers pending",
          cmd_job_state,
          tiles.size(),
          xfs.size()
      );
    check(d == 32'(nphase0), $sformatf("tail stopped at %0d", d));
    check(irq, "interrupt not raised");
    rd_expect(MLD_REG_IRQ_STATUS, 32'h3, MLD_RESP_OKAY);
    wr(MLD_REG_IRQ_STATUS, 32'h3);
    rd_expect(MLD_REG_IRQ_STATUS, 32'h0, MLD_RESP_OKAY);
    check(!irq, "interrupt still raised after clearing");
    reg_read(MLD_REG_ERR_CODE, d, r);
    $display("[tb] last error code 0x%02x", d);

    $display("[tb] counters");
    pulses_on = 0;
    repeat (20) @(posedge clk);
    rd_expect(MLD_REG_CNT_TILES, 32'(n_rel), MLD_RESP_OKAY);
    rd_expect(MLD_REG_CNT_DATAEXC, 32'(n_dexc), MLD_RESP_OKAY);
    rd_expect(MLD_REG_CNT_RETRIES, 32'(n_retry), MLD_RESP_OKAY);
    rd_expect(MLD_REG_CNT_TRANSIENT, 32'(n_trans), MLD_RESP_OKAY);
    rd_expect(MLD_REG_CNT_REPAIRS, 32'(n_repair), MLD_RESP_OKAY);
    wr(MLD_REG_CNT_TILES, 32'd0);
    rd_expect(MLD_REG_CNT_TILES, 32'd0, MLD_RESP_OKAY);
    n_rel = 0;
    pulses_on = 1;

    $display("[tb] jobs with two committed columns");
    rcv_fmap = PCOLS'(3);
    wr(MLD_REG_DOORBELL, nphase1);
    timeout = 0;
    do begin
      repeat (200) @(posedge clk);
      reg_read(MLD_REG_RING_TAIL, d, r);
      timeout++;
    end while (d != 32'(nphase1) && timeout < 4000);
    check(d == 32'(nphase1), $sformatf("tail stopped at %0d", d));
    rd_expect(MLD_REG_CNT_TILES, 32'(n_rel), MLD_RESP_OKAY);

    $display("[tb] fatal error while a job runs");
    wr(MLD_REG_IRQ_ENABLE, 32'h4);
    wr(MLD_REG_DOORBELL, njobs);
    timeout = 0;
    do begin
      repeat (200) @(posedge clk);
      reg_read(MLD_REG_STATUS, d, r);
      timeout++;
    end while ((d[1] == 1'b0 || d[3:2] != 2'd0) && timeout < 4000);
    check(d[1] == 1'b1 && d[3:2] == 2'd0, $sformatf("engine status 0x%0x after the fatal error", d
          ));
    check(irq, "no interrupt for the fatal error");
    reg_read(MLD_REG_IRQ_STATUS, d, r);
    check(d[2] == 1'b1, "fatal interrupt bit clear");
    timeout = dsc_reqs;
    wr(MLD_REG_DOORBELL, njobs + 1);
    repeat (300) @(posedge clk);
    check(dsc_reqs == timeout, "descriptor fetched after the fatal error");
    for (int i = 0; i < njobs; i++)
    check(sts_seen[i] == j_stsw[i] || (j_stsw[i] == 2 && sts_seen[i] <= 1), $sformatf(
          "job %0d status written %0d times, expected %0d", i, sts_seen[i], j_stsw[i]));
    pulses_on = 0;
    repeat (20) @(posedge clk);
    rd_expect(MLD_REG_CNT_ECC, 32'(n_ecc), MLD_RESP_OKAY);
    rd_expect(MLD_REG_FAIL_LANE, 32'h8000_0000 | 32'(fatal_lane), MLD_RESP_OKAY);
    check(lane_records == 1, $sformatf("%0d status records carry the failing lane", lane_records));

    check(tile_seen && tile_nonzero == 0, $sformatf(
          "tile record not zero for %0d cycles before the first tile", tile_nonzero));
    $display("[tb] %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #5ms;
    $display("ERROR: simulation timeout");
    $display("[tb] job state %02x, %0d tiles held, %0d transfers pending", cmd_job_state,
             tiles.size(), xfs.size());
    $display("TEST FAILED");
    $finish;
  end

endmodule
