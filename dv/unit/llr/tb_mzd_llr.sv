// =============================================================================
// tb_mzd_llr.sv : mzd_llr testbench against the Python record model
// =============================================================================

`ifndef TB_KMAX
`define TB_KMAX 32
`endif

module tb_mzd_llr;

  import mzd_pkg::*;

  // ===========================================================================
  // Build and limits
  // ===========================================================================

  localparam mzd_cfg_t Cfg = '{num_cells: 8, nr_max: 16, k_max: `TB_KMAX, num_engines: 2};
  localparam int NumCells = 8;
  localparam int NumEngines = 2;
  localparam int MaxVec = 4096;
  localparam int MaxJob = 1024;
  localparam int CycleLimit = 400000;
  localparam int Seed = 7411;

  localparam int PhRandom = 0;
  localparam int PhBacklog = 1;
  localparam int PhStream = 2;
  localparam int PhRound = 3;
  localparam int PhFlushPre = 4;
  localparam int PhFlushPost = 5;
  localparam int PhPass = 6;
  localparam int PhFlushTwo = 7;
  localparam int PhAfter = 8;

  typedef enum int {
    TRecords,
    TOrder,
    TCredits,
    TEvents,
    TRateIn,
    TRateOut,
    TCommitOrder,
    TFlush,
    TDcreditSat,
    TReset,
    TCount
  } test_e;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                                              clk;
  logic                                              rst_n;
  logic              [NumEngines-1:0]                tree_valid;
  mzd_tree_vec_t     [NumEngines-1:0]                tree_vec;
  logic              [NumEngines-1:0]                tree_ready;
  logic              [NumEngines-1:0]                job_done;
  logic                                              commit_valid;
  logic              [     CellW-1:0]                commit_cell;
  logic              [    OutAddrW:0]                commit_beats;
  logic                                              out_free_valid;
  logic              [     CellW-1:0]                out_free_cell;
  logic              [    OutAddrW:0]                out_free_beats;
  logic              [  NumCells-1:0]                drain_busy;
  logic              [  NumCells-1:0]                out_flush;
  logic              [  NumCells-1:0]                cell_enabled;
  logic              [  NumCells-1:0][ OutAddrW-1:0] ring_base_port;
  logic              [  NumCells-1:0][RingSizeW-1:0] ring_size_port;
  mzd_axis_out_req_t                                 axis_req;
  mzd_axis_out_rsp_t                                 axis_rsp;
  mzd_dcredit_req_t                                  dcredit_req;
  mzd_dcredit_rsp_t                                  dcredit_rsp;
  logic                                              dcredit_load_valid;
  logic              [     CellW-1:0]                dcredit_load_cell;
  logic              [  DcreditW-1:0]                dcredit_load_value;
  logic              [  NumCells-1:0][ DcreditW-1:0] dcredit_count;
  logic              [  NumCells-1:0]                ev_pivot;
  logic              [  NumCells-1:0]                ev_perm;
  logic              [  NumCells-1:0]                ev_dcredit_ovf;
  logic              [  NumCells-1:0]                ev_served;

  mzd_llr #(
      .Cfg(Cfg)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .tree_valid_i        (tree_valid),
      .tree_vec_i          (tree_vec),
      .tree_ready_o        (tree_ready),
      .job_done_o          (job_done),
      .commit_valid_i      (commit_valid),
      .commit_cell_i       (commit_cell),
      .commit_beats_i      (commit_beats),
      .out_free_valid_o    (out_free_valid),
      .out_free_cell_o     (out_free_cell),
      .out_free_beats_o    (out_free_beats),
      .drain_busy_o        (drain_busy),
      .out_flush_i         (out_flush),
      .cell_enabled_i      (cell_enabled),
      .ring_base_i         (ring_base_port),
      .ring_size_i         (ring_size_port),
      .axis_req_o          (axis_req),
      .axis_rsp_i          (axis_rsp),
      .dcredit_req_i       (dcredit_req),
      .dcredit_rsp_o       (dcredit_rsp),
      .dcredit_load_valid_i(dcredit_load_valid),
      .dcredit_load_cell_i (dcredit_load_cell),
      .dcredit_load_value_i(dcredit_load_value),
      .dcredit_count_o     (dcredit_count),
      .ev_pivot_o          (ev_pivot),
      .ev_perm_o           (ev_perm),
      .ev_dcredit_ovf_o    (ev_dcredit_ovf),
      .ev_served_o         (ev_served)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Stimulus files
  // ===========================================================================

  logic  [56*KLimit-1:0] vec_cand  [  MaxVec];
  logic  [8*BitsMax-1:0] vec_prior [  MaxVec];
  logic  [         73:0] vec_misc  [  MaxVec];
  logic  [        383:0] vec_record[  MaxVec];
  logic  [         35:0] jobs      [  MaxJob];
  logic  [         31:0] rings     [NumCells];
  logic  [         31:0] counts    [       2];
  int                    num_vec;
  int                    num_job;
  string                 vec_dir;

  function automatic int job_phase(int j);
    return int'(jobs[j][35:32]);
  endfunction
  function automatic int job_cell(int j);
    return int'(jobs[j][31:28]);
  endfunction
  function automatic int job_engine(int j);
    return int'(jobs[j][27:24]);
  endfunction
  function automatic int job_first(int j);
    return int'(jobs[j][23:8]);
  endfunction
  function automatic int job_nvec(int j);
    return int'(jobs[j][7:0]);
  endfunction
  function automatic int ring_base(int c);
    return int'(ring_base_port[c]);
  endfunction
  function automatic int ring_size(int c);
    return int'(ring_size_port[c]);
  endfunction
  function automatic int vec_beats(int v);
    return int'(mzd_rec_beats(vec_misc[v][41:40], vec_misc[v][39:38]));
  endfunction
  function automatic int job_beats(int j);
    return job_nvec(j) * vec_beats(job_first(j));
  endfunction

  // ===========================================================================
  // Testbench state
  // ===========================================================================

  typedef struct {
    int vec;
    int cell_id;
    int offset;
    bit last;
  } feed_t;

  feed_t feed_q          [NumEngines] [$];
  bit    tree_taken      [NumEngines];
  int    engine_jobs_q   [NumEngines] [$];
  int    cell_jobs_q     [  NumCells] [$];
  int    expect_q        [  NumCells] [$];
  int    free_cell_q     [         $];
  int    free_beats_q    [         $];
  int    record_log_q    [         $];
  int    commit_plan_q   [         $];
  int    expect_order_q  [         $];
  bit    job_is_done     [    MaxJob];
  int    write_off       [  NumCells];
  int    outstanding     [  NumCells];
  int    credit_model    [  NumCells];
  bit    commit_hold     [  NumCells];
  int    served_expect   [  NumCells];
  int    served_got      [  NumCells];
  int    pivot_expect    [  NumCells];
  int    pivot_got       [  NumCells];
  int    perm_expect     [  NumCells];
  int    perm_got        [  NumCells];
  int    sent_records    [  NumCells];
  int    jobs_done_count;
  int    next_job;
  int    phase;
  int    tready_percent;
  int    grant_percent;
  int    feed_percent;
  int    cycle;
  int    cur_cell;
  int    cur_vec;
  int    cur_beat;
  int    beats_total;
  int    records_total;

  int    errors          [    TCount];
  string first_error     [    TCount];
  string figures         [    TCount];

  // rate measurement
  int    last_accept     [NumEngines];
  int    interval_min    [NumEngines];
  int    interval_max    [NumEngines];
  int    interval_count  [NumEngines];
  bit    measure_in;
  bit    measure_out;
  int    window_start;
  int    window_beats;
  int    window_idle;

  // requests for the next cycle from the phase sequencer
  bit    flush_request   [  NumCells];
  int    grant_cell_q    [         $];
  int    grant_beats_q   [         $];
  int    load_cell_q     [         $];
  int    load_value_q    [         $];

  function automatic void fail(test_e test, string reason);
    if (errors[test] == 0) begin
      first_error[test] = $sformatf("cycle %0d: %s", cycle, reason);
    end
    errors[test]++;
  endfunction

  function automatic mzd_tree_vec_t build_vec(feed_t entry);
    mzd_tree_vec_t vec;
    logic [73:0] misc;
    int v;
    v                     = entry.vec;
    misc                  = vec_misc[v];
    vec                   = '0;
    vec.info.cell_id      = CellW'(entry.cell_id);
    vec.info.nt_m1        = misc[41:40];
    vec.info.bits_axis_m1 = misc[39:38];
    vec.info.k            = misc[37:32];
    vec.info.clip         = misc[31:24];
    vec.info.index        = misc[23:16];
    vec.info.tag          = misc[15:0];
    vec.info.out_base     = OutAddrW'(ring_base(entry.cell_id));
    vec.info.out_size     = RingSizeW'(ring_size(entry.cell_id));
    vec.info.out_offset   = OutAddrW'(entry.offset);
    vec.info.last         = entry.last;
    vec.flags.pivot       = misc[49];
    vec.flags.perm        = misc[48];
    vec.perm              = misc[73:50];
    vec.prior             = vec_prior[v];
    vec.count             = misc[47:42];
    vec.cand              = vec_cand[v];
    return vec;
  endfunction

  // ===========================================================================
  // Scheduler model: dispatch, retire and commit
  // ===========================================================================

  function automatic bit dispatch_one();
    int j;
    int c;
    int e;
    int beats;
    if (next_job >= num_job || job_phase(next_job) != phase) begin
      return 1'b0;
    end
    j = next_job;
    c = job_cell(j);
    e = job_engine(j);
    beats = job_beats(j);
    if (outstanding[c] + beats > ring_size(c) || feed_q[e].size() > 96) begin
      return 1'b0;
    end
    for (int i = 0; i < job_nvec(j); i++) begin
      feed_t entry;
      int v;
      v = job_first(j) + i;
      entry.vec    = v;
      entry.cell_id   = c;
      entry.offset = write_off[c];
      entry.last   = (i == job_nvec(j) - 1);
      feed_q[e].push_back(entry);
      expect_q[c].push_back(v);
      write_off[c] = (write_off[c] + vec_beats(v)) % ring_size(c);
      pivot_expect[c] += int'(vec_misc[v][49]);
      perm_expect[c] += int'(vec_misc[v][48]);
    end
    outstanding[c] += beats;
    engine_jobs_q[e].push_back(j);
    cell_jobs_q[c].push_back(j);
    next_job++;
    return 1'b1;
  endfunction

  function automatic int phase_jobs_left();
    int left;
    left = 0;
    for (int j = next_job; j < num_job; j++) begin
      if (job_phase(j) == phase) begin
        left++;
      end
    end
    return left;
  endfunction

  function automatic bit cell_quiet(int c);
    return expect_q[c].size() == 0 && cell_jobs_q[c].size() == 0;
  endfunction

  function automatic bit all_quiet();
    for (int c = 0; c < NumCells; c++) begin
      if (!cell_quiet(c)) begin
        return 1'b0;
      end
    end
    for (int e = 0; e < NumEngines; e++) begin
      if (feed_q[e].size() != 0 || engine_jobs_q[e].size() != 0) begin
        return 1'b0;
      end
    end
    return free_cell_q.size() == 0;
  endfunction

  // ===========================================================================
  // Cycle loop: drive at the falling edge, account the coming rising edge
  // ===========================================================================

  task automatic drive_and_check();
    int commit_pick;

    // tree inputs: valid holds until accepted
    for (int e = 0; e < NumEngines; e++) begin
      if (tree_taken[e]) begin
        tree_valid[e] = 1'b0;
        tree_taken[e] = 1'b0;
      end
      if (!tree_valid[e] && feed_q[e].size() != 0 && ($urandom_range(99) < feed_percent)) begin
        tree_valid[e] = 1'b1;
        tree_vec[e]   = build_vec(feed_q[e][0]);
      end
    end

    // commits: the next cell of the plan, else the oldest retired job of one
    // cell that is not held
    commit_valid = 1'b0;
    commit_pick  = -1;
    if (commit_plan_q.size() != 0) begin
      int c;
      c = commit_plan_q[0];
      if (cell_jobs_q[c].size() != 0 && job_is_done[cell_jobs_q[c][0]]) begin
        commit_pick = c;
        void'(commit_plan_q.pop_front());
      end
    end else begin
      for (int i = 0; i < NumCells; i++) begin
        int c;
        c = (cycle + i) % NumCells;
        if (commit_pick < 0 && !commit_hold[c] && cell_jobs_q[c].size() != 0 &&
            job_is_done[cell_jobs_q[c][0]] && ($urandom_range(
                99
            ) < 70)) begin
          commit_pick = c;
        end
      end
    end
    if (commit_pick >= 0) begin
      int j;
      j = cell_jobs_q[commit_pick].pop_front();
      commit_valid = 1'b1;
      commit_cell = CellW'(commit_pick);
      commit_beats = (OutAddrW + 1)'(job_beats(j));
    end

    // downstream credits
    dcredit_req = '0;
    if (grant_cell_q.size() != 0) begin
      dcredit_req.valid   = 1'b1;
      dcredit_req.cell_id = DestW'(grant_cell_q.pop_front());
      dcredit_req.beats   = CreditW'(grant_beats_q.pop_front());
    end else if ($urandom_range(99) < grant_percent) begin
      dcredit_req.valid   = 1'b1;
      dcredit_req.cell_id = DestW'($urandom_range(NumCells + 1));
      dcredit_req.beats   = CreditW'($urandom_range(1, 8));
    end
    dcredit_load_valid = 1'b0;
    if (load_cell_q.size() != 0) begin
      dcredit_load_valid = 1'b1;
      dcredit_load_cell  = CellW'(load_cell_q.pop_front());
      dcredit_load_value = DcreditW'(load_value_q.pop_front());
    end

    // flush requests wait for an idle drain
    out_flush = '0;
    for (int c = 0; c < NumCells; c++) begin
      if (flush_request[c] && !drain_busy[c]) begin
        out_flush[c] = 1'b1;
        flush_request[c] = 1'b0;
      end
    end

    axis_rsp.tready = ($urandom_range(99) < tready_percent);

    // ---- account the transfers of this cycle ----

    // the DUT takes credits at selection, never after the model
    for (int c = 0; c < NumCells; c++) begin
      if (int'(dcredit_count[c]) > credit_model[c]) begin
        fail(TCredits, $sformatf(
             "cell %0d credit count %0d above model %0d", c, dcredit_count[c], credit_model[c]));
      end
    end

    if (!dcredit_rsp.ready) begin
      fail(TCredits, "downstream credit ready low outside reset");
    end

    for (int e = 0; e < NumEngines; e++) begin
      if (tree_valid[e] && tree_ready[e]) begin
        void'(feed_q[e].pop_front());
        tree_taken[e] = 1'b1;
        if (measure_in) begin
          if (last_accept[e] >= 0) begin
            int gap;
            gap = cycle - last_accept[e];
            interval_min[e] = (interval_count[e] == 0 || gap < interval_min[e]) ? gap :
                interval_min[e];
            interval_max[e] = (gap > interval_max[e]) ? gap : interval_max[e];
            interval_count[e]++;
          end
          last_accept[e] = cycle;
        end
      end
      if (job_done[e]) begin
        if (engine_jobs_q[e].size() == 0) begin
          fail(TEvents, $sformatf("job_done on engine %0d without a job", e));
        end else begin
          job_is_done[engine_jobs_q[e].pop_front()] = 1'b1;
          jobs_done_count++;
        end
      end
    end

    for (int c = 0; c < NumCells; c++) begin
      pivot_got[c] += int'(ev_pivot[c]);
      perm_got[c] += int'(ev_perm[c]);
      served_got[c] += int'(ev_served[c]);
    end

    if (out_free_valid) begin
      if (free_cell_q.size() == 0) begin
        fail(TEvents, "out_free without a finished record");
      end else begin
        int c;
        int beats;
        c = free_cell_q.pop_front();
        beats = free_beats_q.pop_front();
        if (int'(out_free_cell) != c || int'(out_free_beats) != beats) begin
          fail(TEvents, $sformatf(
               "out_free cell %0d beats %0d, expected %0d %0d",
               out_free_cell,
               out_free_beats,
               c,
               beats
               ));
        end
        outstanding[c] -= beats;
      end
    end

    // credit model: grants and loads land together with the DUT
    if (dcredit_load_valid) begin
      credit_model[dcredit_load_cell] = int'(dcredit_load_value);
    end
    if (dcredit_req.valid && int'(dcredit_req.cell_id) < NumCells) begin
      int c;
      c = int'(dcredit_req.cell_id);
      credit_model[c] += int'(dcredit_req.beats);
      if (credit_model[c] > 65535) begin
        credit_model[c] = 65535;
      end
    end

    // output stream
    if (measure_out) begin
      if (axis_req.tvalid && axis_rsp.tready) begin
        window_beats++;
      end else begin
        window_idle++;
      end
    end
    if (axis_req.tvalid && axis_rsp.tready) begin
      int c;
      c = int'(axis_req.tdest);
      beats_total++;
      if (cur_cell < 0) begin
        if (c >= NumCells || expect_q[c].size() == 0) begin
          fail(TOrder, $sformatf("unexpected record on TDEST %0d", c));
          cur_vec = -1;
        end else begin
          cur_vec = expect_q[c][0];
          if (credit_model[c] < vec_beats(cur_vec)) begin
            fail(TCredits, $sformatf(
                 "cell %0d sent %0d beats holding %0d credits",
                 c,
                 vec_beats(
                     cur_vec
                 ),
                 credit_model[c]
                 ));
          end
          credit_model[c] -= vec_beats(cur_vec);
        end
        cur_cell = c;
        cur_beat = 0;
      end else if (c != cur_cell) begin
        fail(TOrder, $sformatf("record of cell %0d interrupted by cell %0d", cur_cell, c));
      end
      if (cur_vec >= 0) begin
        logic [OutBeatW-1:0] want;
        want = vec_record[cur_vec][OutBeatW*cur_beat+:OutBeatW];
        if (axis_req.tdata !== want) begin
          fail(TRecords, $sformatf(
               "cell %0d vector %0d beat %0d: got %h want %h",
               c,
               cur_vec,
               cur_beat,
               axis_req.tdata,
               want
               ));
        end
        if (axis_req.tlast !== (cur_beat == vec_beats(cur_vec) - 1)) begin
          fail(TOrder, $sformatf(
               "TLAST %0d on beat %0d of a %0d-beat record",
               axis_req.tlast,
               cur_beat,
               vec_beats(
                   cur_vec
               )
               ));
        end
      end
      cur_beat++;
      if (axis_req.tlast) begin
        if (cur_vec >= 0) begin
          void'(expect_q[cur_cell].pop_front());
          free_cell_q.push_back(cur_cell);
          free_beats_q.push_back(vec_beats(cur_vec));
          served_expect[cur_cell]++;
          sent_records[cur_cell]++;
          record_log_q.push_back(cur_cell);
          records_total++;
        end
        cur_cell = -1;
      end
    end

  endtask

  task automatic step();
    @(negedge clk);
    while (dispatch_one()) begin
    end
    drive_and_check();
    cycle++;
    if (cycle > CycleLimit) begin
      report_and_finish("cycle limit reached");
    end
  endtask

  // jobs of the phase dispatched and done on both engines
  task automatic wait_jobs_done(int limit);
    int start;
    start = cycle;
    while ((phase_jobs_left() != 0 || feed_q[0].size() != 0 || feed_q[1].size() != 0 ||
            engine_jobs_q[0].size() != 0 || engine_jobs_q[1].size() != 0) && cycle - start < limit) begin
      step();
    end
  endtask

  // Plans the commit of the next unplanned job of a cell and returns its
  // record count. Its records are expected next in the output unless the
  // cell is expected to be passed over.
  function automatic int plan_commit(int c, bit expect_now);
    int ahead;
    int j;
    ahead = 0;
    foreach (commit_plan_q[i]) begin
      if (commit_plan_q[i] == c) begin
        ahead++;
      end
    end
    if (cell_jobs_q[c].size() <= ahead) begin
      fail(TCommitOrder, $sformatf("no job of cell %0d left to commit", c));
      return 0;
    end
    j = cell_jobs_q[c][ahead];
    commit_plan_q.push_back(c);
    if (expect_now) begin
      for (int r = 0; r < job_nvec(j); r++) begin
        expect_order_q.push_back(c);
      end
    end
    return job_nvec(j);
  endfunction

  // the cells of the records sent since the log was cleared, against the plan
  function automatic void check_order(string what);
    if (record_log_q.size() != expect_order_q.size()) begin
      fail(TCommitOrder, $sformatf(
           "%s: %0d records sent, %0d expected", what, record_log_q.size(), expect_order_q.size()));
      return;
    end
    foreach (record_log_q[i]) begin
      if (record_log_q[i] != expect_order_q[i]) begin
        fail(TCommitOrder, $sformatf(
             "%s: record %0d of cell %0d, expected cell %0d",
             what,
             i,
             record_log_q[i],
             expect_order_q[i]
             ));
        return;
      end
    end
  endfunction

  task automatic wait_quiet(int limit);
    int start;
    start = cycle;
    while (!(all_quiet() && phase_jobs_left() == 0) && cycle - start < limit) begin
      step();
    end
  endtask

  // ===========================================================================
  // Report
  // ===========================================================================

  task automatic report_and_finish(string abort_reason);
    string names[TCount];
    int failed;
    names[TRecords]     = "llr_records";
    names[TOrder]       = "llr_order_tlast";
    names[TCredits]     = "llr_credits";
    names[TEvents]      = "llr_events";
    names[TRateIn]      = "llr_rate_in";
    names[TRateOut]     = "llr_rate_out";
    names[TCommitOrder] = "llr_commit_order";
    names[TFlush]       = "llr_flush";
    names[TDcreditSat]  = "llr_dcredit_sat";
    names[TReset]       = "llr_reset";
    if (abort_reason != "") begin
      for (int t = 0; t < TCount; t++) begin
        fail(test_e'(t), abort_reason);
      end
    end
    failed = 0;
    for (int t = 0; t < TCount; t++) begin
      if (figures[t] != "") begin
        $display("  %s: %s", names[t], figures[t]);
      end
    end
    for (int t = 0; t < TCount; t++) begin
      if (errors[t] == 0) begin
        $display("PASS %s", names[t]);
      end else begin
        $display("FAIL %s: %s (%0d errors)", names[t], first_error[t], errors[t]);
        failed++;
      end
    end
    if (failed != 0) begin
      $fatal(1, "%0d tests failed", failed);
    end
    $finish;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int start;
    int cells_seen;
    int backlog_beats;
    int flush_phase_sent;
    void'($urandom(Seed));
    if (!$value$plusargs("vec_dir=%s", vec_dir)) begin
      vec_dir = "vec";
    end
    counts[0] = '0;
    counts[1] = '0;
    $readmemh({vec_dir, "/vec_cand.hex"}, vec_cand);
    $readmemh({vec_dir, "/vec_prior.hex"}, vec_prior);
    $readmemh({vec_dir, "/vec_misc.hex"}, vec_misc);
    $readmemh({vec_dir, "/vec_record.hex"}, vec_record);
    $readmemh({vec_dir, "/jobs.hex"}, jobs);
    $readmemh({vec_dir, "/rings.hex"}, rings);
    $readmemh({vec_dir, "/counts.hex"}, counts);
    num_vec = int'(counts[0]);
    num_job = int'(counts[1]);
    if (num_vec == 0 || num_job == 0) begin
      $display("FAIL llr_records: no stimulus in %s", vec_dir);
      $fatal(1, "no stimulus");
    end
    for (int c = 0; c < NumCells; c++) begin
      ring_base_port[c] = OutAddrW'(rings[c][31:16]);
      ring_size_port[c] = RingSizeW'(rings[c][15:0]);
    end
    cell_enabled = '1;

    for (int t = 0; t < TCount; t++) begin
      errors[t] = 0;
      first_error[t] = "";
      figures[t] = "";
    end
    for (int c = 0; c < NumCells; c++) begin
      write_off[c] = 0;
      outstanding[c] = 0;
      credit_model[c] = 0;
      commit_hold[c] = 1'b0;
      flush_request[c] = 1'b0;
      served_expect[c] = 0;
      served_got[c] = 0;
      pivot_expect[c] = 0;
      pivot_got[c] = 0;
      perm_expect[c] = 0;
      perm_got[c] = 0;
      sent_records[c] = 0;
    end
    for (int e = 0; e < NumEngines; e++) begin
      tree_taken[e] = 1'b0;
      last_accept[e] = -1;
      interval_min[e] = 0;
      interval_max[e] = 0;
      interval_count[e] = 0;
    end
    for (int j = 0; j < MaxJob; j++) begin
      job_is_done[j] = 1'b0;
    end
    jobs_done_count = 0;
    next_job = 0;
    cycle = 0;
    cur_cell = -1;
    cur_vec = -1;
    beats_total = 0;
    records_total = 0;
    measure_in = 1'b0;
    measure_out = 1'b0;

    // ---- reset: nothing is accepted or sent ----
    rst_n = 1'b0;
    tree_valid = '0;
    tree_vec = '0;
    commit_valid = 1'b0;
    commit_cell = '0;
    commit_beats = '0;
    out_flush = '0;
    axis_rsp.tready = 1'b1;
    dcredit_req = '0;
    dcredit_load_valid = 1'b0;
    dcredit_load_cell = '0;
    dcredit_load_value = '0;
    repeat (5) begin
      @(negedge clk);
      if (tree_ready != '0 || axis_req.tvalid || dcredit_rsp.ready || job_done != '0 ||
          out_free_valid || ev_served != '0) begin
        fail(TReset, "valid or ready output high in reset");
      end
    end
    rst_n = 1'b1;
    @(negedge clk);
    if (axis_req.tvalid || job_done != '0 || out_free_valid || dcredit_count != '0 ||
        drain_busy != '0) begin
      fail(TReset, "outputs not idle after reset");
    end

    // ---- a ring change on an enabled cell must stop the run at a_ring_stable ----
    if ($test$plusargs("ring_violation")) begin
      repeat (4) step();
      ring_base_port[5] = ring_base_port[5] + 1'b1;
      repeat (4) step();
      $display("FAIL llr_ring_guard: ring change on an enabled cell was not flagged");
      $fatal(1, "ring change not flagged");
    end

    // ---- mixed traffic, random backpressure and credits ----
    phase = PhRandom;
    tready_percent = 70;
    grant_percent = 35;
    feed_percent = 60;
    wait_quiet(250000);
    if (!all_quiet() || phase_jobs_left() != 0) begin
      fail(TRecords, $sformatf(
           "random traffic did not finish, %0d records left",
           expect_q[0].size() + expect_q[1].size() + expect_q[2].size() +
                               expect_q[3].size() + expect_q[4].size() + expect_q[5].size() +
                               expect_q[6].size() + expect_q[7].size()
           ));
    end
    grant_percent = 0;
    repeat (20) step();
    for (int c = 0; c < NumCells; c++) begin
      if (int'(dcredit_count[c]) != credit_model[c]) begin
        fail(TCredits, $sformatf(
             "idle cell %0d count %0d, model %0d", c, dcredit_count[c], credit_model[c]));
      end
    end
    figures[TRecords] = $sformatf("random phase %0d records, %0d beats, %0d cycles", records_total,
                                  beats_total, cycle);

    // ---- backlog of one-beat records drained while both engines stream ----
    grant_percent = 0;
    tready_percent = 100;
    feed_percent = 100;
    for (int c = 0; c < NumCells; c++) begin
      load_cell_q.push_back(c);
      load_value_q.push_back(0);
    end
    repeat (10) step();
    phase = PhBacklog;
    commit_hold[0] = 1'b1;
    start = cycle;
    backlog_beats = beats_total;
    while (phase_jobs_left() != 0 || feed_q[0].size() != 0 || feed_q[1].size() != 0 ||
           engine_jobs_q[0].size() != 0 || engine_jobs_q[1].size() != 0) begin
      step();
      if (cycle - start > 20000) begin
        fail(TRateOut, "backlog jobs did not finish");
        break;
      end
    end
    repeat (20) step();
    if (beats_total != backlog_beats) begin
      fail(TRateOut, "records sent before their commit");
    end
    load_cell_q.push_back(0);
    load_value_q.push_back(60000);
    load_cell_q.push_back(7);
    load_value_q.push_back(60000);
    repeat (2) step();
    phase = PhStream;
    for (int e = 0; e < NumEngines; e++) begin
      last_accept[e] = -1;
      interval_count[e] = 0;
    end
    measure_in = 1'b1;
    commit_hold[0] = 1'b0;
    while (beats_total == 0 || !(axis_req.tvalid)) begin
      step();
    end
    window_beats = 0;
    window_idle = 0;
    measure_out = 1'b1;
    start = cycle;
    while (expect_q[0].size() != 0 && cycle - start < 20000) begin
      step();
    end
    measure_out = 1'b0;
    figures[TRateOut] = $sformatf("one-beat backlog: %0d beats in %0d cycles", window_beats,
                                  window_beats + window_idle);
    if (window_idle != 0) begin
      fail(TRateOut, $sformatf("%0d idle cycles while the one-beat backlog drained", window_idle));
    end
    wait_quiet(50000);
    measure_in = 1'b0;
    figures[TRateIn] = $sformatf(
        "engine 0 interval %0d..%0d over %0d, engine 1 %0d..%0d over %0d",
        interval_min[0],
        interval_max[0],
        interval_count[0],
        interval_min[1],
        interval_max[1],
        interval_count[1]
    );
    for (int e = 0; e < NumEngines; e++) begin
      if (interval_count[e] < 90 || interval_min[e] != 8 || interval_max[e] != 8) begin
        fail(TRateIn, $sformatf(
             "engine %0d accepted every %0d..%0d cycles over %0d vectors",
             e,
             interval_min[e],
             interval_max[e],
             interval_count[e]
             ));
      end
    end

    // ---- commit order of three cells holding credits, two-beat records ----
    for (int c = 0; c < 3; c++) begin
      load_cell_q.push_back(c);
      load_value_q.push_back(2000);
      commit_hold[c] = 1'b1;
    end
    repeat (4) step();
    phase = PhRound;
    wait_jobs_done(20000);
    repeat (10) step();
    record_log_q.delete();
    expect_order_q.delete();
    for (int k = 0; k < 6; k++) begin
      void'(plan_commit(k % 3, 1'b1));
    end
    while (axis_req.tvalid == 1'b0) begin
      step();
    end
    window_beats = 0;
    window_idle  = 0;
    measure_out  = 1'b1;
    while (expect_q[0].size() != 0 && expect_q[1].size() != 0 && expect_q[2].size() != 0) begin
      step();
    end
    measure_out = 1'b0;
    figures[TRateOut] = {
      figures[TRateOut],
      $sformatf(
          ", two-beat records of three cells: %0d beats in %0d cycles",
          window_beats,
          window_beats + window_idle
      )
    };
    if (window_idle != 0) begin
      fail(TRateOut, $sformatf("%0d idle cycles with three cells backlogged", window_idle));
    end
    wait_quiet(20000);
    check_order("six jobs committed one per cycle");
    figures[TCommitOrder] =
        $sformatf("%0d records of six jobs of three cells in commit order", record_log_q.size());

    // ---- a cell without credits is passed over and keeps its place ----
    begin
      int passed_records;
      int later_records;
      int ahead;
      int run;
      load_cell_q.push_back(0);
      load_value_q.push_back(2000);
      load_cell_q.push_back(1);
      load_value_q.push_back(0);
      load_cell_q.push_back(2);
      load_value_q.push_back(2000);
      repeat (4) step();
      phase = PhPass;
      wait_jobs_done(20000);
      repeat (10) step();
      record_log_q.delete();
      expect_order_q.delete();
      void'(plan_commit(0, 1'b1));
      passed_records = plan_commit(1, 1'b0);
      void'(plan_commit(2, 1'b1));
      void'(plan_commit(0, 1'b1));
      later_records = job_nvec(cell_jobs_q[2][1]);
      start = cycle;
      while ((expect_q[0].size() != 0 || expect_q[2].size() > later_records) &&
             cycle - start < 5000) begin
        step();
      end
      repeat (10) step();
      check_order("cell 1 without credits");

      // a later job of cell 2 starts, then cell 1 receives credits
      record_log_q.delete();
      void'(plan_commit(2, 1'b0));
      start = cycle;
      while (record_log_q.size() == 0 && cycle - start < 5000) begin
        step();
      end
      grant_cell_q.push_back(1);
      grant_beats_q.push_back(2000);
      wait_quiet(20000);
      ahead = 0;
      while (ahead < record_log_q.size() && record_log_q[ahead] == 2) begin
        ahead++;
      end
      run = 0;
      while (ahead + run < record_log_q.size() && record_log_q[ahead+run] == 1) begin
        run++;
      end
      if (ahead < 1 || ahead > 3 || run != passed_records ||
          record_log_q.size() != passed_records + later_records) begin
        fail(TCommitOrder, $sformatf(
             "credits for the passed-over cell: %0d younger records, then %0d of %0d of the cell, %0d in all",
             ahead,
             run,
             passed_records,
             record_log_q.size()
             ));
      end
      for (int i = ahead + run; i < record_log_q.size(); i++) begin
        if (record_log_q[i] != 2) begin
          fail(TCommitOrder, $sformatf(
               "record %0d of cell %0d after the passed-over job", i, record_log_q[i]));
        end
      end
      figures[TCommitOrder] = {
        figures[TCommitOrder],
        $sformatf(", passed-over job sent whole after %0d records of a younger job", ahead)
      };
    end

    // ---- flush of a cell holding two committed jobs ----
    load_cell_q.push_back(1);
    load_value_q.push_back(0);
    repeat (2) step();
    phase = PhFlushTwo;
    wait_jobs_done(20000);
    repeat (10) step();
    record_log_q.delete();
    expect_order_q.delete();
    void'(plan_commit(1, 1'b0));
    void'(plan_commit(0, 1'b1));
    void'(plan_commit(1, 1'b0));
    void'(plan_commit(2, 1'b1));
    start = cycle;
    while ((expect_q[0].size() != 0 || expect_q[2].size() != 0) && cycle - start < 5000) begin
      step();
    end
    repeat (10) step();
    check_order("two jobs of cell 1 held");
    if (cell_jobs_q[1].size() != 0 || expect_q[1].size() == 0 || drain_busy[1]) begin
      fail(TFlush, "cell 1 does not hold two committed jobs");
    end
    flush_request[1] = 1'b1;
    while (flush_request[1]) begin
      step();
    end
    begin
      int dropped;
      dropped = expect_q[1].size();
      expect_q[1].delete();
      outstanding[1] = 0;
      write_off[1]   = 0;
      load_cell_q.push_back(1);
      load_value_q.push_back(2000);
      repeat (4) step();
      record_log_q.delete();
      expect_order_q.delete();
      phase = PhAfter;
      wait_jobs_done(20000);
      repeat (10) step();
      for (int c = 0; c < 3; c++) begin
        void'(plan_commit(c, 1'b1));
      end
      wait_quiet(20000);
      check_order("commits after the flush");
      figures[TCommitOrder] = {
        figures[TCommitOrder],
        $sformatf(
            ", %0d records of two jobs flushed, then %0d records in commit order",
            dropped,
            record_log_q.size()
        )
      };
    end
    for (int c = 0; c < 3; c++) begin
      commit_hold[c] = 1'b0;
    end

    // ---- flush of cell 3 with records left unsent ----
    load_cell_q.push_back(3);
    load_value_q.push_back(5);
    repeat (2) step();
    flush_phase_sent = sent_records[3];
    phase = PhFlushPre;
    start = cycle;
    while ((phase_jobs_left() != 0 || cell_jobs_q[3].size() != 0) && cycle - start < 20000) begin
      step();
    end
    repeat (40) step();
    begin
      int sent_before;
      int dropped;
      int head_beats;
      sent_before = sent_records[3];
      dropped = expect_q[3].size();
      if (dropped == 0) begin
        fail(TFlush, "nothing left to flush");
      end
      // Credits land one cycle ahead of the flush, so the drain starts the
      // head record in the flush cycle and must cancel it.
      head_beats = vec_beats(expect_q[3][0]);
      grant_cell_q.push_back(3);
      grant_beats_q.push_back(RecBeatsMax);
      step();
      flush_request[3] = 1'b1;
      while (flush_request[3]) begin
        step();
      end
      if (drain_busy[3]) begin
        fail(TFlush, "drain busy right after the flush");
      end
      expect_q[3].delete();
      outstanding[3] = 0;
      write_off[3] = 0;
      cell_enabled[3] = 1'b0;
      step();
      if (int'(dcredit_count[3]) != credit_model[3] - head_beats) begin
        fail(TFlush, $sformatf(
             "no record started in the flush cycle, count %0d, model %0d",
             dcredit_count[3],
             credit_model[3]
             ));
      end
      step();
      if (int'(dcredit_count[3]) != credit_model[3] || drain_busy[3]) begin
        fail(TFlush, $sformatf(
             "cancelled record left count %0d, model %0d, busy %0d",
             dcredit_count[3],
             credit_model[3],
             drain_busy[3]
             ));
      end

      // move the ring of the disabled cell inside its old region
      ring_base_port[3] = ring_base_port[3] + OutAddrW'(4);
      ring_size_port[3] = ring_size_port[3] - RingSizeW'(4);
      repeat (3) step();
      cell_enabled[3] = 1'b1;
      repeat (26) step();
      if (sent_records[3] != sent_before || cur_cell == 3) begin
        fail(TFlush, "records sent after the flush");
      end
      phase = PhFlushPost;
      grant_cell_q.push_back(3);
      grant_beats_q.push_back(100);
      wait_quiet(20000);
      figures[TFlush] = $sformatf(
          "%0d records sent, %0d dropped (%0d-beat head cancelled), %0d sent after flush to a ring at %0d, %0d beats",
          sent_before - flush_phase_sent,
          dropped,
          head_beats,
          sent_records[3] - sent_before,
          ring_base(
              3
          ),
          ring_size(
              3
          )
      );
      if (sent_records[3] - sent_before != 18 || !cell_quiet(3)) begin
        fail(TFlush, $sformatf(
             "%0d records after the flush, expected 18", sent_records[3] - sent_before));
      end
    end

    // ---- credit count load and saturation ----
    begin
      int ovf_pulses;
      load_cell_q.push_back(6);
      load_value_q.push_back(65530);
      step();
      step();
      if (dcredit_count[6] != 16'd65530) begin
        fail(TDcreditSat, $sformatf("load gave %0d", dcredit_count[6]));
      end
      ovf_pulses = 0;
      grant_cell_q.push_back(6);
      grant_beats_q.push_back(10);
      grant_cell_q.push_back(6);
      grant_beats_q.push_back(1);
      grant_cell_q.push_back(9);
      grant_beats_q.push_back(7);
      repeat (6) begin
        step();
        ovf_pulses += int'(ev_dcredit_ovf[6]);
        if (ev_dcredit_ovf & ~8'h40) begin
          fail(TDcreditSat, "overflow event on another cell");
        end
      end
      if (dcredit_count[6] != 16'hFFFF || ovf_pulses != 2) begin
        fail(
            TDcreditSat, $sformatf(
            "count %0d with %0d overflow events, expected 65535 and 2", dcredit_count[6], ovf_pulses
            ));
      end
      load_cell_q.push_back(6);
      load_value_q.push_back(7);
      step();
      step();
      if (dcredit_count[6] != 16'd7) begin
        fail(TDcreditSat, $sformatf("reload gave %0d", dcredit_count[6]));
      end
      figures[TDcreditSat] = $sformatf("65530 + 10 -> %0d, %0d overflow events", 65535, ovf_pulses);
    end

    // ---- totals ----
    repeat (20) step();
    for (int c = 0; c < NumCells; c++) begin
      if (int'(dcredit_count[c]) != credit_model[c]) begin
        fail(TCredits, $sformatf(
             "final cell %0d count %0d, model %0d", c, dcredit_count[c], credit_model[c]));
      end
      if (served_got[c] != served_expect[c]) begin
        fail(TEvents, $sformatf(
             "cell %0d served %0d, expected %0d", c, served_got[c], served_expect[c]));
      end
      if (pivot_got[c] != pivot_expect[c] || perm_got[c] != perm_expect[c]) begin
        fail(TEvents, $sformatf(
             "cell %0d pivot %0d/%0d perm %0d/%0d events",
             c,
             pivot_got[c],
             pivot_expect[c],
             perm_got[c],
             perm_expect[c]
             ));
      end
    end
    if (next_job != num_job || jobs_done_count != num_job || !all_quiet()) begin
      fail(TRecords, $sformatf(
           "%0d of %0d jobs dispatched, %0d done", next_job, num_job, jobs_done_count));
    end
    figures[TEvents] = $sformatf(
        "%0d job_done, %0d served, %0d pivot, %0d perm events",
        jobs_done_count,
        served_got.sum(),
        pivot_got.sum(),
        perm_got.sum()
    );
    figures[TOrder] =
        $sformatf("%0d records, %0d beats in %0d cycles", records_total, beats_total, cycle);
    flush_after_check();
    report_and_finish("");
  end

  // ===========================================================================
  // Flush one cycle after the idle check
  // ===========================================================================

  // a job of the stimulus sent again, to the given cell
  function automatic void resend_job(int j, int c);
    int e;
    e = job_engine(j);
    job_is_done[j] = 1'b0;
    for (int i = 0; i < job_nvec(j); i++) begin
      feed_t entry;
      entry.vec     = job_first(j) + i;
      entry.cell_id = c;
      entry.offset  = write_off[c];
      entry.last    = (i == job_nvec(j) - 1);
      feed_q[e].push_back(entry);
      expect_q[c].push_back(entry.vec);
      write_off[c] = (write_off[c] + vec_beats(entry.vec)) % ring_size(c);
    end
    outstanding[c] += job_beats(j);
    engine_jobs_q[e].push_back(j);
    cell_jobs_q[c].push_back(j);
  endfunction

  // As the scheduler does, the flush is pulsed in the cycle after drain_busy
  // was seen low. Credits land so that the drain selects the head record in
  // that check cycle (delay 1) or in the pulse cycle (delay 0).
  task automatic flush_after_check();
    int cell_id;
    int job_for[4];
    int cancelled;
    int sent_before;
    int start;
    bit busy_seen;
    cell_id = 1;
    cancelled = 0;
    tready_percent = 100;
    grant_percent = 0;

    // smallest job of each record length that fits the ring
    for (int b = 1; b <= 3; b++) begin
      job_for[b] = -1;
      for (int j = 0; j < num_job; j++) begin
        if (vec_beats(job_first(j)) != b || job_beats(j) > ring_size(cell_id)) begin
          continue;
        end
        if (job_for[b] < 0 || job_nvec(j) < job_nvec(job_for[b])) begin
          job_for[b] = j;
        end
      end
      if (job_for[b] < 0) begin
        fail(TFlush, $sformatf("no job of %0d-beat records for the check-cycle flush", b));
      end
    end

    for (int b = 1; b <= 3; b++) begin
      for (int delay = 0; delay <= 1; delay++) begin
        if (job_for[b] < 0) begin
          continue;
        end

        // committed records with a known head and no credits
        load_cell_q.push_back(cell_id);
        load_value_q.push_back(0);
        repeat (2) step();
        resend_job(job_for[b], cell_id);
        start = cycle;
        while (cell_jobs_q[cell_id].size() != 0 && cycle - start < 5000) begin
          step();
        end
        repeat (10) step();
        sent_before = sent_records[cell_id];

        // credits for the head, the idle check, then the pulse
        grant_cell_q.push_back(cell_id);
        grant_beats_q.push_back(b);
        step();
        step();
        busy_seen = drain_busy[cell_id];
        if (busy_seen) begin
          fail(TFlush, $sformatf("drain busy before the %0d-beat head was sent", b));
        end else if (delay == 0) begin
          out_flush[cell_id] = 1'b1;
        end
        step();
        if (int'(dcredit_count[cell_id]) != credit_model[cell_id] - b) begin
          fail(TFlush, $sformatf("%0d-beat head not selected, delay %0d", b, delay));
        end
        if (!busy_seen && delay == 1) begin
          out_flush[cell_id] = 1'b1;
        end
        expect_q[cell_id].delete();
        outstanding[cell_id] = 0;
        write_off[cell_id]   = 0;

        // the head is cancelled whole and its credits return
        repeat (20) step();
        if (int'(dcredit_count[cell_id]) != credit_model[cell_id] || drain_busy[cell_id] ||
            sent_records[cell_id] != sent_before || cur_cell == cell_id) begin
          fail(TFlush, $sformatf(
               "%0d-beat head, delay %0d: count %0d, model %0d, busy %0d, %0d records sent",
               b,
               delay,
               dcredit_count[cell_id],
               credit_model[cell_id],
               drain_busy[cell_id],
               sent_records[cell_id] - sent_before
               ));
        end else begin
          cancelled++;
        end
      end
    end

    // the cell sends again from the start of its ring
    if (job_for[3] >= 0) begin
      int records;
      records = job_nvec(job_for[3]);
      sent_before = sent_records[cell_id];
      resend_job(job_for[3], cell_id);
      grant_cell_q.push_back(cell_id);
      grant_beats_q.push_back(job_beats(job_for[3]));
      wait_quiet(5000);
      if (sent_records[cell_id] - sent_before != records || !cell_quiet(cell_id)) begin
        fail(TFlush, $sformatf(
             "%0d records after the check-cycle flushes, expected %0d",
             sent_records[cell_id] - sent_before,
             records
             ));
      end
    end
    figures[TFlush] = {
      figures[TFlush],
      $sformatf(", %0d heads selected in or one cycle before the pulse cancelled whole", cancelled)
    };
  endtask

endmodule
