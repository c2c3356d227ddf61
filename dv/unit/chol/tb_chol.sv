// =============================================================================
// tb_chol.sv : mzd_chol against numpy.linalg expectations
// =============================================================================

module tb_chol;

  import mzd_pkg::*;

  localparam int unsigned MaxJobs = 256;
  localparam int unsigned MaxVecs = 512;
  localparam int unsigned Interval = 8;
  localparam int unsigned FlagAny = 2;

  // ===========================================================================
  // Clock, reset and device
  // ===========================================================================
  logic clk;
  logic rst_n;
  logic [31:0] pivot_floor;
  logic job_valid;
  mzd_chol_job_t job;
  logic job_ready;
  logic vec_valid_in;
  mzd_ord_vec_t vec_in;
  logic vec_ready_out;
  logic vec_valid_out;
  mzd_chol_vec_t vec_out;
  logic vec_ready_in;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  mzd_chol u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .pivot_floor_i(pivot_floor),
      .job_valid_i  (job_valid),
      .job_i        (job),
      .job_ready_o  (job_ready),
      .vec_valid_i  (vec_valid_in),
      .vec_i        (vec_in),
      .vec_ready_o  (vec_ready_out),
      .vec_valid_o  (vec_valid_out),
      .vec_o        (vec_out),
      .vec_ready_i  (vec_ready_in)
  );

  // ===========================================================================
  // Test data
  // ===========================================================================
  mzd_chol_job_t job_data[MaxJobs];
  mzd_ord_vec_t vec_data[MaxVecs];
  int exp_flag[MaxVecs];
  int exp_checked[MaxVecs];
  logic signed [31:0] exp_factor[MaxVecs][DimMax][DimMax];
  int tol_factor[MaxVecs][DimMax][DimMax];
  logic signed [31:0] exp_sol[MaxVecs][DimMax];
  int tol_sol[MaxVecs][DimMax];
  int num_jobs;
  int num_vecs;
  int ready_pct;
  int valid_pct;
  int job_pct;

  longint unsigned cycle;
  longint unsigned accept_cycle[MaxVecs];
  longint unsigned output_cycle[MaxVecs];
  int received;
  int errors;
  int failures;
  int unchecked;
  int flagged;
  int worst_lsb;
  int worst_sol_lsb;
  real worst_ratio;
  string fail_reason;
  string build_dir;
  int unsigned lfsr;
  int stall_cycles;
  int ready_pct_run;

  always @(posedge clk) cycle = cycle + 1;

  // fixed-seed generator, independent of the simulator's own
  function automatic int unsigned next_random();
    lfsr = lfsr * 32'd1664525 + 32'd1013904223;
    return lfsr >> 8;
  endfunction

  function automatic bit chance(int pct);
    return (next_random() % 100) < pct;
  endfunction

  // ===========================================================================
  // Stimulus file
  // ===========================================================================
  task automatic load(input string name, output bit ok);
    int fd;
    int n;
    logic [31:0] word;
    logic [3:0] nibble;
    logic [7:0] byte_value;
    logic [15:0] half;
    logic [11:0] addr;
    logic [23:0] perm;
    int flag;
    int tol;
    fd = $fopen({build_dir, "/chol_", name, ".txt"}, "r");
    ok = (fd != 0);
    if (!ok) return;
    n = $fscanf(fd, "%h %d %d %d %d %d", pivot_floor, ready_pct, valid_pct, job_pct, num_jobs,
                num_vecs);
    for (int j = 0; j < num_jobs; j++) begin
      n = $fscanf(fd, "%h", word);
      job_data[j].inv_sigma = word;
      for (int r = 0; r < DimMax; r++) begin
        for (int c = 0; c < DimMax; c++) begin
          n = $fscanf(fd, "%h", word);
          job_data[j].gram[r][c] = word;
        end
      end
    end
    for (int v = 0; v < num_vecs; v++) begin
      vec_data[v] = '0;
      n = $fscanf(fd, "%h", nibble);
      vec_data[v].info.cell_id = nibble[CellW-1:0];
      n = $fscanf(fd, "%h", nibble);
      vec_data[v].info.nt_m1 = nibble[NtW-1:0];
      n = $fscanf(fd, "%h", nibble);
      vec_data[v].info.bits_axis_m1 = nibble[BitsAxisW-1:0];
      n = $fscanf(fd, "%h", byte_value);
      vec_data[v].info.k = byte_value[KW-1:0];
      n = $fscanf(fd, "%h", byte_value);
      vec_data[v].info.clip = byte_value;
      n = $fscanf(fd, "%h", byte_value);
      vec_data[v].info.index = byte_value;
      n = $fscanf(fd, "%h", half);
      vec_data[v].info.tag = half;
      n = $fscanf(fd, "%h", addr);
      vec_data[v].info.out_base = addr[OutAddrW-1:0];
      n = $fscanf(fd, "%h", addr);
      vec_data[v].info.out_size = addr[RingSizeW-1:0];
      n = $fscanf(fd, "%h", addr);
      vec_data[v].info.out_offset = addr[OutAddrW-1:0];
      n = $fscanf(fd, "%d", flag);
      vec_data[v].info.last = flag[0];
      n = $fscanf(fd, "%d", flag);
      vec_data[v].flags.perm = flag[0];
      n = $fscanf(fd, "%h", perm);
      vec_data[v].perm = perm;
      for (int i = 0; i < DimMax; i++) begin
        n = $fscanf(fd, "%h", word);
        vec_data[v].mf[i] = word;
      end
      for (int i = 0; i < 8; i++) begin
        n = $fscanf(fd, "%h", word);
        vec_data[v].prior[4*i+:4] = word;
      end
      n = $fscanf(fd, "%d", exp_flag[v]);
      n = $fscanf(fd, "%d", exp_checked[v]);
      for (int q = 0; q < DimMax; q++) begin
        for (int p = 0; p < DimMax; p++) begin
          exp_factor[v][q][p] = '0;
          tol_factor[v][q][p] = 0;
        end
        for (int p = 0; p <= q; p++) begin
          n = $fscanf(fd, "%h %d", word, tol);
          exp_factor[v][q][p] = word;
          tol_factor[v][q][p] = tol;
        end
      end
      for (int q = 0; q < DimMax; q++) begin
        n = $fscanf(fd, "%h %d", word, tol);
        exp_sol[v][q] = word;
        tol_sol[v][q] = tol;
      end
      if (n != 2) ok = 0;
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // Drivers
  // ===========================================================================
  // Drivers change inputs at the falling edge and read ready there, so a
  // handshake seen at a falling edge completes at the next rising edge.
  task automatic drive_jobs(input longint unsigned limit);
    for (int j = 0; j < num_jobs && cycle < limit; j++) begin
      while (!chance(job_pct)) @(negedge clk);
      job_valid = 1'b1;
      job = job_data[j];
      while (!job_ready && cycle < limit) @(negedge clk);
      @(negedge clk);
      job_valid = 1'b0;
    end
  endtask

  task automatic drive_vectors(input longint unsigned limit);
    for (int v = 0; v < num_vecs && cycle < limit; v++) begin
      while (!chance(valid_pct)) @(negedge clk);
      vec_valid_in = 1'b1;
      vec_in = vec_data[v];
      while (!vec_ready_out && cycle < limit) @(negedge clk);
      accept_cycle[v] = cycle;
      @(negedge clk);
      vec_valid_in = 1'b0;
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      vec_ready_in = chance(ready_pct);
    end
  end

  // ===========================================================================
  // Checker
  // ===========================================================================
  function automatic void note(input string text);
    if (failures == 0) fail_reason = text;
    failures++;
  endfunction

  function automatic void check_vector(input int v, input mzd_chol_vec_t got);
    int dims;
    bit zero;
    longint diff;
    dims = 2 * (int'(vec_data[v].info.nt_m1) + 1);
    if (got.info != vec_data[v].info) note($sformatf("vector %0d: info differs", v));
    if (got.perm != vec_data[v].perm) note($sformatf("vector %0d: perm differs", v));
    if (got.prior != vec_data[v].prior) note($sformatf("vector %0d: prior differs", v));
    if (got.flags.perm != vec_data[v].flags.perm) note($sformatf("vector %0d: perm flag", v));
    if (exp_flag[v] != FlagAny && int'(got.flags.pivot) != exp_flag[v]) begin
      note($sformatf("vector %0d: pivot flag %0d, expected %0d", v, got.flags.pivot, exp_flag[v]));
    end
    if (got.flags.pivot) flagged++;
    zero = got.flags.pivot || vec_data[v].flags.perm;
    if (!zero && !exp_checked[v]) unchecked++;
    for (int q = 0; q < DimMax; q++) begin
      for (int p = 0; p < DimMax; p++) begin
        if (zero || q >= dims || p > q || !exp_checked[v]) begin
          if ((zero || q >= dims || p > q) && got.factor[q][p] != '0) begin
            note($sformatf("vector %0d: factor[%0d][%0d] not zero", v, q, p));
          end
        end else begin
          diff = longint'($signed(got.factor[q][p])) - longint'(exp_factor[v][q][p]);
          if (diff < 0) diff = -diff;
          if (diff > worst_lsb) worst_lsb = int'(diff);
          if (real'(diff) / real'(tol_factor[v][q][p]) > worst_ratio) begin
            worst_ratio = real'(diff) / real'(tol_factor[v][q][p]);
          end
          if (diff > tol_factor[v][q][p]) begin
            note($sformatf(
                 "vector %0d: factor[%0d][%0d] = %0d, expected %0d +- %0d",
                 v,
                 q,
                 p,
                 $signed(
                     got.factor[q][p]
                 ),
                 exp_factor[v][q][p],
                 tol_factor[v][q][p]
                 ));
          end
        end
      end
      if (zero || q >= dims || !exp_checked[v]) begin
        if ((zero || q >= dims) && got.sol[q] != '0) begin
          note($sformatf("vector %0d: sol[%0d] not zero", v, q));
        end
      end else begin
        diff = longint'($signed(got.sol[q])) - longint'(exp_sol[v][q]);
        if (diff < 0) diff = -diff;
        if (diff > worst_sol_lsb) worst_sol_lsb = int'(diff);
        if (real'(diff) / real'(tol_sol[v][q]) > worst_ratio) begin
          worst_ratio = real'(diff) / real'(tol_sol[v][q]);
        end
        if (diff > tol_sol[v][q]) begin
          note($sformatf(
               "vector %0d: sol[%0d] = %0d, expected %0d +- %0d",
               v,
               q,
               $signed(
                   got.sol[q]
               ),
               exp_sol[v][q],
               tol_sol[v][q]
               ));
        end
      end
    end
  endfunction

  // output held back by the downstream side
  always @(negedge clk) begin
    if (rst_n && vec_valid_out && !vec_ready_in) stall_cycles++;
  end

  always @(negedge clk) begin
    if (rst_n && vec_valid_out && vec_ready_in) begin
      if (received >= num_vecs) begin
        note("output beyond the last vector");
      end else begin
        output_cycle[received] = cycle;
        check_vector(received, vec_out);
      end
      received = received + 1;
    end
  end

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic run_test(input string name);
    bit ok;
    longint unsigned limit;
    int gap;
    int min_in;
    int max_in;
    int min_out;
    int max_out;
    int latency;
    real mean_in;
    real mean_out;
    failures = 0;
    stall_cycles = 0;
    mean_in = 0.0;
    mean_out = 0.0;
    received = 0;
    unchecked = 0;
    flagged = 0;
    worst_lsb = 0;
    worst_sol_lsb = 0;
    worst_ratio = 0.0;
    fail_reason = "";
    load(name, ok);
    if (!ok) begin
      $display("FAIL %s: stimulus file missing or short", name);
      errors++;
      return;
    end
    limit = cycle + longint'(num_vecs) * 200 + 2000;
    fork
      drive_jobs(limit);
      drive_vectors(limit);
      begin
        while (received < num_vecs && cycle < limit) @(posedge clk);
        repeat (200) @(posedge clk);
      end
    join
    ready_pct_run = ready_pct;
    ready_pct = 100;
    if (received != num_vecs) note($sformatf("%0d of %0d vectors came out", received, num_vecs));

    min_in  = 1 << 30;
    max_in  = 0;
    min_out = 1 << 30;
    max_out = 0;
    for (int v = 1; v < num_vecs && v < received; v++) begin
      gap = int'(accept_cycle[v] - accept_cycle[v-1]);
      min_in = (gap < min_in) ? gap : min_in;
      max_in = (gap > max_in) ? gap : max_in;
      gap = int'(output_cycle[v] - output_cycle[v-1]);
      min_out = (gap < min_out) ? gap : min_out;
      max_out = (gap > max_out) ? gap : max_out;
    end
    latency = int'(output_cycle[0] - accept_cycle[0]);
    if ((name == "interval" || name == "switch") &&
        (min_in != Interval || max_in != Interval || min_out != Interval || max_out != Interval))
    begin
      note($sformatf("interval in %0d..%0d, out %0d..%0d cycles", min_in, max_in, min_out, max_out
           ));
    end
    if (min_in < Interval) note($sformatf("two vectors accepted %0d cycles apart", min_in));
    if (name == "stalls" && stall_cycles == 0) note("no stall from the output side");

    // mean interval over the run, from first to last acceptance and output
    if (received > 1) begin
      mean_in  = real'(accept_cycle[received-1] - accept_cycle[0]) / real'(received - 1);
      mean_out = real'(output_cycle[received-1] - output_cycle[0]) / real'(received - 1);
    end
    if (name == "interval" || name == "switch") begin
      $display("FIGURE chol_interval_in_%s %0.4f cycles/vector (%0d vectors, %0d jobs)", name,
               mean_in, received, num_jobs);
      $display("FIGURE chol_interval_out_%s %0.4f cycles/vector (%0d vectors, %0d jobs)", name,
               mean_out, received, num_jobs);
    end
    if (name == "stalls") begin
      $display("FIGURE chol_stall_cycles %0d cycles (%0d vectors, ready %0d %%)", stall_cycles,
               received, ready_pct_run);
    end

    $display("  %s: %0d vectors, %0d flagged, %0d without numeric check, worst error %0d LSB", name,
             received, flagged, unchecked, worst_lsb, " (factor) %0d LSB (sol)", worst_sol_lsb);
    $display(
        "  %s: worst error/tolerance %0.3f, accept gap %0d..%0d, output gap %0d..%0d, latency %0d",
        name, worst_ratio, min_in, max_in, min_out, max_out, latency);
    if (failures == 0) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s: %s (%0d errors)", name, fail_reason, failures);
      errors++;
    end
  endtask

  initial begin
    int fd;
    int n;
    string name;
    string names[$];
    if (!$value$plusargs("build=%s", build_dir)) build_dir = ".";
    lfsr = 32'h1234_5678;
    cycle = 0;
    errors = 0;
    rst_n = 1'b0;
    job_valid = 1'b0;
    job = '0;
    vec_valid_in = 1'b0;
    vec_in = '0;
    vec_ready_in = 1'b0;
    pivot_floor = 32'h100;
    ready_pct = 100;
    fd = $fopen({build_dir, "/chol_tests.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL chol: test list missing");
      $fatal(1);
    end
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%s", name);
      if (n == 1) names.push_back(name);
    end
    $fclose(fd);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    foreach (names[k]) run_test(names[k]);
    if (errors != 0) $fatal(1, "%0d tests failed", errors);
    $finish;
  end

endmodule
