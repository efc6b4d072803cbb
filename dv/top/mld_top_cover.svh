// Functional coverage counters

typedef string string_queue_t[$];

// Hit counts of one cover point or cross
class mld_cover_point;
  string group;
  string name;
  string names[$];
  int unsigned counts[$];
  int unsigned outside = 0;

  function new(string group, string name, string names[$]);
    this.group = group;
    this.name = name;
    this.names = names;
    foreach (names[i]) counts.push_back(0);
  endfunction

  // Count one sample, or one that falls in no bin when index is negative
  function void hit(int index);
    if (index < 0 || index >= names.size()) outside++;
    else counts[index]++;
  endfunction

  function void write(int file);
    foreach (names[i]) $fdisplay(file, "bin %s %s %s %0d", group, name, names[i], counts[i]);
    $fdisplay(file, "outside %s %s %0d", group, name, outside);
  endfunction
endclass

// Cover points of the random test, one sample() per covergroup
class mld_top_cover;
  mld_cover_point points[$];
  int unsigned samples[string];

  // Bin names
  string op_bins[$] = '{"gemm", "conv", "dw", "maxpool", "avgpool"};
  string fmt_bins[$] = '{"int8", "e4m3", "e5m2", "bf16"};
  string ofmt_bins[$] = '{"int8", "e4m3", "e5m2", "bf16", "int32", "fp32"};
  string code_bins[$];
  string fault_bins[$] = '{"none", "data", "desc", "fetch", "rd_err", "wr_err", "stuck", "flip", "poison",
                           "stcount", "lane"};
  string recovery_bins[$] = '{"clean", "plain_retry", "transient", "repair", "fatal"};
  string step_bins[$] = '{"one", "two", "more", "refused"};
  string padding_bins[$] = '{"none", "up_to_3", "up_to_7", "refused"};
  string kernel_bins[$] = '{"one", "up_to_3", "up_to_7"};
  string dimension_bins[$] = '{"m", "n", "k", "h", "w", "c", "co"};
  string size_bins[$] = '{"one", "below_tile", "tile", "edge_30", "edge_34", "edge_38", "above_256"};
  string class_bins[$] = '{"pass", "data_exception", "located", "unlocated"};
  string cause_bins[$];
  string path_bins[$] = '{"retry", "transient", "commit", "spare_condemned", "witness_retry", "own_map_witness",
                          "narrowing", "third_column", "unlocated_fatal", "located_fatal"};
  int unsigned paths_counted[$];
  int unsigned causes_counted[256];

  // Status code of the last job sampled, which its sizes follow
  int last_code = -1;

  // cg_job
  mld_cover_point job_op, job_fmt_a, job_fmt_b, job_ofmt, job_op_fmt_ofmt, job_fmt_pair;
  mld_cover_point job_code, job_fault, job_recovery;

  // cg_window
  mld_cover_point window_stride, window_dilation, window_padding, window_kernel;

  // cg_size
  mld_cover_point size_dimension, size_size, size_dimension_size;

  // cg_verdict
  mld_cover_point verdict_fmt, verdict_class, verdict_fmt_class;

  // cg_alarm
  mld_cover_point alarm_cause;

  // cg_recovery
  mld_cover_point recovery_path;

  function new();
    // Name the value bins
    code_bins.push_back("none");
    for (int code = 'h01; code <= 'h0F; code++) code_bins.push_back($sformatf("validator[0x%02X]", code));
    for (int code = 'h10; code <= 'h14; code++) code_bins.push_back($sformatf("bus[0x%02X]", code));
    code_bins = {code_bins, "poison", "stcount", "watchdog", "fatal"};
    cause_bins = '{"rcv_fatal", "event_1", "dma_drain"};
    for (int cause = 'h04; cause <= 'h07; cause++) cause_bins.push_back($sformatf("drain[0x%02X]", cause));
    cause_bins = {cause_bins, "st_mismatch", "st_stray", "scrub", "shadow", "duplicate"};

    // Build the points in report order
    job_op = point("cg_job", "c_op", op_bins);
    job_fmt_a = point("cg_job", "c_fmt_a", fmt_bins);
    job_fmt_b = point("cg_job", "c_fmt_b", fmt_bins);
    job_ofmt = point("cg_job", "c_ofmt", ofmt_bins);
    job_op_fmt_ofmt = point("cg_job", "c_op_fmt_ofmt", pairs(pairs(op_bins, fmt_bins), ofmt_bins));
    job_fmt_pair = point("cg_job", "c_fmt_pair", pairs(fmt_bins, fmt_bins));
    job_code = point("cg_job", "c_code", code_bins);
    job_fault = point("cg_job", "c_fault", fault_bins);
    job_recovery = point("cg_job", "c_recovery", recovery_bins);
    window_stride = point("cg_window", "c_stride", step_bins);
    window_dilation = point("cg_window", "c_dilation", step_bins);
    window_padding = point("cg_window", "c_padding", padding_bins);
    window_kernel = point("cg_window", "c_kernel", kernel_bins);
    size_dimension = point("cg_size", "c_dimension", dimension_bins);
    size_size = point("cg_size", "c_size", size_bins);
    size_dimension_size = point("cg_size", "c_dimension_size", pairs(dimension_bins, size_bins));
    verdict_fmt = point("cg_verdict", "c_fmt", fmt_bins);
    verdict_class = point("cg_verdict", "c_class", class_bins);
    verdict_fmt_class = point("cg_verdict", "c_fmt_class", pairs(fmt_bins, class_bins));
    alarm_cause = point("cg_alarm", "c_cause", cause_bins);
    recovery_path = point("cg_recovery", "c_path", path_bins);
    foreach (path_bins[i]) paths_counted.push_back(0);
    foreach (points[i]) samples[points[i].group] = 0;
  endfunction

  function mld_cover_point point(string group, string name, string names[$]);
    mld_cover_point created = new(group, name, names);
    points.push_back(created);
    return created;
  endfunction

  // Name every pair of bins, the first index running slowest
  function string_queue_t pairs(string first[$], string second[$]);
    string_queue_t names;
    foreach (first[i]) foreach (second[j]) names.push_back({first[i], ",", second[j]});
    return names;
  endfunction

  // Index of a cross bin, or -1 when any point misses
  function int cross_index(int first, int second, int second_bins);
    if (first < 0 || second < 0) return -1;
    return first * second_bins + second;
  endfunction

  // Value to bin index, -1 for a value outside every bin
  function int in_range(int value, int low, int high);
    return value >= low && value <= high ? value - low : -1;
  endfunction

  function int code_bin(int code);
    if (code == 'h00) return 0;
    if (code >= 'h01 && code <= 'h0F) return code;
    if (code >= 'h10 && code <= 'h14) return 16 + code - 'h10;
    case (code)
      'h20: return 21;
      'h21: return 22;
      'h30: return 23;
      'h40: return 24;
      default: return -1;
    endcase
  endfunction

  function int step_bin(int value);
    if (value == 1) return 0;
    if (value == 2) return 1;
    if (value >= 3 && value <= 7) return 2;
    if (value == 0 || (value >= 8 && value <= 15)) return 3;
    return -1;
  endfunction

  function int padding_bin(int value);
    if (value == 0) return 0;
    if (value >= 1 && value <= 3) return 1;
    if (value >= 4 && value <= 7) return 2;
    if (value >= 8 && value <= 255) return 3;
    return -1;
  endfunction

  function int kernel_bin(int value);
    if (value == 1) return 0;
    if (value >= 2 && value <= 3) return 1;
    if (value >= 4 && value <= 7) return 2;
    return -1;
  endfunction

  function int size_bin(int size);
    case (size)
      1: return 0;
      8: return 2;
      30: return 3;
      34: return 4;
      38: return 5;
      default: ;
    endcase
    if (size >= 2 && size <= 7) return 1;
    if (size >= 257 && size <= 65535) return 6;
    return -1;
  endfunction

  function int cause_bin(int cause);
    if (cause >= 'h01 && cause <= 'h07) return cause - 1;
    if (cause >= 'h10 && cause <= 'h12) return 7 + cause - 'h10;
    if (cause >= 'h20 && cause <= 'h2A) return 10;
    if (cause >= 'h30 && cause <= 'h50) return 11;
    return -1;
  endfunction

  // Samples
  function void sample_job(int op, int fmt_a, int fmt_b, int ofmt, int code, int fault, int recovery);
    int op_index = in_range(op, 1, 5);
    int fmt_a_index = in_range(fmt_a, 0, 3);
    int fmt_b_index = in_range(fmt_b, 0, 3);
    int ofmt_index = in_range(ofmt, 0, 5);
    samples["cg_job"]++;
    last_code = code;
    job_op.hit(op_index);
    job_fmt_a.hit(fmt_a_index);
    job_fmt_b.hit(fmt_b_index);
    job_ofmt.hit(ofmt_index);

    // The format crosses count legal jobs, so a job refused with FORMAT falls outside them
    if (code == 'h03) begin
      job_op_fmt_ofmt.hit(-1);
      job_fmt_pair.hit(-1);
    end else begin
      job_op_fmt_ofmt.hit(cross_index(cross_index(op_index, fmt_a_index, 4), ofmt_index, 6));
      job_fmt_pair.hit(cross_index(fmt_a_index, fmt_b_index, 4));
    end
    job_code.hit(code_bin(code));
    job_fault.hit(in_range(fault, 0, 10));
    job_recovery.hit(in_range(recovery, 0, 4));
  endfunction

  function void sample_window(int stride, int dilation, int padding, int kernel);
    samples["cg_window"]++;
    window_stride.hit(step_bin(stride));
    window_dilation.hit(step_bin(dilation));
    window_padding.hit(padding_bin(padding));
    window_kernel.hit(kernel_bin(kernel));
  endfunction

  function void sample_size(int dimension, int size);
    int dimension_index = in_range(dimension, 0, 6);
    int size_index = size_bin(size);
    samples["cg_size"]++;
    size_dimension.hit(dimension_index);
    size_size.hit(size_index);

    // Likewise the size cross counts jobs that the validator did not refuse with LIMIT
    if (last_code == 'h06) size_dimension_size.hit(-1);
    else size_dimension_size.hit(cross_index(dimension_index, size_index, 7));
  endfunction

  function void sample_verdict(int fmt, int verdict);
    int fmt_index = in_range(fmt, 0, 3);
    int class_index = in_range(verdict, 0, 3);
    samples["cg_verdict"]++;
    verdict_fmt.hit(fmt_index);
    verdict_class.hit(class_index);
    verdict_fmt_class.hit(cross_index(fmt_index, class_index, 4));
  endfunction

  function void sample_alarm(int cause);
    samples["cg_alarm"]++;
    alarm_cause.hit(cause_bin(cause));
  endfunction

  // Take the recovery paths and alarm causes that the testbench counted since the last call
  function void collect(virtual mld_top_if top);
    foreach (top.path_seen[path])
      while (paths_counted[path] < top.path_seen[path]) begin
        samples["cg_recovery"]++;
        recovery_path.hit(path);
        paths_counted[path]++;
      end
    foreach (top.alarm_cause_seen[cause])
      while (causes_counted[cause] < top.alarm_cause_seen[cause]) begin
        sample_alarm(cause);
        causes_counted[cause]++;
      end
  endfunction

  // Write the counts when +cover_file=PATH is given, or to cover_<test>.txt in a coverage build
  function bit write(string test, int seed);
    string path = "";
    int file;
    int lines = 0;
    string counted = "";
`ifdef MLD_COVER
    path = {"cover_", test, ".txt"};
`endif
    void'($value$plusargs("cover_file=%s", path));
    if (path == "") return 1;
    file = $fopen(path, "w");
    if (file == 0) begin
      $display("[cov] cannot open %s", path);
      return 0;
    end
    $fdisplay(file, "# Functional coverage of test %s, seed %0d", test, seed);
    foreach (samples[group]) $fdisplay(file, "samples %s %0d", group, samples[group]);
    foreach (points[i]) begin
      points[i].write(file);
      lines += points[i].names.size() + 1;
    end
    $fdisplay(file, "end %0d", lines);
    $fclose(file);
    foreach (samples[group]) counted = {counted, $sformatf(" %s %0d", group, samples[group])};
    $display("[cov] %s: samples%s", path, counted);
    return 1;
  endfunction
endclass
