// Descriptor validator

module mld_cmd_val (
    clk,
    rst_n,
    val_start,
    val_dsc,
    val_crc_ok,
    val_fetch_err,
    val_done,
    val_code,
    val_job
);

  parameter DCOLS = 32;
  parameter SPM_KIB = 512;

  // The includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_cmd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HALF_BYTES = SPM_KIB * 512;
  localparam NMAX = SPM_KIB * 8;
  localparam MIN_STAGE = 2 * (2 * MLD_MT_MIN * 32 * 4);
  localparam KMAX_BYTES = ((HALF_BYTES - (NMAX / 32) * 384 - MIN_STAGE) / 80) / 32 * 32;
  localparam [18:0] KMAX_SIZED = KMAX_BYTES[18:0];
  localparam [15:0] NMAX_SIZED = NMAX[15:0];
  localparam [26:0] HALF_SIZED = HALF_BYTES[26:0];
  localparam RECIP = (1 << 20) / (DCOLS - 1) + 1;
  localparam [23:0] NARROW_RECIP = RECIP[23:0];


  input clk;
  input rst_n;
  input val_start;
  input [MLD_DSC_W-1:0] val_dsc;
  input val_crc_ok;
  input val_fetch_err;
  output reg val_done;
  output reg [7:0] val_code;
  output reg [MLD_JR_W-1:0] val_job;

  reg  [ 2:0] state;

  // Descriptor words
  wire [31:0] w0 = val_dsc[MLD_DW_CTRL*32+:32];
  wire [31:0] w1 = val_dsc[MLD_DW_DIMS*32+:32];
  wire [31:0] w2 = val_dsc[MLD_DW_K*32+:32];
  wire [31:0] w20 = val_dsc[MLD_DW_QUANT*32+:32];

  function [39:0] dsc_addr;
    input [MLD_DSC_W-1:0] d;
    input integer w;
    begin
      dsc_addr = {d[(w+1)*32+:8], d[w*32+:32]};
    end
  endfunction

  // Find nonzero reserved fields
  reg rsv_bad;
  integer w;
  always @(*) begin
    rsv_bad = (w0 & MLD_DF_RSV_MASK) != 32'd0 || w2[31:16] != 16'd0 || w20[31:24] != 8'd0;
    for (w = MLD_DW_A + 1; w <= MLD_DW_WLIMIT + 1; w = w + 2)
    if (val_dsc[w*32+8+:24] != 24'd0) rsv_bad = 1'b1;
    for (w = MLD_DW_RSV_FIRST; w <= MLD_DW_RSV_LAST; w = w + 1)
    if (val_dsc[w*32+:32] != 32'd0) rsv_bad = 1'b1;
  end

  // Decoded fields held for the whole check
  reg [15:0] m;
  reg [15:0] n;
  reg [15:0] k;
  reg dump;
  reg [1:0] esh_a;
  reg [1:0] esh_b;
  reg [1:0] osh;
  reg [12:0] nblk;
  reg [12:0] nkblk;
  reg [39:0] a_addr;
  reg [39:0] b_addr;
  reg [39:0] c_addr;
  reg [39:0] p_addr;
  reg [39:0] s_addr;
  reg [39:0] d_addr;
  reg [39:0] wbase;
  reg [39:0] wlimit;
  reg crc_bad;
  reg op_bad;
  reg fmt_bad;
  reg flag_bad;
  reg zero_bad;
  reg lim_bad;
  reg align_bad;
  reg rsv_early;
  reg [MLD_JR_W-1:0] job;

  // Output size in bytes as a shift
  function [1:0] out_shift;
    input [2:0] f;
    begin
      case (f)
        MLD_OFMT_BF16: out_shift = 2'd1;
        MLD_OFMT_INT32, MLD_OFMT_FP32: out_shift = 2'd2;
        default: out_shift = 2'd0;
      endcase
    end
  endfunction

  // Addresses of the descriptor
  wire [39:0] d_a = dsc_addr(val_dsc, MLD_DW_A);
  wire [39:0] d_b = dsc_addr(val_dsc, MLD_DW_B);
  wire [39:0] d_c = dsc_addr(val_dsc, MLD_DW_C);
  wire [39:0] d_p = dsc_addr(val_dsc, MLD_DW_PARAM);
  wire [39:0] d_s = dsc_addr(val_dsc, MLD_DW_STATUS);
  wire [39:0] d_d = dsc_addr(val_dsc, MLD_DW_DUMP);
  wire [39:0] d_wb = dsc_addr(val_dsc, MLD_DW_WBASE);
  wire [39:0] d_wl = dsc_addr(val_dsc, MLD_DW_WLIMIT);

  // Fields of the raw descriptor
  wire [1:0] d_fa = w0[MLD_DF_FMTA_LSB+:2];
  wire [1:0] d_fb = w0[MLD_DF_FMTB_LSB+:2];
  wire [2:0] d_of = w0[MLD_DF_OFMT_LSB+:3];
  wire [1:0] d_osh = out_shift(d_of);
  wire d_int = d_fa == MLD_FMT_INT8;
  wire d_out_int = d_of == MLD_OFMT_INT8 || d_of == MLD_OFMT_INT32;
  wire d_raw = d_of == MLD_OFMT_INT32 || d_of == MLD_OFMT_FP32;
  wire d_dump = w0[MLD_DF_DUMP];
  wire [15:0] d_k = w2[15:0];
  wire [12:0] d_nkblk = {1'b0, d_k[15:5]} + {12'd0, d_k[4:0] != 5'd0};
  wire [12:0] d_nblk = {2'b0, w1[31:21]} + {12'd0, w1[20:16] != 5'd0};
  wire d_wide = d_fa == MLD_FMT_BF16 || d_fb == MLD_FMT_BF16;
  wire [18:0] d_ke = d_wide ? {d_nkblk, 6'd0} : {1'b0, d_nkblk, 5'd0};
  // Checks that need no arithmetic
  wire d_crc_bad = !val_crc_ok;
  wire d_op_bad = w0[7:0] != MLD_OP_GEMM;
  wire d_fmt_bad = d_of > MLD_OFMT_FP32 || d_int != (d_fb == MLD_FMT_INT8) || d_int != d_out_int;
  wire d_flag_bad = (w0[MLD_DF_CLIP] && d_of != MLD_OFMT_INT8) || (w0[MLD_DF_RELU] && d_raw) ||
                    (d_dump && w0[MLD_DF_NOCHK]);
  wire d_zero_bad = w1[15:0] == 16'd0 || w1[31:16] == 16'd0 || d_k == 16'd0;
  wire d_lim_bad = d_ke > KMAX_SIZED || w1[31:16] > NMAX_SIZED;
  wire d_align_bad = d_a[4:0] != 5'd0 || d_b[4:0] != 5'd0 || d_c[4:0] != 5'd0 ||
                     (!d_raw && d_p[4:0] != 5'd0) || d_s[4:0] != 5'd0 || (d_dump && d_d[4:0] != 5'd0);

  // Try heights from 256 down to 8, three B and four staging buffers before two and two
  reg [3:0] mtlog;
  reg wide;
  reg fit_found;
  reg [24:0] bb;
  reg [24:0] pbytes;
  reg raw;
  wire [24:0] ab = {7'd0, nkblk, 5'd0} << (mtlog + {2'd0, esh_a});
  // Widen the shift to five bits because a 256-row tile of 4-byte output needs a shift of 16
  wire [4:0] sb_shift = {1'b0, mtlog} + 5'd6 + {3'd0, osh};
  wire [24:0] sb = ({24'd0, 1'b1} << sb_shift) + (dump ? MLD_DUMP_BYTES : 25'd0);
  reg fit_phase;
  reg [24:0] ab_q;
  reg [24:0] sb_q;
  reg [26:0] fixed_q;
  wire [26:0] fixed = {2'd0, pbytes} + (wide ? {2'd0, bb} + {1'd0, bb, 1'b0} : {1'd0, bb, 1'b0});
  wire [26:0] fit_bytes = fixed_q + {1'd0, ab_q, 1'b0} + (wide ? {sb_q, 2'b00} : {1'd0, sb_q, 1'b0});
  wire fit_ok = fit_bytes <= HALF_SIZED;

  // Shared multiplier: two 12x16 halves, then their sum
  reg [23:0] mul_x;
  reg [15:0] mul_y;
  reg [27:0] mul_lo;
  reg [27:0] mul_hi;
  reg [39:0] mul_p;
  reg [2:0] mul_step;
  reg [2:0] mul_wait;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_lo <= 28'd0;
      mul_hi <= 28'd0;
      mul_p  <= 40'd0;
    end else begin
      mul_lo <= mul_x[11:0] * mul_y;
      mul_hi <= mul_x[23:12] * mul_y;
      mul_p  <= {12'd0, mul_lo} + {mul_hi, 12'd0};
    end
  end

  reg [40:0] ext_a;
  reg [40:0] ext_b;
  reg [40:0] ext_c;
  reg [40:0] ext_d;
  reg [23:0] nstripes;
  reg [2:0] region;
  reg sts_bad;
  wire [16:0] mtiles_wide = ({1'b0, m} + (17'd1 << mtlog) - 17'd1) >> mtlog;
  wire [15:0] mtiles = mtiles_wide[15:0] | {16{mtiles_wide[16]}};
  reg win_bad;

  // Select the region under check
  reg [39:0] reg_addr;
  reg [40:0] reg_ext;
  reg reg_on;
  always @(*) begin
    reg_on = 1'b1;
    case (region)
      3'd0: begin
        reg_addr = a_addr;
        reg_ext  = ext_a;
      end
      3'd1: begin
        reg_addr = b_addr;
        reg_ext  = ext_b;
      end
      3'd2: begin
        reg_addr = c_addr;
        reg_ext  = ext_c;
      end
      3'd3: begin
        reg_addr = p_addr;
        reg_ext  = {16'd0, pbytes};
        reg_on   = !raw;
      end
      3'd4: begin
        reg_addr = s_addr;
        reg_ext  = 41'd32;
      end
      default: begin
        reg_addr = d_addr;
        reg_ext  = ext_d;
        reg_on   = dump;
      end
    endcase
  end
  wire [40:0] reg_end = {1'b0, reg_addr} + reg_ext;
  wire reg_out = reg_on && (reg_addr < wbase || reg_end > {1'b0, wlimit});

  // Pick the lowest failing code
  reg [7:0] final_code;
  always @(*) begin
    final_code = MLD_ERR_NONE;
    if (rsv_early) final_code = MLD_ERR_RESERVED;
    if (win_bad) final_code = MLD_ERR_WINDOW;
    if (align_bad) final_code = MLD_ERR_ALIGN;
    if (lim_bad || !fit_found) final_code = MLD_ERR_LIMIT;
    if (zero_bad) final_code = MLD_ERR_ZERO;
    if (flag_bad) final_code = MLD_ERR_FLAGS;
    if (fmt_bad) final_code = MLD_ERR_FORMAT;
    if (op_bad) final_code = MLD_ERR_OPCODE;
    if (crc_bad) final_code = MLD_ERR_CRC;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= MLD_VS_IDLE;
      val_done <= 1'b0;
      val_code <= 8'd0;
      val_job <= {MLD_JR_W{1'b0}};
      m <= 16'd0;
      n <= 16'd0;
      k <= 16'd0;
      dump <= 1'b0;
      esh_a <= 2'd0;
      esh_b <= 2'd0;
      osh <= 2'd0;
      nblk <= 13'd0;
      nkblk <= 13'd0;
      a_addr <= 40'd0;
      b_addr <= 40'd0;
      c_addr <= 40'd0;
      p_addr <= 40'd0;
      s_addr <= 40'd0;
      d_addr <= 40'd0;
      wbase <= 40'd0;
      wlimit <= 40'd0;
      crc_bad <= 1'b0;
      op_bad <= 1'b0;
      fmt_bad <= 1'b0;
      flag_bad <= 1'b0;
      zero_bad <= 1'b0;
      lim_bad <= 1'b0;
      align_bad <= 1'b0;
      rsv_early <= 1'b0;
      job <= {MLD_JR_W{1'b0}};
      mtlog <= 4'd0;
      wide <= 1'b0;
      fit_found <= 1'b0;
      fit_phase <= 1'b0;
      ab_q <= 25'd0;
      sb_q <= 25'd0;
      fixed_q <= 27'd0;
      bb <= 25'd0;
      pbytes <= 25'd0;
      raw <= 1'b0;
      mul_x <= 24'd0;
      mul_y <= 16'd0;
      mul_step <= 3'd0;
      mul_wait <= 3'd0;
      ext_a <= 41'd0;
      ext_b <= 41'd0;
      ext_c <= 41'd0;
      ext_d <= 41'd0;
      nstripes <= 24'd0;
      region <= 3'd0;
      win_bad <= 1'b0;
      sts_bad <= 1'b0;
    end else begin
      val_done <= 1'b0;
      case (state)
        MLD_VS_IDLE: begin
          if (val_start) begin
            // Latch fields and run the checks that need no arithmetic
            m <= w1[15:0];
            n <= w1[31:16];
            k <= d_k;
            dump <= d_dump;
            esh_a <= {1'b0, d_fa == MLD_FMT_BF16};
            esh_b <= {1'b0, d_fb == MLD_FMT_BF16};
            osh <= d_osh;
            nblk <= d_nblk;
            nkblk <= d_nkblk;
            a_addr <= d_a;
            b_addr <= d_b;
            c_addr <= d_c;
            p_addr <= d_p;
            s_addr <= d_s;
            d_addr <= d_d;
            wbase <= d_wb;
            wlimit <= d_wl;
            crc_bad <= d_crc_bad;
            op_bad <= d_op_bad;
            fmt_bad <= d_fmt_bad;
            flag_bad <= d_flag_bad;
            zero_bad <= d_zero_bad;
            lim_bad <= d_lim_bad;
            align_bad <= d_align_bad;
            rsv_early <= rsv_bad;
            job[MLD_JR_A_LSB+:40] <= d_a;
            job[MLD_JR_B_LSB+:40] <= d_b;
            job[MLD_JR_C_LSB+:40] <= d_c;
            job[MLD_JR_P_LSB+:40] <= d_p;
            job[MLD_JR_S_LSB+:40] <= d_s;
            job[MLD_JR_D_LSB+:40] <= d_d;
            job[MLD_JR_WB_LSB+:40] <= d_wb;
            job[MLD_JR_WL_LSB+:40] <= d_wl;
            job[MLD_JR_M_LSB+:16] <= w1[15:0];
            job[MLD_JR_N_LSB+:16] <= w1[31:16];
            job[MLD_JR_K_LSB+:16] <= d_k;
            job[MLD_JR_FMTA_LSB+:2] <= d_fa;
            job[MLD_JR_FMTB_LSB+:2] <= d_fb;
            job[MLD_JR_OFMT_LSB+:3] <= d_of;
            job[MLD_JR_FLAGS_LSB+MLD_JF_IRQ] <= w0[MLD_DF_IRQ];
            job[MLD_JR_FLAGS_LSB+MLD_JF_BARRIER] <= w0[MLD_DF_BARRIER];
            job[MLD_JR_FLAGS_LSB+MLD_JF_NOCHK] <= w0[MLD_DF_NOCHK];
            job[MLD_JR_FLAGS_LSB+MLD_JF_DUMP] <= w0[MLD_DF_DUMP];
            job[MLD_JR_FLAGS_LSB+MLD_JF_RELU] <= w0[MLD_DF_RELU];
            job[MLD_JR_FLAGS_LSB+MLD_JF_CLIP] <= w0[MLD_DF_CLIP];
            job[MLD_JR_ZP_LSB+:24] <= w20[23:0];
            job[MLD_JR_COOKIE_LSB+:32] <= val_dsc[MLD_DW_COOKIE*32+:32];
            job[MLD_JR_WDOG_LSB+:32] <= val_dsc[MLD_DW_WDOG*32+:32];
            bb <= {2'd0, d_nkblk, 10'd0} << (d_fb == MLD_FMT_BF16);
            pbytes <= d_raw ? 25'd0 : {4'd0, d_nblk, 8'd0} + {5'd0, d_nblk, 7'd0};
            raw <= d_raw;
            mtlog <= MLD_MTLOG_MAX[3:0];
            wide <= 1'b1;
            fit_found <= 1'b0;
            fit_phase <= 1'b0;
            win_bad <= 1'b0;
            sts_bad <= (d_s & 40'h1F) != 40'd0;
            if (val_fetch_err) begin
              val_code <= MLD_ERR_FETCH;
              val_job[MLD_JR_STSOK] <= 1'b0;
              val_done <= 1'b1;
            end else begin
              state <= MLD_VS_FIT;
            end
          end
        end

        MLD_VS_FIT: begin
          // Size the candidate, then take it if it fits the job's half
          fit_phase <= !fit_phase;
          ab_q <= ab;
          sb_q <= sb;
          fixed_q <= fixed;
          if (fit_phase && (fit_ok || (mtlog == MLD_MTLOG_MIN[3:0] && !wide))) begin
            fit_found <= fit_ok;
            mul_step <= 3'd0;
            mul_wait <= 3'd0;
            state <= MLD_VS_MUL;
          end else if (fit_phase) begin
            if (!wide) mtlog <= mtlog - 4'd1;
            wide <= !wide;
          end
        end

        MLD_VS_MUL: begin
          // Feed one product at a time and collect it three cycles later
          mul_wait <= mul_wait + 3'd1;
          if (mul_wait == 3'd0) begin
            case (mul_step)
              3'd0: begin
                mul_x <= {11'd0, nkblk};
                mul_y <= m;
              end
              3'd1: begin
                mul_x <= {11'd0, nblk};
                mul_y <= k;
              end
              3'd2: begin
                mul_x <= {11'd0, nblk};
                mul_y <= m;
              end
              3'd3: begin
                mul_x <= NARROW_RECIP;
                mul_y <= n + DCOLS[15:0] - 16'd2;
              end
              default: begin
                mul_x <= nstripes;
                mul_y <= mtiles;
              end
            endcase
          end else if (mul_wait == 3'd3) begin
            mul_wait <= 3'd0;
            mul_step <= mul_step + 3'd1;
            case (mul_step)
              3'd0: ext_a <= {1'b0, mul_p} << (5 + esh_a);
              3'd1: ext_b <= {1'b0, mul_p} << (5 + esh_b);
              3'd2: ext_c <= {1'b0, mul_p} << (5 + osh);
              3'd3: nstripes <= {4'd0, mul_p[39:20]};
              default: begin
                ext_d  <= {1'b0, mul_p} << 12;
                region <= 3'd0;
                state  <= MLD_VS_WIN;
              end
            endcase
          end
        end

        MLD_VS_WIN: begin
          if (reg_out) win_bad <= 1'b1;
          if (reg_out && region == 3'd4) sts_bad <= 1'b1;
          region <= region + 3'd1;
          if (region == 3'd5) state <= MLD_VS_DONE;
        end

        default: begin
          val_code <= final_code;
          val_job <= job;
          val_job[MLD_JR_MTLOG_LSB+:MLD_JR_MTLOG_W] <= mtlog;
          val_job[MLD_JR_WIDE] <= wide;
          val_job[MLD_JR_STSOK] <= !crc_bad && !sts_bad;
          val_done <= 1'b1;
          state <= MLD_VS_IDLE;
        end
      endcase
    end
  end

endmodule
