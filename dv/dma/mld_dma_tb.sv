// DMA unit testbench

module mld_dma_tb;

  `include "mld_defs.vh"
  `include "mld_dma_defs.vh"

  localparam int AW = 40;
  localparam int SPM_KIB = 64;
  localparam int SPM_AW = 16;
  localparam int SPM_BYTES = SPM_KIB * 1024;
  localparam int SPM_SLOT = 8192;
  localparam int SPM_SPAN = 32768;
  localparam longint WIN_BASE[2] = '{64'h10_0000_0000, 64'h20_0000_0000};
  localparam longint WIN_SIZE = 64'h1_0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // AXI wires
  logic
      awvalid,
      awready,
      wvalid,
      wready,
      wlast,
      bvalid,
      bready,
      arvalid,
      arready,
      rvalid,
      rready,
      rlast;
  logic [3:0] awid, bid, arid, rid;
  logic [39:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, arcache;
  logic [255:0] wdata, rdata;
  logic [31:0] wstrb;

  // Command side
  logic cmd_xf_valid = 1'b0;
  logic dma_xf_ready;
  logic [MLD_XF_W-1:0] cmd_xf = '0;
  logic done_valid;
  logic [5:0] done_id;
  logic done_tag;
  logic done_dir;
  logic [7:0] done_err;
  logic [AW-1:0] done_addr;
  logic [2*AW-1:0] win_base;
  logic [2*AW-1:0] win_limit;
  logic abort_valid = 1'b0;
  logic abort_tag = 1'b0;
  logic abort_done;
  logic dsc_valid = 1'b0;
  logic dsc_ready;
  logic [AW-1:0] dsc_addr = '0;
  logic dsc_rsp_valid;
  logic [255:0] dsc_rsp_data;
  logic dsc_rsp_last;
  logic [7:0] dsc_rsp_err;
  logic sts_valid = 1'b0;
  logic sts_live = 1'b0;
  logic sts_ready;
  logic [AW-1:0] sts_addr = '0;
  logic [255:0] sts_data = '0;
  logic [31:0] sts_strb = '0;
  logic sts_done_valid;
  logic [7:0] sts_done_err;
  logic st_beats_valid;
  logic [15:0] st_beats;
  logic [5:0] st_id;
  logic st_tag;
  logic spm_req_valid;
  logic spm_req_ready;
  logic spm_req_write;
  logic [SPM_AW-1:0] spm_req_addr;
  logic [255:0] spm_req_wdata;
  logic [7:0] spm_req_wmask;
  logic spm_rsp_valid;
  logic [255:0] spm_rsp_data;
  logic [7:0] spm_rsp_poison;
  logic [MLD_XF_W-1:0] unused_state;
  logic [MLD_DMA_RD_STATE_W-1:0] rd_state;
  logic [MLD_DMA_WR_STATE_W-1:0] wr_state;

  assign win_base  = {40'(WIN_BASE[1]), 40'(WIN_BASE[0])};
  assign win_limit = {40'(WIN_BASE[1] + WIN_SIZE), 40'(WIN_BASE[0] + WIN_SIZE)};

  mld_dma #(
      .AW     (AW),
      .SPM_KIB(SPM_KIB)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .m_axi_awvalid     (awvalid),
      .m_axi_awready     (awready),
      .m_axi_awid        (awid),
      .m_axi_awaddr      (awaddr),
      .m_axi_awlen       (awlen),
      .m_axi_awsize      (awsize),
      .m_axi_awburst     (awburst),
      .m_axi_awcache     (awcache),
      .m_axi_awprot      (awprot),
      .m_axi_wvalid      (wvalid),
      .m_axi_wready      (wready),
      .m_axi_wdata       (wdata),
      .m_axi_wstrb       (wstrb),
      .m_axi_wlast       (wlast),
      .m_axi_bvalid      (bvalid),
      .m_axi_bready      (bready),
      .m_axi_bid         (bid),
      .m_axi_bresp       (bresp),
      .m_axi_arvalid     (arvalid),
      .m_axi_arready     (arready),
      .m_axi_arid        (arid),
      .m_axi_araddr      (araddr),
      .m_axi_arlen       (arlen),
      .m_axi_arsize      (arsize),
      .m_axi_arburst     (arburst),
      .m_axi_arcache     (arcache),
      .m_axi_arprot      (arprot),
      .m_axi_rvalid      (rvalid),
      .m_axi_rready      (rready),
      .m_axi_rid         (rid),
      .m_axi_rdata       (rdata),
      .m_axi_rresp       (rresp),
      .m_axi_rlast       (rlast),
      .cmd_xf_valid      (cmd_xf_valid),
      .cmd_xf_valid_dup  (cmd_xf_valid),
      .dma_xf_ready      (dma_xf_ready),
      .cmd_xf            (cmd_xf),
      .dma_xf_done_valid (done_valid),
      .dma_xf_done_id    (done_id),
      .dma_xf_done_tag   (done_tag),
      .dma_xf_done_dir   (done_dir),
      .dma_xf_done_err   (done_err),
      .dma_xf_done_addr  (done_addr),
      .cmd_win_base      (win_base),
      .cmd_win_limit     (win_limit),
      .cmd_abort_valid   (abort_valid),
      .cmd_abort_tag     (abort_tag),
      .dma_abort_done    (abort_done),
      .cmd_dsc_req_valid (dsc_valid),
      .dma_dsc_req_ready (dsc_ready),
      .cmd_dsc_req_addr  (dsc_addr),
      .dma_dsc_rsp_valid (dsc_rsp_valid),
      .dma_dsc_rsp_data  (dsc_rsp_data),
      .dma_dsc_rsp_last  (dsc_rsp_last),
      .dma_dsc_rsp_err   (dsc_rsp_err),
      .cmd_sts_req_valid (sts_valid),
      .cmd_sts_req_valid_dup(sts_valid),
      .cmd_sts_base      ({sts_addr, sts_addr}),
      .cmd_sts_live      ({1'b0, sts_live}),
      .dma_sts_req_ready (sts_ready),
      .cmd_sts_req_addr  (sts_addr),
      .cmd_sts_req_data  (sts_data),
      .cmd_sts_req_strb  (sts_strb),
      .dma_sts_done_valid(sts_done_valid),
      .dma_sts_done_err  (sts_done_err),
      .dma_st_beats_valid(st_beats_valid),
      .dma_st_beats      (st_beats),
      .dma_st_id         (st_id),
      .dma_st_tag        (st_tag),
      .dma_spm_req_valid (spm_req_valid),
      .spm_dma_req_ready (spm_req_ready),
      .dma_spm_req_write (spm_req_write),
      .dma_spm_req_addr  (spm_req_addr),
      .dma_spm_req_wdata (spm_req_wdata),
      .dma_spm_req_wmask (spm_req_wmask),
      .spm_dma_rsp_valid (spm_rsp_valid),
      .spm_dma_rsp_data  (spm_rsp_data),
      .spm_dma_rsp_poison(spm_rsp_poison),
      .dma_rd_state      (rd_state),
      .dma_wr_state      (wr_state)
  );

  // Compare every duplicated valid with its original
  int dup_mismatches = 0;
  always @(posedge clk) begin
    if (rst_n && ({dut.dma_xf_done_valid_dup, dut.dma_st_beats_valid_dup, dut.dma_sts_done_valid_dup,
                   dut.dma_dsc_rsp_valid_dup, dut.dma_abort_done_dup} !==
                  {done_valid, st_beats_valid, sts_done_valid, dsc_rsp_valid, abort_done})) begin
      if (dup_mismatches == 0) $display("ERROR duplicated valid differs at time %0t", $time);
      dup_mismatches++;
    end
  end

  mld_dma_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awcache(awcache),
      .awprot (awprot),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bid    (bid),
      .bresp  (bresp),
      .arvalid(arvalid),
      .arready(arready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arcache(arcache),
      .arprot (arprot),
      .rvalid (rvalid),
      .rready (rready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast)
  );

  // ---------------------------------------------------------------------------
  // Scratchpad model: random ready, read data in the third cycle after acceptance, in order

  logic [7:0] spm[SPM_BYTES];
  bit spm_poison[int];
  int spm_ready_pct = 100;
  logic [1:0] rsp_pipe_valid = '0;
  logic [SPM_AW-1:0] rsp_pipe_addr[2];

  always @(negedge clk) spm_req_ready = rst_n && ($urandom_range(0, 99) < spm_ready_pct);

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_pipe_valid <= '0;
      spm_rsp_valid  <= 1'b0;
    end else begin
      if (spm_req_valid && spm_req_ready && spm_req_write) begin
        for (int lane = 0; lane < 8; lane++) begin
          if (spm_req_wmask[lane]) begin
            for (int index = 0; index < 4; index++)
            spm[int'(spm_req_addr)+lane*4+index] = spm_req_wdata[lane*32+index*8+:8];
          end
        end
      end
      rsp_pipe_valid <= {rsp_pipe_valid[0], spm_req_valid && spm_req_ready && !spm_req_write};
      rsp_pipe_addr[0] <= spm_req_addr;
      rsp_pipe_addr[1] <= rsp_pipe_addr[0];
      spm_rsp_valid <= rsp_pipe_valid[1];
      for (int lane = 0; lane < 8; lane++) begin
        for (int index = 0; index < 4; index++)
        spm_rsp_data[lane*32+index*8+:8] <= spm[int'(rsp_pipe_addr[1])+lane*4+index];
        spm_rsp_poison[lane] <= spm_poison.exists((int'(rsp_pipe_addr[1]) >> 2) + lane);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Transfers and their expected outcome

  typedef struct {
    bit           dir;
    bit           tag;
    int           id;
    int           run;
    int           cnt[3];
    longint       mbase;
    longint       mstr[3];
    int           sbase;
    int           sstr[3];
    logic [127:0] strb;
    logic [7:0]   expect_err;
    longint       expect_addr;
    int           beats;
    bit           active;
    bit           done;
    longint       issued_at;
  } xf_t;

  xf_t xfs[64];
  logic [7:0] spm_before[64][SPM_SPAN];
  int errors = 0;
  int checks = 0;
  int completions = 0;
  int next_id = 0;
  longint next_mem[2] = '{64'h10_0000_0000, 64'h20_0000_0000};
  int next_slot = 0;
  longint cycle = 0;
  int aw_count = 0;

  function automatic logic [MLD_XF_W-1:0] pack(xf_t item);
    logic [MLD_XF_W-1:0] bits;
    bits = '0;
    bits[MLD_XF_TAG] = item.tag;
    bits[MLD_XF_DIR] = item.dir;
    bits[MLD_XF_ID_LSB+:MLD_XF_ID_W] = 6'(item.id);
    bits[MLD_XF_RUN_LSB+:16] = 16'(item.run);
    bits[MLD_XF_CNT0_LSB+:16] = 16'(item.cnt[0]);
    bits[MLD_XF_CNT1_LSB+:16] = 16'(item.cnt[1]);
    bits[MLD_XF_CNT2_LSB+:16] = 16'(item.cnt[2]);
    bits[MLD_XF_MBASE_LSB+:40] = 40'(item.mbase);
    bits[MLD_XF_MSTR0_LSB+:32] = 32'(item.mstr[0]);
    bits[MLD_XF_MSTR1_LSB+:32] = 32'(item.mstr[1]);
    bits[MLD_XF_MSTR2_LSB+:32] = 32'(item.mstr[2]);
    bits[MLD_XF_SBASE_LSB+:20] = 20'(item.sbase);
    bits[MLD_XF_SSTR0_LSB+:20] = 20'(item.sstr[0]);
    bits[MLD_XF_SSTR1_LSB+:20] = 20'(item.sstr[1]);
    bits[MLD_XF_SSTR2_LSB+:20] = 20'(item.sstr[2]);
    bits[MLD_XF_STRB_LSB+:128] = item.strb;
    return bits;
  endfunction

  function automatic longint run_maddr(xf_t item, int i0, int i1, int i2);
    return item.mbase + i0 * item.mstr[0] + i1 * item.mstr[1] + i2 * item.mstr[2];
  endfunction

  function automatic int run_saddr(xf_t item, int i0, int i1, int i2);
    return item.sbase + i0 * item.sstr[0] + i1 * item.sstr[1] + i2 * item.sstr[2];
  endfunction

  // Split a transfer into bursts the way the AXI rules require
  typedef struct {
    longint maddr;
    int     saddr;
    int     beats;
  } burst_t;

  // Rows of 1, 2 or 4 whole beats that follow each other on both sides form one run (doc/dma.rst)
  function automatic bit merged(xf_t item);
    return (item.run == 32 || item.run == 64 || item.run == 128) && item.mstr[0] == item.run &&
        item.sstr[0] == item.run && item.cnt[0] * item.run / 32 < 4096;
  endfunction

  function automatic void bursts_of(xf_t item, ref burst_t list[$]);
    list.delete();
    if (item.mbase % 32 != 0 || item.mstr[0] % 32 != 0 || item.mstr[1] % 32 != 0 || item.mstr[2] % 32 != 0)
      return;
    for (int i2 = 0; i2 < item.cnt[2]; i2++)
    for (int i1 = 0; i1 < item.cnt[1]; i1++)
    for (int i0 = 0; i0 < (merged(item) ? 1 : item.cnt[0]); i0++) begin
      longint maddr;
      int saddr;
      int left;
      maddr = run_maddr(item, i0, i1, i2);
      saddr = run_saddr(item, i0, i1, i2);
      left  = merged(item) ? item.cnt[0] * item.run / 32 : (item.run + 31) / 32;
      while (left > 0) begin
        burst_t one;
        int page;
        page = int'((4096 - (maddr % 4096)) / 32);
        one.maddr = maddr;
        one.saddr = saddr;
        one.beats = (left < 16) ? left : 16;
        if (page < one.beats) one.beats = page;
        if (one.beats <= 0) begin
          $display("ERROR burst split stalled at %h", maddr);
          $finish;
        end
        list.push_back(one);
        maddr += one.beats * 32;
        saddr += one.beats * 32;
        left -= one.beats;
      end
    end
  endfunction

  function automatic int round32(int value);
    return (value + 31) / 32 * 32;
  endfunction

  // Build a random transfer inside its tag's window and a free scratchpad slot
  function automatic xf_t random_xf(bit dir, bit tag, int max_run);
    xf_t item;
    int  span;
    item.dir = dir;
    item.tag = tag;
    item.id  = next_id;
    next_id  = (next_id + 1) % 64;
    do begin
      item.run = 4 * $urandom_range(1, max_run / 4);
      item.cnt[0] = $urandom_range(1, 4);
      item.cnt[1] = $urandom_range(1, 3);
      item.cnt[2] = $urandom_range(1, 2);
      item.sstr[0] = round32(item.run) + 32 * $urandom_range(0, 1);
      item.sstr[1] = item.sstr[0] * item.cnt[0] + 32 * $urandom_range(0, 1);
      item.sstr[2] = item.sstr[1] * item.cnt[1];
      span = item.sstr[2] * item.cnt[2];
    end while (span > SPM_SLOT);
    item.mstr[0] = longint'(round32(item.run)) + 32 * $urandom_range(0, 3);
    // Make every third transfer a block of back-to-back rows
    if ($urandom_range(0, 2) == 0) begin
      do begin
        item.run = 32 << $urandom_range(0, 2);
        item.cnt[0] = $urandom_range(2, 12);
        item.cnt[1] = $urandom_range(1, 2);
        item.cnt[2] = 1;
        item.sstr[0] = item.run;
        item.sstr[1] = item.sstr[0] * item.cnt[0] + 32 * $urandom_range(0, 1);
        item.sstr[2] = item.sstr[1] * item.cnt[1];
        span = item.sstr[2] * item.cnt[2];
      end while (span > SPM_SLOT);
      item.mstr[0] = item.run;
    end
    item.mstr[1] = item.mstr[0] * item.cnt[0] + 32 * $urandom_range(0, 40);
    item.mstr[2] = item.mstr[1] * item.cnt[1] + 4096 * $urandom_range(0, 2);
    // Start near a page end so that bursts split at 4 KiB
    item.mbase   = next_mem[tag] + 4096 - 32 * $urandom_range(1, 20);
    next_mem[tag] += 64'h10_0000;
    item.sbase = next_slot * SPM_SLOT;
    next_slot  = (next_slot + 1) % (SPM_BYTES / SPM_SLOT);
    for (int index = 0; index < 4; index++) item.strb[index*32+:32] = $urandom;
    if ($urandom_range(0, 2) == 0) item.strb = '1;
    item.expect_err = MLD_ERR_NONE;
    item.expect_addr = 0;
    item.beats = 0;
    item.active = 0;
    item.done = 0;
    return item;
  endfunction

  function automatic int total_beats(xf_t item);
    burst_t list[$];
    int sum;
    bursts_of(item, list);
    sum = 0;
    foreach (list[index]) sum += list[index].beats;
    return sum;
  endfunction

  // Fill a store's source with fresh bytes and snapshot a load's destination
  task automatic prepare(ref xf_t item);
    for (int index = 0; index < SPM_SPAN && item.sbase + index < SPM_BYTES; index++) begin
      if (item.dir && index < SPM_SLOT) spm[item.sbase+index] = 8'($urandom);
      spm_before[item.id][index] = spm[item.sbase+index];
    end
    item.beats = total_beats(item);
  endtask

  task automatic submit(xf_t item);
    prepare(item);
    item.active = 1;
    item.issued_at = cycle;
    xfs[item.id] = item;
    @(negedge clk);
    cmd_xf = pack(item);
    cmd_xf_valid = 1'b1;
    do @(posedge clk); while (!dma_xf_ready);
    #0.1 cmd_xf_valid = 1'b0;
  endtask

  // Compare the destination with the reference at completion
  task automatic check_data(int id);
    int bad;
    xf_t item;
    logic [7:0] expect_spm[SPM_SPAN];
    int extent;
    item = xfs[id];
    bad = 0;
    extent = run_saddr(item, item.cnt[0] - 1, item.cnt[1] - 1, item.cnt[2] - 1) - item.sbase +
        round32(item.run);
    if (extent < SPM_SLOT) extent = SPM_SLOT;
    if (!item.dir) begin
      for (int index = 0; index < SPM_SPAN; index++) expect_spm[index] = spm_before[id][index];
      for (int i2 = 0; i2 < item.cnt[2]; i2++)
      for (int i1 = 0; i1 < item.cnt[1]; i1++)
      for (int i0 = 0; i0 < item.cnt[0]; i0++)
      for (int b = 0; b < item.run; b++)
      expect_spm[run_saddr(item, i0, i1, i2)-item.sbase+b] =
          u_mem.peek(run_maddr(item, i0, i1, i2) + b);
      for (int index = 0; index < extent; index++) begin
        if (spm[item.sbase+index] !== expect_spm[index]) bad++;
      end
    end else begin
      for (int i2 = 0; i2 < item.cnt[2]; i2++)
      for (int i1 = 0; i1 < item.cnt[1]; i1++)
      for (int i0 = 0; i0 < item.cnt[0]; i0++)
      for (int b = 0; b < round32(item.run); b++) begin
        longint maddr;
        logic [7:0] want;
        maddr = run_maddr(item, i0, i1, i2) + b;
        if (b < item.run && item.strb[b%128]) want = spm[run_saddr(item, i0, i1, i2)+b];
        else want = u_mem.initial_byte(maddr);
        if (u_mem.peek(maddr) !== want) bad++;
      end
    end
    checks++;
    if (bad != 0) begin
      errors++;
      $display("ERROR transfer %0d (%s): %0d bytes differ", item.id, item.dir ? "store" : "load",
               bad);
    end
  endtask

  // Check the channel state in the first cycle after every reset
  // The W channel holds no free pool, so its registers must read zero. Its lowest bit is the drop flag
  // of the job queue head, which is payload and not reset, so it is left out of both checks. A reset in
  // mid-traffic must leave the same state as the first reset.
  localparam int W_STATE_LSB = MLD_DMA_B_STATE_W;
  localparam logic [MLD_DMA_WR_STATE_W-1:0] WR_STATE_MASK = ~(MLD_DMA_WR_STATE_W'(1) << W_STATE_LSB);
  logic rst_n_q = 1'b0;
  int resets = 0;
  logic [MLD_DMA_RD_STATE_W-1:0] rd_state_reset;
  logic [MLD_DMA_WR_STATE_W-1:0] wr_state_reset;
  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if (rst_n && !rst_n_q) begin
      resets++;
      if (resets == 1) begin
        rd_state_reset = rd_state;
        wr_state_reset = wr_state & WR_STATE_MASK;
      end
      if (wr_state[W_STATE_LSB+1+:MLD_DMA_W_STATE_W-1] !== '0 || wlast !== 1'b0) begin
        errors++;
        $display("ERROR W channel registers %h and WLAST %b after reset",
                 wr_state[W_STATE_LSB+1+:MLD_DMA_W_STATE_W-1], wlast);
      end
      if (rd_state !== rd_state_reset || (wr_state & WR_STATE_MASK) !== wr_state_reset) begin
        errors++;
        $display("ERROR channel state after reset %0d: read %h, write %h, expected %h and %h", resets,
                 rd_state, wr_state & WR_STATE_MASK, rd_state_reset, wr_state_reset);
      end
    end
  end

  // Fail a stalled or runaway run on cycles instead of wall-clock time
  localparam longint CYCLE_LIMIT = 400000;
  localparam int STALL_LIMIT = 50000;
  int quiet = 0;
  always @(posedge clk) begin
    if ((arvalid && arready) || (rvalid && rready) || (awvalid && awready) || (wvalid && wready) ||
        (bvalid && bready) || (cmd_xf_valid && dma_xf_ready) || done_valid || !rst_n)
      quiet <= 0;
    else quiet <= quiet + 1;
    if (quiet >= STALL_LIMIT || cycle >= CYCLE_LIMIT) begin
      $display("ERROR watchdog: %0d cycles, %0d cycles without a handshake", cycle, quiet);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Check every completion against its transfer
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if ($test$plusargs("trace") && rvalid && rready)
        $display("%0d R id %0d resp %0d last %0d", cycle, rid, rresp, rlast);
      if ($test$plusargs("trace") && arvalid && arready)
        $display("%0d AR id %0d addr %h len %0d", cycle, arid, araddr, arlen);
      if ($test$plusargs("trace") && bvalid && bready)
        $display("%0d B id %0d resp %0d", cycle, bid, bresp);
      if ($test$plusargs("trace") && awvalid && awready)
        $display("%0d AW id %0d addr %h len %0d", cycle, awid, awaddr, awlen);
      if (awvalid && awready) aw_count++;
      if (done_valid) begin
        completions++;
        if (!xfs[done_id].active || xfs[done_id].done) begin
          errors++;
          $display("ERROR completion for transfer %0d that is not outstanding", done_id);
        end else begin
          xfs[done_id].done = 1;
          checks++;
          if (done_tag != xfs[done_id].tag || done_dir != xfs[done_id].dir || done_err != xfs[done_id].expect_err) begin
            errors++;
            $display("ERROR transfer %0d: tag %0d dir %0d err %h, expected %0d %0d %h", done_id,
                     done_tag, done_dir, done_err, xfs[done_id].tag, xfs[done_id].dir,
                     xfs[done_id].expect_err);
          end
          if (done_err != MLD_ERR_NONE && longint'(done_addr) != xfs[done_id].expect_addr) begin
            errors++;
            $display("ERROR transfer %0d: error address %h expected %h", done_id, done_addr,
                     xfs[done_id].expect_addr);
          end
          if (done_err == MLD_ERR_NONE) check_data(int'(done_id));
        end
      end
      if (st_beats_valid) begin
        checks++;
        if (xfs[st_id].expect_err == MLD_ERR_NONE && int'(st_beats) != xfs[st_id].beats) begin
          errors++;
          $display("ERROR store %0d sent %0d beats, expected %0d", st_id, st_beats,
                   xfs[st_id].beats);
        end
      end
    end
  end

  task automatic wait_done(int id, int limit);
    int waited;
    waited = 0;
    while (!xfs[id].done && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!xfs[id].done) begin
      errors++;
      $display("ERROR transfer %0d never completed", id);
      xfs[id].done = 1;
    end
  endtask

  task automatic wait_all(int limit);
    for (int id = 0; id < 64; id++) if (xfs[id].active) wait_done(id, limit);
    for (int id = 0; id < 64; id++) xfs[id].active = 0;
  endtask

  task automatic random_batch(int count, int max_run);
    int ids[$];
    for (int index = 0; index < count; index++) begin
      xf_t item;
      item = random_xf($urandom_range(0, 1), $urandom_range(0, 1), max_run);
      ids.push_back(item.id);
      submit(item);
      if (ids.size() == 6) begin
        wait_done(ids.pop_front(), 40000);
      end
    end
    wait_all(40000);
  endtask

  // ---------------------------------------------------------------------------

  initial begin
    burst_t list[$];
    xf_t item;
    xf_t other;
    longint start;
    longint finish;
    longint beats_before;

    for (int index = 0; index < SPM_BYTES; index++) spm[index] = 8'($urandom);
    for (int id = 0; id < 64; id++) begin
      xfs[id].active = 0;
      xfs[id].done   = 0;
    end
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1'b1;

    // A transfer in the first cycle after reset
    $display("[dma] transfer in the first cycle after reset");
    item = random_xf(0, 0, 256);
    prepare(item);
    item.active = 1;
    xfs[item.id] = item;
    cmd_xf = pack(item);
    cmd_xf_valid = 1'b1;
    @(posedge clk);
    if (!dma_xf_ready) begin
      errors++;
      $display("ERROR transfer not accepted in the first cycle after reset");
    end
    #0.1 cmd_xf_valid = 1'b0;
    wait_all(20000);

    $display("[dma] random transfers, short latency, full readiness");
    random_batch(30, 512);
    $display("[dma]   %0d completions, %0d checks, %0d errors", completions, checks, errors);

    $display("[dma] random transfers with backpressure and reordering");
    u_mem.ready_pct = 60;
    u_mem.valid_pct = 70;
    u_mem.read_latency = 40;
    spm_ready_pct = 60;
    random_batch(40, 512);
    $display("[dma]   %0d completions, %0d checks, %0d errors", completions, checks, errors);

    // Bus errors on the first, a middle and the last beat of a burst
    $display("[dma] read and write errors");
    for (int round = 0; round < 12; round++) begin
      int pick;
      int beat;
      bit store;
      store = (round % 2 == 1);
      item  = random_xf(store, round % 2 == 0, 512);
      bursts_of(item, list);
      pick = $urandom_range(0, list.size() - 1);
      beat = (round % 3 == 0) ?
          0 : (round % 3 == 1) ? list[pick].beats - 1 : $urandom_range(0, list[pick].beats - 1);
      if (!store) begin
        u_mem.read_error_beat[list[pick].maddr] = beat;
        u_mem.read_error_resp[list[pick].maddr] = (round % 4 < 2) ? 2'b10 : 2'b11;
        item.expect_err = (round % 4 < 2) ? MLD_ERR_RD_SLV : MLD_ERR_RD_DEC;
      end else begin
        u_mem.write_error_resp[list[pick].maddr] = (round % 4 < 2) ? 2'b10 : 2'b11;
        item.expect_err = (round % 4 < 2) ? MLD_ERR_WR_SLV : MLD_ERR_WR_DEC;
      end
      item.expect_addr = list[pick].maddr;
      // The other job keeps running next to the failing one
      other = random_xf($urandom_range(0, 1), !item.tag, 256);
      submit(other);
      submit(item);
      wait_all(40000);
    end
    $display("[dma]   %0d completions, %0d checks, %0d errors", completions, checks, errors);

    // Poisoned staging data stops the burst before its address goes out
    $display("[dma] poisoned store");
    for (int round = 0; round < 6; round++) begin
      int pick;
      int lane;
      item = random_xf(1, round % 2, 512);
      bursts_of(item, list);
      pick = $urandom_range(0, list.size() - 1);
      lane = (list[pick].saddr >> 2) + $urandom_range(0, list[pick].beats * 8 - 1);
      if (lane * 4 >= run_saddr(
              item, 0, 0, 0
          ) + 0 && (lane * 4 - list[pick].saddr) < item.run) begin
        spm_poison[lane] = 1'b1;
        item.expect_err  = MLD_ERR_POISON;
        item.expect_addr = lane * 4;
        for (int earlier = 0; earlier < pick; earlier++) begin
          for (int index = 0; index < list[earlier].beats * 8; index++) begin
            if (spm_poison.exists((list[earlier].saddr >> 2) + index)) item.expect_addr = 0;
          end
        end
        submit(item);
        wait_all(40000);
        if (item.expect_addr != 0) begin
          checks++;
          for (int index = 0; index < list[pick].beats * 32; index++) begin
            if (u_mem.peek(
                    list[pick].maddr + index
                ) !== u_mem.initial_byte(
                    list[pick].maddr + index
                )) begin
              errors++;
              $display("ERROR poisoned burst at %h reached memory", list[pick].maddr);
              break;
            end
          end
        end
        spm_poison.delete();
      end
    end
    $display("[dma]   %0d completions, %0d checks, %0d errors", completions, checks, errors);

    // Window and alignment refusals issue nothing
    $display("[dma] window and alignment refusals");
    for (int round = 0; round < 6; round++) begin
      item = random_xf(round % 2, round % 2, 256);
      if (round < 2) item.mbase = WIN_BASE[item.tag] + WIN_SIZE - 64;
      else if (round < 4) item.mbase = WIN_BASE[item.tag] - 4096;
      else item.mstr[0] = item.mstr[0] + 4;
      item.expect_err = (round < 4) ? MLD_ERR_XF_WINDOW : MLD_ERR_ALIGN;
      item.expect_addr = item.mbase;
      beats_before = u_mem.r_beats + u_mem.w_beats;
      submit(item);
      wait_all(2000);
      if (u_mem.r_beats + u_mem.w_beats != beats_before) begin
        errors++;
        $display("ERROR refused transfer moved data");
      end
    end
    $display("[dma]   %0d completions, %0d checks, %0d errors", completions, checks, errors);

    // Abort drops queued work and drains the rest
    $display("[dma] abort");
    u_mem.read_latency = 200;
    for (int index = 0; index < 4; index++) begin
      item = random_xf(index % 2, 1, 512);
      submit(item);
    end
    repeat (50) @(posedge clk);
    @(negedge clk);
    abort_valid = 1'b1;
    abort_tag   = 1'b1;
    @(negedge clk);
    abort_valid = 1'b0;
    start = cycle;
    while (!abort_done && cycle - start < 5000) @(posedge clk);
    checks++;
    if (!abort_done) begin
      errors++;
      $display("ERROR abort never finished");
    end else begin
      $display("[dma]   abort done after %0d cycles, %0d reads and %0d writes open", cycle - start,
               u_mem.reads_open, u_mem.writes_open);
      if (u_mem.reads_open != 0 || u_mem.writes_open != 0) begin
        errors++;
        $display("ERROR transactions still open after abort");
      end
    end
    repeat (20) @(posedge clk);
    for (int id = 0; id < 64; id++) xfs[id].active = 0;
    item = random_xf(0, 1, 256);
    submit(item);
    wait_all(20000);

    // Descriptor fetch and status write share the port
    $display("[dma] descriptor fetch and status write");
    u_mem.read_latency = 30;
    for (int round = 0; round < 4; round++) begin
      logic [255:0] want;
      int beat;
      @(negedge clk);
      dsc_addr  = 40'(WIN_BASE[0] + 64'h8000_0000 + round * 128);
      dsc_valid = 1'b1;
      do @(posedge clk); while (!dsc_ready);
      #0.1 dsc_valid = 1'b0;
      beat = 0;
      while (beat < 4) begin
        @(posedge clk);
        if (dsc_rsp_valid) begin
          for (int lane = 0; lane < 32; lane++)
          want[lane*8+:8] = u_mem.peek(longint'(dsc_addr) + beat * 32 + lane);
          checks++;
          if (dsc_rsp_data !== want || dsc_rsp_err != 8'h00 || dsc_rsp_last != (beat == 3)) begin
            errors++;
            $display("ERROR descriptor beat %0d mismatch", beat);
          end
          beat++;
        end
      end
      @(negedge clk);
      sts_addr  = 40'(WIN_BASE[1] + 64'h8000_0000 + round * 32);
      sts_data  = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      sts_strb  = (round == 0) ? 32'hffff_ffff : $urandom;
      sts_live  = 1'b1;
      sts_valid = 1'b1;
      do @(posedge clk); while (!sts_ready);
      #0.1 sts_valid = 1'b0;
      while (!sts_done_valid) @(posedge clk);
      sts_live = 1'b0;
      checks++;
      for (int lane = 0; lane < 32; lane++) begin
        logic [7:0] want_byte;
        want_byte = sts_strb[lane] ? sts_data[lane*8+:8] :
            u_mem.initial_byte(longint'(sts_addr) + lane);
        if (u_mem.peek(longint'(sts_addr) + lane) !== want_byte || sts_done_err != 8'h00) begin
          errors++;
          $display("ERROR status byte %0d mismatch", lane);
          break;
        end
      end
    end

    // Reset in the middle of traffic, then carry on
    $display("[dma] reset in mid-traffic");
    u_mem.read_latency = 40;
    for (int index = 0; index < 4; index++) begin
      item = random_xf(index % 2, index % 2, 512);
      submit(item);
    end
    repeat ($urandom_range(20, 120)) @(posedge clk);
    #0.1 rst_n = 1'b0;
    for (int id = 0; id < 64; id++) xfs[id].active = 0;
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;
    item = random_xf(1, 0, 512);
    submit(item);
    wait_all(20000);
    random_batch(10, 512);
    $display("[dma]   %0d completions, %0d checks, %0d errors", completions, checks, errors);

    // Throughput against 200 cycles of read latency
    $display("[dma] throughput");
    u_mem.read_latency = 200;
    u_mem.write_latency = 20;
    u_mem.ready_pct = 100;
    u_mem.valid_pct = 100;
    u_mem.interleave = 0;
    spm_ready_pct = 100;
    item = random_xf(0, 0, 256);
    item.run = 32768;
    item.cnt = '{1, 1, 1};
    item.sbase = 0;
    item.sstr = '{0, 0, 0};
    item.mbase = WIN_BASE[0] + 64'h4000_0000;
    beats_before = u_mem.r_beats;
    u_mem.r_first = 0;
    start = cycle;
    submit(item);
    wait_all(40000);
    finish = cycle;
    $display(
        "[dma]   load: %0d beats, %0d cycles from request to completion, %0.3f beats per cycle once data flows",
        u_mem.r_beats - beats_before, finish - start,
        real'(u_mem.r_beats - beats_before) / real'(u_mem.r_last - u_mem.r_first + 1));
    if (real'(u_mem.r_beats - beats_before) / real'(u_mem.r_last - u_mem.r_first + 1) < 0.95) begin
      errors++;
      $display("ERROR load throughput too low");
    end
    item = random_xf(1, 0, 256);
    item.run = 32768;
    item.cnt = '{1, 1, 1};
    item.sbase = 0;
    item.sstr = '{0, 0, 0};
    item.strb = '1;
    item.mbase = WIN_BASE[0] + 64'h5000_0000;
    beats_before = u_mem.w_beats;
    u_mem.w_first = 0;
    start = cycle;
    xfs[item.id] = item;
    xfs[item.id].beats = total_beats(item);
    xfs[item.id].active = 1;
    @(negedge clk);
    cmd_xf = pack(item);
    cmd_xf_valid = 1'b1;
    do @(posedge clk); while (!dma_xf_ready);
    #0.1 cmd_xf_valid = 1'b0;
    wait_all(40000);
    finish = cycle;
    $display(
        "[dma]   store: %0d beats, %0d cycles from request to completion, %0.3f beats per cycle once data flows",
        u_mem.w_beats - beats_before, finish - start,
        real'(u_mem.w_beats - beats_before) / real'(u_mem.w_last - u_mem.w_first + 1));
    if (real'(u_mem.w_beats - beats_before) / real'(u_mem.w_last - u_mem.w_first + 1) < 0.95) begin
      errors++;
      $display("ERROR store throughput too low");
    end
    // Eight open writes cover 128 beats, so a slow write response limits stores
    u_mem.write_latency = 200;
    item.id = next_id;
    next_id = (next_id + 1) % 64;
    item.mbase = WIN_BASE[0] + 64'h6000_0000;
    beats_before = u_mem.w_beats;
    u_mem.w_first = 0;
    xfs[item.id] = item;
    xfs[item.id].beats = total_beats(item);
    xfs[item.id].active = 1;
    @(negedge clk);
    cmd_xf = pack(item);
    cmd_xf_valid = 1'b1;
    do @(posedge clk); while (!dma_xf_ready);
    #0.1 cmd_xf_valid = 1'b0;
    wait_all(40000);
    $display("[dma]   store with 200-cycle write responses: %0.3f beats per cycle once data flows",
             real'(u_mem.w_beats - beats_before) / real'(u_mem.w_last - u_mem.w_first + 1));
    // Store a tile image of 256 rows of 32 bytes with a partial strobe pattern
    u_mem.write_latency = 20;
    begin
      burst_t list[$];
      int aw_before;
      item = random_xf(1, 0, 256);
      item.run = 32;
      item.cnt = '{256, 1, 1};
      item.mstr = '{32, 8192, 8192};
      item.sstr = '{32, 8192, 8192};
      item.sbase = 0;
      item.mbase = WIN_BASE[0] + 64'h7000_0000 + 64'h0F00;
      for (int index = 0; index < 4; index++) item.strb[index*32+:32] = 32'hFFFF_FFF0;
      bursts_of(item, list);
      aw_before = aw_count;
      beats_before = u_mem.w_beats;
      u_mem.w_first = 0;
      submit(item);
      wait_all(40000);
      $display("[dma]   tile image store: %0d bursts for %0d rows, %0.3f beats per cycle once data flows",
               aw_count - aw_before, item.cnt[0],
               real'(u_mem.w_beats - beats_before) / real'(u_mem.w_last - u_mem.w_first + 1));
      if (aw_count - aw_before != list.size() || list.size() != 17) begin
        errors++;
        $display("ERROR tile image store took %0d bursts, expected %0d (17)", aw_count - aw_before,
                 list.size());
      end
      if (real'(u_mem.w_beats - beats_before) / real'(u_mem.w_last - u_mem.w_first + 1) < 0.95) begin
        errors++;
        $display("ERROR tile image store throughput too low");
      end
    end
    // Store long runs that start and end inside a beat, so the pattern repeats over many beats
    $display("[dma] long partial store runs");
    begin
      burst_t list[$];
      int masked;
      int aw_before;
      item = random_xf(1, 1, 256);
      item.run = 37 * 32 + 12;
      item.cnt = '{3, 1, 1};
      item.mstr = '{4032, 16384, 16384};
      item.sstr = '{1216, 4096, 4096};
      item.sbase = 0;
      item.mbase = WIN_BASE[1] + 64'h7000_0000 + 4096 - 5 * 32;
      item.strb = {32'hFF00_FFFF, 32'h0FF0_FFFF, 32'hFFFF_FFFF, 32'hFFFF_F000};
      bursts_of(item, list);
      masked = 0;
      for (int b = 128; b < item.run; b++) if (!item.strb[b%128]) masked++;
      $display("[dma]   %0d bytes per run, %0d bursts, %0d masked bytes past the fourth beat", item.run,
               list.size(), masked);
      aw_before = aw_count;
      submit(item);
      wait_all(40000);
      if (aw_count - aw_before != list.size() || list.size() != 10 || masked == 0) begin
        errors++;
        $display("ERROR long partial store took %0d bursts, expected %0d (10)", aw_count - aw_before,
                 list.size());
      end
    end
    $display("[dma]   %0d completions, %0d checks, %0d errors", completions, checks, errors);
    $display("[dma]   most reads open %0d, most writes open %0d", u_mem.reads_open_max,
             u_mem.writes_open_max);

    errors += u_mem.errors;
    errors += dup_mismatches;
    $display("[dma] duplicated valids differ in %0d cycles", dup_mismatches);
    $display("[dma] %0d completions, %0d checks, %0d errors in %0d cycles", completions, checks, errors,
             cycle);
    if (errors == 0 && checks > 100 && resets == 2) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
