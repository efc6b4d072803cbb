// Post-processor constants and write counts

// Staging layout
localparam MLD_VPU_BLOCK = 32;
localparam MLD_VPU_PORT_BYTES = 64;
localparam MLD_VPU_PORT_LANES = 16;

// Checksum dump record, word offsets within the 4 KiB record
localparam MLD_VPU_DUMP_IDX_W = 10;
localparam [9:0] MLD_VPU_REC_MAG_COL = 10'd256;
localparam [9:0] MLD_VPU_REC_CSUM_ROW = 10'd512;
localparam [9:0] MLD_VPU_REC_MAG_ROW = 10'd576;
localparam [9:0] MLD_VPU_REC_CORNER = DCOLS[9:0];
localparam [6:0] MLD_VPU_REC_LINES = 7'd64;

// Parameter block
localparam MLD_VPU_PGROUP_BYTES = 384;
localparam MLD_VPU_PVEC_BYTES = 128;

// Write FIFO depth in port words
localparam MLD_VPU_WFIFO_DEPTH = 16;

// Dump lines of one tile, the whole record or nothing
function automatic [15:0] mld_vpu_dump_lines;
  input [MLD_TC_W-1:0] tile;
  reg window;
  begin
    window = tile[MLD_TC_OPK_LSB+1];
    if (tile[MLD_TC_DUMP] && tile[MLD_TC_CHKEN] && !window) begin
      mld_vpu_dump_lines = {9'd0, MLD_VPU_REC_LINES};
    end else begin
      mld_vpu_dump_lines = 16'd0;
    end
  end
endfunction

// Staging blocks of one tile, two when its columns cross a block edge
function automatic mld_vpu_two_blocks;
  input [4:0] place;
  input [MLD_TC_NCOLS_W-1:0] ncols;
  reg [6:0] reach;
  begin
    reach = {2'd0, place} + {1'b0, ncols};
    mld_vpu_two_blocks = (reach > 7'd32);
  end
endfunction

// Port writes of one tile: row writes plus dump lines
function automatic [15:0] mld_vpu_writes;
  input [MLD_TC_W-1:0] tile;
  input [2:0] ofmt;
  reg [15:0] rows;
  reg [1:0] shift;
  begin
    rows = {7'd0, tile[MLD_TC_MROWS_LSB+:MLD_TC_MROWS_W]};
    shift = {1'b0, mld_vpu_two_blocks(
                tile[MLD_TC_N0_LSB+:5], tile[MLD_TC_NCOLS_LSB+:MLD_TC_NCOLS_W])} +
            {1'b0, (ofmt == MLD_OFMT_INT32) || (ofmt == MLD_OFMT_FP32)};
    mld_vpu_writes = (rows << shift) + mld_vpu_dump_lines(tile);
  end
endfunction
