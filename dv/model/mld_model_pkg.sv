// Reference model imports
package mld_model_pkg;

  // Option and result words
  localparam int JOB_ROWS = 0;
  localparam int JOB_DCOLS = 1;
  localparam int JOB_SPM_KIB = 2;
  localparam int JOB_MT = 3;
  localparam int JOB_RING_INDEX = 4;
  localparam int JOB_FMAP_LO = 5;
  localparam int JOB_FMAP_HI = 6;
  localparam int JOB_NRULE = 7;
  localparam int JOB_WORDS = 8;
  localparam int ST_KAPPA = 8;
  localparam int ST_NTERM = 9;
  localparam int ST_TRANSIENT = 10;
  localparam int ST_REPAIRS = 11;
  localparam int ST_FATAL = 12;
  localparam int ST_FMAP_LO = 13;
  localparam int ST_FMAP_HI = 14;
  localparam int ST_MT = 15;
  localparam int ST_WORDS = 16;
  localparam int NRULE_SUBNORMAL = 1;

  import "DPI-C" function int mld_model_job_dpi(
    input byte unsigned desc[],
    input longint desc_addr,
    inout byte unsigned mem[],
    input longint mem_base,
    input int opt[],
    inout int unsigned st[]
  );

  import "DPI-C" function int mld_model_tile_dpi(
    input int cfg[],
    input shortint unsigned a[],
    input shortint unsigned b[],
    inout int unsigned c[],
    inout int unsigned fin[],
    inout int unsigned cse[],
    inout int unsigned verdict[]
  );

  import "DPI-C" function int mld_model_validate_dpi(
    input byte unsigned desc[],
    input int spm_kib,
    input int dcols
  );

  import "DPI-C" function int mld_model_crc32_dpi(
    input byte unsigned data[],
    input int len
  );

  import "DPI-C" function void mld_model_set_stuck_dpi(
    input int pcol,
    input int bit_index,
    input int value,
    input int attempts
  );

  import "DPI-C" function void mld_model_clear_faults_dpi();

endpackage
