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
  localparam [26:0] HALF_SIZED = HALF_BYTES[26:0];
  localparam RECIP = (1 << 20) / (DCOLS - 1) + 1;
  localparam [23:0] NARROW_RECIP = RECIP[23:0];
  localparam [15:0] OW_MAX = MLD_WIN_OW_MAX[15:0];
  localparam [8:0] MT_MAX = MLD_MT_MAX[8:0];
  localparam [41:0] HALF_WIDE = {10'd0, HALF_BYTES[31:0]};


  input clk;
  input rst_n;
  input val_start;
  input [MLD_DSC_W-1:0] val_dsc;
  input val_crc_ok;
  input val_fetch_err;
  output reg val_done;
  output reg [7:0] val_code;
  output reg [MLD_JR_W-1:0] val_job;

  reg [2:0] state;

  wire [MLD_JR_W-1:0] d_job;
  wire d_crc_bad;
  wire d_op_bad;
  wire d_fmt_bad;
  wire d_flag_bad;
  wire d_zero_bad;
  wire d_kern_bad;
  wire d_stride_bad;
  wire d_dil_bad;
  wire d_pad_bad;
  wire d_lim_bad;
  wire d_align_bad;
  wire d_rsv_bad;
  wire d_win;
  wire d_conv;
  wire d_pool;
  wire d_dump;
  wire d_res;
  wire d_raw;
  wire [1:0] d_esh_a;
  wire [1:0] d_esh_b;
  wire [1:0] d_osh;
  wire [12:0] d_nblk;
  wire [12:0] d_nkblk;
  wire [15:0] d_m;
  wire [15:0] d_n;
  wire [15:0] d_k;
  wire [15:0] d_h;
  wire [15:0] d_w;
  wire [3:0] d_sh;
  wire [3:0] d_sw;
  wire [7:0] d_span_h;
  wire [15:0] d_num_h;
  wire [15:0] d_num_w;
  wire [6:0] d_cg;
  wire [24:0] d_bb;
  wire [24:0] d_pbytes;

  mld_cmd_val_dec #(
      .SPM_KIB(SPM_KIB)
  ) u_dec (
      .val_dsc(val_dsc),
      .val_crc_ok(val_crc_ok),
      .dec_job(d_job),
      .dec_crc_bad(d_crc_bad),
      .dec_op_bad(d_op_bad),
      .dec_fmt_bad(d_fmt_bad),
      .dec_flag_bad(d_flag_bad),
      .dec_zero_bad(d_zero_bad),
      .dec_kern_bad(d_kern_bad),
      .dec_stride_bad(d_stride_bad),
      .dec_dil_bad(d_dil_bad),
      .dec_pad_bad(d_pad_bad),
      .dec_lim_bad(d_lim_bad),
      .dec_align_bad(d_align_bad),
      .dec_rsv_bad(d_rsv_bad),
      .dec_win(d_win),
      .dec_conv(d_conv),
      .dec_pool(d_pool),
      .dec_dump(d_dump),
      .dec_res(d_res),
      .dec_raw(d_raw),
      .dec_esh_a(d_esh_a),
      .dec_esh_b(d_esh_b),
      .dec_osh(d_osh),
      .dec_nblk(d_nblk),
      .dec_nkblk(d_nkblk),
      .dec_m(d_m),
      .dec_n(d_n),
      .dec_k(d_k),
      .dec_h(d_h),
      .dec_w(d_w),
      .dec_sh(d_sh),
      .dec_sw(d_sw),
      .dec_span_h(d_span_h),
      .dec_num_h(d_num_h),
      .dec_num_w(d_num_w),
      .dec_cg(d_cg),
      .dec_bb(d_bb),
      .dec_pbytes(d_pbytes)
  );

  // Decoded fields held for the whole check
  reg [15:0] m;
  reg [15:0] n;
  reg [15:0] k;
  reg dump;
  reg res;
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
  reg [39:0] r_addr;
  reg [39:0] wbase;
  reg [39:0] wlimit;
  reg crc_bad;
  reg op_bad;
  reg fmt_bad;
  reg flag_bad;
  reg zero_bad;
  reg kern_bad;
  reg stride_bad;
  reg dil_bad;
  reg pad_bad;
  reg lim_bad;
  reg align_bad;
  reg rsv_early;
  reg [MLD_JR_W-1:0] job;

  // Window job fields
  reg win;
  reg conv;
  reg pool;
  reg [15:0] ih;
  reg [15:0] iw;
  reg [3:0] sh;
  reg [3:0] sw;
  reg [7:0] span_h;
  reg [15:0] num_w;
  reg [15:0] oh;
  reg [15:0] ow;
  reg [6:0] cg;
  reg [17:0] cw;
  reg [23:0] gbytes;
  reg [8:0] rows_best;
  reg [3:0] fit_bit;
  reg [2:0] fit_wait;
  reg [8:0] cand;
  reg [8:0] cand_mt;
  reg [12:0] cand_rows;
  reg [41:0] tot_narrow;
  reg [41:0] tot_wide;
  reg [12:0] rows_keep;
  reg [1:0] div_step;
  reg div_start;
  reg [15:0] div_num;
  reg [8:0] div_den;
  wire div_done;
  wire [15:0] div_quo;
  reg [15:0] mtiles_win;
  reg [19:0] astr;
  reg [19:0] abytes;
  reg [31:0] rstep;
  reg [31:0] plane;
  wire [17:0] rowbytes = {1'b0, iw[11:0], 5'd0} << esh_a;
  wire [11:0] rows_step = rows_best * {8'd0, sh};

  mld_cmd_div u_div (
      .clk(clk),
      .rst_n(rst_n),
      .div_start(div_start),
      .div_num(div_num),
      .div_den(div_den),
      .div_done(div_done),
      .div_quo(div_quo)
  );

  // Try heights from 256 down to 8, three B and four staging buffers before two and two
  reg [3:0] mtlog;
  reg wide;
  reg fit_found;
  reg [24:0] bb;
  reg [24:0] pbytes;
  reg raw;
  wire [24:0] ab = {7'd0, nkblk, 5'd0} << (mtlog + {2'd0, esh_a});
  // Widen the shift to five bits because a 256-row tile of 4-byte output needs a shift of 16
  wire [4:0] sb_shift = {1'b0, mtlog} + 5'd6 + {3'd0, osh} + {4'd0, res};
  wire [24:0] sb = ({24'd0, 1'b1} << sb_shift) + (dump ? MLD_DUMP_BYTES : 25'd0);
  reg fit_phase;
  reg [24:0] ab_q;
  reg [24:0] sb_q;
  reg [26:0] fixed_q;
  wire [26:0] fixed = {2'd0, pbytes} + (wide ? {2'd0, bb} + {1'd0, bb, 1'b0} : {1'd0, bb, 1'b0});
  wire [26:0] fit_bytes = fixed_q + {1'd0, ab_q, 1'b0} + (wide ? {sb_q, 2'b00} : {1'd0, sb_q, 1'b0});
  wire fit_ok = fit_bytes <= HALF_SIZED;

  // Size a window candidate of R output rows
  wire [8:0] cand_next = rows_best | (9'd1 << fit_bit);
  wire [11:0] cand_step = ({3'd0, cand_next} - 12'd1) * {8'd0, sh};
  wire [12:0] cand_span = {1'b0, cand_step} + {5'd0, span_h};
  wire [12:0] cand_band = cand_span > ih[12:0] ? ih[12:0] : cand_span;
  wire [17:0] cand_pix = cand_next * ow[8:0];
  wire [4:0] win_sb_shift = 5'd6 + {3'd0, osh} + {4'd0, res};
  wire [26:0] win_sb = ({18'd0, cand_mt} << win_sb_shift) + (dump ? {2'd0, MLD_DUMP_BYTES} : 27'd0);
  wire [26:0] win_fixed_n = {2'd0, pbytes} + {1'd0, bb, 1'b0};
  // Count the gap that the planner leaves after three depthwise weight buffers
  wire [26:0] win_fixed_w = win_fixed_n + {2'd0, bb} + {21'd0, bb[5], 5'd0};
  wire cand_ok = {7'd0, cand} <= oh && cand_mt <= MT_MAX && tot_narrow <= HALF_WIDE;

  // Shared multiplier: two 12x16 halves, then their sum
  reg [23:0] mul_x;
  reg [15:0] mul_y;
  reg [27:0] mul_lo;
  reg [27:0] mul_hi;
  reg [39:0] mul_p;
  reg [3:0] mul_step;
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
  wire [15:0] mtiles = win ? mtiles_win : (mtiles_wide[15:0] | {16{mtiles_wide[16]}});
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
        reg_on   = !pool;
      end
      3'd2: begin
        reg_addr = c_addr;
        reg_ext  = ext_c;
      end
      3'd3: begin
        reg_addr = p_addr;
        reg_ext  = {16'd0, pbytes};
        reg_on   = !raw && !pool;
      end
      3'd4: begin
        reg_addr = s_addr;
        reg_ext  = 41'd32;
      end
      3'd5: begin
        reg_addr = d_addr;
        reg_ext  = ext_d;
        reg_on   = dump;
      end
      default: begin
        reg_addr = r_addr;
        reg_ext  = ext_c;
        reg_on   = res;
      end
    endcase
  end
  wire [40:0] reg_end = {1'b0, reg_addr} + reg_ext;
  wire reg_out = reg_on && (reg_addr < wbase || reg_end > {1'b0, wlimit});

  // Pick the failing code of the earliest check
  reg [7:0] final_code;
  always @(*) begin
    final_code = MLD_ERR_NONE;
    if (rsv_early) final_code = MLD_ERR_RESERVED;
    if (win_bad) final_code = MLD_ERR_WINDOW;
    if (align_bad) final_code = MLD_ERR_ALIGN;
    if (win && !fit_found) final_code = MLD_ERR_FOOTPRINT;
    if (lim_bad || (!win && !fit_found)) final_code = MLD_ERR_LIMIT;
    if (pad_bad) final_code = MLD_ERR_PADDING;
    if (dil_bad) final_code = MLD_ERR_DILATION;
    if (stride_bad) final_code = MLD_ERR_STRIDE;
    if (kern_bad) final_code = MLD_ERR_KERNEL;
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
      res <= 1'b0;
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
      r_addr <= 40'd0;
      wbase <= 40'd0;
      wlimit <= 40'd0;
      crc_bad <= 1'b0;
      op_bad <= 1'b0;
      fmt_bad <= 1'b0;
      flag_bad <= 1'b0;
      zero_bad <= 1'b0;
      kern_bad <= 1'b0;
      stride_bad <= 1'b0;
      dil_bad <= 1'b0;
      pad_bad <= 1'b0;
      lim_bad <= 1'b0;
      align_bad <= 1'b0;
      rsv_early <= 1'b0;
      job <= {MLD_JR_W{1'b0}};
      win <= 1'b0;
      conv <= 1'b0;
      pool <= 1'b0;
      ih <= 16'd0;
      iw <= 16'd0;
      sh <= 4'd0;
      sw <= 4'd0;
      span_h <= 8'd0;
      num_w <= 16'd0;
      oh <= 16'd0;
      ow <= 16'd0;
      cg <= 7'd0;
      cw <= 18'd0;
      gbytes <= 24'd0;
      rows_best <= 9'd0;
      fit_bit <= 4'd0;
      fit_wait <= 3'd0;
      cand <= 9'd0;
      cand_mt <= 9'd0;
      cand_rows <= 13'd0;
      tot_narrow <= 42'd0;
      tot_wide <= 42'd0;
      rows_keep <= 13'd0;
      div_step <= 2'd0;
      div_start <= 1'b0;
      div_num <= 16'd0;
      div_den <= 9'd0;
      mtiles_win <= 16'd0;
      astr <= 20'd0;
      abytes <= 20'd0;
      rstep <= 32'd0;
      plane <= 32'd0;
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
      mul_step <= 4'd0;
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
      val_done  <= 1'b0;
      div_start <= 1'b0;
      case (state)
        MLD_VS_IDLE: begin
          if (val_start) begin
            // Latch the decoded fields and the checks that need no arithmetic
            m <= d_m;
            n <= d_n;
            k <= d_k;
            dump <= d_dump;
            res <= d_res;
            esh_a <= d_esh_a;
            esh_b <= d_esh_b;
            osh <= d_osh;
            nblk <= d_nblk;
            nkblk <= d_nkblk;
            a_addr <= d_job[MLD_JR_A_LSB+:40];
            b_addr <= d_job[MLD_JR_B_LSB+:40];
            c_addr <= d_job[MLD_JR_C_LSB+:40];
            p_addr <= d_job[MLD_JR_P_LSB+:40];
            s_addr <= d_job[MLD_JR_S_LSB+:40];
            d_addr <= d_job[MLD_JR_D_LSB+:40];
            r_addr <= d_job[MLD_JR_R_LSB+:40];
            wbase <= d_job[MLD_JR_WB_LSB+:40];
            wlimit <= d_job[MLD_JR_WL_LSB+:40];
            crc_bad <= d_crc_bad;
            op_bad <= d_op_bad;
            fmt_bad <= d_fmt_bad;
            flag_bad <= d_flag_bad;
            zero_bad <= d_zero_bad;
            kern_bad <= d_kern_bad;
            stride_bad <= d_stride_bad;
            dil_bad <= d_dil_bad;
            pad_bad <= d_pad_bad;
            lim_bad <= d_lim_bad;
            align_bad <= d_align_bad;
            rsv_early <= d_rsv_bad;
            win <= d_win;
            conv <= d_conv;
            pool <= d_pool;
            ih <= d_h;
            iw <= d_w;
            sh <= d_sh;
            sw <= d_sw;
            span_h <= d_span_h;
            num_w <= d_num_w;
            cg <= d_cg;
            job <= d_job;
            bb <= d_bb;
            pbytes <= d_pbytes;
            raw <= d_raw;
            mtlog <= MLD_MTLOG_MAX[3:0];
            wide <= 1'b1;
            fit_found <= 1'b0;
            fit_phase <= 1'b0;
            win_bad <= 1'b0;
            sts_bad <= d_job[MLD_JR_S_LSB+:5] != 5'd0;
            if (val_fetch_err) begin
              val_code <= MLD_ERR_FETCH;
              val_job[MLD_JR_STSOK] <= 1'b0;
              val_done <= 1'b1;
            end else if (d_win) begin
              div_step <= 2'd0;
              div_start <= 1'b1;
              div_num <= d_num_h;
              div_den <= {5'd0, d_sh};
              state <= MLD_VS_DIV;
            end else begin
              state <= MLD_VS_FIT;
            end
          end
        end

        MLD_VS_DIV: begin
          // Output height, output width, then M-tiles of a window job
          if (div_done) begin
            div_step <= div_step + 2'd1;
            case (div_step)
              2'd0: begin
                oh <= div_quo + 16'd1;
                div_start <= 1'b1;
                div_num <= num_w;
                div_den <= {5'd0, sw};
              end
              2'd1: begin
                ow <= div_quo + 16'd1;
                mul_step <= 4'd5;
                mul_wait <= 3'd0;
                state <= MLD_VS_MUL;
              end
              default: begin
                mtiles_win <= div_quo;
                mul_step <= 4'd3;
                mul_wait <= 3'd0;
                state <= MLD_VS_MUL;
              end
            endcase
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
            mul_step <= 4'd0;
            mul_wait <= 3'd0;
            state <= MLD_VS_MUL;
          end else if (fit_phase) begin
            if (!wide) mtlog <= mtlog - 4'd1;
            wide <= !wide;
          end
        end

        MLD_VS_WFIT: begin
          // Search the tallest band bit by bit; the fit only shrinks as R grows
          fit_wait <= fit_wait + 3'd1;
          case (fit_wait)
            3'd0: begin
              cand <= cand_next;
              cand_mt <= cand_pix > {9'd0, MT_MAX} ? 9'h1FF : cand_pix[8:0];
              cand_rows <= cand_band;
              mul_x <= gbytes;
              mul_y <= {3'd0, cand_band};
            end
            3'd3: begin
              tot_narrow <= {15'd0, win_fixed_n} + {1'd0, mul_p, 1'b0} + {14'd0, win_sb, 1'b0};
              tot_wide   <= {15'd0, win_fixed_w} + {1'd0, mul_p, 1'b0} + {13'd0, win_sb, 2'b00};
            end
            3'd4: begin
              fit_wait <= 3'd0;
              if (cand_ok) begin
                rows_best <= cand;
                rows_keep <= cand_rows;
                wide <= tot_wide <= HALF_WIDE;
                fit_found <= 1'b1;
              end
              if (fit_bit == 4'd0) begin
                if (cand_ok || fit_found) begin
                  mul_step <= 4'd10;
                  mul_wait <= 3'd0;
                  state <= MLD_VS_MUL;
                end else begin
                  region <= 3'd0;
                  state  <= MLD_VS_WIN;
                end
              end else begin
                fit_bit <= fit_bit - 4'd1;
              end
            end
            default: ;
          endcase
        end

        MLD_VS_MUL: begin
          // Feed one product at a time and collect it three cycles later
          mul_wait <= mul_wait + 3'd1;
          if (mul_wait == 3'd0) begin
            case (mul_step)
              4'd0: begin
                mul_x <= {11'd0, nkblk};
                mul_y <= m;
              end
              4'd1: begin
                mul_x <= {11'd0, nblk};
                mul_y <= k;
              end
              4'd2: begin
                mul_x <= {11'd0, nblk};
                mul_y <= m;
              end
              4'd3: begin
                mul_x <= NARROW_RECIP;
                mul_y <= n + DCOLS[15:0] - 16'd2;
              end
              4'd4: begin
                mul_x <= nstripes;
                mul_y <= mtiles;
              end
              4'd5: begin
                mul_x <= {8'd0, oh};
                mul_y <= ow;
              end
              4'd6: begin
                mul_x <= {17'd0, cg};
                mul_y <= iw;
              end
              4'd7: begin
                mul_x <= conv ? {11'd0, nblk} : {17'd0, cg};
                mul_y <= k;
              end
              4'd8: begin
                mul_x <= {11'd0, nblk};
                mul_y <= m;
              end
              4'd9: begin
                mul_x <= {6'd0, cw};
                mul_y <= ih;
              end
              4'd10: begin
                mul_x <= {6'd0, rowbytes};
                mul_y <= {3'd0, rows_keep};
              end
              4'd11: begin
                mul_x <= {6'd0, rowbytes};
                mul_y <= {4'd0, rows_step};
              end
              4'd12: begin
                mul_x <= {6'd0, rowbytes};
                mul_y <= ih;
              end
              default: begin
                mul_x <= {4'd0, astr};
                mul_y <= conv ? {9'd0, cg} : 16'd1;
              end
            endcase
          end else if (mul_wait == 3'd3) begin
            mul_wait <= 3'd0;
            mul_step <= mul_step + 4'd1;
            case (mul_step)
              4'd0:  ext_a <= {1'b0, mul_p} << (5 + esh_a);
              4'd1:  ext_b <= {1'b0, mul_p} << (5 + esh_b);
              4'd2:  ext_c <= {1'b0, mul_p} << (5 + osh);
              4'd3:  nstripes <= {4'd0, mul_p[39:20]};
              4'd4: begin
                ext_d  <= {1'b0, mul_p} << 12;
                region <= 3'd0;
                state  <= MLD_VS_WIN;
              end
              4'd5: begin
                m <= mul_p[15:0];
                job[MLD_JR_M_LSB+:16] <= mul_p[15:0];
                if (ow > OW_MAX || mul_p[39:16] != 24'd0) lim_bad <= 1'b1;
              end
              4'd6:  cw <= mul_p[17:0];
              4'd7:  ext_b <= {1'b0, mul_p} << (5 + esh_b);
              4'd8:  ext_c <= {1'b0, mul_p} << (5 + osh);
              4'd10: astr <= mul_p[19:0];
              4'd11: rstep <= mul_p[31:0];
              4'd12: plane <= mul_p[31:0];
              4'd13: begin
                abytes <= mul_p[19:0];
                if (conv && dump) begin
                  div_step <= 2'd2;
                  div_start <= 1'b1;
                  div_num <= oh + {7'd0, rows_best} - 16'd1;
                  div_den <= rows_best;
                  state <= MLD_VS_DIV;
                end else begin
                  region <= 3'd0;
                  state  <= MLD_VS_WIN;
                end
              end
              default: begin
                ext_a <= {1'b0, mul_p} << (5 + esh_a);
                gbytes <= conv ? ({6'd0, cw} << (5 + esh_a)) : ({12'd0, iw[11:0]} << (5 + esh_a));
                rows_best <= 9'd0;
                fit_bit <= 4'd8;
                fit_wait <= 3'd0;
                fit_found <= 1'b0;
                wide <= 1'b0;
                state <= MLD_VS_WFIT;
              end
            endcase
          end
        end

        MLD_VS_WIN: begin
          if (reg_out) win_bad <= 1'b1;
          if (reg_out && region == 3'd4) sts_bad <= 1'b1;
          region <= region + 3'd1;
          if (region == 3'd6) state <= MLD_VS_DONE;
        end

        default: begin
          val_code <= final_code;
          val_job <= job;
          val_job[MLD_JR_MTLOG_LSB+:MLD_JR_MTLOG_W] <= mtlog;
          val_job[MLD_JR_WIDE] <= wide;
          val_job[MLD_JR_STSOK] <= !crc_bad && !sts_bad;
          // Leave the window fields of a GEMM job at zero
          if (win) begin
            val_job[MLD_JR_OW_LSB+:MLD_JR_OW_W] <= ow[8:0];
            val_job[MLD_JR_OH_LSB+:MLD_JR_OH_W] <= oh;
            val_job[MLD_JR_TR_LSB+:MLD_JR_TR_W] <= rows_best;
            val_job[MLD_JR_BROWS_LSB+:MLD_JR_BROWS_W] <= rows_keep;
            val_job[MLD_JR_ROWB_LSB+:MLD_JR_ROWB_W] <= {1'b0, rowbytes};
            val_job[MLD_JR_ASTR_LSB+:20] <= astr;
            val_job[MLD_JR_ABYTES_LSB+:20] <= abytes;
            val_job[MLD_JR_RSTEP_LSB+:32] <= rstep;
            val_job[MLD_JR_PLANE_LSB+:32] <= plane;
          end
          val_done <= 1'b1;
          state <= MLD_VS_IDLE;
        end
      endcase
    end
  end

endmodule
