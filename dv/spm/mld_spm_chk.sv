// Scratchpad bound checker

module mld_spm_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 4:0] req_valid,
    input logic [ 4:0] grant,
    input logic [15:0] banks_act,
    input logic [15:0] banks_wgt,
    input logic [15:0] banks_dma,
    input logic [15:0] banks_vwr,
    input logic [15:0] banks_vrd,
    input logic        scrub_grant,
    input logic        scrub_forced,
    input logic        scrub_want,
    input logic [15:0] scrub_banks,
    input logic        init_active,
    input logic        act_rsp_valid,
    input logic        wgt_rsp_valid,
    input logic        vrd_rsp_valid,
    input logic        dma_rsp_valid,
    input logic        dma_write,
    input logic        dbe_valid,
    input logic        job_err_valid,
    input logic        scrub_alarm
);

  localparam int URGENT_WAIT = 4;

  logic [15:0] used[6];
  assign used[0] = grant[0] ? banks_act : '0;
  assign used[1] = grant[1] ? banks_wgt : '0;
  assign used[2] = grant[2] ? banks_dma : '0;
  assign used[3] = grant[3] ? banks_vwr : '0;
  assign used[4] = grant[4] ? banks_vrd : '0;
  assign used[5] = scrub_grant ? scrub_banks : '0;

  function automatic logic overlap();
    logic [15:0] seen;
    seen = '0;
    for (int index = 0; index < 6; index++) begin
      if ((seen & used[index]) != '0) return 1'b1;
      seen |= used[index];
    end
    return 1'b0;
  endfunction

  // Grants
  a_grant_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req_valid) == '0);
  a_banks_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) !overlap());
  a_quiet_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_active |-> (grant == '0 && !scrub_grant));
  a_forced_scrub :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_forced && !init_active |-> scrub_grant);

  // Fixed read latency keeps every client in order
  a_act_latency :
  assert property (@(posedge clk) disable iff (!rst_n) grant[0] |-> ##3 act_rsp_valid);
  a_wgt_latency :
  assert property (@(posedge clk) disable iff (!rst_n) grant[1] |-> ##3 wgt_rsp_valid);
  a_vrd_latency :
  assert property (@(posedge clk) disable iff (!rst_n) grant[4] |-> ##3 vrd_rsp_valid);
  a_dma_latency :
  assert property (@(posedge clk) disable iff (!rst_n) grant[2] && !dma_write |-> ##3 dma_rsp_valid);
  a_act_source :
  assert property (@(posedge clk) disable iff (!rst_n) act_rsp_valid |-> $past(grant[0], 3));
  a_dma_source :
  assert property (@(posedge clk) disable iff (!rst_n) dma_rsp_valid |-> $past(
      grant[2] && !dma_write, 3
  ));

  // Reference arbiter: the ordered list of the specification, granted one client at a time
  // An urgent client that passed a waiting urgent client of its group is placed after that client.
  localparam int URGENT_ORDER[5] = '{2, 3, 4, 0, 1};
  localparam int NORMAL_ORDER[5] = '{0, 1, 2, 3, 4};
  int pending[5];
  logic [4:0] behind[5];
  logic [4:0] ref_grant;
  logic ref_scrub;
  logic ref_stuck;
  logic [15:0] banks[5];
  assign banks = '{banks_act, banks_wgt, banks_dma, banks_vwr, banks_vrd};

  always_comb begin
    logic [15:0] taken;
    logic [ 4:0] placed;
    logic [ 4:0] urgent;
    taken = scrub_forced ? scrub_banks : '0;
    ref_grant = '0;
    ref_stuck = 1'b0;
    placed = '0;
    for (int client = 0; client < 5; client++)
    urgent[client] = req_valid[client] && pending[client] >= URGENT_WAIT;

    // Place urgent clients one at a time
    for (int round = 0; round < 5; round++) begin
      automatic int next = -1;
      foreach (URGENT_ORDER[index]) begin
        automatic int   client = URGENT_ORDER[index];
        automatic logic owes = 1'b0;
        for (int waiter = 0; waiter < 5; waiter++) begin
          if (urgent[waiter] && !placed[waiter] && behind[waiter][client]) owes = 1'b1;
        end
        if (next < 0 && urgent[client] && !placed[client] && !owes) next = client;
      end
      if (next >= 0) begin
        placed[next] = 1'b1;
        if ((banks[next] & taken) == '0) begin
          ref_grant[next] = 1'b1;
          taken |= banks[next];
        end
      end
    end
    if (placed != urgent) ref_stuck = 1'b1;
    foreach (NORMAL_ORDER[index]) begin
      automatic int client = NORMAL_ORDER[index];
      if (req_valid[client] && pending[client] < URGENT_WAIT && (banks[client] & taken) == '0) begin
        ref_grant[client] = 1'b1;
        taken |= banks[client];
      end
    end
    ref_scrub = scrub_forced || (scrub_want && (scrub_banks & taken) == '0);
    if (init_active) begin
      ref_grant = '0;
      ref_scrub = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < 5; index++) pending[index] <= 0;
    end else begin
      for (int index = 0; index < 5; index++)
      pending[index] <= (req_valid[index] && !grant[index]) ? pending[index] + 1 : 0;
    end
  end

  // Note every grant past a waiting urgent client that shares a bank
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < 5; index++) behind[index] <= '0;
    end else begin
      for (int waiter = 0; waiter < 5; waiter++) begin
        if (!req_valid[waiter] || grant[waiter]) begin
          behind[waiter] <= '0;
        end else if (pending[waiter] >= URGENT_WAIT) begin
          for (int client = 0; client < 5; client++) begin
            if (grant[client] && (banks[client] & banks[waiter]) != '0)
              behind[waiter][client] <= 1'b1;
          end
        end
      end
    end
  end

  a_order_defined :
  assert property (@(posedge clk) disable iff (!rst_n || init_active) !ref_stuck);

  a_grant_reference :
  assert property (@(posedge clk) disable iff (!rst_n) grant == ref_grant && scrub_grant == ref_scrub)
  else $error("grant %b scrub %b, reference %b %b", grant, scrub_grant, ref_grant, ref_scrub);

  // Scrubber reports reach one job or the alarm
  a_report_routed :
  assert property (@(posedge clk) disable iff (!rst_n)
      dbe_valid |-> (job_err_valid != scrub_alarm));
  // Cleared by a testbench that forces a fault on purpose
  bit route_needs_report_on = 1'b1;

  a_route_needs_report :
  assert property (@(posedge clk) disable iff (!rst_n || !route_needs_report_on) (job_err_valid || scrub_alarm) |-> dbe_valid);

  // Starvation bound per client
  int waited[5];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < 5; index++) waited[index] <= 0;
    end else begin
      for (int index = 0; index < 5; index++)
      waited[index] <= (req_valid[index] && !grant[index] && !init_active) ? waited[index] + 1 : 0;
    end
  end

  a_wait_act :
  assert property (@(posedge clk) disable iff (!rst_n || init_active) waited[0] <= URGENT_WAIT + 4);
  a_wait_wgt :
  assert property (@(posedge clk) disable iff (!rst_n || init_active) waited[1] <= URGENT_WAIT + 5);
  a_wait_dma :
  assert property (@(posedge clk) disable iff (!rst_n || init_active) waited[2] <= URGENT_WAIT + 1);
  a_wait_vwr :
  assert property (@(posedge clk) disable iff (!rst_n || init_active) waited[3] <= URGENT_WAIT + 2);
  a_wait_vrd :
  assert property (@(posedge clk) disable iff (!rst_n || init_active) waited[4] <= URGENT_WAIT + 3);

endmodule

bind mld_spm mld_spm_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid    (req_valid),
    .grant        (grant),
    .banks_act    (req_banks[0]),
    .banks_wgt    (req_banks[1]),
    .banks_dma    (req_banks[2]),
    .banks_vwr    (req_banks[3]),
    .banks_vrd    (req_banks[4]),
    .scrub_grant  (scrub_grant),
    .scrub_forced (scrub_forced),
    .scrub_want   (scrub_want),
    .scrub_banks  (scrub_banks),
    .init_active  (init_active_q),
    .act_rsp_valid(spm_act_rsp_valid),
    .wgt_rsp_valid(spm_wgt_rsp_valid),
    .vrd_rsp_valid(spm_vrd_rsp_valid),
    .dma_rsp_valid(spm_dma_rsp_valid),
    .dma_write    (dma_spm_req_write),
    .dbe_valid    (spm_scrub_dbe_valid),
    .job_err_valid(spm_job_err_valid),
    .scrub_alarm  (spm_scrub_alarm)
);
