// Testbench types and helpers
package mld_tb_pkg;

  // Register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_BUILD = 12'h008;
  localparam logic [11:0] REG_BUILD2 = 12'h00C;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam logic [11:0] REG_RING_BASE_LO = 12'h020;
  localparam logic [11:0] REG_RING_BASE_HI = 12'h024;
  localparam logic [11:0] REG_RING_SIZE = 12'h028;
  localparam logic [11:0] REG_RING_HEAD = 12'h02C;
  localparam logic [11:0] REG_RING_TAIL = 12'h030;
  localparam logic [11:0] REG_DOORBELL = 12'h034;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h040;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h044;
  localparam logic [11:0] REG_ERR_CODE = 12'h050;
  localparam logic [11:0] REG_ERR_ADDR_LO = 12'h054;
  localparam logic [11:0] REG_ERR_ADDR_HI = 12'h058;
  localparam logic [11:0] REG_ERR_INDEX = 12'h05C;
  localparam logic [11:0] REG_FAULT_MAP_LO = 12'h060;
  localparam logic [11:0] REG_FAULT_MAP_HI = 12'h064;
  localparam logic [11:0] REG_KAPPA = 12'h070;
  localparam logic [11:0] REG_NTERM = 12'h074;
  localparam logic [11:0] REG_CNT_TILES = 12'h080;
  localparam logic [11:0] REG_CNT_RETRIES = 12'h084;
  localparam logic [11:0] REG_CNT_TRANSIENT = 12'h088;
  localparam logic [11:0] REG_CNT_REPAIRS = 12'h08C;
  localparam logic [11:0] REG_CNT_DATAEXC = 12'h090;
  localparam logic [11:0] REG_CNT_ECC = 12'h094;
  localparam logic [11:0] REG_WDOG_DEFAULT = 12'h0A0;
  localparam logic [11:0] REG_SCRUB_ADDR = 12'h09C;
  localparam logic [11:0] REG_SAF_CAUSE = 12'h0B0;
  localparam logic [11:0] REG_SAF_CAUSE_HI = 12'h0B4;

  localparam int IRQ_DONE = 0;
  localparam int IRQ_ERROR = 1;
  localparam int IRQ_FATAL = 2;
  localparam int IRQ_NONFATAL = 3;

  // Formats and codes
  localparam int FMT_INT8 = 0;
  localparam int FMT_E4M3 = 1;
  localparam int FMT_E5M2 = 2;
  localparam int FMT_BF16 = 3;
  localparam int OFMT_INT8 = 0;
  localparam int OFMT_E4M3 = 1;
  localparam int OFMT_E5M2 = 2;
  localparam int OFMT_BF16 = 3;
  localparam int OFMT_INT32 = 4;
  localparam int OFMT_FP32 = 5;

  localparam int ERR_NONE = 8'h00;
  localparam int ERR_CRC = 8'h01;
  localparam int ERR_OPCODE = 8'h02;
  localparam int ERR_FORMAT = 8'h03;
  localparam int ERR_FLAGS = 8'h04;
  localparam int ERR_ZERO = 8'h05;
  localparam int ERR_LIMIT = 8'h06;
  localparam int ERR_ALIGN = 8'h07;
  localparam int ERR_WINDOW = 8'h08;
  localparam int ERR_RESERVED = 8'h09;
  localparam int ERR_FETCH = 8'h0A;
  localparam int ERR_RD_SLV = 8'h10;
  localparam int ERR_RD_DEC = 8'h11;
  localparam int ERR_WR_SLV = 8'h12;
  localparam int ERR_WR_DEC = 8'h13;
  localparam int ERR_XF_WINDOW = 8'h14;
  localparam int ERR_POISON = 8'h20;
  localparam int ERR_STCOUNT = 8'h21;
  localparam int ERR_WATCHDOG = 8'h30;
  localparam int ERR_FATAL = 8'h40;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;


  // Settings, statistics and error injection of the AXI memory model
  typedef struct {
    bit         write;
    longint     lo;
    longint     hi;
    int         beat;
    logic [1:0] resp;
    int         remaining;
  } inject_t;

  class mld_axi_mem_ctl;
    int      rd_latency = 200;
    int      rd_jitter = 0;
    int      wr_latency = 4;
    int      ar_ready_pct = 100;
    int      aw_ready_pct = 100;
    int      w_ready_pct = 100;
    int      r_gap_pct = 0;
    int      b_gap_pct = 0;
    bit      reorder = 0;
    bit      interleave = 0;

    longint  cycle = 0;
    longint  rd_bursts = 0;
    longint  wr_bursts = 0;
    longint  rd_beats = 0;
    longint  wr_beats = 0;
    longint  rd_errors_sent = 0;
    longint  wr_errors_sent = 0;
    int      rd_open = 0;
    int      proto_errors = 0;
    int      rd_outstanding_max = 0;
    bit      ids_interleaved = 0;
    bit      ids_reordered = 0;
    inject_t injects[$];
    longint  last_inject_addr = -1;

    // W beats that the testbench hid from the port, taken as beats without strobes
    int      w_null_beats = 0;
    bit      w_null_last = 0;

    // A run with +axi_calm keeps the memory ideal, to tell timing faults from data faults
    function void set_random(int ready_pct, int gap_pct, bit mix);
      if ($test$plusargs("axi_calm")) return;
      ar_ready_pct = ready_pct;
      aw_ready_pct = ready_pct;
      w_ready_pct  = ready_pct;
      r_gap_pct    = gap_pct;
      b_gap_pct    = gap_pct;
      reorder      = mix;
      interleave   = mix;
    endfunction

    function void inject(bit write, longint lo, longint hi, int beat, logic [1:0] resp,
                         int count = 1);
      inject_t rule;
      rule.write = write;
      rule.lo = lo;
      rule.hi = hi;
      rule.beat = beat;
      rule.resp = resp;
      rule.remaining = count;
      injects.push_back(rule);
    endfunction

    function void inject_clear();
      injects.delete();
    endfunction

    function int injects_left();
      int left = 0;
      foreach (injects[i]) left += injects[i].remaining;
      return left;
    endfunction
  endclass

  // One memory model per simulation shares this object with the testbench
  mld_axi_mem_ctl mem_ctl_handle;

  function automatic mld_axi_mem_ctl mem_ctl();
    if (mem_ctl_handle == null) mem_ctl_handle = new();
    return mem_ctl_handle;
  endfunction

  // Memory image in C
  import "DPI-C" function void tbmem_init(input longint size);
  import "DPI-C" function int tbmem_rd8(input longint addr);
  import "DPI-C" function void tbmem_wr8(
    input longint addr,
    input int value
  );
  import "DPI-C" function int tbmem_rd32(input longint addr);
  import "DPI-C" function void tbmem_wr32(
    input longint addr,
    input int value
  );
  import "DPI-C" function void tbmem_fill(
    input longint addr,
    input longint bytes,
    input int value
  );
  import "DPI-C" function void tbmem_fill_random(
    input longint addr,
    input longint bytes,
    input int seed
  );
  import "DPI-C" function void tbmem_region_clear();
  import "DPI-C" function void tbmem_region_add(
    input longint lo,
    input longint hi
  );
  import "DPI-C" function void tbmem_region_check(input int enable);
  import "DPI-C" function longint tbmem_stray_bytes();
  import "DPI-C" function longint tbmem_stray_first();
  import "DPI-C" function void tbmem_stray_clear();
  import "DPI-C" function void tbmem_region_unchecked(
    input longint lo,
    input longint hi
  );
  import "DPI-C" function longint tbmem_bad_writes();
  import "DPI-C" function longint tbmem_bad_write_first();
  import "DPI-C" function longint tbmem_written_bytes(
    input longint lo,
    input longint hi
  );

  // Scoreboard and generators in C
  import "DPI-C" function int sb_submit(
    input longint desc_addr,
    input int ring_index,
    input int rows,
    input int dcols,
    input int spm_kib,
    input int m_tile,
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
  import "DPI-C" function void sb_revert(input int handle);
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
  import "DPI-C" function void sb_fault_stuck(
    input int pcol,
    input int bit_index,
    input int value
  );
  import "DPI-C" function void sb_fault_flip(
    input int pcol,
    input int bit_index,
    input int rows
  );
  import "DPI-C" function void sb_fault_stuck_from(
    input int pcol,
    input int bit_index,
    input int value,
    input int first_tile
  );
  import "DPI-C" function void sb_fault_clear();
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

  // Descriptor fields
  typedef struct {
    int unsigned opcode;
    int unsigned fmt_a;
    int unsigned fmt_b;
    int unsigned ofmt;
    bit          irq;
    bit          barrier;
    bit          check_off;
    bit          dump;
    bit          relu;
    bit          clip;
    int unsigned m;
    int unsigned n;
    int unsigned k;
    int unsigned watchdog;
    longint      a_addr;
    longint      b_addr;
    longint      c_addr;
    longint      p_addr;
    longint      s_addr;
    longint      d_addr;
    longint      win_base;
    longint      win_limit;
    int          zero_point;
    int          clip_lo;
    int          clip_hi;
    int unsigned cookie;
    bit          bad_crc;
    int unsigned extra_word;
    int unsigned extra_bits;
  } desc_t;

  typedef logic [31:0] desc_words_t[32];

  // One job as the testbench tracks it
  class mld_job;
    desc_t  d;
    longint desc_addr;
    int     index;
    int     handle = -1;
    int     model_code;
    int     expect_code = -1;
    bit     err_addr_known = 0;
    longint expect_err_addr;
    bit     outputs_free = 0;
    int     unchecked_words = 0;
    longint doorbell_cycle;
    longint done_cycle;
    int     st[16];
  endclass

  function automatic desc_t desc_default();
    desc_t d;
    d.opcode = 8'h01;
    d.fmt_a = FMT_INT8;
    d.fmt_b = FMT_INT8;
    d.ofmt = OFMT_INT32;
    d.irq = 0;
    d.barrier = 0;
    d.check_off = 0;
    d.dump = 0;
    d.relu = 0;
    d.clip = 0;
    d.m = 1;
    d.n = 1;
    d.k = 1;
    d.watchdog = 0;
    d.a_addr = 0;
    d.b_addr = 0;
    d.c_addr = 0;
    d.p_addr = 0;
    d.s_addr = 0;
    d.d_addr = 0;
    d.win_base = 0;
    d.win_limit = 0;
    d.zero_point = 0;
    d.clip_lo = -128;
    d.clip_hi = 127;
    d.cookie = 0;
    d.bad_crc = 0;
    d.extra_word = 0;
    d.extra_bits = 0;
    return d;
  endfunction

  // Reflected CRC-32 of the zlib polynomial
  function automatic logic [31:0] crc32_words(desc_words_t words, int bytes);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int i = 0; i < bytes; i++) begin
      crc ^= 32'(words[i/4][8*(i%4)+:8]);
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic desc_words_t desc_pack(desc_t d);
    desc_words_t w;
    foreach (w[i]) w[i] = '0;
    w[0][7:0] = d.opcode[7:0];
    w[0][9:8] = d.fmt_a[1:0];
    w[0][11:10] = d.fmt_b[1:0];
    w[0][14:12] = d.ofmt[2:0];
    w[0][16] = d.irq;
    w[0][17] = d.barrier;
    w[0][18] = d.check_off;
    w[0][19] = d.dump;
    w[0][20] = d.relu;
    w[0][21] = d.clip;
    w[1] = {d.n[15:0], d.m[15:0]};
    w[2][15:0] = d.k[15:0];
    w[3] = d.watchdog;
    {w[5][7:0], w[4]} = d.a_addr[39:0];
    {w[7][7:0], w[6]} = d.b_addr[39:0];
    {w[9][7:0], w[8]} = d.c_addr[39:0];
    {w[11][7:0], w[10]} = d.p_addr[39:0];
    {w[13][7:0], w[12]} = d.s_addr[39:0];
    {w[15][7:0], w[14]} = d.d_addr[39:0];
    {w[17][7:0], w[16]} = d.win_base[39:0];
    {w[19][7:0], w[18]} = d.win_limit[39:0];
    w[20][7:0] = 8'(d.zero_point);
    w[20][15:8] = 8'(d.clip_lo);
    w[20][23:16] = 8'(d.clip_hi);
    w[21] = d.cookie;
    w[d.extra_word] |= d.extra_bits;
    w[31] = crc32_words(w, 124);
    if (d.bad_crc) w[31] ^= 32'h0000_0100;
    return w;
  endfunction

  // Tensor footprints in bytes
  function automatic int elem_bytes(int fmt);
    return fmt == FMT_BF16 ? 2 : 1;
  endfunction

  function automatic int out_bytes(int ofmt);
    case (ofmt)
      OFMT_BF16: return 2;
      OFMT_INT32, OFMT_FP32: return 4;
      default: return 1;
    endcase
  endfunction

  function automatic longint blocks(int count);
    return (count + 31) / 32;
  endfunction

  function automatic longint a_bytes(desc_t d);
    return blocks(d.k) * d.m * 32 * elem_bytes(d.fmt_a);
  endfunction

  function automatic longint b_bytes(desc_t d);
    return blocks(d.n) * d.k * 32 * elem_bytes(d.fmt_b);
  endfunction

  function automatic longint c_bytes(desc_t d);
    return blocks(d.n) * d.m * 32 * out_bytes(d.ofmt);
  endfunction

  function automatic longint p_bytes(desc_t d);
    return blocks(d.n) * 384;
  endfunction

  function automatic string err_name(int code);
    case (code)
      ERR_NONE: return "NONE";
      ERR_CRC: return "CRC";
      ERR_OPCODE: return "OPCODE";
      ERR_FORMAT: return "FORMAT";
      ERR_FLAGS: return "FLAGS";
      ERR_ZERO: return "ZERO";
      ERR_LIMIT: return "LIMIT";
      ERR_ALIGN: return "ALIGN";
      ERR_WINDOW: return "WINDOW";
      ERR_RESERVED: return "RESERVED";
      ERR_FETCH: return "FETCH";
      ERR_RD_SLV: return "RD_SLVERR";
      ERR_RD_DEC: return "RD_DECERR";
      ERR_WR_SLV: return "WR_SLVERR";
      ERR_WR_DEC: return "WR_DECERR";
      ERR_XF_WINDOW: return "XF_WINDOW";
      ERR_POISON: return "POISON";
      ERR_STCOUNT: return "STCOUNT";
      ERR_WATCHDOG: return "WATCHDOG";
      ERR_FATAL: return "FATAL";
      default: return $sformatf("0x%02h", code);
    endcase
  endfunction

endpackage
