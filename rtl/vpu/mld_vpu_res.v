// Post-processor residual rows

module mld_vpu_res (
    clk,
    rst_n,
    rs_iss_valid,
    rs_iss_slot,
    rs_iss_need,
    rs_iss_base,
    rs_iss_mrows,
    rs_iss_place,
    rs_iss_ncols,
    rs_iss_two,
    rs_iss_size,
    rs_req_valid,
    rs_req_ready,
    rs_req_addr,
    rs_rsp_valid,
    rs_rsp_data,
    rs_rsp_poison,
    rs_row_valid,
    rs_row_slot,
    rs_row_data,
    rs_row_pop,
    rs_row_count,
    rs_poison,
    rs_req_valid_dup
);
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;

  /* verilator lint_off UNUSEDPARAM */
  // The shared includes carry constants this module does not need
  `include "mld_defs.vh"
  `include "mld_vpu_defs.vh"
  `include "mld_vpu_lane.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SPAW = $clog2(SPM_KIB * 1024);
  localparam DATA_W = DCOLS * 32;
  localparam JOB_W = MLD_SLOT_W + SPAW + 9 + 5 + MLD_TC_NCOLS_W + 1 + 2;
  localparam INFO_W = MLD_SLOT_W + 1 + 1 + 1 + 2 + 5 + MLD_TC_NCOLS_W + 1;
  localparam INFO_DEPTH = 8;
  localparam ROW_W = DATA_W + MLD_SLOT_W;
  localparam DEPTH = MLD_VPU_RES_DEPTH;
  localparam CNT_W = $clog2(DEPTH + 1);

  input clk;
  input rst_n;
  input rs_iss_valid;
  input [MLD_SLOT_W-1:0] rs_iss_slot;
  input rs_iss_need;
  input [SPAW-1:0] rs_iss_base;
  input [8:0] rs_iss_mrows;
  input [4:0] rs_iss_place;
  input [MLD_TC_NCOLS_W-1:0] rs_iss_ncols;
  input rs_iss_two;
  input [1:0] rs_iss_size;
  output rs_req_valid;
  input rs_req_ready;
  output [SPAW-1:0] rs_req_addr;
  input rs_rsp_valid;
  input [511:0] rs_rsp_data;
  input [15:0] rs_rsp_poison;
  output rs_row_valid;
  output [MLD_SLOT_W-1:0] rs_row_slot;
  output [DATA_W-1:0] rs_row_data;
  input rs_row_pop;
  output [CNT_W-1:0] rs_row_count;
  output [MLD_SLOTS-1:0] rs_poison;
  output rs_req_valid_dup;

  // Queue residual tiles in issue order
  wire job_valid;
  wire job_ready;
  wire [JOB_W-1:0] job_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // One job per slot at most, so the queue never fills
  wire job_in_ready;
  wire [$clog2(MLD_SLOTS+1)-1:0] job_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mld_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(MLD_SLOTS)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rs_iss_valid && rs_iss_need),
      .in_ready(job_in_ready),
      .in_data({
        rs_iss_size, rs_iss_two, rs_iss_ncols, rs_iss_place, rs_iss_mrows, rs_iss_base, rs_iss_slot
      }),
      .out_valid(job_valid),
      .out_ready(job_ready),
      .out_data(job_data),
      .count(job_count)
  );

  wire [MLD_SLOT_W-1:0] job_slot = job_data[0+:MLD_SLOT_W];
  wire [SPAW-1:0] job_base = job_data[MLD_SLOT_W+:SPAW];
  wire [8:0] job_mrows = job_data[MLD_SLOT_W+SPAW+:9];
  wire [4:0] job_place = job_data[MLD_SLOT_W+SPAW+9+:5];
  wire [MLD_TC_NCOLS_W-1:0] job_ncols = job_data[MLD_SLOT_W+SPAW+14+:MLD_TC_NCOLS_W];
  wire job_two = job_data[JOB_W-3];
  wire [1:0] job_size = job_data[JOB_W-2+:2];

  // Walk rows, blocks and halves, and hold a row back until the queue has room for it
  reg [8:0] row_q;
  reg block_q;
  reg half_q;
  reg [CNT_W-1:0] pend_q;
  wire info_room;
  wire row_push;
  wire [CNT_W-1:0] queued;
  wire job_wide = (job_size == 2'd2);
  wire last_read = (half_q == job_wide) && (block_q == job_two);
  wire last_row = (row_q + 9'd1 == job_mrows);
  wire row_first = !block_q && !half_q;
  wire row_room = ({1'b0, pend_q} + {1'b0, queued}) < DEPTH[CNT_W:0];
  wire req_ok = job_valid && info_room && (!row_first || row_room);
  wire req_fire = req_ok && rs_req_ready;
  assign job_ready = req_fire && last_read && last_row;
  assign rs_req_valid = req_ok;

  // Duplicate request valid for mld_saf
  (* keep *)
  wire req_valid_dup_n = !job_valid || !info_room || (row_first && !row_room);
  assign rs_req_valid_dup = !req_valid_dup_n;

  wire [SPAW-1:0] image_bytes = {{(SPAW - 9) {1'b0}}, job_mrows} << (job_size + 3'd5);
  wire [SPAW-1:0] row_bytes = {{(SPAW - 9) {1'b0}}, row_q} << (job_size + 3'd5);
  /* verilator lint_off UNUSEDSIGNAL */
  // Rows start on 32-byte boundaries
  wire [SPAW-1:0] read_addr = job_base + (block_q ? image_bytes : {SPAW{1'b0}}) + row_bytes +
      (half_q ? MLD_VPU_PORT_BYTES[SPAW-1:0] : {SPAW{1'b0}});
  /* verilator lint_on UNUSEDSIGNAL */
  assign rs_req_addr = {read_addr[SPAW-1:6], 6'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q   <= 9'd0;
      block_q <= 1'b0;
      half_q  <= 1'b0;
    end else if (req_fire) begin
      if (half_q != job_wide) begin
        half_q <= 1'b1;
      end else if (block_q != job_two) begin
        half_q  <= 1'b0;
        block_q <= 1'b1;
      end else begin
        half_q  <= 1'b0;
        block_q <= 1'b0;
        row_q   <= last_row ? 9'd0 : row_q + 9'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= {CNT_W{1'b0}};
    end else if (req_fire && row_first && !row_push) begin
      pend_q <= pend_q + 1'b1;
    end else if (row_push && !(req_fire && row_first)) begin
      pend_q <= pend_q - 1'b1;
    end
  end

  // Remember what each outstanding read is for
  wire info_valid;
  wire [INFO_W-1:0] info_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // The full flag alone limits outstanding reads
  wire [$clog2(INFO_DEPTH+1)-1:0] info_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mld_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(INFO_DEPTH)
  ) u_info (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(req_fire),
      .in_ready(info_room),
      .in_data({
        last_read, job_ncols, job_place, job_size, read_addr[5], half_q, block_q, job_slot
      }),
      .out_valid(info_valid),
      .out_ready(rs_rsp_valid),
      .out_data(info_data),
      .count(info_count)
  );

  wire [MLD_SLOT_W-1:0] rsp_slot = info_data[0+:MLD_SLOT_W];
  wire rsp_block = info_data[MLD_SLOT_W];
  wire rsp_half = info_data[MLD_SLOT_W+1];
  wire rsp_upper = info_data[MLD_SLOT_W+2];
  wire [1:0] rsp_size = info_data[MLD_SLOT_W+3+:2];
  wire [4:0] rsp_place = info_data[MLD_SLOT_W+5+:5];
  wire [MLD_TC_NCOLS_W-1:0] rsp_ncols = info_data[MLD_SLOT_W+10+:MLD_TC_NCOLS_W];
  wire rsp_last = info_data[INFO_W-1];
  wire rsp_take = rs_rsp_valid && info_valid;

  // Gather each lane's element from its block position
  reg [DATA_W-1:0] row_data_q;
  wire [DATA_W-1:0] row_next;
  wire [DCOLS-1:0] lane_bad;
  genvar g;

  generate
    for (g = 0; g < DCOLS; g = g + 1) begin : g_lane
      wire [5:0] position = {1'b0, rsp_place} + g[5:0];
      wire [4:0] column = position[4:0];
      wire hit = rsp_take && (position[5] == rsp_block) && ((rsp_size != 2'd2) || (column[4] == rsp_half));
      reg [31:0] element;
      reg [3:0] word_index;

      always @* begin
        case (rsp_size)
          2'd0: begin
            element = {24'd0, rs_rsp_data[{rsp_upper, column}*8+:8]};
            word_index = {rsp_upper, column[4:2]};
          end
          2'd1: begin
            element = {16'd0, rs_rsp_data[column*16+:16]};
            word_index = column[4:1];
          end
          default: begin
            element = rs_rsp_data[column[3:0]*32+:32];
            word_index = column[3:0];
          end
        endcase
      end

      assign row_next[g*32+:32] = hit ? element : row_data_q[g*32+:32];
      assign lane_bad[g] = hit && rs_rsp_poison[word_index] && (g < rsp_ncols);
    end
  endgenerate

  always @(posedge clk) begin
    if (rsp_take) begin
      row_data_q <= row_next;
    end
  end

  // Queue finished rows, and flag the tile of a poisoned word
  reg [MLD_SLOTS-1:0] poison_q;
  wire [ROW_W-1:0] row_out;
  assign row_push = rsp_take && rsp_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_q <= {MLD_SLOTS{1'b0}};
    end else begin
      if (rsp_take && (|lane_bad)) begin
        poison_q[rsp_slot] <= 1'b1;
      end
      if (rs_iss_valid) begin
        poison_q[rs_iss_slot] <= 1'b0;
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Rows are held back until the queue has room, so it never refuses one
  wire row_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  mld_fifo #(
      .WIDTH(ROW_W),
      .DEPTH(DEPTH)
  ) u_rows (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(row_push),
      .in_ready(row_in_ready),
      .in_data({rsp_slot, row_next}),
      .out_valid(rs_row_valid),
      .out_ready(rs_row_pop),
      .out_data(row_out),
      .count(queued)
  );

  assign rs_row_slot  = row_out[DATA_W+:MLD_SLOT_W];
  assign rs_row_data  = row_out[DATA_W-1:0];
  assign rs_row_count = queued;
  assign rs_poison    = poison_q;

endmodule
