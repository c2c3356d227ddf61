// =============================================================================
// tb_tests_cover.svh : directed test for the functional cover points
// =============================================================================

  // header beat fields: Nt, Nr, vector count, flags, prior beats, tag, sigma^2
  function automatic logic [InBeatW-1:0] header_beat(input int nt, input int nr, input int count);
    logic [InBeatW-1:0] beat;
    beat = '0;
    beat[7:0] = 8'(nt);
    beat[15:8] = 8'(nr);
    beat[31:16] = 16'(count);
    beat[63:48] = 16'h8F00;
    beat[95:64] = 32'h0001_0000;
    return beat;
  endfunction

  // Sends a bad packet, checks the fault, drops one more beat and recovers the cell.
  task automatic format_fault(input int cell_id, input logic [InBeatW-1:0] beats[$],
                              input bit lasts[$], input string what);
    foreach (beats[i]) u_src.push_beat(cell_id, DestW'(cell_id), lasts[i], beats[i]);
    wait_state(cell_id, CellFaulted);
    expect_status(cell_id, StatusFormat, {"STATUS after ", what});

    // a beat for the FAULTED cell goes unrecorded
    u_src.push_beat(cell_id, DestW'(cell_id), 1'b1, header_beat(1, 1, 1));
    while (u_src.backlog(cell_id) != 0) @(posedge clk);
    u_axil.idle(8);
    expect_status(cell_id, StatusFormat, {"STATUS after a beat for the faulted cell, ", what});

    flush_cell(cell_id, 1'b1);
    reg_write(cell_reg(cell_id, CellStatus), 32'h3F);
    enable_cell(cell_id);
  endtask

  task automatic test_cover_points();
    phase_t p;
    phase_t flushed;
    int number;
    logic [31:0] data;
    logic [InBeatW-1:0] beats[$];
    bit lasts[$];

    read_phases();
    u_src.gap_pct = 10;
    u_sink.ready_pct = 80;
    u_sink.grant_gap_pct = 20;

    // every constellation at Nt 1 to 4
    for (int c = 0; c < 4; c++) begin
      p = find_phase(c, 0);
      program_cell(c, p, 1, 128 * c, 128, 128 * c, 128);
      load_dcredit(c, 32);
      enable_cell(c);
      u_sink.auto_return[c] = 1'b1;
      feed(c, p, 1);
    end
    score_all(32'hF);
    u_axil.idle(50);
    for (int c = 0; c < 4; c++) begin
      p = find_phase(c, 0);
      reg_expect(cell_reg(c, CellServed), 32'(p.records), "SERVED");
      expect_status(c, 32'h0, "STATUS");
      flush_cell(c, 1'b1);
    end

    // flush under load, a beat and a second request while FLUSHING
    flushed = find_phase(4, 0);
    program_cell(4, flushed, 1, 512, 256, 512, 256);
    load_dcredit(4, 64);
    enable_cell(4);
    u_sink.auto_return[4] = 1'b1;
    feed(4, flushed, 1);
    wait_records(4, 8);
    u_src.hold_for_init(4);
    reg_write(cell_reg(4, CellCtrl), 32'h2);
    u_src.ignore_credits[4] = 1'b1;
    u_src.push_beat(4, DestW'(4), 1'b1, header_beat(1, 1, 1));
    while (u_src.backlog(4) != 0) @(posedge clk);
    u_src.ignore_credits[4] = 1'b0;
    reg_read(cell_reg(4, CellState), data);
    if (data[1:0] == CellFlushing) begin
      reg_write(cell_reg(4, CellCtrl), 32'h2);
      wait_state(4, CellDisabled);
      expect_status(4, 32'h0, "STATUS after a beat for the flushing cell");
    end else begin
      $display("cell 4 was DISABLED before the second flush request");
      wait_state(4, CellDisabled);
    end
    number = 0;
    score_prefix(4, number);
    $display("cell 4: %0d records before the flush", number);
    clear_expected(4);

    // a flush request to a DISABLED cell changes nothing
    reg_write(cell_reg(4, CellCtrl), 32'h2);
    reg_write(cell_reg(4, CellCtrl), 32'h0);
    reg_expect(cell_reg(4, CellState), 32'(CellDisabled), "STATE after a flush of a disabled cell");

    // format faults on cell 5
    program_cell(5, flushed, 1, 768, 128, 768, 128);
    load_dcredit(5, 16);
    enable_cell(5);

    beats.push_back(header_beat(0, 4, 1));
    lasts.push_back(1'b0);
    format_fault(5, beats, lasts, "Nt 0");

    beats[0] = header_beat(1, 1, 1);
    lasts[0] = 1'b1;
    format_fault(5, beats, lasts, "TLAST on the header beat");

    beats.push_back('0);
    lasts[0] = 1'b0;
    lasts.push_back(1'b0);
    format_fault(5, beats, lasts, "no TLAST at the end of the header packet");
    flush_cell(5, 1'b1);

    // beats for a DISABLED cell and for a destination beyond the cells
    u_src.ignore_credits[6] = 1'b1;
    u_src.push_beat(6, DestW'(6), 1'b1, header_beat(1, 1, 1));
    u_src.ignore_credits[NumDest-1] = 1'b1;
    u_src.push_beat(NumDest - 1, DestW'(NumDest - 1), 1'b1, header_beat(1, 1, 1));
    while (u_src.backlog(6) != 0 || u_src.backlog(NumDest - 1) != 0) @(posedge clk);
    u_axil.idle(8);
    expect_status(6, StatusDrop, "STATUS after a beat for a disabled cell");
    reg_expect(RegGlobalStatus, 32'h1, "GLOBAL_STATUS after a beat beyond the cells");
    reg_write(RegGlobalStatus, 32'h1);
    reg_expect(RegGlobalStatus, 32'h0, "GLOBAL_STATUS after W1C");
  endtask
