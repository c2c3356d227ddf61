// =============================================================================
// tb_tree.sv : K-best search testbench against the integer model
// =============================================================================

module tb_tree #(
    parameter int unsigned KMax = 16
);
  import mzd_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam mzd_cfg_t Cfg = '{num_cells: 8, nr_max: 16, k_max: KMax, num_engines: 2};
  localparam int unsigned MaxVectors = 1024;
  localparam int unsigned CholW = $bits(mzd_chol_vec_t);
  localparam int unsigned TreeW = $bits(mzd_tree_vec_t);
  localparam int unsigned CyclesPerVector = 200;
  localparam int unsigned Seed = 11;
  // Vectors of one interval still differ in latency, by at most one batch per level
  // and list size, so the first and last list of a mixed stream may be that far apart.
  localparam int unsigned MixedSlack = 64;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic          in_valid;
  mzd_chol_vec_t in_vec;
  logic          in_ready;
  logic          out_valid;
  mzd_tree_vec_t out_vec;
  logic          out_ready;

  always #5 clk = !clk;

  mzd_tree #(
      .Cfg(Cfg)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .vec_valid_i(in_valid),
      .vec_i      (in_vec),
      .vec_ready_o(in_ready),
      .vec_valid_o(out_valid),
      .vec_o      (out_vec),
      .vec_ready_i(out_ready)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================

  logic        [CholW-1:0] stim          [MaxVectors];
  logic        [TreeW-1:0] expected      [MaxVectors];

  int unsigned             num_vectors;
  int unsigned             gap_percent;
  int unsigned             stall_percent;
  bit                      running;
  int unsigned             sent;
  int unsigned             received;
  int unsigned             errors;
  int unsigned             cycle;
  int unsigned             first_cycle;
  int unsigned             last_cycle;
  int unsigned             failures;
  string                   first_error;

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Driver
  // ===========================================================================

  always @(posedge clk) begin
    int unsigned next;
    if (!running) begin
      in_valid <= 1'b0;
    end else begin
      next = sent;
      if (in_valid && in_ready) begin
        next = sent + 1;
        sent <= next;
      end
      if (!in_valid || in_ready) begin
        if (next < num_vectors && ($urandom % 100) >= gap_percent) begin
          in_valid <= 1'b1;
          in_vec   <= stim[next];
        end else begin
          in_valid <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Monitor
  // ===========================================================================

  function automatic string check_list(mzd_tree_vec_t got, mzd_tree_vec_t want);
    int unsigned bits;
    int unsigned levels;
    int unsigned nt;
    int unsigned k;
    longint unsigned full;
    int unsigned count;
    bits   = int'(got.info.bits_axis_m1) + 1;
    levels = 1 << bits;
    nt     = int'(got.info.nt_m1) + 1;
    k      = int'(got.info.k);
    full   = longint'(1) << (bits * 2 * nt);
    count  = (longint'(k) < full) ? k : int'(full);
    if (int'(got.count) != count) begin
      return $sformatf("count %0d, expected min(K, P^2Nt) = %0d", got.count, count);
    end
    for (int i = 0; i < KLimit; i++) begin
      if (i >= count && got.cand[i] != '0) begin
        return $sformatf("candidate %0d above count is not zero", i);
      end
      if (i > 0 && i < count && got.cand[i].cost < got.cand[i-1].cost) begin
        return $sformatf("candidate %0d cost %0d below candidate %0d", i, got.cand[i].cost, i - 1);
      end
      for (int q = 0; q < DimMax && i < count; q++) begin
        if ((q >= 2 * nt && got.cand[i].level[q] != '0) || int'(got.cand[i].level[q]) >= levels) begin
          return $sformatf("candidate %0d level %0d out of range", i, q);
        end
      end
      for (int j = 0; j < i && i < count; j++) begin
        if (got.cand[i].level == got.cand[j].level) begin
          return $sformatf("candidates %0d and %0d are the same path", j, i);
        end
      end
    end
    if (got != want) begin
      for (int i = 0; i < KLimit; i++) begin
        if (got.cand[i] != want.cand[i]) begin
          return $sformatf(
              "candidate %0d cost %0d levels %h, model %0d levels %h",
              i,
              got.cand[i].cost,
              got.cand[i].level,
              want.cand[i].cost,
              want.cand[i].level
          );
        end
      end
      return "pass-through fields differ from the stimulus";
    end
    return "";
  endfunction

  always @(posedge clk) begin
    string message;
    if (!running) begin
      out_ready <= 1'b0;
    end else begin
      if (out_valid && out_ready) begin
        message = check_list(out_vec, expected[received]);
        if (message != "") begin
          if (errors == 0) first_error <= $sformatf("vector %0d: %s", received, message);
          errors <= errors + 1;
        end
        if (received == 0) first_cycle <= cycle;
        last_cycle <= cycle;
        received   <= received + 1;
      end
      out_ready <= ($urandom % 100) >= stall_percent;
    end
  end

  // ===========================================================================
  // Tests
  // ===========================================================================

  string dir;
  int    counts_file;
  int    set_sizes [7];

  task automatic run_set(input string name, input int unsigned count, input int unsigned gap,
                         input int unsigned stall, input int unsigned interval);
    int unsigned limit;
    int unsigned slack;
    real         measured;
    $readmemh({dir, "/", name, "_stim.hex"}, stim, 0, count - 1);
    $readmemh({dir, "/", name, "_exp.hex"}, expected, 0, count - 1);
    num_vectors   = count;
    gap_percent   = gap;
    stall_percent = stall;
    sent          = 0;
    received      = 0;
    errors        = 0;
    first_error   = "";
    limit         = count * CyclesPerVector + 1000;
    slack         = (name == "rate_mixed") ? MixedSlack : 0;
    @(posedge clk);
    running = 1'b1;
    for (int unsigned c = 0; c < limit && received < count; c++) begin
      @(posedge clk);
    end
    running = 1'b0;
    repeat (4) @(posedge clk);
    if (received < count) begin
      $display("FAIL %s: %0d of %0d lists after %0d cycles", name, received, count, limit);
      failures++;
    end else if (errors != 0) begin
      $display("FAIL %s: %0d of %0d lists wrong, first %s", name, errors, count, first_error);
      failures++;
    end else if (interval != 0) begin
      measured = real'(last_cycle - first_cycle) / real'(count - 1);
      if (last_cycle - first_cycle > (count - 1) * interval + slack) begin
        $display("FAIL %s: interval %0.2f cycles over %0d vectors, target %0d", name, measured,
                 count, interval);
        failures++;
      end else begin
        $display("PASS %s: interval %0.2f cycles over %0d vectors (target %0d)", name, measured,
                 count, interval);
      end
    end else begin
      $display("PASS %s: %0d lists exact", name, count);
    end
  endtask

  initial begin
    running  = 1'b0;
    failures = 0;
    cycle    = 0;
    void'($urandom(Seed));
    if (!$value$plusargs("dir=%s", dir)) begin
      $fatal(1, "FAIL tb_tree: no +dir= given");
    end
    counts_file = $fopen({dir, "/counts.txt"}, "r");
    if (counts_file == 0) begin
      $fatal(1, "FAIL tb_tree: %s/counts.txt missing", dir);
    end
    foreach (set_sizes[i]) begin
      if ($fscanf(counts_file, "%d", set_sizes[i]) != 1) set_sizes[i] = 0;
    end
    $fclose(counts_file);

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    run_set("random", set_sizes[0], 0, 40, 0);
    run_set("ties", set_sizes[1], 30, 20, 0);
    run_set("rate_64qam", set_sizes[2], 0, 0, mzd_interval(KW'(KMax < 16 ? KMax : 16), 2'd2));
    run_set("rate_256qam", set_sizes[3], 0, 0, mzd_interval(KW'(KMax < 16 ? KMax : 16), 2'd3));
    run_set("rate_qpsk", set_sizes[4], 0, 0, mzd_interval(KW'(KMax < 16 ? KMax : 16), 2'd0));
    run_set("rate_mixed", set_sizes[5], 0, 0, 8);
    if (KMax >= 32) begin
      run_set("rate_k32_256qam", set_sizes[6], 0, 0, mzd_interval(KW'(32), 2'd3));
    end

    if (failures != 0) begin
      $fatal(1, "tb_tree k_max %0d: %0d test(s) failed", KMax, failures);
    end
    $display("tb_tree k_max %0d: all tests passed", KMax);
    $finish;
  end

endmodule
