// =============================================================================
// tb_top.sv : top-level testbench of mzd_top
// =============================================================================

module tb_top;

  import mzd_pkg::*;

  // build corners come in through defines, the default build otherwise
`ifdef MZD_CORNER
  localparam mzd_cfg_t Cfg = '{
      num_cells: `MZD_CELLS,
      nr_max: `MZD_NR_MAX,
      k_max: `MZD_K_MAX,
      num_engines: `MZD_ENGINES
  };
`else
  localparam mzd_cfg_t Cfg = MzdCfgDefault;
`endif
  localparam int unsigned NumCells = Cfg.num_cells;
  localparam int unsigned NumDest = 1 << DestW;
  localparam int unsigned RecW = OutBeatW * RecBeatsMax;
  localparam int unsigned LlrSlots = BitsMax;
  localparam realtime HalfPeriod = 1.5625ns;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegBuild = 12'h004;
  localparam logic [11:0] RegPivotFloor = 12'h008;
  localparam logic [11:0] RegGlobalStatus = 12'h014;

  localparam logic [11:0] CellCtrl = 12'h00;
  localparam logic [11:0] CellState = 12'h04;
  localparam logic [11:0] CellMod = 12'h08;
  localparam logic [11:0] CellK = 12'h0C;
  localparam logic [11:0] CellOrder = 12'h10;
  localparam logic [11:0] CellClip = 12'h14;
  localparam logic [11:0] CellInRing = 12'h1C;
  localparam logic [11:0] CellOutRing = 12'h20;
  localparam logic [11:0] CellDcredit = 12'h24;
  localparam logic [11:0] CellStatus = 12'h28;
  localparam logic [11:0] CellServed = 12'h2C;
  localparam logic [11:0] CellErrors = 12'h30;

  localparam logic [31:0] IdValue = 32'h4D5A_0100;
  localparam int unsigned InRingMin = 1 + (Cfg.nr_max * 4 + 7) / 8 + (Cfg.nr_max + 7) / 8 + 2;
  localparam int unsigned OutRingMin = 3;

  function automatic logic [11:0] cell_reg(input int unsigned cell_id, input logic [11:0] offset);
    return 12'h100 + 12'(cell_id * 'h40) + offset;
  endfunction

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(HalfPeriod) clk = ~clk;

  mzd_axis_in_req_t  in_req;
  mzd_axis_in_rsp_t  in_rsp;
  mzd_credit_req_t   credit_req;
  mzd_credit_rsp_t   credit_rsp;
  mzd_axis_out_req_t out_req;
  mzd_axis_out_rsp_t out_rsp;
  mzd_dcredit_req_t  dcredit_req;
  mzd_dcredit_rsp_t  dcredit_rsp;
  mzd_axil_req_t     axil_req;
  mzd_axil_req_t     axil_bfm_req;
  mzd_axil_rsp_t     axil_rsp;
  logic              irq;

  mzd_top #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .in_req_i     (in_req),
      .in_rsp_o     (in_rsp),
      .credit_req_o (credit_req),
      .credit_rsp_i (credit_rsp),
      .out_req_o    (out_req),
      .out_rsp_i    (out_rsp),
      .dcredit_req_i(dcredit_req),
      .dcredit_rsp_o(dcredit_rsp),
      .axil_req_i   (axil_req),
      .axil_rsp_o   (axil_rsp),
      .irq_o        (irq)
  );

  mzd_axis_src_bfm #(
      .NumDest(NumDest)
  ) u_src (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_o       (in_req),
      .rsp_i       (in_rsp),
      .credit_req_i(credit_req),
      .credit_rsp_o(credit_rsp)
  );

  mzd_axis_sink_bfm #(
      .NumDest(NumDest)
  ) u_sink (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_i        (out_req),
      .rsp_o        (out_rsp),
      .dcredit_req_o(dcredit_req),
      .dcredit_rsp_i(dcredit_rsp)
  );

  mzd_axil_bfm u_axil (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (axil_bfm_req),
      .rsp_i (axil_rsp)
  );

  // passes the bus model through until a register timing test takes the port
  tb_axil_timing #(
      .req_t     (mzd_axil_req_t),
      .rsp_t     (mzd_axil_rsp_t),
      .WriteFirst(1'b1),
      .JointWrite(1'b0)
  ) u_regs (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .bfm_req_i(axil_bfm_req),
      .req_o    (axil_req),
      .rsp_i    (axil_rsp)
  );

  tb_idle_monitor #(
      .NumCells  (NumCells),
      .NumEngines(Cfg.num_engines)
  ) u_idle (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  tb_cover #(
      .Cfg(Cfg)
  ) u_cover (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .in_req_i  (in_req),
      .out_req_i (out_req),
      .out_rsp_i (out_rsp),
      .axil_req_i(axil_req),
      .axil_rsp_i(axil_rsp)
  );

  // ===========================================================================
  // Failure reporting
  // ===========================================================================

  string test_name = "none";
  string case_dir = "";
  int    fail_count = 0;
  string first_reason = "";

  function automatic void fail(input string reason);
    if (fail_count == 0) first_reason = reason;
    fail_count++;
    if (fail_count <= 20) $display("%t ERROR %s", $realtime, reason);
  endfunction

  task automatic finish_test();
    fail_count += u_src.errors + u_sink.errors;
    if (fail_count == 0 && first_reason == "") begin
      $display("PASS %s", test_name);
      $finish;
      return;
    end
    if (first_reason == "") first_reason = "bus-functional model error";
    $display("FAIL %s: %s (%0d errors)", test_name, first_reason, fail_count);
    $fatal(1, "FAIL %s", test_name);
  endtask

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  longint unsigned cycle = 0;
  longint unsigned timeout = 3_000_000;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > timeout) begin
      for (int c = 0; c < NumCells; c++) begin
        $display("cell %0d: beats sent %0d, credits %0d, beats received %0d of %0d granted, %0d records unchecked, %0d expected",
                 c, u_src.sent[c], u_src.credits[c], u_sink.received[c], u_sink.granted[c],
                 u_sink.rec_q[c].size(), exp_rec[c].size());
      end
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Reset window check
  // ===========================================================================

  // edges after the release of reset at which every ready and valid is low
  localparam int unsigned ResetQuietEdges = 3;

  int unsigned since_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 16) since_reset <= since_reset + 1;
  end

  // The internal reset net may power up low and then see no falling edge, so
  // the design's flops take their reset values at the first clock edge only.
  always @(posedge clk) begin
    if ((!rst_n && cycle > 1) || (rst_n && since_reset < ResetQuietEdges)) begin
      if (in_rsp.tready || credit_req.valid || out_req.tvalid || dcredit_rsp.ready ||
          axil_rsp.aw_ready || axil_rsp.w_ready || axil_rsp.ar_ready ||
          axil_rsp.b_valid || axil_rsp.r_valid) begin
        fail($sformatf("ready or valid high %0d cycles after reset release", since_reset));
      end
    end
  end

  task automatic apply_reset(input int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Register access
  // ===========================================================================

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    /* verilator no_inline_task */
    logic [1:0] resp;
    u_axil.write(addr, data, resp);
    if (resp != AxiRespOkay) fail($sformatf("write 0x%03h = 0x%08h got resp %0d", addr, data, resp));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    /* verilator no_inline_task */
    logic [1:0] resp;
    u_axil.read(addr, data, resp);
    if (resp != AxiRespOkay) fail($sformatf("read 0x%03h got resp %0d", addr, resp));
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    reg_read(addr, data);
    if (data != value) fail($sformatf("%s: read 0x%08h, expected 0x%08h", what, data, value));
  endtask

  task automatic wait_state(input int unsigned cell_id, input mzd_cell_state_e state);
    logic [31:0] data;
    do begin
      u_axil.idle(20);
      reg_read(cell_reg(cell_id, CellState), data);
    end while (data[1:0] != state);
  endtask

  // ===========================================================================
  // Case configuration
  // ===========================================================================

  typedef struct {
    int cell_id;
    int bits_axis_m1;
    int k;
    int order;
    int clip;
    int records;
    int in_beats;
  } cell_case_t;

  cell_case_t cells[$];

  task automatic read_cfg(input string dir);
    int fd;
    cell_case_t c;
    cells.delete();
    fd = $fopen({dir, "/cfg.txt"}, "r");
    if (fd == 0) begin
      fail({"missing case file ", dir, "/cfg.txt"});
      finish_test();
    end
    while ($fscanf(fd, "%d %d %d %d %d %d %d\n", c.cell_id, c.bits_axis_m1, c.k, c.order, c.clip,
                   c.records, c.in_beats) == 7) begin
      cells.push_back(c);
    end
    $fclose(fd);
    if (cells.size() == 0) fail("case has no cells");
  endtask

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  logic [RecW-1:0] exp_rec   [NumDest][$];
  int              exp_beats [NumDest][$];
  real             exp_llr   [NumDest][$];
  int              exp_nbits [NumDest][$];
  logic [23:0]     first_perm[NumDest];
  int              flagged   [NumDest];
  logic [7:0]      status_or [NumDest];
  int              dump_fd   [NumDest];

  // LLR bound in LLR units, kept equal to the tolerance of the datapath document
  localparam real LlrAbsTol = 0.5;
  localparam real LlrRelTol = 0.02;

  task automatic load_expected(input int cell_id, input string dir);
    int fd;
    int last;
    logic [OutBeatW-1:0] beat;
    logic [RecW-1:0] rec;
    int nbeats;
    int nbits;
    real value;

    fd = $fopen($sformatf("%s/exp_c%0d.hex", dir, cell_id), "r");
    if (fd == 0) begin
      fail($sformatf("missing expected records of cell %0d", cell_id));
      return;
    end
    rec = '0;
    nbeats = 0;
    while ($fscanf(fd, "%h %h\n", last, beat) == 2) begin
      if (nbeats < RecBeatsMax) rec[OutBeatW*nbeats+:OutBeatW] = beat;
      nbeats++;
      if (last != 0) begin
        exp_rec[cell_id].push_back(rec);
        exp_beats[cell_id].push_back(nbeats);
        rec = '0;
        nbeats = 0;
      end
    end
    $fclose(fd);

    fd = $fopen($sformatf("%s/exp_c%0d_llr.txt", dir, cell_id), "r");
    if (fd == 0) begin
      fail($sformatf("missing expected LLRs of cell %0d", cell_id));
      return;
    end
    while ($fscanf(fd, "%d", nbits) == 1) begin
      exp_nbits[cell_id].push_back(nbits);
      for (int i = 0; i < LlrSlots; i++) begin
        void'($fscanf(fd, "%f", value));
        exp_llr[cell_id].push_back(value);
      end
    end
    $fclose(fd);
    if (exp_nbits[cell_id].size() != exp_rec[cell_id].size()) begin
      fail($sformatf("cell %0d: expected files disagree on the record count", cell_id));
    end
  endtask

  function automatic real saturate_llr(input real value);
    if (value > 31.75) return 31.75;
    if (value < -32.0) return -32.0;
    return value;
  endfunction

  function automatic logic [7:0] rec_byte(input logic [RecW-1:0] rec, input int n);
    return rec[8*n+:8];
  endfunction

  // Full check compares every byte. Accuracy runs check only the fields that no
  // rounding can move and leave the rest to the accuracy script.
  task automatic check_record(input int cell_id, input int number, input bit full_check,
                              input logic [RecW-1:0] got, input int got_beats);
    /* verilator no_inline_task */
    logic [RecW-1:0] want;
    int want_beats;
    int nbits;
    real model[LlrSlots];
    string where;

    want = exp_rec[cell_id].pop_front();
    want_beats = exp_beats[cell_id].pop_front();
    nbits = exp_nbits[cell_id].pop_front();
    for (int i = 0; i < LlrSlots; i++) model[i] = exp_llr[cell_id].pop_front();
    where = $sformatf("cell %0d record %0d (tag 0x%04h index %0d)", cell_id, number,
                      want[63:48], want[39:32]);

    if (got_beats != want_beats) begin
      fail($sformatf("%s: %0d beats, expected %0d", where, got_beats, want_beats));
      return;
    end
    if (got[63:32] != want[63:32]) begin
      fail($sformatf("%s: index, format or tag 0x%08h, expected 0x%08h", where, got[63:32],
                     want[63:32]));
    end
    if (!full_check) return;

    if (got[23:0] != want[23:0]) begin
      fail($sformatf("%s: permutation 0x%06h, expected 0x%06h", where, got[23:0], want[23:0]));
    end
    if (got[31:24] != want[31:24]) begin
      fail($sformatf("%s: status 0x%02h, expected 0x%02h", where, got[31:24], want[31:24]));
    end
    for (int n = 8 + nbits; n < 16 * want_beats; n++) begin
      if (rec_byte(got, n) != 8'h00) fail($sformatf("%s: padding byte %0d not zero", where, n));
    end
    for (int k = 0; k < nbits; k++) begin
      real rtl;
      real ref_value;
      real bound;
      rtl = real'($signed(rec_byte(got, 8 + k))) / 4.0;
      if (want[31:24] != 8'h00) begin
        if (rec_byte(got, 8 + k) != 8'h00) fail($sformatf("%s: flagged LLR %0d not zero", where, k));
        continue;
      end
      ref_value = saturate_llr(model[k]);
      bound = LlrAbsTol + LlrRelTol * ((ref_value < 0.0) ? -ref_value : ref_value);
      if (rtl - ref_value > bound || ref_value - rtl > bound) begin
        fail($sformatf("%s: LLR %0d is %0.2f, model %0.3f", where, k, rtl, model[k]));
      end
    end
  endtask

  task automatic score_cell(input int cell_id, input int records, input bit full_check);
    logic [RecW-1:0] got;
    int got_beats;
    for (int number = 0; number < records; number++) begin
      wait (u_sink.rec_q[cell_id].size() != 0);
      got = u_sink.rec_q[cell_id].pop_front();
      got_beats = u_sink.rec_beats_q[cell_id].pop_front();
      if (number == 0) first_perm[cell_id] = got[23:0];
      flagged[cell_id] += (got[31:24] != 8'h00);
      status_or[cell_id] |= got[31:24];
      if (dump_fd[cell_id] != 0) begin
        for (int i = 0; i < got_beats && i < RecBeatsMax; i++) begin
          $fdisplay(dump_fd[cell_id], "%0d %032h", i == got_beats - 1, got[OutBeatW*i+:OutBeatW]);
        end
      end
      check_record(cell_id, number, full_check, got, got_beats);
    end
  endtask

  // ===========================================================================
  // Case runner
  // ===========================================================================

  task automatic configure_cell(input cell_case_t c, input int in_base, input int in_size,
                                input int out_base, input int out_size, input int dcredit);
    reg_write(cell_reg(c.cell_id, CellInRing), 32'(in_base) | (32'(in_size) << 16));
    reg_write(cell_reg(c.cell_id, CellOutRing), 32'(out_base) | (32'(out_size) << 16));
    reg_write(cell_reg(c.cell_id, CellMod), 32'(c.bits_axis_m1));
    reg_write(cell_reg(c.cell_id, CellK), 32'(c.k));
    reg_write(cell_reg(c.cell_id, CellOrder), 32'(c.order));
    reg_write(cell_reg(c.cell_id, CellClip), 32'(c.clip));
    reg_write(cell_reg(c.cell_id, CellDcredit), 32'(dcredit));
    reg_expect(cell_reg(c.cell_id, CellDcredit), 32'(dcredit), "DCREDIT load");
    u_sink.note_loaded(c.cell_id, dcredit);
    reg_write(cell_reg(c.cell_id, CellCtrl), 32'h1);
    reg_expect(cell_reg(c.cell_id, CellState), 32'(CellActive), "STATE after enable");
  endtask

  task automatic run_case(input string dir, input bit full_check, input bit dump);
    int region;
    int beats;
    int init_before[NumDest];

    read_cfg(dir);
    region = 1024 / cells.size();

    // per-cell partitions and traffic
    foreach (cells[i]) begin
      int in_size;
      int out_size;
      int cell_id;
      cell_id = cells[i].cell_id;
      if (cell_id >= NumCells) begin
        fail($sformatf("case uses cell %0d of %0d", cell_id, NumCells));
        finish_test();
      end
      case ($urandom_range(2))
        0: in_size = InRingMin;
        1: in_size = region;
        default: in_size = $urandom_range(region, InRingMin);
      endcase
      case ($urandom_range(2))
        0: out_size = OutRingMin;
        1: out_size = region;
        default: out_size = $urandom_range(region, OutRingMin);
      endcase
      $display("cell %0d: input ring %0d beats, output ring %0d beats", cell_id, in_size, out_size);
      init_before[cell_id] = u_src.init_count[cell_id];
      exp_rec[cell_id].delete();
      exp_beats[cell_id].delete();
      exp_llr[cell_id].delete();
      exp_nbits[cell_id].delete();
      flagged[cell_id] = 0;
      status_or[cell_id] = '0;
      dump_fd[cell_id] = 0;
      if (dump) dump_fd[cell_id] = $fopen($sformatf("%s/rtl_c%0d.hex", dir, cell_id), "w");
      load_expected(cell_id, dir);
      configure_cell(cells[i], i * region, in_size, i * region, out_size, $urandom_range(16));
      u_sink.auto_return[cell_id] = 1'b1;
      u_sink.grant(cell_id, $urandom_range(24, 4));
      u_src.load_file(cell_id, $sformatf("%s/in_c%0d.hex", dir, cell_id), beats);
      if (beats != cells[i].in_beats) fail($sformatf("cell %0d: read %0d input beats", cell_id, beats));
    end

    // every record in order; the sink queues each cell's records, so the cells
    // are scored one after the other (a fork per cell in this loop shares its
    // variables in Verilator)
    foreach (cells[i]) begin
      score_cell(cells[i].cell_id, cells[i].records, full_check);
    end

    // counters, status and shutdown
    foreach (cells[i]) begin
      int cell_id;
      logic [31:0] expect_status;
      cell_id = cells[i].cell_id;
      if (dump_fd[cell_id] != 0) $fclose(dump_fd[cell_id]);
      if (u_src.backlog(cell_id) != 0) fail($sformatf("cell %0d: input beats left unsent", cell_id));
      if (u_src.init_count[cell_id] != init_before[cell_id] + 1) begin
        fail($sformatf("cell %0d: %0d init credit messages", cell_id,
                       u_src.init_count[cell_id] - init_before[cell_id]));
      end
      u_axil.idle(50);
      if (u_sink.rec_q[cell_id].size() != 0) fail($sformatf("cell %0d: extra records", cell_id));
      reg_expect(cell_reg(cell_id, CellServed), 32'(cells[i].records), "SERVED");
      expect_status = 32'(status_or[cell_id][0]) << 3 | 32'(status_or[cell_id][1]) << 4;
      if (full_check) begin
        reg_expect(cell_reg(cell_id, CellStatus), expect_status, "STATUS");
        reg_expect(cell_reg(cell_id, CellErrors), 32'(flagged[cell_id]), "ERRORS");
      end
      reg_write(cell_reg(cell_id, CellCtrl), 32'h0);
      wait_state(cell_id, CellDisabled);
      u_sink.auto_return[cell_id] = 1'b0;
    end
  endtask

  // ===========================================================================
  // Start of every test
  // ===========================================================================

  task automatic bring_up();
    logic [31:0] data;
    logic [1:0] resp;

    // Reset is asserted after time 0 so that the asynchronous reset sees an edge.
    #(HalfPeriod / 2);

    // a read held from inside reset is served at the first legal edge
    fork
      apply_reset(8);
      u_axil.read_now(RegId, data, resp);
    join
    if (resp != AxiRespOkay || data != IdValue) begin
      fail($sformatf("ID read across reset release: 0x%08h resp %0d", data, resp));
    end

    reg_expect(RegBuild, {8'(Cfg.num_engines), 8'(Cfg.k_max), 8'(Cfg.nr_max), 8'(Cfg.num_cells)},
               "BUILD");
    reg_expect(RegPivotFloor, 32'h0000_0100, "PIVOT_FLOOR reset");
    reg_expect(RegGlobalStatus, 32'h0, "GLOBAL_STATUS reset");
    for (int c = 0; c < NumCells; c++) begin
      reg_expect(cell_reg(c, CellState), 32'(CellDisabled), "STATE reset");
      reg_expect(cell_reg(c, CellK), 32'(Cfg.k_max), "K reset");
      reg_expect(cell_reg(c, CellClip), 32'd12, "CLIP reset");
      reg_expect(cell_reg(c, CellDcredit), 32'h0, "DCREDIT reset");
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_smoke_qpsk();
    u_src.gap_pct = $urandom_range(40);
    u_src.credit_stall_pct = $urandom_range(30);
    u_sink.ready_pct = $urandom_range(100, 40);
    u_sink.grant_gap_pct = $urandom_range(60);
    $display("source gaps %0d%%, sink ready %0d%%", u_src.gap_pct, u_sink.ready_pct);
    run_case(case_dir, 1'b1, 1'b0);
  endtask

  task automatic test_worked_example();
    int fd;
    string label;
    logic [23:0] paper_perm;
    run_case(case_dir, 1'b1, 1'b0);
    fd = $fopen({case_dir, "/notes.txt"}, "r");
    if (fd == 0 || $fscanf(fd, "%s %h", label, paper_perm) != 2 || label != "paper_perm") begin
      fail("notes.txt lacks the document's permutation");
    end else if (first_perm[cells[0].cell_id] != paper_perm) begin
      fail($sformatf("permutation 0x%06h, the reference document gives 0x%06h",
                     first_perm[cells[0].cell_id], paper_perm));
    end
    if (fd != 0) $fclose(fd);
  endtask

  task automatic test_accuracy();
    u_sink.ready_pct = 90;
    run_case(case_dir, 1'b0, 1'b1);
  endtask

  `include "tb_tests_multi.svh"
  `include "tb_tests_fault.svh"
  `include "tb_tests_cover.svh"
  `include "tb_tests_range.svh"
  `include "tb_tests_regs.svh"

  initial begin
    int seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke_qpsk";
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) case_dir = {"build/tb/cases/", test_name};
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (multi_test(test_name)) timeout = multi_timeout(test_name);
    if (fault_test(test_name)) timeout = fault_timeout(test_name);
    if (range_test(test_name)) timeout = range_timeout(test_name);
    void'($value$plusargs("TIMEOUT=%d", timeout));
    $display("test %s, case %s, seed %0d", test_name, case_dir, seed);

    bring_up();
    case (test_name)
      "smoke_qpsk", "smoke_qpsk_small", "corner_cases", "corner_4_4", "corner_16_32":
      test_smoke_qpsk();
      "worked_example": test_worked_example();
      "accuracy_qpsk", "accuracy_16qam", "accuracy_64qam": test_accuracy();
      "isolation_format", "isolation_pivot", "order_256qam", "flush_credit_hold":
      run_fault_test(test_name);
      "cover_points": test_cover_points();
      "regs_no_comb_path": test_regs_no_comb_path();
      "llr_saturated", "flush_drain", "accuracy_16qam_seed2120", "accuracy_16qam_seed2126",
      "accuracy_64qam_seed2164":
      run_range_test(test_name);
      default: run_multi_test(test_name);
    endcase
    finish_test();
  end

endmodule
