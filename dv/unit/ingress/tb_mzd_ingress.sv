// =============================================================================
// tb_mzd_ingress.sv : ingress unit testbench with a ring model
// =============================================================================

module tb_mzd_ingress;

  import mzd_pkg::*;

  // ===========================================================================
  // Build and sizes
  // ===========================================================================

  localparam mzd_cfg_t Cfg = MzdCfgDefault;
  localparam int NumCells = Cfg.num_cells;
  localparam int NumEngines = Cfg.num_engines;
  localparam int NrMax = Cfg.nr_max;
  localparam int HdrBeatsLimit = 1 + (NtMax * NrMax + 7) / 8;
  localparam int SeedDefault = 32'h1d2c_3b4a;
  localparam int JobsPerEngine = 3;
  localparam int CycleLimit = 400000;

  // engine read port timing: request to first beat, and read issue to beat
  localparam int FirstBeatCycles = 5;
  localparam int IssueToBeatCycles = 3;
  localparam int WaitLogDepth = 256;

  // cell rings used by the test, the rest stay disabled
  localparam int RingBase[4] = '{0, 300, 500, 700};
  localparam int RingSize[4] = '{300, 200, 61, 50};
  localparam int BigCell = 0;
  localparam int FormatCell = 1;
  localparam int TinyCell = 2;
  localparam int OffCell = 3;
  localparam int ResizedRing = 40;
  localparam int HoldCycles = 60;
  localparam int BurstBeats = 4;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic clk;
  logic rst_n;

  mzd_axis_in_req_t axis_req;
  mzd_axis_in_rsp_t axis_rsp;
  mzd_credit_req_t credit_req;
  mzd_credit_rsp_t credit_rsp;
  mzd_cell_cfg_t [NumCells-1:0] cell_cfg;
  logic [NumCells-1:0] cell_accept;
  logic [NumCells-1:0] cell_enabled;
  logic [NumCells-1:0] cell_init;
  logic [NumCells-1:0] cell_clear;
  logic [NumCells-1:0] init_pending;
  logic [NumCells-1:0] ev_overrun;
  logic [NumCells-1:0] ev_drop;
  logic [NumCells-1:0] ev_format;
  logic ev_global_drop;
  logic [NumCells-1:0] hdr_avail;
  logic [NumCells-1:0][VecCountW-1:0] vec_count;
  logic [NumCells-1:0] in_stalled;
  logic hdr_req_valid;
  logic [CellW-1:0] hdr_req_cell;
  logic hdr_req_ready;
  logic hdr_beat_valid;
  logic [InBeatW-1:0] hdr_beat_data;
  logic hdr_beat_last;
  logic [InAddrW-1:0] hdr_vec_offset;
  logic hdr_beat_ready;
  logic [NumEngines-1:0] rd_req_valid;
  mzd_rd_req_t [NumEngines-1:0] rd_req;
  logic [NumEngines-1:0] rd_req_ready;
  logic [NumEngines-1:0] rd_beat_valid;
  logic [NumEngines-1:0][InBeatW-1:0] rd_beat_data;
  logic [NumEngines-1:0] rd_beat_ready;
  logic [NumEngines-1:0] rd_done;
  logic release_valid;
  logic [CellW-1:0] release_cell;
  logic [InAddrW:0] release_beats;

  mzd_ingress #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .axis_req_i      (axis_req),
      .axis_rsp_o      (axis_rsp),
      .credit_req_o    (credit_req),
      .credit_rsp_i    (credit_rsp),
      .cell_cfg_i      (cell_cfg),
      .cell_accept_i   (cell_accept),
      .cell_enabled_i  (cell_enabled),
      .cell_init_i     (cell_init),
      .cell_clear_i    (cell_clear),
      .init_pending_o  (init_pending),
      .ev_overrun_o    (ev_overrun),
      .ev_drop_o       (ev_drop),
      .ev_format_o     (ev_format),
      .ev_global_drop_o(ev_global_drop),
      .hdr_avail_o     (hdr_avail),
      .vec_count_o     (vec_count),
      .in_stalled_o    (in_stalled),
      .hdr_req_valid_i (hdr_req_valid),
      .hdr_req_cell_i  (hdr_req_cell),
      .hdr_req_ready_o (hdr_req_ready),
      .hdr_beat_valid_o(hdr_beat_valid),
      .hdr_beat_data_o (hdr_beat_data),
      .hdr_beat_last_o (hdr_beat_last),
      .hdr_vec_offset_o(hdr_vec_offset),
      .hdr_beat_ready_i(hdr_beat_ready),
      .rd_req_valid_i  (rd_req_valid),
      .rd_req_i        (rd_req),
      .rd_req_ready_o  (rd_req_ready),
      .rd_beat_valid_o (rd_beat_valid),
      .rd_beat_data_o  (rd_beat_data),
      .rd_beat_ready_i (rd_beat_ready),
      .rd_done_o       (rd_done),
      .release_valid_i (release_valid),
      .release_cell_i  (release_cell),
      .release_beats_i (release_beats)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  int unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int rnd(int n);
    return int'(rand32() % n);
  endfunction

  function automatic bit chance(int percent);
    return rnd(100) < percent;
  endfunction

  // ===========================================================================
  // Model state
  // ===========================================================================

  typedef struct {
    logic [InBeatW-1:0] data;
    bit last;
    bit force_send;
    bit legit;
    int tile;
    bit hdr_start;
    bit hdr_end;
    bit vec_end;
    bit fault;
  } sbeat_t;

  typedef struct {
    int hdr_beats;
    int vec_beats;
    int count;
    int hdr_off;
    int vec_off;
    bit hdr_read;
    logic [InBeatW-1:0] hdr_data[HdrBeatsLimit];
  } tile_t;

  typedef struct {
    int cell_id;
    int tile;
    int offset;
    int beats;
    int release_beats;
    int accept_cycle;
    bit idle_start;
    bit done;
  } job_t;

  typedef struct {
    int dest;
    logic [InBeatW-1:0] data;
    bit last;
  } special_t;

  // sender
  sbeat_t send_q[NumCells][$];
  int sender_credit[NumCells];
  bit sender_halt[NumCells];
  int gen_tiles_left[NumCells];
  bit tiny_style[NumCells];
  special_t special_q[$];
  int burst_cell;
  int burst_cycles[$];

  // ring and parse model
  logic [InBeatW-1:0] ring[NumCells][InDepth];
  int wr_off[NumCells];
  tile_t tiles[NumCells][$];
  int hdr_complete[NumCells];
  int vec_complete[NumCells];
  int vec_hist[NumCells][4];

  // consumers
  bit consume_en[NumCells];
  bit active[NumCells];
  int prep_next[NumCells];
  int prep_taken[NumCells];
  int job_tile[NumCells];
  int job_vec[NumCells];
  int disp_vecs[NumCells];
  job_t jobs[$];
  int rel_q[NumCells][$];
  int eng_q[NumEngines][$];
  int eng_beat[NumEngines];
  bit eng_req_pending[NumEngines];
  int eng_req_job[NumEngines];
  int eng_ready_pct;
  int prep_state;
  int prep_cell;
  int prep_beat;
  int rel_rr;

  // credits
  bit expect_init[NumCells];
  int stale_msgs[NumCells];
  int released[NumCells];
  int credited[NumCells];
  int init_msgs[NumCells];
  int cooldown[NumCells];
  int credit_hold;
  int flush_wait;

  // events
  int cnt_overrun[NumCells];
  int cnt_drop[NumCells];
  int cnt_format[NumCells];
  int cnt_global;

  // figures
  int cycle;
  int beats_sent;
  int beats_stored;
  int hdr_beats_read;
  int tiles_sent;
  int vecs_read[NumEngines];
  int beats_read[NumEngines];
  int credit_msgs;
  int bank_waits;

  // read port timing check, engines ready in every cycle
  bit timing_check;
  int wait_total[NumEngines];
  int wait_log[NumEngines][WaitLogDepth];
  int last_beat_cycle[NumEngines];
  int idle_starts;
  int idle_starts_waited;
  int latency_max;
  int joined_starts;
  int late_starts;
  int beats_timed;
  int gaps_from_waits;
  int max_pending_hdr;

  // checks
  int errors;
  int test_errors;
  int failed_tests;

  function automatic void fail(string msg);
    if (test_errors < 10) begin
      $display("  error at cycle %0d: %s", cycle, msg);
    end
    errors++;
    test_errors++;
  endfunction

  function automatic void begin_test();
    test_errors = 0;
  endfunction

  function automatic void end_test(string name, string reason);
    if (test_errors == 0) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s: %s (%0d errors)", name, reason, test_errors);
      failed_tests++;
    end
  endfunction

  // ===========================================================================
  // Packet generation
  // ===========================================================================

  function automatic logic [InBeatW-1:0] rand_beat();
    logic [InBeatW-1:0] value;
    for (int w = 0; w < InBeatW / 32; w++) begin
      value[32*w+:32] = rand32();
    end
    return value;
  endfunction

  function automatic void push_beat(int c, logic [InBeatW-1:0] data, bit last, int tile,
                                    bit hdr_start, bit hdr_end, bit vec_end);
    sbeat_t b;
    b.data = data;
    b.last = last;
    b.force_send = 1'b0;
    b.legit = 1'b1;
    b.tile = tile;
    b.hdr_start = hdr_start;
    b.hdr_end = hdr_end;
    b.vec_end = vec_end;
    b.fault = 1'b0;
    send_q[c].push_back(b);
  endfunction

  // fault: 0 none, 1 header field out of range, 2 early TLAST, 3 missing TLAST
  function automatic void gen_tile(int c, int fault);
    tile_t t;
    int nt, nr, count, flags, plen, tag, index, y_beats;
    logic [InBeatW-1:0] hdr;
    if (tiny_style[c]) begin
      nt = 1;
      nr = 1 + rnd(8);
      count = 1;
      flags = 0;
      plen = 0;
    end else begin
      nt = 1 + rnd(NtMax);
      nr = 1 + rnd(NrMax);
      case (rnd(
          10
      ))
        0, 1: count = 65 + rnd(192);
        2, 3, 4: count = 9 + rnd(56);
        default: count = 1 + rnd(8);
      endcase
      flags = rnd(4);
      plen  = (flags != 0) ? 1 + rnd(2) : rnd(3);
    end
    if (fault == 2) begin
      nt = 4;
      nr = 4 + rnd(NrMax - 3);
    end
    tag = rnd(65536);
    y_beats = (nr + 7) / 8;
    t.hdr_beats = 1 + (nr * nt + 7) / 8;
    t.vec_beats = y_beats + plen;
    t.count = count;
    t.hdr_off = -1;
    t.vec_off = -1;
    t.hdr_read = 1'b0;
    hdr = rand_beat();
    hdr[7:0] = 8'(nt);
    hdr[15:8] = 8'(nr);
    hdr[31:16] = 16'(count);
    hdr[39:32] = 8'(flags);
    hdr[47:40] = 8'(plen);
    hdr[63:48] = 16'(tag);
    if (fault == 1) begin
      case (rnd(
          4
      ))
        0: hdr[7:0] = 8'(NtMax + 1);
        1: hdr[15:8] = 8'(NrMax + 1 + rnd(200));
        2: hdr[31:16] = 16'(TileVecMax + 1 + rnd(1000));
        default: hdr[39:32] = 8'(4 << rnd(6));
      endcase
    end
    t.hdr_data[0] = hdr;
    for (int i = 1; i < HdrBeatsLimit; i++) begin
      t.hdr_data[i] = rand_beat();
    end
    index = tiles[c].size();
    tiles[c].push_back(t);
    push_beat(c, hdr, 1'b0, index, 1'b1, 1'b0, 1'b0);
    for (int i = 1; i < t.hdr_beats; i++) begin
      push_beat(c, t.hdr_data[i], i == t.hdr_beats - 1, index, 1'b0, i == t.hdr_beats - 1, 1'b0);
    end
    for (int v = 0; v < count; v++) begin
      for (int i = 0; i < t.vec_beats; i++) begin
        push_beat(c, rand_beat(), i == t.vec_beats - 1, index, 1'b0, 1'b0, i == t.vec_beats - 1);
      end
    end
    // the faulting beat halts the sender, later beats show the parser stays stopped
    if (fault == 1) begin
      send_q[c][send_q[c].size()-t.count*t.vec_beats-t.hdr_beats].fault = 1'b1;
    end else if (fault == 2) begin
      int first_h;
      first_h = send_q[c].size() - t.count * t.vec_beats - t.hdr_beats + 1;
      send_q[c][first_h].last = 1'b1;
      send_q[c][first_h].fault = 1'b1;
    end else if (fault == 3) begin
      int last_v;
      last_v = send_q[c].size() - 1;
      send_q[c][last_v].last = 1'b0;
      send_q[c][last_v].fault = 1'b1;
    end
    tiles_sent++;
  endfunction

  // ===========================================================================
  // Cell control
  // ===========================================================================

  function automatic void reset_model(int c);
    send_q[c].delete();
    tiles[c].delete();
    rel_q[c].delete();
    sender_credit[c] = 0;
    sender_halt[c] = 1'b0;
    gen_tiles_left[c] = 0;
    wr_off[c] = 0;
    hdr_complete[c] = 0;
    vec_complete[c] = 0;
    for (int h = 0; h < 4; h++) vec_hist[c][h] = 0;
    prep_next[c] = 0;
    prep_taken[c] = 0;
    job_tile[c] = 0;
    job_vec[c] = 0;
    disp_vecs[c] = 0;
    released[c] = 0;
    credited[c] = 0;
    cooldown[c] = 4;
  endfunction

  task automatic enable_cell(int c);
    reset_model(c);
    expect_init[c] = 1'b1;
    stale_msgs[c]  = 0;
    active[c]      = 1'b1;
    consume_en[c]  = 1'b1;
    cell_enabled[c] <= 1'b1;
    cell_accept[c]  <= 1'b1;
    cell_init[c]    <= 1'b1;
    step();
    cell_init[c] <= 1'b0;
  endtask

  function automatic bit cell_busy(int c);
    if (prep_state != 0 && prep_cell == c) return 1'b1;
    foreach (eng_q[e]) begin
      foreach (eng_q[e][i]) begin
        if (jobs[eng_q[e][i]].cell_id == c) return 1'b1;
      end
      if (eng_req_pending[e] && jobs[eng_req_job[e]].cell_id == c) return 1'b1;
    end
    return 1'b0;
  endfunction

  // fault reaction and flush as the scheduler does it, waiting for the init message too
  task automatic flush_cell(int c);
    int wait_cycles;
    cell_accept[c] <= 1'b0;
    consume_en[c] = 1'b0;
    sender_halt[c] = 1'b1;
    wait_cycles = 0;
    while ((cell_busy(
        c
    ) || init_pending[c]) && wait_cycles < 5000) begin
      step();
      wait_cycles++;
    end
    flush_wait = wait_cycles;
    if (cell_busy(c)) fail($sformatf("cell %0d work did not finish before the flush", c));
    if (init_pending[c]) fail($sformatf("cell %0d init message not taken before the flush", c));
    active[c] = 1'b0;
    reset_model(c);
    expect_init[c] = 1'b1;
    cell_clear[c]   <= 1'b1;
    cell_enabled[c] <= 1'b0;
    step();
    cell_clear[c] <= 1'b0;
    repeat (3) step();
  endtask

  // ===========================================================================
  // Per-cycle models
  // ===========================================================================

  bit axis_sent_q;

  // step, sample and drive stay out of line. Verilator inlines a task at
  // every call, which made this testbench 350 MB of C++.
  task automatic step();
    /* verilator no_inline_task */
    @(posedge clk);
    cycle++;
    sample ();
    drive();
  endtask

  // refused bank requests of a port in cycles first to last
  function automatic int waits_between(int e, int first, int last);
    if (last < first) return 0;
    return wait_log[e][last%WaitLogDepth] - wait_log[e][(first-1)%WaitLogDepth];
  endfunction

  // With the engine taking every beat at once, a beat leaves the port three
  // cycles after its read is granted. A request accepted by an idle port gets
  // its first read issued two cycles later, and every refused cycle delays it.
  function automatic void check_beat_timing(int e, job_t j, bit first);
    int expect_cycle;
    if (first && j.idle_start) begin
      expect_cycle = j.accept_cycle + FirstBeatCycles +
          waits_between(e, j.accept_cycle + 2, cycle - IssueToBeatCycles - 1);
      idle_starts++;
      if (expect_cycle != j.accept_cycle + FirstBeatCycles) idle_starts_waited++;
      if (cycle - j.accept_cycle > latency_max) latency_max = cycle - j.accept_cycle;
    end else if (first && j.accept_cycle > last_beat_cycle[e] - IssueToBeatCycles - 1) begin
      late_starts++;
      return;
    end else begin
      expect_cycle = last_beat_cycle[e] + 1 + waits_between(
          e, last_beat_cycle[e] - IssueToBeatCycles + 1, cycle - IssueToBeatCycles - 1);
      if (first) joined_starts++;
      gaps_from_waits += expect_cycle - last_beat_cycle[e] - 1;
    end
    if (cycle - j.accept_cycle > WaitLogDepth / 2) begin
      fail($sformatf("engine %0d beat %0d cycles after its request", e, cycle - j.accept_cycle));
    end else if (cycle != expect_cycle) begin
      fail($sformatf(
           "engine %0d %s beat in cycle %0d, expected %0d (request in %0d)",
           e,
           first ? "first" : "next",
           cycle,
           expect_cycle,
           j.accept_cycle
           ));
    end
    beats_timed++;
  endfunction

  function automatic void sample ();
    /* verilator no_inline_task */
    // input stream
    if (axis_sent_q && !axis_rsp.tready) fail("TREADY low outside reset");

    // status flags against the model before this edge's handshakes
    for (int c = 0; c < NumCells; c++) begin
      int pending;
      int seen;
      pending = hdr_complete[c] - prep_taken[c];
      if (pending > max_pending_hdr) max_pending_hdr = pending;
      if (cooldown[c] > 0) begin
        cooldown[c]--;
      end else if (active[c]) begin
        if (hdr_avail[c] && pending <= 0) fail($sformatf("cell %0d hdr_avail without a header", c));
        seen = int'(vec_count[c]);
        if (seen != (vec_complete[c] & 32'hffff) && seen != (vec_hist[c][0] & 32'hffff)
            && seen != (vec_hist[c][1] & 32'hffff) && seen != (vec_hist[c][2] & 32'hffff)) begin
          fail($sformatf("cell %0d vec_count %0d, model %0d", c, seen, vec_complete[c]));
        end
      end
      for (int h = 3; h > 0; h--) vec_hist[c][h] = vec_hist[c][h-1];
      vec_hist[c][0] = vec_complete[c];
    end


    // events
    for (int c = 0; c < NumCells; c++) begin
      if (ev_overrun[c]) cnt_overrun[c]++;
      if (ev_drop[c]) cnt_drop[c]++;
      if (ev_format[c]) cnt_format[c]++;
      if ((ev_overrun[c] || ev_format[c]) && active[c]) begin
        cell_accept[c] <= 1'b0;
        sender_halt[c] = 1'b1;
        consume_en[c]  = 1'b0;
      end
    end
    if (ev_global_drop) cnt_global++;

    // credit messages
    if (credit_req.valid && credit_rsp.ready) begin
      int c;
      c = int'(credit_req.cell_id);
      credit_msgs++;
      if (c >= NumCells) begin
        fail($sformatf("credit message for cell %0d", c));
      end else if (credit_req.init) begin
        init_msgs[c]++;
        if (!expect_init[c]) fail($sformatf("unexpected init message for cell %0d", c));
        if (int'(credit_req.beats) != int'(cell_cfg[c].in_size)) begin
          fail($sformatf(
               "init message of cell %0d carries %0d beats, ring is %0d",
               c,
               credit_req.beats,
               cell_cfg[c].in_size
               ));
        end
        expect_init[c]   = 1'b0;
        sender_credit[c] = int'(credit_req.beats);
      end else if (expect_init[c]) begin
        stale_msgs[c]++;
        if (stale_msgs[c] > 1) fail($sformatf("cell %0d credit message before its init", c));
      end else begin
        credited[c] += int'(credit_req.beats);
        sender_credit[c] += int'(credit_req.beats);
        if (credit_req.beats == '0) fail("credit message with zero beats");
        if (credited[c] > released[c]) begin
          fail($sformatf("cell %0d credited %0d beats but released %0d", c, credited[c], released[c]
               ));
        end
      end
    end

    // header requests and stream
    if (hdr_req_valid && hdr_req_ready) begin
      if (prep_state != 1) fail("header request accepted twice");
      prep_state = 2;
      prep_beat  = 0;
      prep_taken[prep_cell]++;
    end
    if (hdr_beat_valid && hdr_beat_ready) begin
      if (prep_state != 2) begin
        fail("header beat without a request");
      end else begin
        tile_t t;
        t = tiles[prep_cell][prep_next[prep_cell]];
        if (hdr_beat_data !== t.hdr_data[prep_beat]) begin
          fail($sformatf(
               "cell %0d tile %0d header beat %0d data mismatch",
               prep_cell,
               prep_next[prep_cell],
               prep_beat
               ));
        end
        if (hdr_beat_last != (prep_beat == t.hdr_beats - 1)) begin
          fail($sformatf(
               "cell %0d tile %0d header beat %0d last flag %0d",
               prep_cell,
               prep_next[prep_cell],
               prep_beat,
               hdr_beat_last
               ));
        end
        if (int'(hdr_vec_offset) != t.vec_off) begin
          fail($sformatf(
               "cell %0d tile %0d vector offset %0d, expected %0d",
               prep_cell,
               prep_next[prep_cell],
               hdr_vec_offset,
               t.vec_off
               ));
        end
        hdr_beats_read++;
        prep_beat++;
        if (hdr_beat_last) begin
          tiles[prep_cell][prep_next[prep_cell]].hdr_read = 1'b1;
          prep_next[prep_cell]++;
          prep_state = 0;
        end
      end
    end

    // cycles in which an engine port asked for a bank and was refused
    for (int e = 0; e < NumEngines; e++) begin
      wait_total[e] += int'(dut.port_rd_valid[e] && !dut.port_rd_grant[e]);
      wait_log[e][cycle%WaitLogDepth] = wait_total[e];
    end

    // engine requests and beats
    for (int e = 0; e < NumEngines; e++) begin
      if (timing_check && !rd_beat_ready[e]) fail($sformatf("engine %0d not ready", e));
      if (rd_req_valid[e] && rd_req_ready[e]) begin
        jobs[eng_req_job[e]].accept_cycle = cycle;
        jobs[eng_req_job[e]].idle_start   = (eng_q[e].size() == 0);
        eng_q[e].push_back(eng_req_job[e]);
        eng_req_pending[e] = 1'b0;
      end
      if (rd_beat_valid[e] && rd_beat_ready[e]) begin
        if (eng_q[e].size() == 0) begin
          fail($sformatf("engine %0d beat without a request", e));
        end else begin
          job_t j;
          int   off;
          bit   last;
          j = jobs[eng_q[e][0]];
          off = (j.offset + eng_beat[e]) % int'(cell_cfg[j.cell_id].in_size);
          last = (eng_beat[e] == j.beats - 1);
          if (rd_beat_data[e] !== ring[j.cell_id][off]) begin
            fail($sformatf("engine %0d cell %0d offset %0d data mismatch", e, j.cell_id, off));
          end
          if (rd_done[e] != last) fail($sformatf("engine %0d done flag %0d", e, rd_done[e]));
          if (timing_check) check_beat_timing(e, j, eng_beat[e] == 0);
          last_beat_cycle[e] = cycle;
          beats_read[e]++;
          eng_beat[e]++;
          if (last) begin
            jobs[eng_q[e][0]].done = 1'b1;
            void'(eng_q[e].pop_front());
            eng_beat[e] = 0;
            vecs_read[e]++;
          end
        end
      end else if (rd_done[e]) begin
        fail($sformatf("engine %0d done without a beat", e));
      end
    end

    // bank conflicts seen by the engine ports
    for (int e = 0; e < NumEngines; e++) begin
      if (dut.port_rd_valid[e] && !dut.port_rd_grant[e]) bank_waits++;
    end
  endfunction

  function automatic void send_stream();
    int candidates[$];
    int pick;
    bit burst;
    axis_req.tvalid <= 1'b0;
    axis_sent_q = 1'b0;
    burst = (burst_cell >= 0) && (send_q[burst_cell].size() > 0)
        && send_q[burst_cell][0].force_send;
    if (!burst && !chance(85)) return;
    for (int c = 0; c < NumCells; c++) begin
      if (gen_tiles_left[c] > 0 && send_q[c].size() < 64 && !sender_halt[c]) begin
        gen_tile(c, 0);
        gen_tiles_left[c]--;
      end
      if (send_q[c].size() > 0 && !sender_halt[c]
          && (sender_credit[c] > 0 || send_q[c][0].force_send)) begin
        candidates.push_back(c);
      end
    end
    if (special_q.size() > 0) candidates.push_back(NumCells);

    // forced beats of a burst go out back to back, even past the halt
    if (burst) begin
      candidates = '{burst_cell};
      burst_cycles.push_back(cycle);
    end
    if (candidates.size() == 0) return;
    pick = candidates[rnd(candidates.size())];
    axis_sent_q = 1'b1;
    beats_sent++;
    if (pick == NumCells) begin
      special_t s;
      s = special_q.pop_front();
      axis_req.tvalid <= 1'b1;
      axis_req.tdata  <= s.data;
      axis_req.tdest  <= DestW'(s.dest);
      axis_req.tlast  <= s.last;
    end else begin
      sbeat_t b;
      int c;
      c = pick;
      b = send_q[c].pop_front();
      axis_req.tvalid <= 1'b1;
      axis_req.tdata  <= b.data;
      axis_req.tdest  <= DestW'(c);
      axis_req.tlast  <= b.last;
      if (sender_credit[c] > 0) sender_credit[c]--;
      if (b.fault) sender_halt[c] = 1'b1;
      if (b.legit && !b.fault && !b.force_send) begin
        beats_stored++;
        if (b.hdr_start) begin
          tiles[c][b.tile].hdr_off = wr_off[c];
          tiles[c][b.tile].vec_off = (wr_off[c] + tiles[c][b.tile].hdr_beats)
                                   % int'(cell_cfg[c].in_size);
        end
        ring[c][wr_off[c]] = b.data;
        wr_off[c] = (wr_off[c] + 1) % int'(cell_cfg[c].in_size);
        if (b.hdr_end) hdr_complete[c]++;
        if (b.vec_end) vec_complete[c]++;
      end
    end
  endfunction

  function automatic void drive_prep();
    hdr_beat_ready <= chance(75);
    if (prep_state == 0) begin
      int candidates[$];
      hdr_req_valid <= 1'b0;
      if (!chance(50)) return;
      for (int c = 0; c < NumCells; c++) begin
        if (active[c] && consume_en[c] && hdr_avail[c] && (prep_next[c] < tiles[c].size())
            && (prep_next[c] <= job_tile[c] + 1) && (hdr_complete[c] > prep_taken[c])) begin
          candidates.push_back(c);
        end
      end
      if (candidates.size() == 0) return;
      prep_cell  = candidates[rnd(candidates.size())];
      prep_state = 1;
      hdr_req_valid <= 1'b1;
      hdr_req_cell  <= CellW'(prep_cell);
    end else if (prep_state == 2) begin
      hdr_req_valid <= 1'b0;
    end
  endfunction

  function automatic void drive_engines();
    for (int e = 0; e < NumEngines; e++) begin
      // a negative setting reads every other cycle, the fastest an engine consumes
      rd_beat_ready[e] <= (eng_ready_pct < 0) ? (cycle % 2 == 0) : chance(eng_ready_pct);
      if (!eng_req_pending[e] && eng_q[e].size() < JobsPerEngine && chance(60)) begin
        int start;
        start = rnd(NumCells);
        for (int k = 0; k < NumCells; k++) begin
          int c;
          c = (start + k) % NumCells;
          if (active[c] && consume_en[c] && job_tile[c] < tiles[c].size()
              && tiles[c][job_tile[c]].hdr_read) begin
            int avail, left, n;
            tile_t t;
            job_t  j;
            t = tiles[c][job_tile[c]];
            avail = int'(16'(vec_count[c] - 16'(disp_vecs[c])));
            left = t.count - job_vec[c];
            n = 1 + rnd(QuantumVectors);
            if (n > avail) n = avail;
            if (n > left) n = left;
            if (n > 0) begin
              j.cell_id = c;
              j.tile = job_tile[c];
              j.offset = (t.vec_off + job_vec[c] * t.vec_beats) % int'(cell_cfg[c].in_size);
              j.beats = n * t.vec_beats;
              j.release_beats = j.beats + ((job_vec[c] == 0) ? t.hdr_beats : 0);
              j.done = 1'b0;
              j.accept_cycle = cycle;
              jobs.push_back(j);
              eng_req_job[e] = jobs.size() - 1;
              eng_req_pending[e] = 1'b1;
              rel_q[c].push_back(jobs.size() - 1);
              disp_vecs[c] += n;
              job_vec[c] += n;
              if (job_vec[c] == t.count) begin
                job_tile[c]++;
                job_vec[c] = 0;
              end
              break;
            end
          end
        end
      end
      rd_req_valid[e] <= eng_req_pending[e];
      if (eng_req_pending[e]) begin
        rd_req[e].cell_id <= CellW'(jobs[eng_req_job[e]].cell_id);
        rd_req[e].offset  <= InAddrW'(jobs[eng_req_job[e]].offset);
        rd_req[e].beats   <= RdBeatsW'(jobs[eng_req_job[e]].beats);
      end
    end
  endfunction

  function automatic void drive_release();
    release_valid <= 1'b0;
    if (!chance(70)) return;
    for (int k = 0; k < NumCells; k++) begin
      int c;
      c = (rel_rr + k) % NumCells;
      if (active[c] && rel_q[c].size() > 0 && jobs[rel_q[c][0]].done) begin
        release_valid <= 1'b1;
        release_cell  <= CellW'(c);
        release_beats <= (InAddrW + 1)'(jobs[rel_q[c][0]].release_beats);
        released[c] += jobs[rel_q[c][0]].release_beats;
        void'(rel_q[c].pop_front());
        rel_rr = c + 1;
        break;
      end
    end
  endfunction

  function automatic void drive();
    /* verilator no_inline_task */
    send_stream();
    credit_rsp.ready <= (credit_hold == 0) && chance(70);
    if (credit_hold > 0) credit_hold--;
    drive_prep();
    drive_engines();
    drive_release();
  endfunction

  // ===========================================================================
  // Phase helpers
  // ===========================================================================

  function automatic bit cell_drained(int c);
    if (!active[c]) return 1'b1;
    if (send_q[c].size() != 0 || gen_tiles_left[c] != 0) return 1'b0;
    if (job_tile[c] != tiles[c].size() || rel_q[c].size() != 0) return 1'b0;
    if (cell_busy(c) || expect_init[c]) return 1'b0;
    return (sender_credit[c] == int'(cell_cfg[c].in_size));
  endfunction

  task automatic run_until_drained(int limit);
    int n;
    bit all;
    n = 0;
    do begin
      step();
      n++;
      all = 1'b1;
      for (int c = 0; c < NumCells; c++) all = all && cell_drained(c);
    end while (!all && n < limit);
    if (!all) fail($sformatf("traffic did not drain in %0d cycles", limit));
    repeat (8) step();
  endtask

  function automatic void check_quiet_cell(int c);
    if (int'(vec_count[c]) != (vec_complete[c] & 32'hffff)) begin
      fail($sformatf("cell %0d vec_count %0d, model %0d", c, vec_count[c], vec_complete[c]));
    end
    if (hdr_avail[c]) fail($sformatf("cell %0d hdr_avail with every header taken", c));
    if (in_stalled[c]) fail($sformatf("cell %0d stalled with an empty ring", c));
    if (credited[c] != released[c]) begin
      fail($sformatf("cell %0d credited %0d of %0d released beats", c, credited[c], released[c]));
    end
  endfunction

  function automatic void snapshot_events(output int snap[4][NumCells+1]);
    for (int c = 0; c < NumCells; c++) begin
      snap[0][c] = cnt_overrun[c];
      snap[1][c] = cnt_drop[c];
      snap[2][c] = cnt_format[c];
    end
    snap[3][0] = cnt_global;
  endfunction

  // compare event counts since a snapshot with the expected deltas
  function automatic void check_events(int snap[4][NumCells+1], int kind, int target, int count);
    for (int c = 0; c < NumCells; c++) begin
      int want[3];
      want = '{0, 0, 0};
      if (kind < 3 && c == target) want[kind] = count;
      if (cnt_overrun[c] - snap[0][c] != want[0]) begin
        fail($sformatf(
             "cell %0d overrun events %0d, expected %0d", c, cnt_overrun[c] - snap[0][c], want[0]));
      end
      if (cnt_drop[c] - snap[1][c] != want[1]) begin
        fail($sformatf(
             "cell %0d drop events %0d, expected %0d", c, cnt_drop[c] - snap[1][c], want[1]));
      end
      if (cnt_format[c] - snap[2][c] != want[2]) begin
        fail($sformatf(
             "cell %0d format events %0d, expected %0d", c, cnt_format[c] - snap[2][c], want[2]));
      end
    end
    if (cnt_global - snap[3][0] != ((kind == 3) ? count : 0)) begin
      fail($sformatf("global drop events %0d", cnt_global - snap[3][0]));
    end
  endfunction

  // a faulted cell recovers by flush and enable, and no other cell saw an event
  task automatic rejoin_after_fault(int snap[4][NumCells+1], int kind, int target, int tiles,
                                    int limit);
    check_events(snap, kind, target, 1);
    flush_cell(target);
    enable_cell(target);
    gen_tiles_left[target] = tiles;
    run_until_drained(limit);
    check_events(snap, kind, target, 1);
    for (int c = 0; c < NumCells; c++) if (active[c]) check_quiet_cell(c);
  endtask

  task automatic format_case(string name, int fault);
    int snap[4][NumCells+1];
    int vec_before;
    bit hdr_before;
    begin_test();
    snapshot_events(snap);
    gen_tiles_left[BigCell] += 6;
    gen_tiles_left[TinyCell] += 20;
    gen_tiles_left[FormatCell] = 0;
    repeat (200) step();
    gen_tile(FormatCell, 0);
    gen_tile(FormatCell, fault);
    gen_tile(FormatCell, 0);
    while (!sender_halt[FormatCell] && cycle < CycleLimit) step();
    vec_before = vec_complete[FormatCell];
    repeat (40) step();
    if (int'(vec_count[FormatCell]) != (vec_before & 32'hffff)) begin
      fail($sformatf(
           "vec_count moved after the fault (%0d, model %0d)", vec_count[FormatCell], vec_before));
    end
    rejoin_after_fault(snap, 2, FormatCell, 8, 60000);
    end_test(name, "format fault not isolated to its cell");
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    int snap[4][NumCells+1];
    int seed;
    int fill_start;
    int fill_cycles;

    if (!$value$plusargs("seed=%d", seed)) seed = SeedDefault;
    rng_state = seed;
    errors = 0;
    failed_tests = 0;
    cycle = 0;
    eng_ready_pct = 80;
    timing_check = 1'b0;
    idle_starts = 0;
    idle_starts_waited = 0;
    latency_max = 0;
    joined_starts = 0;
    late_starts = 0;
    beats_timed = 0;
    gaps_from_waits = 0;
    for (int e = 0; e < NumEngines; e++) begin
      wait_total[e] = 0;
      last_beat_cycle[e] = 0;
      for (int i = 0; i < WaitLogDepth; i++) wait_log[e][i] = 0;
    end
    prep_state = 0;
    rel_rr = 0;
    credit_hold = 0;
    flush_wait = 0;
    axis_sent_q = 1'b0;
    burst_cell = -1;
    for (int c = 0; c < NumCells; c++) begin
      reset_model(c);
      active[c] = 1'b0;
      consume_en[c] = 1'b0;
      expect_init[c] = 1'b0;
      tiny_style[c] = (c == TinyCell);
      cell_cfg[c] = '0;
      if (c < 4) begin
        cell_cfg[c].in_base = InAddrW'(RingBase[c]);
        cell_cfg[c].in_size = RingSizeW'(RingSize[c]);
      end
    end
    for (int e = 0; e < NumEngines; e++) begin
      eng_beat[e] = 0;
      eng_req_pending[e] = 1'b0;
    end

    rst_n = 1'b0;
    axis_req = '0;
    credit_rsp = '0;
    cell_accept = '0;
    cell_enabled = '0;
    cell_init = '0;
    cell_clear = '0;
    hdr_req_valid = 1'b0;
    hdr_req_cell = '0;
    hdr_beat_ready = 1'b0;
    rd_req_valid = '0;
    rd_req = '0;
    rd_beat_ready = '0;
    release_valid = 1'b0;
    release_cell = '0;
    release_beats = '0;
    repeat (5) @(posedge clk);
    if (axis_rsp.tready || credit_req.valid || hdr_beat_valid || (rd_beat_valid != '0)) begin
      $display("FAIL ingress_reset: outputs active in reset");
      failed_tests++;
    end
    rst_n <= 1'b1;
    repeat (3) step();

    // init credits on enable
    begin_test();
    enable_cell(BigCell);
    enable_cell(FormatCell);
    enable_cell(TinyCell);
    repeat (60) step();
    for (int c = 0; c < NumCells; c++) begin
      int want;
      want = (c == BigCell || c == FormatCell || c == TinyCell) ? 1 : 0;
      if (init_msgs[c] != want) fail($sformatf("cell %0d sent %0d init messages", c, init_msgs[c]));
    end
    end_test("ingress_init_credits", "init messages wrong");

    // interleaved traffic on three cells
    begin_test();
    snapshot_events(snap);
    gen_tiles_left[BigCell] = 40;
    gen_tiles_left[FormatCell] = 40;
    gen_tiles_left[TinyCell] = 120;
    run_until_drained(200000);
    check_events(snap, 0, 0, 0);
    for (int c = 0; c < NumCells; c++) if (active[c]) check_quiet_cell(c);
    end_test("ingress_traffic", "data, counts or credits wrong");

    // many one-vector tiles fill a ring
    begin_test();
    snapshot_events(snap);
    consume_en[TinyCell] = 1'b0;
    gen_tiles_left[TinyCell] = 30;
    gen_tiles_left[BigCell] = 10;
    fill_start = vec_complete[TinyCell];
    fill_cycles = 0;
    while (fill_cycles < 100 && cycle < CycleLimit) begin
      step();
      fill_cycles = (sender_credit[TinyCell] == 0) ? fill_cycles + 1 : 0;
    end
    if (vec_complete[TinyCell] - fill_start != RingSize[TinyCell] / 3) begin
      fail($sformatf("model stored %0d tiles", vec_complete[TinyCell] - fill_start));
    end
    if (int'(vec_count[TinyCell]) != (vec_complete[TinyCell] & 32'hffff)) begin
      fail($sformatf("vec_count %0d, model %0d", vec_count[TinyCell], vec_complete[TinyCell]));
    end
    if (!hdr_avail[TinyCell]) fail("hdr_avail low with a full ring of tiles");
    if (!in_stalled[TinyCell]) fail("in_stalled low with a full ring");
    $display("  ring of %0d beats holds %0d tiles, %0d headers pending", RingSize[TinyCell],
             vec_complete[TinyCell] - fill_start, hdr_complete[TinyCell] - prep_taken[TinyCell]);
    consume_en[TinyCell] = 1'b1;
    run_until_drained(100000);
    check_events(snap, 0, 0, 0);
    for (int c = 0; c < NumCells; c++) if (active[c]) check_quiet_cell(c);
    end_test("ingress_small_tiles", "ring of tiny tiles mishandled");

    // TDEST beyond the cells
    begin_test();
    snapshot_events(snap);
    gen_tiles_left[BigCell] = 4;
    special_q.push_back('{NumCells, rand_beat(), 1'b0});
    special_q.push_back('{(1 << DestW) - 1, rand_beat(), 1'b1});
    run_until_drained(50000);
    check_events(snap, 3, 0, 2);
    end_test("ingress_global_drop", "bad TDEST not dropped globally");

    // beat for a disabled cell
    begin_test();
    snapshot_events(snap);
    gen_tiles_left[FormatCell] = 4;
    special_q.push_back('{OffCell, rand_beat(), 1'b1});
    run_until_drained(50000);
    check_events(snap, 1, OffCell, 1);
    for (int c = 0; c < NumCells; c++) if (active[c]) check_quiet_cell(c);
    end_test("ingress_disabled_drop", "beat for a disabled cell not dropped");

    // credits exceeded on one cell
    begin_test();
    snapshot_events(snap);
    consume_en[TinyCell] = 1'b0;
    gen_tiles_left[TinyCell] = 30;
    gen_tiles_left[BigCell] = 30;
    gen_tiles_left[FormatCell] = 30;
    fill_cycles = 0;
    while (fill_cycles < 50 && cycle < CycleLimit) begin
      step();
      fill_cycles = (sender_credit[TinyCell] == 0 && send_q[TinyCell].size() > 0) ? fill_cycles + 1 : 0;
    end
    send_q[TinyCell][0].force_send = 1'b1;
    send_q[TinyCell][0].legit = 1'b0;
    while (send_q[TinyCell][0].force_send && cycle < CycleLimit) step();
    repeat (20) step();
    rejoin_after_fault(snap, 0, TinyCell, 40, 100000);
    end_test("ingress_overrun", "overrun not isolated to its cell");

    // beats without credit on consecutive cycles, one overrun
    begin_test();
    snapshot_events(snap);
    consume_en[TinyCell] = 1'b0;
    gen_tiles_left[TinyCell] = 30;
    gen_tiles_left[BigCell] = 30;
    gen_tiles_left[FormatCell] = 30;
    fill_cycles = 0;
    while (fill_cycles < 50 && cycle < CycleLimit) begin
      step();
      fill_cycles = (sender_credit[TinyCell] == 0 && send_q[TinyCell].size() >= BurstBeats) ?
          fill_cycles + 1 : 0;
    end
    fill_start = vec_complete[TinyCell];
    burst_cycles.delete();
    for (int i = 0; i < BurstBeats; i++) begin
      send_q[TinyCell][i].force_send = 1'b1;
      send_q[TinyCell][i].legit = 1'b0;
    end
    burst_cell = TinyCell;
    while (send_q[TinyCell].size() > 0 && send_q[TinyCell][0].force_send && cycle < CycleLimit) begin
      step();
    end
    burst_cell = -1;
    repeat (20) step();
    if (burst_cycles.size() != BurstBeats || burst_cycles[$] - burst_cycles[0] != BurstBeats - 1) begin
      fail($sformatf("%0d forced beats not sent back to back", BurstBeats));
    end
    if (int'(vec_count[TinyCell]) != (fill_start & 32'hffff)) begin
      fail($sformatf(
           "vec_count moved in the burst (%0d, model %0d)", vec_count[TinyCell], fill_start));
    end
    rejoin_after_fault(snap, 0, TinyCell, 40, 100000);
    end_test("ingress_overrun_burst", "overrun burst not counted once");

    // format faults, one cell at a time
    format_case("ingress_format_header", 1);
    format_case("ingress_format_early_last", 2);
    format_case("ingress_format_missing_last", 3);

    // engines at their highest rate with prep and the input stream busy
    begin_test();
    snapshot_events(snap);
    eng_ready_pct = 100;
    repeat (2) step();
    timing_check = 1'b1;
    gen_tiles_left[BigCell] = 40;
    gen_tiles_left[FormatCell] = 40;
    gen_tiles_left[TinyCell] = 100;
    run_until_drained(200000);
    check_events(snap, 0, 0, 0);
    for (int c = 0; c < NumCells; c++) if (active[c]) check_quiet_cell(c);
    timing_check = 1'b0;
    $display("  first beat %0d cycles after the request at an idle port: %0d requests, %0d of them",
             FirstBeatCycles, idle_starts, idle_starts - idle_starts_waited);
    $display("  first beat delayed by refused bank requests: %0d requests, latency at most %0d",
             idle_starts_waited, latency_max);
    $display("  beats timed %0d, requests joined without a gap %0d, late requests %0d",
             beats_timed, joined_starts, late_starts);
    $display("  gap cycles from refused bank requests %0d", gaps_from_waits);
    if (idle_starts == 0 || idle_starts_waited == 0 || joined_starts == 0) begin
      fail("read port timing cases not reached");
    end
    end_test("ingress_concurrent_reads", "reads under load wrong");

    // init message held on the credit port over a flush and a ring resize
    begin_test();
    snapshot_events(snap);
    credit_hold = CycleLimit;
    enable_cell(OffCell);
    repeat (20) step();
    if (!(credit_req.valid && credit_req.init && int'(credit_req.cell_id) == OffCell)) begin
      fail("init message not held on the credit port");
    end
    credit_hold = HoldCycles;
    flush_cell(OffCell);
    if (flush_wait < HoldCycles) begin
      fail($sformatf("flush completed %0d cycles into a %0d-cycle hold", flush_wait, HoldCycles));
    end
    if (init_msgs[OffCell] != 1) fail("held init message not taken during the flush");
    cell_cfg[OffCell].in_size = RingSizeW'(ResizedRing);
    enable_cell(OffCell);
    gen_tiles_left[OffCell] = 12;
    run_until_drained(100000);
    check_events(snap, 0, 0, 0);
    check_quiet_cell(OffCell);
    if (init_msgs[OffCell] != 2) fail($sformatf("%0d init messages", init_msgs[OffCell]));
    $display("  flush held %0d cycles by the init message, %0d beats of the resized ring credited",
             flush_wait, credited[OffCell]);
    end_test("ingress_init_held_flush", "init message held over a flush mishandled");

    // figures
    $display("  cycles %0d, beats sent %0d, stored %0d, tiles %0d", cycle, beats_sent,
             beats_stored, tiles_sent);
    $display("  header beats read %0d, credit messages %0d, most headers pending %0d",
             hdr_beats_read, credit_msgs, max_pending_hdr);
    for (int e = 0; e < NumEngines; e++) begin
      $display("  engine %0d: %0d requests, %0d beats", e, vecs_read[e], beats_read[e]);
    end
    $display("  engine read cycles lost to bank conflicts %0d", bank_waits);
    $display("  events: overrun %0d, drop %0d, format %0d, global %0d", cnt_overrun[TinyCell],
             cnt_drop[OffCell], cnt_format[FormatCell], cnt_global);

    if (failed_tests != 0) begin
      $fatal(1, "%0d ingress tests failed", failed_tests);
    end
    $finish;
  end

  initial begin
    #(64'd10 * CycleLimit * 2);
    $display("FAIL ingress_timeout: simulation ran out of time");
    $fatal(1, "timeout");
  end

endmodule
