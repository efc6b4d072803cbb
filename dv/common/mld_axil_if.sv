// AXI4-Lite register driver
interface mld_axil_if (
    input logic clk
);
  logic        awvalid;
  logic        awready;
  logic [11:0] awaddr;
  logic [ 2:0] awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [11:0] araddr;
  logic [ 2:0] arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;

  int          errors = 0;
  int          timeout = 2000;

  task automatic idle();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
    awaddr  = '0;
    awprot  = '0;
    wdata   = '0;
    wstrb   = '0;
    araddr  = '0;
    arprot  = '0;
  endtask

  // Sample handshakes at the falling edge and drive 1 ps after the rising edge.
  // A task resumed by the rising edge runs before the design's clocked blocks
  // in Verilator, so driving or sampling right at the edge races with them.
  task automatic write_raw(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb, output logic [1:0] resp);
    bit aw_done = 0;
    bit w_done = 0;
    bit aw_hit;
    bit w_hit;
    bit b_hit;
    int waited = 0;
    awvalid = 1'b1;
    awaddr  = addr;
    awprot  = 3'b000;
    wvalid  = 1'b1;
    wdata   = data;
    wstrb   = strb;
    bready  = 1'b1;
    while (!(aw_done && w_done)) begin
      @(negedge clk);
      aw_hit = awvalid && awready;
      w_hit  = wvalid && wready;
      @(posedge clk);
      #1;
      if (aw_hit) begin
        aw_done = 1;
        awvalid = 1'b0;
      end
      if (w_hit) begin
        w_done = 1;
        wvalid = 1'b0;
      end
      if (++waited > timeout) begin
        $display("[axil] ERROR write 0x%03h not accepted after %0d cycles", addr, timeout);
        errors++;
        idle();
        resp = 2'bxx;
        return;
      end
    end
    do begin
      @(negedge clk);
      b_hit = bvalid;
      resp  = bresp;
      @(posedge clk);
      #1;
      if (++waited > timeout) begin
        $display("[axil] ERROR write 0x%03h has no response after %0d cycles", addr, timeout);
        errors++;
        idle();
        resp = 2'bxx;
        return;
      end
    end while (!b_hit);
    bready = 1'b0;
  endtask

  // Read and return data and response
  task automatic read_raw(input logic [11:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    bit hit;
    int waited = 0;
    arvalid = 1'b1;
    araddr  = addr;
    arprot  = 3'b000;
    rready  = 1'b1;
    do begin
      @(negedge clk);
      hit = arready;
      @(posedge clk);
      #1;
      if (++waited > timeout) begin
        $display("[axil] ERROR read 0x%03h not accepted after %0d cycles", addr, timeout);
        errors++;
        idle();
        data = 'x;
        resp = 2'bxx;
        return;
      end
    end while (!hit);
    arvalid = 1'b0;
    do begin
      @(negedge clk);
      hit  = rvalid;
      data = rdata;
      resp = rresp;
      @(posedge clk);
      #1;
      if (++waited > timeout) begin
        $display("[axil] ERROR read 0x%03h has no response after %0d cycles", addr, timeout);
        errors++;
        idle();
        data = 'x;
        resp = 2'bxx;
        return;
      end
    end while (!hit);
    rready = 1'b0;
  endtask

  // Checked accesses
  task automatic write(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    write_raw(addr, data, 4'hF, resp);
    if (resp !== 2'b00) begin
      $display("[axil] ERROR write 0x%03h = 0x%08h answered %b", addr, data, resp);
      errors++;
    end
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read_raw(addr, data, resp);
    if (resp !== 2'b00) begin
      $display("[axil] ERROR read 0x%03h answered %b", addr, resp);
      errors++;
    end
  endtask

  function automatic int read_errors();
    return errors;
  endfunction

endinterface
