// Forces and monitors of the review cases

module mld_top_cases_force (
    input logic clk
);
  // Faulty PE and accumulator lane
  //
  // Forces need constant selects, so the PE (physical column 2, row 3), its weight bit and the
  // accumulator lane are fixed here, and the tests name the same places.
  localparam int WeightBit = 4;
  localparam int AccLane = 3;
  localparam int AccCodeWidth = 39;
  localparam int AccBits[2] = '{3, 17};

  // Pass the read hold to the memory model
  always @(negedge clk) begin
    mld_top_tb.mem.rd_hold_on = mld_top_tb.top.rd_hold_on;
    mld_top_tb.mem.rd_hold_lo = mld_top_tb.top.rd_hold_lo;
    mld_top_tb.mem.rd_hold_hi = mld_top_tb.top.rd_hold_hi;
    mld_top_tb.top.rd_held = mld_top_tb.mem.rd_held;
  end

  // Record write requests into the watched range, the first load and the first abort
  always @(negedge clk) begin
    longint addr;
    if (mld_top_tb.top.aw_watch_from >= 0 && mld_top_tb.top.cycles >= mld_top_tb.top.aw_watch_from) begin
      addr = longint'(mld_top_tb.m_axi_awaddr);
      if (mld_top_tb.m_axi_awvalid === 1'b1 && mld_top_tb.m_axi_awready === 1'b1 &&
          addr >= mld_top_tb.top.aw_watch_lo && addr < mld_top_tb.top.aw_watch_hi)
        mld_top_tb.top.aw_watch_cycles.push_back(mld_top_tb.top.cycles);
      addr = longint'(mld_top_tb.m_axi_araddr);
      if (mld_top_tb.top.load_first < 0 && mld_top_tb.m_axi_arvalid === 1'b1 &&
          mld_top_tb.m_axi_arready === 1'b1 && addr >= mld_top_tb_pkg::HEAP_BASE)
        mld_top_tb.top.load_first = mld_top_tb.top.cycles;
      if (mld_top_tb.top.abort_first < 0 && mld_top_tb.dut.cmd_abort_valid === 1'b1)
        mld_top_tb.top.abort_first = mld_top_tb.top.cycles;
    end
  end

  // Count array rows and accumulator rows with a double-bit error lane
  always @(negedge clk) begin
    if (mld_top_tb.rst_n === 1'b1) begin
      if (mld_top_tb.dut.pea_res_valid === 1'b1) mld_top_tb.top.array_rows++;
      if (mld_top_tb.dut.acc_fin_valid === 1'b1 && mld_top_tb.dut.acc_fin_dbe !== '0)
        mld_top_tb.top.acc_dbe_rows++;
    end
  end

  // Hold one weight bit of the PE at one in both weight buffers
  bit weight_forced = 1'b0;

  always @(negedge clk) begin
    if (mld_top_tb.top.pe_weight_stuck && !weight_forced) begin
      force mld_top_tb.dut.u_pea.g_col[2].u_col.g_pe[3].g_narrow.u_pe.u_pe.wbuf0_q[WeightBit] = 1'b1;
      force mld_top_tb.dut.u_pea.g_col[2].u_col.g_pe[3].g_narrow.u_pe.u_pe.wbuf1_q[WeightBit] = 1'b1;
      weight_forced = 1'b1;
    end else if (!mld_top_tb.top.pe_weight_stuck && weight_forced) begin
      release mld_top_tb.dut.u_pea.g_col[2].u_col.g_pe[3].g_narrow.u_pe.u_pe.wbuf0_q[WeightBit];
      release mld_top_tb.dut.u_pea.g_col[2].u_col.g_pe[3].g_narrow.u_pe.u_pe.wbuf1_q[WeightBit];
      weight_forced = 1'b0;
    end
  end

  // Invert two data bits of the lane word in the read data of both accumulator banks, every cycle
  for (genvar bank = 0; bank < 2; bank++) begin : g_acc_bank
    for (genvar b = 0; b < 2; b++) begin : g_acc_bit
      localparam int Index = AccLane * AccCodeWidth + AccBits[b];
      logic value;

      always @(negedge clk) begin
        if (mld_top_tb.top.acc_lane_dbe) begin
          value = ~mld_top_tb.dut.u_acc.g_bank[bank].u_ram.rdata[Index];
          force mld_top_tb.dut.u_acc.g_bank[bank].u_ram.rdata[Index] = value;
          @(posedge clk);
          #1;
          release mld_top_tb.dut.u_acc.g_bank[bank].u_ram.rdata[Index];
        end
      end
    end
  end

endmodule

bind mld_top_tb mld_top_cases_force u_cases_force (.clk(clk));
