// =============================================================================
// tb_csr.sv : register block testbench
// =============================================================================

module tb_csr;
  import mzd_pkg::*;

  localparam mzd_cfg_t Cfg = MzdCfgDefault;
  localparam int unsigned NumCells = Cfg.num_cells;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned FlushCycles = 200;
  localparam int unsigned HalfPeriod = 5;

  // register map, generated at build time from the software header
  `include "mzd_regs.svh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  mzd_axil_req_t req;
  mzd_axil_rsp_t rsp;
  mzd_cell_cfg_t [NumCells-1:0] cell_cfg;
  logic [31:0] pivot_floor;
  logic [NumCells-1:0] ctl_enable;
  logic [NumCells-1:0] ctl_disable;
  logic [NumCells-1:0] ctl_flush;
  mzd_cell_state_e [NumCells-1:0] cell_state;
  logic dcredit_load_valid;
  logic [CellW-1:0] dcredit_load_cell;
  logic [DcreditW-1:0] dcredit_load_value;
  logic [NumCells-1:0][DcreditW-1:0] dcredit_count;
  logic [NumCells-1:0] ev_overrun;
  logic [NumCells-1:0] ev_drop;
  logic [NumCells-1:0] ev_format;
  logic [NumCells-1:0] ev_pivot;
  logic [NumCells-1:0] ev_perm;
  logic [NumCells-1:0] ev_dcredit_ovf;
  logic [NumCells-1:0] ev_served;
  logic ev_global_drop;
  logic irq;
  logic [NumCells-1:0] fault;
  logic [NumCells-1:0][DcreditW-1:0] credit_beats;
  int ctl_pulses = 0;

  int errors = 0;
  int flush_timer[NumCells];

  always #HalfPeriod clk = ~clk;

  // sample and drive just after the edge, clear of the design's updates
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  mzd_csr #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .axil_req_i          (req),
      .axil_rsp_o          (rsp),
      .cell_cfg_o          (cell_cfg),
      .pivot_floor_o       (pivot_floor),
      .ctl_enable_o        (ctl_enable),
      .ctl_disable_o       (ctl_disable),
      .ctl_flush_o         (ctl_flush),
      .cell_state_i        (cell_state),
      .dcredit_load_valid_o(dcredit_load_valid),
      .dcredit_load_cell_o (dcredit_load_cell),
      .dcredit_load_value_o(dcredit_load_value),
      .dcredit_count_i     (dcredit_count),
      .ev_overrun_i        (ev_overrun),
      .ev_drop_i           (ev_drop),
      .ev_format_i         (ev_format),
      .ev_pivot_i          (ev_pivot),
      .ev_perm_i           (ev_perm),
      .ev_dcredit_ovf_i    (ev_dcredit_ovf),
      .ev_served_i         (ev_served),
      .ev_global_drop_i    (ev_global_drop),
      .irq_o               (irq)
  );

  // ===========================================================================
  // Cell state and credit model
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCells; c++) begin
        cell_state[c] <= CellDisabled;
        dcredit_count[c] <= '0;
        flush_timer[c] <= 0;
      end
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (ctl_enable[c]) cell_state[c] <= CellActive;
        else if (fault[c] && cell_state[c] == CellActive) cell_state[c] <= CellFaulted;
        if (ctl_disable[c] || ctl_flush[c]) begin
          cell_state[c]  <= CellFlushing;
          flush_timer[c] <= FlushCycles;
        end else if (cell_state[c] == CellFlushing) begin
          if (flush_timer[c] == 0) cell_state[c] <= CellDisabled;
          else flush_timer[c] <= flush_timer[c] - 1;
        end
        if (dcredit_load_valid && dcredit_load_cell == CellW'(c)) begin
          dcredit_count[c] <= dcredit_load_value + credit_beats[c];
        end else begin
          dcredit_count[c] <= dcredit_count[c] + credit_beats[c];
        end
      end
    end
  end

  // refused and ignored writes must send no control pulse
  always @(posedge clk) begin
    ctl_pulses <= ctl_pulses + $countones({ctl_enable, ctl_disable, ctl_flush, dcredit_load_valid});
  end

  // ===========================================================================
  // Bus monitor and register model
  // ===========================================================================

  // model slots, the writable ones first
  localparam int unsigned SlotFloor = 0;
  localparam int unsigned SlotIrqEnable = 1;
  localparam int unsigned SlotMod = 2;
  localparam int unsigned SlotK = 3;
  localparam int unsigned SlotOrder = 4;
  localparam int unsigned SlotClip = 5;
  localparam int unsigned SlotWeight = 6;
  localparam int unsigned SlotId = 7;
  localparam int unsigned SlotUnmapped = 8;
  localparam int unsigned ModelSlots = 9;
  localparam int unsigned ReportLimit = 8;

  typedef struct packed {
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } write_op_t;

  typedef struct packed {
    logic [31:0] data;
    logic [1:0]  resp;
  } read_result_t;

  // handshakes at the last rising edge
  logic aw_fire = 1'b0;
  logic w_fire = 1'b0;
  logic b_fire = 1'b0;
  logic ar_fire = 1'b0;
  logic r_fire = 1'b0;

  // accesses since reset
  int unsigned aw_taken = 0;
  int unsigned w_taken = 0;
  int unsigned writes_accepted = 0;
  int unsigned b_taken = 0;
  int unsigned ar_taken = 0;
  int unsigned r_taken = 0;
  logic [11:0] aw_queue[$];
  write_op_t w_queue[$];
  logic [1:0] b_expected[$];
  read_result_t r_expected[$];
  read_result_t last_read;

  // response held across the last edge
  logic b_held = 1'b0;
  logic r_held = 1'b0;
  logic [1:0] b_held_resp;
  read_result_t r_held_beat;

  logic model_on = 1'b0;
  logic [11:0] model_address[ModelSlots];
  logic [31:0] model_value[ModelSlots];
  int model_reads = 0;
  int model_writes = 0;
  int model_refusals = 0;

  typedef enum int {
    RuleFault,
    StableFault,
    ModelFault
  } monitor_fault_e;

  int unsigned cycle = 0;
  int monitor_faults[3] = '{0, 0, 0};
  int held_aw_offers = 0;
  int held_w_offers = 0;
  int held_ar_offers = 0;
  int same_cycle_pairs = 0;

  function automatic void monitor_fail(input monitor_fault_e kind, input string message);
    if (monitor_faults[kind] < ReportLimit) $display("FAIL cycle %0d: %s", cycle, message);
    monitor_faults[kind]++;
    errors++;
  endfunction

  function automatic int model_slot(input logic [11:0] addr);
    for (int slot = 0; slot < ModelSlots; slot++) begin
      if (model_address[slot][11:2] == addr[11:2]) return slot;
    end
    return -1;
  endfunction

  function automatic logic [31:0] model_mask(input int slot);
    case (slot)
      SlotFloor:     return 32'hFFFF_FFFF;
      SlotIrqEnable: return IrqMask;
      SlotMod:       return 32'h3;
      SlotK:         return KMask;
      SlotOrder:     return OrderComplex;
      SlotClip:      return ClipMask;
      SlotWeight:    return 32'h7;
      default:       return 32'h0;
    endcase
  endfunction

  function automatic logic [1:0] model_write(input int slot, input logic [31:0] data,
                                             input logic [3:0] strb);
    logic [31:0] merged;
    if (slot < 0 || slot >= SlotId) return AxiRespSlverr;
    merged = model_value[slot];
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) merged[8*lane+:8] = data[8*lane+:8];
    end
    merged &= model_mask(slot);
    if (slot == SlotK && (merged == 0 || merged > 32'(Cfg.k_max))) return AxiRespSlverr;
    if (slot == SlotWeight && (merged < WeightMin || merged > WeightMax)) return AxiRespSlverr;
    model_value[slot] = merged;
    return AxiRespOkay;
  endfunction

  function automatic read_result_t model_read(input int slot);
    if (slot == SlotId) return '{data: IdValue, resp: AxiRespOkay};
    if (slot < 0 || slot == SlotUnmapped) return '{data: 32'd0, resp: AxiRespSlverr};
    return '{data: model_value[slot], resp: AxiRespOkay};
  endfunction

  always @(posedge clk) begin
    logic write_now;
    logic [11:0] write_addr;
    logic [1:0] resp;
    write_op_t op;
    read_result_t expected;
    aw_fire = req.aw_valid && rsp.aw_ready;
    w_fire  = req.w_valid && rsp.w_ready;
    b_fire  = rsp.b_valid && req.b_ready;
    ar_fire = req.ar_valid && rsp.ar_ready;
    r_fire  = rsp.r_valid && req.r_ready;
    cycle++;

    if (!rst_n) begin
      aw_taken = 0;
      w_taken = 0;
      writes_accepted = 0;
      b_taken = 0;
      ar_taken = 0;
      r_taken = 0;
      aw_queue.delete();
      w_queue.delete();
      b_expected.delete();
      r_expected.delete();
    end else begin

      // held responses stay valid and unchanged
      if (b_held && (!rsp.b_valid || rsp.b_resp != b_held_resp))
        monitor_fail(StableFault, $sformatf(
                     "held write response changed: valid %0d resp %0d, held resp %0d",
                     rsp.b_valid,
                     rsp.b_resp,
                     b_held_resp
                     ));
      if (r_held && (!rsp.r_valid || rsp.r_data != r_held_beat.data
          || rsp.r_resp != r_held_beat.resp))
        monitor_fail(StableFault, $sformatf(
                     "held read response changed: valid %0d 0x%08x resp %0d, held 0x%08x resp %0d",
                     rsp.r_valid,
                     rsp.r_data,
                     rsp.r_resp,
                     r_held_beat.data,
                     r_held_beat.resp
                     ));
      if (rsp.b_valid && !req.b_ready) begin
        held_aw_offers += int'(req.aw_valid);
        held_w_offers += int'(req.w_valid);
      end
      if (rsp.r_valid && !req.r_ready) held_ar_offers += int'(req.ar_valid);
      if (rsp.b_valid && b_taken == writes_accepted)
        monitor_fail(RuleFault, "write response valid with no write outstanding");
      if (rsp.r_valid && r_taken == ar_taken)
        monitor_fail(RuleFault, "read response valid with no read outstanding");

      // Responses are retired first, so an address taken at the edge that
      // transfers the response of its channel counts as legal.
      if (b_fire && b_taken < writes_accepted) begin
        b_taken++;
        if (b_expected.size() != 0) begin
          resp = b_expected.pop_front();
          if (rsp.b_resp != resp)
            monitor_fail(ModelFault, $sformatf("write resp %0d, expected %0d", rsp.b_resp, resp));
        end
      end
      if (r_fire && r_taken < ar_taken) begin
        r_taken++;
        last_read = '{data: rsp.r_data, resp: rsp.r_resp};
        if (r_expected.size() != 0) begin
          expected = r_expected.pop_front();
          if (last_read != expected)
            monitor_fail(ModelFault, $sformatf(
                         "read data 0x%08x resp %0d, expected 0x%08x resp %0d",
                         rsp.r_data,
                         rsp.r_resp,
                         expected.data,
                         expected.resp
                         ));
        end
      end

      // one access outstanding per channel
      if (aw_fire && aw_taken != b_taken)
        monitor_fail(RuleFault, $sformatf(
                     "write address 0x%03x taken while %0d write response(s) are owed",
                     req.aw_addr,
                     aw_taken - b_taken
                     ));
      if (w_fire && w_taken != b_taken)
        monitor_fail(RuleFault, $sformatf(
                     "write data 0x%08x taken while %0d write response(s) are owed",
                     req.w_data,
                     w_taken - b_taken
                     ));
      if (ar_fire && ar_taken != r_taken)
        monitor_fail(RuleFault, $sformatf(
                     "read address 0x%03x taken while %0d read response(s) are owed",
                     req.ar_addr,
                     ar_taken - r_taken
                     ));

      // a write is applied in the cycle its address and data are both in
      write_now  = 1'b0;
      write_addr = '0;
      if (aw_fire) begin
        aw_taken++;
        aw_queue.push_back(req.aw_addr);
      end
      if (w_fire) begin
        w_taken++;
        w_queue.push_back('{addr: '0, data: req.w_data, strb: req.w_strb});
      end
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        op = w_queue.pop_front();
        op.addr = aw_queue.pop_front();
        writes_accepted++;
        write_now  = 1'b1;
        write_addr = op.addr;
        if (model_on) begin
          resp = model_write(model_slot(op.addr), op.data, op.strb);
          b_expected.push_back(resp);
          model_writes++;
          model_refusals += int'(resp != AxiRespOkay);
        end
      end
      if (ar_fire) begin
        ar_taken++;
        if (model_on) begin
          r_expected.push_back(model_read(model_slot(req.ar_addr)));
          model_reads++;
        end
        if (write_now && write_addr[11:2] == req.ar_addr[11:2]) same_cycle_pairs++;
      end
    end

    b_held = rst_n && rsp.b_valid && !req.b_ready;
    b_held_resp = rsp.b_resp;
    r_held = rst_n && rsp.r_valid && !req.r_ready;
    r_held_beat = '{data: rsp.r_data, resp: rsp.r_resp};
  end

  // ===========================================================================
  // Port outputs between clock edges
  // ===========================================================================

  // A register port has no path from an input to an output (AMBA AXI
  // specification, section A3.1.1), so its outputs may change only in the
  // time step of a rising edge.
  int unsigned   moved_cycles = 0;
  int unsigned   moved_cycle = 0;
  mzd_axil_rsp_t rsp_before = '0;

  always @(rsp) begin
    if (rst_n && $time % (2 * HalfPeriod) != HalfPeriod && (moved_cycles == 0 || moved_cycle != cycle))
    begin
      if (moved_cycles < ReportLimit)
        $display(
            "FAIL cycle %0d time %0t: port output moved between edges, ready AW %0d->%0d W %0d->%0d AR %0d->%0d, valid B %0d->%0d R %0d->%0d",
            cycle,
            $time,
            rsp_before.aw_ready,
            rsp.aw_ready,
            rsp_before.w_ready,
            rsp.w_ready,
            rsp_before.ar_ready,
            rsp.ar_ready,
            rsp_before.b_valid,
            rsp.b_valid,
            rsp_before.r_valid,
            rsp.r_valid
        );
      moved_cycles++;
      moved_cycle = cycle;
      errors++;
    end
    rsp_before = rsp;
  end

  // ===========================================================================
  // AXI4-Lite master
  // ===========================================================================

  // The two bus tasks stay out of line, because Verilator inlines a task at
  // every call and the C++ of this testbench took minutes to compile.
  // Each access ends with an idle cycle. Verilator committed the drop of RREADY
  // after the raise by the next read when both fell in one time step, which
  // left a response untaken and hung the bus.
  // Address handshakes are taken from the monitor, which samples at the edge,
  // because a ready may fall straight after the edge that took the address.
  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    /* verilator no_inline_task */
    req.aw_valid <= 1'b1;
    req.aw_addr  <= addr;
    req.w_valid  <= 1'b1;
    req.w_data   <= data;
    req.w_strb   <= strb;
    req.b_ready  <= 1'b1;
    fork
      begin
        do tick(); while (!aw_fire);
        req.aw_valid <= 1'b0;
      end
      begin
        do tick(); while (!w_fire);
        req.w_valid <= 1'b0;
      end
    join
    while (!rsp.b_valid) tick();
    resp = rsp.b_resp;
    tick();
    req.b_ready <= 1'b0;
    tick();
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    /* verilator no_inline_task */
    req.ar_valid <= 1'b1;
    req.ar_addr  <= addr;
    req.r_ready  <= 1'b1;
    do tick(); while (!ar_fire);
    req.ar_valid <= 1'b0;
    while (!rsp.r_valid) tick();
    data = rsp.r_data;
    resp = rsp.r_resp;
    tick();
    req.r_ready <= 1'b0;
    tick();
  endtask

  function automatic logic [11:0] cell_reg(input int c, input logic [31:0] offset);
    return 12'(CellBase + 32'(c) * CellStride + offset);
  endfunction

  task automatic check(input string name, input logic condition);
    if (!condition) begin
      $display("FAIL %s", name);
      errors++;
    end
  endtask

  task automatic write_expect(input string name, input logic [11:0] addr, input logic [31:0] data,
                              input logic [1:0] expected);
    logic [1:0] resp;
    axil_write(addr, data, 4'hF, resp);
    check($sformatf("%s: write 0x%03x resp %0d, expected %0d", name, addr, resp, expected),
          resp == expected);
  endtask

  task automatic read_expect(input string name, input logic [11:0] addr, input logic [31:0] data,
                             input logic [1:0] expected);
    logic [31:0] value;
    logic [ 1:0] resp;
    axil_read(addr, value, resp);
    check($sformatf(
          "%s: read 0x%03x = 0x%08x resp %0d, expected 0x%08x resp %0d",
          name,
          addr,
          value,
          resp,
          data,
          expected
          ), value == data && resp == expected);
  endtask

  task automatic write_strobe_expect(input string name, input logic [11:0] addr,
                                     input logic [31:0] data, input logic [3:0] strb,
                                     input logic [1:0] expected);
    logic [1:0] resp;
    axil_write(addr, data, strb, resp);
    check($sformatf(
          "%s: write 0x%03x data 0x%08x strobe %04b resp %0d, expected %0d",
          name,
          addr,
          data,
          strb,
          resp,
          expected
          ), resp == expected);
  endtask

  task automatic read_register(input logic [11:0] addr, output logic [31:0] value);
    logic [1:0] resp;
    axil_read(addr, value, resp);
    check($sformatf("read 0x%03x resp %0d, expected 0", addr, resp), resp == AxiRespOkay);
  endtask

  task automatic wait_state(input int c, input mzd_cell_state_e state);
    int cycles = 0;
    while (cell_state[c] != state && cycles < 1000) begin
      tick();
      cycles++;
    end
  endtask

  // ===========================================================================
  // Overlapping traffic
  // ===========================================================================

  localparam int unsigned TrafficCycles = 20000;

  write_op_t write_ops[$];
  logic [11:0] read_ops[$];

  // Each channel offers its next access after a random gap, whether or not the
  // previous response has transferred. With reads_wait, reads start once a
  // write response has been seen. With joint, B and R are released in one
  // cycle while both channels still owe a response.
  task automatic run_traffic(input int gap_max, input int hold_min, input int hold_max,
                             input int early_percent, input logic reads_wait, input logic joint);
    int   aw_next = 0;
    int   w_next = 0;
    int   ar_next = 0;
    int   b_count = 0;
    int   r_count = 0;
    int   aw_gap = 0;
    int   w_gap = 0;
    int   ar_gap = 0;
    int   b_hold = -1;
    int   r_hold = -1;
    int   pair_hold = -1;
    logic aw_on = 1'b0;
    logic w_on = 1'b0;
    logic ar_on = 1'b0;
    logic b_on = 1'b0;
    logic r_on = 1'b0;
    logic b_seen = !reads_wait;
    logic pair_left;
    int   cycles = 0;

    while ((b_count < write_ops.size() || r_count < read_ops.size()) && cycles < TrafficCycles)
    begin

      // handshakes of the last edge
      if (aw_fire && aw_on) begin
        aw_on = 1'b0;
        aw_next++;
        aw_gap = $urandom_range(gap_max);
      end
      if (w_fire && w_on) begin
        w_on = 1'b0;
        w_next++;
        w_gap = $urandom_range(gap_max);
      end
      if (ar_fire && ar_on) begin
        ar_on = 1'b0;
        ar_next++;
        ar_gap = $urandom_range(gap_max);
      end
      if (b_fire) begin
        b_count++;
        b_on   = 1'b0;
        b_hold = -1;
      end
      if (r_fire) begin
        r_count++;
        r_on   = 1'b0;
        r_hold = -1;
      end

      // new requests
      if (!aw_on && aw_next < write_ops.size()) begin
        if (aw_gap == 0) aw_on = 1'b1;
        else aw_gap--;
      end
      if (!w_on && w_next < write_ops.size()) begin
        if (w_gap == 0) w_on = 1'b1;
        else w_gap--;
      end
      if (rsp.b_valid) b_seen = 1'b1;
      if (!ar_on && ar_next < read_ops.size() && b_seen) begin
        if (ar_gap == 0) ar_on = 1'b1;
        else ar_gap--;
      end

      // response readies
      pair_left = joint && b_count < write_ops.size() && r_count < read_ops.size();
      if (pair_left) begin
        if (rsp.b_valid && rsp.r_valid && !b_on && !r_on) begin
          if (pair_hold < 0) pair_hold = $urandom_range(hold_max, hold_min);
          if (pair_hold == 0) begin
            b_on = 1'b1;
            r_on = 1'b1;
            pair_hold = -1;
          end else pair_hold--;
        end
      end else begin
        if (rsp.b_valid && !b_on) begin
          if (b_hold < 0) b_hold = $urandom_range(hold_max, hold_min);
          if (b_hold == 0) b_on = 1'b1;
          else b_hold--;
        end else if (!rsp.b_valid && $urandom_range(99) < early_percent) b_on = 1'b1;
        if (rsp.r_valid && !r_on) begin
          if (r_hold < 0) r_hold = $urandom_range(hold_max, hold_min);
          if (r_hold == 0) r_on = 1'b1;
          else r_hold--;
        end else if (!rsp.r_valid && $urandom_range(99) < early_percent) r_on = 1'b1;
      end

      req.aw_valid <= aw_on;
      req.w_valid  <= w_on;
      req.ar_valid <= ar_on;
      req.b_ready  <= b_on;
      req.r_ready  <= r_on;
      if (aw_next < write_ops.size()) req.aw_addr <= write_ops[aw_next].addr;
      if (w_next < write_ops.size()) begin
        req.w_data <= write_ops[w_next].data;
        req.w_strb <= write_ops[w_next].strb;
      end
      if (ar_next < read_ops.size()) req.ar_addr <= read_ops[ar_next];
      tick();
      cycles++;
    end

    req.aw_valid <= 1'b0;
    req.w_valid  <= 1'b0;
    req.ar_valid <= 1'b0;
    req.b_ready  <= 1'b0;
    req.r_ready  <= 1'b0;
    tick();
    check($sformatf(
          "traffic ended: %0d of %0d write responses, %0d of %0d read responses",
          b_count,
          write_ops.size(),
          r_count,
          read_ops.size()
          ), b_count == write_ops.size() && r_count == read_ops.size());
    check($sformatf(
          "traffic ended with %0d write and %0d read results owed",
          b_expected.size(),
          r_expected.size()
          ), b_expected.size() == 0 && r_expected.size() == 0);
  endtask

  // model values from the block, with the bus idle
  task automatic model_load(input int c);
    logic [31:0] value;
    model_address = '{
        RegPivotFloor[11:0],
        RegIrqEnable[11:0],
        cell_reg(c, CellMod),
        cell_reg(c, CellK),
        cell_reg(c, CellOrder),
        cell_reg(c, CellClip),
        cell_reg(c, CellWeight),
        RegId[11:0],
        12'h018
    };
    model_on = 1'b0;
    for (int slot = 0; slot < SlotId; slot++) begin
      read_register(model_address[slot], value);
      model_value[slot] = value;
    end
    model_on = 1'b1;
  endtask

  function automatic write_op_t random_write(input int slot);
    write_op_t op;
    op.addr = model_address[slot] | 12'($urandom_range(3));
    op.data = $urandom();
    if ($urandom_range(1) == 1) begin
      if (slot == SlotK) op.data[5:0] = 6'($urandom_range(Cfg.k_max, 1));
      if (slot == SlotWeight) op.data[2:0] = 3'($urandom_range(WeightMax, WeightMin));
    end
    op.strb = ($urandom_range(1) == 1) ? 4'hF : 4'($urandom());
    return op;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Release 1.0 in the ID fields, from the header and as written in the map
  task automatic test_version();
    logic [31:0] value;
    logic [ 1:0] resp;
    axil_read(RegId, value, resp);
    check($sformatf("id mark: 0x%04x, expected 0x4d5a", value[31:16]),
          value[31:16] == 16'h4D5A && value[31:16] == IdMark[15:0]);
    check($sformatf("id major: %0d, expected 1", value[15:8]),
          value[15:8] == 8'd1 && value[15:8] == IdMajor[7:0] && IdMajor == VersionMajor);
    check($sformatf("id minor: %0d, expected 0", value[7:0]),
          value[7:0] == 8'd0 && value[7:0] == IdMinor[7:0] && IdMinor == VersionMinor);
  endtask

  task automatic test_reset_values();
    int errors_before = errors;
    read_expect("id", RegId, IdValue, AxiRespOkay);
    test_version();
    read_expect("build", RegBuild, {
                8'(Cfg.num_engines), 8'(Cfg.k_max), 8'(Cfg.nr_max), 8'(Cfg.num_cells)},
                AxiRespOkay);
    read_expect("pivot floor", RegPivotFloor, PivotFloorReset, AxiRespOkay);
    for (int c = 0; c < NumCells; c++) begin
      read_expect("k reset", cell_reg(c, CellK), 32'(Cfg.k_max), AxiRespOkay);
      read_expect("weight reset", cell_reg(c, CellWeight), WeightReset, AxiRespOkay);
      read_expect("clip reset", cell_reg(c, CellClip), ClipReset, AxiRespOkay);
      read_expect("mod reset", cell_reg(c, CellMod), 32'd0, AxiRespOkay);
      read_expect("state reset", cell_reg(c, CellState), 32'd0, AxiRespOkay);
    end
    if (errors == errors_before) $display("PASS reset_values");
  endtask

  task automatic test_ranges();
    int errors_before = errors;
    write_expect("k zero", cell_reg(1, CellK), 32'd0, AxiRespSlverr);
    write_expect("k above max", cell_reg(1, CellK), 32'(Cfg.k_max + 1), AxiRespSlverr);
    write_expect("k ok", cell_reg(1, CellK), 32'd5, AxiRespOkay);
    read_expect("k kept", cell_reg(1, CellK), 32'd5, AxiRespOkay);
    check("k on cfg", cell_cfg[1].k == 6'd5);
    write_expect("weight zero", cell_reg(1, CellWeight), 32'd0, AxiRespSlverr);
    write_expect("weight five", cell_reg(1, CellWeight), 32'd5, AxiRespSlverr);
    write_expect("weight four", cell_reg(1, CellWeight), 32'd4, AxiRespOkay);
    check("weight on cfg", cell_cfg[1].weight == 3'd4);
    write_expect("ring beyond memory", cell_reg(1, CellInRing), {16'd100, 16'd1000}, AxiRespSlverr);
    write_expect("read-only id", RegId, 32'd0, AxiRespSlverr);
    write_expect("read-only state", cell_reg(0, CellState), 32'd1, AxiRespSlverr);
    read_expect("unmapped global", 12'h018, 32'd0, AxiRespSlverr);
    read_expect("unmapped cell offset", cell_reg(0, 12'h34), 32'd0, AxiRespSlverr);
    read_expect("beyond last cell", 12'h100 + 12'(NumCells) * 12'h40, 32'd0, AxiRespSlverr);
    if (errors == errors_before) $display("PASS ranges");
  endtask

  task automatic test_strobes();
    logic [1:0] resp;
    int errors_before = errors;
    write_expect("floor", RegPivotFloor, 32'h1122_3344, AxiRespOkay);
    axil_write(RegPivotFloor, 32'hAABB_CCDD, 4'b0100, resp);
    read_expect("floor strobed", RegPivotFloor, 32'h11BB_3344, AxiRespOkay);
    check("floor on port", pivot_floor == 32'h11BB_3344);
    axil_write(cell_reg(2, CellInRing), {16'd32, 16'd64}, 4'b0011, resp);
    read_expect("ring base only", cell_reg(2, CellInRing), 32'd64, AxiRespOkay);
    if (errors == errors_before) $display("PASS strobes");
  endtask

  task automatic test_enable_checks();
    int errors_before = errors;
    write_expect("in ring c0", cell_reg(0, CellInRing), {16'd256, 16'd0}, AxiRespOkay);
    write_expect("out ring c0", cell_reg(0, CellOutRing), {16'd128, 16'd0}, AxiRespOkay);
    write_expect("enable c0", cell_reg(0, CellCtrl), 32'd1, AxiRespOkay);
    wait_state(0, CellActive);
    read_expect("c0 active", cell_reg(0, CellState), 32'd1, AxiRespOkay);
    read_expect("c0 ctrl", cell_reg(0, CellCtrl), 32'd1, AxiRespOkay);
    write_expect("ring write while enabled", cell_reg(0, CellInRing), {16'd64, 16'd0},
                 AxiRespSlverr);
    write_expect("dcredit write while enabled", cell_reg(0, CellDcredit), 32'd9, AxiRespSlverr);

    // overlap with cell 0
    write_expect("in ring c3 overlap", cell_reg(3, CellInRing), {16'd64, 16'd200}, AxiRespOkay);
    write_expect("out ring c3", cell_reg(3, CellOutRing), {16'd64, 16'd512}, AxiRespOkay);
    write_expect("enable c3 overlap", cell_reg(3, CellCtrl), 32'd1, AxiRespSlverr);
    read_expect("c3 still disabled", cell_reg(3, CellState), 32'd0, AxiRespOkay);

    // too small
    write_expect("in ring c3 small", cell_reg(3, CellInRing), {16'd12, 16'd300}, AxiRespOkay);
    write_expect("enable c3 small", cell_reg(3, CellCtrl), 32'd1, AxiRespSlverr);
    write_expect("out ring c3 small", cell_reg(3, CellOutRing), {16'd2, 16'd512}, AxiRespOkay);
    write_expect("in ring c3 fits", cell_reg(3, CellInRing), {16'd13, 16'd300}, AxiRespOkay);
    write_expect("enable c3 out small", cell_reg(3, CellCtrl), 32'd1, AxiRespSlverr);
    write_expect("out ring c3 fits", cell_reg(3, CellOutRing), {16'd3, 16'd512}, AxiRespOkay);
    write_expect("enable c3", cell_reg(3, CellCtrl), 32'd1, AxiRespOkay);
    wait_state(3, CellActive);

    // disable starts a flush, the cell counts as enabled until it is DISABLED
    write_expect("disable c0", cell_reg(0, CellCtrl), 32'd0, AxiRespOkay);
    check("c0 flushing", cell_state[0] == CellFlushing);
    read_expect("c0 ctrl flushing", cell_reg(0, CellCtrl), 32'd2, AxiRespOkay);
    write_expect("enable while flushing", cell_reg(0, CellCtrl), 32'd1, AxiRespSlverr);
    check("c0 still flushing", cell_state[0] == CellFlushing);
    write_expect("in ring c5 over c0", cell_reg(5, CellInRing), {16'd32, 16'd0}, AxiRespOkay);
    write_expect("out ring c5", cell_reg(5, CellOutRing), {16'd16, 16'd900}, AxiRespOkay);
    write_expect("enable c5 over flushing c0", cell_reg(5, CellCtrl), 32'd1, AxiRespSlverr);
    wait_state(0, CellDisabled);
    write_expect("enable c5 after flush", cell_reg(5, CellCtrl), 32'd1, AxiRespOkay);
    write_expect("dcredit load", cell_reg(0, CellDcredit), 32'd77, AxiRespOkay);
    read_expect("dcredit loaded", cell_reg(0, CellDcredit), 32'd77, AxiRespOkay);

    // explicit flush
    write_expect("flush c3", cell_reg(3, CellCtrl), 32'd3, AxiRespOkay);
    check("c3 flushing", cell_state[3] == CellFlushing);
    wait_state(3, CellDisabled);
    if (errors == errors_before) $display("PASS enable_checks");
  endtask

  task automatic pulse_events(input int c);
    tick();
    ev_overrun[c] <= 1'b1;
    ev_pivot[c]   <= 1'b1;
    ev_served[c]  <= 1'b1;
    tick();
    ev_overrun[c] <= 1'b0;
    ev_pivot[c] <= 1'b0;
    ev_served[c] <= 1'b0;
    ev_global_drop <= 1'b1;
    tick();
    ev_global_drop <= 1'b0;
    tick();
  endtask

  task automatic test_status_and_irq();
    int errors_before = errors;
    pulse_events(6);
    read_expect("status set", cell_reg(6, CellStatus), 32'b01001, AxiRespOkay);
    read_expect("served", cell_reg(6, CellServed), 32'd1, AxiRespOkay);
    read_expect("errors", cell_reg(6, CellErrors), 32'd3, AxiRespOkay);
    read_expect("irq status", RegIrqStatus, 32'h140, AxiRespOkay);
    check("no irq while masked", !irq);
    write_expect("irq enable", RegIrqEnable, 32'h40, AxiRespOkay);
    repeat (2) tick();
    check("irq raised", irq);
    write_expect("status clear one bit", cell_reg(6, CellStatus), 32'b00001, AxiRespOkay);
    read_expect("status partly cleared", cell_reg(6, CellStatus), 32'b01000, AxiRespOkay);
    write_expect("status clear", cell_reg(6, CellStatus), 32'b01000, AxiRespOkay);
    repeat (2) tick();
    check("irq dropped", !irq);
    read_expect("global drop", RegGlobalStatus, 32'd1, AxiRespOkay);
    write_expect("global drop clear", RegGlobalStatus, 32'd1, AxiRespOkay);
    read_expect("global drop cleared", RegGlobalStatus, 32'd0, AxiRespOkay);
    if (errors == errors_before) $display("PASS status_and_irq");
  endtask

  // a read issued in the same cycle as a write sees the written value
  task automatic test_write_then_read();
    int unsigned reads_before = r_taken;
    int errors_before = errors;
    req.aw_valid <= 1'b1;
    req.aw_addr  <= cell_reg(4, CellClip);
    req.w_valid  <= 1'b1;
    req.w_data   <= 32'd40;
    req.w_strb   <= 4'hF;
    req.b_ready  <= 1'b1;
    req.ar_valid <= 1'b1;
    req.ar_addr  <= cell_reg(4, CellClip);
    req.r_ready  <= 1'b1;
    fork
      begin
        do tick(); while (!aw_fire);
        req.aw_valid <= 1'b0;
      end
      begin
        do tick(); while (!w_fire);
        req.w_valid <= 1'b0;
      end
      begin
        do tick(); while (!ar_fire);
        req.ar_valid <= 1'b0;
      end
    join
    while (r_taken == reads_before || b_taken != writes_accepted) tick();
    check($sformatf("write before read: read 0x%0x resp %0d", last_read.data, last_read.resp),
          last_read.data == 32'd40 && last_read.resp == AxiRespOkay);
    req.r_ready <= 1'b0;
    req.b_ready <= 1'b0;
    tick();
    if (errors == errors_before) $display("PASS write_then_read");
  endtask

  // ===========================================================================
  // Register map checks
  // ===========================================================================

  // header values against the register tables
  task automatic test_header_values();
    int errors_before = errors;
    check("header global offsets",
          RegId == 32'h000 && RegBuild == 32'h004 &&
          RegPivotFloor == 32'h008 && RegIrqEnable == 32'h00C && RegIrqStatus == 32'h010 &&
          RegGlobalStatus == 32'h014);
    check("header cell base and stride", CellBase == 32'h100 && CellStride == 32'h040);
    check("header cell offsets",
          CellCtrl == 32'h00 && CellState == 32'h04 && CellMod == 32'h08 &&
          CellK == 32'h0C && CellOrder == 32'h10 && CellClip == 32'h14 && CellWeight == 32'h18 &&
          CellInRing == 32'h1C && CellOutRing == 32'h20 && CellDcredit == 32'h24 &&
          CellStatus == 32'h28 && CellServed == 32'h2C && CellErrors == 32'h30);
    check("header id", IdValue == 32'h4D5A_0100 && IdMarkValue == 32'h4D5A);
    check("header build fields",
          BuildCells == 32'd8 && BuildNrMax == 32'd16 &&
          BuildKMax == 32'd16 && BuildEngines == 32'd2);
    check("header irq bits",
          IrqCell3 == 32'h008 && IrqGlobal == 32'h100 && IrqMask == 32'h1FF &&
          StatusGlobalDrop == 32'h1);
    check("header ctrl bits", CtrlEnable == 32'h1 && CtrlFlush == 32'h2);
    check("header states",
          StateDisabled == 32'd0 && StateActive == 32'd1 &&
          StateFaulted == 32'd2 && StateFlushing == 32'd3);
    check("header modulations",
          ModQpsk == 32'd0 && ModQam16 == 32'd1 && ModQam64 == 32'd2 && ModQam256 == 32'd3);
    check("header k and clip", KMin == 32'd1 && KMask == 32'h3F && ClipMask == 32'h7F);
    check("header weight", WeightMin == 32'd1 && WeightMax == 32'd4);
    check("header order", OrderComplex == 32'h1);
    check("header ring fields",
          InRingExample == 32'h0100_0000 && RingTop == 32'h0400_03FF &&
          RingBaseAll == 32'h3FF && RingSizeAll == 32'h7FF && RingBeats == 32'd1024);
    check("header ring minimums",
          InRingMin16 == 32'd13 && InRingMin4 == 32'd6 && OutRingMin == 32'd3);
    check("header dcredit", DcreditMax == 32'hFFFF);
    check("header status bits",
          StatusOverrun == 32'h01 && StatusDrop == 32'h02 &&
          StatusFormat == 32'h04 && StatusPivot == 32'h08 && StatusPerm == 32'h10 &&
          StatusDcreditOvf == 32'h20 && StatusMask == 32'h3F);
    check("header resets",
          PivotFloorReset == 32'h100 && ClipReset == 32'd12 &&
          WeightReset == 32'd1 && KResetDefault == 32'd16);
    if (errors == errors_before) $display("PASS header_values");
  endtask

  // every register of every cell straight after reset
  task automatic test_reset_every_register();
    int errors_before = errors;
    read_expect("build default", RegBuild, 32'h0210_1008, AxiRespOkay);
    read_expect("irq enable reset", RegIrqEnable, 32'd0, AxiRespOkay);
    read_expect("irq status reset", RegIrqStatus, 32'd0, AxiRespOkay);
    read_expect("global status reset", RegGlobalStatus, 32'd0, AxiRespOkay);
    check("pivot floor port reset", pivot_floor == PivotFloorReset);
    check("irq low after reset", !irq);
    for (int c = 0; c < NumCells; c++) begin
      read_expect("ctrl reset", cell_reg(c, CellCtrl), 32'd0, AxiRespOkay);
      read_expect("order reset", cell_reg(c, CellOrder), 32'd0, AxiRespOkay);
      read_expect("in ring reset", cell_reg(c, CellInRing), 32'd0, AxiRespOkay);
      read_expect("out ring reset", cell_reg(c, CellOutRing), 32'd0, AxiRespOkay);
      read_expect("dcredit reset", cell_reg(c, CellDcredit), 32'd0, AxiRespOkay);
      read_expect("status reset", cell_reg(c, CellStatus), 32'd0, AxiRespOkay);
      read_expect("served reset", cell_reg(c, CellServed), 32'd0, AxiRespOkay);
      read_expect("errors reset", cell_reg(c, CellErrors), 32'd0, AxiRespOkay);
      check($sformatf("cell %0d config port reset", c),
            cell_cfg[c].k == KW'(Cfg.k_max) && cell_cfg[c].clip == LlrW'(ClipReset) &&
            cell_cfg[c].weight == 3'(WeightReset) && cell_cfg[c].bits_axis_m1 == '0 &&
            !cell_cfg[c].order_complex && cell_cfg[c].in_base == '0 && cell_cfg[c].in_size == '0 &&
            cell_cfg[c].out_base == '0 && cell_cfg[c].out_size == '0);
    end
    check("no control pulse after reset", ctl_pulses == 0);
    if (errors == errors_before) $display("PASS reset_every_register");
  endtask

  // RW fields take all ones, and bits outside them read 0
  task automatic test_field_masks();
    int errors_before = errors;
    int pulses;
    write_expect("floor all ones", RegPivotFloor, 32'hFFFF_FFFF, AxiRespOkay);
    read_expect("floor all ones", RegPivotFloor, 32'hFFFF_FFFF, AxiRespOkay);
    check("floor all ones on port", pivot_floor == 32'hFFFF_FFFF);
    write_expect("floor back", RegPivotFloor, PivotFloorReset, AxiRespOkay);
    write_expect("irq enable all ones", RegIrqEnable, 32'hFFFF_FFFF, AxiRespOkay);
    read_expect("irq enable mask", RegIrqEnable, 32'h1FF, AxiRespOkay);
    write_expect("irq enable off", RegIrqEnable, 32'd0, AxiRespOkay);

    write_expect("mod all ones", cell_reg(2, CellMod), 32'hFFFF_FFFF, AxiRespOkay);
    read_expect("mod mask", cell_reg(2, CellMod), 32'h3, AxiRespOkay);
    check("mod on cfg", cell_cfg[2].bits_axis_m1 == 2'd3);
    write_expect("order all ones", cell_reg(2, CellOrder), 32'hFFFF_FFFF, AxiRespOkay);
    read_expect("order mask", cell_reg(2, CellOrder), 32'h1, AxiRespOkay);
    check("order on cfg", cell_cfg[2].order_complex);
    write_expect("clip all ones", cell_reg(2, CellClip), 32'hFFFF_FFFF, AxiRespOkay);
    read_expect("clip mask", cell_reg(2, CellClip), 32'h7F, AxiRespOkay);
    check("clip on cfg", cell_cfg[2].clip == LlrW'(8'h7F));
    write_expect("k outside bits", cell_reg(2, CellK), 32'hFFFF_FFC0 | 32'(Cfg.k_max), AxiRespOkay);
    read_expect("k mask", cell_reg(2, CellK), 32'(Cfg.k_max), AxiRespOkay);
    write_expect("weight outside bits", cell_reg(2, CellWeight), 32'hFFFF_FFF8 | WeightMax,
                 AxiRespOkay);
    read_expect("weight mask", cell_reg(2, CellWeight), WeightMax, AxiRespOkay);

    // ring fields one at a time, so that neither ring leaves the memory
    write_expect("in ring size field", cell_reg(2, CellInRing), 32'hFC00_FC00 | 32'h0400_0000,
                 AxiRespOkay);
    read_expect("in ring size mask", cell_reg(2, CellInRing), 32'h0400_0000, AxiRespOkay);
    check("in ring size on cfg", cell_cfg[2].in_size == 11'd1024 && cell_cfg[2].in_base == '0);
    write_expect("in ring base field", cell_reg(2, CellInRing), 32'hF800_FC00 | 32'h0001_03FF,
                 AxiRespOkay);
    read_expect("in ring base mask", cell_reg(2, CellInRing), 32'h0001_03FF, AxiRespOkay);
    check("in ring base on cfg", cell_cfg[2].in_size == 11'd1 && cell_cfg[2].in_base == 10'h3FF);
    write_expect("out ring size field", cell_reg(2, CellOutRing), 32'hFC00_FC00 | 32'h0400_0000,
                 AxiRespOkay);
    read_expect("out ring size mask", cell_reg(2, CellOutRing), 32'h0400_0000, AxiRespOkay);
    write_expect("out ring base field", cell_reg(2, CellOutRing), 32'hF800_FC00 | 32'h0001_03FF,
                 AxiRespOkay);
    read_expect("out ring base mask", cell_reg(2, CellOutRing), 32'h0001_03FF, AxiRespOkay);
    check("out ring on cfg", cell_cfg[2].out_size == 11'd1 && cell_cfg[2].out_base == 10'h3FF);

    write_expect("dcredit all ones", cell_reg(2, CellDcredit), 32'hFFFF_FFFF, AxiRespOkay);
    read_expect("dcredit mask", cell_reg(2, CellDcredit), DcreditMax, AxiRespOkay);
    write_expect("dcredit back", cell_reg(2, CellDcredit), 32'd0, AxiRespOkay);

    pulses = ctl_pulses;
    write_expect("ctrl outside bits", cell_reg(2, CellCtrl), 32'hFFFF_FFFC, AxiRespOkay);
    read_expect("ctrl outside bits", cell_reg(2, CellCtrl), 32'd0, AxiRespOkay);
    check("ctrl outside bits no pulse", ctl_pulses == pulses && cell_state[2] == CellDisabled);
    if (errors == errors_before) $display("PASS field_masks");
  endtask

  task automatic raise_event(input int kind, input int c);
    tick();
    case (kind)
      0: ev_overrun[c] <= 1'b1;
      1: ev_drop[c] <= 1'b1;
      2: ev_format[c] <= 1'b1;
      3: ev_pivot[c] <= 1'b1;
      4: ev_perm[c] <= 1'b1;
      5: ev_dcredit_ovf[c] <= 1'b1;
      default: ev_served[c] <= 1'b1;
    endcase
    tick();
    ev_overrun[c] <= 1'b0;
    ev_drop[c] <= 1'b0;
    ev_format[c] <= 1'b0;
    ev_pivot[c] <= 1'b0;
    ev_perm[c] <= 1'b0;
    ev_dcredit_ovf[c] <= 1'b0;
    ev_served[c] <= 1'b0;
    tick();
  endtask

  // refused writes leave the register, its port and the cell unchanged
  task automatic test_refused_writes_keep_value();
    int errors_before = errors;
    int pulses = ctl_pulses;
    read_expect("k before refusal", cell_reg(1, CellK), 32'd5, AxiRespOkay);
    write_expect("k zero", cell_reg(1, CellK), 32'd0, AxiRespSlverr);
    read_expect("k kept after zero", cell_reg(1, CellK), 32'd5, AxiRespOkay);
    write_expect("k above max", cell_reg(1, CellK), 32'(Cfg.k_max + 1), AxiRespSlverr);
    write_expect("k field max", cell_reg(1, CellK), KMask, AxiRespSlverr);
    read_expect("k kept after above max", cell_reg(1, CellK), 32'd5, AxiRespOkay);
    check("k kept on cfg", cell_cfg[1].k == 6'd5);
    write_expect("weight zero", cell_reg(1, CellWeight), 32'd0, AxiRespSlverr);
    write_expect("weight five", cell_reg(1, CellWeight), 32'd5, AxiRespSlverr);
    write_expect("weight seven", cell_reg(1, CellWeight), 32'd7, AxiRespSlverr);
    read_expect("weight kept", cell_reg(1, CellWeight), 32'd4, AxiRespOkay);
    check("weight kept on cfg", cell_cfg[1].weight == 3'd4);

    // read-only registers, with counters away from their reset value
    raise_event(1, 7);
    raise_event(6, 7);
    raise_event(6, 7);
    write_expect("read-only id all ones", RegId, 32'hFFFF_FFFF, AxiRespSlverr);
    read_expect("id kept", RegId, IdValue, AxiRespOkay);
    write_expect("read-only build", RegBuild, 32'd0, AxiRespSlverr);
    read_expect("build kept", RegBuild, 32'h0210_1008, AxiRespOkay);
    write_expect("read-only irq status", RegIrqStatus, 32'hFFFF_FFFF, AxiRespSlverr);
    write_expect("read-only irq status zero", RegIrqStatus, 32'd0, AxiRespSlverr);
    read_expect("irq status kept", RegIrqStatus, 32'h80, AxiRespOkay);
    read_expect("irq enable untouched", RegIrqEnable, 32'd0, AxiRespOkay);
    write_expect("read-only state active", cell_reg(5, CellState), 32'd0, AxiRespSlverr);
    read_expect("state kept", cell_reg(5, CellState), 32'd1, AxiRespOkay);
    write_expect("read-only served", cell_reg(7, CellServed), 32'd0, AxiRespSlverr);
    read_expect("served kept", cell_reg(7, CellServed), 32'd2, AxiRespOkay);
    write_expect("read-only errors", cell_reg(7, CellErrors), 32'd0, AxiRespSlverr);
    read_expect("errors kept", cell_reg(7, CellErrors), 32'd1, AxiRespOkay);
    check("refused writes no pulse", ctl_pulses == pulses && cell_state[5] == CellActive);
    write_expect("status clear c7", cell_reg(7, CellStatus), StatusMask, AxiRespOkay);
    if (errors == errors_before) $display("PASS refused_writes_keep_value");
  endtask

  // each event sets its own STATUS bit and counts as section 9 gives
  task automatic test_event_counts();
    logic [31:0] status_bits[6] = '{
        StatusOverrun,
        StatusDrop,
        StatusFormat,
        StatusPivot,
        StatusPerm,
        StatusDcreditOvf
    };
    int error_steps[6] = '{2, 1, 1, 1, 1, 0};
    logic [31:0] start_count;
    logic [31:0] end_count;
    int errors_before = errors;
    for (int kind = 0; kind < 6; kind++) begin
      read_register(cell_reg(4, CellErrors), start_count);
      raise_event(kind, 4);
      read_expect($sformatf("event %0d status", kind), cell_reg(4, CellStatus), status_bits[kind],
                  AxiRespOkay);
      read_register(cell_reg(4, CellErrors), end_count);
      check($sformatf(
            "event %0d errors step %0d, expected %0d",
            kind,
            end_count - start_count,
            error_steps[kind]
            ), end_count - start_count == 32'(error_steps[kind]));
      read_expect($sformatf("event %0d irq status", kind), RegIrqStatus, 32'h10, AxiRespOkay);
      write_expect($sformatf("event %0d clear", kind), cell_reg(4, CellStatus), status_bits[kind],
                   AxiRespOkay);
      read_expect($sformatf("event %0d cleared", kind), cell_reg(4, CellStatus), 32'd0,
                  AxiRespOkay);
      read_expect($sformatf("event %0d irq status cleared", kind), RegIrqStatus, 32'd0,
                  AxiRespOkay);
    end

    // all six in one cycle
    read_register(cell_reg(4, CellErrors), start_count);
    tick();
    ev_overrun[4] <= 1'b1;
    ev_drop[4] <= 1'b1;
    ev_format[4] <= 1'b1;
    ev_pivot[4] <= 1'b1;
    ev_perm[4] <= 1'b1;
    ev_dcredit_ovf[4] <= 1'b1;
    tick();
    ev_overrun[4] <= 1'b0;
    ev_drop[4] <= 1'b0;
    ev_format[4] <= 1'b0;
    ev_pivot[4] <= 1'b0;
    ev_perm[4] <= 1'b0;
    ev_dcredit_ovf[4] <= 1'b0;
    tick();
    read_expect("all events status", cell_reg(4, CellStatus), StatusMask, AxiRespOkay);
    read_register(cell_reg(4, CellErrors), end_count);
    check($sformatf("all events errors step %0d, expected 6", end_count - start_count),
          end_count - start_count == 32'd6);

    // served vectors, back to back
    read_register(cell_reg(4, CellServed), start_count);
    tick();
    ev_served[4] <= 1'b1;
    repeat (5) tick();
    ev_served[4] <= 1'b0;
    tick();
    read_register(cell_reg(4, CellServed), end_count);
    check($sformatf("served step %0d, expected 5", end_count - start_count),
          end_count - start_count == 32'd5);

    // interrupt from a cell bit and from the global bit
    write_expect("irq enable c3 only", RegIrqEnable, IrqCell3, AxiRespOkay);
    repeat (2) tick();
    check("irq low for another cell", !irq);
    write_expect("irq enable c4", RegIrqEnable, 32'h10, AxiRespOkay);
    repeat (2) tick();
    check("irq high for c4", irq);
    write_expect("status clear c4", cell_reg(4, CellStatus), StatusMask, AxiRespOkay);
    repeat (2) tick();
    check("irq low after clear", !irq);
    write_expect("irq enable global", RegIrqEnable, IrqGlobal, AxiRespOkay);
    tick();
    ev_global_drop <= 1'b1;
    tick();
    ev_global_drop <= 1'b0;
    repeat (2) tick();
    read_expect("irq status global", RegIrqStatus, IrqGlobal, AxiRespOkay);
    check("irq high for global drop", irq);
    write_expect("global drop clear", RegGlobalStatus, StatusGlobalDrop, AxiRespOkay);
    repeat (2) tick();
    check("irq low after global clear", !irq);
    write_expect("irq enable off", RegIrqEnable, 32'd0, AxiRespOkay);
    if (errors == errors_before) $display("PASS event_counts");
  endtask

  // W1C clears only the bits written 1 in enabled bytes
  task automatic test_w1c_strobes();
    int errors_before = errors;
    for (int kind = 0; kind < 6; kind++) raise_event(kind, 7);
    read_expect("all status bits", cell_reg(7, CellStatus), StatusMask, AxiRespOkay);
    write_strobe_expect("w1c byte 0 off", cell_reg(7, CellStatus), 32'hFFFF_FFFF, 4'b1110,
                        AxiRespOkay);
    read_expect("w1c byte 0 off kept", cell_reg(7, CellStatus), StatusMask, AxiRespOkay);
    write_strobe_expect("w1c no strobe", cell_reg(7, CellStatus), 32'hFFFF_FFFF, 4'b0000,
                        AxiRespOkay);
    read_expect("w1c no strobe kept", cell_reg(7, CellStatus), StatusMask, AxiRespOkay);
    write_expect("w1c outside bits", cell_reg(7, CellStatus), 32'hFFFF_FFC0, AxiRespOkay);
    read_expect("w1c outside bits kept", cell_reg(7, CellStatus), StatusMask, AxiRespOkay);
    write_strobe_expect("w1c two bits", cell_reg(7, CellStatus), StatusOverrun | StatusFormat,
                        4'b0001, AxiRespOkay);
    read_expect("w1c two bits cleared", cell_reg(7, CellStatus),
                StatusMask & ~(StatusOverrun | StatusFormat), AxiRespOkay);
    write_expect("w1c rest", cell_reg(7, CellStatus), StatusMask, AxiRespOkay);
    read_expect("w1c all cleared", cell_reg(7, CellStatus), 32'd0, AxiRespOkay);

    tick();
    ev_global_drop <= 1'b1;
    tick();
    ev_global_drop <= 1'b0;
    tick();
    read_expect("global drop set", RegGlobalStatus, StatusGlobalDrop, AxiRespOkay);
    write_strobe_expect("global w1c byte 0 off", RegGlobalStatus, 32'hFFFF_FFFF, 4'b1110,
                        AxiRespOkay);
    write_expect("global w1c outside bits", RegGlobalStatus, 32'hFFFF_FFFE, AxiRespOkay);
    write_expect("global w1c zero", RegGlobalStatus, 32'd0, AxiRespOkay);
    read_expect("global drop kept", RegGlobalStatus, StatusGlobalDrop, AxiRespOkay);
    write_strobe_expect("global w1c", RegGlobalStatus, StatusGlobalDrop, 4'b0001, AxiRespOkay);
    read_expect("global drop cleared", RegGlobalStatus, 32'd0, AxiRespOkay);
    if (errors == errors_before) $display("PASS w1c_strobes");
  endtask

  // strobes merge bytes, and the checks see the merged value
  task automatic test_strobe_merge();
    int errors_before = errors;
    int pulses;
    write_expect("k nine", cell_reg(7, CellK), 32'd9, AxiRespOkay);
    write_strobe_expect("k upper bytes zero", cell_reg(7, CellK), 32'd0, 4'b1110, AxiRespOkay);
    write_strobe_expect("k no strobe", cell_reg(7, CellK), 32'd0, 4'b0000, AxiRespOkay);
    read_expect("k merged", cell_reg(7, CellK), 32'd9, AxiRespOkay);
    write_expect("weight three", cell_reg(7, CellWeight), 32'd3, AxiRespOkay);
    write_strobe_expect("weight byte 1 zero", cell_reg(7, CellWeight), 32'd0, 4'b0010, AxiRespOkay);
    write_strobe_expect("weight byte 1 ones", cell_reg(7, CellWeight), 32'h0000_FF00, 4'b0010,
                        AxiRespOkay);
    read_expect("weight merged", cell_reg(7, CellWeight), 32'd3, AxiRespOkay);
    write_strobe_expect("clip byte 0 only", cell_reg(7, CellClip), 32'hFFFF_FF21, 4'b0001,
                        AxiRespOkay);
    read_expect("clip merged", cell_reg(7, CellClip), 32'h21, AxiRespOkay);

    write_expect("in ring c7", cell_reg(7, CellInRing), {16'd64, 16'd128}, AxiRespOkay);
    write_strobe_expect("in ring size low byte", cell_reg(7, CellInRing), 32'h0020_0000, 4'b0100,
                        AxiRespOkay);
    read_expect("in ring size low merged", cell_reg(7, CellInRing), {16'd32, 16'd128}, AxiRespOkay);
    write_strobe_expect("in ring size high byte", cell_reg(7, CellInRing), 32'h0100_0000, 4'b1000,
                        AxiRespOkay);
    read_expect("in ring size high merged", cell_reg(7, CellInRing), {16'd288, 16'd128},
                AxiRespOkay);
    write_expect("out ring c7", cell_reg(7, CellOutRing), {16'd16, 16'd0}, AxiRespOkay);

    write_expect("dcredit c7", cell_reg(7, CellDcredit), 32'h1234, AxiRespOkay);
    write_strobe_expect("dcredit byte 1", cell_reg(7, CellDcredit), 32'h0000_5600, 4'b0010,
                        AxiRespOkay);
    read_expect("dcredit merged", cell_reg(7, CellDcredit), 32'h5634, AxiRespOkay);
    write_expect("dcredit c7 back", cell_reg(7, CellDcredit), 32'd0, AxiRespOkay);

    // CTRL acts only with byte 0 enabled
    pulses = ctl_pulses;
    write_strobe_expect("ctrl enable byte 0 off", cell_reg(7, CellCtrl), 32'hFFFF_FF01, 4'b1110,
                        AxiRespOkay);
    write_strobe_expect("ctrl enable no strobe", cell_reg(7, CellCtrl), 32'd1, 4'b0000,
                        AxiRespOkay);
    repeat (2) tick();
    check("ctrl without byte 0 no pulse", ctl_pulses == pulses && cell_state[7] == CellDisabled);
    read_expect("ctrl without byte 0", cell_reg(7, CellCtrl), 32'd0, AxiRespOkay);
    if (errors == errors_before) $display("PASS strobe_merge");
  endtask

  // CTRL writes in each state, the table of section 10.3
  task automatic test_ctrl_states();
    int errors_before = errors;
    int pulses = ctl_pulses;
    write_expect("ctrl flush on disabled", cell_reg(7, CellCtrl), CtrlFlush, AxiRespOkay);
    write_expect("ctrl zero on disabled", cell_reg(7, CellCtrl), 32'd0, AxiRespOkay);
    repeat (2) tick();
    check("disabled no change", ctl_pulses == pulses && cell_state[7] == CellDisabled);
    read_expect("ctrl disabled", cell_reg(7, CellCtrl), 32'd0, AxiRespOkay);

    write_expect("ctrl enable and flush on disabled", cell_reg(7, CellCtrl), CtrlEnable | CtrlFlush,
                 AxiRespOkay);
    wait_state(7, CellActive);
    read_expect("enabled by enable and flush", cell_reg(7, CellState), StateActive, AxiRespOkay);
    pulses = ctl_pulses;
    write_expect("ctrl enable on active", cell_reg(7, CellCtrl), CtrlEnable, AxiRespOkay);
    repeat (2) tick();
    check("active enable no change", ctl_pulses == pulses && cell_state[7] == CellActive);
    write_expect("ctrl enable and flush on active", cell_reg(7, CellCtrl), CtrlEnable | CtrlFlush,
                 AxiRespOkay);
    repeat (2) tick();
    check("active flush starts", cell_state[7] == CellFlushing);
    read_expect("ctrl flushing", cell_reg(7, CellCtrl), CtrlFlush, AxiRespOkay);

    pulses = ctl_pulses;
    write_expect("ctrl enable on flushing", cell_reg(7, CellCtrl), CtrlEnable, AxiRespSlverr);
    write_expect("ctrl zero on flushing", cell_reg(7, CellCtrl), 32'd0, AxiRespOkay);
    write_expect("ctrl flush on flushing", cell_reg(7, CellCtrl), CtrlFlush, AxiRespOkay);
    write_expect("in ring on flushing", cell_reg(7, CellInRing), {16'd16, 16'd0}, AxiRespSlverr);
    write_expect("out ring on flushing", cell_reg(7, CellOutRing), {16'd16, 16'd0}, AxiRespSlverr);
    write_expect("dcredit on flushing", cell_reg(7, CellDcredit), 32'd5, AxiRespSlverr);
    repeat (2) tick();
    check("flushing no change", ctl_pulses == pulses && cell_state[7] == CellFlushing);
    wait_state(7, CellDisabled);
    read_expect("ctrl after flush", cell_reg(7, CellCtrl), 32'd0, AxiRespOkay);
    if (errors == errors_before) $display("PASS ctrl_states");
  endtask

  // a FAULTED cell reads as enabled and refuses ring and credit writes
  task automatic test_faulted_cell();
    logic [31:0] errors_count;
    int errors_before = errors;
    int pulses;
    write_expect("enable c7", cell_reg(7, CellCtrl), CtrlEnable, AxiRespOkay);
    wait_state(7, CellActive);
    read_register(cell_reg(7, CellErrors), errors_count);
    tick();
    fault[7] <= 1'b1;
    ev_format[7] <= 1'b1;
    tick();
    fault[7] <= 1'b0;
    ev_format[7] <= 1'b0;
    tick();
    check("c7 faulted", cell_state[7] == CellFaulted);
    read_expect("state faulted", cell_reg(7, CellState), StateFaulted, AxiRespOkay);
    read_expect("ctrl faulted", cell_reg(7, CellCtrl), CtrlEnable, AxiRespOkay);
    read_expect("status format", cell_reg(7, CellStatus), StatusFormat, AxiRespOkay);
    read_expect("errors on fault", cell_reg(7, CellErrors), errors_count + 1, AxiRespOkay);

    pulses = ctl_pulses;
    write_expect("in ring while faulted", cell_reg(7, CellInRing), {16'd64, 16'd600},
                 AxiRespSlverr);
    read_expect("in ring kept", cell_reg(7, CellInRing), {16'd288, 16'd128}, AxiRespOkay);
    write_expect("out ring while faulted", cell_reg(7, CellOutRing), {16'd16, 16'd600},
                 AxiRespSlverr);
    read_expect("out ring kept", cell_reg(7, CellOutRing), {16'd16, 16'd0}, AxiRespOkay);
    write_expect("dcredit while faulted", cell_reg(7, CellDcredit), 32'd5, AxiRespSlverr);
    read_expect("dcredit kept", cell_reg(7, CellDcredit), 32'd0, AxiRespOkay);
    write_expect("ctrl enable on faulted", cell_reg(7, CellCtrl), CtrlEnable, AxiRespOkay);
    repeat (2) tick();
    check("faulted no change", ctl_pulses == pulses && cell_state[7] == CellFaulted);

    write_expect("ctrl disable on faulted", cell_reg(7, CellCtrl), 32'd0, AxiRespOkay);
    repeat (2) tick();
    check("faulted flush starts", cell_state[7] == CellFlushing);
    wait_state(7, CellDisabled);
    write_expect("status clear c7", cell_reg(7, CellStatus), StatusMask, AxiRespOkay);
    if (errors == errors_before) $display("PASS faulted_cell");
  endtask

  // ring checks at enable, against every cell that is not DISABLED
  task automatic test_ring_checks();
    int errors_before = errors;
    write_expect("out ring while active", cell_reg(5, CellOutRing), {16'd16, 16'd600},
                 AxiRespSlverr);
    read_expect("out ring kept", cell_reg(5, CellOutRing), {16'd16, 16'd900}, AxiRespOkay);
    read_expect("in ring kept", cell_reg(5, CellInRing), {16'd32, 16'd0}, AxiRespOkay);

    // a ring that leaves the memory is refused when it is written
    write_expect("in ring past memory", cell_reg(1, CellInRing), {16'd100, 16'd1000},
                 AxiRespSlverr);
    write_expect("out ring c1", cell_reg(1, CellOutRing), {16'd16, 16'd500}, AxiRespOkay);
    write_expect("enable in ring past memory", cell_reg(1, CellCtrl), CtrlEnable, AxiRespSlverr);
    read_expect("c1 disabled", cell_reg(1, CellState), StateDisabled, AxiRespOkay);
    write_expect("in ring to the last beat", cell_reg(1, CellInRing), {16'd13, 16'd1011},
                 AxiRespOkay);
    write_expect("out ring too small", cell_reg(1, CellOutRing), {16'd2, 16'd600}, AxiRespOkay);
    write_expect("out ring past memory", cell_reg(1, CellOutRing), {16'd3, 16'd1022},
                 AxiRespSlverr);
    write_expect("enable out ring past memory", cell_reg(1, CellCtrl), CtrlEnable, AxiRespSlverr);
    write_expect("out ring over c5", cell_reg(1, CellOutRing), {16'd16, 16'd910}, AxiRespOkay);
    write_expect("enable out ring over c5", cell_reg(1, CellCtrl), CtrlEnable, AxiRespSlverr);
    read_expect("c1 still disabled", cell_reg(1, CellState), StateDisabled, AxiRespOkay);
    write_expect("out ring to the last beat", cell_reg(1, CellOutRing), {16'd3, 16'd1021},
                 AxiRespOkay);
    write_expect("enable rings to the last beat", cell_reg(1, CellCtrl), CtrlEnable, AxiRespOkay);
    wait_state(1, CellActive);
    write_expect("flush c1", cell_reg(1, CellCtrl), 32'd0, AxiRespOkay);
    wait_state(1, CellDisabled);

    // rings next to those of cell 5
    write_expect("in ring after c5", cell_reg(1, CellInRing), {16'd32, 16'd32}, AxiRespOkay);
    write_expect("out ring after c5", cell_reg(1, CellOutRing), {16'd16, 16'd916}, AxiRespOkay);
    write_expect("enable next to c5", cell_reg(1, CellCtrl), CtrlEnable, AxiRespOkay);
    wait_state(1, CellActive);
    write_expect("flush c1 again", cell_reg(1, CellCtrl), CtrlFlush, AxiRespOkay);
    wait_state(1, CellDisabled);
    if (errors == errors_before) $display("PASS ring_checks");
  endtask

  // DCREDIT reads the live count
  task automatic test_dcredit_live();
    int errors_before = errors;
    write_expect("dcredit c4", cell_reg(4, CellDcredit), 32'd100, AxiRespOkay);
    tick();
    credit_beats[4] <= 16'd7;
    tick();
    credit_beats[4] <= '0;
    tick();
    read_expect("dcredit live", cell_reg(4, CellDcredit), 32'd107, AxiRespOkay);
    write_expect("dcredit c4 back", cell_reg(4, CellDcredit), 32'd0, AxiRespOkay);
    if (errors == errors_before) $display("PASS dcredit_live");
  endtask

  // every mapped address, globals first
  function automatic logic [11:0] mapped_address(input int index);
    if (index < 6) return 12'(4 * index);
    return cell_reg((index - 6) / 13, 32'(4 * ((index - 6) % 13)));
  endfunction

  // unmapped addresses and cells from NUM_CELLS up read 0 with SLVERR
  task automatic test_unmapped_access();
    localparam int unsigned Mapped = 6 + 13 * NumCells;
    logic [31:0] snapshot[Mapped];
    logic [31:0] value;
    logic [1:0] resp;
    logic [11:0] addr;
    int bad_reads = 0;
    int bad_writes = 0;
    int accesses = 0;
    int errors_before = errors;
    int pulses;

    // status bits set everywhere, so that a stray W1C would show
    for (int c = 0; c < NumCells; c++) raise_event(4, c);
    tick();
    ev_global_drop <= 1'b1;
    tick();
    ev_global_drop <= 1'b0;
    tick();
    for (int i = 0; i < Mapped; i++) read_register(mapped_address(i), snapshot[i]);
    pulses = ctl_pulses;

    for (int word = 0; word < 1024; word++) begin
      addr = 12'(4 * word);
      if (addr < 12'(CellBase) && addr <= 12'(RegGlobalStatus)) continue;
      if (addr >= 12'(CellBase) && addr < 12'(CellBase + NumCells * CellStride) &&
          32'(addr - 12'(CellBase)) % CellStride <= CellErrors)
        continue;
      accesses++;
      axil_read(addr, value, resp);
      if (value != 0 || resp != AxiRespSlverr) begin
        bad_reads++;
        if (bad_reads <= 4)
          $display(
              "FAIL unmapped read 0x%03x = 0x%08x resp %0d, expected 0 resp 2", addr, value, resp
          );
      end
      axil_write(addr, 32'hFFFF_FFFF, 4'hF, resp);
      if (resp != AxiRespSlverr) begin
        bad_writes++;
        if (bad_writes <= 4)
          $display("FAIL unmapped write 0x%03x resp %0d, expected 2", addr, resp);
      end
    end
    check($sformatf("unmapped reads: %0d of %0d wrong", bad_reads, accesses), bad_reads == 0);
    check($sformatf("unmapped writes: %0d of %0d wrong", bad_writes, accesses), bad_writes == 0);
    check("unmapped writes no pulse", ctl_pulses == pulses);
    for (int i = 0; i < Mapped; i++)
      read_expect("mapped register kept", mapped_address(i), snapshot[i], AxiRespOkay);

    for (int c = 0; c < NumCells; c++)
      write_expect("status clear", cell_reg(c, CellStatus), StatusMask, AxiRespOkay);
    write_expect("global clear", RegGlobalStatus, StatusGlobalDrop, AxiRespOkay);
    if (errors == errors_before) $display("PASS unmapped_access");
  endtask

  // address bits [1:0] select nothing
  task automatic test_address_low_bits();
    int errors_before = errors;
    read_expect("id at offset 1", RegId + 1, IdValue, AxiRespOkay);
    read_expect("id at offset 3", RegId + 3, IdValue, AxiRespOkay);
    write_expect("clip at offset 2", cell_reg(7, CellClip) + 2, 32'd45, AxiRespOkay);
    read_expect("clip written at offset 2", cell_reg(7, CellClip) + 1, 32'd45, AxiRespOkay);
    read_expect("clip written", cell_reg(7, CellClip), 32'd45, AxiRespOkay);
    if (errors == errors_before) $display("PASS address_low_bits");
  endtask

  // ===========================================================================
  // Outstanding accesses
  // ===========================================================================

  function automatic write_op_t write_of(input logic [11:0] addr, input logic [31:0] data,
                                         input logic [3:0] strb);
    write_op_t op;
    op.addr = addr;
    op.data = data;
    op.strb = strb;
    return op;
  endfunction

  // AW, W and AR offered while the response of their channel is held
  task automatic test_held_response();
    int errors_before = errors;
    int aw_offers = held_aw_offers;
    int w_offers = held_w_offers;
    int ar_offers = held_ar_offers;
    int pairs = same_cycle_pairs;
    int moved_before = moved_cycles;
    int unsigned cycles_before = cycle;
    logic [31:0] first;
    logic [31:0] second;
    model_load(6);
    for (int attempt = 0; attempt < 8; attempt++) begin
      first  = (attempt == 0) ? 32'h2222 : $urandom();
      second = (attempt == 0) ? 32'h3333 : $urandom();
      write_ops.delete();
      write_ops.push_back(write_of(RegPivotFloor[11:0], first, 4'hF));
      write_ops.push_back(write_of(RegPivotFloor[11:0], second, 4'hF));
      read_ops.delete();
      read_ops.push_back(RegPivotFloor[11:0]);
      read_ops.push_back(RegPivotFloor[11:0]);
      run_traffic(0, 4, 16, 0, 1'b1, attempt[0]);
    end
    read_expect("floor after held responses", RegPivotFloor, second, AxiRespOkay);
    aw_offers = held_aw_offers - aw_offers;
    w_offers  = held_w_offers - w_offers;
    ar_offers = held_ar_offers - ar_offers;
    $display("held_response: AW %0d, W %0d, AR %0d cycles offered against a held response, %0d %s",
             aw_offers, w_offers, ar_offers, same_cycle_pairs - pairs, "reads taken with a write");
    check("addresses offered against a held response",
          aw_offers > 0 && w_offers > 0 && ar_offers > 0);
    $display("held_response: port outputs moved between edges in %0d of %0d cycles",
             moved_cycles - moved_before, cycle - cycles_before);
    if (errors == errors_before) $display("PASS held_response");
  endtask

  // Each input is raised at a falling edge, and the monitor above reports any
  // port output that follows it before the next rising edge.
  task automatic test_ready_timing();
    int errors_before = errors;
    int moved_before = moved_cycles;
    logic [31:0] floor;
    logic [31:0] value;
    logic [1:0] resp;
    read_register(RegPivotFloor, floor);

    // valids with no response held
    @(negedge clk);
    req.aw_valid <= 1'b1;
    req.aw_addr  <= RegPivotFloor[11:0];
    #1;
    check("AW ready before a write", rsp.aw_ready && rsp.w_ready && !rsp.b_valid);
    tick();
    check("AW taken alone", aw_fire && !w_fire);
    req.aw_valid <= 1'b0;
    @(negedge clk);
    req.w_valid <= 1'b1;
    req.w_data  <= 32'h0000_5A5A;
    req.w_strb  <= 4'hF;
    tick();
    check("W taken after AW", w_fire);
    req.w_valid <= 1'b0;

    // write response held, then BREADY raised in a cycle with no write offered
    while (!rsp.b_valid) tick();
    repeat (3) begin
      check("AW and W not ready while B is held", !rsp.aw_ready && !rsp.w_ready);
      tick();
    end
    @(negedge clk);
    req.b_ready <= 1'b1;
    #1;
    check("AW and W not ready in the cycle B transfers", !rsp.aw_ready && !rsp.w_ready);
    tick();
    check("B taken", b_fire);
    check("AW and W ready after B transfers", !rsp.b_valid && rsp.aw_ready && rsp.w_ready);
    req.b_ready <= 1'b0;
    tick();

    // the same for a read
    @(negedge clk);
    req.ar_valid <= 1'b1;
    req.ar_addr  <= RegPivotFloor[11:0];
    #1;
    check("AR ready before a read", rsp.ar_ready && !rsp.r_valid);
    tick();
    check("AR taken", ar_fire);
    req.ar_valid <= 1'b0;
    while (!rsp.r_valid) tick();
    check("read data", rsp.r_data == 32'h0000_5A5A && rsp.r_resp == AxiRespOkay);
    repeat (3) begin
      check("AR not ready while R is held", !rsp.ar_ready);
      tick();
    end
    @(negedge clk);
    req.r_ready <= 1'b1;
    #1;
    check("AR not ready in the cycle R transfers", !rsp.ar_ready);
    tick();
    check("R taken", r_fire);
    check("AR ready after R transfers", !rsp.r_valid && rsp.ar_ready);
    req.r_ready <= 1'b0;
    tick();

    // AW, W and AR raised together
    @(negedge clk);
    req.aw_valid <= 1'b1;
    req.aw_addr  <= RegPivotFloor[11:0];
    req.w_valid  <= 1'b1;
    req.w_data   <= 32'h0000_A5A5;
    req.ar_valid <= 1'b1;
    req.ar_addr  <= RegPivotFloor[11:0];
    tick();
    check("AW, W and AR taken together", aw_fire && w_fire && ar_fire);
    req.aw_valid <= 1'b0;
    req.w_valid  <= 1'b0;
    req.ar_valid <= 1'b0;
    while (!(rsp.b_valid && rsp.r_valid)) tick();
    @(negedge clk);
    req.b_ready <= 1'b1;
    req.r_ready <= 1'b1;
    check("read taken with the write returns the new value",
          rsp.r_data == 32'h0000_A5A5 && rsp.r_resp == AxiRespOkay && rsp.b_resp == AxiRespOkay);
    tick();
    check("B and R taken together", b_fire && r_fire);
    req.b_ready <= 1'b0;
    req.r_ready <= 1'b0;
    tick();
    axil_read(RegPivotFloor, value, resp);
    check("second write applied", value == 32'h0000_A5A5 && resp == AxiRespOkay);
    write_expect("pivot floor back", RegPivotFloor, floor, AxiRespOkay);

    $display("ready_timing: port outputs moved between edges in %0d cycles",
             moved_cycles - moved_before);
    if (errors == errors_before) $display("PASS ready_timing");
  endtask

  // Back-to-back accesses with the responses always taken. A channel takes
  // one access every three cycles: accept, apply, response.
  task automatic test_back_to_back();
    localparam int unsigned Window = 60;
    localparam int unsigned Interval = 3;
    int errors_before = errors;
    int writes = 0;
    int reads = 0;
    logic [31:0] floor;
    read_register(RegPivotFloor, floor);

    req.aw_valid <= 1'b1;
    req.aw_addr  <= RegPivotFloor[11:0];
    req.w_valid  <= 1'b1;
    req.w_data   <= floor;
    req.w_strb   <= 4'hF;
    req.b_ready  <= 1'b1;
    repeat (Window) begin
      tick();
      writes += int'(aw_fire && w_fire);
    end
    req.aw_valid <= 1'b0;
    req.w_valid  <= 1'b0;
    while (!b_fire) tick();
    req.b_ready <= 1'b0;
    tick();

    req.ar_valid <= 1'b1;
    req.ar_addr  <= RegPivotFloor[11:0];
    req.r_ready  <= 1'b1;
    repeat (Window) begin
      tick();
      reads += int'(ar_fire);
    end
    req.ar_valid <= 1'b0;
    while (!r_fire) tick();
    req.r_ready <= 1'b0;
    tick();

    $display("back_to_back: %0d writes and %0d reads in %0d cycles each", writes, reads, Window);
    check($sformatf("back-to-back writes: %0d, expected %0d", writes, Window / Interval),
          writes == Window / Interval);
    check($sformatf("back-to-back reads: %0d, expected %0d", reads, Window / Interval),
          reads == Window / Interval);
    if (errors == errors_before) $display("PASS back_to_back");
  endtask

  // a write and a read of one register offered in the same cycle on an idle bus
  task automatic test_same_cycle_access();
    localparam int unsigned Tries = 12;
    int errors_before = errors;
    int pairs = same_cycle_pairs;
    int slot;
    write_op_t op;
    model_load(6);
    for (int index = 0; index < Tries; index++) begin
      case (index)
        0: op = write_of(RegPivotFloor[11:0], 32'h5A5A_0001, 4'hF);
        1: op = write_of(cell_reg(6, CellClip), 32'h33, 4'hF);
        2: op = write_of(cell_reg(6, CellK), 32'd7, 4'hF);
        3: op = write_of(cell_reg(6, CellK), 32'd0, 4'hF);
        4: op = write_of(RegIrqEnable[11:0], 32'hFFFF_FFFF, 4'b0010);
        5: op = write_of(cell_reg(6, CellWeight), 32'd2, 4'b0001);
        default: op = random_write($urandom_range(SlotId - 1));
      endcase
      slot = model_slot(op.addr);
      write_ops.delete();
      write_ops.push_back(op);
      read_ops.delete();
      read_ops.push_back(op.addr);
      run_traffic(0, 0, 6, 0, 1'b0, 1'b0);
      check($sformatf(
            "write 0x%08x strobe %04b to 0x%03x with a read: read 0x%08x, expected 0x%08x",
            op.data,
            op.strb,
            op.addr,
            last_read.data,
            model_value[slot]
            ), last_read.data == model_value[slot]);
    end
    $display("same_cycle_access: %0d of %0d reads taken with their write",
             same_cycle_pairs - pairs, Tries);
    if (errors == errors_before) $display("PASS same_cycle_access");
  endtask

  // random overlapping reads and writes against the register model
  task automatic test_bus_mix();
    localparam int unsigned Accesses = 150;
    int errors_before = errors;
    int aw_offers = held_aw_offers;
    int ar_offers = held_ar_offers;
    int pairs = same_cycle_pairs;
    int reads = model_reads;
    int writes = model_writes;
    int refusals = model_refusals;
    int moved_before = moved_cycles;
    int unsigned cycles_before = cycle;
    model_load(6);
    write_ops.delete();
    read_ops.delete();
    for (int index = 0; index < Accesses; index++) begin
      write_ops.push_back(random_write($urandom_range(ModelSlots - 1)));
      read_ops.push_back(model_address[$urandom_range(ModelSlots-1)] | 12'($urandom_range(3)));
    end
    run_traffic(3, 0, 12, 25, 1'b0, 1'b0);
    model_on  = 1'b0;
    aw_offers = held_aw_offers - aw_offers;
    ar_offers = held_ar_offers - ar_offers;
    $display("bus_mix: %0d writes (%0d refused), %0d reads, AW %0d and AR %0d cycles %s, %0d %s",
             model_writes - writes, model_refusals - refusals, model_reads - reads, aw_offers,
             ar_offers, "offered against a held response", same_cycle_pairs - pairs,
             "reads taken with a write");
    check("bus mix ran every access",
          model_writes - writes == Accesses && model_reads - reads == Accesses);
    check("bus mix offered addresses against held responses", aw_offers > 0 && ar_offers > 0);
    $display("bus_mix: port outputs moved between edges in %0d of %0d cycles",
             moved_cycles - moved_before, cycle - cycles_before);
    if (errors == errors_before) $display("PASS bus_mix");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    req = '0;
    ev_overrun = '0;
    ev_drop = '0;
    ev_format = '0;
    ev_pivot = '0;
    ev_perm = '0;
    ev_dcredit_ovf = '0;
    ev_served = '0;
    ev_global_drop = 1'b0;
    fault = '0;
    credit_beats = '0;
    test_header_values();
    repeat (3) tick();
    check("no ready in reset", !rsp.aw_ready && !rsp.w_ready && !rsp.ar_ready);
    rst_n <= 1'b1;
    tick();
    test_reset_values();
    test_reset_every_register();
    test_ranges();
    test_strobes();
    test_enable_checks();
    test_status_and_irq();
    test_write_then_read();
    test_field_masks();
    test_refused_writes_keep_value();
    test_event_counts();
    test_w1c_strobes();
    test_strobe_merge();
    test_ctrl_states();
    test_faulted_cell();
    test_ring_checks();
    test_dcredit_live();
    test_unmapped_access();
    test_address_low_bits();
    test_ready_timing();
    test_back_to_back();
    test_same_cycle_access();
    test_held_response();
    test_bus_mix();
    $display("port outputs moved between clock edges in %0d cycles of %0d", moved_cycles, cycle);
    if (monitor_faults[RuleFault] + monitor_faults[StableFault] + monitor_faults[ModelFault] != 0)
      $display(
          "FAIL bus monitor: %0d rule, %0d stability and %0d model faults",
          monitor_faults[RuleFault],
          monitor_faults[StableFault],
          monitor_faults[ModelFault]
      );
    if (errors != 0) $fatal(1, "FAIL csr: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) tick();
    $fatal(1, "FAIL csr: watchdog");
  end

endmodule
