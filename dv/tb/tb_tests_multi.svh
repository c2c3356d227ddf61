// =============================================================================
// tb_tests_multi.svh : multi-cell, recovery and measurement tests
// =============================================================================

  localparam logic [11:0] RegIrqStatus = 12'h010;
  localparam logic [11:0] CellWeight = 12'h18;

  localparam logic [31:0] StatusOverrun = 32'h01;
  localparam logic [31:0] StatusDrop = 32'h02;
  localparam logic [31:0] StatusFormat = 32'h04;
  localparam logic [31:0] StatusPivot = 32'h08;

  // ===========================================================================
  // Phase files
  // ===========================================================================

  typedef struct {
    int cell_id;
    int phase;
    int bits_axis_m1;
    int k;
    int order;
    int clip;
    int weight;
    int records;
    int in_beats;
    int configs;
  } phase_t;

  phase_t phases[$];

  task automatic read_phases();
    int fd;
    phase_t p;
    phases.delete();
    fd = $fopen({case_dir, "/phases.txt"}, "r");
    if (fd == 0) begin
      fail({"missing case file ", case_dir, "/phases.txt"});
      finish_test();
    end
    while ($fscanf(fd, "%d %d %d %d %d %d %d %d %d %d\n", p.cell_id, p.phase, p.bits_axis_m1,
                   p.k, p.order, p.clip, p.weight, p.records, p.in_beats, p.configs) == 10) begin
      phases.push_back(p);
    end
    $fclose(fd);
  endtask

  function automatic phase_t find_phase(input int file_cell, input int phase);
    foreach (phases[i]) if (phases[i].cell_id == file_cell && phases[i].phase == phase) return phases[i];
    fail($sformatf("case has no phase %0d of cell %0d", phase, file_cell));
    return phases[0];
  endfunction

  function automatic string phase_stem(input phase_t p);
    return $sformatf("%s/c%0d_p%0d", case_dir, p.cell_id, p.phase);
  endfunction

  task automatic read_input(input phase_t p, output logic [InBeatW-1:0] beats[$], output bit lasts[$]);
    int fd;
    int dest;
    int last;
    logic [InBeatW-1:0] data;
    fd = $fopen({phase_stem(p), "_in.hex"}, "r");
    if (fd == 0) begin
      fail({"missing ", phase_stem(p), "_in.hex"});
      return;
    end
    while ($fscanf(fd, "%h %h %h\n", dest, last, data) == 3) begin
      beats.push_back(data);
      lasts.push_back(last[0]);
    end
    $fclose(fd);
    if (beats.size() != p.in_beats) fail($sformatf("%s: %0d input beats", phase_stem(p), beats.size()));
  endtask

  // Queues the input of a phase file on any cell, so one file can feed several.
  task automatic push_input(input int cell_id, input phase_t p, input int repeats);
    logic [InBeatW-1:0] beats[$];
    bit lasts[$];
    read_input(p, beats, lasts);
    repeat (repeats) foreach (beats[i]) u_src.push_beat(cell_id, DestW'(cell_id), lasts[i], beats[i]);
  endtask

  task automatic read_records(input string stem, output logic [RecW-1:0] recs[$],
                              output int beats[$], output int nbits[$], output real llrs[$]);
    /* verilator no_inline_task */
    int fd;
    int last;
    int count;
    int n;
    real value;
    logic [OutBeatW-1:0] beat;
    logic [RecW-1:0] rec;
    fd = $fopen({stem, ".hex"}, "r");
    if (fd == 0) begin
      fail({"missing ", stem, ".hex"});
      return;
    end
    rec = '0;
    count = 0;
    while ($fscanf(fd, "%h %h\n", last, beat) == 2) begin
      if (count < RecBeatsMax) rec[OutBeatW*count+:OutBeatW] = beat;
      count++;
      if (last != 0) begin
        recs.push_back(rec);
        beats.push_back(count);
        rec = '0;
        count = 0;
      end
    end
    $fclose(fd);
    fd = $fopen({stem, "_llr.txt"}, "r");
    if (fd == 0) begin
      fail({"missing ", stem, "_llr.txt"});
      return;
    end
    while ($fscanf(fd, "%d", n) == 1) begin
      nbits.push_back(n);
      for (int i = 0; i < LlrSlots; i++) begin
        void'($fscanf(fd, "%f", value));
        llrs.push_back(value);
      end
    end
    $fclose(fd);
  endtask

  // Appends the model's records of a phase to the cell's scoreboard.
  task automatic expect_phase(input int cell_id, input phase_t p, input int repeats);
    logic [RecW-1:0] recs[$];
    int beats[$];
    int nbits[$];
    real llrs[$];
    read_records({phase_stem(p), "_a0"}, recs, beats, nbits, llrs);
    if (recs.size() != p.records || nbits.size() != p.records) begin
      fail($sformatf("%s: expected files hold %0d records", phase_stem(p), recs.size()));
    end
    repeat (repeats) begin
      foreach (recs[i]) begin
        exp_rec[cell_id].push_back(recs[i]);
        exp_beats[cell_id].push_back(beats[i]);
        exp_nbits[cell_id].push_back(nbits[i]);
      end
      foreach (llrs[i]) exp_llr[cell_id].push_back(llrs[i]);
    end
  endtask

  task automatic clear_expected(input int cell_id);
    exp_rec[cell_id].delete();
    exp_beats[cell_id].delete();
    exp_llr[cell_id].delete();
    exp_nbits[cell_id].delete();
  endtask

  // Runs a phase file on a cell: input queued, records expected.
  task automatic feed(input int cell_id, input phase_t p, input int repeats);
    expect_phase(cell_id, p, repeats);
    push_input(cell_id, p, repeats);
  endtask

  // ===========================================================================
  // Cell control
  // ===========================================================================

  task automatic load_dcredit(input int cell_id, input int beats);
    reg_write(cell_reg(cell_id, CellDcredit), 32'(beats));
    u_sink.note_replaced(cell_id, beats);
  endtask

  task automatic program_cell(input int cell_id, input phase_t p, input int weight,
                              input int in_base, input int in_size, input int out_base,
                              input int out_size);
    reg_write(cell_reg(cell_id, CellInRing), 32'(in_base) | (32'(in_size) << 16));
    reg_write(cell_reg(cell_id, CellOutRing), 32'(out_base) | (32'(out_size) << 16));
    reg_write(cell_reg(cell_id, CellMod), 32'(p.bits_axis_m1));
    reg_write(cell_reg(cell_id, CellK), 32'(p.k));
    reg_write(cell_reg(cell_id, CellOrder), 32'(p.order));
    reg_write(cell_reg(cell_id, CellClip), 32'(p.clip));
    reg_write(cell_reg(cell_id, CellWeight), 32'(weight));
  endtask

  // The sender holds the cell's traffic end_cycle the init message of this enable.
  task automatic enable_cell(input int cell_id);
    int earlier;
    earlier = u_src.init_count[cell_id];
    u_src.hold_for_init(cell_id);
    reg_write(cell_reg(cell_id, CellCtrl), 32'h1);
    reg_expect(cell_reg(cell_id, CellState), 32'(CellActive), "STATE after enable");
    while (!(u_src.init_count[cell_id] > earlier)) @(posedge clk);
  endtask

  task automatic flush_cell(input int cell_id, input bit stop_first);
    if (stop_first) u_src.hold_for_init(cell_id);
    reg_write(cell_reg(cell_id, CellCtrl), 32'h2);
    wait_state(cell_id, CellDisabled);
  endtask

  // Records received so far must be the head of the cell's expected stream.
  task automatic score_prefix(input int cell_id, inout int number);
    while (u_sink.rec_q[cell_id].size() != 0) begin
      logic [RecW-1:0] got;
      int got_beats;
      got = u_sink.rec_q[cell_id].pop_front();
      got_beats = u_sink.rec_beats_q[cell_id].pop_front();
      if (exp_rec[cell_id].size() == 0) begin
        fail($sformatf("cell %0d: record %0d beyond the expected stream", cell_id, number));
      end else begin
        check_record(cell_id, number, 1'b1, got, got_beats);
      end
      number++;
    end
  endtask

  task automatic expect_status(input int cell_id, input logic [31:0] value, input string what);
    reg_expect(cell_reg(cell_id, CellStatus), value, what);
  endtask

  task automatic quiet_streams();
    u_src.gap_pct = 0;
    u_src.credit_stall_pct = 0;
    u_sink.ready_pct = 100;
    u_sink.grant_gap_pct = 0;
  endtask

  // ===========================================================================
  // Record log and measurements
  // ===========================================================================

  longint unsigned rec_log_cycle[$];
  int              rec_log_cell [$];
  longint unsigned last_in_cycle[NumDest];
  longint unsigned drained_cycle[NumDest];
  bit              watch_drain  [NumDest];

  always @(posedge clk) begin
    if (rst_n && out_req.tvalid && out_rsp.tready && out_req.tlast) begin
      rec_log_cycle.push_back(cycle);
      rec_log_cell.push_back(int'(out_req.tdest));
    end
    if (rst_n && in_req.tvalid && in_rsp.tready) last_in_cycle[in_req.tdest] <= cycle;
    for (int c = 0; c < NumDest; c++) begin
      if (watch_drain[c] && u_src.backlog(c) == 0) begin
        drained_cycle[c] <= cycle;
        watch_drain[c] <= 1'b0;
      end
    end
  end

  function automatic bit in_mask(input int cell_id, input int mask);
    return mask[cell_id];
  endfunction

  // Cycles between the records skip and skip + count of the cells in mask
  // (counted from log entry from); 0 when the log is shorter.
  function automatic longint unsigned log_span(input int from, input int mask, input int skip,
                                               input int count);
    int seen;
    longint unsigned first;
    seen = 0;
    first = 0;
    for (int i = from; i < rec_log_cycle.size(); i++) begin
      if (!in_mask(rec_log_cell[i], mask)) continue;
      if (seen == skip) first = rec_log_cycle[i];
      if (seen == skip + count) return rec_log_cycle[i] - first;
      seen++;
    end
    fail($sformatf("record log holds %0d records of mask 0x%0h, %0d needed", seen, mask,
                   skip + count + 1));
    return 0;
  endfunction

  // Vectors per cycle over the same records, 0 when the log is shorter.
  function automatic real log_rate(input int from, input int mask, input int skip, input int count);
    longint unsigned span;
    span = log_span(from, mask, skip, count);
    if (span == 0) return 0.0;
    return real'(count) / real'(span);
  endfunction

  task automatic figure(input string name, input real value, input string unit,
                        input string condition);
    $display("FIGURE %s %0.4f %s (%s)", name, value, unit, condition);
  endtask

  task automatic wait_records(input int cell_id, input int count);
    while (!(u_sink.received[cell_id] >= count)) @(posedge clk);
  endtask

  // One process polls every cell, which avoids forking inside a loop.
  task automatic score_all(input int mask);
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
          check_record(c, number[c], 1'b1, got, got_beats);
          number[c]++;
          left[c]--;
        end
        busy += left[c];
      end
      if (busy != 0) @(posedge clk);
    end while (busy != 0);
  endtask

  // ===========================================================================
  // multi_cell
  // ===========================================================================

  task automatic test_multi_cell();
    int mask;
    int region;
    mask = 0;
    region = 1024 / 4;
    read_phases();
    u_src.gap_pct = 20;
    u_src.credit_stall_pct = 30;
    u_sink.ready_pct = 60;
    u_sink.grant_gap_pct = 50;
    foreach (phases[i]) begin
      phase_t p;
      int in_size;
      int out_size;
      p = phases[i];
      in_size = (i == 0) ? InRingMin : $urandom_range(region, InRingMin);
      out_size = (i == 1) ? OutRingMin : $urandom_range(region, OutRingMin);
      $display("cell %0d: mod %0d K %0d order %0d, input ring %0d, output ring %0d", p.cell_id,
               p.bits_axis_m1, p.k, p.order, in_size, out_size);
      program_cell(p.cell_id, p, 1, i * region, in_size, i * region, out_size);
      load_dcredit(p.cell_id, $urandom_range(16));
      enable_cell(p.cell_id);
      u_sink.auto_return[p.cell_id] = 1'b1;
      u_sink.grant(p.cell_id, $urandom_range(24, 4));
      feed(p.cell_id, p, 1);
      mask |= 1 << p.cell_id;
    end
    score_all(mask);
    u_axil.idle(50);
    foreach (phases[i]) begin
      int cell_id;
      cell_id = phases[i].cell_id;
      if (u_sink.rec_q[cell_id].size() != 0) fail($sformatf("cell %0d: extra records", cell_id));
      if (u_src.backlog(cell_id) != 0) fail($sformatf("cell %0d: input left unsent", cell_id));
      reg_expect(cell_reg(cell_id, CellServed), 32'(phases[i].records), "SERVED");
      expect_status(cell_id, 32'h0, "STATUS");
    end
    reg_expect(RegGlobalStatus, 32'h0, "GLOBAL_STATUS");
  endtask

  // ===========================================================================
  // isolation_stall
  // ===========================================================================

  localparam int unsigned StallTiles = 4;
  localparam int unsigned StallSkip = 512;
  localparam int unsigned StallWindow = 2048;

  task automatic test_isolation_stall();
    phase_t p[4];
    int number;
    int from;
    int held;
    real base_rate;
    real stall_rate;
    real drop;
    read_phases();
    quiet_streams();
    for (int c = 0; c < 4; c++) begin
      p[c] = find_phase(c, 0);
      program_cell(c, p[c], 1, 256 * c, 256, 256 * c, 256);
      load_dcredit(c, 256);
      enable_cell(c);
    end
    for (int c = 0; c < 3; c++) u_sink.auto_return[c] = 1'b1;

    // baseline: cell 3 enabled and idle
    from = rec_log_cycle.size();
    for (int c = 0; c < 3; c++) feed(c, p[c], StallTiles);
    score_all(32'h7);
    base_rate = log_rate(from, 32'h7, StallSkip, StallWindow);

    // cell 3 fills its output ring and its sink grants nothing more
    feed(3, p[3], StallTiles);
    wait_records(3, 1);
    do begin
      held = u_sink.received[3];
      u_axil.idle(2000);
    end while (u_sink.received[3] != held);
    $display("cell 3 stalled after %0d output beats", held);

    from = rec_log_cycle.size();
    for (int c = 0; c < 3; c++) feed(c, p[c], StallTiles);
    score_all(32'h7);
    stall_rate = log_rate(from, 32'h7, StallSkip, StallWindow);
    if (u_sink.received[3] != held) fail("stalled cell 3 sent beats without credits");

    drop = 1.0 - stall_rate / base_rate;
    figure("isolation_stall_base", base_rate, "vectors/cycle",
           "cells 0-2, 16-QAM K 16, cell 3 idle, records 512..2560");
    figure("isolation_stall_stalled", stall_rate, "vectors/cycle",
           "cells 0-2, 16-QAM K 16, cell 3 output stalled, records 512..2560");
    figure("isolation_stall_drop", 100.0 * drop, "%", "target <= 2");
    if (drop > 0.02) begin
      fail($sformatf("throughput of cells 0-2 drops %0.2f%% with cell 3 stalled", 100.0 * drop));
    end

    // the stalled cell's records are the head of its stream
    number = 0;
    score_prefix(3, number);
    flush_cell(3, 1'b1);
    score_prefix(3, number);
    clear_expected(3);
    for (int c = 0; c < 4; c++) expect_status(c, 32'h0, "STATUS");
  endtask

  // ===========================================================================
  // isolation_overrun
  // ===========================================================================

  task automatic test_isolation_overrun();
    phase_t p[4];
    phase_t again;
    int number;
    logic [31:0] data;
    read_phases();
    u_src.gap_pct = 10;
    u_sink.ready_pct = 80;
    u_sink.grant_gap_pct = 20;
    for (int c = 0; c < 4; c++) begin
      p[c] = find_phase(c, 0);
      program_cell(c, p[c], 1, 256 * c, (c == 3) ? InRingMin : 256, 256 * c, 256);
      load_dcredit(c, 64);
      enable_cell(c);
      u_sink.auto_return[c] = 1'b1;
    end
    again = find_phase(3, 1);

    fork
      begin
        for (int c = 0; c < 3; c++) feed(c, p[c], 1);
        score_all(32'h7);
      end
      begin
        // cell 3 sends as if it held unlimited credit
        expect_phase(3, p[3], 1);
        u_src.ignore_credits[3] = 1'b1;
        push_input(3, p[3], 1);
        do begin
          u_axil.idle(20);
          reg_read(cell_reg(3, CellState), data);
        end while (data[1:0] != CellFaulted && u_src.backlog(3) != 0);
        if (data[1:0] != CellFaulted) fail("cell 3 sent its whole input without credits and did not fault");
        u_src.ignore_credits[3] = 1'b0;
        u_src.hold_for_init(3);
        reg_read(cell_reg(3, CellStatus), data);
        if (!data[0]) fail($sformatf("cell 3 STATUS 0x%02h after the overrun, OVERRUN clear", data));
        reg_read(cell_reg(3, CellErrors), data);
        if (data < 2) fail($sformatf("cell 3 ERRORS %0d after the overrun", data));
        number = 0;
        score_prefix(3, number);
        flush_cell(3, 1'b0);
        score_prefix(3, number);
        $display("cell 3 produced %0d of %0d records before its fault", number, p[3].records);
        clear_expected(3);
        reg_expect(cell_reg(3, CellCtrl), 32'h0, "CTRL after flush");
        expect_status(3, StatusOverrun, "STATUS kept over the flush");

        // recovery, traffic only after the init message
        enable_cell(3);
        feed(3, again, 1);
        score_all(1 << 3);
      end
    join
    for (int c = 0; c < 3; c++) expect_status(c, 32'h0, "STATUS of a healthy cell");
    reg_expect(RegGlobalStatus, 32'h0, "GLOBAL_STATUS");
  endtask

  // ===========================================================================
  // flush_reenable
  // ===========================================================================

  task automatic test_flush_reenable();
    phase_t p[4];
    phase_t header;
    phase_t after_header;
    phase_t late;
    phase_t last;
    int number;
    logic [31:0] data;
    read_phases();
    u_src.gap_pct = 10;
    u_sink.ready_pct = 85;
    u_sink.grant_gap_pct = 20;
    for (int c = 0; c < 4; c++) begin
      p[c] = find_phase(c, 0);
      program_cell(c, p[c], 1, 256 * c, 256, 256 * c, 256);
      load_dcredit(c, 64);
      enable_cell(c);
      u_sink.auto_return[c] = 1'b1;
    end
    header = find_phase(3, 1);
    after_header = find_phase(3, 2);
    late = find_phase(3, 3);
    last = find_phase(3, 4);

    fork
      begin
        for (int c = 0; c < 3; c++) feed(c, p[c], 2);
        score_all(32'h7);
      end
      begin
        // flush in the middle of the cell's traffic
        feed(3, p[3], 1);
        wait_records(3, 100);
        flush_cell(3, 1'b1);
        number = 0;
        score_prefix(3, number);
        $display("cell 3: %0d records before the first flush", number);
        clear_expected(3);

        // flush right after a tile header
        enable_cell(3);
        push_input(3, header, 1);
        while (!(u_src.backlog(3) == 0)) @(posedge clk);
        u_axil.idle(4);
        flush_cell(3, 1'b1);
        if (u_sink.rec_q[3].size() != 0) fail("cell 3: records from a tile that had only its header");

        // the cell works again
        enable_cell(3);
        feed(3, after_header, 1);
        score_all(1 << 3);

        // a sender that ignores the flush
        feed(3, late, 1);
        wait_records(3, u_sink.received[3] + 40);
        u_src.ignore_credits[3] = 1'b1;
        reg_write(cell_reg(3, CellCtrl), 32'h2);
        wait_state(3, CellDisabled);

        // The source can empty its queue while the flush runs, so more beats
        // are queued to be sure some reach the disabled cell.
        push_input(3, late, 1);
        do begin
          u_axil.idle(20);
          reg_read(cell_reg(3, CellStatus), data);
        end while (!data[1] && u_src.backlog(3) != 0);
        reg_read(cell_reg(3, CellState), data);
        if (data[1:0] == CellActive || data[1:0] == CellFlushing) begin
          fail($sformatf("cell 3 in state %0d after beats sent against the sender rule", data[1:0]));
        end
        expect_status(3, StatusDrop, "STATUS after beats for the disabled cell");
        u_src.ignore_credits[3] = 1'b0;
        u_src.hold_for_init(3);
        if (data[1:0] == CellFaulted) flush_cell(3, 1'b1);
        number = 0;
        score_prefix(3, number);
        $display("cell 3: %0d records before the flush with traffic", number);
        clear_expected(3);
        reg_write(cell_reg(3, CellStatus), 32'h3F);
        expect_status(3, 32'h0, "STATUS after W1C");

        enable_cell(3);
        feed(3, last, 1);
        score_all(1 << 3);
      end
    join
    for (int c = 0; c < 3; c++) expect_status(c, 32'h0, "STATUS of a healthy cell");
    reg_expect(RegGlobalStatus, 32'h0, "GLOBAL_STATUS");
  endtask

  // ===========================================================================
  // reconfig
  // ===========================================================================

  localparam int unsigned ChainMax = 5;

  // Same rule as check_record, without reporting.
  function automatic bit record_matches(input logic [RecW-1:0] got, input int got_beats,
                                        input logic [RecW-1:0] want, input int want_beats,
                                        input int nbits, input real model[LlrSlots]);
    if (got_beats != want_beats || got[63:0] != want[63:0]) return 1'b0;
    for (int n = 8 + nbits; n < 16 * want_beats; n++) if (rec_byte(got, n) != 8'h00) return 1'b0;
    for (int k = 0; k < nbits; k++) begin
      real rtl;
      real ref_value;
      real bound;
      if (want[31:24] != 8'h00) begin
        if (rec_byte(got, 8 + k) != 8'h00) return 1'b0;
        continue;
      end
      rtl = real'($signed(rec_byte(got, 8 + k))) / 4.0;
      ref_value = saturate_llr(model[k]);
      bound = LlrAbsTol + LlrRelTol * ((ref_value < 0.0) ? -ref_value : ref_value);
      if (rtl - ref_value > bound || ref_value - rtl > bound) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic test_reconfig();
    phase_t p;
    int chain[ChainMax][4];
    int links;
    int fd;
    logic [RecW-1:0] recs[ChainMax][$];
    int beats[ChainMax][$];
    int nbits[ChainMax][$];
    real llrs[ChainMax][$];
    int last_beat[$];
    int value;
    int switch_beat;
    int used[ChainMax];
    read_phases();
    u_src.gap_pct = 30;
    u_sink.ready_pct = 80;
    u_sink.grant_gap_pct = 30;
    p = find_phase(1, 0);
    links = p.configs;
    switch_beat = -1;

    fd = $fopen({phase_stem(p), "_cfg.txt"}, "r");
    for (int j = 0; j < links; j++) begin
      void'($fscanf(fd, "%d %d %d %d\n", chain[j][0], chain[j][1], chain[j][2], chain[j][3]));
      read_records($sformatf("%s_a%0d", phase_stem(p), j), recs[j], beats[j], nbits[j], llrs[j]);
      used[j] = 0;
    end
    $fclose(fd);
    fd = $fopen({phase_stem(p), "_last.txt"}, "r");
    while ($fscanf(fd, "%d\n", value) == 1) last_beat.push_back(value);
    $fclose(fd);

    foreach (phases[i]) begin
      program_cell(phases[i].cell_id, phases[i], 1, 256 * i, 256, 256 * i, 256);
      load_dcredit(phases[i].cell_id, 32);
      enable_cell(phases[i].cell_id);
      u_sink.auto_return[phases[i].cell_id] = 1'b1;
      if (phases[i].cell_id != 1) feed(phases[i].cell_id, phases[i], 1);
    end
    push_input(1, p, 1);

    fork
      score_all(32'h5);
      begin
        // registers change in the order of the chain
        wait_records(1, 64);
        reg_write(cell_reg(1, CellClip), 32'(chain[links-1][3]));
        reg_write(cell_reg(1, CellOrder), 32'(chain[links-1][2]));
        reg_write(cell_reg(1, CellK), 32'(chain[links-1][1]));
        reg_write(cell_reg(1, CellMod), 32'(chain[links-1][0]));
        switch_beat = u_src.sent[1];
        $display("cell 1 reconfigured after %0d input beats", switch_beat);
      end
      begin
        int link;
        link = 0;
        for (int number = 0; number < p.records; number++) begin
          logic [RecW-1:0] got;
          int got_beats;
          int found;
          while (!(u_sink.rec_q[1].size() != 0)) @(posedge clk);
          got = u_sink.rec_q[1].pop_front();
          got_beats = u_sink.rec_beats_q[1].pop_front();
          found = -1;
          for (int j = links - 1; j >= link; j--) begin
            real model[LlrSlots];
            for (int k = 0; k < LlrSlots; k++) model[k] = llrs[j][number*LlrSlots+k];
            if (record_matches(got, got_beats, recs[j][number], beats[j][number], nbits[j][number],
                               model)) begin
              found = j;
            end
          end
          if (found < 0) begin
            fail($sformatf("cell 1 record %0d (byte 5 0x%02h) matches no configuration from %0d on",
                           number, rec_byte(got, 5), link));
            continue;
          end
          link = found;
          used[link]++;
          if (switch_beat >= 0 && last_beat[number] >= switch_beat && link != links - 1) begin
            fail($sformatf("cell 1 record %0d: vector sent after the last write used configuration %0d",
                           number, link));
          end
        end
      end
    join
    for (int j = 0; j < links; j++) begin
      $display("cell 1: %0d records with configuration %0d (mod %0d K %0d order %0d clip %0d)",
               used[j], j, chain[j][0], chain[j][1], chain[j][2], chain[j][3]);
    end
    if (used[0] == 0 || used[links-1] == 0) fail("cell 1 did not run both the old and the new configuration");
    for (int c = 0; c < 3; c++) expect_status(c, 32'h0, "STATUS");
  endtask

  // ===========================================================================
  // reset_midtraffic
  // ===========================================================================

  int first_in_edge;
  int first_dcredit_edge;
  int first_ar_edge;
  bit edge_ready_checked = 1'b1;

  always @(posedge clk) begin
    if (rst_n && since_reset < 16) begin
      if (in_req.tvalid && in_rsp.tready && first_in_edge < 0) first_in_edge = since_reset + 1;
      if (dcredit_req.valid && dcredit_rsp.ready && first_dcredit_edge < 0) begin
        first_dcredit_edge = since_reset + 1;
      end
      if (axil_req.ar_valid && axil_rsp.ar_ready && first_ar_edge < 0) first_ar_edge = since_reset + 1;
      if (since_reset == ResetQuietEdges && !edge_ready_checked) begin
        edge_ready_checked = 1'b1;
        if (!in_rsp.tready || !dcredit_rsp.ready) begin
          fail($sformatf("first edge allowed after reset: tready %0d, dcredit ready %0d",
                         in_rsp.tready, dcredit_rsp.ready));
        end
      end
    end
  end

  task automatic test_reset_midtraffic();
    phase_t earlier[4];
    phase_t later[4];
    int number[4];
    logic [31:0] data;
    logic [1:0] resp;
    read_phases();
    u_src.gap_pct = 5;
    u_src.credit_stall_pct = 20;
    u_sink.ready_pct = 80;
    u_sink.grant_gap_pct = 10;
    for (int c = 0; c < 4; c++) begin
      earlier[c] = find_phase(c, 0);
      later[c] = find_phase(c, 1);
      program_cell(c, earlier[c], 1, 256 * c, 256, 256 * c, 256);
      load_dcredit(c, 32);
      enable_cell(c);
      u_sink.auto_return[c] = 1'b1;
      feed(c, earlier[c], 1);
    end
    // reset while both streams carry a beat and input is still queued
    while (u_sink.received[0] + u_sink.received[1] + u_sink.received[2] + u_sink.received[3] < 150) begin
      @(posedge clk);
    end
    for (int tries = 0; tries < 2000; tries++) begin
      @(negedge clk);
      if (in_req.tvalid && out_req.tvalid) break;
    end
    $display("reset with %0d input beats sent, credit valid %0d, output valid %0d, dcredit valid %0d",
             u_src.sent[0] + u_src.sent[1] + u_src.sent[2] + u_src.sent[3], credit_req.valid,
             out_req.tvalid, dcredit_req.valid);
    if (!in_req.tvalid || !out_req.tvalid) fail("a stream idle at the reset");

    // records before the reset are the head of each stream
    first_in_edge = -1;
    first_dcredit_edge = -1;
    first_ar_edge = -1;
    edge_ready_checked = 1'b0;
    rst_n = 1'b0;
    for (int c = 0; c < 4; c++) begin
      number[c] = 0;
      score_prefix(c, number[c]);
      $display("cell %0d: %0d records before the reset", c, number[c]);
      clear_expected(c);
      u_src.hold_for_init(c);
      u_sink.clear_counts(c);
      u_sink.auto_return[c] = 1'b0;
    end

    // requests waiting on every port at the release
    u_src.gap_pct = 0;
    u_sink.grant_gap_pct = 0;
    u_src.ignore_credits[NumDest-1] = 1'b1;
    u_src.push_beat(NumDest - 1, DestW'(NumDest - 1), 1'b1, '1);
    u_sink.grant(0, 5);
    repeat (3) @(posedge clk);
    fork
      u_axil.read_now(RegId, data, resp);
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    u_src.ignore_credits[NumDest-1] = 1'b0;
    if (resp != AxiRespOkay || data != IdValue) begin
      fail($sformatf("ID read across reset: 0x%08h resp %0d", data, resp));
    end
    $display("first transfers after reset at edges: input %0d, downstream credit %0d, AXI4-Lite AR %0d",
             first_in_edge, first_dcredit_edge, first_ar_edge);
    if (first_in_edge != ResetQuietEdges + 1 || first_dcredit_edge != ResetQuietEdges + 1) begin
      fail("input or downstream credit transfer not at the first edge allowed after reset");
    end
    if (first_ar_edge <= ResetQuietEdges) fail("AR accepted inside the reset window");

    // state after reset
    reg_expect(RegGlobalStatus, 32'h1, "GLOBAL_STATUS.DROP from the beat held across reset");
    reg_write(RegGlobalStatus, 32'h1);
    reg_expect(cell_reg(0, CellDcredit), 32'd5, "DCREDIT of the message held across reset");
    for (int c = 0; c < NumCells; c++) begin
      reg_expect(cell_reg(c, CellState), 32'(CellDisabled), "STATE after reset");
      expect_status(c, 32'h0, "STATUS after reset");
      reg_expect(cell_reg(c, CellServed), 32'h0, "SERVED after reset");
    end

    // reload, reprogram and resume
    for (int c = 0; c < 4; c++) begin
      program_cell(c, later[c], 1, 256 * c, 256, 256 * c, 256);
      load_dcredit(c, 32);
      enable_cell(c);
      u_sink.auto_return[c] = 1'b1;
      feed(c, later[c], 1);
    end
    score_all(32'hF);
    for (int c = 0; c < 4; c++) begin
      reg_expect(cell_reg(c, CellServed), 32'(later[c].records), "SERVED after the reset");
      expect_status(c, 32'h0, "STATUS");
    end
  endtask

  // ===========================================================================
  // throughput_64qam
  // ===========================================================================

  // Idle counts cover the same records as the rate.
  task automatic watch_idle(input int first, input int last);
    fork
      begin
        u_idle.clear();
        while (rec_log_cycle.size() <= first) @(posedge clk);
        u_idle.active = 1'b1;
        while (rec_log_cycle.size() <= last) @(posedge clk);
        u_idle.active = 1'b0;
      end
    join_none
  endtask

  // vectors per busy engine cycle that throughput_run checks, none when zero
  real engine_target = 0.0;

  // Vectors per busy engine cycle, and the idle causes as figures. An engine can
  // enter the window inside a vector interval, so one interval per engine is
  // allowed for the busy cycles before its first vector.
  task automatic engine_check(input string name, input real target);
    longint busy;
    longint issued;
    real per_engine;
    string detail;
    busy   = 0;
    issued = 0;
    for (int e = 0; e < Cfg.num_engines; e++) begin
      busy += u_idle.window_cycles - u_idle.total_idle(e);
      issued += u_idle.issued[e];
    end
    for (int k = 0; k < u_idle.cause_count(); k++) begin
      longint cycles;
      cycles = 0;
      for (int e = 0; e < Cfg.num_engines; e++) cycles += u_idle.idle[e][k];
      $display("FIGURE %s_idle_%s %0d engine cycles (%0d engines, %0d cycles)", name,
               u_idle.cause_name(k), cycles, Cfg.num_engines, u_idle.window_cycles);
    end
    if (busy == 0) begin
      fail($sformatf("%s: no busy engine cycle in the window", name));
      return;
    end
    per_engine = real'(issued) / real'(busy);
    detail = $sformatf("%0d vectors in %0d busy engine cycles, target %0.4f", issued, busy, target);
    figure({name, "_per_busy_engine"}, per_engine, "vectors/cycle", detail);
    if (real'(issued + longint'(Cfg.num_engines)) < real'(busy) * target) begin
      fail({name, ": ", detail});
    end
  endtask

  task automatic throughput_run(input phase_t p, input int cells, input int repeats,
                                input int ring, input string name, input string condition,
                                input real target);
    int from;
    int total;
    int skip;
    int count;
    int mask;
    real rate;
    mask = (1 << cells) - 1;
    for (int c = 0; c < cells; c++) begin
      program_cell(c, p, 1, ring * c, ring, ring * c, ring);
      load_dcredit(c, 4096);
      enable_cell(c);
      u_sink.auto_return[c] = 1'b1;
    end

    from = rec_log_cycle.size();
    total = cells * repeats * p.records;
    skip = total / 8;
    count = total * 3 / 4;
    watch_idle(from + skip, from + skip + count);
    for (int c = 0; c < cells; c++) feed(c, p, repeats);
    score_all(mask);
    rate = log_rate(from, mask, skip, count);
    u_idle.report(name);
    figure(name, rate, "vectors/cycle",
           $sformatf("%s, rings of %0d beats, records %0d..%0d of %0d, target %0.3f", condition, ring,
                     skip, skip + count, total, target));
    if (rate < target) fail($sformatf("%s: %0.4f vectors/cycle, target %0.4f", name, rate, target));
    if (engine_target > 0.0) engine_check(name, engine_target);

    for (int c = 0; c < cells; c++) begin
      expect_status(c, 32'h0, "STATUS");
      flush_cell(c, 1'b1);
      u_sink.auto_return[c] = 1'b0;
    end
  endtask

  // Runs one setting with a single cell and with several, in 256- and 32-vector tiles.
  task automatic throughput_set(input phase_t wide, input phase_t narrow, input string label,
                                input string condition, input real target);
    int several;
    several = (NumCells < 4) ? NumCells : 4;
    throughput_run(wide, 1, 12, 1024, {label, "_tile256_1cell"},
                   {condition, ", tiles of 256, 1 cell"}, target);
    if (NumCells > 1) begin
      throughput_run(wide, 2, 12, 512, {label, "_tile256_2cells"},
                     {condition, ", tiles of 256, 2 cells"}, target);
    end
    throughput_run(narrow, 1, 8, 1024, {label, "_tile32_1cell"},
                   {condition, ", tiles of 32, 1 cell"}, target);
    if (NumCells > 1) begin
      throughput_run(narrow, several, 2, 1024 / several, {label, $sformatf("_tile32_%0dcells", several)},
                     {condition, $sformatf(", tiles of 32, %0d cells", several)}, target);
    end
  endtask

  task automatic test_throughput_64qam();
    read_phases();
    quiet_streams();
    throughput_set(find_phase(0, 0), find_phase(1, 1), "throughput_64qam_k16",
                   "Nt 4, Nr 16, 64-QAM, K 16, priors", 0.25);
    throughput_set(find_phase(2, 2), find_phase(3, 3), "throughput_256qam_k16",
                   "Nt 4, Nr 16, 256-QAM, K 16, priors and saved order", 0.125);
    if (Cfg.k_max >= 32) begin
      throughput_set(find_phase(4, 4), find_phase(5, 5), "throughput_64qam_k32",
                     "Nt 4, Nr 16, 64-QAM, K 32, priors", 0.125);
    end else begin
      $display("SKIP throughput_64qam_k32: K_MAX is %0d in this build, run it with CORNER=8_16_32_4",
               Cfg.k_max);
    end
  endtask

  // ===========================================================================
  // throughput_k32
  // ===========================================================================

  // K 32 halves the rate, so the aggregate target is 0.125 and a busy engine
  // must take a vector every 16 cycles.
  task automatic test_throughput_k32();
    read_phases();
    quiet_streams();
    if (Cfg.k_max < 32) begin
      fail($sformatf("throughput_k32 needs K_MAX 32, not %0d (CORNER=8_16_32_4)", Cfg.k_max));
      return;
    end
    engine_target = 1.0 / 16.0;
    throughput_set(find_phase(4, 4), find_phase(5, 5), "throughput_64qam_k32",
                   "Nt 4, Nr 16, 64-QAM, K 32, priors", 0.125);
  endtask

  // ===========================================================================
  // throughput_one_cell_tile32
  // ===========================================================================

  localparam int unsigned OneCellRing = 1024;
  localparam int unsigned OneCellDcredit = 8192;
  localparam int unsigned OneCellSkip = 128;
  localparam int unsigned OneCellWindow = 768;
  localparam real OneCellTarget = 0.25;

  task automatic test_throughput_one_cell_tile32();
    phase_t p;
    int from;
    longint unsigned span;
    real rate;
    read_phases();
    quiet_streams();
    p = find_phase(0, 0);
    program_cell(0, p, 1, 0, OneCellRing, 0, OneCellRing);
    load_dcredit(0, OneCellDcredit);
    enable_cell(0);
    u_sink.auto_return[0] = 1'b1;

    // all tiles queued at once, sent as credits allow
    from = rec_log_cycle.size();
    watch_idle(from + OneCellSkip, from + OneCellSkip + OneCellWindow);
    feed(0, p, 1);
    score_all(32'h1);
    span = log_span(from, 32'h1, OneCellSkip, OneCellWindow);
    rate = log_rate(from, 32'h1, OneCellSkip, OneCellWindow);
    u_idle.report("throughput_one_cell_tile32");
    $display("throughput_one_cell_tile32: %0d records in %0d cycles", OneCellWindow, span);
    figure("throughput_one_cell_tile32", rate, "vectors/cycle",
           $sformatf("Nt 4, Nr 16, 64-QAM, K 16, priors, tiles of 32, 1 cell, rings of %0d beats, records %0d..%0d of %0d, target %0.3f",
                     OneCellRing, OneCellSkip, OneCellSkip + OneCellWindow, p.records,
                     OneCellTarget));

    // pass when (768 - engines) / cycles >= 0.25, one vector per engine at the window edges
    if (span == 0 || real'(OneCellWindow - Cfg.num_engines) < real'(span) * OneCellTarget) begin
      fail($sformatf("throughput_one_cell_tile32: %0d - %0d vectors in %0d cycles, target %0.4f",
                     OneCellWindow, Cfg.num_engines, span, OneCellTarget));
    end

    if (u_src.backlog(0) != 0) fail("cell 0: input left unsent");
    reg_expect(cell_reg(0, CellServed), 32'(p.records), "SERVED");
    expect_status(0, 32'h0, "STATUS");
  endtask

  // ===========================================================================
  // fairness
  // ===========================================================================

  localparam int unsigned FairWindow = 8192;
  localparam int unsigned FairSkip = 512;
  localparam int FairWeight[5] = '{4, 2, 1, 1, 1};
  localparam int FairTiles[4] = '{26, 13, 6, 6};

  // rings in proportion to weight over both buffers
  localparam int FairRing[4] = '{512, 256, 128, 128};
  localparam int FairBase[4] = '{0, 512, 768, 896};

  // the same rule over nine weight units with the fifth cell
  localparam int StallRing[5] = '{448, 224, 112, 112, 112};
  localparam int StallBase[5] = '{0, 448, 672, 784, 896};

  // Tiles of 256 per cell in each stall-cost run, in proportion to weight. The
  // rate window ends at record 5,973 of 8,192, so every cell keeps input past it
  // even when cells 2 and 3 lose every second turn to their output rings.
  localparam int StallCostTiles[4] = '{16, 8, 4, 4};

  // worst windows of the last count, for the turn listing
  int fair_first;
  int fair_worst_head[4];
  int fair_outside[4];

  // Counts of every cell in every window of FairWindow records at the output
  // port, from the record that completes the set of first records of cells 0-3.
  task automatic fairness_windows(input int from, input longint unsigned end_cycle, input string label);
    int cells[$];
    int count[4];
    int worst[4];
    int worst_head[4];
    int outside[4];
    int first_outside[4];
    int last_outside[4];
    int settled[4];
    int failing_head;
    int failing_count[4];
    int target[4];
    int limit[4];
    int seen;
    int windows;
    int first;
    seen = 0;
    first = -1;
    failing_head = -1;
    fair_first = from;
    for (int c = 0; c < 4; c++) fair_outside[c] = 0;
    for (int i = from; i < rec_log_cycle.size() && rec_log_cycle[i] <= end_cycle; i++) begin
      if (seen != 'hF && rec_log_cell[i] < 4) seen |= 1 << rec_log_cell[i];
      if (seen == 'hF && first < 0) first = i;
      if (seen == 'hF) cells.push_back(rec_log_cell[i]);
    end
    if (cells.size() < FairWindow) begin
      fail($sformatf("%s: %0d records while every cell was backlogged, %0d needed", label, cells.size(),
                     FairWindow));
      return;
    end
    windows = cells.size() - FairWindow + 1;
    fair_first = first;

    for (int c = 0; c < 4; c++) begin
      count[c] = 0;
      target[c] = FairWindow * FairWeight[c] / 8;
      limit[c] = target[c] * 2 / 100;
    end
    for (int i = 0; i < FairWindow; i++) if (cells[i] < 4) count[cells[i]]++;
    for (int c = 0; c < 4; c++) begin
      worst[c] = count[c];
      worst_head[c] = 0;
      outside[c] = 0;
      first_outside[c] = -1;
      last_outside[c] = -1;
      if (count[c] > target[c] + limit[c] || count[c] < target[c] - limit[c]) begin
        outside[c] = 1;
        first_outside[c] = 0;
        last_outside[c] = 0;
        failing_head = 0;
      end
    end
    if (failing_head == 0) failing_count = count;
    for (int c = 0; c < 4; c++) settled[c] = target[c];
    for (int head = 0; head + 1 < windows; head++) begin
      if (cells[head] < 4) count[cells[head]]--;
      if (cells[head+FairWindow] < 4) count[cells[head+FairWindow]]++;
      for (int c = 0; c < 4; c++) begin
        int now;
        now = (count[c] > target[c]) ? count[c] - target[c] : target[c] - count[c];
        if (now > ((worst[c] > target[c]) ? worst[c] - target[c] : target[c] - worst[c])) begin
          worst[c] = count[c];
          worst_head[c] = head + 1;
        end
        if (now > limit[c]) begin
          if (outside[c] == 0) first_outside[c] = head + 1;
          outside[c]++;
          last_outside[c] = head + 1;
          if (failing_head < 0) begin
            failing_head = head + 1;
            failing_count = count;
          end
        end
        if (head + 1 >= FairSkip &&
            now > ((settled[c] > target[c]) ? settled[c] - target[c] : target[c] - settled[c])) begin
          settled[c] = count[c];
        end
      end
    end

    // start-up excluded, for diagnosis only
    $display("%s: windows from record %0d on, worst counts %0d %0d %0d %0d", label, FairSkip, settled[0],
             settled[1], settled[2], settled[3]);
    if (failing_head >= 0) begin
      $display("%s: first window outside the limit from record %0d (cycle %0d), counts %0d %0d %0d %0d",
               label, failing_head, rec_log_cycle[first+failing_head], failing_count[0], failing_count[1],
               failing_count[2], failing_count[3]);
    end

    for (int c = 0; c < 4; c++) begin
      real deviation;
      deviation = 100.0 * real'(worst[c] - target[c]) / real'(target[c]);
      $display("FIGURE fairness_%s_cell%0d_worst_count %0d records (weight %0d, target %0d +/- %0d, %0d windows of %0d)",
               label, c, worst[c], FairWeight[c], target[c], limit[c], windows, FairWindow);
      figure($sformatf("fairness_%s_cell%0d_worst_deviation", label, c), deviation, "% of own share",
             "target within +/- 2");
      $display("%s: cell %0d worst window from record %0d (cycles %0d to %0d), %0d windows outside%s",
               label, c, worst_head[c], rec_log_cycle[first+worst_head[c]],
               rec_log_cycle[first+worst_head[c]+FairWindow-1], outside[c],
               (outside[c] != 0) ? $sformatf(", the first from record %0d, the last from record %0d",
                                             first_outside[c], last_outside[c]) : "");
      fair_worst_head[c] = worst_head[c];
      fair_outside[c] = outside[c];
      if (worst[c] > target[c] + limit[c] || worst[c] < target[c] - limit[c]) begin
        fail($sformatf("%s: cell %0d receives %0d records in a window, target %0d +/- %0d", label, c,
                       worst[c], target[c], limit[c]));
      end
    end
  endtask

  task automatic fairness_run(input phase_t p, input string label);
    int from;
    longint unsigned end_cycle;
    from = rec_log_cycle.size();
    for (int c = 0; c < 4; c++) begin
      feed(c, p, FairTiles[c] * 256 / p.records);
      watch_drain[c] = 1'b1;
    end
    score_all(32'hF);
    end_cycle = drained_cycle[0];
    for (int c = 1; c < 4; c++) if (drained_cycle[c] < end_cycle) end_cycle = drained_cycle[c];
    fairness_windows(from, end_cycle, label);
  endtask

  // A rate is taken while every cell of mask still has work, so each must send
  // a record after the last record of the rate window.
  task automatic rate_tail(input int from, input int mask, input int skip, input int count,
                           input string label);
    int seen;
    longint unsigned window_end;
    longint unsigned last[NumDest];
    seen = 0;
    window_end = 0;
    for (int c = 0; c < NumDest; c++) last[c] = 0;
    for (int i = from; i < rec_log_cycle.size(); i++) begin
      if (!in_mask(rec_log_cell[i], mask)) continue;
      if (seen == skip + count) window_end = rec_log_cycle[i];
      last[rec_log_cell[i]] = rec_log_cycle[i];
      seen++;
    end
    if (seen <= skip + count) begin
      fail($sformatf("%s: record log holds %0d records of mask 0x%0h, %0d needed", label, seen, mask,
                     skip + count + 1));
      return;
    end
    for (int c = 0; c < NumDest; c++) begin
      if (!in_mask(c, mask)) continue;
      $display("%s: cell %0d last record at cycle %0d, rate window ends at cycle %0d", label, c,
               last[c], window_end);
      if (last[c] <= window_end) begin
        fail($sformatf("%s: cell %0d sent its last record %0d cycles before the rate window ended",
                       label, c, window_end - last[c]));
      end
    end
  endtask

  task automatic test_fairness(input bit check_tail);
    phase_t wide;
    phase_t narrow;
    real base_rate;
    real stall_rate;
    real cost;
    int from;
    int held;
    read_phases();
    quiet_streams();
    wide = find_phase(0, 0);
    narrow = find_phase(1, 1);
    for (int c = 0; c < 4; c++) begin
      program_cell(c, wide, FairWeight[c], FairBase[c], FairRing[c], FairBase[c], FairRing[c]);
      load_dcredit(c, 4096);
      enable_cell(c);
      u_sink.auto_return[c] = 1'b1;
    end

    fairness_run(wide, "tile256");
    fairness_run(narrow, "tile32");

    // rings shared with a fifth cell, then the cost of its stalled output
    for (int c = 0; c < 4; c++) flush_cell(c, 1'b1);
    for (int c = 0; c < 5; c++) begin
      program_cell(c, wide, FairWeight[c], StallBase[c], StallRing[c], StallBase[c], StallRing[c]);
      if (c == 4) load_dcredit(c, 16);
      enable_cell(c);
    end

    from = rec_log_cycle.size();
    for (int c = 0; c < 4; c++) feed(c, wide, StallCostTiles[c]);
    score_all(32'hF);
    base_rate = log_rate(from, 32'hF, FairSkip, 2 * FairWindow / 3);
    if (check_tail) rate_tail(from, 32'hF, FairSkip, 2 * FairWindow / 3, "stall cost, cell 4 idle");

    push_input(4, wide, 4);
    expect_phase(4, wide, 4);
    wait_records(4, 1);
    do begin
      held = u_sink.received[4];
      u_axil.idle(2000);
    end while (u_sink.received[4] != held);
    from = rec_log_cycle.size();
    for (int c = 0; c < 4; c++) feed(c, wide, StallCostTiles[c]);
    score_all(32'hF);
    stall_rate = log_rate(from, 32'hF, FairSkip, 2 * FairWindow / 3);
    if (check_tail) rate_tail(from, 32'hF, FairSkip, 2 * FairWindow / 3, "stall cost, cell 4 stalled");
    cost = 1.0 - stall_rate / base_rate;
    figure("fairness_stall_base_rate", base_rate, "vectors/cycle",
           "cells 0-3 at 4:2:1:1, 448/224/112/112-beat rings, 16/8/4/4 tiles, cell 4 idle");
    figure("fairness_stall_rate", stall_rate, "vectors/cycle", "the same with cell 4 output stalled");
    figure("fairness_stall_cost", 100.0 * cost, "%", "target <= 2");
    if (cost > 0.02) fail($sformatf("a stalled fifth cell costs the others %0.2f%%", 100.0 * cost));
    begin
      int number;
      number = 0;
      score_prefix(4, number);
      flush_cell(4, 1'b1);
      score_prefix(4, number);
      clear_expected(4);
    end
    for (int c = 0; c < 5; c++) expect_status(c, 32'h0, "STATUS");
  endtask

  // ===========================================================================
  // fairness_paced_tile32, _tile33, _tile16 and _mixed
  // ===========================================================================

  // sender slots in proportion to weight
  localparam int PacedSlot[8] = '{0, 1, 0, 2, 0, 1, 0, 3};

  // input per cell in tiles of 256, rounded up to whole phase files
  localparam int PacedTiles[4] = '{24, 12, 6, 6};

  localparam int PacedSeedsTile32[4] = '{1, 2, 3, 4};
  localparam int PacedSeedsTile33[3] = '{1, 2, 3};

  // Tiles of 16 and the mixed sizes take four windows of 8,192 vectors per seed,
  // so that over three are measured after start-up and the rings' contents.
  localparam int PacedLongTiles[4] = '{64, 32, 16, 16};
  localparam int PacedSeedsTile16[3] = '{1, 2, 3};
  localparam int PacedSeedsMixed[2][2] = '{'{1, 2}, '{3, 4}};

  // bursts of one cell's records end at a gap of three vector times
  localparam longint unsigned BurstGap = 24;
  localparam int unsigned BurstsShown = 48;
  localparam int BurstTail = 256;

  typedef struct {
    int cell_id;
    int index;
    int first;
    int size;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
  } burst_t;

  logic [InBeatW-1:0] paced_beats[4][$];
  bit              paced_lasts[4][$];
  longint unsigned paced_end  [4];

  task automatic paced_queue(input int cell_id, input phase_t p, input int repeats);
    logic [InBeatW-1:0] beats[$];
    bit lasts[$];
    read_input(p, beats, lasts);
    expect_phase(cell_id, p, repeats);
    paced_beats[cell_id].delete();
    paced_lasts[cell_id].delete();
    repeat (repeats) begin
      foreach (beats[i]) begin
        paced_beats[cell_id].push_back(beats[i]);
        paced_lasts[cell_id].push_back(lasts[i]);
      end
    end
  endtask

  // A slot offers a beat only while its cell has none waiting in the source, so
  // a cell that waits for its init message or for credit passes its slots. The
  // sender runs on the falling edge to avoid racing the source on the rising one.
  task automatic paced_send(input int gap_pct, input int slot);
    int open;
    int cell_id;
    open = 'hF;
    while (open != 0) begin
      @(negedge clk);
      for (int c = 0; c < 4; c++) begin
        if (open[c] && paced_beats[c].size() == 0 && u_src.backlog(c) == 0) begin
          paced_end[c] = cycle;
          open[c] = 1'b0;
        end
      end
      if ($urandom_range(99) < gap_pct) continue;
      cell_id = PacedSlot[slot];
      slot = (slot + 1) % 8;
      if (paced_beats[cell_id].size() != 0 && u_src.backlog(cell_id) == 0) begin
        u_src.push_beat(cell_id, DestW'(cell_id), paced_lasts[cell_id].pop_front(),
                        paced_beats[cell_id].pop_front());
      end
    end
  endtask

  // Runs of one cell's records at the output that start between log entries
  // first and last, in the order of their first record. Each run is one job or
  // several jobs of the cell back to back, so the list shows the turns.
  task automatic paced_bursts(input int from, input int first, input int last, input string label);
    burst_t open[4];
    burst_t done[$];
    int number[4];
    for (int c = 0; c < 4; c++) begin
      open[c].size = 0;
      number[c] = 0;
    end
    for (int i = from; i < rec_log_cycle.size() && i <= last + BurstTail; i++) begin
      int c;
      c = rec_log_cell[i];
      if (c >= 4) continue;
      if (open[c].size != 0 && rec_log_cycle[i] - open[c].last_cycle > BurstGap) begin
        if (open[c].index >= first && open[c].index <= last) done.push_back(open[c]);
        open[c].size = 0;
      end
      if (open[c].size == 0) begin
        open[c].cell_id = c;
        open[c].index = i;
        open[c].first = number[c];
        open[c].first_cycle = rec_log_cycle[i];
      end
      open[c].size++;
      open[c].last_cycle = rec_log_cycle[i];
      number[c]++;
    end
    for (int c = 0; c < 4; c++) begin
      if (open[c].size != 0 && open[c].index >= first && open[c].index <= last) done.push_back(open[c]);
    end

    // insertion sort by first cycle
    for (int i = 1; i < done.size(); i++) begin
      for (int j = i; j > 0 && done[j].first_cycle < done[j-1].first_cycle; j--) begin
        burst_t swap;
        swap = done[j];
        done[j] = done[j-1];
        done[j-1] = swap;
      end
    end
    for (int i = 0; i < done.size() && i < BurstsShown; i++) begin
      $display("%s: burst cell %0d records %0d to %0d (%0d), cycles %0d to %0d", label, done[i].cell_id,
               done[i].first, done[i].first + done[i].size - 1, done[i].size, done[i].first_cycle,
               done[i].last_cycle);
    end
  endtask

  // Each seed starts from a block reset. Every cell is programmed before the
  // first enable, and the sender runs from the first enable on.
  task automatic paced_run(input phase_t p[4], input int tiles[4], input int seed, input string label);
    int repeats[4];
    int gap_pct;
    int slot;
    int stagger[4];
    int from;
    int errors_before;
    longint unsigned start_cycle;
    longint unsigned end_cycle;
    process::self().srandom(seed);
    gap_pct = $urandom_range(40);
    slot = $urandom_range(7);
    for (int c = 0; c < 4; c++) stagger[c] = (c == 0) ? 0 : $urandom_range(40);
    $display("%s: sender gaps %0d%%, first slot %0d, idle cycles before enables 1-3 %0d %0d %0d", label,
             gap_pct, slot, stagger[1], stagger[2], stagger[3]);

    // Reset is asserted on a falling edge, so the reset-window check never
    // samples it together with the outputs of the same rising edge.
    for (int c = 0; c < 4; c++) begin
      u_src.hold_for_init(c);
      u_sink.clear_counts(c);
      u_sink.auto_return[c] = 1'b0;
    end
    @(negedge clk);
    apply_reset(8);

    // rings, weights and input
    for (int c = 0; c < 4; c++) begin
      repeats[c] = (tiles[c] * 256 + p[c].records - 1) / p[c].records;
      program_cell(c, p[c], FairWeight[c], FairBase[c], FairRing[c], FairBase[c], FairRing[c]);
      load_dcredit(c, 4096);
      u_sink.auto_return[c] = 1'b1;
      paced_queue(c, p[c], repeats[c]);
    end

    from = rec_log_cycle.size();
    errors_before = fail_count;
    start_cycle = cycle;
    fork
      paced_send(gap_pct, slot);
      begin
        for (int c = 0; c < 4; c++) begin
          u_axil.idle(stagger[c]);
          reg_write(cell_reg(c, CellCtrl), 32'h1);
        end
        for (int c = 0; c < 4; c++) reg_expect(cell_reg(c, CellState), 32'(CellActive), "STATE after enable");
        score_all(32'hF);
      end
    join

    end_cycle = paced_end[0];
    for (int c = 1; c < 4; c++) if (paced_end[c] < end_cycle) end_cycle = paced_end[c];
    $display("%s: first enable at cycle %0d, input of cells 0-3 sent by cycles %0d %0d %0d %0d after it",
             label, start_cycle, paced_end[0] - start_cycle, paced_end[1] - start_cycle,
             paced_end[2] - start_cycle, paced_end[3] - start_cycle);
    fairness_windows(from, end_cycle, label);

    // turns at start-up and before the end of each failing window
    if (fail_count != errors_before) begin
      paced_bursts(from, from, fair_first + 512, {label, " start"});
      for (int c = 0; c < 4; c++) begin
        int window_end;
        if (fair_outside[c] == 0) continue;
        window_end = fair_first + fair_worst_head[c] + FairWindow;
        paced_bursts(from, window_end - 384, window_end + 128, $sformatf("%s cell %0d window end", label, c));
      end
    end
    for (int c = 0; c < 4; c++) begin
      reg_expect(cell_reg(c, CellServed), 32'(repeats[c] * p[c].records), "SERVED");
      expect_status(c, 32'h0, "STATUS");
    end
  endtask

  task automatic test_fairness_paced(input bit odd_tiles);
    phase_t p[4];
    read_phases();
    quiet_streams();
    for (int c = 0; c < 4; c++) p[c] = odd_tiles ? find_phase(0, 0) : find_phase(1, 1);
    if (odd_tiles) begin
      p[3] = find_phase(3, 2);
      foreach (PacedSeedsTile33[i]) begin
        paced_run(p, PacedTiles, PacedSeedsTile33[i], $sformatf("paced_tile33_seed%0d", PacedSeedsTile33[i]));
      end
    end else begin
      foreach (PacedSeedsTile32[i]) begin
        paced_run(p, PacedTiles, PacedSeedsTile32[i], $sformatf("paced_tile32_seed%0d", PacedSeedsTile32[i]));
      end
    end
  endtask

  // Tiles of 16 on every cell. Prep takes about 112 cycles per tile at Nr 8, so
  // it supplies about 0.14 vectors per cycle against the 0.25 of two engines and
  // sets the pace of the whole run.
  task automatic test_fairness_paced_tile16();
    phase_t p[4];
    read_phases();
    quiet_streams();
    for (int c = 0; c < 4; c++) p[c] = find_phase(0, 0);
    foreach (PacedSeedsTile16[i]) begin
      paced_run(p, PacedLongTiles, PacedSeedsTile16[i],
                $sformatf("paced_tile16_seed%0d", PacedSeedsTile16[i]));
    end
  endtask

  // Tiles of 48, 20, 100 and 24 vectors on cells 0-3 (phase 0), or of 8, 40, 57
  // and 200 (phase 1, fairness_paced_mixed_prep). At about 112 cycles per tile
  // and the weighted shares, prep needs 3.3 cycles per vector in the first
  // part, under the 4 of two engines, but 5.6 and 4.7 for the vectors of cells
  // 1 and 3, so prep-bound and engine-bound turns alternate. The second part
  // needs 8 cycles per vector, with cell 0 taking seven eighths of prep's time,
  // while the tiles of cell 3 need almost none.
  task automatic test_fairness_paced_mixed(input int part);
    phase_t p[4];
    read_phases();
    quiet_streams();
    for (int c = 0; c < 4; c++) p[c] = find_phase(c, part);
    for (int i = 0; i < $size(PacedSeedsMixed, 2); i++) begin
      paced_run(p, PacedLongTiles, PacedSeedsMixed[part][i],
                $sformatf("paced_mixed%0d_seed%0d", part, PacedSeedsMixed[part][i]));
    end
  endtask

  // ===========================================================================
  // fairness_paced_startup
  // ===========================================================================

  // Arrival orders of tiles of 32 with sender gaps of 36 to 40 %, so the first
  // turns are taken while prep is still short of the cells' next tiles.
  localparam int PacedSeedsStartup[4] = '{36, 39, 57, 113};

  task automatic test_fairness_paced_startup();
    phase_t p[4];
    read_phases();
    quiet_streams();
    for (int c = 0; c < 4; c++) p[c] = find_phase(1, 1);
    foreach (PacedSeedsStartup[i]) begin
      paced_run(p, PacedTiles, PacedSeedsStartup[i],
                $sformatf("paced_startup_tile32_seed%0d", PacedSeedsStartup[i]));
    end
  endtask

  // ===========================================================================
  // weight_change
  // ===========================================================================

  localparam int unsigned WeightSkip = 512;
  localparam int unsigned WeightWindow = 2048;

  // share of cell 0 among the records of cells 0 and 1 numbered first .. first + count - 1
  function automatic real cell0_share(input int from, input int first, input int count);
    int seen;
    int mine;
    seen = 0;
    mine = 0;
    for (int i = from; i < rec_log_cell.size(); i++) begin
      if (rec_log_cell[i] > 1) continue;
      if (seen >= first && seen < first + count && rec_log_cell[i] == 0) mine++;
      seen++;
    end
    if (seen < first + count) fail($sformatf("%0d records logged, %0d needed", seen, first + count));
    return real'(mine) / real'(count);
  endfunction

  task automatic test_weight_change();
    phase_t wide;
    int from;
    int switch_at;
    real share_before;
    real share_after;
    read_phases();
    quiet_streams();
    wide = find_phase(0, 0);
    for (int c = 0; c < 2; c++) begin
      program_cell(c, wide, 1, 512 * c, 512, 512 * c, 512);
      load_dcredit(c, 4096);
      enable_cell(c);
      u_sink.auto_return[c] = 1'b1;
    end
    from = rec_log_cycle.size();
    for (int c = 0; c < 2; c++) feed(c, wide, 16);

    // both backlogged at weight 1, then cell 0 moves to weight 3 under traffic
    while (rec_log_cycle.size() - from < 3 * WeightSkip + WeightWindow) @(posedge clk);
    reg_write(cell_reg(0, CellWeight), 32'd3);
    switch_at = rec_log_cycle.size() - from;
    score_all(32'h3);
    share_before = cell0_share(from, WeightSkip, WeightWindow);
    share_after = cell0_share(from, switch_at + WeightSkip, WeightWindow);
    figure("weight_change_share_before", 100.0 * share_before, "%",
           "cell 0 of two backlogged cells at weights 1:1, target 50 +/- 2");
    figure("weight_change_share_after", 100.0 * share_after, "%",
           "cell 0 after its weight changed to 3 under traffic, target 75 +/- 2");
    if (share_before < 0.48 || share_before > 0.52) fail($sformatf("share %0.2f%% at 1:1", 100.0 * share_before));
    if (share_after < 0.73 || share_after > 0.77) fail($sformatf("share %0.2f%% at 3:1", 100.0 * share_after));
    for (int c = 0; c < 2; c++) expect_status(c, 32'h0, "STATUS");
  endtask

  // ===========================================================================
  // start_latency
  // ===========================================================================

  localparam int unsigned LatencyTrials = 6;
  localparam int unsigned LatencyTarget = 4096;

  task automatic probe_latency(input phase_t probe, output longint latency);
    int earlier;
    longint unsigned eligible;
    earlier = u_sink.received[7];
    feed(7, probe, 1);
    while (!(u_src.backlog(7) == 0)) @(posedge clk);
    repeat (2) @(posedge clk);
    eligible = last_in_cycle[7];
    while (!(u_sink.received[7] > earlier)) @(posedge clk);
    latency = longint'(cycle) - longint'(eligible);
    score_all(1 << 7);
  endtask

  task automatic test_start_latency();
    phase_t load;
    phase_t probe;
    longint idle;
    longint latency;
    longint worst;
    int number;
    read_phases();
    quiet_streams();
    load = find_phase(0, 0);
    probe = find_phase(7, 1);
    for (int c = 0; c < NumCells; c++) begin
      program_cell(c, load, 1, 128 * c, 128, 128 * c, 128);
      load_dcredit(c, 4096);
      enable_cell(c);
      u_sink.auto_return[c] = 1'b1;
    end

    probe_latency(probe, idle);
    figure("start_latency_idle", real'(idle), "cycles", "cell 7 alone, last input beat to first output beat");

    for (int c = 0; c < 7; c++) feed(c, load, 4);
    while (!(u_sink.received[0] >= 256)) @(posedge clk);
    worst = 0;
    for (int trial = 0; trial < LatencyTrials; trial++) begin
      probe_latency(probe, latency);
      latency -= idle;
      $display("trial %0d: start latency %0d cycles", trial, latency);
      if (latency > worst) worst = latency;
      for (int c = 0; c < 7; c++) begin
        if (u_src.backlog(c) == 0) fail($sformatf("load of cell %0d ran out in trial %0d", c, trial));
      end
      u_axil.idle($urandom_range(1500, 200));
    end
    figure("start_latency_worst", real'(worst), "cycles",
           $sformatf("8 cells weight 1, 64-QAM K 16, %0d trials, target <= %0d", LatencyTrials,
                     LatencyTarget));
    if (worst > LatencyTarget) fail($sformatf("start latency %0d cycles", worst));

    // records of the load so far, then the load is stopped
    for (int c = 0; c < 7; c++) begin
      number = 0;
      score_prefix(c, number);
      flush_cell(c, 1'b1);
      score_prefix(c, number);
      clear_expected(c);
      expect_status(c, 32'h0, "STATUS");
    end
  endtask

  // ===========================================================================
  // start_latency_small_tiles
  // ===========================================================================

  localparam int unsigned SmallTileTrials = 3;
  localparam int unsigned SmallTileDelayMin = 1500;
  localparam int unsigned SmallTileDelayMax = 3000;
  localparam int unsigned SmallTileDelayStep =
      (SmallTileDelayMax - SmallTileDelayMin) / SmallTileTrials;

  task automatic test_start_latency_small_tiles();
    phase_t load[7];
    phase_t probe;
    int delays[$];
    longint idle;
    longint latency;
    longint excess;
    longint worst;
    read_phases();
    quiet_streams();
    if (NumCells < 8) begin
      fail($sformatf("test needs 8 cells, the build has %0d", NumCells));
      finish_test();
    end
    for (int c = 0; c < 7; c++) load[c] = find_phase(c, 0);
    probe = find_phase(7, 0);
    for (int c = 0; c < 8; c++) begin
      reg_expect(cell_reg(c, CellWeight), 32'd1, "WEIGHT reset");
      program_cell(c, (c < 7) ? load[c] : probe, 1, 128 * c, 128, 128 * c, 128);
      load_dcredit(c, 4096);
      enable_cell(c);
      u_sink.auto_return[c] = 1'b1;
    end

    probe_latency(probe, idle);
    figure("start_latency_small_tiles_idle", real'(idle), "cycles",
           "cell 7 alone, tile of 32 vectors, last input beat to first output beat");

    // Each trial renews the load and draws its delay from its own part of the
    // range, so the probe meets the load at spread-out points.
    worst = 0;
    for (int trial = 0; trial < SmallTileTrials; trial++) begin
      int delay;
      int low;
      int high;
      low = SmallTileDelayMin + trial * SmallTileDelayStep;
      high = low + SmallTileDelayStep;
      do begin
        delay = $urandom_range(high, low);
      end while (delay inside {delays});
      delays.push_back(delay);

      for (int c = 0; c < 7; c++) feed(c, load[c], 1);
      repeat (delay) @(posedge clk);
      probe_latency(probe, latency);
      for (int c = 0; c < 7; c++) begin
        if (u_src.backlog(c) == 0) begin
          fail($sformatf("load of cell %0d ran out in trial %0d", c, trial));
        end
      end

      excess = latency - idle;
      figure($sformatf("start_latency_small_tiles_trial%0d", trial), real'(excess), "cycles",
             $sformatf("probe %0d cycles after the load, %0d to its first record, less alone",
                       delay, latency));
      if (excess > worst) worst = excess;
      score_all(32'h7F);
    end
    figure("start_latency_small_tiles_worst", real'(worst), "cycles",
           $sformatf("cells 0-6 on tiles of 1 to 4 vectors, 64-QAM K 16, %0d trials, target <= %0d",
                     SmallTileTrials, LatencyTarget));
    if (worst > LatencyTarget) begin
      fail($sformatf("start latency %0d cycles behind tiles of 1 to 4 vectors", worst));
    end

    u_axil.idle(50);
    for (int c = 0; c < 8; c++) begin
      int served;
      served = (c < 7) ? SmallTileTrials * load[c].records : (SmallTileTrials + 1) * probe.records;
      if (u_sink.rec_q[c].size() != 0) fail($sformatf("cell %0d: extra records", c));
      reg_expect(cell_reg(c, CellServed), 32'(served), "SERVED");
      expect_status(c, 32'h0, "STATUS");
    end
    reg_expect(RegGlobalStatus, 32'h0, "GLOBAL_STATUS");
  endtask

  // ===========================================================================
  // prep_bound_cell
  // ===========================================================================

  localparam int PrepWeight[4] = '{1, 2, 1, 4};
  localparam int PrepTiles[3] = '{8, 16, 8};

  // rings in proportion to weight over both buffers
  localparam int PrepRing[4] = '{128, 256, 128, 512};
  localparam int PrepBase[4] = '{0, 128, 384, 512};

  // the short tiles are queued again while fewer beats than this wait to be sent
  localparam int unsigned PrepQueueLow = 256;

  int prep_short_feeds = 0;

  // Idle counts cover the records first .. last of the cells in mask, counted
  // from log entry from.
  task automatic watch_idle_cells(input int from, input int mask, input int first, input int last);
    fork
      begin
        int seen;
        int next;
        u_idle.clear();
        seen = 0;
        next = from;
        while (seen <= last) begin
          while (next < rec_log_cell.size()) begin
            if (in_mask(rec_log_cell[next], mask)) begin
              if (seen == first) u_idle.active = 1'b1;
              if (seen == last) u_idle.active = 1'b0;
              seen++;
            end
            next++;
          end
          @(posedge clk);
        end
      end
    join_none
  endtask

  function automatic real count_distance(input int value, input real target);
    return (real'(value) > target) ? real'(value) - target : target - real'(value);
  endfunction

  // Worst count of each cell, at weights PrepWeight, over every window of
  // FairWindow records among log entries first .. last. A span shorter than
  // FairWindow is checked whole as one window, and its figures say so.
  task automatic prep_share_windows(input int first, input int last, input string label);
    int cells[$];
    int count[4];
    int worst[4];
    int span;
    int windows;
    real target[4];
    string extent;
    for (int i = first; i <= last; i++) cells.push_back(rec_log_cell[i]);
    span = (cells.size() < FairWindow) ? cells.size() : FairWindow;
    windows = cells.size() - span + 1;
    extent = (span < FairWindow) ?
        $sformatf("whole span of %0d records, fewer than %0d", span, FairWindow) :
        $sformatf("%0d windows of %0d records in a span of %0d", windows, span, cells.size());

    for (int c = 0; c < 4; c++) begin
      count[c] = 0;
      target[c] = real'(span * PrepWeight[c]) / 8.0;
    end
    for (int i = 0; i < span; i++) if (cells[i] < 4) count[cells[i]]++;
    worst = count;
    for (int head = 1; head < windows; head++) begin
      if (cells[head-1] < 4) count[cells[head-1]]--;
      if (cells[head+span-1] < 4) count[cells[head+span-1]]++;
      for (int c = 0; c < 4; c++) begin
        if (count_distance(count[c], target[c]) > count_distance(worst[c], target[c])) begin
          worst[c] = count[c];
        end
      end
    end

    for (int c = 0; c < 4; c++) begin
      real deviation;
      deviation = 100.0 * (real'(worst[c]) - target[c]) / target[c];
      $display("FIGURE %s_cell%0d_worst_count %0d records (weight %0d, target %0.1f +/- %0.2f, %s)",
               label, c, worst[c], PrepWeight[c], target[c], 0.02 * target[c], extent);
      figure($sformatf("%s_cell%0d_worst_deviation", label, c), deviation, "% of own share",
             "target within +/- 2");
      if (deviation > 2.0 || deviation < -2.0) begin
        fail($sformatf("%s: cell %0d receives %0d records in a window, target %0.1f +/- %0.2f",
                       label, c, worst[c], target[c], 0.02 * target[c]));
      end
    end
  endtask

  // Cells 0-2 run their tiles, with cell 3 idle or sending short tiles for as
  // long as they run.
  task automatic prep_bound_run(input phase_t p[4], input bit busy, input string label,
                                output real rate, output real share);
    int from;
    int total;
    int skip;
    int count;
    bit others_done;
    string condition;
    total = 0;
    for (int c = 0; c < 3; c++) total += PrepTiles[c] * p[c].records;
    skip = total / 8;
    count = total * 3 / 4;
    u_idle.own_cell = busy ? 3 : -1;
    if (busy) begin
      feed(3, p[3], 1);
      prep_short_feeds++;
      wait_records(3, 64);
    end

    from = rec_log_cycle.size();
    watch_idle_cells(from, 32'h7, skip, skip + count);
    for (int c = 0; c < 3; c++) feed(c, p[c], PrepTiles[c]);
    others_done = 1'b0;
    fork
      begin
        score_all(32'h7);
        others_done = 1'b1;
      end
      begin
        while (busy && !others_done) begin
          if (u_src.backlog(3) < PrepQueueLow) begin
            feed(3, p[3], 1);
            prep_short_feeds++;
          end
          @(posedge clk);
        end
      end
    join
    rate = log_rate(from, 32'h7, skip, count);
    rate_tail(from, 32'h7, skip, count, label);
    if (busy) score_all(1 << 3);

    // shares over records skip .. skip + count - 1 of cells 0-2 and the
    // records of cell 3 between them
    if (busy) begin
      int seen;
      int first;
      int last;
      seen = 0;
      first = -1;
      last = -1;
      for (int i = from; i < rec_log_cell.size() && last < 0; i++) begin
        if (!in_mask(rec_log_cell[i], 32'h7)) continue;
        if (seen == skip) first = i;
        if (seen == skip + count - 1) last = i;
        seen++;
      end
      if (last < 0) begin
        fail($sformatf("%s: %0d records of cells 0-2 logged, %0d needed", label, seen, skip + count));
      end else begin
        prep_share_windows(first, last, label);
      end
    end
    u_idle.report(label);
    share = u_idle.own_share();

    // figures of the run
    condition = busy ? "cell 3 sending tiles of 1 to 4 vectors" : "cell 3 idle";
    figure({label, "_rate"}, rate, "vectors/cycle", $sformatf(
           "cells 0-2 at 1:2:1, %s, records %0d..%0d of %0d", condition, skip, skip + count, total
           ));
    if (busy) begin
      figure({label, "_cell3_rate"}, u_idle.own_rate(), "vectors/cycle",
             "cell 3 vectors issued over the same window");
      figure({label, "_cell3_engine_share"}, 100.0 * share, "% of engine cycles",
             "cell 3 vector cycles and the idle cycles next to its jobs");
    end
    for (int k = 0; k < u_idle.cause_count(); k++) begin
      figure({label, "_lost_", u_idle.cause_name(k)}, real'(u_idle.lost_cycles(k)), "engine cycles",
             "while another cell could issue, informative, no target");
    end
    u_idle.own_cell = -1;
  endtask

  task automatic test_prep_bound_cell();
    phase_t p[4];
    real idle_rate;
    real busy_rate;
    real idle_share;
    real busy_share;
    real cost;
    read_phases();
    quiet_streams();
    for (int c = 0; c < 4; c++) begin
      p[c] = find_phase(c, 0);
      program_cell(c, p[c], PrepWeight[c], PrepBase[c], PrepRing[c], PrepBase[c], PrepRing[c]);
      load_dcredit(c, 4096);
      enable_cell(c);
      u_sink.auto_return[c] = 1'b1;
    end

    prep_bound_run(p, 1'b0, "prep_bound_cell_idle", idle_rate, idle_share);
    prep_bound_run(p, 1'b1, "prep_bound_cell_busy", busy_rate, busy_share);

    // Cell 3 takes its weighted share while its turns wait for prep, so the
    // engines stand idle for it and the cost is printed without a limit.
    cost = 1.0 - busy_rate / (idle_rate * (1.0 - busy_share));
    figure("prep_bound_cell_cost", 100.0 * cost, "%", {
           "rate of cells 0-2 against their idle-cell rate scaled to the cycles cell 3 leaves, ",
           "informative, no target"});
    $display("cell 3 sent its short tiles %0d times, %0d records", prep_short_feeds,
             prep_short_feeds * p[3].records);
    for (int c = 0; c < 3; c++)
      reg_expect(cell_reg(c, CellServed), 32'(2 * PrepTiles[c] * p[c].records), "SERVED");
    reg_expect(cell_reg(3, CellServed), 32'(prep_short_feeds * p[3].records), "SERVED");
    for (int c = 0; c < 4; c++) expect_status(c, 32'h0, "STATUS");
  endtask

  // Watchdog in cycles for every test of this file
  function automatic longint unsigned multi_timeout(input string name);
    case (name)
      "fairness", "fairness_rate_window": return 1_500_000;
      "fairness_paced_tile32", "fairness_paced_tile33", "fairness_paced_startup": return 1_000_000;
      "fairness_paced_tile16": return 1_500_000;
      "fairness_paced_mixed", "fairness_paced_mixed_prep": return 2_000_000;
      "throughput_64qam", "throughput_k32", "start_latency", "start_latency_small_tiles",
      "isolation_stall":
      return 600_000;
      "throughput_one_cell_tile32": return 100_000;
      "prep_bound_cell": return 1_000_000;
      default: return 400_000;
    endcase
  endfunction

  function automatic bit multi_test(input string name);
    case (name)
      "multi_cell", "isolation_stall", "isolation_overrun", "flush_reenable", "reconfig",
      "reset_midtraffic", "throughput_64qam", "throughput_k32", "throughput_one_cell_tile32",
      "fairness", "fairness_rate_window",
      "fairness_paced_tile32", "fairness_paced_tile33", "fairness_paced_tile16", "fairness_paced_mixed",
      "fairness_paced_mixed_prep", "fairness_paced_startup", "start_latency", "start_latency_small_tiles",
      "weight_change",
      "prep_bound_cell":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic run_multi_test(input string name);
    case (name)
      "multi_cell": test_multi_cell();
      "isolation_stall": test_isolation_stall();
      "isolation_overrun": test_isolation_overrun();
      "flush_reenable": test_flush_reenable();
      "reconfig": test_reconfig();
      "reset_midtraffic": test_reset_midtraffic();
      "throughput_64qam": test_throughput_64qam();
      "throughput_k32": test_throughput_k32();
      "throughput_one_cell_tile32": test_throughput_one_cell_tile32();
      "fairness": test_fairness(1'b0);
      "fairness_rate_window": test_fairness(1'b1);
      "fairness_paced_tile32": test_fairness_paced(1'b0);
      "fairness_paced_tile33": test_fairness_paced(1'b1);
      "fairness_paced_tile16": test_fairness_paced_tile16();
      "fairness_paced_mixed": test_fairness_paced_mixed(0);
      "fairness_paced_mixed_prep": test_fairness_paced_mixed(1);
      "fairness_paced_startup": test_fairness_paced_startup();
      "weight_change": test_weight_change();
      "start_latency": test_start_latency();
      "start_latency_small_tiles": test_start_latency_small_tiles();
      "prep_bound_cell": test_prep_bound_cell();
      default: fail({"unknown test ", name});
    endcase
  endtask
