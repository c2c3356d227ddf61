// =============================================================================
// tb_tests_fault.svh : fault cost and ordering tolerance tests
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
  // Dispatch
  // ===========================================================================

  function automatic bit fault_test(input string name);
    case (name)
      "isolation_format", "isolation_pivot", "order_256qam": return 1'b1;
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
      default: fail({"unknown test ", name});
    endcase
  endtask
