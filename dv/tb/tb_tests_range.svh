// =============================================================================
// tb_tests_range.svh : saturated LLR and flush under output traffic tests
// =============================================================================

  // ===========================================================================
  // Record framing on the output port
  // ===========================================================================

  bit                  frame_check = 1'b0;
  int                  frame_cell;
  int                  frame_beats;
  int                  frame_seen = 0;
  logic [OutBeatW-1:0] frame_first;
  longint unsigned     frame_start;
  int                  frame_count  [NumDest];
  bit                  frame_closed [NumDest];
  longint unsigned     frame_cycle  [NumDest][$];

  function automatic int format_beats(input logic [7:0] format);
    return (8 + 2 * (int'(format[3:2]) + 1) * (int'(format[1:0]) + 1) + 15) / 16;
  endfunction

  task automatic frame_reset();
    frame_seen = 0;
    for (int c = 0; c < NumDest; c++) begin
      frame_count[c] = 0;
      frame_closed[c] = 1'b0;
      frame_cycle[c].delete();
    end
    frame_check = 1'b1;
  endtask

  // The length of a record comes from byte 5 of its first beat. A beat of
  // another cell before the last beat, or TLAST off that beat, cuts the record.
  always @(posedge clk) begin
    if (rst_n && frame_check && out_req.tvalid && out_rsp.tready) begin
      int cell_id;
      cell_id = int'(out_req.tdest);
      if (frame_closed[cell_id]) begin
        fail($sformatf("cycle %0d: beat of cell %0d after its flush completed (tdata %032h)",
                       cycle, cell_id, out_req.tdata));
      end
      if (frame_seen != 0 && cell_id != frame_cell) begin
        fail($sformatf("cycle %0d: record %0d of cell %0d (from cycle %0d, beat 0 %032h) cut after %0d of %0d beats by a beat of cell %0d (tdata %032h, tlast %0d)",
                       cycle, frame_count[frame_cell], frame_cell, frame_start, frame_first,
                       frame_seen, frame_beats, cell_id, out_req.tdata, out_req.tlast));
        frame_seen = 0;
      end
      if (frame_seen == 0) begin
        frame_cell = cell_id;
        frame_beats = format_beats(out_req.tdata[47:40]);
        frame_first = out_req.tdata;
        frame_start = cycle;
      end
      frame_seen++;
      if (out_req.tlast != (frame_seen == frame_beats)) begin
        fail($sformatf("cycle %0d: record %0d of cell %0d (beat 0 %032h) has TLAST %0d on beat %0d of %0d",
                       cycle, frame_count[cell_id], cell_id, frame_first, out_req.tlast,
                       frame_seen - 1, frame_beats));
      end
      if (out_req.tlast) frame_cycle[cell_id].push_back(cycle);
      if (out_req.tlast || frame_seen == frame_beats) begin
        frame_count[cell_id]++;
        frame_seen = 0;
      end
    end
  end

  function automatic string record_text(input logic [RecW-1:0] rec, input int beats);
    string text;
    text = "";
    for (int n = 0; n < 16 * beats && n < RecW / 8; n++) begin
      text = {text, $sformatf("%s%02h", (n == 0) ? "" : " ", rec_byte(rec, n))};
    end
    return text;
  endfunction

  // ===========================================================================
  // llr_saturated
  // ===========================================================================

  // Every byte of the record must equal the model, the LLR bytes included.
  task automatic check_exact(input int cell_id, input int number, input logic [RecW-1:0] got,
                             input int got_beats);
    /* verilator no_inline_task */
    logic [RecW-1:0] want;
    int want_beats;
    longint unsigned seen_cycle;
    real discard;

    want = exp_rec[cell_id].pop_front();
    want_beats = exp_beats[cell_id].pop_front();
    void'(exp_nbits[cell_id].pop_front());
    for (int i = 0; i < LlrSlots; i++) discard = exp_llr[cell_id].pop_front();
    seen_cycle = (frame_cycle[cell_id].size() != 0) ? frame_cycle[cell_id].pop_front() : 0;
    if (got_beats != want_beats || got != want) begin
      fail($sformatf("cell %0d record %0d (tag 0x%04h index %0d) at cycle %0d: bytes %s, expected %s",
                     cell_id, number, want[63:48], want[39:32], seen_cycle,
                     record_text(got, got_beats), record_text(want, want_beats)));
    end
  endtask

  task automatic score_exact(input int mask);
    int left[NumDest];
    int number[NumDest];
    int busy;
    for (int c = 0; c < NumDest; c++) begin
      left[c] = mask[c] ? exp_rec[c].size() : 0;
      number[c] = 0;
    end
    do begin
      busy = 0;
      for (int c = 0; c < NumDest; c++) begin
        while (left[c] > 0 && u_sink.rec_q[c].size() != 0) begin
          logic [RecW-1:0] got;
          int got_beats;
          got = u_sink.rec_q[c].pop_front();
          got_beats = u_sink.rec_beats_q[c].pop_front();
          check_exact(c, number[c], got, got_beats);
          number[c]++;
          left[c]--;
        end
        busy += left[c];
      end
      if (busy != 0) @(posedge clk);
    end while (busy != 0);
  endtask

  task automatic test_llr_saturated();
    read_phases();
    frame_reset();
    u_src.gap_pct = 10;
    u_src.credit_stall_pct = 10;
    u_sink.ready_pct = 90;
    u_sink.grant_gap_pct = 20;
    foreach (phases[i]) begin
      int cell_id;
      cell_id = phases[i].cell_id;
      program_cell(cell_id, phases[i], 1, 256 * i, 256, 256 * i, 256);
      load_dcredit(cell_id, 32);
      enable_cell(cell_id);
      u_sink.auto_return[cell_id] = 1'b1;
      expect_phase(cell_id, phases[i], 1);
      push_input(cell_id, phases[i], 1);
    end
    score_exact(32'h3);

    u_axil.idle(50);
    foreach (phases[i]) begin
      int cell_id;
      cell_id = phases[i].cell_id;
      if (u_sink.rec_q[cell_id].size() != 0) fail($sformatf("cell %0d: extra records", cell_id));
      reg_expect(cell_reg(cell_id, CellServed), 32'(phases[i].records), "SERVED");
      expect_status(cell_id, 32'h0, "STATUS");
      reg_expect(cell_reg(cell_id, CellErrors), 32'h0, "ERRORS");
    end
    reg_expect(RegGlobalStatus, 32'h0, "GLOBAL_STATUS");
  endtask

  // ===========================================================================
  // flush_drain
  // ===========================================================================

  localparam int unsigned DrainFlushes  = 24;
  localparam int unsigned DrainFillMax  = 1500;
  localparam int unsigned DrainWaitMax  = 40;
  localparam int unsigned DrainBacklog  = 160;
  localparam int unsigned DrainCredits  = 4000;
  localparam int unsigned DrainRing     = 340;

  bit drain_done;
  int drain_midstream;
  int drain_partnered;
  int drain_served;

  // One epoch of cell 0. Its records pile up behind withheld credits, the
  // sender stops, a lump of credits lets them stream at full rate, and the
  // flush lands in that stream. The records seen must be a prefix of the epoch.
  task automatic drain_round(input phase_t p, input int round);
    int fill;
    int wait_count;
    int number;
    int records_before;
    logic [31:0] ctrl;

    // The sink would otherwise keep granting the rest of the last lump.
    u_sink.auto_return[0] = 1'b0;
    u_sink.to_grant[0] = 0;
    repeat (2) @(posedge clk);
    load_dcredit(0, 0);
    frame_closed[0] = 1'b0;
    enable_cell(0);
    feed(0, p, 1);
    while (u_src.backlog(0) != 0) @(posedge clk);
    fill = $urandom_range(DrainFillMax);
    repeat (fill) @(posedge clk);

    u_src.hold_for_init(0);
    u_sink.auto_return[0] = 1'b1;
    u_sink.grant(0, DrainCredits);
    wait_count = $urandom_range(DrainWaitMax, 1);
    while (u_sink.rec_q[0].size() < wait_count) @(posedge clk);
    case ($urandom_range(2))
      0: ctrl = 32'h2;
      1: ctrl = 32'h3;
      default: ctrl = 32'h0;
    endcase
    if (u_src.backlog(1) != 0 && u_src.backlog(2) != 0) drain_partnered++;
    reg_write(cell_reg(0, CellCtrl), ctrl);
    records_before = frame_count[0];
    wait_state(0, CellDisabled);
    frame_closed[0] = 1'b1;

    number = 0;
    score_prefix(0, number);
    if (u_sink.partial_len[0] != 0) begin
      fail($sformatf("flush %0d: cell 0 left %0d beats of a record without TLAST", round,
                     u_sink.partial_len[0]));
      u_sink.partial_len[0] = 0;
      u_sink.partial[0] = '0;
    end
    clear_expected(0);
    drain_served += number;
    if (frame_count[0] > records_before && number < p.records) drain_midstream++;
    $display("flush %0d: CTRL 0x%0h after %0d fill cycles and %0d records, %0d of %0d records sent, %0d after the write",
             round, ctrl, fill, wait_count, number, p.records, frame_count[0] - records_before);
  endtask

  task automatic test_flush_drain();
    phase_t partner[3];
    int fed[3];
    read_phases();
    quiet_streams();
    frame_reset();
    drain_done = 1'b0;
    drain_midstream = 0;
    drain_partnered = 0;
    drain_served = 0;
    for (int c = 1; c < 3; c++) begin
      partner[c] = find_phase(c, 0);
      fed[c] = 0;
      program_cell(c, partner[c], 1, DrainRing * c, DrainRing, DrainRing * c, DrainRing);
      load_dcredit(c, DrainCredits);
      enable_cell(c);
      u_sink.auto_return[c] = 1'b1;
    end

    fork
      begin
        while (!drain_done) begin
          for (int c = 1; c < 3; c++) begin
            if (u_src.backlog(c) < DrainBacklog) begin
              feed(c, partner[c], 1);
              fed[c]++;
            end
          end
          repeat (16) @(posedge clk);
        end
        score_all(32'h6);
      end
      begin
        for (int phase = 0; phase < 2; phase++) begin
          phase_t p;
          p = find_phase(0, phase);
          program_cell(0, p, 1, 0, DrainRing, 0, DrainRing);
          for (int round = 0; round < DrainFlushes; round++) begin
            drain_round(p, phase * DrainFlushes + round);
          end
        end
        drain_done = 1'b1;
      end
    join

    // Most flushes must end a stream of records of cell 0 before the end of
    // the epoch, or the run did not reach the case.
    $display("FIGURE flush_drain_midstream %0d of %0d flushes ended a stream of records of cell 0 early",
             drain_midstream, 2 * DrainFlushes);
    $display("FIGURE flush_drain_partnered %0d of %0d flushes with input queued for cells 1 and 2",
             drain_partnered, 2 * DrainFlushes);
    if (drain_midstream < DrainFlushes) fail("fewer than half the flushes ended a stream of cell 0");
    if (drain_partnered != 2 * DrainFlushes) fail("cells 1 and 2 ran out of input during a flush");

    u_axil.idle(50);
    for (int c = 0; c < 3; c++) begin
      if (u_sink.rec_q[c].size() != 0) fail($sformatf("cell %0d: extra records", c));
      expect_status(c, 32'h0, "STATUS");
      reg_expect(cell_reg(c, CellErrors), 32'h0, "ERRORS");
    end
    reg_expect(cell_reg(0, CellServed), 32'(drain_served), "SERVED of the flushed cell");
    for (int c = 1; c < 3; c++) begin
      reg_expect(cell_reg(c, CellServed), 32'(fed[c] * partner[c].records), "SERVED");
    end
    reg_expect(RegGlobalStatus, 32'h0, "GLOBAL_STATUS");
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  function automatic bit range_test(input string name);
    case (name)
      "llr_saturated", "flush_drain", "accuracy_16qam_seed2120", "accuracy_16qam_seed2126",
      "accuracy_64qam_seed2164":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic longint unsigned range_timeout(input string name);
    case (name)
      "llr_saturated": return 200_000;
      "flush_drain": return 1_000_000;
      default: return 3_000_000;
    endcase
  endfunction

  task automatic run_range_test(input string name);
    case (name)
      "llr_saturated": test_llr_saturated();
      "flush_drain": test_flush_drain();
      default: test_accuracy();
    endcase
  endtask
