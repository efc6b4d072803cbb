// AXI4 memory model for the DMA testbench

module mld_dma_axi_mem (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         awvalid,
    output logic         awready,
    input  logic [  3:0] awid,
    input  logic [ 39:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic [  3:0] awcache,
    input  logic [  2:0] awprot,
    input  logic         wvalid,
    output logic         wready,
    input  logic [255:0] wdata,
    input  logic [ 31:0] wstrb,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    input  logic         arvalid,
    output logic         arready,
    input  logic [  3:0] arid,
    input  logic [ 39:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic [  3:0] arcache,
    input  logic [  2:0] arprot,
    output logic         rvalid,
    input  logic         rready,
    output logic [  3:0] rid,
    output logic [255:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast
);

  // Behaviour knobs, set by the testbench
  int read_latency = 20;
  int write_latency = 10;
  int ready_pct = 100;
  int valid_pct = 100;
  int errors = 0;
  int reads_open = 0;
  int writes_open = 0;
  int reads_open_max = 0;
  int writes_open_max = 0;
  longint cycle = 0;
  longint r_beats = 0;
  longint w_beats = 0;
  longint r_first = 0;
  longint r_last = 0;
  longint w_first = 0;
  longint w_last = 0;
  bit interleave = 1;

  // Error plans keyed by burst address: {beat, resp}
  int read_error_beat[longint];
  logic [1:0] read_error_resp[longint];
  logic [1:0] write_error_resp[longint];

  // Storage, filled on first touch from an address hash
  logic [7:0] bytes[longint];

  function automatic logic [7:0] initial_byte(longint addr);
    return 8'(addr * 37 + (addr >> 8) * 11 + 8'h5a);
  endfunction

  function automatic logic [7:0] peek(longint addr);
    return bytes.exists(addr) ? bytes[addr] : initial_byte(addr);
  endfunction

  function automatic void poke(longint addr, logic [7:0] value);
    bytes[addr] = value;
  endfunction

  typedef struct {
    logic [3:0]  id;
    logic [39:0] addr;
    int          len;
    int          beat;
    longint      due;
    int          err_beat;
    logic [1:0]  err_resp;
  } burst_t;

  burst_t reads[$];
  burst_t writes[$];
  burst_t responses[$];
  logic [255:0] wbeats[$];
  logic [31:0] wstrbs[$];
  logic wlasts[$];
  int r_pick;
  int r_pick_b;
  bit r_taken;
  bit b_taken;

  task automatic protocol_check(string channel, logic [39:0] addr, logic [7:0] len,
                                logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                logic [2:0] prot);
    if (size != 3'd5 || burst != 2'b01 || cache != 4'b0011 || prot != 3'b000 || len > 8'd15) begin
      errors++;
      $display("ERROR %s attributes size %0d burst %0d cache %h prot %0d len %0d", channel, size,
               burst, cache, prot, len);
    end
    if (addr[4:0] != 5'd0) begin
      errors++;
      $display("ERROR %s address %h not beat aligned", channel, addr);
    end
    if ({1'b0, addr[11:0]} + (13'(len) + 13'd1) * 13'd32 > 13'd4096) begin
      errors++;
      $display("ERROR %s burst at %h len %0d crosses 4 KiB", channel, addr, len);
    end
  endtask

  task automatic reset_state();
    reads.delete();
    writes.delete();
    responses.delete();
    wbeats.delete();
    wstrbs.delete();
    wlasts.delete();
    reads_open = 0;
    writes_open = 0;
    r_taken = 0;
    b_taken = 0;
  endtask

  // Sample handshakes
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_state();
    end else begin
      cycle++;

      if (arvalid && arready) begin
        burst_t item;
        protocol_check("AR", araddr, arlen, arsize, arburst, arcache, arprot);
        item.id = arid;
        item.addr = araddr;
        item.len = int'(arlen);
        item.beat = 0;
        item.due = cycle + read_latency;
        item.err_beat = read_error_beat.exists(araddr) ? read_error_beat[araddr] : -1;
        item.err_resp = read_error_resp.exists(araddr) ? read_error_resp[araddr] : 2'b00;
        foreach (reads[index]) begin
          if (reads[index].id == arid) begin
            errors++;
            $display("ERROR read ID %0d reused while outstanding", arid);
          end
        end
        reads.push_back(item);
        reads_open++;
        if (reads_open > reads_open_max) reads_open_max = reads_open;
        if (reads_open > 16) begin
          errors++;
          $display("ERROR %0d reads outstanding", reads_open);
        end
      end

      r_taken = rvalid && rready;
      b_taken = bvalid && bready;
      if (rvalid && rready) begin
        if (r_first == 0) r_first = cycle;
        r_last = cycle;
        r_beats++;
        reads[r_pick].beat++;
        if (reads[r_pick].beat > reads[r_pick].len) begin
          reads.delete(r_pick);
          reads_open--;
        end
      end

      if (awvalid && awready) begin
        burst_t item;
        protocol_check("AW", awaddr, awlen, awsize, awburst, awcache, awprot);
        if (awid > 4'd7) begin
          errors++;
          $display("ERROR write ID %0d out of range", awid);
        end
        item.id = awid;
        item.addr = awaddr;
        item.len = int'(awlen);
        item.beat = 0;
        item.due = 0;
        item.err_beat = -1;
        item.err_resp = write_error_resp.exists(awaddr) ? write_error_resp[awaddr] : 2'b00;
        writes.push_back(item);
        writes_open++;
        if (writes_open > writes_open_max) writes_open_max = writes_open;
        if (writes_open > 8) begin
          errors++;
          $display("ERROR %0d writes outstanding", writes_open);
        end
      end

      if (wvalid && wready) begin
        if (w_first == 0) w_first = cycle;
        w_last = cycle;
        w_beats++;
        wbeats.push_back(wdata);
        wstrbs.push_back(wstrb);
        wlasts.push_back(wlast);
      end

      // Apply data beats to the oldest open write burst
      while (wbeats.size() > 0 && writes.size() > 0) begin
        logic [255:0] data;
        logic [31:0] strb;
        logic last;
        longint base;
        data = wbeats.pop_front();
        strb = wstrbs.pop_front();
        last = wlasts.pop_front();
        base = longint'(writes[0].addr) + longint'(writes[0].beat) * 32;
        if (writes[0].err_resp == 2'b00) begin
          for (int lane = 0; lane < 32; lane++) begin
            if (strb[lane]) poke(base + lane, data[lane*8+:8]);
          end
        end
        if (last != (writes[0].beat == writes[0].len)) begin
          errors++;
          $display("ERROR WLAST %0d on beat %0d of %0d", last, writes[0].beat, writes[0].len + 1);
        end
        writes[0].beat++;
        if (writes[0].beat > writes[0].len) begin
          burst_t done;
          done = writes.pop_front();
          done.due = cycle + write_latency;
          responses.push_back(done);
        end
      end

      if (bvalid && bready) begin
        responses.delete(r_pick_b);
        writes_open--;
      end
    end
  end

  // Drive channels between edges
  always @(negedge clk) begin
    if (!rst_n) begin
      arready = 1'b0;
      awready = 1'b0;
      wready  = 1'b0;
      rvalid  = 1'b0;
      bvalid  = 1'b0;
      rlast   = 1'b0;
    end else begin
      arready = ($urandom_range(0, 99) < ready_pct);
      awready = ($urandom_range(0, 99) < ready_pct);
      wready  = ($urandom_range(0, 99) < ready_pct);

      // Pick any ready burst, so beats of different IDs interleave
      if (!rvalid || r_taken) begin
        automatic int ready_list[$];
        rvalid = 1'b0;
        foreach (reads[index]) if (reads[index].due <= cycle) ready_list.push_back(index);
        if (ready_list.size() > 0 && $urandom_range(0, 99) < valid_pct) begin
          r_pick = interleave ? ready_list[$urandom_range(0, ready_list.size()-1)] : ready_list[0];
          rvalid = 1'b1;
          rid = reads[r_pick].id;
          rlast = (reads[r_pick].beat == reads[r_pick].len);
          rresp = (reads[r_pick].beat == reads[r_pick].err_beat) ? reads[r_pick].err_resp : 2'b00;
          for (int lane = 0; lane < 32; lane++)
          rdata[lane*8+:8] =
              peek(longint'(reads[r_pick].addr) + longint'(reads[r_pick].beat) * 32 + lane);
        end
      end

      if (!bvalid || b_taken) begin
        automatic int ready_list[$];
        bvalid = 1'b0;
        foreach (responses[index]) if (responses[index].due <= cycle) ready_list.push_back(index);
        if (ready_list.size() > 0 && $urandom_range(0, 99) < valid_pct) begin
          r_pick_b = ready_list[$urandom_range(0, ready_list.size()-1)];
          bvalid = 1'b1;
          bid = responses[r_pick_b].id;
          bresp = responses[r_pick_b].err_resp;
        end
      end
    end
  end

endmodule
