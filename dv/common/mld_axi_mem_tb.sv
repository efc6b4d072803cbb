// AXI4 memory model self-test
module mld_axi_mem_tb;
  import mld_tb_pkg::*;

  localparam longint MEM_BYTES = 64'h10_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1250 clk = ~clk;

  logic [  3:0] awid;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic         awvalid;
  logic         awready;
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  3:0] arid;
  logic [ 39:0] araddr;
  logic [  7:0] arlen;
  logic         arvalid;
  logic         arready;
  logic [  3:0] rid;
  logic [255:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;

  mld_axi_mem #(
      .AW(40)
  ) mem (
      .clk(clk),
      .rst_n(rst_n),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(3'd5),
      .awburst(2'b01),
      .awcache(4'b0011),
      .awprot(3'b000),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .wvalid(wvalid),
      .wready(wready),
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(3'd5),
      .arburst(2'b01),
      .arcache(4'b0011),
      .arprot(3'b000),
      .arvalid(arvalid),
      .arready(arready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(rready)
  );

  typedef struct {
    logic [3:0] id;
    longint     addr;
    int         len;
  } req_t;

  mld_axi_mem_ctl ctl = mem_ctl();
  int errors = 0;
  longint cycles = 0;
  byte shadow[longint];
  req_t reads_open[$];
  int beats_seen[16];
  logic [1:0] resp_seen[$];
  longint first_beat_cycle = -1;

  always @(posedge clk) begin
    cycles++;
    if (cycles > 400_000) begin
      $display("[mem_tb] WATCHDOG: over 400000 cycles");
      $display("TEST FAILED");
      $fatal(1, "cycle budget exceeded");
    end
  end

  function automatic void fail(string message);
    errors++;
    $display("[mem_tb] ERROR %0d: %s", cycles, message);
  endfunction

  function automatic longint random_burst_addr(int len);
    longint addr;
    do addr = longint'($urandom % (MEM_BYTES / 32)) * 32; while ((addr % 4096) + (len + 1) * 32 > 4096);
    return addr;
  endfunction

  // Sample at the falling edge and drive just after the rising edge, clear of the model's clocked block
  task automatic handshake(string channel);
    bit hit;
    do begin
      @(negedge clk);
      case (channel)
        "AW": hit = awready;
        "W": hit = wready;
        "B": hit = bvalid;
        default: hit = arready;
      endcase
      @(posedge clk);
      #1;
    end while (!hit);
  endtask

  // Write one burst and wait for its response
  task automatic write_burst(logic [3:0] id, longint addr, int len, output logic [1:0] resp);
    awvalid = 1'b1;
    awid    = id;
    awaddr  = addr[39:0];
    awlen   = 8'(len);
    handshake("AW");
    awvalid = 1'b0;
    for (int beat = 0; beat <= len; beat++) begin
      logic [255:0] data;
      logic [31:0] strb;
      for (int w = 0; w < 8; w++) data[32*w+:32] = $urandom;
      strb = (beat % 3 == 1) ? $urandom : '1;
      for (int b = 0; b < 32; b++) if (strb[b]) shadow[addr+32*beat+b] = data[8*b+:8];
      wvalid = 1'b1;
      wdata  = data;
      wstrb  = strb;
      wlast  = beat == len;
      handshake("W");
      wvalid = 1'b0;
    end
    bready = 1'b1;
    @(negedge clk);
    while (!bvalid) @(negedge clk);
    resp = bresp;
    if (bid !== id) fail($sformatf("B id %0d, expected %0d", bid, id));
    @(posedge clk);
    #1;
    bready = 1'b0;
  endtask

  // Check every read beat against the shadow image, in order per ID
  always @(posedge clk) begin
    if (rst_n && rvalid && rready) begin
      automatic int index = -1;
      foreach (reads_open[i])
        if (reads_open[i].id == rid) begin
          index = i;
          break;
        end
      if (first_beat_cycle < 0) first_beat_cycle = cycles;
      if (index < 0) begin
        fail($sformatf("read beat with id %0d and no open burst", rid));
      end else begin
        automatic req_t req = reads_open[index];
        automatic int beat = beats_seen[rid];
        resp_seen.push_back(rresp);
        if (rresp == RESP_OKAY)
          for (int b = 0; b < 32; b++) begin
            automatic longint addr = req.addr + 32 * beat + b;
            if (shadow.exists(addr) && rdata[8*b+:8] !== shadow[addr]) begin
              fail($sformatf("read 0x%0h: 0x%02h, expected 0x%02h", addr, rdata[8*b+:8],
                             shadow[addr]));
              break;
            end
          end
        if (rlast !== (beat == req.len)) fail($sformatf("RLAST %b on beat %0d of %0d", rlast, beat, req.len));
        if (beat == req.len) begin
          beats_seen[rid] = 0;
          reads_open.delete(index);
        end else begin
          beats_seen[rid] = beat + 1;
        end
      end
    end
  end

  task automatic issue_read(logic [3:0] id, longint addr, int len);
    req_t req;
    req.id = id;
    req.addr = addr;
    req.len = len;
    arvalid = 1'b1;
    arid    = id;
    araddr  = addr[39:0];
    arlen   = 8'(len);
    handshake("AR");
    reads_open.push_back(req);
    arvalid = 1'b0;
  endtask

  task automatic drain_reads();
    int waited = 0;
    while (reads_open.size() > 0 && waited < 50_000) begin
      @(posedge clk);
      waited++;
    end
    #1;
    if (reads_open.size() > 0) fail($sformatf("%0d reads never completed", reads_open.size()));
  endtask

  initial begin
    logic [1:0] resp;
    req_t written[$];
    awvalid = 0;
    wvalid = 0;
    bready = 0;
    arvalid = 0;
    rready = 1;
    tbmem_init(MEM_BYTES);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    ctl.set_random(70, 20, 1);
    ctl.rd_latency = 60;
    ctl.rd_jitter = 30;
    ctl.wr_latency = 10;

    // Write random bursts
    $display("[mem_tb] writing 60 bursts");
    for (int i = 0; i < 60; i++) begin
      req_t req;
      req.len = $urandom % 16;
      req.addr = random_burst_addr(req.len);
      req.id = 4'($urandom % 8);
      write_burst(req.id, req.addr, req.len, resp);
      if (resp !== RESP_OKAY) fail($sformatf("write response %b", resp));
      written.push_back(req);
    end

    // Read them back with many IDs outstanding
    $display("[mem_tb] reading back with up to 12 bursts open");
    foreach (written[i]) begin
      while (reads_open.size() >= 12) @(posedge clk);
      #1;
      issue_read(4'($urandom % 16), written[i].addr, written[i].len);
    end
    drain_reads();
    if (!ctl.ids_interleaved) fail("no interleaving across IDs seen");
    if (!ctl.ids_reordered) fail("no reordering across IDs seen");
    $display("[mem_tb] %0d read beats checked, most open %0d", ctl.rd_beats, ctl.rd_outstanding_max);

    // Read latency
    ctl.set_random(100, 0, 0);
    ctl.rd_latency = 200;
    ctl.rd_jitter = 0;
    first_beat_cycle = -1;
    begin
      longint start;
      issue_read(0, 0, 0);
      start = cycles;
      drain_reads();
      if (first_beat_cycle - start < 200)
        fail($sformatf("first beat after %0d cycles, latency is 200", first_beat_cycle - start));
      $display("[mem_tb] read latency %0d cycles", first_beat_cycle - start);
    end
    ctl.rd_latency = 20;

    // Error on beat 2 of a read burst
    $display("[mem_tb] injected read and write errors");
    resp_seen.delete();
    ctl.inject(0, 4096, 4096 + 512, 2, RESP_SLVERR);
    issue_read(3, 4096, 5);
    drain_reads();
    foreach (resp_seen[i])
      if (resp_seen[i] !== (i == 2 ? RESP_SLVERR : RESP_OKAY))
        fail($sformatf("read beat %0d answered %b", i, resp_seen[i]));
    if (ctl.last_inject_addr != 4096) fail("injected burst address not recorded");

    // Out of range reads fail on every beat
    resp_seen.delete();
    issue_read(1, MEM_BYTES, 3);
    drain_reads();
    foreach (resp_seen[i])
      if (resp_seen[i] !== RESP_DECERR) fail($sformatf("out of range beat %0d answered %b", i, resp_seen[i]));

    // Write errors
    ctl.inject(1, 8192 + 64, 8192 + 96, -1, RESP_DECERR);
    write_burst(2, 8192, 3, resp);
    if (resp !== RESP_DECERR) fail($sformatf("write error answered %b", resp));
    write_burst(2, 8192, 3, resp);
    if (resp !== RESP_OKAY) fail($sformatf("write after a one-shot error answered %b", resp));

    // The protocol checks must catch a 4 KiB crossing and a wrong WLAST
    $display("[mem_tb] protocol checks");
    begin
      int errors_before;
      errors_before = ctl.proto_errors;
      issue_read(0, 4096 - 64, 3);
      drain_reads();
      if (ctl.proto_errors != errors_before + 1) fail("4 KiB crossing not flagged");
      errors_before = ctl.proto_errors;
      awvalid = 1'b1;
      awid    = 0;
      awaddr  = 40'h3000;
      awlen   = 8'd1;
      handshake("AW");
      awvalid = 1'b0;
      wvalid  = 1'b1;
      wstrb   = '1;
      wlast   = 1'b1;
      handshake("W");
      wvalid = 1'b0;
      repeat (4) @(posedge clk);
      if (ctl.proto_errors != errors_before + 1) fail("early WLAST not flagged");
      ctl.proto_errors = 0;
    end
    repeat (400) @(posedge clk);

    $display("[mem_tb] %0d cycles, %0d errors", cycles, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
