// Command unit checkers

module mld_cmd_axil_chk (
    input logic clk,
    input logic rst_n,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_arready,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp
);

  // No ready while in reset
  // Sampled on the clock, as in the time step where reset falls the readies still show the flops'
  // old state until the reset reaches them.
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("register port ready during reset");

  // Hold responses until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("write response dropped");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("read response dropped or changed");

  // One transaction at a time per direction
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> !s_axil_awready)
  else $error("write accepted with a response pending");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready)
  else $error("read accepted with a response pending");

endmodule

module mld_cmd_job_chk (
    input logic clk,
    input logic rst_n,
    input logic [2:0] fseq,
    input logic [2:0] rseq,
    input logic [15:0] tail,
    input logic cmd_sts_req_valid,
    input logic dma_sts_req_ready,
    input logic [255:0] cmd_sts_req_data,
    input logic cmd_abort_valid,
    input logic abort_busy
);

  // At most two jobs in the engine
  assert property (@(posedge clk) disable iff (!rst_n) 3'(fseq - rseq) <= 3'd2)
  else $error("more than two jobs in the engine");

  // Status records leave in ring order
  assert property (@(posedge clk) disable iff (!rst_n) cmd_sts_req_valid |-> cmd_sts_req_data[31:16] == tail)
  else $error("status record out of ring order");

  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_sts_req_valid && !dma_sts_req_ready |=> cmd_sts_req_valid && $stable(
      cmd_sts_req_data
  ))
  else $error("status request changed before it was taken");

  // One abort outstanding
  // Cleared by a testbench that forces a fault on purpose
  bit one_abort_on = 1'b1;

  one_abort :
  assert property (@(posedge clk) disable iff (!rst_n || !one_abort_on) cmd_abort_valid |-> !$past(
      abort_busy
  ))
  else $error("second abort while one is outstanding");

endmodule

module mld_cmd_plan_chk (
    input logic clk,
    input logic rst_n,
    input logic cmd_xf_valid,
    input logic dma_xf_ready,
    input logic [415:0] cmd_xf,
    input logic cmd_tile_valid,
    input logic rcv_tile_ready,
    input logic [220:0] cmd_tile,
    input logic rcv_rel_valid,
    input logic rcv_rel_tag,
    input logic [1:0] rel_idx,
    input logic [1:0] it_sidx,
    input logic tile_tag,
    input logic go_tile,
    input logic go_load,
    input logic pick_a,
    input logic pick_b,
    input logic la_new,
    input logic lb_new,
    input logic [7:0] a_refs,
    input logic [7:0] b_refs,
    input logic [1:0] tile_opk,
    input logic [12:0] tile_iy0,
    input logic [11:0] tile_iylo,
    input logic [4:0] tile_boff,
    input logic [5:0] tile_ncols,
    input logic res_send,
    input logic res_entry_busy
);

  // Staging entries released by the recovery unit and not yet reused
  logic [3:0] released[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released[0] <= 4'd0;
      released[1] <= 4'd0;
    end else begin
      if (rcv_rel_valid) released[rcv_rel_tag][rel_idx] <= 1'b1;
      if (go_tile) released[tile_tag][it_sidx] <= 1'b0;
    end
  end

  // No store before the release of its tile
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_xf_valid && dma_xf_ready && cmd_xf[1] |-> released[cmd_xf[0]][cmd_xf[5:4]])
  else $error("store issued before its tile was released");

  // A load buffer changes occupant only when no tile reads it
  assert property (@(posedge clk) disable iff (!rst_n) go_load && pick_a && la_new |-> a_refs == 8'd0)
  else $error("A buffer reused while a tile reads it");

  assert property (@(posedge clk) disable iff (!rst_n) go_load && pick_b && lb_new |-> b_refs == 8'd0)
  else $error("B buffer reused while a tile reads it");

  // Offers stay until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_xf_valid && !dma_xf_ready |=> cmd_xf_valid && $stable(
      cmd_xf
  ))
  else $error("transfer changed before it was taken");

  // A window tile reads from its band's first row and stays inside one channel group
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_tile_valid |-> tile_iylo == (tile_iy0[12] ? 12'd0 : tile_iy0[11:0]))
  else $error("tile band start differs from its first input row");

  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_tile_valid && tile_opk[1] |-> {1'b0, tile_boff} + tile_ncols <= 7'd32)
  else $error("window tile crosses a channel group");

  // Residual rows go only into a staging buffer that no tile holds
  assert property (@(posedge clk) disable iff (!rst_n) res_send |-> !res_entry_busy)
  else $error("residual rows loaded into a staging buffer in use");

  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_tile_valid && !rcv_tile_ready |=> cmd_tile_valid && $stable(
      cmd_tile
  ))
  else $error("tile changed before it was taken");

endmodule

bind mld_cmd_regs mld_cmd_axil_chk u_axil_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready(s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp)
);

bind mld_cmd_job mld_cmd_job_chk u_job_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fseq(fseq),
    .rseq(rseq),
    .tail(tail),
    .cmd_sts_req_valid(cmd_sts_req_valid),
    .dma_sts_req_ready(dma_sts_req_ready),
    .cmd_sts_req_data(cmd_sts_req_data),
    .cmd_abort_valid(cmd_abort_valid),
    .abort_busy(abort_busy)
);

bind mld_cmd_plan mld_cmd_plan_chk u_plan_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_xf_valid(cmd_xf_valid),
    .dma_xf_ready(dma_xf_ready),
    .cmd_xf(cmd_xf),
    .cmd_tile_valid(cmd_tile_valid),
    .rcv_tile_ready(rcv_tile_ready),
    .cmd_tile(cmd_tile),
    .rcv_rel_valid(rcv_rel_valid),
    .rcv_rel_tag(rcv_rel_tag),
    .rel_idx(u_store.rel_idx),
    .it_sidx(it_sidx),
    .tile_tag(rg_tag),
    .go_tile(go_tile),
    .go_load(u_load.go_load),
    .pick_a(u_load.pick_a),
    .pick_b(u_load.pick_b),
    .la_new(u_load.la_new),
    .lb_new(u_load.lb_new),
    .a_refs(u_load.bf_refs[rg_tag][{2'd0, u_load.la_buf}]),
    .b_refs(u_load.bf_refs[rg_tag][{1'b0, u_load.lb_buf}+3'd2]),
    .tile_opk(cmd_tile[MLD_TC_OPK_LSB+:MLD_TC_OPK_W]),
    .tile_iy0(cmd_tile[MLD_TC_IY0_LSB+:MLD_TC_IY0_W]),
    .tile_iylo(cmd_tile[MLD_TC_IYLO_LSB+:MLD_TC_IYLO_W]),
    .tile_boff(cmd_tile[MLD_TC_BOFF_LSB+:MLD_TC_BOFF_W]),
    .tile_ncols(cmd_tile[MLD_TC_NCOLS_LSB+:MLD_TC_NCOLS_W]),
    .res_send(u_store.go_res),
    .res_entry_busy(u_store.r_state == MLD_EN_WAIT || u_store.r_state == MLD_EN_STORE)
);
