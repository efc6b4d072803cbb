// AXI4 memory model
module mld_axi_mem #(
    parameter int AW = 40,
    parameter int RD_IDS = 16,
    parameter int WR_IDS = 8
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic [   3:0] awid,
    input  logic [AW-1:0] awaddr,
    input  logic [   7:0] awlen,
    input  logic [   2:0] awsize,
    input  logic [   1:0] awburst,
    input  logic [   3:0] awcache,
    input  logic [   2:0] awprot,
    input  logic          awvalid,
    output logic          awready,
    input  logic [ 255:0] wdata,
    input  logic [  31:0] wstrb,
    input  logic          wlast,
    input  logic          wvalid,
    output logic          wready,
    output logic [   3:0] bid,
    output logic [   1:0] bresp,
    output logic          bvalid,
    input  logic          bready,
    input  logic [   3:0] arid,
    input  logic [AW-1:0] araddr,
    input  logic [   7:0] arlen,
    input  logic [   2:0] arsize,
    input  logic [   1:0] arburst,
    input  logic [   3:0] arcache,
    input  logic [   2:0] arprot,
    input  logic          arvalid,
    output logic          arready,
    output logic [   3:0] rid,
    output logic [ 255:0] rdata,
    output logic [   1:0] rresp,
    output logic          rlast,
    output logic          rvalid,
    input  logic          rready
);

  import "DPI-C" function void tbmem_read_beat(
    input longint addr,
    output bit [255:0] data
  );
  import "DPI-C" function void tbmem_write_beat(
    input longint addr,
    input bit [255:0] data,
    input bit [31:0] strb
  );
  import "DPI-C" function void tbmem_check_beat(
    input longint addr,
    input bit [255:0] data,
    input bit [31:0] strb
  );
  import "DPI-C" function int tbmem_in_range(
    input longint addr,
    input int bytes
  );

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam int W_BUFFER = 16;

  typedef struct {
    logic [3:0]  id;
    longint      addr;
    int          len;
    int          beat;
    longint      ready_at;
    int          err_beat;
    logic [1:0]  err_resp;
    bit          err_all;
    longint      serial;
    bit          held;
    logic [255:0] data[$];
    logic [31:0] strb[$];
  } burst_t;

  typedef struct {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } wbeat_t;

  mld_tb_pkg::mld_axi_mem_ctl ctl = mld_tb_pkg::mem_ctl();

  burst_t rd_q[$];
  burst_t aw_q[$];
  burst_t b_q[$];
  wbeat_t w_q[$];
  longint serial = 0;
  longint last_r_serial = -1;
  longint last_r_done_serial = -1;

  // Read hold, set by a testbench: bursts that overlap [rd_hold_lo, rd_hold_hi) wait while it is on
  bit     rd_hold_on = 0;
  longint rd_hold_lo = 0;
  longint rd_hold_hi = 0;
  int     rd_held = 0;

  function automatic bit chance(int pct);
    if (pct >= 100) return 1;
    if (pct <= 0) return 0;
    return ($urandom % 100) < pct;
  endfunction

  // Pick the error beat of a new burst from the injection rules
  function automatic void match_inject(bit write, ref burst_t burst);
    longint last_byte = burst.addr + (burst.len + 1) * 32;
    burst.err_beat = -1;
    burst.err_resp = RESP_OKAY;
    burst.err_all = 0;
    if (!tbmem_in_range(burst.addr, (burst.len + 1) * 32)) begin
      burst.err_beat = 0;
      burst.err_all = 1;
      burst.err_resp = RESP_DECERR;
      return;
    end
    foreach (ctl.injects[i]) begin
      if (ctl.injects[i].write != write || ctl.injects[i].remaining == 0) continue;
      if (burst.addr >= ctl.injects[i].hi || last_byte <= ctl.injects[i].lo) continue;
      burst.err_beat = (ctl.injects[i].beat < 0 || ctl.injects[i].beat > burst.len) ? burst.len :
          ctl.injects[i].beat;
      burst.err_resp = ctl.injects[i].resp;
      ctl.injects[i].remaining--;
      ctl.last_inject_addr = burst.addr;
      $display("[axi_mem] %0d: inject %s %s on burst 0x%0h len %0d beat %0d", ctl.cycle,
               write ? "write" : "read", ctl.injects[i].resp == RESP_SLVERR ? "SLVERR" : "DECERR",
               burst.addr, burst.len, burst.err_beat);
      return;
    end
  endfunction

  function automatic void proto_fail(string what);
    ctl.proto_errors++;
    $display("[axi_mem] %0d: PROTOCOL ERROR %s", ctl.cycle, what);
  endfunction

  // Check one address request
  function automatic void check_request(string channel, logic [3:0] id, longint addr, int len,
                                        logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                        logic [2:0] prot, int ids);
    if (burst != 2'b01) proto_fail($sformatf("%s burst type %0d", channel, burst));
    if (size != 3'd5) proto_fail($sformatf("%s size %0d", channel, size));
    if (len > 15) proto_fail($sformatf("%s len %0d", channel, len));
    if (addr[4:0] != 0) proto_fail($sformatf("%s address 0x%0h not 32-byte aligned", channel, addr));
    if ((addr & 4095) + (len + 1) * 32 > 4096)
      proto_fail($sformatf("%s burst 0x%0h len %0d crosses 4 KiB", channel, addr, len));
    if (id >= ids) proto_fail($sformatf("%s id %0d", channel, id));
    if (cache != 4'b0011) proto_fail($sformatf("%s cache %0h", channel, cache));
    if (prot != 3'b000) proto_fail($sformatf("%s prot %0h", channel, prot));
  endfunction

  // Hold a burst that has not started and overlaps the hold range
  function automatic bit read_held(int index);
    longint last_byte = rd_q[index].addr + (rd_q[index].len + 1) * 32;
    if (!rd_hold_on || rd_q[index].beat > 0) return 0;
    if (rd_q[index].addr >= rd_hold_hi || last_byte <= rd_hold_lo) return 0;
    if (!rd_q[index].held) begin
      rd_q[index].held = 1;
      rd_held++;
    end
    return 1;
  endfunction

  // Choose the next read burst to send a beat of, or -1
  function automatic int pick_read();
    int candidates[$];
    bit seen[16];
    if (!ctl.interleave) begin
      foreach (rd_q[i]) if (rd_q[i].beat > 0) return i;
    end
    foreach (rd_q[i]) begin
      if (seen[rd_q[i].id]) continue;
      seen[rd_q[i].id] = 1;
      if (rd_q[i].ready_at <= ctl.cycle && !read_held(i)) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    if (!ctl.reorder) return candidates[0];
    return candidates[$urandom%candidates.size()];
  endfunction

  function automatic int pick_write_response();
    int candidates[$];
    bit seen[16];
    foreach (b_q[i]) begin
      if (seen[b_q[i].id]) continue;
      seen[b_q[i].id] = 1;
      if (b_q[i].ready_at <= ctl.cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    if (!ctl.reorder) return candidates[0];
    return candidates[$urandom%candidates.size()];
  endfunction

  // Apply buffered write beats to the oldest open write burst
  function automatic void drain_writes();
    while (aw_q.size() > 0 && w_q.size() > 0) begin
      wbeat_t beat = w_q.pop_front();
      burst_t burst = aw_q[0];
      if (beat.last != (burst.beat == burst.len))
        proto_fail($sformatf("WLAST %0d on beat %0d of burst 0x%0h len %0d", beat.last,
                             burst.beat, burst.addr, burst.len));
      tbmem_check_beat(burst.addr + burst.beat * 32, beat.data, beat.strb);
      burst.data.push_back(beat.data);
      burst.strb.push_back(beat.strb);
      ctl.wr_beats++;
      burst.beat++;
      aw_q[0] = burst;
      if (burst.beat > burst.len) begin
        burst.ready_at = ctl.cycle + ctl.wr_latency + (ctl.b_gap_pct > 0 ? $urandom % 8 : 0);
        b_q.push_back(burst);
        void'(aw_q.pop_front());
      end
    end
  endfunction

  // Present the next read beat
  function automatic void next_read_beat();
    int pick;
    burst_t burst;
    logic [255:0] beat_data;
    rvalid <= 1'b0;
    if (chance(ctl.r_gap_pct)) return;
    pick = pick_read();
    if (pick < 0) return;
    burst = rd_q[pick];
    if (last_r_serial >= 0 && burst.serial != last_r_serial && burst.beat > 0) ctl.ids_interleaved = 1;
    if (burst.beat == 0 && rd_q[0].serial != burst.serial && rd_q[0].id != burst.id)
      ctl.ids_reordered = 1;
    last_r_serial = burst.serial;
    tbmem_read_beat(burst.addr + burst.beat * 32, beat_data);
    rvalid <= 1'b1;
    rid <= burst.id;
    rdata <= beat_data;
    rlast <= burst.beat == burst.len;
    if (burst.err_beat == burst.beat || burst.err_all) begin
      rresp <= burst.err_resp;
      ctl.rd_errors_sent++;
    end else begin
      rresp <= RESP_OKAY;
    end
  endfunction

  function automatic void retire_read_beat();
    int index = -1;
    foreach (rd_q[i]) if (rd_q[i].serial == last_r_serial) index = i;
    if (index < 0) begin
      proto_fail("read beat accepted with no burst");
      return;
    end
    ctl.rd_beats++;
    rd_q[index].beat++;
    if (rd_q[index].beat > rd_q[index].len) rd_q.delete(index);
    ctl.rd_open = rd_q.size();
  endfunction

  // Write data becomes visible when its response is sent, the latest time AXI allows
  function automatic void apply_write(burst_t burst);
    foreach (burst.data[i]) begin
      if (burst.err_resp != RESP_OKAY && i >= burst.err_beat) break;
      tbmem_write_beat(burst.addr + i * 32, burst.data[i], burst.strb[i]);
    end
  endfunction

  function automatic void next_write_response();
    int pick;
    bvalid <= 1'b0;
    if (chance(ctl.b_gap_pct)) return;
    pick = pick_write_response();
    if (pick < 0) return;
    apply_write(b_q[pick]);
    bvalid <= 1'b1;
    bid <= b_q[pick].id;
    bresp <= b_q[pick].err_resp;
    if (b_q[pick].err_resp != RESP_OKAY) ctl.wr_errors_sent++;
    b_q.delete(pick);
  endfunction

  bit trace = $test$plusargs("trace_axi");

  // Request, data and response engine
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q.delete();
      ctl.rd_open = 0;
      aw_q.delete();
      b_q.delete();
      w_q.delete();
      last_r_serial = -1;
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      rid     <= '0;
      rdata   <= '0;
      rresp   <= '0;
      rlast   <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
    end else begin
      burst_t burst;
      ctl.cycle++;

      // Accept read requests
      if (arvalid && arready) begin
        check_request("AR", arid, araddr, arlen, arsize, arburst, arcache, arprot, RD_IDS);
        burst.id = arid;
        burst.addr = araddr;
        burst.len = arlen;
        burst.beat = 0;
        burst.ready_at = ctl.cycle + ctl.rd_latency + (ctl.rd_jitter > 0 ? $urandom % ctl.rd_jitter : 0);
        burst.serial = serial++;
        burst.held = 0;
        match_inject(0, burst);
        if (trace)
          $display("[axi_mem] %0d: AR id %0d addr 0x%0h len %0d", ctl.cycle, arid, araddr, arlen);
        rd_q.push_back(burst);
        ctl.rd_bursts++;
        if (rd_q.size() > ctl.rd_outstanding_max) ctl.rd_outstanding_max = rd_q.size();
        ctl.rd_open = rd_q.size();
      end

      // Accept write requests and data
      if (awvalid && awready) begin
        check_request("AW", awid, awaddr, awlen, awsize, awburst, awcache, awprot, WR_IDS);
        burst.id = awid;
        burst.addr = awaddr;
        burst.len = awlen;
        burst.beat = 0;
        burst.ready_at = 0;
        burst.serial = serial++;
        burst.data.delete();
        burst.strb.delete();
        match_inject(1, burst);
        if (trace)
          $display("[axi_mem] %0d: AW id %0d addr 0x%0h len %0d", ctl.cycle, awid, awaddr, awlen);
        aw_q.push_back(burst);
        ctl.wr_bursts++;
      end
      if (ctl.w_null_beats > 0) begin
        wbeat_t beat;
        beat.data = '0;
        beat.strb = '0;
        beat.last = ctl.w_null_last;
        w_q.push_back(beat);
        ctl.w_null_beats--;
      end
      if (wvalid && wready) begin
        wbeat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        w_q.push_back(beat);
      end
      drain_writes();

      // Retire accepted responses
      if (rvalid && rready) begin
        retire_read_beat();
        next_read_beat();
      end else if (!rvalid) begin
        next_read_beat();
      end
      if (!bvalid || bready) next_write_response();

      // Draw ready for the next ctl.cycle
      arready <= chance(ctl.ar_ready_pct);
      awready <= chance(ctl.aw_ready_pct);
      wready  <= chance(ctl.w_ready_pct) && w_q.size() < W_BUFFER;
    end
  end

  // Manager-side handshake rules
  property p_stable(logic valid, logic ready, logic [511:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(payload);
  endproperty

  a_ar_stable :
  assert property (p_stable(
      arvalid, arready, {arid, araddr, arlen, arsize, arburst, arcache, arprot}
  ))
  else proto_fail("AR changed before ARREADY");
  a_aw_stable :
  assert property (p_stable(
      awvalid, awready, {awid, awaddr, awlen, awsize, awburst, awcache, awprot}
  ))
  else proto_fail("AW changed before AWREADY");
  a_w_stable :
  assert property (p_stable(wvalid, wready, {wdata, wstrb, wlast}))
  else proto_fail("W changed before WREADY");
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {arvalid, awvalid, wvalid, rready, bready}
  ))
  else proto_fail("manager valid or ready unknown");

endmodule
