// Post-processor staging writer

module mld_vpu_wr (
    clk,
    rst_n,
    wr_head_valid,
    wr_head,
    wr_head_pop,
    wr_place,
    wr_ncols,
    wr_ofmt,
    wr_two,
    wr_mrows,
    wr_sbase,
    dump_any,
    dump_slot,
    dump_addr,
    dump_data,
    wr_take_dump,
    vpu_wr_req_valid,
    spm_vwr_req_ready,
    vpu_wr_req_addr,
    vpu_wr_req_wdata,
    vpu_wr_req_wmask,
    vpu_wr_slot,
    wr_made,
    wr_made_slot,
    wr_accepted,
    wr_acc_slot,
    wr_acc_dump,
    wr_acc_row_end,
    vpu_wr_req_valid_dup
);
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_vpu_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPAW = $clog2(SPM_KIB * 1024);
  localparam DATA_W = DCOLS * 32;
  localparam RES_W = DATA_W + MLD_SLOT_W + 9;
  localparam POS = 64;

  input clk;
  input rst_n;
  input wr_head_valid;
  input [RES_W-1:0] wr_head;
  output wr_head_pop;
  input [MLD_SLOTS*5-1:0] wr_place;
  input [MLD_SLOTS*MLD_TC_NCOLS_W-1:0] wr_ncols;
  input [MLD_SLOTS*3-1:0] wr_ofmt;
  input [MLD_SLOTS-1:0] wr_two;
  input [MLD_SLOTS*9-1:0] wr_mrows;
  input [MLD_SLOTS*SPAW-1:0] wr_sbase;
  input dump_any;
  input [MLD_SLOT_W-1:0] dump_slot;
  input [SPAW-1:0] dump_addr;
  input [511:0] dump_data;
  output wr_take_dump;
  output vpu_wr_req_valid;
  output vpu_wr_req_valid_dup;
  input spm_vwr_req_ready;
  output [SPAW-1:0] vpu_wr_req_addr;
  output [511:0] vpu_wr_req_wdata;
  output [15:0] vpu_wr_req_wmask;
  output [MLD_SLOT_W-1:0] vpu_wr_slot;
  output wr_made;
  output [MLD_SLOT_W-1:0] wr_made_slot;
  output wr_accepted;
  output [MLD_SLOT_W-1:0] wr_acc_slot;
  output wr_acc_dump;
  output wr_acc_row_end;

  integer p0;
  integer p1;
  integer j0;
  integer j1;

  // Rotate the head row into block positions
  wire [DATA_W-1:0] head_lanes = wr_head[DATA_W-1:0];
  wire [MLD_SLOT_W-1:0] head_slot = wr_head[DATA_W+:MLD_SLOT_W];
  wire [8:0] head_row = wr_head[DATA_W+MLD_SLOT_W+:9];
  wire [4:0] head_place = wr_place[head_slot*5+:5];
  wire [MLD_TC_NCOLS_W-1:0] head_ncols = wr_ncols[head_slot*MLD_TC_NCOLS_W+:MLD_TC_NCOLS_W];
  reg [POS*32-1:0] rot_data;
  reg [POS-1:0] rot_valid;
  reg [6:0] lane_index;

  always @* begin
    rot_data  = {POS * 32{1'b0}};
    rot_valid = {POS{1'b0}};
    for (p0 = 0; p0 < POS; p0 = p0 + 1) begin
      lane_index = p0[6:0] - {2'd0, head_place};
      for (j0 = 0; j0 < DCOLS; j0 = j0 + 1) begin
        if (lane_index == j0[6:0]) begin
          rot_data[p0*32+:32] = head_lanes[j0*32+:32];
          rot_valid[p0] = (j0 < head_ncols);
        end
      end
    end
  end

  // Writer stage, one row in flight
  reg r_valid_q;
  reg [MLD_SLOT_W-1:0] r_slot_q;
  reg [8:0] r_row_q;
  reg [POS*32-1:0] r_data_q;
  reg [POS-1:0] r_mask_q;
  reg [1:0] r_index_q;
  wire [2:0] r_ofmt = wr_ofmt[r_slot_q*3+:3];
  wire r_wide = (r_ofmt == MLD_OFMT_INT32) || (r_ofmt == MLD_OFMT_FP32);
  wire r_half_word = (r_ofmt == MLD_OFMT_INT8) || (r_ofmt == MLD_OFMT_E4M3) || (r_ofmt == MLD_OFMT_E5M2);
  wire r_two = wr_two[r_slot_q];
  wire [1:0] r_last_index = {r_two & r_wide, r_two ^ r_wide} | {1'b0, r_two & r_wide};
  wire r_block = r_wide ? r_index_q[1] : r_index_q[0];
  wire r_half = r_wide && r_index_q[0];
  wire r_done = r_index_q == r_last_index;

  // Form the port word of the current row write
  reg [2:0] size_shift;
  reg [SPAW-1:0] image_bytes;
  /* verilator lint_off UNUSEDSIGNAL */
  // Rows start on 32-byte boundaries
  reg [SPAW-1:0] row_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [511:0] row_wdata;
  reg [15:0] row_wmask;
  reg [255:0] narrow_bytes;
  reg [7:0] narrow_lanes;

  always @* begin
    size_shift = r_wide ? 3'd7 : (r_half_word ? 3'd5 : 3'd6);
    image_bytes = {{(SPAW - 9) {1'b0}}, wr_mrows[r_slot_q*9+:9]} << size_shift;
    row_addr = wr_sbase[r_slot_q*SPAW+:SPAW] + (r_block ? image_bytes : {SPAW{1'b0}}) +
        ({{(SPAW - 9) {1'b0}}, r_row_q} << size_shift) + (r_half ? MLD_VPU_PORT_BYTES[SPAW-1:0] : {SPAW{1'b0}});
    row_wdata = 512'd0;
    row_wmask = 16'd0;
    narrow_bytes = 256'd0;
    narrow_lanes = 8'd0;
    for (j1 = 0; j1 < 32; j1 = j1 + 1) begin
      p1 = (r_block ? 32 : 0) + j1;
      if (r_wide) begin
        if ((j1 >> 4) == (r_half ? 1 : 0)) begin
          row_wdata[(j1&15)*32+:32] = r_data_q[p1*32+:32];
          row_wmask[j1&15] = r_mask_q[p1];
        end
      end else if (r_half_word) begin
        narrow_bytes[j1*8+:8] = r_data_q[p1*32+:8];
        narrow_lanes[j1>>2]   = narrow_lanes[j1>>2] | r_mask_q[p1];
      end else begin
        row_wdata[j1*16+:16] = r_data_q[p1*32+:16];
        row_wmask[j1>>1] = row_wmask[j1>>1] | r_mask_q[p1];
      end
    end
    if (r_half_word) begin
      if (row_addr[5]) begin
        row_wdata = {narrow_bytes, 256'd0};
        row_wmask = {narrow_lanes, 8'd0};
      end else begin
        row_wdata = {256'd0, narrow_bytes};
        row_wmask = {8'd0, narrow_lanes};
      end
    end
  end

  // Port write register, dump lines first
  reg wr_valid_q;
  reg [SPAW-1:0] wr_addr_q;
  reg [511:0] wr_data_q;
  reg [15:0] wr_mask_q;
  reg [MLD_SLOT_W-1:0] wr_slot_q;
  reg wr_row_end_q;
  reg wr_dump_q;
  wire wr_fire = wr_valid_q && spm_vwr_req_ready;
  wire wr_load = !wr_valid_q || wr_fire;
  assign wr_take_dump = wr_load && dump_any;
  wire take_row = wr_load && !dump_any && r_valid_q;
  wire r_free = !r_valid_q || (take_row && r_done);
  assign wr_head_pop = wr_head_valid && r_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_slot_q  <= {MLD_SLOT_W{1'b0}};
      r_row_q   <= 9'd0;
      r_index_q <= 2'd0;
    end else begin
      if (wr_head_pop) begin
        r_valid_q <= 1'b1;
        r_slot_q  <= head_slot;
        r_row_q   <= head_row;
        r_index_q <= 2'd0;
      end else if (take_row) begin
        if (r_done) begin
          r_valid_q <= 1'b0;
        end else begin
          r_index_q <= r_index_q + 2'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (wr_head_pop) begin
      r_data_q <= rot_data;
      r_mask_q <= rot_valid;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q   <= 1'b0;
      wr_addr_q    <= {SPAW{1'b0}};
      wr_mask_q    <= 16'd0;
      wr_slot_q    <= {MLD_SLOT_W{1'b0}};
      wr_row_end_q <= 1'b0;
      wr_dump_q    <= 1'b0;
    end else begin
      if (wr_take_dump) begin
        wr_valid_q   <= 1'b1;
        wr_addr_q    <= dump_addr;
        wr_mask_q    <= 16'hFFFF;
        wr_slot_q    <= dump_slot;
        wr_row_end_q <= 1'b0;
        wr_dump_q    <= 1'b1;
      end else if (take_row) begin
        wr_valid_q   <= 1'b1;
        wr_addr_q    <= {row_addr[SPAW-1:6], 6'd0};
        wr_mask_q    <= row_wmask;
        wr_slot_q    <= r_slot_q;
        wr_row_end_q <= r_done;
        wr_dump_q    <= 1'b0;
      end else if (wr_fire) begin
        wr_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_take_dump) begin
      wr_data_q <= dump_data;
    end else if (take_row) begin
      wr_data_q <= row_wdata;
    end
  end

  assign vpu_wr_req_valid = wr_valid_q;
  assign vpu_wr_req_addr  = wr_addr_q;
  assign vpu_wr_req_wdata = wr_data_q;
  assign vpu_wr_req_wmask = wr_mask_q;
  assign vpu_wr_slot      = wr_slot_q;
  assign wr_made          = wr_take_dump || take_row;
  assign wr_made_slot     = wr_take_dump ? dump_slot : r_slot_q;
  assign wr_accepted      = wr_fire;
  assign wr_acc_slot      = wr_slot_q;
  assign wr_acc_dump      = wr_dump_q;
  assign wr_acc_row_end   = wr_row_end_q;

  // Duplicate staging write valid for mld_saf
  // Keep the duplicate inverted, because synthesis merges two flops with the same input and reset.
  (* keep *)
  reg wr_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_dup_n_q <= 1'b1;
    end else if (wr_take_dump || take_row) begin
      wr_valid_dup_n_q <= 1'b0;
    end else if (!wr_valid_dup_n_q && spm_vwr_req_ready) begin
      wr_valid_dup_n_q <= 1'b1;
    end
  end

  assign vpu_wr_req_valid_dup = !wr_valid_dup_n_q;

endmodule
