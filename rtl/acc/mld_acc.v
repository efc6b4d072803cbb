// Pass accumulator

module mld_acc (
    clk,
    rst_n,
    rcv_iss_valid,
    feed_iss_ready,
    rcv_iss_slot,
    rcv_iss_lane,
    rcv_iss_job,
    pea_res_valid,
    pea_res_tag,
    pea_res_data,
    acc_fin_valid,
    acc_fin_tag,
    acc_fin_data,
    acc_fin_dbe,
    acc_out_valid,
    acc_out_tag,
    acc_out_data,
    acc_ecc_corr,
    acc_ecc_corr_tag,
    acc_fin_valid_dup,
    acc_out_valid_dup
);
  // The row count is fixed by the row tag, so ROWS only keeps the header uniform
  /* verilator lint_off UNUSEDPARAM */
  parameter ROWS = 32;
  /* verilator lint_on UNUSEDPARAM */
  parameter DCOLS = 32;

  // The includes hold constants for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "mld_defs.vh"
  `include "mld_acc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PCOLS = DCOLS + 3;
  localparam DATA_W = PCOLS * MLD_ACC_WORD_W;
  localparam CORR_W = $clog2(PCOLS + 1);
  localparam ENTRY_W = PCOLS + DATA_W + MLD_RT_ROW_W;

  input clk;
  input rst_n;
  input rcv_iss_valid;
  input feed_iss_ready;
  input [MLD_SLOT_W-1:0] rcv_iss_slot;
  input [DCOLS*MLD_SEL_W-1:0] rcv_iss_lane;
  input rcv_iss_job;
  input pea_res_valid;
  input [MLD_RT_W-1:0] pea_res_tag;
  input [DATA_W-1:0] pea_res_data;
  output acc_fin_valid;
  output [MLD_RT_W-1:0] acc_fin_tag;
  output [DATA_W-1:0] acc_fin_data;
  output [PCOLS-1:0] acc_fin_dbe;
  output acc_out_valid;
  output [MLD_RT_W-1:0] acc_out_tag;
  output [DCOLS*MLD_ACC_WORD_W-1:0] acc_out_data;
  output [CORR_W-1:0] acc_ecc_corr;
  output acc_ecc_corr_tag;
  output acc_fin_valid_dup;
  output acc_out_valid_dup;
  genvar lane;
  genvar bank;

  // Output lane map and job tag per slot
  reg [DCOLS*MLD_SEL_W-1:0] lane_map_q[0:MLD_SLOTS-1];
  reg [MLD_SLOTS-1:0] slot_job_q;

  always @(posedge clk or negedge rst_n) begin : lane_map
    integer slot_index;
    if (!rst_n) begin
      for (slot_index = 0; slot_index < MLD_SLOTS; slot_index = slot_index + 1) begin
        lane_map_q[slot_index] <= {(DCOLS * MLD_SEL_W) {1'b0}};
      end
      slot_job_q <= {MLD_SLOTS{1'b0}};
    end else if (rcv_iss_valid && feed_iss_ready) begin
      lane_map_q[rcv_iss_slot] <= rcv_iss_lane;
      slot_job_q[rcv_iss_slot] <= rcv_iss_job;
    end
  end

  // Stage registers
  reg valid_p0, valid_p1, valid_p2, valid_p3, valid_p4;
  reg [MLD_RT_W-1:0] tag_p0, tag_p1, tag_p2, tag_p3, tag_p4;
  reg [DATA_W-1:0] new_p0, new_p1, new_p2, new_p3, new_p4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p0 <= 1'b0;
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
      valid_p4 <= 1'b0;
      tag_p0   <= {MLD_RT_W{1'b0}};
      tag_p1   <= {MLD_RT_W{1'b0}};
      tag_p2   <= {MLD_RT_W{1'b0}};
      tag_p3   <= {MLD_RT_W{1'b0}};
      tag_p4   <= {MLD_RT_W{1'b0}};
    end else begin
      valid_p0 <= pea_res_valid;
      valid_p1 <= valid_p0;
      valid_p2 <= valid_p1;
      valid_p3 <= valid_p2;
      valid_p4 <= valid_p3;
      tag_p0   <= pea_res_tag;
      tag_p1   <= tag_p0;
      tag_p2   <= tag_p1;
      tag_p3   <= tag_p2;
      tag_p4   <= tag_p3;
    end
  end

  always @(posedge clk) begin
    new_p0 <= pea_res_data;
    new_p1 <= new_p0;
    new_p2 <= new_p1;
    new_p3 <= new_p2;
    new_p4 <= new_p3;
  end

  // Decode row tags
  wire [MLD_RT_ROW_W-1:0] row_p0 = tag_p0[MLD_RT_ROW_LSB+:MLD_RT_ROW_W];
  wire [MLD_RT_ROW_W-1:0] row_p1 = tag_p1[MLD_RT_ROW_LSB+:MLD_RT_ROW_W];
  wire [MLD_RT_ROW_W-1:0] row_p2 = tag_p2[MLD_RT_ROW_LSB+:MLD_RT_ROW_W];
  wire [MLD_RT_ROW_W-1:0] row_p4 = tag_p4[MLD_RT_ROW_LSB+:MLD_RT_ROW_W];
  wire read_p1 = valid_p1 && !tag_p1[MLD_RT_FIRST];
  wire read_p2 = valid_p2 && !tag_p2[MLD_RT_FIRST];
  wire write_p4 = valid_p4 && !tag_p4[MLD_RT_LAST];

  // Result of stage 4
  wire [DATA_W-1:0] sum_p4;
  reg [PCOLS-1:0] dbe_p4;
  wire [DATA_W-1:0] result_p4;

  // Write queues, one per bank
  wire [MLD_ACC_BANKS-1:0] queue_push;
  wire [MLD_ACC_BANKS-1:0] queue_pop;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MLD_ACC_BANKS-1:0] queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ENTRY_W-1:0] queue_head[0:MLD_ACC_BANKS-1];
  wire [MLD_ACC_WQ_DEPTH*ENTRY_W-1:0] queue_entries[0:MLD_ACC_BANKS-1];
  wire [MLD_ACC_WQ_DEPTH-1:0] queue_valid[0:MLD_ACC_BANKS-1];
  // Writes leave from stage 5, an odd distance from the read in stage 0, so consecutive
  // rows never meet on one bank
  reg valid_p5;
  reg [MLD_RT_W-1:0] tag_p5;
  reg [DATA_W-1:0] result_p5;
  reg [PCOLS-1:0] dbe_p5;
  wire [MLD_RT_ROW_W-1:0] row_p5 = tag_p5[MLD_RT_ROW_LSB+:MLD_RT_ROW_W];
  wire write_p5 = valid_p5 && !tag_p5[MLD_RT_LAST];
  wire [ENTRY_W-1:0] entry_p5 = {dbe_p5, result_p5, row_p5};

  // Decode the bank of a read from the incoming tag, so the tag register does not drive the
  // bank ports and both write queues
  wire read_in = pea_res_valid && !pea_res_tag[MLD_RT_FIRST];
  wire read_in_bank = pea_res_tag[MLD_RT_ROW_LSB];
  reg read_bank0_p0;
  reg read_bank1_p0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bank0_p0 <= 1'b0;
      read_bank1_p0 <= 1'b0;
    end else begin
      read_bank0_p0 <= read_in && !read_in_bank;
      read_bank1_p0 <= read_in && read_in_bank;
    end
  end

  // Bank port use: a read wins, then the queue head, then a direct write
  wire [MLD_ACC_BANKS-1:0] bank_read;
  wire [MLD_ACC_BANKS-1:0] bank_write;
  wire [MLD_ACC_BANKS-1:0] write_direct;
  wire [MLD_ACC_BANKS-1:0] write_p5_bank;
  wire [MLD_ACC_BANK_AW-1:0] bank_addr[0:MLD_ACC_BANKS-1];
  wire [DATA_W-1:0] bank_wdata[0:MLD_ACC_BANKS-1];
  wire [PCOLS-1:0] bank_wpoison[0:MLD_ACC_BANKS-1];

  generate
    for (bank = 0; bank < MLD_ACC_BANKS; bank = bank + 1) begin : g_port
      wire queue_busy = |queue_valid[bank];

      // Row bit 0 selects the bank and is not part of the address
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ENTRY_W-1:0] write_entry = queue_busy ? queue_head[bank] : entry_p5;
      /* verilator lint_on UNUSEDSIGNAL */

      assign bank_read[bank] = (bank == 0) ? read_bank0_p0 : read_bank1_p0;
      assign write_p5_bank[bank] = write_p5 && (row_p5[0] == bank[0]);
      assign queue_pop[bank] = !bank_read[bank] && queue_busy;
      assign write_direct[bank] = !bank_read[bank] && !queue_busy && write_p5_bank[bank];
      assign queue_push[bank] = write_p5_bank[bank] && (bank_read[bank] || queue_busy);
      assign bank_write[bank] = queue_pop[bank] || write_direct[bank];
      assign bank_addr[bank] = bank_read[bank] ? row_p0[MLD_RT_ROW_W-1:1] :
          write_entry[MLD_RT_ROW_W-1:1];
      assign bank_wdata[bank] = write_entry[MLD_RT_ROW_W+:DATA_W];
      assign bank_wpoison[bank] = write_entry[MLD_RT_ROW_W+DATA_W+:PCOLS];

      mld_acc_wq #(
          .WIDTH(ENTRY_W),
          .DEPTH(MLD_ACC_WQ_DEPTH)
      ) u_wq (
          .clk         (clk),
          .rst_n       (rst_n),
          .wq_push     (queue_push[bank]),
          .wq_push_data(entry_p5),
          .wq_pop      (queue_pop[bank]),
          .wq_head     (queue_head[bank]),
          .wq_entries  (queue_entries[bank]),
          .wq_valid    (queue_valid[bank]),
          .wq_full     (queue_full[bank])
      );
    end
  endgenerate

  // Lane RAMs and decoders
  wire [DATA_W-1:0] ram_data_p1;
  wire [PCOLS-1:0] ram_corrected_p1;
  wire [PCOLS-1:0] ram_uncorrectable_p1;

  // Keep every lane of a bank in one wide RAM, because a row is always written whole
  wire [PCOLS*MLD_ACC_CODE_W-1:0] bank_rcode[0:MLD_ACC_BANKS-1];

  generate
    for (bank = 0; bank < MLD_ACC_BANKS; bank = bank + 1) begin : g_bank
      wire [PCOLS*MLD_ACC_CODE_W-1:0] wcode;

      for (lane = 0; lane < PCOLS; lane = lane + 1) begin : g_lane
        wire [MLD_ACC_CODE_W-1:0] code;

        mld_secded_enc u_enc (
            .data(bank_wdata[bank][lane*MLD_ACC_WORD_W+:MLD_ACC_WORD_W]),
            .code(code)
        );

        assign wcode[lane*MLD_ACC_CODE_W+:MLD_ACC_CODE_W] = code ^ {
          (bank_wpoison[bank][lane] ? MLD_ACC_POISON : 7'd0), 32'd0
        };
      end

      mld_ram_sp #(
          .WIDTH(PCOLS * MLD_ACC_CODE_W),
          .DEPTH(MLD_ACC_BANK_DEPTH)
      ) u_ram (
          .clk  (clk),
          .ce   (bank_read[bank] || bank_write[bank]),
          .we   (bank_write[bank]),
          .addr (bank_addr[bank]),
          .wdata(wcode),
          .rdata(bank_rcode[bank])
      );
    end

    for (lane = 0; lane < PCOLS; lane = lane + 1) begin : g_lane
      // Give every lane its own bank select
      (* keep = "true" *) reg bank_p1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_p1 <= 1'b0;
        end else begin
          bank_p1 <= row_p0[0];
        end
      end

      mld_secded_dec u_dec (
          .code         (bank_rcode[bank_p1][lane*MLD_ACC_CODE_W+:MLD_ACC_CODE_W]),
          .data         (ram_data_p1[lane*MLD_ACC_WORD_W+:MLD_ACC_WORD_W]),
          .corrected    (ram_corrected_p1[lane]),
          .uncorrectable(ram_uncorrectable_p1[lane])
      );
    end
  endgenerate

  // Find a pending write of the row being read. Both banks are searched with the whole row,
  // because a queue holds rows of its own bank only and a bank select would fan out widely.
  reg fwd_hit_p0;
  reg [DATA_W-1:0] fwd_data_p0;
  reg [PCOLS-1:0] fwd_dbe_p0;
  reg [ENTRY_W-1:0] probe;

  always @(*) begin : forward_search
    integer entry_index;
    integer bank_index;
    fwd_hit_p0  = 1'b0;
    fwd_data_p0 = {DATA_W{1'b0}};
    fwd_dbe_p0  = {PCOLS{1'b0}};
    for (entry_index = 0; entry_index < MLD_ACC_WQ_DEPTH; entry_index = entry_index + 1) begin
      for (bank_index = 0; bank_index < MLD_ACC_BANKS; bank_index = bank_index + 1) begin
        probe = queue_entries[bank_index][entry_index*ENTRY_W+:ENTRY_W];
        if (queue_valid[bank_index][entry_index] && (probe[MLD_RT_ROW_W-1:0] == row_p0)) begin
          fwd_hit_p0  = 1'b1;
          fwd_data_p0 = probe[MLD_RT_ROW_W+:DATA_W];
          fwd_dbe_p0  = probe[MLD_RT_ROW_W+DATA_W+:PCOLS];
        end
      end
    end
    if (write_p5 && (row_p5 == row_p0)) begin
      fwd_hit_p0  = 1'b1;
      fwd_data_p0 = result_p5;
      fwd_dbe_p0  = dbe_p5;
    end
    if (write_p4 && (row_p4 == row_p0)) begin
      fwd_hit_p0  = 1'b1;
      fwd_data_p0 = result_p4;
      fwd_dbe_p0  = dbe_p4;
    end
  end

  reg fwd_hit_p1;
  reg [DATA_W-1:0] fwd_data_p1;
  reg [PCOLS-1:0] fwd_dbe_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_hit_p1 <= 1'b0;
    end else begin
      fwd_hit_p1 <= fwd_hit_p0;
    end
  end

  always @(posedge clk) begin
    fwd_data_p1 <= fwd_data_p0;
    fwd_dbe_p1  <= fwd_dbe_p0;
  end

  // Find a row written back by stage 4 one cycle ahead
  wire write_p2 = valid_p2 && !tag_p2[MLD_RT_LAST];
  wire [MLD_RT_ROW_W-1:0] row_p3 = tag_p3[MLD_RT_ROW_LSB+:MLD_RT_ROW_W];
  wire write_p3 = valid_p3 && !tag_p3[MLD_RT_LAST];
  wire hit_early = write_p3 && (row_p3 == row_p0);
  reg hit_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_p1 <= 1'b0;
    end else begin
      hit_p1 <= hit_early;
    end
  end

  // Decide the late forward a cycle early, so the adder loop sees only registered selects
  wire hit_next = write_p3 && (row_p3 == row_p1);
  wire take_new_next = hit_next && tag_p3[MLD_RT_FIRST];
  reg take_sum_p2, take_new_p2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_sum_p2 <= 1'b0;
      take_new_p2 <= 1'b0;
    end else begin
      take_sum_p2 <= hit_next && !tag_p3[MLD_RT_FIRST];
      take_new_p2 <= take_new_next;
    end
  end

  // Pick the newest value of the row in stage 1
  wire use_ram_p1 = read_p1 && !fwd_hit_p1 && !hit_p1;
  wire [PCOLS-1:0] old_dbe_p1 = hit_p1 ? dbe_p4 : (fwd_hit_p1 ? fwd_dbe_p1 : ram_uncorrectable_p1);
  wire [DATA_W-1:0] operand_p2;

  // Count corrected lane words
  reg [CORR_W-1:0] corr_count_p1;
  always @(*) begin : correction_count
    integer lane_index;
    corr_count_p1 = {CORR_W{1'b0}};
    for (lane_index = 0; lane_index < PCOLS; lane_index = lane_index + 1) begin
      corr_count_p1 = corr_count_p1 + {{(CORR_W - 1) {1'b0}}, ram_corrected_p1[lane_index]};
    end
  end

  reg [PCOLS-1:0] dbe_p3;

  // Take the unsummed row of a first pass into the stage 2 register, so only the sum is
  // forwarded into the adder. A forward in stage 2 always carries the dbe bits of stage 3.
  reg [PCOLS-1:0] operand_dbe_q;

  always @(posedge clk) begin
    if (hit_next) begin
      operand_dbe_q <= dbe_p3;
    end else begin
      operand_dbe_q <= read_p1 ? old_dbe_p1 : {PCOLS{1'b0}};
    end
  end

  wire [PCOLS-1:0] operand_dbe_p2 = operand_dbe_q;
  wire hit_p2 = take_sum_p2 || take_new_p2;

  // Count corrections only of words that were used, because a row overtaken by a later
  // forward may still hold a word that was never written
  reg use_ram_p2;
  reg [CORR_W-1:0] corr_count_p2;
  reg [CORR_W-1:0] corr_count_q;
  reg corr_job_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_ram_p2 <= 1'b0;
      corr_count_p2 <= {CORR_W{1'b0}};
      corr_count_q <= {CORR_W{1'b0}};
      corr_job_q <= 1'b0;
    end else begin
      use_ram_p2 <= use_ram_p1;
      corr_count_p2 <= corr_count_p1;
      corr_count_q <= (use_ram_p2 && !hit_p2) ? corr_count_p2 : {CORR_W{1'b0}};
      corr_job_q <= slot_job_q[tag_p2[MLD_RT_SLOT_LSB+:MLD_SLOT_W]];
    end
  end

  // Select and add per lane, each lane with its own copies of the selects. The copies are
  // kept apart because one select of about 1,100 loads costs a buffer tree in the adder loop.
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PCOLS-1:0] copy_take_sum;
  wire [PCOLS-1:0] copy_hit;
  wire [PCOLS-1:0] copy_fwd;
  wire [PCOLS-1:0] copy_first;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (lane = 0; lane < PCOLS; lane = lane + 1) begin : g_add
      localparam AT = lane * MLD_ACC_WORD_W;
      (* keep = "true" *) reg hit_lane_p1;
      (* keep = "true" *) reg fwd_lane_p1;
      (* keep = "true" *) reg take_new_lane_p1;
      (* keep = "true" *) reg take_sum_lane_p2;
      (* keep = "true" *) reg first_lane_p4;
      reg [MLD_ACC_WORD_W-1:0] old_lane_p2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hit_lane_p1 <= 1'b0;
          fwd_lane_p1 <= 1'b0;
          take_new_lane_p1 <= 1'b0;
          take_sum_lane_p2 <= 1'b0;
          first_lane_p4 <= 1'b0;
        end else begin
          hit_lane_p1 <= hit_early;
          fwd_lane_p1 <= fwd_hit_p0;
          take_new_lane_p1 <= write_p2 && (row_p2 == row_p0) && tag_p2[MLD_RT_FIRST];
          take_sum_lane_p2 <= hit_next && !tag_p3[MLD_RT_FIRST];
          first_lane_p4 <= tag_p3[MLD_RT_FIRST];
        end
      end

      // Newest value of the row, or the first-pass row forwarded from stage 3
      always @(posedge clk) begin
        if (take_new_lane_p1) begin
          old_lane_p2 <= new_p3[AT+:MLD_ACC_WORD_W];
        end else if (hit_lane_p1) begin
          old_lane_p2 <= result_p4[AT+:MLD_ACC_WORD_W];
        end else if (fwd_lane_p1) begin
          old_lane_p2 <= fwd_data_p1[AT+:MLD_ACC_WORD_W];
        end else begin
          old_lane_p2 <= ram_data_p1[AT+:MLD_ACC_WORD_W];
        end
      end

      assign copy_take_sum[lane] = take_sum_lane_p2;
      assign copy_hit[lane] = hit_lane_p1;
      assign copy_fwd[lane] = fwd_lane_p1;
      assign copy_first[lane] = first_lane_p4;
      assign operand_p2[AT+:MLD_ACC_WORD_W] = take_sum_lane_p2 ? sum_p4[AT+:MLD_ACC_WORD_W] :
          old_lane_p2;

      mld_acc_fadd u_fadd (
          .clk     (clk),
          .fadd_int(tag_p2[MLD_RT_INTM]),
          .fadd_a  (operand_p2[AT+:MLD_ACC_WORD_W]),
          .fadd_b  (new_p2[AT+:MLD_ACC_WORD_W]),
          .fadd_sum(sum_p4[AT+:MLD_ACC_WORD_W])
      );

      assign result_p4[AT+:MLD_ACC_WORD_W] = first_lane_p4 ? new_p4[AT+:MLD_ACC_WORD_W] :
          sum_p4[AT+:MLD_ACC_WORD_W];
    end
  endgenerate

  always @(posedge clk) begin
    dbe_p3 <= read_p2 ? operand_dbe_p2 : {PCOLS{1'b0}};
    dbe_p4 <= dbe_p3;
  end

  // Remap data lanes for the post-processor
  wire [MLD_SLOT_W-1:0] slot_p4 = tag_p4[MLD_RT_SLOT_LSB+:MLD_SLOT_W];
  wire [DCOLS*MLD_SEL_W-1:0] lane_map_p4 = lane_map_q[slot_p4];
  reg [DCOLS*MLD_ACC_WORD_W-1:0] remap_p4;

  always @(*) begin : output_remap
    integer lane_index;
    for (lane_index = 0; lane_index < DCOLS; lane_index = lane_index + 1) begin
      case (lane_map_p4[lane_index*MLD_SEL_W+:MLD_SEL_W])
        2'd1:
        remap_p4[lane_index*MLD_ACC_WORD_W+:MLD_ACC_WORD_W] =
            result_p4[(lane_index+1)*MLD_ACC_WORD_W+:MLD_ACC_WORD_W];
        2'd2:
        remap_p4[lane_index*MLD_ACC_WORD_W+:MLD_ACC_WORD_W] =
            result_p4[(lane_index+2)*MLD_ACC_WORD_W+:MLD_ACC_WORD_W];
        default:
        remap_p4[lane_index*MLD_ACC_WORD_W+:MLD_ACC_WORD_W] =
            result_p4[lane_index*MLD_ACC_WORD_W+:MLD_ACC_WORD_W];
      endcase
    end
  end

  // Output registers
  wire finish_p4 = valid_p4 && tag_p4[MLD_RT_LAST];
  wire out_p4 = finish_p4 && (tag_p4[MLD_RT_KIND_LSB+:MLD_RK_W] == MLD_RK_DATA);
  reg fin_valid_q;
  reg out_valid_q;
  reg [DCOLS*MLD_ACC_WORD_W-1:0] out_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p5 <= 1'b0;
      tag_p5 <= {MLD_RT_W{1'b0}};
      fin_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      valid_p5 <= valid_p4;
      tag_p5 <= tag_p4;
      fin_valid_q <= finish_p4;
      out_valid_q <= out_p4;
    end
  end

  always @(posedge clk) begin
    result_p5 <= result_p4;
    dbe_p5 <= dbe_p4;
    out_data_q <= remap_p4;
  end

  assign acc_fin_valid = fin_valid_q;
  assign acc_fin_tag = tag_p5;
  assign acc_fin_data = result_p5;
  assign acc_fin_dbe = dbe_p5;
  assign acc_out_valid = out_valid_q;
  assign acc_out_tag = tag_p5;
  assign acc_out_data = out_data_q;
  assign acc_ecc_corr = corr_count_q;
  assign acc_ecc_corr_tag = corr_job_q;

  // Duplicate output valids for mld_saf
  // Keep the duplicate inverted, because synthesis merges two flops with the same input and reset.
  (* keep *)
  reg fin_valid_dup_n_q;
  (* keep *)
  reg out_valid_dup_n_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_valid_dup_n_q <= 1'b1;
      out_valid_dup_n_q <= 1'b1;
    end else begin
      fin_valid_dup_n_q <= !(valid_p4 && tag_p4[MLD_RT_LAST]);
      out_valid_dup_n_q <= !(valid_p4 && tag_p4[MLD_RT_LAST] &&
          (tag_p4[MLD_RT_KIND_LSB+:MLD_RK_W] == MLD_RK_DATA));
    end
  end

  assign acc_fin_valid_dup = !fin_valid_dup_n_q;
  assign acc_out_valid_dup = !out_valid_dup_n_q;

endmodule
