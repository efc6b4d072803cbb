// Planner regions and job constants

module mld_cmd_plan_region (
    clk,
    rst_n,
    plan_start,
    plan_tag,
    job_rec0,
    job_rec1,
    plan_abort,
    plan_fatal,
    plan_clear,
    rcv_fmap,
    streams_done,
    rg_state,
    rg_tag,
    rg_init,
    rg_gemm,
    rg_conv,
    rg_lane,
    rg_pool,
    rg_narrow,
    rg_wide,
    rg_b_resident,
    rg_noparam,
    rg_dump,
    rg_chken,
    rg_fmta,
    rg_fmtb,
    rg_opk,
    rg_esh_a,
    rg_esh_b,
    rg_m,
    rg_n,
    rg_k,
    rg_nkblk,
    rg_nblk,
    rg_nslices,
    rg_mt_rows,
    rg_width,
    rg_cg,
    rg_ih,
    rg_rowb,
    rg_plane,
    rg_rstep,
    rg_rsh,
    rg_bspan,
    rg_iy_first,
    rg_iy_mem_first,
    rg_a_mem,
    rg_b_mem,
    rg_c_mem,
    rg_p_mem,
    rg_d_mem,
    rg_r_mem,
    rg_pbytes,
    rg_p_base,
    rg_a_start,
    rg_b_start,
    rg_a_base,
    rg_b_base,
    rg_s_base,
    rg_a_blk_spm,
    rg_a_blk_mem,
    rg_b_blk_mem,
    rg_b_slice_bytes,
    rg_t_osh,
    rg_t_cstride,
    rg_t_doff,
    rg_t_rofs,
    rg_t_dump,
    rg_t_res,
    rg_t_smask,
    rg_t_nsl,
    rg_t_win,
    rg_t_issued,
    cmd_vcfg,
    cmd_ccfg
);

  parameter ROWS = 32;
  parameter DCOLS = 32;
  parameter SPM_KIB = 512;

  // The includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_cmd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PCOLS = DCOLS + 3;
  localparam HALF_BYTES = SPM_KIB * 512;
  localparam SPA = MLD_SPA_W;
  localparam RSH = $clog2(ROWS);
  localparam SLICE_INT = ROWS * 32;
  localparam NARROW_INT = DCOLS - 1;
  localparam [SPA-1:0] SLICE_BYTES = SLICE_INT[SPA-1:0];
  localparam [SPA-1:0] HALF_SPA = HALF_BYTES[SPA-1:0];
  localparam [5:0] WIDTH_FULL = DCOLS[5:0];
  localparam [5:0] WIDTH_NARROW = NARROW_INT[5:0];

  input clk;
  input rst_n;
  input plan_start;
  input plan_tag;
  input [MLD_JR_W-1:0] job_rec0;
  input [MLD_JR_W-1:0] job_rec1;
  input [1:0] plan_abort;
  input plan_fatal;
  input [1:0] plan_clear;
  input [PCOLS-1:0] rcv_fmap;
  input streams_done;
  output reg [MLD_PS_W-1:0] rg_state;
  output reg rg_tag;
  output rg_init;
  output rg_gemm;
  output rg_conv;
  output rg_lane;
  output rg_pool;
  output reg rg_narrow;
  output reg rg_wide;
  output reg rg_b_resident;
  output reg rg_noparam;
  output reg rg_dump;
  output reg rg_chken;
  output reg [1:0] rg_fmta;
  output reg [1:0] rg_fmtb;
  output reg [1:0] rg_opk;
  output reg [1:0] rg_esh_a;
  output reg [1:0] rg_esh_b;
  output reg [15:0] rg_m;
  output reg [15:0] rg_n;
  output reg [15:0] rg_k;
  output reg [12:0] rg_nkblk;
  output reg [12:0] rg_nblk;
  output reg [15:0] rg_nslices;
  output reg [8:0] rg_mt_rows;
  output reg [5:0] rg_width;
  output reg [6:0] rg_cg;
  output reg [11:0] rg_ih;
  output reg [18:0] rg_rowb;
  output reg [31:0] rg_plane;
  output reg [31:0] rg_rstep;
  output reg [11:0] rg_rsh;
  output reg [12:0] rg_bspan;
  output reg [13:0] rg_iy_first;
  output reg [40:0] rg_iy_mem_first;
  output reg [39:0] rg_a_mem;
  output reg [39:0] rg_b_mem;
  output reg [39:0] rg_c_mem;
  output reg [39:0] rg_p_mem;
  output reg [39:0] rg_d_mem;
  output reg [39:0] rg_r_mem;
  output reg [SPA-1:0] rg_pbytes;
  output reg [SPA-1:0] rg_p_base;
  output [SPA-1:0] rg_a_start;
  output [SPA-1:0] rg_b_start;
  output [2*SPA-1:0] rg_a_base;
  output [3*SPA-1:0] rg_b_base;
  output [4*SPA-1:0] rg_s_base;
  output reg [SPA-1:0] rg_a_blk_spm;
  output reg [39:0] rg_a_blk_mem;
  output reg [39:0] rg_b_blk_mem;
  output reg [SPA-1:0] rg_b_slice_bytes;
  output [2*2-1:0] rg_t_osh;
  output [2*40-1:0] rg_t_cstride;
  output [2*SPA-1:0] rg_t_doff;
  output [2*SPA-1:0] rg_t_rofs;
  output [1:0] rg_t_dump;
  output [1:0] rg_t_res;
  output [2*2-1:0] rg_t_smask;
  output [2*8-1:0] rg_t_nsl;
  output [1:0] rg_t_win;
  output [1:0] rg_t_issued;
  output [2*MLD_VCFG_W-1:0] cmd_vcfg;
  output [2*MLD_CCFG_W-1:0] cmd_ccfg;

  integer t2;
  integer b1;

  // Job being planned
  reg [3:0] mtlog;
  reg raw;
  reg res;
  reg [8:0] tile_rows;
  reg [2:0] kern_h;
  reg [2:0] stride_h;
  reg [2:0] dil_h;
  reg [2:0] pad_top;
  reg [SPA-1:0] a_size;
  reg [SPA-1:0] b_size;
  reg [SPA-1:0] s_size;
  reg [SPA-1:0] a_base[0:1];
  reg [SPA-1:0] b_base[0:2];
  reg [SPA-1:0] s_base[0:3];
  reg [SPA-1:0] abytes;
  reg [SPA-1:0] astr;

  // Per-tag constants for stores and the post-processor
  reg [1:0] t_osh[0:1];
  reg [39:0] t_cstride[0:1];
  reg [SPA-1:0] t_doff[0:1];
  reg [SPA-1:0] t_rofs[0:1];
  reg t_dump[0:1];
  reg t_res[0:1];
  reg [1:0] t_smask[0:1];
  reg [7:0] t_nsl[0:1];
  reg t_win[0:1];
  reg t_issued[0:1];
  reg [MLD_VCFG_W-1:0] t_vcfg[0:1];
  reg [MLD_CCFG_W-1:0] t_ccfg[0:1];

  wire [MLD_JR_W-1:0] srec = plan_tag ? job_rec1 : job_rec0;
  wire [MLD_JR_W-1:0] jrec = rg_tag ? job_rec1 : job_rec0;
  wire [1:0] s_opk = srec[MLD_JR_OPK_LSB+:2];
  wire [2:0] s_ofmt = srec[MLD_JR_OFMT_LSB+:3];
  wire s_raw = s_ofmt == MLD_OFMT_INT32 || s_ofmt == MLD_OFMT_FP32;
  wire [1:0] s_osh = s_ofmt == MLD_OFMT_BF16 ? 2'd1 : (s_raw ? 2'd2 : 2'd0);
  wire [8:0] s_pix = srec[MLD_JR_TR_LSB+:9] * srec[MLD_JR_OW_LSB+:9];
  wire [11:0] n_blocks = {1'b0, rg_n[15:5]} + {11'd0, rg_n[4:0] != 5'd0};
  wire [11:0] k_blocks = {1'b0, rg_k[15:5]} + {11'd0, rg_k[4:0] != 5'd0};
  wire [SPA-1:0] img_bytes = ({11'd0, rg_mt_rows} << 6) << t_osh[rg_tag];

  assign rg_init = rg_state == MLD_PS_BASE;
  assign rg_gemm = rg_opk == MLD_OPK_GEMM;
  assign rg_conv = rg_opk == MLD_OPK_CONV;
  assign rg_lane = rg_opk == MLD_OPK_DW || rg_opk == MLD_OPK_POOL;
  assign rg_pool = rg_opk == MLD_OPK_POOL;

  // Count committed columns
  reg [7:0] fmap_count;
  always @(*) begin
    fmap_count = 8'd0;
    for (b1 = 0; b1 < PCOLS; b1 = b1 + 1) fmap_count = fmap_count + {7'd0, rcv_fmap[b1]};
  end

  // Flatten the tables
  genvar gt, gb;
  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_a
      assign rg_a_base[gb*SPA+:SPA] = a_base[gb];
    end
    for (gb = 0; gb < 3; gb = gb + 1) begin : g_b
      assign rg_b_base[gb*SPA+:SPA] = b_base[gb];
    end
    for (gb = 0; gb < 4; gb = gb + 1) begin : g_s
      assign rg_s_base[gb*SPA+:SPA] = s_base[gb];
    end
    for (gt = 0; gt < 2; gt = gt + 1) begin : g_t
      assign rg_t_osh[gt*2+:2] = t_osh[gt];
      assign rg_t_cstride[gt*40+:40] = t_cstride[gt];
      assign rg_t_doff[gt*SPA+:SPA] = t_doff[gt];
      assign rg_t_rofs[gt*SPA+:SPA] = t_rofs[gt];
      assign rg_t_dump[gt] = t_dump[gt];
      assign rg_t_res[gt] = t_res[gt];
      assign rg_t_smask[gt*2+:2] = t_smask[gt];
      assign rg_t_nsl[gt*8+:8] = t_nsl[gt];
      assign rg_t_win[gt] = t_win[gt];
      assign rg_t_issued[gt] = t_issued[gt];
      assign cmd_vcfg[gt*MLD_VCFG_W+:MLD_VCFG_W] = t_vcfg[gt];
      assign cmd_ccfg[gt*MLD_CCFG_W+:MLD_CCFG_W] = t_ccfg[gt];
    end
  endgenerate

  // Place parameters, B buffers, A buffers and staging in that order
  // Leave 32 bytes after three depthwise weight buffers of an odd number of rows,
  // because the staging buffers must start on a 64-byte port word.
  wire [SPA-1:0] b_gap = {{(SPA - 6) {1'b0}}, rg_wide && b_size[5], 5'd0};
  wire [SPA-1:0] b_start = rg_p_base + rg_pbytes;
  wire [SPA-1:0] a_start = b_start + (rg_wide ? b_size + (b_size << 1) + b_gap : (b_size << 1));
  wire [SPA-1:0] s_start = a_start + (a_size << 1);
  assign rg_a_start = a_start;
  assign rg_b_start = b_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_state <= MLD_PS_IDLE;
      rg_tag <= 1'b0;
      rg_narrow <= 1'b0;
      rg_wide <= 1'b0;
      rg_b_resident <= 1'b0;
      rg_noparam <= 1'b0;
      rg_dump <= 1'b0;
      rg_chken <= 1'b0;
      rg_fmta <= 2'd0;
      rg_fmtb <= 2'd0;
      rg_opk <= MLD_OPK_GEMM;
      rg_esh_a <= 2'd0;
      rg_esh_b <= 2'd0;
      rg_m <= 16'd0;
      rg_n <= 16'd0;
      rg_k <= 16'd0;
      rg_nkblk <= 13'd0;
      rg_nblk <= 13'd0;
      rg_nslices <= 16'd0;
      rg_mt_rows <= 9'd0;
      rg_width <= 6'd0;
      rg_cg <= 7'd0;
      rg_ih <= 12'd0;
      rg_rowb <= 19'd0;
      rg_plane <= 32'd0;
      rg_rstep <= 32'd0;
      rg_rsh <= 12'd0;
      rg_bspan <= 13'd0;
      rg_iy_first <= 14'd0;
      rg_iy_mem_first <= 41'd0;
      pad_top <= 3'd0;
      rg_a_mem <= 40'd0;
      rg_b_mem <= 40'd0;
      rg_c_mem <= 40'd0;
      rg_p_mem <= 40'd0;
      rg_d_mem <= 40'd0;
      rg_r_mem <= 40'd0;
      rg_pbytes <= {SPA{1'b0}};
      rg_p_base <= {SPA{1'b0}};
      rg_a_blk_spm <= {SPA{1'b0}};
      rg_a_blk_mem <= 40'd0;
      rg_b_blk_mem <= 40'd0;
      rg_b_slice_bytes <= {SPA{1'b0}};
      mtlog <= 4'd0;
      raw <= 1'b0;
      res <= 1'b0;
      tile_rows <= 9'd0;
      kern_h <= 3'd0;
      stride_h <= 3'd0;
      dil_h <= 3'd0;
      a_size <= {SPA{1'b0}};
      b_size <= {SPA{1'b0}};
      s_size <= {SPA{1'b0}};
      abytes <= {SPA{1'b0}};
      astr <= {SPA{1'b0}};
      for (b1 = 0; b1 < 2; b1 = b1 + 1) a_base[b1] <= {SPA{1'b0}};
      for (b1 = 0; b1 < 3; b1 = b1 + 1) b_base[b1] <= {SPA{1'b0}};
      for (b1 = 0; b1 < 4; b1 = b1 + 1) s_base[b1] <= {SPA{1'b0}};
      for (t2 = 0; t2 < 2; t2 = t2 + 1) begin
        t_osh[t2] <= 2'd0;
        t_cstride[t2] <= 40'd0;
        t_doff[t2] <= {SPA{1'b0}};
        t_rofs[t2] <= {SPA{1'b0}};
        t_dump[t2] <= 1'b0;
        t_res[t2] <= 1'b0;
        t_smask[t2] <= 2'd0;
        t_nsl[t2] <= 8'd0;
        t_win[t2] <= 1'b0;
        t_issued[t2] <= 1'b0;
        t_vcfg[t2] <= {MLD_VCFG_W{1'b0}};
        t_ccfg[t2] <= {MLD_CCFG_W{1'b0}};
      end
    end else begin
      case (rg_state)
        MLD_PS_IDLE: begin
          if (plan_start) begin
            rg_state <= MLD_PS_SETUP;
            rg_tag <= plan_tag;
            rg_opk <= s_opk;
            rg_narrow <= fmap_count == 8'd2;
            rg_wide <= srec[MLD_JR_WIDE];
            rg_dump <= srec[MLD_JR_FLAGS_LSB+MLD_JF_DUMP];
            rg_chken <= !srec[MLD_JR_FLAGS_LSB+MLD_JF_NOCHK];
            rg_fmta <= srec[MLD_JR_FMTA_LSB+:2];
            rg_fmtb <= srec[MLD_JR_FMTB_LSB+:2];
            rg_esh_a <= {1'b0, srec[MLD_JR_FMTA_LSB+:2] == MLD_FMT_BF16};
            rg_esh_b <= {1'b0, srec[MLD_JR_FMTB_LSB+:2] == MLD_FMT_BF16};
            rg_m <= srec[MLD_JR_M_LSB+:16];
            rg_n <= srec[MLD_JR_N_LSB+:16];
            rg_k <= srec[MLD_JR_K_LSB+:16];
            rg_a_mem <= srec[MLD_JR_A_LSB+:40];
            rg_b_mem <= srec[MLD_JR_B_LSB+:40];
            rg_c_mem <= srec[MLD_JR_C_LSB+:40];
            rg_p_mem <= srec[MLD_JR_P_LSB+:40];
            rg_d_mem <= srec[MLD_JR_D_LSB+:40];
            rg_r_mem <= srec[MLD_JR_R_LSB+:40];
            rg_cg <= srec[MLD_JR_CG_LSB+:MLD_JR_CG_W];
            rg_ih <= srec[MLD_JR_H_LSB+:MLD_JR_HW_W];
            rg_rowb <= srec[MLD_JR_ROWB_LSB+:MLD_JR_ROWB_W];
            rg_plane <= srec[MLD_JR_PLANE_LSB+:32];
            rg_rstep <= srec[MLD_JR_RSTEP_LSB+:32];
            rg_iy_first <= 14'd0 - {11'd0, srec[MLD_JR_PT_LSB+:MLD_JR_F_W]};
            mtlog <= srec[MLD_JR_MTLOG_LSB+:4];
            raw <= s_raw;
            res <= srec[MLD_JR_RES];
            tile_rows <= srec[MLD_JR_TR_LSB+:MLD_JR_TR_W];
            kern_h <= srec[MLD_JR_KH_LSB+:MLD_JR_F_W];
            stride_h <= srec[MLD_JR_SH_LSB+:MLD_JR_F_W];
            dil_h <= srec[MLD_JR_DH_LSB+:MLD_JR_F_W];
            pad_top <= srec[MLD_JR_PT_LSB+:MLD_JR_F_W];
            abytes <= srec[MLD_JR_ABYTES_LSB+:SPA];
            astr <= srec[MLD_JR_ASTR_LSB+:SPA];
            rg_mt_rows <= s_opk == MLD_OPK_GEMM ? 9'd1 << srec[MLD_JR_MTLOG_LSB+:4] : s_pix;
            t_issued[plan_tag] <= 1'b0;
            t_osh[plan_tag] <= s_osh;
            t_dump[plan_tag] <= srec[MLD_JR_FLAGS_LSB+MLD_JF_DUMP];
            t_res[plan_tag] <= srec[MLD_JR_RES];
            t_smask[plan_tag] <= srec[MLD_JR_WIDE] ? 2'd3 : 2'd1;
            t_win[plan_tag] <= s_opk != MLD_OPK_GEMM;
            t_ccfg[plan_tag] <= {
              srec[MLD_JR_CLAST_LSB+:MLD_JR_CLAST_W],
              srec[MLD_JR_CG_LSB+:MLD_JR_CG_W],
              srec[MLD_JR_PL_LSB+:MLD_JR_F_W],
              srec[MLD_JR_DW_LSB+:MLD_JR_F_W],
              srec[MLD_JR_DH_LSB+:MLD_JR_F_W],
              srec[MLD_JR_SW_LSB+:MLD_JR_F_W],
              srec[MLD_JR_SH_LSB+:MLD_JR_F_W],
              srec[MLD_JR_KW_LSB+:MLD_JR_F_W],
              srec[MLD_JR_KH_LSB+:MLD_JR_F_W],
              srec[MLD_JR_OW_LSB+:MLD_JR_OW_W],
              srec[MLD_JR_IW_LSB+:MLD_JR_HW_W],
              srec[MLD_JR_H_LSB+:MLD_JR_HW_W],
              srec[MLD_JR_AVG],
              s_opk
            };
          end
        end

        MLD_PS_SETUP: begin
          // Size the job's regions
          rg_noparam <= raw || rg_pool;
          rg_nkblk <= {2'b0, rg_k[15:5]} + {12'd0, rg_k[4:0] != 5'd0};
          rg_nblk <= rg_lane ? {6'd0, rg_cg} : {2'b0, rg_n[15:5]} + {12'd0, rg_n[4:0] != 5'd0};
          rg_nslices <= rg_lane ? 16'd1 : (rg_k >> RSH) + {15'd0, (rg_k & (ROWS[15:0] - 16'd1)) != 16'd0};
          rg_width <= rg_narrow ? WIDTH_NARROW : WIDTH_FULL;
          rg_pbytes <= (raw || rg_pool) ? {SPA{1'b0}} : {n_blocks, 8'd0} + {1'b0, n_blocks, 7'd0};
          rg_a_blk_spm <= rg_gemm ? (20'd32 << mtlog) << rg_esh_a : astr;
          rg_a_blk_mem <= {19'd0, rg_m, 5'd0} << rg_esh_a;
          rg_b_blk_mem <= {19'd0, rg_k, 5'd0} << rg_esh_b;
          rg_b_slice_bytes <= SLICE_BYTES << rg_esh_b;
          rg_rsh <= tile_rows * {9'd0, stride_h};
          rg_iy_mem_first <= 41'd0 - {38'd0, pad_top} * {22'd0, rg_rowb};
          rg_bspan <= {1'b0, ({3'd0, tile_rows} - 12'd1) * {9'd0, stride_h}} + {7'd0, {3'd0, dil_h} * ({3'd0, kern_h} - 6'd1)} + 13'd1;
          a_size <= rg_gemm ? ({3'd0, k_blocks, 5'd0} << mtlog) << rg_esh_a : abytes;
          b_size <= rg_pool ? {SPA{1'b0}} : (rg_lane ? {rg_k[14:0], 5'd0} << rg_esh_b :
                                                 ({3'd0, k_blocks, 5'd0} << 5) << rg_esh_b);
          s_size <= (img_bytes << res) + (rg_dump ? MLD_DUMP_BYTES[SPA-1:0] : {SPA{1'b0}});
          t_cstride[rg_tag] <= {19'd0, rg_m, 5'd0} << t_osh[rg_tag];
          t_rofs[rg_tag] <= img_bytes;
          t_doff[rg_tag] <= img_bytes << res;
          rg_p_base <= rg_tag ? HALF_SPA : {SPA{1'b0}};
          rg_state <= MLD_PS_BASE;
        end

        MLD_PS_BASE: begin
          // Keep B for the whole job when every block has its own buffer
          rg_b_resident <= !rg_lane && rg_nblk <= (rg_wide ? 13'd3 : 13'd2);
          b_base[0] <= b_start;
          b_base[1] <= b_start + b_size;
          b_base[2] <= b_start + (b_size << 1);
          a_base[0] <= a_start;
          a_base[1] <= a_start + a_size;
          s_base[0] <= s_start;
          s_base[1] <= s_start + s_size;
          s_base[2] <= s_start + (s_size << 1);
          s_base[3] <= s_start + s_size + (s_size << 1);
          t_vcfg[rg_tag] <= {
            t_rofs[rg_tag],
            res,
            t_doff[rg_tag],
            rg_p_base,
            jrec[MLD_JR_ZP_LSB+:24],
            jrec[MLD_JR_FLAGS_LSB+MLD_JF_CLIP],
            jrec[MLD_JR_FLAGS_LSB+MLD_JF_RELU],
            jrec[MLD_JR_OFMT_LSB+:3]
          };
          t_nsl[rg_tag] <= rg_nslices[7:0];
          rg_state <= MLD_PS_RUN;
        end

        default: begin
          if (plan_abort[rg_tag] || plan_fatal) begin
            rg_state <= MLD_PS_IDLE;
          end else if (streams_done) begin
            rg_state <= MLD_PS_IDLE;
            t_issued[rg_tag] <= 1'b1;
          end
        end
      endcase

      // Forget a retired job
      for (t2 = 0; t2 < 2; t2 = t2 + 1) if (plan_clear[t2]) t_issued[t2] <= 1'b0;
    end
  end

endmodule
