// =============================================================================
// tb_mzd_sched_tests.svh : directed and long-run mzd_sched tests
// =============================================================================

// ===========================================================================
// Helpers
// ===========================================================================

task automatic setup_cell(input int c, input int weight, input int mod_m1, input int in_base,
                          input int in_size, input int out_base, input int out_size);
  cell_cfg[c].weight = 3'(weight);
  cell_cfg[c].bits_axis_m1 = 2'(mod_m1);
  cell_cfg[c].in_base = InAddrW'(in_base);
  cell_cfg[c].in_size = RingSizeW'(in_size);
  cell_cfg[c].out_base = OutAddrW'(out_base);
  cell_cfg[c].out_size = RingSizeW'(out_size);
  clear_cell_model(c);
endtask

function automatic void expect_state(input int c, input mzd_cell_state_e want, input string where);
  if (cell_state[c] != want)
    fail($sformatf("%s: cell %0d state %s, expected %s", where, c, cell_state[c].name(), want.name()
         ));
  if (cell_accept[c] != (want == CellActive))
    fail($sformatf("%s: cell %0d accept %0b", where, c, cell_accept[c]));
  if (cell_enabled[c] != (want != CellDisabled))
    fail($sformatf("%s: cell %0d enabled %0b", where, c, cell_enabled[c]));
endfunction

task automatic wait_jobs(input int c, input int jobs, input int limit);
  for (int n = 0; n < limit && dispatched_jobs[c] < jobs; n++) wait_cycles(1);
  if (dispatched_jobs[c] < jobs)
    fail($sformatf("cell %0d dispatched %0d jobs, expected %0d", c, dispatched_jobs[c], jobs));
endtask

task automatic wait_prepped(input int c, input int tiles_done, input int limit);
  for (
      int n = 0;
      n < limit && !(prep_index[c] >= tiles_done && prep_state == PrepIdle && !front_full);
      n++
  )
    wait_cycles(1);
  wait_cycles(4);
endtask

// ===========================================================================
// Cell state transitions
// ===========================================================================

