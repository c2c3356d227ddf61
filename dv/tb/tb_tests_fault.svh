// =============================================================================
// tb_tests_fault.svh : fault cost, ordering and held credit tests
// =============================================================================

  localparam real         CostLimit = 0.02;

  task automatic cost_figures(input string name, input real base_rate, input real fault_rate,
                              input string base_case, input string fault_case);
    real cost;
    cost = 1.0 - fault_rate / base_rate;
    figure({name, "_base"}, base_rate, "vectors/cycle", base_case);
    figure({name, "_fault"}, fault_rate, "vectors/cycle", fault_case);
    figure({name, "_cost"}, 100.0 * cost, "%", "target <= 2");
    if (cost > CostLimit) begin
      fail($sformatf("%s: throughput of the other cells drops %0.2f%%", name, 100.0 * cost));
    end
  endtask

  task automatic start_four_cells(output phase_t p[4]);
    read_phases();
    quiet_streams();
    for (int c = 0; c < 4; c++) begin
      p[c] = find_phase(c, 0);
      program_cell(c, p[c], 1, 256 * c, 256, 256 * c, 256);
      load_dcredit(c, 256);
      enable_cell(c);
      u_sink.auto_return[c] = 1'b1;
    end
  endtask

  // ===========================================================================
  // isolation_format
  // ===========================================================================

  task automatic test_isolation_format();
    phase_t p[4];
    phase_t healthy;
    phase_t broken;
    phase_t again;
    int from;
    int number;
    real base_rate;
    real fault_rate;
    logic [31:0] data;
    start_four_cells(p);
    healthy = find_phase(3, 1);
    again = find_phase(3, 2);
    broken = find_phase(3, 3);

    // cells 0-2, cell 3 enabled and idle
    from = rec_log_cycle.size();
    for (int c = 0; c < 3; c++) feed(c, p[c], StallTiles);
    score_all(32'h7);
    base_rate = log_rate(from, 32'h7, StallSkip, StallWindow);

    // Cell 3 breaks its format once its first records are out. The window
    // opens when it reads FAULTED, and one more tile per cell covers the
    // records issued before that.
    for (int c = 0; c < 3; c++) feed(c, p[c], StallTiles + 1);
    feed(3, healthy, 1);
    wait_records(3, 8);
    push_input(3, broken, 1);
    wait_state(3, CellFaulted);
    from = rec_log_cycle.size();
    score_all(32'h7);
    fault_rate = log_rate(from, 32'h7, StallSkip, StallWindow);
    cost_figures("isolation_format", base_rate, fault_rate,
                 "cells 0-2, 16-QAM K 16, cell 3 idle, records 512..2560",
                 "cells 0-2 after cell 3 faulted on a header with Nt = 5, records 512..2560");

    // the faulted cell
    reg_read(cell_reg(3, CellStatus), data);
    if (data != StatusFormat) fail($sformatf("cell 3 STATUS 0x%02h after the bad header", data));
    reg_expect(cell_reg(3, CellErrors), 32'd1, "ERRORS after one entry into FAULTED");
    number = 0;
    score_prefix(3, number);
    flush_cell(3, 1'b1);
    score_prefix(3, number);
    $display("cell 3 produced %0d of the %0d records of the tile before the bad header", number,
             healthy.records);
    if (number == 0) fail("cell 3 produced no record before the bad header");
    clear_expected(3);
    expect_status(3, StatusFormat, "STATUS kept over the flush");

    // recovery
    reg_write(cell_reg(3, CellStatus), 32'h3F);
    enable_cell(3);
    feed(3, again, 1);
    score_all(1 << 3);
    for (int c = 0; c < 4; c++) expect_status(c, 32'h0, "STATUS");
    reg_expect(RegGlobalStatus, 32'h0, "GLOBAL_STATUS");
  endtask

  // ===========================================================================
  // isolation_pivot
  // ===========================================================================

  task automatic test_isolation_pivot();
    phase_t p[4];
    phase_t deficient;
    int from;
    real base_rate;
    real fault_rate;
    start_four_cells(p);
    deficient = find_phase(3, 1);

    // cell 3 on a healthy tile of the same shape
    from = rec_log_cycle.size();
    for (int c = 0; c < 4; c++) feed(c, p[c], StallTiles);
    score_all(32'hF);
    base_rate = log_rate(from, 32'h7, StallSkip, StallWindow);
    expect_status(3, 32'h0, "STATUS of cell 3 on the healthy tile");

    // every vector of cell 3 below the pivot floor
    from = rec_log_cycle.size();
    for (int c = 0; c < 3; c++) feed(c, p[c], StallTiles);
    feed(3, deficient, StallTiles);
    score_all(32'hF);
    fault_rate = log_rate(from, 32'h7, StallSkip, StallWindow);
    cost_figures("isolation_pivot", base_rate, fault_rate,
                 "cells 0-2, 16-QAM K 16, cell 3 on a healthy tile, records 512..2560",
                 "cells 0-2, cell 3 on a rank-deficient tile, every vector PIVOT, records 512..2560");

    expect_status(3, StatusPivot, "STATUS after the rank-deficient tile");
    reg_expect(cell_reg(3, CellErrors), 32'(StallTiles * deficient.records), "ERRORS");
    reg_expect(cell_reg(3, CellState), 32'(CellActive), "STATE after PIVOT vectors");
    for (int c = 0; c < 4; c++) begin
      reg_expect(cell_reg(c, CellServed), 32'(2 * StallTiles * p[c].records), "SERVED");
    end
    for (int c = 0; c < 3; c++) expect_status(c, 32'h0, "STATUS");
    reg_expect(RegGlobalStatus, 32'h0, "GLOBAL_STATUS");
  endtask

  // ===========================================================================
  // order_256qam
  // ===========================================================================

  // stable order of the model, then the other orders allowed, per record
  logic [RecW-1:0] ord_rec       [NumDest][$];
  int              ord_beats     [NumDest][$];
  int              ord_nbits     [NumDest][$];
  real             ord_llr       [NumDest][$];
  int              ord_count     [NumDest][$];
  logic [RecW-1:0] ord_alt_rec   [NumDest][$];
  int              ord_alt_beats [NumDest][$];
  int              ord_alt_nbits [NumDest][$];
  real             ord_alt_llr   [NumDest][$];
  int              ord_wide      [NumDest];
  int              ord_taken     [NumDest];
  logic [7:0]      ord_status    [NumDest];
  int              ord_flagged   [NumDest];

  task automatic load_orders(input int cell_id, input phase_t p);
    int fd;
    int value;
    int total;
    read_records({phase_stem(p), "_a0"}, ord_rec[cell_id], ord_beats[cell_id],
                 ord_nbits[cell_id], ord_llr[cell_id]);
    read_records({phase_stem(p), "_x"}, ord_alt_rec[cell_id], ord_alt_beats[cell_id],
                 ord_alt_nbits[cell_id], ord_alt_llr[cell_id]);
    ord_count[cell_id].delete();
    fd = $fopen({phase_stem(p), "_x_count.txt"}, "r");
    if (fd == 0) begin
      fail({"missing ", phase_stem(p), "_x_count.txt"});
      return;
    end
    total = 0;
    while ($fscanf(fd, "%d\n", value) == 1) begin
      ord_count[cell_id].push_back(value);
      total += value;
    end
    $fclose(fd);
    if (ord_rec[cell_id].size() != p.records || ord_count[cell_id].size() != p.records) begin
      fail($sformatf("%s: %0d records and %0d order counts, %0d expected", phase_stem(p),
                     ord_rec[cell_id].size(), ord_count[cell_id].size(), p.records));
    end
    if (ord_alt_rec[cell_id].size() != total) begin
      fail($sformatf("%s: %0d other orders listed, %0d in the files", phase_stem(p), total,
                     ord_alt_rec[cell_id].size()));
    end
    ord_wide[cell_id] = 0;
    ord_taken[cell_id] = 0;
    ord_status[cell_id] = '0;
    ord_flagged[cell_id] = 0;
  endtask

  // Picks the allowed order that the record carries and scores the record
  // against the model's run with that order.
  task automatic check_order(input int cell_id, input int number, input int first,
                             input logic [RecW-1:0] got, input int got_beats);
    int count;
    int chosen;
    string allowed;
    logic [RecW-1:0] want;
    count = ord_count[cell_id][number];
    chosen = 0;
    if (got[23:0] != ord_rec[cell_id][number][23:0]) begin
      chosen = -1;
      for (int j = 0; j < count; j++) begin
        if (got[23:0] == ord_alt_rec[cell_id][first+j][23:0]) chosen = j + 1;
      end
    end
    if (count > 0) ord_wide[cell_id]++;
    if (chosen > 0) ord_taken[cell_id]++;
    if (chosen < 0) begin
      allowed = $sformatf("%06h", ord_rec[cell_id][number][23:0]);
      for (int j = 0; j < count; j++) begin
        allowed = {allowed, $sformatf(" %06h", ord_alt_rec[cell_id][first+j][23:0])};
      end
      fail($sformatf("cell %0d record %0d: permutation %06h is not an allowed order (%s)", cell_id,
                     number, got[23:0], allowed));
      chosen = 0;
    end

    if (chosen == 0) begin
      want = ord_rec[cell_id][number];
      exp_beats[cell_id].push_back(ord_beats[cell_id][number]);
      exp_nbits[cell_id].push_back(ord_nbits[cell_id][number]);
      for (int k = 0; k < LlrSlots; k++) exp_llr[cell_id].push_back(ord_llr[cell_id][number*LlrSlots+k]);
    end else begin
      int alt;
      alt = first + chosen - 1;
      want = ord_alt_rec[cell_id][alt];
      exp_beats[cell_id].push_back(ord_alt_beats[cell_id][alt]);
      exp_nbits[cell_id].push_back(ord_alt_nbits[cell_id][alt]);
      for (int k = 0; k < LlrSlots; k++) exp_llr[cell_id].push_back(ord_alt_llr[cell_id][alt*LlrSlots+k]);
    end
    exp_rec[cell_id].push_back(want);
    ord_status[cell_id] |= want[31:24];
    ord_flagged[cell_id] += (want[31:24] != 8'h00);
    check_record(cell_id, number, 1'b1, got, got_beats);
  endtask

  task automatic score_orders(input int mask);
    int number[NumDest];
    int first[NumDest];
    int busy;
    for (int c = 0; c < NumDest; c++) begin
      number[c] = 0;
      first[c] = 0;
    end
    do begin
      busy = 0;
      for (int c = 0; c < NumDest; c++) begin
        if (!mask[c]) continue;
        while (number[c] < ord_rec[c].size() && u_sink.rec_q[c].size() != 0) begin
          logic [RecW-1:0] got;
          int got_beats;
          got = u_sink.rec_q[c].pop_front();
          got_beats = u_sink.rec_beats_q[c].pop_front();
          check_order(c, number[c], first[c], got, got_beats);
          first[c] += ord_count[c][number[c]];
          number[c]++;
        end
        busy += ord_rec[c].size() - number[c];
      end
      if (busy != 0) @(posedge clk);
    end while (busy != 0);
  endtask

  task automatic test_order_256qam();
    int mask;
    read_phases();
    u_src.gap_pct = 10;
    u_src.credit_stall_pct = 10;
    u_sink.ready_pct = 80;
    u_sink.grant_gap_pct = 20;
    mask = 0;
    foreach (phases[i]) begin
      int cell_id;
      cell_id = phases[i].cell_id;
      program_cell(cell_id, phases[i], 1, 256 * i, 256, 256 * i, 256);
      load_dcredit(cell_id, 32);
      enable_cell(cell_id);
      u_sink.auto_return[cell_id] = 1'b1;
      load_orders(cell_id, phases[i]);
      push_input(cell_id, phases[i], 1);
      mask |= 1 << cell_id;
    end
    score_orders(mask);
    u_axil.idle(50);

    foreach (phases[i]) begin
      int cell_id;
      string mode;
      logic [31:0] status;
      cell_id = phases[i].cell_id;
      mode = "real";
      if (phases[i].order != 0) mode = "complex";
      $display("FIGURE order_256qam_cell%0d_other_order %0d records (%s ordering, %0d of %0d vectors with more than one allowed order)",
               cell_id, ord_taken[cell_id], mode, ord_wide[cell_id], phases[i].records);
      if (u_sink.rec_q[cell_id].size() != 0) fail($sformatf("cell %0d: extra records", cell_id));
      reg_expect(cell_reg(cell_id, CellServed), 32'(phases[i].records), "SERVED");
      status = 32'(ord_status[cell_id][0]) << 3 | 32'(ord_status[cell_id][1]) << 4;
      expect_status(cell_id, status, "STATUS");
      reg_expect(cell_reg(cell_id, CellErrors), 32'(ord_flagged[cell_id]), "ERRORS");
    end
    reg_expect(RegGlobalStatus, 32'h0, "GLOBAL_STATUS");
  endtask

  // ===========================================================================
  // flush_credit_hold
  // ===========================================================================

  localparam int unsigned HoldRepeats    = 6;
  localparam int unsigned HoldStallPct   = 10;
  localparam int unsigned HoldStretch    = 3000;
  localparam int unsigned HoldFlushLimit = 20000;
  localparam int unsigned HoldReturnWait = 4000;
  localparam int unsigned HoldRingBase   = 256;
  localparam int unsigned HoldRingFirst  = 256;
  localparam int unsigned HoldRingHeld   = 200;
  localparam int unsigned HoldRingLast   = 120;

  // credit port log
  bit              credit_check = 1'b0;
  bit              credit_waiting = 1'b0;
  mzd_credit_req_t credit_offered;
  bit              credit_watch   [NumDest];
  int              credit_ring    [NumDest];
  longint unsigned init_cycle     [NumDest];
  int              init_beats     [NumDest];

  // waiting messages held unchanged, init messages logged
  always @(posedge clk) begin
    if (rst_n && credit_check) begin
      if (credit_waiting && (!credit_req.valid || credit_req != credit_offered)) begin
        fail($sformatf("credit message of cell %0d (%0d beats, init %0d) changed while waiting",
                       credit_offered.cell_id, credit_offered.beats, credit_offered.init));
      end
      if (credit_req.valid && credit_rsp.ready && credit_req.init) begin
        init_cycle[credit_req.cell_id] <= cycle;
        init_beats[credit_req.cell_id] <= int'(credit_req.beats);
      end
    end
    credit_waiting <= rst_n && credit_req.valid && !credit_rsp.ready;
    credit_offered <= credit_req;
  end

  // The sender's count is the init beats plus the returned beats minus the
  // beats sent, so it never exceeds the ring unless beats come back twice.
  always @(negedge clk) begin
    for (int c = 0; c < NumDest; c++) begin
      if (credit_watch[c] && u_src.credits[c] > credit_ring[c]) begin
        fail($sformatf("cell %0d: sender holds %0d credits for a ring of %0d beats", c,
                       u_src.credits[c], credit_ring[c]));
        credit_watch[c] = 1'b0;
      end
    end
  end

  task automatic credit_hold(output longint unsigned from);
    u_src.credit_stall_pct = 100;
    while (credit_rsp.ready) @(posedge clk);
    from = cycle;
  endtask

  task automatic credit_release(output longint unsigned from);
    u_src.credit_stall_pct = 0;
    while (!credit_rsp.ready) @(posedge clk);
    from = cycle;
    u_src.credit_stall_pct = HoldStallPct;
  endtask

  // every freed beat returned
  task automatic expect_credits_back(input int cell_id);
    longint unsigned limit;
    limit = cycle + HoldReturnWait;
    while (u_src.credits[cell_id] != credit_ring[cell_id] && cycle < limit) @(posedge clk);
    if (u_src.credits[cell_id] != credit_ring[cell_id]) begin
      fail($sformatf("cell %0d: sender holds %0d credits after its traffic, ring of %0d beats",
                     cell_id, u_src.credits[cell_id], credit_ring[cell_id]));
    end
  endtask

  task automatic read_state_until(input int cell_id, input mzd_cell_state_e state,
                                  input longint unsigned limit, output logic [31:0] data);
    do begin
      u_axil.idle(4);
      reg_read(cell_reg(cell_id, CellState), data);
    end while (data[1:0] != state && cycle < limit);
  endtask

  task automatic test_flush_credit_hold();
    phase_t steady;
    phase_t first;
    phase_t after;
    int number;
    int served;
    int inits;
    int polls;
    longint unsigned hold_from;
    longint unsigned release_from;
    longint unsigned disabled_seen;
    longint unsigned stretch_end;
    logic [31:0] data;

    read_phases();
    steady = find_phase(0, 0);
    first = find_phase(1, 0);
    after = find_phase(1, 1);
    u_src.gap_pct = 10;
    u_src.credit_stall_pct = HoldStallPct;
    u_sink.ready_pct = 85;
    u_sink.grant_gap_pct = 20;
    for (int c = 0; c < NumDest; c++) begin
      credit_watch[c] = 1'b0;
      init_cycle[c] = 0;
      init_beats[c] = 0;
    end
    credit_check = 1'b1;
    program_cell(0, steady, 1, 0, HoldRingFirst, 0, 256);
    program_cell(1, first, 1, HoldRingBase, HoldRingFirst, 256, 256);
    for (int c = 0; c < 2; c++) begin
      load_dcredit(c, 64);
      enable_cell(c);
      credit_ring[c] = HoldRingFirst;
      credit_watch[c] = 1'b1;
      u_sink.auto_return[c] = 1'b1;
    end

    fork
      begin
        feed(0, steady, HoldRepeats);
        score_all(1 << 0);
      end
      begin
        // first flush inside the hold, cell 1 in the middle of a tile
        feed(1, first, 1);
        wait_records(1, 120);
        credit_hold(hold_from);
        if (u_src.backlog(0) == 0) fail("cell 0 had no input left when the hold started");
        credit_watch[1] = 1'b0;
        u_src.hold_for_init(1);
        reg_write(cell_reg(1, CellCtrl), 32'h2);
        read_state_until(1, CellDisabled, hold_from + HoldFlushLimit, data);
        if (data[1:0] != CellDisabled || credit_rsp.ready) begin
          fail($sformatf("cell 1 in state %0d %0d cycles into the hold, init message long taken",
                         data[1:0], cycle - hold_from));
          finish_test();
        end
        number = 0;
        score_prefix(1, number);
        served = number;
        clear_expected(1);
        $display("cell 1: %0d records, flushed by cycle %0d with ready low from cycle %0d", number,
                 cycle, hold_from);

        // second flush with the init message waiting
        reg_write(cell_reg(1, CellInRing), 32'(HoldRingBase) | (32'(HoldRingHeld) << 16));
        inits = u_src.init_count[1];
        reg_write(cell_reg(1, CellCtrl), 32'h1);
        reg_expect(cell_reg(1, CellState), 32'(CellActive), "STATE after an enable with ready low");
        reg_write(cell_reg(1, CellCtrl), 32'h2);
        stretch_end = cycle + HoldStretch;
        polls = 0;
        while (cycle < stretch_end) begin
          reg_read(cell_reg(1, CellState), data);
          polls++;
          if (data[1:0] != CellFlushing) begin
            fail($sformatf("cell 1 in state %0d at cycle %0d, its init message not taken",
                           data[1:0], cycle));
          end
          u_axil.idle(20);
        end
        reg_expect(cell_reg(1, CellCtrl), 32'h2, "CTRL while the flush waits for the init message");
        reg_expect(cell_reg(0, CellState), 32'(CellActive), "STATE of cell 0 in the hold");
        if (u_src.init_count[1] != inits) fail("init message of cell 1 taken while ready was low");
        if (!credit_req.valid) fail("no credit message on the port while an init message waits");
        if (credit_rsp.ready) fail("credit ready rose before the release");
        $display("cell 1: STATE read FLUSHING %0d times from cycle %0d to %0d", polls,
                 stretch_end - HoldStretch, cycle);

        // release, then the init message and the end of the flush
        credit_release(release_from);
        read_state_until(1, CellDisabled, release_from + HoldFlushLimit, data);
        disabled_seen = cycle;
        if (data[1:0] != CellDisabled) begin
          fail($sformatf("cell 1 in state %0d %0d cycles after the release", data[1:0],
                         cycle - release_from));
          finish_test();
        end
        if (u_src.init_count[1] != inits + 1) begin
          fail($sformatf("cell 1: %0d init messages taken over the held flush",
                         u_src.init_count[1] - inits));
        end else begin
          if (init_beats[1] != HoldRingHeld) begin
            fail($sformatf("cell 1: held init message of %0d beats, ring of %0d", init_beats[1],
                           HoldRingHeld));
          end
          if (init_cycle[1] < release_from || init_cycle[1] >= disabled_seen) begin
            fail($sformatf("cell 1: init message taken at cycle %0d, ready back at %0d, %s %0d",
                           init_cycle[1], release_from, "DISABLED read at", disabled_seen));
          end
        end
        $display("cell 1: ready back at cycle %0d, init message taken at %0d, DISABLED read at %0d",
                 release_from, init_cycle[1], disabled_seen);
        if (u_sink.rec_q[1].size() != 0) fail("cell 1: records from an enable with no input");

        // The sender counts nothing of the cell from the end of the flush to
        // the init message of the next enable.
        u_src.hold_for_init(1);

        // a clean tile after the next enable
        reg_write(cell_reg(1, CellInRing), 32'(HoldRingBase) | (32'(HoldRingLast) << 16));
        enable_cell(1);
        if (init_beats[1] != HoldRingLast) begin
          fail($sformatf("cell 1: init message of %0d beats after the last enable, ring of %0d",
                         init_beats[1], HoldRingLast));
        end
        credit_ring[1] = HoldRingLast;
        credit_watch[1] = 1'b1;
        feed(1, after, 1);
        score_all(1 << 1);
        served += after.records;
        if (u_src.backlog(0) == 0) $display("cell 0 input ran out before the last tile of cell 1");
        expect_credits_back(1);
      end
    join
    expect_credits_back(0);

    u_axil.idle(50);
    for (int c = 0; c < 2; c++) begin
      if (u_sink.rec_q[c].size() != 0) fail($sformatf("cell %0d: extra records", c));
      expect_status(c, 32'h0, "STATUS");
      reg_expect(cell_reg(c, CellErrors), 32'h0, "ERRORS");
      reg_expect(cell_reg(c, CellState), 32'(CellActive), "STATE at the end");
    end
    reg_expect(cell_reg(0, CellServed), 32'(HoldRepeats * steady.records), "SERVED");
    reg_expect(cell_reg(1, CellServed), 32'(served), "SERVED");
    reg_expect(RegGlobalStatus, 32'h0, "GLOBAL_STATUS");
    credit_check = 1'b0;
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  function automatic bit fault_test(input string name);
    case (name)
      "isolation_format", "isolation_pivot", "order_256qam", "flush_credit_hold": return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic longint unsigned fault_timeout(input string name);
    case (name)
      "order_256qam": return 400_000;
      default: return 600_000;
    endcase
  endfunction

  task automatic run_fault_test(input string name);
    case (name)
      "isolation_format": test_isolation_format();
      "isolation_pivot": test_isolation_pivot();
      "order_256qam": test_order_256qam();
      "flush_credit_hold": test_flush_credit_hold();
      default: fail({"unknown test ", name});
    endcase
  endtask
