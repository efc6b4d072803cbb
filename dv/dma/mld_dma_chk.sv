// DMA bound checker

module mld_dma_axi_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         awvalid,
    input logic         awready,
    input logic [  3:0] awid,
    input logic [ 39:0] awaddr,
    input logic [  7:0] awlen,
    input logic         wvalid,
    input logic         wready,
    input logic [255:0] wdata,
    input logic [ 31:0] wstrb,
    input logic         wlast,
    input logic         bvalid,
    input logic         bready,
    input logic         arvalid,
    input logic         arready,
    input logic [  3:0] arid,
    input logic [ 39:0] araddr,
    input logic [  7:0] arlen,
    input logic         rvalid,
    input logic         rready,
    input logic         rlast
);

  // Handshakes hold until accepted
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen}
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen}
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));

  // Bursts stay inside one 4 KiB page
  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> {1'b0, araddr[11:0]} + ({5'd0, arlen} + 13'd1) * 13'd32 <= 13'd4096);
  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> {1'b0, awaddr[11:0]} + ({5'd0, awlen} + 13'd1) * 13'd32 <= 13'd4096);
  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arlen < 8'd16 && araddr[4:0] == 5'd0);
  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awlen < 8'd16 && awaddr[4:0] == 5'd0 && awid < 4'd8);

  // Count open transactions
  int reads_open;
  int writes_open;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open  <= 0;
      writes_open <= 0;
    end else begin
      reads_open  <= reads_open + int'(arvalid && arready) - int'(rvalid && rready && rlast);
      writes_open <= writes_open + int'(awvalid && awready) - int'(bvalid && bready);
    end
  end

  // Cleared by a testbench that forces a fault on purpose
  bit reads_open_on = 1'b1;

  a_reads_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reads_open_on) reads_open <= 16 && reads_open >= 0);
  a_writes_open :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= 8 && writes_open >= 0);

  // Track burst lengths to place WLAST, allowing data ahead of its address
  int lens[int];
  int aw_seen;
  int w_burst;
  int w_beat;
  int expect_len;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lens.delete();
      aw_seen <= 0;
      w_burst <= 0;
      w_beat  <= 0;
    end else begin
      if (awvalid && awready) begin
        if (aw_seen >= w_burst + int'(wvalid && wready && wlast)) lens[aw_seen] = int'(awlen);
        aw_seen <= aw_seen + 1;
      end
      if (wvalid && wready) begin
        w_beat <= wlast ? 0 : w_beat + 1;
        if (wlast) begin
          w_burst <= w_burst + 1;
          if (lens.exists(w_burst)) lens.delete(w_burst);
        end
      end
    end
  end

  always_comb begin
    expect_len = lens.exists(w_burst) ? lens[w_burst] : int'(awlen);
  end

  // Cleared by a testbench that hides a W beat from the port
  bit wlast_on = 1'b1;

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n || !wlast_on) wvalid |-> wlast == (w_beat == expect_len))
  else
    $error(
        "WLAST %0d on beat %0d, burst length %0d, bursts %0d of %0d addressed",
        wlast,
        w_beat,
        expect_len + 1,
        w_burst,
        aw_seen
    );
  a_w_has_address :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> (w_burst < aw_seen) || awvalid);

endmodule

module mld_dma_id_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] rd_free,
    input logic        alloc_valid,
    input logic [ 3:0] alloc_id,
    input logic        rvalid,
    input logic [ 3:0] rid,
    input logic [ 7:0] wr_free,
    input logic        bvalid,
    input logic [ 3:0] bid
);

  // Identifier tables: allocate only free entries, answer only busy ones
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> rd_free[alloc_id]);
  // Cleared by a testbench that forces a fault on purpose
  bit r_busy_on = 1'b1;

  a_r_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !r_busy_on) rvalid |-> !rd_free[rid]);
  a_b_busy :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bid < 4'd8 && !wr_free[bid[2:0]]);

endmodule

module mld_dma_space_chk (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic ready,
    input logic pop,
    input logic valid
);

  // Space was reserved before the push, so the FIFO is never full here
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> ready);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> valid);

endmodule

module mld_dma_bank_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       phase,
    input logic [1:0] bank_write,
    input logic [1:0] bank_read,
    input logic       hold_valid,
    input logic       hold_bank,
    input logic       direct,
    input logic [5:0] ram_count,
    input logic [5:0] stored,
    input logic [5:0] inflight,
    input logic [1:0] buf_pop
);

  // A bank takes one access per cycle, in its own phase
  a_bank0_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(bank_write[0] && bank_read[0]));
  a_bank1_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(bank_write[1] && bank_read[1]));
  a_write_phase :
  assert property (@(posedge clk) disable iff (!rst_n) bank_write != 2'b00 |-> bank_write == {phase, !phase});
  a_read_phase :
  assert property (@(posedge clk) disable iff (!rst_n) bank_read != 2'b00 |-> bank_read == {!phase, phase});

  // A parked beat is written in the next cycle and never meets a direct write
  a_hold_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> hold_bank == phase && !direct);

  // Occupancy stays within the ring, and the W channel pops one beat at a time
  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ram_count <= 6'd32 && stored + inflight <= 7'd32);
  a_bank_within_store :
  assert property (@(posedge clk) disable iff (!rst_n) ram_count <= stored);
  a_one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) buf_pop != 2'b11);

endmodule

bind mld_dma mld_dma_axi_chk u_axi_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .awid   (m_axi_awid),
    .awaddr (m_axi_awaddr),
    .awlen  (m_axi_awlen),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .wdata  (m_axi_wdata),
    .wstrb  (m_axi_wstrb),
    .wlast  (m_axi_wlast),
    .bvalid (m_axi_bvalid),
    .bready (m_axi_bready),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .arid   (m_axi_arid),
    .araddr (m_axi_araddr),
    .arlen  (m_axi_arlen),
    .rvalid (m_axi_rvalid),
    .rready (m_axi_rready),
    .rlast  (m_axi_rlast)
);

bind mld_dma mld_dma_id_chk u_id_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .rd_free    (u_ar.free_q),
    .alloc_valid(rd_alloc_valid),
    .alloc_id   (rd_alloc_id),
    .rvalid     (m_axi_rvalid),
    .rid        (m_axi_rid),
    .wr_free    (u_aw.free_q),
    .bvalid     (m_axi_bvalid),
    .bid        (m_axi_bid)
);

bind mld_dma_stage mld_dma_space_chk u_ahead_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (read_valid_q || bypass),
    .ready(ahead_in_ready),
    .pop  (buf_pop[0] || buf_pop[1]),
    .valid(buf_valid)
);

bind mld_dma_stage mld_dma_bank_chk u_bank_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .phase     (phase_q),
    .bank_write(bank_write),
    .bank_read (bank_read),
    .hold_valid(hold_valid_q),
    .hold_bank (hold_bank_q),
    .direct    (direct),
    .ram_count (ram_count_q),
    .stored    (stored_q),
    .inflight  (inflight_q),
    .buf_pop   (buf_pop)
);

bind mld_dma_stage mld_dma_space_chk u_staged_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (spm_rsp_valid && tag_last),
    .ready(staged_in_ready),
    .pop  (spm_rsp_valid && tag_last),
    .valid(pend_out_valid)
);

bind mld_dma_stage mld_dma_space_chk u_tags_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (spm_req_valid && spm_req_ready),
    .ready(tags_in_ready),
    .pop  (spm_rsp_valid),
    .valid(tag_out_valid)
);
