// Column remap through the map generator and the array selects

module remap_top #(
    parameter DCOLS = 3,
    parameter ROWS  = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [ROWS*23-1:0] feed_act,
    input logic feed_wld_int,
    input logic [DCOLS+2:0] excl,
    input logic [DCOLS*21-1:0] narrow,
    input logic [2*37-1:0] wide
);

  `include "mld_defs.vh"

  localparam PCOLS = DCOLS + 3;
  localparam WIDEN_LO = DCOLS - 3;

  logic [PCOLS*MLD_ROLE_W-1:0] map_role;
  logic [PCOLS*MLD_SEL_W-1:0] map_sel;
  logic [DCOLS*MLD_SEL_W-1:0] map_lane;
  logic map_narrow;
  logic map_bad;
  logic [PCOLS-1:0] map_excl;

  mld_rcv_map #(
      .DCOLS(DCOLS)
  ) u_map (
      .clk(clk),
      .rst_n(rst_n),
      .map_excl_in(excl),
      .map_role(map_role),
      .map_sel(map_sel),
      .map_lane(map_lane),
      .map_narrow(map_narrow),
      .map_bad(map_bad),
      .map_excl(map_excl)
  );

  logic pea_res_valid;
  logic pea_res_valid_dup;
  logic [MLD_RT_W-1:0] pea_res_tag;
  logic [PCOLS*32-1:0] pea_res_data;

  mld_pea #(
      .ROWS (ROWS),
      .DCOLS(DCOLS)
  ) u_pea (
      .clk(clk),
      .rst_n(rst_n),
      .feed_act(feed_act),
      .feed_row_valid(1'b0),
      .feed_row_tag({MLD_RT_W{1'b0}}),
      .feed_wld_valid(1'b0),
      .feed_wld_k('0),
      .feed_wld_buf(1'b0),
      .feed_wld_int(feed_wld_int),
      .feed_wld_narrow(narrow),
      .feed_wld_wide(wide),
      .feed_wld_sel(map_sel),
      .pea_res_valid(pea_res_valid),
      .pea_res_valid_dup(pea_res_valid_dup),
      .pea_res_tag(pea_res_tag),
      .pea_res_data(pea_res_data)
  );

  // Start from reset and wait for the three map stages
  logic initial_step = 1'b1;
  logic [1:0] settle;

  always_ff @(posedge clk) initial_step <= 1'b0;

  always_comb begin
    if (initial_step) assume (!rst_n);
  end

  // Hold one fault map and one set of weights for the whole trace
  logic [PCOLS-1:0] excl_q;
  logic [DCOLS*MLD_OP_W-1:0] narrow_q;
  logic [2*MLD_WOP_W-1:0] wide_q;

  always_ff @(posedge clk) begin
    excl_q   <= excl;
    narrow_q <= narrow;
    wide_q   <= wide;
  end

  always_comb begin
    if (!initial_step) assume (excl == excl_q && narrow == narrow_q && wide == wide_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settle <= 2'd0;
    else if (settle != 2'd3) settle <= settle + 2'd1;
  end

  // Weights are distinct, so each select names exactly one logical column
  always_comb begin
    for (int a = 0; a < DCOLS; a++) begin
      for (int b = a + 1; b < DCOLS; b++) begin
        assume (narrow[a*MLD_OP_W+:MLD_OP_W] != narrow[b*MLD_OP_W+:MLD_OP_W]);
      end
    end
    assume (wide[0+:MLD_WOP_W] != wide[MLD_WOP_W+:MLD_WOP_W]);
  end

  // Logical column named by each select code
  int faults;
  logic ready;
  int logical[PCOLS];
  logic [2:0] role[PCOLS];
  logic used[PCOLS];

  always_comb begin
    faults = 0;
    for (int p = 0; p < PCOLS; p++) faults += excl[p];
    ready = rst_n && settle == 2'd3;
    for (int p = 0; p < PCOLS; p++) begin
      role[p] = map_role[p*MLD_ROLE_W+:MLD_ROLE_W];
      case (map_sel[p*MLD_SEL_W+:MLD_SEL_W])
        MLD_SEL_P0: logical[p] = p;
        MLD_SEL_M1: logical[p] = p - 1;
        MLD_SEL_M2: logical[p] = p - 2;
        default: logical[p] = p + 1;
      endcase
      used[p] = role[p] == MLD_ROLE_DATA || role[p] == MLD_ROLE_CSUM || role[p] == MLD_ROLE_MAG;
    end
  end

  // Check the map for every fault map of up to two columns
  always_comb begin
    if (ready && faults >= 3) assert (map_bad);
    if (ready && faults <= 2) begin
      assert (!map_bad);
      assert (map_narrow == (faults == 2));
      assert (map_excl == excl);
      for (int p = 0; p < PCOLS; p++) begin
        assert (excl[p] == (role[p] == MLD_ROLE_OFF));
        if (used[p]) begin
          assert (logical[p] >= 0 && logical[p] <= DCOLS + 1);
          assert (!(faults == 2 && logical[p] == DCOLS - 1));
          assert ((role[p] == MLD_ROLE_DATA) == (logical[p] < DCOLS));
          assert ((role[p] == MLD_ROLE_CSUM) == (logical[p] == DCOLS));
          assert ((role[p] == MLD_ROLE_MAG) == (logical[p] == DCOLS + 1));
        end
        if (role[p] == MLD_ROLE_MIR) begin
          assert (faults == 0 && p == PCOLS - 1 && logical[p] == DCOLS + 1);
        end
        for (int q = p + 1; q < PCOLS; q++) begin
          if (used[p] && used[q]) assert (logical[p] < logical[q]);
        end
      end
      for (int c = 0; c < DCOLS + 2; c++) begin
        int owners;
        owners = 0;
        for (int p = 0; p < PCOLS; p++) owners += (used[p] && logical[p] == c);
        if (faults == 2 && c == DCOLS - 1)
          assert (owners == 0);
          else assert (owners == 1);
      end
    end
  end

  // Each output lane reads the physical column that computed its logical column
  always_comb begin
    if (ready && faults <= 2) begin
      for (int l = 0; l < DCOLS; l++) begin
        int source;
        source = l + map_lane[l*MLD_SEL_W+:MLD_SEL_W];
        if (!(faults == 2 && l == DCOLS - 1)) begin
          assert (map_lane[l*MLD_SEL_W+:MLD_SEL_W] <= MLD_SEL_M2);
          assert (source < PCOLS && !excl[source]);
          assert (role[source] == MLD_ROLE_DATA && logical[source] == l);
        end
      end
    end
  end

  // Each array column loads the weight of the logical column its select names
  genvar p;
  generate
    for (p = 0; p < PCOLS; p = p + 1) begin : g_check
      if (p < DCOLS - 1) begin : g_narrow
        always_comb begin
          if (ready && faults <= 2 && used[p]) begin
            assert (u_pea.g_col[p].u_col.cand_use);
            assert (u_pea.g_col[p].u_col.cand == narrow[logical[p]*MLD_OP_W+:MLD_OP_W]);
          end
        end
      end else begin : g_wide
        always_comb begin
          if (ready && faults <= 2 && (used[p] || role[p] == MLD_ROLE_MIR)) begin
            assert (u_pea.g_col[p].u_col.cand_use);
            assert (u_pea.g_col[p].u_col.cand_mag == (logical[p] == DCOLS + 1));
            if (logical[p] >= DCOLS) begin
              assert (u_pea.g_col[p].u_col.cand == wide[(logical[p]-DCOLS)*MLD_WOP_W+:MLD_WOP_W]);
            end else begin
              assert (logical[p] >= WIDEN_LO);
              assert (u_pea.g_col[p].u_col.cand == u_pea.wld_widened[(logical[p]-WIDEN_LO)*MLD_WOP_W+:MLD_WOP_W]);
            end
          end
        end
      end
    end
  endgenerate

endmodule
