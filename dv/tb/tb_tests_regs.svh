// =============================================================================
// tb_tests_regs.svh : register port timing and access order test
// =============================================================================

  localparam logic [11:0] RegIrqEnable     = 12'h00C;
  localparam int unsigned RegsRandomCycles = 20_000;

  // ===========================================================================
  // regs_no_comb_path
  // ===========================================================================

  // Registers that hold still without traffic, with cell 0 DISABLED. The
  // W1C registers have nothing set, so they read 0 whatever is written.
  task automatic regs_table();
    u_regs.add_rw(RegPivotFloor, 32'hFFFF_FFFF, 32'h0000_0100);
    u_regs.add_ro(RegId, IdValue);
    u_regs.add_ro(RegBuild,
                  {8'(Cfg.num_engines), 8'(Cfg.k_max), 8'(Cfg.nr_max), 8'(Cfg.num_cells)});
    u_regs.add_rw(RegIrqEnable, 32'h1FF, 32'h0);
    u_regs.add_ro(RegIrqStatus, 32'h0);
    u_regs.add_rw(RegGlobalStatus, 32'h0, 32'h0);

    u_regs.add_ro(cell_reg(0, CellState), 32'(CellDisabled));
    u_regs.add_rw(cell_reg(0, CellMod), 32'h3, 32'h0);
    u_regs.add_rw(cell_reg(0, CellK), 32'h3F, 32'(Cfg.k_max), 32'd1, 32'(Cfg.k_max));
    u_regs.add_rw(cell_reg(0, CellOrder), 32'h1, 32'h0);
    u_regs.add_rw(cell_reg(0, CellClip), 32'h7F, 32'd12);
    u_regs.add_rw(cell_reg(0, CellWeight), 32'h7, 32'd1, 32'd1, 32'd4);
    u_regs.add_rw(cell_reg(0, CellDcredit), 32'hFFFF, 32'h0);
    u_regs.add_rw(cell_reg(0, CellStatus), 32'h0, 32'h0);
    u_regs.add_ro(cell_reg(0, CellServed), 32'h0);
    u_regs.add_ro(cell_reg(0, CellErrors), 32'h0);

    u_regs.add_unmapped(12'h018);
    u_regs.add_unmapped(12'h0FC);
    u_regs.add_unmapped(cell_reg(0, 12'h34));
    u_regs.add_unmapped(cell_reg(0, 12'h3C));
    u_regs.add_unmapped(cell_reg(NumCells, 12'h00));
    u_regs.add_unmapped(12'hFFC);
  endtask

  task automatic test_regs_no_comb_path();
    logic [31:0] data;

    regs_table();
    u_regs.start();
    u_regs.directed(RegPivotFloor, 32'hA5C3_1E69);
    u_regs.random_traffic(RegsRandomCycles);
    u_regs.stop();
    u_regs.summary();

    // the bus model sees what the test left
    reg_expect(RegPivotFloor, u_regs.value_of(RegPivotFloor), "PIVOT_FLOOR after the traffic");
    reg_read(cell_reg(0, CellK), data);
    if (data != u_regs.value_of(cell_reg(0, CellK))) begin
      fail($sformatf("K after the traffic: 0x%08h, expected 0x%08h", data,
                     u_regs.value_of(cell_reg(0, CellK))));
    end

    if (u_regs.moved_cycles != 0) begin
      fail($sformatf("register port outputs moved between edges in %0d cycles (%0d of %0d probes)",
                     u_regs.moved_cycles, u_regs.probes_moved, u_regs.probes));
    end
    if (u_regs.errors != 0) fail($sformatf("%0d register access errors", u_regs.errors));
  endtask
