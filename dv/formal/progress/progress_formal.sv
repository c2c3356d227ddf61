// =============================================================================
// progress_formal.sv : progress proof harness for mzd_sched_dwrr
// =============================================================================

module progress_formal
  import mzd_pkg::*;
#(
    parameter  int unsigned NumCells   = 2,
    parameter  int unsigned NumEngines = 1,
    localparam int unsigned CellIdxW   = mzd_cell_idx_w(NumCells),
    localparam int unsigned EngineIdxW = (NumEngines > 1) ? $clog2(NumEngines) : 1,
    localparam int unsigned ReadyVecW  = $clog2(CtxSlots * TileVecMax + 1)
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input mzd_cell_cfg_t   [  NumCells-1:0]                cell_cfg_i,
    input mzd_cell_state_e [  NumCells-1:0]                cell_state_i,
    input logic            [  NumCells-1:0]                cell_reset_i,
    input logic            [  NumCells-1:0][VecCountW-1:0] vec_count_i,
    input logic            [  NumCells-1:0]                in_stalled_i,
    input logic            [  NumCells-1:0]                unreleased_i,
    input logic            [  NumCells-1:0][ CtxSlotW-1:0] cur_slot_i,
    input mzd_tile_meta_t  [  NumCells-1:0]                cur_meta_i,
    input logic            [  NumCells-1:0]                jobs_full_i,
    input logic            [NumEngines-1:0]                engine_space_i,
    input logic            [NumEngines-1:0]                engine_dry_i,
    input logic            [NumEngines-1:0]                job_ready_i,
    input logic            [NumEngines-1:0]                rd_req_ready_i,
    input logic                                            out_free_valid_i,
    input logic            [     CellW-1:0]                out_free_cell_i,
    input logic            [    OutAddrW:0]                out_free_beats_i,
    input logic            [  NumCells-1:0]                slot_free_i,
    input logic                                            slot_take_valid_i,
    input logic            [     CellW-1:0]                slot_take_cell_i,
    input logic                                            slot_count_valid_i,
    input logic            [     CellW-1:0]                slot_count_cell_i,
    input logic                                            ctx_done_valid_i,
    input logic            [     CellW-1:0]                ctx_done_cell_i,
    input logic            [  NumCells-1:0][ReadyVecW-1:0] vectors_ready_i,
    input logic            [  NumCells-1:0][ReadyVecW-1:0] vectors_reserved_i
);

  localparam mzd_cfg_t Cfg = '{
      num_cells: NumCells,
      nr_max: 4,
      k_max: 4,
      num_engines: NumEngines
  };
  localparam int unsigned WaitW = 16;
  localparam int unsigned RecBeatsW = OutAddrW + 1;

  // The prep model finishes a tile of a cell at least every PrepLatency
  // cycles while the cell has tiles in prep, so a turn that waits for a tile
  // prep has taken finds it ready within PrepLatency cycles. The wait runs in
  // loops of three cycles (load, size, check), so it adds at most PrepWait
  // cycles to a job.
  localparam int unsigned PrepLatency = 6;
  localparam int unsigned PrepLoops = (PrepLatency + 2) / 3;
  localparam int unsigned PrepWait = 3 * PrepLoops;
  localparam int unsigned AgeW = $clog2(PrepLatency + 1);
  localparam int unsigned JobCost = 5 + PrepWait;

  // encodings of turn_state_e in mzd_sched_dwrr
  localparam logic [2:0] TurnIdle = 3'd0;
  localparam logic [2:0] TurnStart = 3'd1;
  localparam logic [2:0] JobLoad = 3'd2;
  localparam logic [2:0] JobSize = 3'd3;
  localparam logic [2:0] JobCheck = 3'd4;
  localparam logic [2:0] JobSelect = 3'd5;
  localparam logic [2:0] JobIssue = 3'd6;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic        [NumEngines-1:0]                job_valid;
  mzd_job_t    [NumEngines-1:0]                job;
  logic        [NumEngines-1:0]                rd_req_valid;
  mzd_rd_req_t [NumEngines-1:0]                rd_req;
  logic                                        dispatch_valid;
  logic        [     CellW-1:0]                dispatch_cell;
  logic        [EngineIdxW-1:0]                dispatch_engine;
  logic                                        dispatch_last;
  logic        [     InAddrW:0]                dispatch_release;
  logic        [ RecBeatsW-1:0]                dispatch_rec;
  logic                                        accept_valid;
  logic        [EngineIdxW-1:0]                accept_engine;
  logic        [     CellW-1:0]                accept_cell;
  logic        [  CtxSlotW-1:0]                accept_slot;
  logic        [  NumCells-1:0][PrepWantW-1:0] unused_prep_want;
  logic        [  NumCells-1:0]                cur_ready;
  logic        [  NumCells-1:0][   CtxSlotW:0] ready_q;
  logic        [  NumCells-1:0][          2:0] reserved;
  logic        [  NumCells-1:0]                owed;

  mzd_sched_dwrr #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cell_cfg_i        (cell_cfg_i),
      .cell_state_i      (cell_state_i),
      .cell_reset_i      (cell_reset_i),
      .vec_count_i       (vec_count_i),
      .in_stalled_i      (in_stalled_i),
      .unreleased_i      (unreleased_i),
      .cur_ready_i       (cur_ready),
      .cur_slot_i        (cur_slot_i),
      .cur_meta_i        (cur_meta_i),
      .jobs_full_i       (jobs_full_i),
      .engine_space_i    (engine_space_i),
      .engine_dry_i      (engine_dry_i),
      .job_valid_o       (job_valid),
      .job_o             (job),
      .job_ready_i       (job_ready_i),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_o          (rd_req),
      .rd_req_ready_i    (rd_req_ready_i),
      .out_free_valid_i  (out_free_valid_i),
      .out_free_cell_i   (out_free_cell_i),
      .out_free_beats_i  (out_free_beats_i),
      .dispatch_valid_o  (dispatch_valid),
      .dispatch_cell_o   (dispatch_cell),
      .dispatch_engine_o (dispatch_engine),
      .dispatch_last_o   (dispatch_last),
      .dispatch_release_o(dispatch_release),
      .dispatch_rec_o    (dispatch_rec),
      .accept_valid_o    (accept_valid),
      .accept_engine_o   (accept_engine),
      .accept_cell_o     (accept_cell),
      .accept_slot_o     (accept_slot),
      .slot_free_i       (slot_free_i),
      .tiles_ready_i     (ready_q),
      .vectors_ready_i   (vectors_ready_i),
      .tiles_reserved_i  (reserved),
      .vectors_reserved_i(vectors_reserved_i),
      .count_pending_i   (owed),
      .prep_want_o       (unused_prep_want)
  );

  // ===========================================================================
  // Reset and free constants
  // ===========================================================================

  logic started_q = 1'b0;
  logic live;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign live = rst_ni && started_q;

  // these registers have no reset, so each holds one free value for the run
  logic [NumCells-1:0][          2:0] weight_q;
  logic [NumCells-1:0][RingSizeW-1:0] out_size_q;

  always_ff @(posedge clk_i) begin
    weight_q   <= weight_q;
    out_size_q <= out_size_q;
  end

  // ===========================================================================
  // Prep and context slots
  // ===========================================================================

  logic [NumCells-1:0]           take;
  logic [NumCells-1:0]           done;
  logic [NumCells-1:0]           keep;
  logic [NumCells-1:0][AgeW-1:0] age;
  logic [NumCells-1:0]           due;

  formal_prep_model #(
      .NumCells(NumCells),
      .TileNoW (4),
      .Latency (PrepLatency)
  ) u_prep (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cell_state_i      (cell_state_i),
      .restart_i         (cell_reset_i),
      .slot_take_valid_i (slot_take_valid_i),
      .slot_take_cell_i  (slot_take_cell_i),
      .slot_count_valid_i(slot_count_valid_i),
      .slot_count_cell_i (slot_count_cell_i),
      .ctx_done_valid_i  (ctx_done_valid_i),
      .ctx_done_cell_i   (ctx_done_cell_i),
      .take_o            (take),
      .count_o           (),
      .done_o            (done),
      .keep_o            (keep),
      .reserved_o        (reserved),
      .fill_tile_o       (),
      .owed_o            (owed),
      .age_o             (age),
      .due_o             (due)
  );

  // Finished tiles with jobs left, as the slots part counts them: a kept
  // finish adds one, the dispatch of a tile's last job removes it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (cell_reset_i[c]) begin
          ready_q[c] <= '0;
        end else begin
          ready_q[c] <= ready_q[c] + (CtxSlotW + 1)'(done[c] && keep[c])
              - (CtxSlotW + 1)'(dispatch_valid && dispatch_cell == CellW'(c) && dispatch_last);
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      cur_ready[c] = ready_q[c] != '0;
    end
  end

  // ===========================================================================
  // Port models of the cell accounting
  // ===========================================================================

  logic [NumCells-1:0][VecCountW-1:0] dispatched_q;
  logic [NumCells-1:0][RingSizeW-1:0] out_used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatched_q <= '0;
      out_used_q   <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (cell_reset_i[c]) begin
          dispatched_q[c] <= '0;
          out_used_q[c]   <= '0;
        end else begin
          if (dispatch_valid && dispatch_cell == CellW'(c)) begin
            dispatched_q[c] <= dispatched_q[c] + VecCountW'(job[0].vectors);
          end
          out_used_q[c] <= out_used_q[c]
              + ((dispatch_valid && dispatch_cell == CellW'(c)) ? RingSizeW'(dispatch_rec) : '0)
              - ((out_free_valid_i && out_free_cell_i == CellW'(c)) ? RingSizeW'(out_free_beats_i)
                                                                     : '0);
        end
      end
    end
  end

  // ===========================================================================
  // Eligible cells and wait counters
  // ===========================================================================

  logic [         2:0]            state;
  logic [CellIdxW-1:0]            turn_cell;
  logic                           turn_active;
  logic                           prep_miss;
  logic                           prep_cut;
  logic [NumCells-1:0]            waiting;
  logic [NumCells-1:0]            served;
  logic                           held;
  logic [NumCells-1:0][WaitW-1:0] room_needed;
  logic [NumCells-1:0][WaitW-1:0] grant_most;
  logic [NumCells-1:0][WaitW-1:0] bound;

  // scale x 32 x (weight + 1), as a table, which the solvers handle better
  // than a product of the free weight
  function automatic logic [WaitW-1:0] quanta(input logic [2:0] weight, input int unsigned scale);
    unique case (weight)
      3'd1: return WaitW'(scale * 64);
      3'd2: return WaitW'(scale * 96);
      3'd3: return WaitW'(scale * 128);
      default: return WaitW'(scale * 160);
    endcase
  endfunction

  // The bound of cell c is 128 x JobCost x (sum over the other cells j of
  // w_j + 1) + 11, that is 1,408 x (sum of w_j + 1) + 11 with PrepLatency 6.
  // A job takes five counted cycles and at most one wait for a tile in prep,
  // which the prep model keeps within PrepWait cycles. A turn cut short by a
  // context in prep keeps its deficit and resumes ahead of the round, so while
  // c waits a cell j can issue the deficit it kept from an earlier turn and
  // then the grant of its own turn, up to 2 x (32 w_j + 31) vectors. Each of
  // those can also bring the start and end of another cut turn, JobCost more,
  // and at most three turns of j end without a job, so j costs at most
  // 4 x JobCost x (32 w_j + 32). The eleven cycles are those of c itself: a
  // turn of its own that does not issue, or that loads its job once more after
  // a wait, and its own issue.
  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      grant_most[c] = quanta(weight_q[c], 1) - 1'b1;
    end
    for (int c = 0; c < NumCells; c++) begin
      bound[c] = WaitW'(11);
      for (int other = 0; other < NumCells; other++) begin
        if (other != c) begin
          bound[c] = bound[c] + quanta(weight_q[other], 4 * JobCost);
        end
      end
    end
  end

  assign state = u_dut.turn_state_q;
  assign turn_cell = u_dut.turn_cell_q;
  assign turn_active = cell_state_i[turn_cell] == CellActive;

  // a check that finds the context of the turn's job still in prep keeps the
  // deficit, and it ends the turn unless the turn waits for that tile
  assign prep_miss = state == JobCheck && turn_active && !u_dut.load_ready_q
                  && u_dut.load_present_q != '0;
  assign prep_cut = prep_miss && !u_dut.prep_wait;

  always_comb begin
    // Only the engines hold the count: no engine can take a job, in the idle
    // state or for the selected job, or a job or read handshake is pending.
    held = ((state == TurnIdle || (state == JobSelect && turn_active))
            && (job_ready_i & engine_space_i) == '0)
        || (job_valid & ~job_ready_i) != '0 || (rd_req_valid & ~rd_req_ready_i) != '0;

    for (int c = 0; c < NumCells; c++) begin
      room_needed[c] = (out_size_q[c] < RingSizeW'(QuantumVectors * RecBeatsMax))
                     ? WaitW'(out_size_q[c]) : WaitW'(QuantumVectors * RecBeatsMax);
      // a cell whose turn its contexts do not yet hold waits for prep, as a
      // cell whose current context is in prep does
      waiting[c] = cell_state_i[c] == CellActive && cur_ready[c] && !jobs_full_i[c]
                && vec_count_i[c] - dispatched_q[c] >= VecCountW'(QuantumVectors)
                && out_used_q[c] <= out_size_q[c]
                && WaitW'(out_size_q[c] - out_used_q[c]) >= room_needed[c]
                && u_dut.candidate[c];
      served[c] = 1'b0;
      for (int e = 0; e < NumEngines; e++) begin
        if (job_valid[e] && job_ready_i[e] && job[e].cell_id == CellW'(c)) begin
          served[c] = 1'b1;
        end
      end
    end
  end

  logic [NumCells-1:0][   WaitW-1:0] wait_q;
  logic [NumCells-1:0][NumCells-1:0] passed_q;
  logic [NumCells-1:0][NumCells-1:0] prep_ended_q;
  logic [NumCells-1:0]               prep_end;

  always_comb begin
    prep_end = '0;
    if (prep_cut) begin
      prep_end[turn_cell] = 1'b1;
    end
  end

  // passed_q marks the cells served while the cell waits, prep_ended_q the
  // cells whose turn ended meanwhile on a context still in prep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q       <= '0;
      passed_q     <= '0;
      prep_ended_q <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (!waiting[c] || served[c]) begin
          wait_q[c]       <= '0;
          passed_q[c]     <= '0;
          prep_ended_q[c] <= '0;
        end else begin
          if (!held) begin
            wait_q[c] <= wait_q[c] + 1'b1;
          end
          passed_q[c]     <= passed_q[c] | served;
          prep_ended_q[c] <= prep_ended_q[c] | prep_end;
        end
      end
    end
  end

  // ===========================================================================
  // Input assumptions
  // ===========================================================================

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end

    for (int c = 0; c < NumCells; c++) begin
      // weights and rings stay fixed, as the registers allow
      assume (cell_cfg_i[c].weight == weight_q[c]);
      assume (weight_q[c] >= 3'd1 && weight_q[c] <= 3'd4);
      assume (cell_cfg_i[c].out_size == out_size_q[c]);
      assume (out_size_q[c] >= RingSizeW'(RecBeatsMax) && out_size_q[c] <= RingSizeW'(OutDepth));

      // a cell is reset only on its enable or at the end of its flush
      if (cell_reset_i[c]) begin
        assume (cell_state_i[c] != CellActive);
      end

      // the current tile holds the next vector
      assume (cur_meta_i[c].hdr.count <= TileVecW'(TileVecMax));
      assume (cur_meta_i[c].hdr.count > u_dut.next_index_q[c]);

      // Prep takes a free slot of an ACTIVE cell, reports the count of its
      // newest tile before it takes the next tile of the cell or finishes
      // that one, and finishes a tile of a cell with tiles in prep by the
      // cycle in which the model marks the cell due.
      if (take[c]) begin
        assume (slot_free_i[c] && cell_state_i[c] == CellActive && !owed[c]);
        assume (4'(ready_q[c]) + 4'(reserved[c]) < 4'(CtxSlots));
      end
      if (done[c]) begin
        assume (reserved[c] != '0 && !(owed[c] && reserved[c] == 3'd1));
      end
      if (due[c]) begin
        assume (done[c]);
      end
    end
    if (slot_take_valid_i) begin
      assume (slot_take_cell_i < CellW'(NumCells));
    end
    if (slot_count_valid_i) begin
      assume (slot_count_cell_i < CellW'(NumCells));
      assume (owed[slot_count_cell_i[CellIdxW-1:0]]);
    end
    if (ctx_done_valid_i) begin
      assume (ctx_done_cell_i < CellW'(NumCells));
    end

    // the drain frees only reserved beats
    if (out_free_valid_i) begin
      assume (out_free_cell_i < CellW'(NumCells));
      assume (RingSizeW'(out_free_beats_i) <= out_used_q[out_free_cell_i[CellIdxW-1:0]]);
    end
  end

  // ===========================================================================
  // Remaining cycles until a waiting cell is served
  // ===========================================================================

  // Upper bound on the counted cycles before the cell's job handshake, while
  // the cell stays eligible. The proof shows that it falls by at least one in
  // every counted cycle.
  //
  // Every other cell j holds a budget for the vectors it can still issue
  // before the cell: the deficit it kept from a turn cut by prep, and the
  // grant of its turn if the round reaches it first, that is if it lies
  // after the round pointer and before the cell. A vector costs 2 x JobCost
  // and each of those turns JobCost more. The cell whose turn runs holds the
  // rest of that turn instead, and JobCost for each vector of its deficit
  // and for its next turn once the turn cannot end without a job.
  logic [NumCells-1:0][   WaitW-1:0] remain;
  logic [NumCells-1:0]               load_good;
  logic [NumCells-1:0]               size_good;
  logic [   WaitW-1:0]               turn_rest;
  logic [   WaitW-1:0]               turn_budget;
  logic [CellIdxW-1:0]               round_cell;
  logic [NumCells-1:0][CellIdxW-1:0] place;
  logic [NumCells-1:0][   WaitW-1:0] budget;
  logic [NumCells-1:0][   WaitW-1:0] grant_budget;
  logic                              in_turn;
  logic                              chain_q;

  // cycles that loops of three add until prep's tile has been ready for one
  function automatic logic [WaitW-1:0] prep_loops(input logic [AgeW:0] ready_in);
    logic [WaitW-1:0] sum;
    sum = '0;
    for (int loop = 0; loop < PrepLoops; loop++) begin
      if (ready_in > (AgeW + 1)'(3 * loop)) begin
        sum = sum + WaitW'(3);
      end
    end
    return sum;
  endfunction

  // A turn whose check can find no context in prep ends only after a job,
  // and so does a resumed turn, whose first context is ready. chain_q marks
  // a turn that may leave a deficit for a turn after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= 1'b0;
    end else if (state == TurnIdle && u_dut.turn_go) begin
      chain_q <= !u_dut.resume_turn;
    end else if (u_dut.commit) begin
      chain_q <= 1'b1;
    end
  end

  assign round_cell = u_dut.round_cell_q;
  assign in_turn    = state != TurnIdle;

  always_comb begin
    logic [   AgeW:0] ready_in;
    logic [   AgeW:0] less_one;
    logic [   AgeW:0] less_two;
    logic             load_wait;
    logic             size_wait;
    logic             check_wait;
    logic [WaitW-1:0] turn_deficit;
    logic [WaitW-1:0] turn_cost;
    logic [WaitW-1:0] extra;

    // cycles until prep's tile of the turn's cell is ready
    ready_in = '0;
    if (!cur_ready[turn_cell] && reserved[turn_cell] != '0) begin
      ready_in = (AgeW + 1)'(PrepLatency) - (AgeW + 1)'(age[turn_cell]);
    end
    less_one = (ready_in > 1) ? ready_in - 1'b1 : '0;
    less_two = (ready_in > 2) ? ready_in - 2'd2 : '0;

    // a sample that finds the tile in prep, now or in the load before
    load_wait = u_dut.turn_held_q && turn_active && !cur_ready[turn_cell]
             && reserved[turn_cell] != '0;
    size_wait = u_dut.turn_held_q && turn_active && !u_dut.load_ready_q && u_dut.load_reserved_q;
    check_wait = size_wait;

    // place of each cell in the round, counted from the cell after the
    // round pointer
    for (int c = 0; c < NumCells; c++) begin
      if (CellIdxW'(c) > round_cell) begin
        place[c] = CellIdxW'(c) - round_cell - 1'b1;
      end else begin
        place[c] = CellIdxW'(c + NumCells - 1) - round_cell;
      end
    end

    // the turn in progress
    turn_deficit = WaitW'(u_dut.deficit_q[turn_cell]);
    if (state == TurnStart) begin
      turn_deficit = WaitW'(u_dut.start_deficit[turn_cell]);
    end
    turn_cost = WaitW'(JobCost) * turn_deficit;
    extra = '0;
    unique case (state)
      TurnStart: turn_rest = turn_cost + WaitW'(JobCost);
      JobLoad: begin
        if (load_wait) begin
          extra = prep_loops(ready_in);
        end
        turn_rest = extra + turn_cost + 4;
      end
      JobSize: begin
        if (size_wait) begin
          extra = prep_loops(less_two) + 3;
        end
        turn_rest = extra + turn_cost + 3;
      end
      JobCheck: begin
        if (check_wait) begin
          extra = prep_loops(less_one) + 3;
        end
        turn_rest = extra + turn_cost + 2;
      end
      JobSelect: turn_rest = turn_cost + 1;
      default:   turn_rest = turn_cost + WaitW'(JobCost);
    endcase
    turn_budget = turn_rest + turn_cost + (chain_q ? WaitW'(JobCost) : '0);

    // budget of each cell without the grant of a turn the round gives it
    for (int c = 0; c < NumCells; c++) begin
      logic [WaitW-1:0] kept;
      logic [WaitW-1:0] kept_cost;
      kept = (u_dut.cut_q[c] && u_dut.deficit_q[c] != '0) ? WaitW'(u_dut.deficit_q[c]) : '0;
      if (in_turn && int'(turn_cell) == c) begin
        budget[c] = turn_budget;
      end else begin
        kept_cost = WaitW'(JobCost) * kept;
        budget[c] = kept_cost + kept_cost + ((kept != '0) ? WaitW'(JobCost) : '0);
      end
      grant_budget[c] = quanta(weight_q[c], 2 * JobCost);
    end

    for (int c = 0; c < NumCells; c++) begin
      logic [WaitW-1:0] others;

      load_good[c] = cur_ready[c] && u_dut.deficit_q[c] != '0
          && u_dut.vec_count_q[c] - u_dut.dispatched_q[c] >= VecCountW'(QuantumVectors);
      size_good[c] = u_dut.load_ready_q && u_dut.load_deficit_q != '0
          && u_dut.load_present_q >= VecCountW'(QuantumVectors)
          && u_dut.load_meta_q.hdr.count > u_dut.load_index_q
          && u_dut.load_cfg_q.out_size == out_size_q[c];

      // the budgets of the other cells, with a grant for those the round
      // reaches before this cell
      others = '0;
      for (int other = 0; other < NumCells; other++) begin
        if (other != c) begin
          others = others + budget[other] + ((place[other] < place[c]) ? grant_budget[other] : '0);
        end
      end

      if (!in_turn) begin
        remain[c] = others + 6;
      end else if (int'(turn_cell) == c) begin
        unique case (state)
          TurnStart: remain[c] = 5;
          JobLoad:   remain[c] = load_good[c] ? 4 : others + 9;
          JobSize:   remain[c] = size_wait ? others + 11 : size_good[c] ? 3 : others + 8;
          JobCheck:  remain[c] = check_wait ? others + 10 : u_dut.eligible ? 2 : others + 7;
          JobSelect: remain[c] = 1;
          default:   remain[c] = u_dut.job_pend_q ? 0 : others + 10;
        endcase
      end else begin
        remain[c] = others + 5;
      end
    end
  end

  // ===========================================================================
  // Turns that end on a context in prep
  // ===========================================================================

  logic                miss_q;
  logic                miss_keep_q;
  logic [CellIdxW-1:0] miss_cell_q;
  logic [         7:0] miss_deficit_q;
  logic [NumCells-1:0] kept_q;
  logic                prep_waited_q;

  // kept_q marks a cell whose last turn ended on a context in prep with a
  // deficit kept, until its next dispatch, prep_waited_q a turn that has
  // waited for a tile prep had taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_q         <= 1'b0;
      miss_keep_q    <= 1'b0;
      miss_cell_q    <= '0;
      miss_deficit_q <= '0;
      kept_q         <= '0;
      prep_waited_q  <= 1'b0;
    end else begin
      miss_q <= state == JobCheck && !u_dut.load_ready_q && !(u_dut.prep_wait && turn_active);
      miss_keep_q <= prep_miss;
      miss_cell_q <= turn_cell;
      miss_deficit_q <= u_dut.deficit_q[turn_cell];
      for (int c = 0; c < NumCells; c++) begin
        if (cell_reset_i[c] || (u_dut.commit && int'(turn_cell) == c)) begin
          kept_q[c] <= 1'b0;
        end else if (prep_end[c] && u_dut.deficit_q[c] != '0) begin
          kept_q[c] <= 1'b1;
        end
      end
      if (state == TurnStart) begin
        prep_waited_q <= 1'b0;
      end else if (prep_miss && u_dut.prep_wait) begin
        prep_waited_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [NumCells-1:0] mask;
  logic [NumCells-1:0] mask_after;

  // the round arbiter masks the cell of the last ordinary turn and every cell
  // below it
  assign mask       = u_dut.u_turn_rr.mask_q;
  assign mask_after = ~((NumCells'(1) << round_cell) | ((NumCells'(1) << round_cell) - 1'b1));

  for (genvar c = 0; c < NumCells; c++) begin : g_cell_check
    always_comb begin
      if (live) begin
        a_progress : assert (wait_q[c] <= bound[c]);

        // invariants that make the proof inductive
        if (waiting[c]) begin
          a_remain : assert (int'(wait_q[c]) + int'(remain[c]) <= int'(bound[c]));
        end
        a_dispatched_model : assert (dispatched_q[c] == u_dut.dispatched_q[c]);
        a_out_used_model : assert (out_used_q[c] == u_dut.out_used_q[c]);
        a_deficit_cap : assert (u_dut.deficit_q[c] <= 8'(32 * int'(weight_q[c]) + 31));
        a_slot_model : assert (4'(ready_q[c]) + 4'(reserved[c]) <= 4'(CtxSlots));
        a_age_model : assert (age[c] < AgeW'(PrepLatency));
        if (owed[c]) begin
          a_owed_reserved : assert (reserved[c] != '0);
        end
      end
    end
  end

  always_comb begin
    if (live) begin
      a_state_known : assert (state <= JobIssue);
      a_issue_engine : assert (int'(u_dut.issue_engine_q) < NumEngines);
      a_turn_cell : assert (int'(turn_cell) < NumCells);
      a_round_cell : assert (int'(round_cell) < NumCells);
      a_mask_follows_round :
      assert (mask == mask_after || (int'(round_cell) == NumCells - 1 && mask == '1));
      a_pend_in_issue : assert ((state == JobIssue) == (u_dut.job_pend_q || u_dut.rd_pend_q));

      // A check that finds the context in prep ends the turn, unless the turn
      // started with its deficit held and waits for a tile prep has taken,
      // and the cell keeps its deficit either way.
      if (miss_q) begin
        a_prep_ends_turn : assert (state == TurnIdle);
      end
      if (miss_keep_q) begin
        a_prep_keeps_deficit : assert (u_dut.deficit_q[miss_cell_q] == miss_deficit_q);
      end
      if (state == JobSize || state == JobCheck || state == JobSelect) begin
        if (cell_state_i[turn_cell] == CellActive) begin
          a_load_deficit : assert (u_dut.load_deficit_q == u_dut.deficit_q[turn_cell]);
          if (u_dut.load_ready_q) begin
            a_loaded_ready : assert (cur_ready[turn_cell]);
          end
        end
      end
      if (state == JobCheck || state == JobSelect) begin
        a_size_deficit : assert (8'(u_dut.size_q) <= u_dut.load_deficit_q);
        a_present_zero : assert (u_dut.present_zero_q == (u_dut.load_present_q == '0));
      end
      if (state == JobSelect) begin
        a_size_nonzero : assert (u_dut.size_q != '0 && u_dut.load_ready_q);
        a_select_deficit : assert (u_dut.load_deficit_q == u_dut.deficit_q[turn_cell]);
      end
      if (state == JobSelect || state == JobIssue) begin
        a_job_cell : assert (job[0].cell_id == CellW'(turn_cell));
      end
      if (state == JobSelect) begin
        a_job_vectors : assert (job[0].vectors == u_dut.size_q);
      end

      // a resumed turn starts on a ready context, so until its first job its
      // loads find the context ready
      if (state == JobIssue) begin
        a_issue_after_job : assert (chain_q);
      end
      if (state != TurnIdle && state != TurnStart) begin
        a_turn_not_cut : assert (!u_dut.cut_q[turn_cell]);
      end
      if (!chain_q && turn_active) begin
        if (state == TurnStart || state == JobLoad) begin
          a_resumed_ready : assert (cur_ready[turn_cell]);
        end
        if (state == JobSize || state == JobCheck || state == JobSelect) begin
          a_resumed_loaded : assert (u_dut.load_ready_q);
        end
      end

      // a wait for prep samples the tile at least a cycle after the load
      // that found it in prep
      if (turn_active && u_dut.turn_held_q && !u_dut.load_ready_q && u_dut.load_reserved_q
          && !cur_ready[turn_cell]) begin
        if (state == JobSize) begin
          a_wait_age_size : assert (reserved[turn_cell] != '0 && age[turn_cell] >= AgeW'(1));
        end
        if (state == JobCheck) begin
          a_wait_age_check : assert (reserved[turn_cell] != '0 && age[turn_cell] >= AgeW'(2));
        end
      end
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  always_comb begin
    if (live) begin
      c_long_wait_served :
      cover (served[0] && wait_q[0] >= WaitW'(40)
                                  && passed_q[0] == {{(NumCells - 1) {1'b1}}, 1'b0});
      c_prep_turn_ended :
      cover (served[0] && wait_q[0] >= WaitW'(20) && prep_ended_q[0] != '0
                                  && passed_q[0] == {{(NumCells - 1) {1'b1}}, 1'b0});
      c_kept_deficit_served : cover (u_dut.commit && kept_q[turn_cell]);
      c_prep_wait_served : cover (u_dut.commit && prep_waited_q);
      c_resumed_turn : cover (u_dut.turn_go && u_dut.resume_turn);
    end
  end

endmodule
