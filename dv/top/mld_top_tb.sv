// mld_top testbench
module mld_top_tb;
  import mld_tb_pkg::*;

  parameter int ROWS = 8;
  parameter int DCOLS = 8;
  parameter int SPM_KIB = 64;
  parameter int AW = 40;

  localparam int PCOLS = DCOLS + 3;
  localparam longint MEM_BYTES = 64'h80_0000;
  localparam longint RING_BASE = 64'h1000;
  localparam longint STATUS_BASE = 64'h1_0000;
  localparam longint HEAP_BASE = 64'h4_0000;

  // Scoreboard and generators in C
  import "DPI-C" function int sb_submit(
    input longint desc_addr,
    input int ring_index,
    input int rows,
    input int dcols,
    input int spm_kib,
    input int fmap_lo,
    input int fmap_hi
  );
  import "DPI-C" function int sb_code(input int handle);
  import "DPI-C" function int sb_st_word(
    input int handle,
    input int index
  );
  import "DPI-C" function longint sb_dump_bytes(input int handle);
  import "DPI-C" function void sb_release(input int handle);
  import "DPI-C" function int sb_status_written(input int handle);
  import "DPI-C" function int sb_partial_check(input int handle);
  import "DPI-C" function void sb_expect_status(
    input int handle,
    input int word,
    input int value
  );
  import "DPI-C" function void sb_accept_outputs(
    input int handle,
    input int status_from_word
  );
  import "DPI-C" function int sb_compare(
    input longint lo,
    input longint hi,
    input int quiet
  );
  import "DPI-C" function int sb_job_compare(input int handle);
  import "DPI-C" function int sb_validate(
    input longint addr,
    input int spm_kib,
    input int dcols
  );
  import "DPI-C" function void tbmem_sync_golden(
    input longint lo,
    input longint hi
  );
  import "DPI-C" function void tbgen_seed(input int seed);
  import "DPI-C" function void tbgen_matrix(
    input longint base,
    input int fmt,
    input int rows,
    input int cols,
    input int mode,
    input real range
  );
  import "DPI-C" function void tbgen_element(
    input longint base,
    input int fmt,
    input int rows,
    input int row,
    input int col,
    input int code
  );
  import "DPI-C" function int tbgen_nan_code(input int fmt);
  import "DPI-C" function void tbgen_params(
    input longint base,
    input int n,
    input int fp,
    input int identity
  );
  import "DPI-C" function int unsigned tbgen_random();

  localparam int GEN_RANDOM = 0;
  localparam int GEN_TINY = 1;
  localparam int GEN_CANCEL = 2;
  localparam int GEN_SMALL = 3;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1250 clk = ~clk;

  // Register port
  mld_axil_if axil (.clk(clk));

  // Memory port
  logic [   3:0] m_axi_awid;
  logic [AW-1:0] m_axi_awaddr;
  logic [   7:0] m_axi_awlen;
  logic [   2:0] m_axi_awsize;
  logic [   1:0] m_axi_awburst;
  logic [   3:0] m_axi_awcache;
  logic [   2:0] m_axi_awprot;
  logic          m_axi_awvalid;
  logic          m_axi_awready;
  logic [ 255:0] m_axi_wdata;
  logic [  31:0] m_axi_wstrb;
  logic          m_axi_wlast;
  logic          m_axi_wvalid;
  logic          m_axi_wready;
  logic [   3:0] m_axi_bid;
  logic [   1:0] m_axi_bresp;
  logic          m_axi_bvalid;
  logic          m_axi_bready;
  logic [   3:0] m_axi_arid;
  logic [AW-1:0] m_axi_araddr;
  logic [   7:0] m_axi_arlen;
  logic [   2:0] m_axi_arsize;
  logic [   1:0] m_axi_arburst;
  logic [   3:0] m_axi_arcache;
  logic [   2:0] m_axi_arprot;
  logic          m_axi_arvalid;
  logic          m_axi_arready;
  logic [   3:0] m_axi_rid;
  logic [ 255:0] m_axi_rdata;
  logic [   1:0] m_axi_rresp;
  logic          m_axi_rlast;
  logic          m_axi_rvalid;
  logic          m_axi_rready;

  logic          irq;
  logic          alarm_fatal;
  logic          alarm_fatal_n;
  logic          alarm_nonfatal;
  logic          alarm_nonfatal_n;
  logic [   7:0] alarm_cause;

  mld_top #(
      .ROWS(ROWS),
      .DCOLS(DCOLS),
      .SPM_KIB(SPM_KIB),
      .AW(AW)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_awaddr(axil.awaddr),
      .s_axil_awprot(axil.awprot),
      .s_axil_wvalid(axil.wvalid),
      .s_axil_wready(axil.wready),
      .s_axil_wdata(axil.wdata),
      .s_axil_wstrb(axil.wstrb),
      .s_axil_bvalid(axil.bvalid),
      .s_axil_bready(axil.bready),
      .s_axil_bresp(axil.bresp),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_araddr(axil.araddr),
      .s_axil_arprot(axil.arprot),
      .s_axil_rvalid(axil.rvalid),
      .s_axil_rready(axil.rready),
      .s_axil_rdata(axil.rdata),
      .s_axil_rresp(axil.rresp),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .irq(irq),
      .alarm_fatal(alarm_fatal),
      .alarm_fatal_n(alarm_fatal_n),
      .alarm_nonfatal(alarm_nonfatal),
      .alarm_nonfatal_n(alarm_nonfatal_n),
      .alarm_cause(alarm_cause)
  );

  mld_axi_mem #(
      .AW(AW)
  ) mem (
      .clk(clk),
      .rst_n(rst_n),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot(m_axi_awprot),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot(m_axi_arprot),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready)
  );

  `include "mld_top_env.svh"
  `include "mld_top_tests.svh"

endmodule
