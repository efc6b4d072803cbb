// Command register file

module mld_cmd_regs (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    irq,
    reg_enable,
    reg_ring_base,
    reg_ring_size,
    reg_ring_head,
    reg_wdog_default,
    job_ring_tail,
    job_busy,
    job_count,
    job_fatal,
    job_end_valid,
    job_end_code,
    job_end_addr,
    job_end_index,
    job_end_irq,
    cmd_fmap_we,
    cmd_fmap_wdata,
    rcv_fmap,
    rel_valid,
    rel_class,
    rcv_cnt_retry,
    rcv_cnt_transient,
    rcv_cnt_repair,
    rcv_fatal_lane,
    spm_scrub_dbe_valid,
    spm_scrub_dbe_addr,
    chk_kappa,
    chk_nterm,
    spm_ecc_corr,
    acc_ecc_corr,
    saf_cause,
    saf_cause_hi,
    saf_fatal,
    saf_nonfatal
);

  parameter ROWS = 32;
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;
  parameter AW = 40;

  // The includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_cmd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PCOLS = DCOLS + 3;
  localparam ECC_W = $clog2(DCOLS + 4);

  input clk;
  input rst_n;
  input s_axil_awvalid;
  output s_axil_awready;
  // The byte offset within a register is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input [11:0] s_axil_awaddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input s_axil_wvalid;
  output s_axil_wready;
  input [31:0] s_axil_wdata;
  input [3:0] s_axil_wstrb;
  output reg s_axil_bvalid;
  input s_axil_bready;
  output reg [1:0] s_axil_bresp;
  input s_axil_arvalid;
  output s_axil_arready;
  // The byte offset within a register is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input [11:0] s_axil_araddr;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg s_axil_rvalid;
  input s_axil_rready;
  output reg [31:0] s_axil_rdata;
  output reg [1:0] s_axil_rresp;
  output irq;
  output reg reg_enable;
  output [AW-1:0] reg_ring_base;
  output reg [15:0] reg_ring_size;
  output reg [15:0] reg_ring_head;
  output reg [31:0] reg_wdog_default;
  input [15:0] job_ring_tail;
  input job_busy;
  input [1:0] job_count;
  input job_fatal;
  input job_end_valid;
  input [7:0] job_end_code;
  input [AW-1:0] job_end_addr;
  input [15:0] job_end_index;
  input job_end_irq;
  output reg cmd_fmap_we;
  output reg [PCOLS-1:0] cmd_fmap_wdata;
  input [PCOLS-1:0] rcv_fmap;
  input rel_valid;
  input [MLD_VC_W-1:0] rel_class;
  input rcv_cnt_retry;
  input rcv_cnt_transient;
  input rcv_cnt_repair;
  // Lane numbers stay below 64, so bits 7:6 are set only in the no-lane value
  /* verilator lint_off UNUSEDSIGNAL */
  input [7:0] rcv_fatal_lane;
  /* verilator lint_on UNUSEDSIGNAL */
  input spm_scrub_dbe_valid;
  input [MLD_SCRUB_ADDR_W-1:0] spm_scrub_dbe_addr;
  input [31:0] chk_kappa;
  input [31:0] chk_nterm;
  input [3:0] spm_ecc_corr;
  input [ECC_W-1:0] acc_ecc_corr;
  input [31:0] saf_cause;
  input [31:0] saf_cause_hi;
  input saf_fatal;
  input saf_nonfatal;

  reg live;
  reg [31:0] ring_base_lo;
  reg [7:0] ring_base_hi;
  reg [MLD_IRQ_W-1:0] irq_status;
  reg [MLD_IRQ_W-1:0] irq_enable;
  reg [7:0] err_code;
  reg [AW-1:0] err_addr;
  reg [15:0] err_index;
  reg [31:0] cnt_tiles;
  reg [31:0] cnt_retries;
  reg [31:0] cnt_transient;
  reg [31:0] cnt_repairs;
  reg [31:0] cnt_dataexc;
  reg [31:0] cnt_ecc;
  reg fatal_seen;
  reg nonfatal_seen;

  wire [63:0] fmap_wide = {{(64 - PCOLS) {1'b0}}, rcv_fmap};
  // Keep the half of the map that the write does not cover
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] fmap_new_lo = {fmap_wide[63:32], s_axil_wdata};
  wire [63:0] fmap_new_hi = {s_axil_wdata, fmap_wide[31:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  assign reg_ring_base = {ring_base_hi, ring_base_lo[31:7], 7'd0};
  assign irq = |(irq_status & irq_enable);

  // Hold every ready low until one cycle after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  // Accept a write when address and data are both present
  wire wr_go = live && s_axil_awvalid && s_axil_wvalid && !s_axil_bvalid;
  assign s_axil_awready = wr_go;
  assign s_axil_wready  = wr_go;

  // Hold a read back for one cycle behind a write so that it sees the new value
  wire rd_go = live && s_axil_arvalid && !s_axil_rvalid && !wr_go;
  assign s_axil_arready = rd_go;

  wire [11:0] waddr = {s_axil_awaddr[11:2], 2'b00};
  wire [11:0] raddr = {s_axil_araddr[11:2], 2'b00};
  wire wfull = s_axil_wstrb == 4'hF;

  // Decode write targets
  reg w_mapped;
  always @(*) begin
    case (waddr)
      MLD_REG_ID, MLD_REG_VERSION, MLD_REG_BUILD, MLD_REG_BUILD2, MLD_REG_CTRL, MLD_REG_STATUS,
      MLD_REG_RING_BASE_LO, MLD_REG_RING_BASE_HI, MLD_REG_RING_SIZE, MLD_REG_RING_HEAD,
      MLD_REG_RING_TAIL, MLD_REG_DOORBELL, MLD_REG_IRQ_STATUS, MLD_REG_IRQ_ENABLE,
      MLD_REG_ERR_CODE, MLD_REG_ERR_ADDR_LO, MLD_REG_ERR_ADDR_HI, MLD_REG_ERR_INDEX,
      MLD_REG_FAULT_MAP_LO, MLD_REG_FAULT_MAP_HI, MLD_REG_KAPPA, MLD_REG_NTERM,
      MLD_REG_CNT_TILES, MLD_REG_CNT_RETRIES, MLD_REG_CNT_TRANSIENT, MLD_REG_CNT_REPAIRS,
      MLD_REG_CNT_DATAEXC, MLD_REG_CNT_ECC, MLD_REG_FAIL_LANE, MLD_REG_SCRUB_ADDR,
      MLD_REG_WDOG_DEFAULT, MLD_REG_SAF_CAUSE, MLD_REG_SAF_CAUSE_HI:
      w_mapped = 1'b1;
      default: w_mapped = 1'b0;
    endcase
  end

  wire wr_ok = wr_go && wfull && w_mapped;
  wire wr_hit_tiles = wr_ok && waddr == MLD_REG_CNT_TILES;
  wire wr_hit_retries = wr_ok && waddr == MLD_REG_CNT_RETRIES;
  wire wr_hit_transient = wr_ok && waddr == MLD_REG_CNT_TRANSIENT;
  wire wr_hit_repairs = wr_ok && waddr == MLD_REG_CNT_REPAIRS;
  wire wr_hit_dataexc = wr_ok && waddr == MLD_REG_CNT_DATAEXC;
  wire wr_hit_ecc = wr_ok && waddr == MLD_REG_CNT_ECC;

  // Answer writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= MLD_RESP_OKAY;
    end else if (wr_go) begin
      s_axil_bvalid <= 1'b1;
      s_axil_bresp  <= (wfull && w_mapped) ? MLD_RESP_OKAY : MLD_RESP_SLVERR;
    end else if (s_axil_bready) begin
      s_axil_bvalid <= 1'b0;
    end
  end

  // Write control registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_enable <= 1'b0;
      ring_base_lo <= 32'd0;
      ring_base_hi <= 8'd0;
      reg_ring_size <= 16'd0;
      reg_ring_head <= 16'd0;
      irq_enable <= {MLD_IRQ_W{1'b0}};
      reg_wdog_default <= MLD_WDOG_RESET;
    end else if (wr_ok) begin
      case (waddr)
        MLD_REG_CTRL: reg_enable <= s_axil_wdata[0];
        MLD_REG_RING_BASE_LO: ring_base_lo <= {s_axil_wdata[31:7], 7'd0};
        MLD_REG_RING_BASE_HI: ring_base_hi <= s_axil_wdata[7:0];
        MLD_REG_RING_SIZE: reg_ring_size <= s_axil_wdata[15:0];
        MLD_REG_DOORBELL: reg_ring_head <= s_axil_wdata[15:0];
        MLD_REG_IRQ_ENABLE: irq_enable <= s_axil_wdata[MLD_IRQ_W-1:0];
        MLD_REG_WDOG_DEFAULT: reg_wdog_default <= s_axil_wdata;
        default: ;
      endcase
    end
  end

  // Pass fault map writes on only while the engine holds no job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_fmap_we <= 1'b0;
      cmd_fmap_wdata <= {PCOLS{1'b0}};
    end else begin
      cmd_fmap_we <= 1'b0;
      if (wr_ok && !job_busy && waddr == MLD_REG_FAULT_MAP_LO) begin
        cmd_fmap_we <= 1'b1;
        cmd_fmap_wdata <= fmap_new_lo[PCOLS-1:0];
      end
      if (wr_ok && !job_busy && waddr == MLD_REG_FAULT_MAP_HI) begin
        cmd_fmap_we <= 1'b1;
        cmd_fmap_wdata <= fmap_new_hi[PCOLS-1:0];
      end
    end
  end

  // Set and clear interrupt bits
  wire fatal_now = job_fatal || saf_fatal;
  wire [MLD_IRQ_W-1:0] irq_set;
  assign irq_set[MLD_IRQ_DONE] = job_end_valid && job_end_code == MLD_ERR_NONE && job_end_irq;
  assign irq_set[MLD_IRQ_ERR] = job_end_valid && job_end_code != MLD_ERR_NONE;
  assign irq_set[MLD_IRQ_FATAL] = fatal_now && !fatal_seen;
  assign irq_set[MLD_IRQ_NONFATAL] = saf_nonfatal && !nonfatal_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= {MLD_IRQ_W{1'b0}};
      fatal_seen <= 1'b0;
      nonfatal_seen <= 1'b0;
    end else begin
      fatal_seen <= fatal_now;
      nonfatal_seen <= saf_nonfatal;
      if (wr_ok && waddr == MLD_REG_IRQ_STATUS)
        irq_status <= (irq_status & ~s_axil_wdata[MLD_IRQ_W-1:0]) | irq_set;
      else irq_status <= irq_status | irq_set;
    end
  end

  // Record the last failed job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_code  <= 8'd0;
      err_addr  <= {AW{1'b0}};
      err_index <= 16'd0;
    end else if (job_end_valid && job_end_code != MLD_ERR_NONE) begin
      err_code  <= job_end_code;
      err_addr  <= job_end_addr;
      err_index <= job_end_index;
    end
  end

  // Count corrected words of this cycle
  wire [ECC_W:0] ecc_add = {1'b0, acc_ecc_corr} + {{(ECC_W - 3) {1'b0}}, spm_ecc_corr};

  // Count events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_tiles <= 32'd0;
      cnt_retries <= 32'd0;
      cnt_transient <= 32'd0;
      cnt_repairs <= 32'd0;
      cnt_dataexc <= 32'd0;
      cnt_ecc <= 32'd0;
    end else begin
      if (wr_hit_tiles) cnt_tiles <= 32'd0;
      else if (rel_valid) cnt_tiles <= cnt_tiles + 32'd1;

      if (wr_hit_retries) cnt_retries <= 32'd0;
      else if (rcv_cnt_retry) cnt_retries <= cnt_retries + 32'd1;

      if (wr_hit_transient) cnt_transient <= 32'd0;
      else if (rcv_cnt_transient) cnt_transient <= cnt_transient + 32'd1;

      if (wr_hit_repairs) cnt_repairs <= 32'd0;
      else if (rcv_cnt_repair) cnt_repairs <= cnt_repairs + 32'd1;

      if (wr_hit_dataexc) cnt_dataexc <= 32'd0;
      else if (rel_valid && rel_class == MLD_VC_DATAEXC) cnt_dataexc <= cnt_dataexc + 32'd1;

      if (wr_hit_ecc) cnt_ecc <= 32'd0;
      else cnt_ecc <= cnt_ecc + {{(31 - ECC_W) {1'b0}}, ecc_add};
    end
  end

  // Hold the lane of the last failed window tile
  reg [MLD_LANE_W-1:0] fail_lane;
  reg fail_lane_valid;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_lane <= {MLD_LANE_W{1'b0}};
      fail_lane_valid <= 1'b0;
    end else if (rcv_fatal_lane != MLD_NO_LANE) begin
      fail_lane <= rcv_fatal_lane[MLD_LANE_W-1:0];
      fail_lane_valid <= 1'b1;
    end
  end

  // Hold the address of the last scrubber double-bit error
  reg [MLD_SCRUB_ADDR_W-1:0] scrub_addr;
  reg scrub_addr_valid;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_addr <= {MLD_SCRUB_ADDR_W{1'b0}};
      scrub_addr_valid <= 1'b0;
    end else if (spm_scrub_dbe_valid) begin
      scrub_addr <= spm_scrub_dbe_addr;
      scrub_addr_valid <= 1'b1;
    end
  end

  // Select read data
  reg [31:0] rd_value;
  reg rd_mapped;
  always @(*) begin
    rd_mapped = 1'b1;
    case (raddr)
      MLD_REG_ID: rd_value = MLD_ID_VALUE;
      MLD_REG_VERSION: rd_value = MLD_VERSION_VALUE;
      MLD_REG_BUILD: rd_value = {SPM_KIB[15:0], DCOLS[7:0], ROWS[7:0]};
      MLD_REG_BUILD2: rd_value = {16'd0, 8'd4, AW[7:0]};
      MLD_REG_CTRL: rd_value = {31'd0, reg_enable};
      MLD_REG_STATUS: rd_value = {28'd0, job_count, job_fatal, job_busy};
      MLD_REG_RING_BASE_LO: rd_value = ring_base_lo;
      MLD_REG_RING_BASE_HI: rd_value = {24'd0, ring_base_hi};
      MLD_REG_RING_SIZE: rd_value = {16'd0, reg_ring_size};
      MLD_REG_RING_HEAD: rd_value = {16'd0, reg_ring_head};
      MLD_REG_RING_TAIL: rd_value = {16'd0, job_ring_tail};
      MLD_REG_DOORBELL: rd_value = 32'd0;
      MLD_REG_IRQ_STATUS: rd_value = {{(32 - MLD_IRQ_W) {1'b0}}, irq_status};
      MLD_REG_IRQ_ENABLE: rd_value = {{(32 - MLD_IRQ_W) {1'b0}}, irq_enable};
      MLD_REG_ERR_CODE: rd_value = {24'd0, err_code};
      MLD_REG_ERR_ADDR_LO: rd_value = err_addr[31:0];
      MLD_REG_ERR_ADDR_HI: rd_value = {{(64 - AW) {1'b0}}, err_addr[AW-1:32]};
      MLD_REG_ERR_INDEX: rd_value = {16'd0, err_index};
      MLD_REG_FAULT_MAP_LO: rd_value = fmap_wide[31:0];
      MLD_REG_FAULT_MAP_HI: rd_value = fmap_wide[63:32];
      MLD_REG_KAPPA: rd_value = chk_kappa;
      MLD_REG_NTERM: rd_value = chk_nterm;
      MLD_REG_CNT_TILES: rd_value = cnt_tiles;
      MLD_REG_CNT_RETRIES: rd_value = cnt_retries;
      MLD_REG_CNT_TRANSIENT: rd_value = cnt_transient;
      MLD_REG_CNT_REPAIRS: rd_value = cnt_repairs;
      MLD_REG_CNT_DATAEXC: rd_value = cnt_dataexc;
      MLD_REG_CNT_ECC: rd_value = cnt_ecc;
      MLD_REG_FAIL_LANE: rd_value = {fail_lane_valid, {(31 - MLD_LANE_W) {1'b0}}, fail_lane};
      MLD_REG_SCRUB_ADDR:
      rd_value = {scrub_addr_valid, {(31 - MLD_SCRUB_ADDR_W) {1'b0}}, scrub_addr};
      MLD_REG_WDOG_DEFAULT: rd_value = reg_wdog_default;
      MLD_REG_SAF_CAUSE: rd_value = saf_cause;
      MLD_REG_SAF_CAUSE_HI: rd_value = saf_cause_hi;
      default: begin
        rd_value  = 32'd0;
        rd_mapped = 1'b0;
      end
    endcase
  end

  // Answer reads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_rvalid <= 1'b0;
      s_axil_rdata  <= 32'd0;
      s_axil_rresp  <= MLD_RESP_OKAY;
    end else if (rd_go) begin
      s_axil_rvalid <= 1'b1;
      s_axil_rdata  <= rd_value;
      s_axil_rresp  <= rd_mapped ? MLD_RESP_OKAY : MLD_RESP_SLVERR;
    end else if (s_axil_rready) begin
      s_axil_rvalid <= 1'b0;
    end
  end

endmodule
