// =============================================================================
// tb_idle_monitor.sv : engine idle cycles sorted by cause
// =============================================================================

module tb_idle_monitor #(
    parameter int unsigned NumCells   = 8,
    parameter int unsigned NumEngines = 2
) (
    input logic clk_i,
    input logic rst_ni
);

  import mzd_pkg::*;

  // ===========================================================================
  // Causes
  // ===========================================================================

  typedef enum int {
    CauseNoCell,
    CauseNoContext,
    CauseShortJob,
    CauseStream,
    CauseBackPressure,
    CauseInput,
    CauseDispatch,
    CauseCount
  } cause_e;

  localparam string CauseName[CauseCount] = '{
      "no_eligible_cell",
      "tile_context_not_ready",
      "job_shorter_than_quantum",
      "context_stream_not_loaded",
      "output_or_retire_backpressure",
      "input_not_read",
      "dispatch_in_progress"
  };

  bit     active = 1'b0;
  int     own_cell = -1;
  longint window_cycles;
  longint idle          [NumEngines] [CauseCount];
  longint lost          [NumEngines] [CauseCount];
  longint pending       [NumEngines] [CauseCount];
  longint own_idle      [NumEngines] [CauseCount];
  longint issued        [NumEngines];
  longint own_issued    [NumEngines];
  longint own_busy      [NumEngines];

  task automatic clear();
    window_cycles = 0;
    for (int e = 0; e < NumEngines; e++) begin
      issued[e] = 0;
      own_issued[e] = 0;
      own_busy[e] = 0;
      for (int k = 0; k < CauseCount; k++) begin
        idle[e][k] = 0;
        lost[e][k] = 0;
        pending[e][k] = 0;
        own_idle[e][k] = 0;
      end
    end
  endtask

  initial clear();

  // ===========================================================================
  // Scheduler view per cell
  // ===========================================================================

  logic [NumCells-1:0] backlog;
  logic [NumCells-1:0] no_context;
  logic [NumCells-1:0] held_by_output;
  logic [NumCells-1:0] held_by_input;
  logic [NumCells-1:0] ready;

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    logic [VecCountW-1:0] present;
    logic [          5:0] nbits;
    logic [          1:0] rec_per_vec;
    logic [         15:0] out_need;

    always_comb begin
      present = tb_top.u_dut.u_sched.u_dwrr.vec_count_q[c]
              - tb_top.u_dut.u_sched.u_dwrr.dispatched_q[c];
      nbits = 6'((int'(tb_top.u_dut.u_sched.cur_meta[c].hdr.nt_m1) + 1) * 2
                 * (int'(tb_top.u_dut.u_sched.cell_cfg_i[c].bits_axis_m1) + 1));
      rec_per_vec = 2'((nbits + 6'd23) >> 4);
      out_need = 16'(tb_top.u_dut.u_sched.u_dwrr.out_used_q[c]) + 16'(rec_per_vec);

      backlog[c] = tb_top.u_dut.u_sched.state_q[c] == CellActive && present != '0;
      no_context[c] = backlog[c] && !tb_top.u_dut.u_sched.cur_ready[c];
      held_by_output[c] = backlog[c] && (tb_top.u_dut.u_sched.jobs_full[c]
          || out_need > 16'(tb_top.u_dut.u_sched.cell_cfg_i[c].out_size));
      held_by_input[c] = backlog[c] && present < VecCountW'(QuantumVectors)
                      && !tb_top.u_dut.u_sched.u_dwrr.stalled_q[c];
      ready[c] = backlog[c] && !no_context[c] && !held_by_output[c] && !held_by_input[c];
    end
  end

  // ===========================================================================
  // Dispatcher progress
  // ===========================================================================

  // A turn that ends without a job takes at most five cycles, and so does a
  // job, so a longer wait with a cell ready and an engine free is a turn
  // that waits for prep.
  int unsigned active_cells;
  int unsigned stall_cycles;
  logic        handover;
  logic        room;
  logic        prep_wait;

  always_comb begin
    active_cells = 0;
    for (int c = 0; c < NumCells; c++) begin
      if (tb_top.u_dut.u_sched.state_q[c] == CellActive) active_cells++;
    end
    handover = |(tb_top.u_dut.u_sched.job_valid_o & tb_top.u_dut.u_sched.job_ready_i);
    room = |(tb_top.u_dut.u_sched.job_ready_i & tb_top.u_dut.u_sched.u_dwrr.engine_space_i);
    prep_wait = stall_cycles > 5 * active_cells + 5 && no_context != '0;
  end

  always @(posedge clk_i) begin
    if (!rst_ni || handover || ready == '0 || !room) stall_cycles <= 0;
    else stall_cycles <= stall_cycles + 1;
  end

  // ===========================================================================
  // Engine view
  // ===========================================================================

  logic   [NumEngines-1:0] engine_open;
  logic   [NumEngines-1:0] engine_issue;
  cause_e                  engine_cause    [NumEngines];
  int                      engine_job_cell [NumEngines];
  int                      engine_last_cell[NumEngines];

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    logic   open;
    logic   issue;
    logic   queued;
    logic   loaded;
    logic   full;
    logic   have_input;
    logic   runnable;
    int     last_vectors;
    int     last_cell;
    cause_e cause;

    always_comb begin
      open = tb_top.u_dut.g_engine[e].u_engine.u_order.gap_q == '0;
      issue = tb_top.u_dut.g_engine[e].u_engine.u_order.issue;
      queued = tb_top.u_dut.g_engine[e].u_engine.u_order.slot_valid_q[
          tb_top.u_dut.g_engine[e].u_engine.u_order.issue_ptr_q];
      loaded = tb_top.u_dut.g_engine[e].u_engine.u_order.ctx_done_q[
          tb_top.u_dut.g_engine[e].u_engine.u_order.issue_ptr_q]
          && tb_top.u_dut.g_engine[e].u_engine.u_order.chol_done_q[
          tb_top.u_dut.g_engine[e].u_engine.u_order.issue_ptr_q];
      runnable = tb_top.u_dut.g_engine[e].u_engine.u_order.job_runnable;
      full = tb_top.u_dut.g_engine[e].u_engine.u_order.ring_count_q >=
          $bits(tb_top.u_dut.g_engine[e].u_engine.u_order.ring_count_q)'(mzd_order_pkg::OutSlots);
      have_input = tb_top.u_dut.g_engine[e].u_engine.u_order.pkt_valid;

      // a job already issued to the engine comes first, then the cells
      if (full) cause = CauseBackPressure;
      else if (runnable && !have_input) cause = CauseInput;
      else if (queued && !loaded)
        cause = (last_vectors < QuantumVectors) ? CauseShortJob : CauseStream;
      else if (queued) cause = CauseDispatch;
      else if (backlog == '0) cause = CauseNoCell;
      else if (ready != '0) cause = prep_wait ? CauseNoContext : CauseDispatch;
      else if (no_context != '0) cause = CauseNoContext;
      else if (held_by_output != '0) cause = CauseBackPressure;
      else cause = CauseInput;
    end

    assign engine_open[e]      = open;
    assign engine_issue[e]     = issue;
    assign engine_cause[e]     = cause;
    assign engine_job_cell[e]  = int'(tb_top.u_dut.g_engine[e].u_engine.u_order.run_job.cell_id);
    assign engine_last_cell[e] = last_cell;

    always @(posedge clk_i) begin
      if (!rst_ni) begin
        last_vectors <= QuantumVectors;
        last_cell <= -1;
      end else if (issue) begin
        last_cell <= engine_job_cell[e];
        if (tb_top.u_dut.g_engine[e].u_engine.u_order.issue_last) begin
          last_vectors <= int'(tb_top.u_dut.g_engine[e].u_engine.u_order.run_job.vectors);
        end
      end
    end
  end

  // ===========================================================================
  // Counts
  // ===========================================================================

  // The idle cycles between two vectors of an engine belong to the own cell
  // when the job on either side is the own cell's, except prep waits.
  function automatic void settle(input int engine, input bit own);
    for (int k = 0; k < CauseCount; k++) begin
      if (own && k != CauseNoContext) own_idle[engine][k] += pending[engine][k];
      pending[engine][k] = 0;
    end
  endfunction

  always @(posedge clk_i) begin
    for (int e = 0; e < NumEngines; e++) begin
      if (rst_ni && engine_issue[e]) begin
        settle(
            e,
            own_cell >= 0 && (engine_last_cell[e] == own_cell || engine_job_cell[e] == own_cell));
      end
    end
    if (rst_ni && active) begin
      window_cycles++;
      for (int e = 0; e < NumEngines; e++) begin
        if (engine_issue[e]) begin
          issued[e]++;
          if (engine_job_cell[e] == own_cell) begin
            own_issued[e]++;
            own_busy[e]++;
          end
        end else if (engine_open[e]) begin
          idle[e][engine_cause[e]]++;
          pending[e][engine_cause[e]]++;
          if (ready != '0) lost[e][engine_cause[e]]++;
        end else if (own_cell >= 0 && engine_last_cell[e] == own_cell) begin
          own_busy[e]++;
        end
      end
    end
  end

  // ===========================================================================
  // Report
  // ===========================================================================

  function automatic int cause_count();
    return CauseCount;
  endfunction

  function automatic string cause_name(input int cause);
    return CauseName[cause];
  endfunction

  function automatic longint total_idle(input int engine);
    longint sum;
    sum = 0;
    for (int k = 0; k < CauseCount; k++) sum += idle[engine][k];
    return sum;
  endfunction

  task automatic report(input string name);
    for (int e = 0; e < NumEngines; e++) begin
      settle(e, own_cell >= 0 && engine_last_cell[e] == own_cell);
      $display("IDLE %s engine %0d: %0d vectors issued, %0d idle cycles in %0d", name, e,
               issued[e], total_idle(e), window_cycles);
      for (int k = 0; k < CauseCount; k++) begin
        $display("IDLE %s engine %0d %-30s %8d idle %8d lost %8d own", name, e, CauseName[k],
                 idle[e][k], lost[e][k], own_idle[e][k]);
      end
      if (own_cell >= 0) begin
        $display("IDLE %s engine %0d: cell %0d issued %0d vectors in %0d cycles", name, e,
                 own_cell, own_issued[e], own_busy[e]);
      end
    end
  endtask

  // idle cycles of every engine in which some cell was ready
  function automatic longint lost_cycles(input int cause);
    longint sum;
    sum = 0;
    for (int e = 0; e < NumEngines; e++) sum += lost[e][cause];
    return sum;
  endfunction

  // engine cycles of the own cell's vectors and of the idle cycles it owns,
  // over all engine cycles of the window (after report)
  function automatic real own_share();
    longint sum;
    sum = 0;
    for (int e = 0; e < NumEngines; e++) begin
      sum += own_busy[e];
      for (int k = 0; k < CauseCount; k++) sum += own_idle[e][k];
    end
    return (window_cycles == 0) ? 0.0 : real'(sum) / real'(NumEngines * window_cycles);
  endfunction

  function automatic real own_rate();
    longint sum;
    sum = 0;
    for (int e = 0; e < NumEngines; e++) sum += own_issued[e];
    return (window_cycles == 0) ? 0.0 : real'(sum) / real'(window_cycles);
  endfunction

endmodule
