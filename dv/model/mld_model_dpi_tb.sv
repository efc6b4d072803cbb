// Reference model DPI smoke test
module mld_model_dpi_tb;
  import mld_model_pkg::*;

  localparam longint Base = 64'h1000_0000;

  byte unsigned desc[128];
  byte unsigned mem[16384];
  int opt[JOB_WORDS];
  int unsigned st[ST_WORDS];
  int unsigned words[32];
  int errors;
  int code;

  function automatic int unsigned read_word(longint addr);
    return {mem[addr-Base+3], mem[addr-Base+2], mem[addr-Base+1], mem[addr-Base]};
  endfunction

  initial begin
    errors = 0;
    foreach (mem[i]) mem[i] = 8'h00;

    // Place the 2x2 operands
    $display("[dpi] placing [[1,2],[3,4]] x [[5,6],[7,8]]");
    mem[16'h1000] = 1;
    mem[16'h1001] = 2;
    mem[16'h1020] = 3;
    mem[16'h1021] = 4;
    mem[16'h2000] = 5;
    mem[16'h2001] = 6;
    mem[16'h2020] = 7;
    mem[16'h2021] = 8;

    // Build the descriptor
    foreach (words[i]) words[i] = 0;
    words[0]  = 32'h0008_4001;
    words[1]  = 32'h0002_0002;
    words[2]  = 2;
    words[4]  = 32'h1000_1000;
    words[6]  = 32'h1000_2000;
    words[8]  = 32'h1000_3000;
    words[12] = 32'h1000_3800;
    words[14] = 32'h1000_0000;
    words[16] = 32'h1000_0000;
    words[18] = 32'h1000_4000;
    words[21] = 32'h1234_5678;
    foreach (words[i]) for (int b = 0; b < 4; b++) desc[4*i+b] = words[i][8*b+:8];
    words[31] = mld_model_crc32_dpi(desc, 124);
    for (int b = 0; b < 4; b++) desc[124+b] = words[31][8*b+:8];

    // Run the job
    opt = '{default: 0};
    opt[JOB_ROWS] = 8;
    opt[JOB_DCOLS] = 8;
    opt[JOB_SPM_KIB] = 64;
    opt[JOB_NRULE] = NRULE_SUBNORMAL;
    code = mld_model_job_dpi(desc, Base, mem, Base, opt, st);
    $display("[dpi] job code %0d, C = %0d %0d %0d %0d", code, read_word(Base + 'h3000), read_word(Base + 'h3004),
             read_word(Base + 'h3080), read_word(Base + 'h3084));

    // Check results, checksums and status
    if (code != 0) errors++;
    if (read_word(Base + 'h3000) != 19 || read_word(Base + 'h3004) != 22) errors++;
    if (read_word(Base + 'h3080) != 43 || read_word(Base + 'h3084) != 50) errors++;
    if (read_word(Base) != 41 || read_word(Base + 4) != 93) errors++;
    if (read_word(Base + 4 * 512) != 62 || read_word(Base + 4 * 513) != 72) errors++;
    if (read_word(Base + 4 * 520) != 134) errors++;
    if (read_word(Base + 'h3800) != 32'h100 || read_word(Base + 'h3804) != 32'h1234_5678) errors++;
    $display("[dpi] checksum column %0d %0d, corner %0d, status %h", read_word(Base),
             read_word(Base + 4), read_word(Base + 4 * 520), read_word(Base + 'h3800));

    // Corrupt the CRC
    desc[124] ^= 8'h01;
    if (mld_model_validate_dpi(desc, 64, 8) != 1) errors++;

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
