// =============================================================================
// tb_order.sv : self-checking testbench of mzd_order
// =============================================================================

module tb_order;

  import mzd_pkg::*;

  localparam int unsigned KeyDims = DimMax;
  localparam int unsigned TimeoutBase = 4000;
  localparam int unsigned TimeoutPerVec = 400;
  localparam int unsigned Seed = 7;

  // ===========================================================================
  // Expected values of one vector
  // ===========================================================================
  typedef struct packed {
    logic [KeyDims-1:0][31:0] key;
    logic [31:0]              key_tol;
    logic [KeyDims-1:0][31:0] r;
    logic [31:0]              r_tol;
    logic [3:0]               nt;
    logic                     order_complex;
    logic                     reuse;
    logic                     strict;
    logic [15:0]              job;
  } aux_t;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                        clk;
  logic                        rst_n;
  logic                        job_valid;
  mzd_job_t                    job;
  logic                        job_ready;
  logic                        ctx_valid;
  mzd_ctx_word_t               ctx;
  logic                        ctx_ready;
  logic                        beat_valid;
  logic          [InBeatW-1:0] beat_data;
  logic                        beat_ready;
  logic                        chol_valid;
  mzd_chol_job_t               chol_job;
  logic                        chol_ready;
  logic                        vec_valid;
  mzd_ord_vec_t                vec;
  logic                        vec_ready;

  mzd_order #(
      .Cfg(MzdCfgDefault)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .job_valid_i     (job_valid),
      .job_i           (job),
      .job_ready_o     (job_ready),
      .ctx_valid_i     (ctx_valid),
      .ctx_i           (ctx),
      .ctx_ready_o     (ctx_ready),
      .beat_valid_i    (beat_valid),
      .beat_data_i     (beat_data),
      .beat_ready_o    (beat_ready),
      .chol_job_valid_o(chol_valid),
      .chol_job_o      (chol_job),
      .chol_job_ready_i(chol_ready),
      .vec_valid_o     (vec_valid),
      .vec_o           (vec),
      .vec_ready_i     (vec_ready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int unsigned cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Group storage
  // ===========================================================================
  mzd_job_t                    jobs           [$];
  logic         [CtxWordW-1:0] ctx_words      [$];
  logic         [ InBeatW-1:0] beats          [$];
  mzd_ord_vec_t                exp_vec        [$];
  aux_t                        exp_aux        [$];

  string                       group_name;
  int                          vec_pct;
  int                          chol_pct;
  int                          gap_pct;
  int                          interval;
  int                          failures;
  int                          total_failures;

  // figures of the running group
  int                          received;
  int                          r_seen;
  int                          chol_seen;
  int                          mf_err_max;
  int                          r_err_max;
  int                          near_ties;
  int                          gap_min;
  int                          gap_max;
  longint                      gap_sum;
  int                          gap_count;
  int                          last_fire;
  string                       first_error;

  function automatic void fail(string msg);
    if (failures == 0) first_error = msg;
    failures++;
  endfunction

  // ===========================================================================
  // Stimulus file
  // ===========================================================================
  int fd;

  function automatic bit read_group();
    string kind;
    int code;
    mzd_job_t jw;
    logic [CtxWordW-1:0] data;
    int word;
    logic [$bits(mzd_ord_vec_t)-1:0] ev;
    aux_t aux;
    int nt, cm, reuse, strict;
    int value;
    jobs.delete();
    ctx_words.delete();
    beats.delete();
    exp_vec.delete();
    exp_aux.delete();
    code = $fscanf(fd, "%s", kind);
    if (code != 1) return 0;
    if (kind != "test") $fatal(1, "stimulus: expected a test line, got %s", kind);
    code = $fscanf(fd, "%s %d %d %d %d", group_name, vec_pct, chol_pct, gap_pct, interval);
    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) $fatal(1, "stimulus: group %s not closed", group_name);
      if (kind == "end") break;
      if (kind == "job") begin
        code = $fscanf(fd, "%h", jw);
        jobs.push_back(jw);
      end else if (kind == "ctx") begin
        code = $fscanf(fd, "%d %h", word, data);
        ctx_words.push_back(data);
      end else if (kind == "beat") begin
        code = $fscanf(fd, "%h", data);
        beats.push_back(data);
      end else if (kind == "exp") begin
        code = $fscanf(fd, "%h %d %d %d %d", ev, nt, cm, reuse, strict);
        aux = '0;
        aux.nt = 4'(nt);
        aux.order_complex = cm[0];
        aux.reuse = reuse[0];
        aux.strict = strict[0];
        aux.job = 16'(jobs.size() - 1);
        exp_vec.push_back(mzd_ord_vec_t'(ev));
        exp_aux.push_back(aux);
      end else if (kind == "key") begin
        aux = exp_aux.pop_back();
        for (int d = 0; d < KeyDims; d++) begin
          code = $fscanf(fd, "%d", value);
          aux.key[d] = value;
        end
        code = $fscanf(fd, "%d", value);
        aux.key_tol = value;
        exp_aux.push_back(aux);
      end else if (kind == "r") begin
        aux = exp_aux.pop_back();
        for (int d = 0; d < KeyDims; d++) begin
          code = $fscanf(fd, "%d", value);
          aux.r[d] = value;
        end
        code = $fscanf(fd, "%d", value);
        aux.r_tol = value;
        exp_aux.push_back(aux);
      end else begin
        $fatal(1, "stimulus: unknown record %s", kind);
      end
    end
    return 1;
  endfunction

  // ===========================================================================
  // Drivers
  // ===========================================================================
  task automatic drive_jobs();
    for (int j = 0; j < jobs.size(); j++) begin
      @(negedge clk);
      job_valid = 1'b1;
      job = jobs[j];
      #1;
      while (!job_ready) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
      @(negedge clk);
      job_valid = 1'b0;
      for (int w = 0; w < CtxStreamWords; w++) begin
        ctx_valid = 1'b1;
        ctx.word  = CtxWordIdxW'(w);
        ctx.data  = ctx_words[j*CtxStreamWords+w];
        #1;
        while (!ctx_ready) begin
          @(negedge clk);
          #1;
        end
        @(posedge clk);
        @(negedge clk);
      end
      ctx_valid = 1'b0;
    end
  endtask

  task automatic drive_beats();
    for (int b = 0; b < beats.size(); b++) begin
      @(negedge clk);
      while ($urandom_range(
          99
      ) < gap_pct) begin
        beat_valid = 1'b0;
        @(negedge clk);
      end
      beat_valid = 1'b1;
      beat_data  = beats[b];
      #1;
      while (!beat_ready) begin
        @(negedge clk);
        #1;
      end
      @(posedge clk);
    end
    @(negedge clk);
    beat_valid = 1'b0;
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================
  function automatic int iabs(int x);
    return x < 0 ? -x : x;
  endfunction

  function automatic string perm_text(logic [PermW-1:0] p);
    string s;
    s = "[";
    for (int i = 0; i < DimMax; i++) begin
      s = {s, $sformatf("%0d%s", p[3*i+:3], i == DimMax - 1 ? "]" : ",")};
    end
    return s;
  endfunction

  // A computed permutation that differs from the model is accepted only if
  // every inversion is between keys within the stated tolerance.
  function automatic string check_perm(logic [PermW-1:0] got, logic [PermW-1:0] want, aux_t aux);
    int n;
    logic [DimMax-1:0] seen;
    int a, b;
    if (got == want) return "";
    if (aux.reuse || aux.strict) return "perm differs";
    n = 2 * int'(aux.nt);
    seen = '0;
    for (int i = 0; i < DimMax; i++) begin
      seen[got[3*i+:3]] = 1'b1;
      if (i >= n && got[3*i+:3] != 3'(i)) return "perm tail not identity";
    end
    if (seen != '1) return "perm not a bijection";
    if (aux.order_complex) begin
      for (int i = 0; i < n; i += 2) begin
        if (int'(got[3*(i+1)+:3]) != int'(got[3*i+:3]) + int'(aux.nt)) return "perm splits a layer";
      end
    end
    for (int i = 0; i < n; i++) begin
      for (int j = i + 1; j < n; j++) begin
        a = int'(aux.key[got[3*i+:3]]);
        b = int'(aux.key[got[3*j+:3]]);
        if (longint'(a) + longint'(aux.key_tol) < longint'(b)) return "perm out of order";
      end
    end
    near_ties++;
    return "";
  endfunction

  task automatic check_vector(mzd_ord_vec_t got, mzd_ord_vec_t want, aux_t aux, int index);
    string why;
    if (got.info != want.info) begin
      fail($sformatf("vector %0d info %h, expected %h", index, got.info, want.info));
    end
    if (got.flags != want.flags) begin
      fail($sformatf("vector %0d flags %b, expected %b", index, got.flags, want.flags));
    end
    if (got.prior != want.prior) begin
      fail($sformatf("vector %0d priors differ", index));
    end
    for (int d = 0; d < DimMax; d++) begin
      int err;
      err = iabs(int'($signed(got.mf[d])) - int'($signed(want.mf[d])));
      if (err > mf_err_max) mf_err_max = err;
      if (err > 1)
        fail($sformatf(
             "vector %0d mf[%0d] %0d, expected %0d",
             index,
             d,
             $signed(
                 got.mf[d]
             ),
             $signed(
                 want.mf[d]
             )
             ));
    end
    why = check_perm(got.perm, want.perm, aux);
    if (why != "") begin
      fail($sformatf(
           "vector %0d %s: %s, expected %s", index, why, perm_text(got.perm), perm_text(want.perm)
           ));
    end
  endtask

  // ===========================================================================
  // Monitors
  // ===========================================================================
  bit running;

  initial begin
    vec_ready  = 1'b0;
    chol_ready = 1'b0;
    forever begin
      @(negedge clk);
      vec_ready  = running && ($urandom_range(99) < vec_pct);
      chol_ready = running && ($urandom_range(99) < chol_pct);
      #1;
      if (running && vec_valid && vec_ready) begin
        if (received >= exp_vec.size()) begin
          fail("more vectors than expected");
        end else begin
          if (int'(exp_aux[received].job) >= chol_seen) begin
            fail($sformatf("vector %0d before its Cholesky job", received));
          end
          check_vector(vec, exp_vec[received], exp_aux[received], received);
          if (received > 0) begin
            int gap;
            gap = int'(cycle) - last_fire;
            if (gap < gap_min) gap_min = gap;
            if (gap > gap_max) gap_max = gap;
            gap_sum += gap;
            gap_count++;
          end
          last_fire = int'(cycle);
        end
        received++;
      end
      if (running && chol_valid && chol_ready) begin
        if (chol_seen >= jobs.size()) begin
          fail("more Cholesky jobs than jobs");
        end else begin
          for (int i = 0; i < DimMax; i++) begin
            if (chol_job.gram[i] != ctx_words[chol_seen*CtxStreamWords+CtxGramWord+i]) begin
              fail($sformatf("Cholesky job %0d gram row %0d", chol_seen, i));
            end
          end
          if (chol_job.inv_sigma != ctx_words[chol_seen*CtxStreamWords][RecipW-1:0]) begin
            fail($sformatf("Cholesky job %0d inv_sigma", chol_seen));
          end
        end
        chol_seen++;
      end
      if (running && dut.u_mmse.done_o) begin
        if (r_seen < exp_aux.size()) begin
          aux_t aux;
          aux = exp_aux[r_seen];
          for (int d = 0; d < DimMax; d++) begin
            int got, err;
            got = int'($signed(dut.u_mmse.r_o[d]));
            err = iabs(got - int'(aux.r[d]));
            if (d < 2 * int'(aux.nt)) begin
              if (err > r_err_max) r_err_max = err;
              if (err > int'(aux.r_tol)) begin
                fail($sformatf(
                     "vector %0d r[%0d] %0d, expected %0d (tolerance %0d LSB)",
                     r_seen,
                     d,
                     got,
                     aux.r[d],
                     aux.r_tol
                     ));
              end
            end
          end
        end
        r_seen++;
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  string stim_path;

  initial begin
    void'($urandom(Seed));
    job_valid      = 1'b0;
    ctx_valid      = 1'b0;
    beat_valid     = 1'b0;
    job            = '0;
    ctx            = '0;
    beat_data      = '0;
    running        = 1'b0;
    cycle          = 0;
    total_failures = 0;
    rst_n          = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "no +stim= file");
    fd = $fopen(stim_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", stim_path);

    while (read_group()) begin
      int unsigned start;
      int unsigned limit;
      failures    = 0;
      received    = 0;
      r_seen      = 0;
      chol_seen   = 0;
      mf_err_max  = 0;
      r_err_max   = 0;
      near_ties   = 0;
      gap_min     = 1 << 30;
      gap_max     = 0;
      gap_sum     = 0;
      gap_count   = 0;
      first_error = "";
      start       = cycle;
      limit       = TimeoutBase + TimeoutPerVec * exp_vec.size();
      running     = 1'b1;
      fork
        drive_jobs();
        drive_beats();
      join_none
      while (received < exp_vec.size() && cycle - start < limit) @(posedge clk);
      repeat (20) @(posedge clk);
      running = 1'b0;
      disable fork;
      job_valid  = 1'b0;
      ctx_valid  = 1'b0;
      beat_valid = 1'b0;

      if (received != exp_vec.size()) begin
        fail($sformatf("timeout: %0d of %0d vectors", received, exp_vec.size()));
      end
      if (r_seen != exp_vec.size())
        fail($sformatf("%0d MMSE results for %0d vectors", r_seen, exp_vec.size()));
      if (chol_seen != jobs.size())
        fail($sformatf("%0d Cholesky jobs for %0d jobs", chol_seen, jobs.size()));
      if (interval != 0 && gap_count > 0 && (gap_min != interval || gap_max != interval)) begin
        fail($sformatf("interval %0d..%0d cycles, expected %0d", gap_min, gap_max, interval));
      end

      $display(
          "INFO %s: jobs %0d vectors %0d cycles %0d mf_err %0d LSB r_err %0d LSB near_ties %0d interval min %0d max %0d mean %0.2f",
          group_name, jobs.size(), received, cycle - start, mf_err_max, r_err_max, near_ties,
          gap_count ? gap_min : 0, gap_max, gap_count ? real'(gap_sum) / gap_count : 0.0);
      if (failures == 0) begin
        $display("PASS %s", group_name);
      end else begin
        $display("FAIL %s: %s (%0d errors)", group_name, first_error, failures);
        total_failures++;
      end
    end

    if (total_failures != 0) $fatal(1, "%0d group(s) failed", total_failures);
    $finish;
  end

endmodule
