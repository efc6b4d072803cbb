// Stores of mld_cmd_plan_store against the releases it took

module store_release_chk #(
    parameter XF_W = 416
) (
    input logic clk,
    input logic rst_n,
    input logic go_tile,
    input logic rg_tag,
    input logic [1:0] it_sidx,
    input logic it_active,
    input logic en_ok,
    input logic ld_valid,
    input logic ld_store,
    input logic rcv_rel_valid,
    input logic cmd_rel_ready,
    input logic rcv_rel_tag,
    input logic [1:0] rcv_rel_index,
    input logic [3:0] smask,
    input logic cmd_xf_valid,
    input logic dma_xf_ready,
    input logic [XF_W-1:0] cmd_xf,
    input logic [15:0] entry_state,
    input logic [23:0] entry_pend
);

  localparam [1:0] EN_WAIT = 2'd1;
  localparam [1:0] EN_STORE = 2'd2;
  localparam [1:0] KIND_STORE = 2'd3;

  // Issue a tile only into a ready entry, and send only loads from the load planner
  always_comb begin
    if (rst_n && go_tile) assume (en_ok && it_active);
    if (rst_n && ld_valid) assume (!ld_store);
  end

  // Record per entry the tile issued, its release and the store parts sent since
  wire [2:0] tile_entry = {rg_tag, it_sidx};
  wire [2:0] rel_entry = {rcv_rel_tag, rcv_rel_index & smask[rcv_rel_tag*2+:2]};
  wire release_take = rcv_rel_valid && cmd_rel_ready;

  logic xf_valid_q;
  logic xf_taken_q;
  logic [XF_W-1:0] xf_q;

  wire xf_new = cmd_xf_valid && (!xf_valid_q || xf_taken_q);
  wire [5:0] xf_id = cmd_xf[7:2];
  wire [2:0] xf_entry = {cmd_xf[0], xf_id[3:2]};
  wire [1:0] xf_part = xf_id[1:0];
  wire store_new = xf_new && cmd_xf[1] && xf_id[5:4] == KIND_STORE;

  logic [7:0] waiting;
  logic [7:0] released;
  logic [2:0] sent[8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xf_valid_q <= 1'b0;
      xf_taken_q <= 1'b0;
      waiting <= '0;
      released <= '0;
      for (int e = 0; e < 8; e++) sent[e] <= '0;
    end else begin
      xf_valid_q <= cmd_xf_valid;
      xf_taken_q <= cmd_xf_valid && dma_xf_ready;
      if (store_new && xf_part != 2'd3) sent[xf_entry][xf_part] <= 1'b1;
      if (release_take && waiting[rel_entry]) begin
        waiting[rel_entry] <= 1'b0;
        released[rel_entry] <= 1'b1;
        sent[rel_entry] <= '0;
      end
      if (go_tile) begin
        waiting[tile_entry] <= 1'b1;
        released[tile_entry] <= 1'b0;
        sent[tile_entry] <= '0;
      end
    end
  end

  always_ff @(posedge clk) xf_q <= cmd_xf;

  // Issue each store part of a tile once, and only after the tile's release
  wire store_ok = released[xf_entry] && xf_part != 2'd3 && !sent[xf_entry][xf_part];
  wire hold_ok = !xf_valid_q || xf_taken_q || (cmd_xf_valid && cmd_xf == xf_q);

`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n) store_new |-> store_ok)
  else $error("store transfer of a tile not released, or sent twice");

  assert property (@(posedge clk) disable iff (!rst_n)
      xf_valid_q && !xf_taken_q |-> cmd_xf_valid && cmd_xf == xf_q)
  else $error("transfer changed before it was taken");
`endif

  always_comb begin
    if (rst_n) begin
      if (store_new) assert (store_ok);
      assert (hold_ok);
    end
  end

  // Tie the entry table to the issues and releases seen
  logic [7:0] entry_ok;

  always_comb begin
    for (int e = 0; e < 8; e++) begin
      automatic logic [1:0] state = entry_state[e*2+:2];
      automatic logic [2:0] pend = entry_pend[e*3+:3];
      entry_ok[e] = (state != EN_WAIT || waiting[e]) &&
          (state != EN_STORE || (released[e] && (pend & sent[e]) == 3'd0));
    end
  end

`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n) &entry_ok)
  else $error("entry table disagrees with the issues and releases seen");
`endif

  always_comb begin
    if (rst_n) assert (&entry_ok);
  end

  // Show stores of every part after a release
  always_ff @(posedge clk) begin
    cover (rst_n && store_new && xf_part == 2'd0);
    cover (rst_n && store_new && xf_part == 2'd1);
    cover (rst_n && store_new && xf_part == 2'd2);
  end

endmodule