task automatic test_state();
  test_begin("sched_state");
  reset_all();
  for (int c = 0; c < NumCells; c++) expect_state(c, CellDisabled, "after reset");

  pulse_flush(0);
  pulse_fault(0);
  expect_state(0, CellDisabled, "flush and fault while disabled");

  ctl_enable[0] = 1'b1;
  wait_cycles(1);
  ctl_enable[0] = 1'b0;
  expect_state(0, CellActive, "enable");
  if (cell_init != 8'b1) fail("cell_init not pulsed for cell 0 alone");
  if (!slot_free[0]) fail("no free slot after enable");
  wait_cycles(1);
  if (cell_init != '0) fail("cell_init longer than one cycle");
  for (int c = 1; c < NumCells; c++) expect_state(c, CellDisabled, "other cells");

  pulse_fault(0);
  expect_state(0, CellFaulted, "fault");
  if (slot_free[0]) fail("faulted cell offers a slot");
  pulse_fault(0);
  expect_state(0, CellFaulted, "second fault");

  pulse_flush(0);
  expect_state(0, CellFlushing, "flush of faulted cell");
  if (cell_clear[0] || out_flush[0]) fail("clear before the flush completed");
  pulse_fault(0);
  expect_state(0, CellDisabled, "idle flush completes");
  if (!cell_clear[0] || !out_flush[0]) fail("cell_clear and out_flush not pulsed");
  wait_cycles(1);
  if (cell_clear[0] || out_flush[0]) fail("clear longer than one cycle");

  pulse_enable(0);
  expect_state(0, CellActive, "re-enable");
  pulse_disable(0);
  expect_state(0, CellFlushing, "disable");
  wait_cycles(1);
  expect_state(0, CellDisabled, "disable completes");

  pulse_enable(3);
  pulse_flush(3);
  expect_state(3, CellFlushing, "flush of active cell");
  wait_cycles(1);
  expect_state(3, CellDisabled, "flush completes");
  test_end();
endtask

// ===========================================================================
// Job sizing
// ===========================================================================

task automatic test_sizing();
  int sizes[$];
  int want [$];
  bit ok;

  test_begin("sched_job_size");
  reset_all();

  // tile ends and the deficit cut jobs; weight 4 gives 128 vectors a turn
  setup_cell(2, 4, 2, 0, 512, 0, 512);
  tile_count[2] = 70;
  tiles_left[2] = 2;
  vec_limit[2]  = 0;
  burst[2]      = 256;
  send_on[2]    = 1;
  pulse_enable(2);
  wait_prepped(2, 2, 2000);
  vec_limit[2] = 1000;
  wait_jobs(2, 6, 20000);
  void'(job_sizes_of(2, 0, sizes));
  want = '{32, 32, 6, 32, 26, 12};
  if (sizes != want)
    fail($sformatf("tile and deficit sizes %s, expected 32 32 6 32 26 12", list_str(sizes)));
  $display("  tile end and deficit: jobs %s", list_str(sizes));

  // out ring of 45 beats at 2 beats a record gives 22-vector jobs and wraps
  setup_cell(3, 4, 2, 512, 256, 512, 45);
  tile_count[3] = 64;
  tiles_left[3] = 1;
  send_on[3]    = 1;
  pulse_enable(3);
  wait_jobs(3, 3, 20000);
  void'(job_sizes_of(3, 0, sizes));
  want = '{22, 22, 20};
  if (sizes != want) fail($sformatf("out ring sizes %s, expected 22 22 20", list_str(sizes)));
  $display("  out ring 45 beats: jobs %s", list_str(sizes));

  // input ring of 20 beats stalls after 7 vectors, so short jobs run
  setup_cell(4, 1, 2, 768, 20, 768, 128);
  tile_count[4] = 64;
  tiles_left[4] = 1;
  send_on[4]    = 1;
  pulse_enable(4);
  wait_jobs(4, 1, 20000);
  for (int n = 0; n < 40000 && vec_disp[4] < 64; n++) wait_cycles(1);
  void'(job_sizes_of(4, 0, sizes));
  if (sizes.size() == 0 || sizes[0] != 7)
    fail($sformatf("stalled input: first job %0d, expected 7", (sizes.size() > 0) ? sizes[0] : 0));
  if (vec_disp[4] != 64)
    fail($sformatf("stalled input: %0d of 64 vectors dispatched", vec_disp[4]));
  $display("  input ring 20 beats: jobs %s", list_str(sizes));
  wait_idle(4, 20000, ok);
  if (!ok) fail("jobs left outstanding");
  test_end();
endtask

// ===========================================================================
// Modulation change with a 64-beat output ring
// ===========================================================================

task automatic test_mod_change();
  int before_jobs;
  int after_jobs;
  bit seen_new;
  bit ok;

  test_begin("sched_mod_change");
  reset_all();
  setup_cell(1, 1, 2, 0, 512, 0, 64);
  tile_count[1] = 256;
  tiles_left[1] = 2;
  send_on[1]    = 1;
  pulse_enable(1);
  wait_jobs(1, 5, 20000);
  set_mod(1, 3);
  wait_jobs(1, 5 + 12, 40000);

  before_jobs = 0;
  after_jobs  = 0;
  seen_new    = 0;
  for (int i = 0; i < disp_log_cell.size(); i++) begin
    int cap;
    int left;
    cap  = (disp_log_mod[i] == 3) ? 21 : 32;
    left = 256 - disp_log_first[i];
    if (disp_log_mod[i] == 3) begin
      seen_new = 1;
      after_jobs++;
    end else begin
      before_jobs++;
      if (seen_new) fail("64-QAM job after the first 256-QAM job");
    end
    if (disp_log_vec[i] != ((left < cap) ? left : cap))
      fail(
          $sformatf(
          "job %0d: %0d vectors at MOD %0d with %0d left", i, disp_log_vec[i], disp_log_mod[i], left
          ));
  end
  if (after_jobs < 8) fail($sformatf("only %0d jobs after the change", after_jobs));
  $display("  64-QAM jobs %0d of 32 vectors, 256-QAM jobs %0d of up to 21 vectors", before_jobs,
           after_jobs);
  send_on[1] = 0;
  wait_idle(1, 40000, ok);
  if (!ok) fail("jobs left outstanding");
  test_end();
endtask

// lowest and highest count of each cell over every window of 8,192 vectors
task automatic window_counts(input int first_job, output int low[4], output int high[4],
                             output int windows);
  int cell_of[$];
  int count  [4];

  for (int i = first_job; i < disp_log_vec.size(); i++) begin
    for (int v = 0; v < disp_log_vec[i]; v++) cell_of.push_back(disp_log_cell[i]);
  end

  windows = 0;
  count   = '{0, 0, 0, 0};
  for (int c = 0; c < 4; c++) begin
    low[c]  = WindowVectors;
    high[c] = 0;
  end
  for (int v = 0; v < cell_of.size(); v++) begin
    count[cell_of[v]]++;
    if (v >= WindowVectors) count[cell_of[v-WindowVectors]]--;
    if (v >= WindowVectors - 1) begin
      windows++;
      for (int c = 0; c < 4; c++) begin
        if (count[c] < low[c]) low[c] = count[c];
        if (count[c] > high[c]) high[c] = count[c];
      end
    end
  end
endtask

// index of the job that completes the set of first jobs of cells 0 to 3
function automatic int all_started_job();
  bit seen[4];
  int started;
  seen    = '{0, 0, 0, 0};
  started = 0;
  for (int i = 0; i < disp_log_cell.size(); i++) begin
    if (disp_log_cell[i] < 4 && !seen[disp_log_cell[i]]) begin
      seen[disp_log_cell[i]] = 1;
      started++;
      if (started == 4) return i;
    end
  end
  return -1;
endfunction

// ===========================================================================
// DWRR shares at 4:2:1:1
// ===========================================================================

// With this wait the prep model takes about 112 cycles a tile, close to the
// 111 of mzd_prep, so 32-vector tiles load prep about as much as at the top.
localparam int PrepWaitSlow = 85;

// front stage of mzd_prep at Nr 8: header request, five beats, Gram matrix
localparam int PrepFront = 50;

// seeds of the input arrival in the arrival and tile-of-33 cases
localparam int ArriveSeeds[4] = '{1, 2, 3, 4};

// tiles that are not whole quanta on every cell, prep-bound in part
localparam int MixedCounts[4] = '{48, 20, 100, 24};

// With lead cells, those cells first send lead_tiles tiles alone and drain,
// so the DWRR turn and prep's choice start the measured part away from cell 0.
// A seed other than zero shares one input beat a cycle among the cells in
// proportion to their weights, drawn from that seed, and runs prep as two
// overlapping stages as mzd_prep does.
task automatic test_fairness(input string name, input int count, input int prior,
                             input int prep_wait, input int lead_cells = 0,
                             input int lead_tiles = 0, input int last_count = 0,
                             input int seed = 0, input bit mixed = 1'b0);
  int     weights     [4] = '{4, 2, 1, 1};
  int     sizes       [4] = '{512, 256, 128, 128};
  int     bases       [4] = '{0, 512, 768, 896};
  int     total;
  int     first_job;
  int     windows;
  int     low         [4];
  int     high        [4];
  longint start_cycle;

  test_begin(name);
  reset_all();
  prep_delay = prep_wait;
  for (int c = 0; c < 4; c++) begin
    setup_cell(c, weights[c], 2, bases[c], sizes[c], bases[c], sizes[c]);
    tile_count[c] = count;
    tile_prior[c] = prior;
    send_on[c] = lead_cells == 0;
    if (seed != 0) arrive_share[c] = weights[c];
  end
  if (last_count != 0) tile_count[3] = last_count;
  if (mixed) for (int c = 0; c < 4; c++) tile_count[c] = MixedCounts[c];
  arrive_seed = seed;
  if (seed != 0) prep_front = PrepFront;
  for (int c = 0; c < 4; c++) pulse_enable(c);

  // lead phase, then a fresh log
  if (lead_cells != 0) begin
    for (int c = 0; c < 4; c++) begin
      if (lead_cells[c]) begin
        tiles_left[c] = lead_tiles;
        send_on[c] = 1;
      end
    end
    for (int c = 0; c < 4; c++) begin
      bit ok;
      if (!lead_cells[c]) continue;
      wait_jobs(c, lead_tiles * count / QuantumVectors, 100000);
      wait_idle(c, 40000, ok);
      if (!ok) fail($sformatf("lead cell %0d did not drain", c));
    end
    $display("  lead phase ends with the turn at cell %0d", u_dut.u_dwrr.turn_cell_q);
    disp_log_cell.delete();
    disp_log_vec.delete();
    disp_log_mod.delete();
    disp_log_first.delete();
    disp_log_time.delete();
    for (int c = 0; c < 4; c++) begin
      tiles_left[c] = -1;
      send_on[c] = 1;
    end
  end
  start_cycle = cycle;

  total = 0;
  while (total < 4 * WindowVectors + 2048 + 512 && cycle - start_cycle < 400000) begin
    wait_cycles(256);
    total = 0;
    foreach (disp_log_vec[i]) total += disp_log_vec[i];
  end

  // every window of 8,192 vectors from the job that starts the last cell
  first_job = all_started_job();
  if (first_job < 0) begin
    fail("not every cell was dispatched");
  end else begin
    window_counts(first_job, low, high, windows);
    $display("  %0d windows of %0d vectors from job %0d (cycle %0d) on:", windows, WindowVectors,
             first_job, disp_log_time[first_job] - start_cycle);
    for (int c = 0; c < 4; c++) begin
      int target;
      int limit;
      int worst;
      target = WindowVectors * weights[c] / 8;
      limit  = target * 2 / 100;
      worst  = (target - low[c] > high[c] - target) ? low[c] : high[c];
      $display("    cell %0d weight %0d: worst %0d, range %0d to %0d, target %0d +-%0d", c,
               weights[c], worst, low[c], high[c], target, limit);
      if (low[c] < target - limit || high[c] > target + limit)
        fail($sformatf("cell %0d count %0d outside %0d +-%0d", c, worst, target, limit));
    end
    if (windows < 100) fail("too few windows");
  end
  $display("  %0d vectors in %0d cycles (%0.2f cycles a vector)", total, cycle - start_cycle,
           real'(cycle - start_cycle) / real'(total));
  test_end();
endtask

// ===========================================================================
// A cell blocked by its own output ring keeps its deficit
// ===========================================================================

task automatic test_deficit_keep();
  int     vec_at_block;
  int     other_jobs;
  int     min_deficit;
  int     deficit_now;
  longint block_start;

  test_begin("sched_deficit_keep");
  reset_all();
  setup_cell(0, 2, 2, 0, 512, 0, 96);
  setup_cell(1, 1, 2, 512, 256, 512, 256);
  for (int c = 0; c < 2; c++) begin
    tile_count[c] = 256;
    send_on[c] = 1;
  end
  drain_stall[0] = 1;
  pulse_enable(0);
  pulse_enable(1);
  wait_jobs(0, 1, 20000);
  wait_cycles(2000);

  vec_at_block = vec_disp[0];
  other_jobs   = dispatched_jobs[1];
  block_start  = cycle;
  min_deficit  = 1000;
  for (int n = 0; n < 6000; n++) begin
    deficit_now = int'(u_dut.u_dwrr.deficit_q[0]);
    if (deficit_now < min_deficit) min_deficit = deficit_now;
    wait_cycles(1);
  end
  deficit_now = int'(u_dut.u_dwrr.deficit_q[0]);
  $display(
      "  blocked cell: %0d vectors dispatched, deficit held between %0d and %0d over 6000 cycles, other cell ran %0d jobs",
      vec_disp[0], min_deficit, deficit_now, dispatched_jobs[1] - other_jobs);
  if (vec_at_block != 32 || vec_disp[0] != 32)
    fail($sformatf("blocked cell dispatched %0d vectors, expected 32", vec_disp[0]));
  if (min_deficit < 32) fail($sformatf("deficit fell to %0d while blocked", min_deficit));
  if (deficit_now != 32)
    fail($sformatf("deficit %0d, expected 32, the unspent part of its grant", deficit_now));
  if (dispatched_jobs[1] - other_jobs < 10) fail("other cell did not keep running");

  drain_stall[0] = 0;
  wait_jobs(0, 3, 20000);
  $display("  after the drain resumed the cell ran %0d jobs", dispatched_jobs[0]);
  test_end();
endtask

// ===========================================================================
// In-order release and retirement with two engines on one cell
// ===========================================================================

task automatic test_order();
  bit ok;
  test_begin("sched_order_two_engines");
  reset_all();
  setup_cell(0, 4, 2, 0, 512, 0, 512);
  tile_count[0] = 96;
  tiles_left[0] = 24;
  send_on[0] = 1;
  engine_extra_max[0] = 700;
  rd_ready_pct = 60;
  ctx_ready_pct = 70;
  pulse_enable(0);
  wait_jobs(0, 72, 200000);
  wait_idle(0, 50000, ok);
  if (!ok) fail("jobs left outstanding");
  if (committed[0] != dispatched_jobs[0])
    fail($sformatf("%0d jobs dispatched, %0d committed", dispatched_jobs[0], committed[0]));
  if (inversions == 0) fail("no job finished ahead of an older one");
  $display(
      "  %0d jobs, %0d finished ahead of an older job of the cell, releases and commits in dispatch order",
      committed[0], inversions);
  test_end();
endtask

// ===========================================================================
// Flush waits for prep, jobs and drain
// ===========================================================================

// holds the flush for the given cycles and reports when it completes
task automatic flush_phase(input string what, input int hold, ref longint released,
                           output longint took);
  bit pulsed;
  pulsed = 0;
  took   = -1;
  for (int n = 0; n < 20000; n++) begin
    if (n == hold) begin
      expect_state(0, CellFlushing, what);
      released = cycle;
      unique case (what)
        "prep":  prep_hold[0] = 0;
        "jobs": begin
          engine_hold[0] = 0;
          engine_hold[1] = 0;
        end
        default: drain_busy_force[0] = 0;
      endcase
    end
    wait_cycles(1);
    if (cell_clear[0] && out_flush[0]) begin
      pulsed = 1;
      took   = cycle - released;
      if (n < hold) fail($sformatf("flush completed while %s busy", what));
      break;
    end
  end
  if (!pulsed) fail($sformatf("%s: cell_clear and out_flush not seen", what));
  wait_cycles(1);
  expect_state(0, CellDisabled, what);
endtask

task automatic restart_cell0(input int jobs);
  pulse_enable(0);
  if (!slot_free[0]) fail("slots not freed by the flush");
  tiles_left[0] = -1;
  send_on[0] = 1;
  wait_jobs(0, dispatched_jobs[0] + jobs, 20000);
endtask

task automatic test_flush();
  longint released;
  longint took     [3];
  bit     ok;

  test_begin("sched_flush");
  reset_all();
  setup_cell(0, 2, 2, 0, 512, 0, 512);
  setup_cell(1, 1, 2, 512, 256, 512, 256);
  tile_count[0] = 64;
  tile_count[1] = 64;
  send_on[1] = 1;
  pulse_enable(1);

  // prep alone holds the flush
  restart_cell0(2);
  prep_hold[0] = 1;
  for (int n = 0; n < 20000 && !(prep_busy[0] && prep_state == PrepWait); n++) wait_cycles(1);
  if (!prep_busy[0]) fail("prep never busy on the cell");
  send_on[0] = 0;
  pulse_flush(0);
  for (int n = 0; n < 40000 && commit_exp[0].size() != 0; n++) wait_cycles(1);
  flush_phase("prep", 300, released, took[0]);

  // outstanding jobs alone hold the flush
  restart_cell0(2);
  send_on[0] = 0;
  engine_hold[0] = 1;
  engine_hold[1] = 1;
  for (int n = 0; n < 20000 && (prep_busy[0] || prep_index[0] < tiles[0].size()); n++)
    wait_cycles(1);
  wait_cycles(10);
  if (commit_exp[0].size() == 0) fail("no job outstanding at the flush");
  pulse_flush(0);
  flush_phase("jobs", 300, released, took[1]);

  // a partly sent record alone holds the flush
  restart_cell0(2);
  send_on[0] = 0;
  wait_idle(0, 40000, ok);
  for (int n = 0; n < 20000 && (prep_busy[0] || prep_index[0] < tiles[0].size()); n++)
    wait_cycles(1);
  drain_busy_force[0] = 1;
  wait_cycles(4);
  pulse_flush(0);
  flush_phase("drain", 300, released, took[2]);

  $display(
      "  flush held 300 cycles by each of prep, jobs and drain; completed %0d, %0d and %0d cycles after release",
      took[0], took[1], took[2]);
  if (cell_state[1] != CellActive) fail("other cell disturbed");

  // the discarded prep result must not be used after re-enable
  restart_cell0(4);
  send_on[0] = 0;
  send_on[1] = 0;
  wait_idle(0, 40000, ok);
  if (!ok) fail("jobs left outstanding after re-enable");
  test_end();
endtask

// ===========================================================================
// A faulted cell is quarantined while the others run
// ===========================================================================

task automatic test_fault();
  longint t_fault;
  int     base_jobs[4];
  int     base_vec [4];
  int     during   [4];
  int     sum;
  bit     ok;

  test_begin("sched_fault_quarantine");
  reset_all();
  for (int c = 0; c < 4; c++) begin
    setup_cell(c, 1, 2, c * 256, 256, c * 256, 256);
    tile_count[c] = 64;
    send_on[c] = 1;
    pulse_enable(c);
  end
  wait_cycles(4000);

  send_on[1] = 0;
  pulse_fault(1);
  t_fault = cycle;
  expect_state(1, CellFaulted, "fault");
  for (int c = 0; c < 4; c++) begin
    base_jobs[c] = dispatched_jobs[c];
    base_vec[c]  = vec_disp[c];
  end
  wait_cycles(8000);
  if (last_dispatch[1] > t_fault + 2)
    fail($sformatf("faulted cell dispatched %0d cycles after the fault", last_dispatch[1] - t_fault
         ));
  if (commit_exp[1].size() != 0) fail("faulted cell's jobs did not drain");
  sum = 0;
  for (int c = 0; c < 4; c++) begin
    during[c] = vec_disp[c] - base_vec[c];
    sum += during[c];
  end
  for (int c = 0; c < 4; c++) begin
    if (c != 1 && during[c] < sum / 4)
      fail($sformatf("cell %0d starved while cell 1 was faulted", c));
  end
  $display(
      "  after the fault: cell 1 ran %0d new jobs; cells 0, 2, 3 ran %0d, %0d, %0d vectors in 8000 cycles",
      dispatched_jobs[1] - base_jobs[1], during[0], during[2], during[3]);

  pulse_flush(1);
  wait_cycles(4);
  expect_state(1, CellDisabled, "flush of faulted cell");
  for (int c = 0; c < 4; c++) send_on[c] = 0;
  for (int c = 0; c < 4; c++) begin
    wait_idle(c, 40000, ok);
    if (!ok) fail($sformatf("cell %0d jobs left outstanding", c));
  end
  test_end();
endtask

// ===========================================================================
// Flush and re-enable while a turn is in the job pipeline
// ===========================================================================

task automatic test_flush_reenable_turn();
  // encoding of TurnStart in mzd_sched_dwrr
  localparam int TurnStartCode = 1;
  int jobs_before;

  test_begin("sched_flush_reenable_turn");
  reset_all();
  setup_cell(0, 1, 2, 0, 512, 0, 512);
  tile_count[0] = 32;
  tiles_left[0] = 1;
  vec_limit[0]  = 0;
  send_on[0]    = 1;
  pulse_enable(0);
  wait_prepped(0, 1, 20000);
  if (release_exp[0].size() != 0 || prep_busy[0]) fail("cell not idle before the turn");

  // vectors arrive and the turn of cell 0 starts
  vec_limit[0] = 32;
  for (int n = 0; n < 200 && int'(u_dut.u_dwrr.turn_state_q) != TurnStartCode; n++) wait_cycles(1);
  if (int'(u_dut.u_dwrr.turn_state_q) != TurnStartCode) fail("turn of cell 0 never started");
  jobs_before  = dispatched_jobs[0];

  // flush in TurnStart, cleared in JobLoad, enabled in JobSize
  ctl_flush[0] = 1'b1;
  wait_cycles(1);
  ctl_flush[0] = 1'b0;
  expect_state(0, CellFlushing, "flush in the turn start");
  wait_cycles(1);
  if (!cell_clear[0]) fail("flush did not complete in one cycle");
  ctl_enable[0] = 1'b1;
  wait_cycles(1);
  ctl_enable[0] = 1'b0;
  expect_state(0, CellActive, "enable with cell_clear_o");

  wait_cycles(200);
  if (dispatched_jobs[0] != jobs_before)
    fail($sformatf("%0d jobs of the flushed epoch issued", dispatched_jobs[0] - jobs_before));

  // the new epoch still runs
  tiles_left[0] = 1;
  vec_limit[0]  = 32'h7fff_ffff;
  send_on[0]    = 1;
  wait_jobs(0, jobs_before + 1, 20000);
  $display("  no job after the flush in the turn start, %0d jobs of the next epoch",
           dispatched_jobs[0] - jobs_before);
  test_end();
endtask

// ===========================================================================
// Start latency at reset register values
// ===========================================================================

task automatic test_latency();
  int     probe;
  longint worst;
  longint sum;
  int     runs;

  test_begin("sched_start_latency");
  reset_all();
  probe = NumCells - 1;
  for (int c = 0; c < NumCells; c++) begin
    setup_cell(c, 1, 2, c * 128, 128, c * 128, 128);
    tile_count[c] = 256;
    if (c != probe) send_on[c] = 1;
    pulse_enable(c);
  end
  wait_cycles(3000);

  tile_count[probe] = 32;
  burst[probe] = 64;
  worst = 0;
  sum = 0;
  runs = 40;
  for (int r = 0; r < runs; r++) begin
    longint t0;
    int jobs0;
    vec_limit[probe] = vec_sent[probe];
    tiles_left[probe] = 1;
    send_on[probe] = 1;
    wait_prepped(probe, r + 1, 20000);
    for (int n = 0; n < 20000 && out_used[probe] != 0; n++) wait_cycles(1);
    wait_cycles($urandom_range(300));
    jobs0 = dispatched_jobs[probe];
    vec_limit[probe] = vec_limit[probe] + 32;
    @(posedge clk);
    t0 = cycle;
    @(negedge clk);
    for (int n = 0; n < 20000 && dispatched_jobs[probe] == jobs0; n++) wait_cycles(1);
    if (dispatched_jobs[probe] == jobs0) begin
      fail("probe cell never started");
      break;
    end
    if (last_dispatch[probe] - t0 > worst) worst = last_dispatch[probe] - t0;
    sum += last_dispatch[probe] - t0;
  end
  $display(
      "  %0d starts with %0d backlogged weight-1 cells at 64-QAM: worst %0d cycles, mean %0d cycles, bound %0d",
      runs, NumCells - 1, worst, sum / longint'(runs), LatencyBound);
  if (worst >= longint'(LatencyBound)) fail($sformatf("start latency %0d cycles", worst));
  test_end();
endtask

// ===========================================================================
// Context isolation under mixed traffic and back-pressure
// ===========================================================================

task automatic test_isolation();
  int words0;
  test_begin("sched_ctx_isolation");
  reset_all();
  words0 = ctx_words_checked;
  rd_ready_pct = 70;
  ctx_ready_pct = 60;
  engine_ii = 2;
  prep_delay = 4;
  for (int c = 0; c < NumCells; c++) begin
    setup_cell(c, 1 + (c % 4), c % 4, c * 128, 128, c * 128, 128);
    tile_count[c] = 1 + $urandom_range(40);
    tile_nt_m1[c] = c % 4;
    tile_nr_m1[c] = (c * 5) % 16;
    tile_prior[c] = c % 3;
    send_on[c] = 1;
    pulse_enable(c);
  end
  engine_empty = 0;
  count_empty  = 1;
  wait_cycles(30000);
  count_empty = 0;
  $display("  %0d context words checked against the cell and tile of their job, %0d jobs",
           ctx_words_checked - words0, job_id_next);
  $display("FIGURE sched_ctx_isolation_engine_empty %0d engine cycles without a job in %0d cycles",
           engine_empty, 30000);
  if (ctx_words_checked - words0 < 1000) fail("too few context words");
  test_end();
endtask

// ===========================================================================
// Run
// ===========================================================================

initial begin
  void'($urandom(Seed));
  total_fails = 0;
  ctx_words_checked = 0;
  cycle = 0;

  // the fairness cases have their own target in the test list
  if ($test$plusargs("fairness_mixed")) begin
    foreach (ArriveSeeds[i]) begin
      test_fairness($sformatf("sched_dwrr_fairness_mixed/%0d", ArriveSeeds[i]), 16, 0,
                    PrepWaitSlow, 0, 0, 0, ArriveSeeds[i], 1'b1);
    end
  end else if ($test$plusargs("fairness")) begin
    test_fairness("sched_dwrr_fairness", 256, 1, 16);
    test_fairness("sched_dwrr_fairness_tile32", 32, 0, PrepWaitSlow);
    test_fairness("sched_dwrr_fairness_tile32_lead", 32, 0, PrepWaitSlow, 'b0001, 1);
    foreach (ArriveSeeds[i]) begin
      test_fairness($sformatf("sched_dwrr_fairness_arrival/%0d", ArriveSeeds[i]), 32, 0,
                    PrepWaitSlow, 0, 0, 0, ArriveSeeds[i]);
    end
    foreach (ArriveSeeds[i]) begin
      test_fairness($sformatf("sched_dwrr_fairness_tile33/%0d", ArriveSeeds[i]), 256, 0,
                    PrepWaitSlow, 0, 0, 33, ArriveSeeds[i]);
    end
    foreach (ArriveSeeds[i]) begin
      test_fairness($sformatf("sched_dwrr_fairness_tile16/%0d", ArriveSeeds[i]), 16, 0,
                    PrepWaitSlow, 0, 0, 0, ArriveSeeds[i]);
    end
  end else begin
    test_state();
    test_sizing();
    test_mod_change();
    test_deficit_keep();
    test_order();
    test_flush();
    test_fault();
    test_flush_reenable_turn();
    test_latency();
    test_isolation();
  end

  if (total_fails != 0) $fatal(1, "%0d sched tests failed", total_fails);
  $finish;
end
