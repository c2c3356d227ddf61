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
    input logic            [  NumCells-1:0]                jobs_empty_i,
    input logic            [NumEngines-1:0]                engine_space_i,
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

  // Prep model. A turn that waits for a tile prep has not taken gets it taken
  // within TakeLatency cycles, and prep finishes the oldest tile of a cell
  // within PrepLatency cycles, so a turn finds its tile ready at most
  // ReadyMax cycles after it starts to wait. The wait runs in loops of three
  // cycles (load, size, check), so it adds at most PrepWait cycles to a job.
  localparam int unsigned PrepLatency = 6;
  localparam int unsigned TakeLatency = 3;
  localparam int unsigned ReadyMax = TakeLatency + PrepLatency;
  localparam int unsigned PrepLoops = (ReadyMax + 2) / 3;
  localparam int unsigned PrepWait = 3 * PrepLoops;
  localparam int unsigned JobCost = 5 + PrepWait;
  localparam int unsigned AgeW = $clog2(PrepLatency + 1);
  localparam int unsigned TakeAgeW = $clog2(TakeLatency + 1);
  localparam int unsigned ReadyW = $clog2(ReadyMax + 1);

  // small, so that the covers reach a job ahead of the round
  localparam int unsigned StartWait = 4;

  // the input ring holds at most InDepth vectors of a cell
  localparam logic [VecCountW-1:0] PresentMax = VecCountW'(InDepth);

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
      .Cfg      (Cfg),
      .StartWait(StartWait)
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
      .jobs_empty_i      (jobs_empty_i),
      .engine_space_i    (engine_space_i),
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
  // Turn state and tiles taken for waiting turns
  // ===========================================================================

  logic [         2:0]               state;
  logic [CellIdxW-1:0]               turn_cell;
  logic                              turn_active;
  logic                              turn_early;
  logic                              in_turn;
  logic [NumCells-1:0]               take_wait;
  logic [NumCells-1:0][TakeAgeW-1:0] take_age_q;
  logic [NumCells-1:0][  ReadyW-1:0] ready_in;

  assign state       = u_dut.turn_state_q;
  assign turn_cell   = u_dut.turn_cell_q;
  assign turn_active = cell_state_i[turn_cell] == CellActive;
  assign turn_early  = u_dut.turn_early_q;
  assign in_turn     = state != TurnIdle;

  // A cell whose ordinary or resumed turn waits for its current tile, or whose
  // turn was cut by a job ahead of the round, with no tile in prep. Prep must
  // take a tile of such a cell within TakeLatency cycles.
  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      take_wait[c] = cell_state_i[c] == CellActive && !cur_ready[c] && reserved[c] == '0
                  && u_dut.present[c] != '0 && u_dut.deficit_q[c] != '0
                  && ((in_turn && !turn_early && int'(turn_cell) == c) || u_dut.cut_q[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_age_q <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (take_wait[c] && take_age_q[c] < TakeAgeW'(TakeLatency - 1)) begin
          take_age_q[c] <= take_age_q[c] + 1'b1;
        end else begin
          take_age_q[c] <= '0;
        end
      end
    end
  end

  // cycles until the current tile of each cell is ready, at most
  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      if (cur_ready[c]) begin
        ready_in[c] = '0;
      end else if (reserved[c] != '0) begin
        ready_in[c] = ReadyW'(PrepLatency) - ReadyW'(age[c]);
      end else if (take_wait[c]) begin
        ready_in[c] = ReadyW'(ReadyMax) - ReadyW'(take_age_q[c]);
      end else begin
        ready_in[c] = ReadyW'(ReadyMax);
      end
    end
  end

  // ===========================================================================
  // Eligible cells and wait counters
  // ===========================================================================

  logic                           held;
  logic                           cut_now;
  logic                           resumed_q;
  logic [NumCells-1:0]            frozen;
  logic [NumCells-1:0]            waiting;
  logic [NumCells-1:0]            served;
  logic [NumCells-1:0][WaitW-1:0] room_needed;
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

  // A wait for prep that a job ahead of the round cuts ends the turn, and the
  // turn resumes after that job with its deficit.
  assign cut_now = state == JobCheck && turn_active && !turn_early && !u_dut.load_ready_q
                && !u_dut.present_zero_q && u_dut.load_deficit_q != '0 && u_dut.early_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resumed_q <= 1'b0;
    end else if (state == TurnIdle) begin
      resumed_q <= !u_dut.early_valid && u_dut.resume_valid;
    end else if (state == JobCheck) begin
      resumed_q <= 1'b0;
    end
  end

  always_comb begin
    // Only the engines hold the count: no engine can take a job, in the idle
    // state or for the selected job, or a job or read handshake is pending.
    held = ((state == TurnIdle || (state == JobSelect && turn_active))
            && (job_ready_i & engine_space_i) == '0)
        || (job_valid & ~job_ready_i) != '0 || (rd_req_valid & ~rd_req_ready_i) != '0;

    for (int c = 0; c < NumCells; c++) begin
      // Jobs ahead of the round are not counted for the other cells: the
      // choice and the turn of such a job, the check that a due job cuts,
      // and the restart of the cut turn up to its next check. Each cell has
      // at most one such job per idle spell, after StartWait cycles.
      frozen[c] = (state == TurnIdle && u_dut.early_valid && int'(u_dut.early_pick) != c)
          || (in_turn && turn_early && int'(turn_cell) != c)
          || (cut_now && int'(turn_cell) != c)
          || (state == TurnIdle && !u_dut.early_valid && u_dut.resume_valid
              && int'(u_dut.resume_pick) != c)
          || (resumed_q && (state == TurnStart || state == JobLoad || state == JobSize)
              && int'(turn_cell) != c);

      room_needed[c] = (out_size_q[c] < RingSizeW'(QuantumVectors * RecBeatsMax))
                     ? WaitW'(out_size_q[c]) : WaitW'(QuantumVectors * RecBeatsMax);
      // a cell that can issue a whole job from a ready context
      waiting[c] = cell_state_i[c] == CellActive && cur_ready[c] && !jobs_full_i[c]
                && vec_count_i[c] - dispatched_q[c] >= VecCountW'(QuantumVectors)
                && out_used_q[c] <= out_size_q[c]
                && WaitW'(out_size_q[c] - out_used_q[c]) >= room_needed[c]
                && u_dut.backlogged[c];
      served[c] = 1'b0;
      for (int e = 0; e < NumEngines; e++) begin
        if (job_valid[e] && job_ready_i[e] && job[e].cell_id == CellW'(c)) begin
          served[c] = 1'b1;
        end
      end
    end
  end

  // The bound of cell c is 11 + 64 x JobCost x (sum over the other cells j of
  // w_j + 1), that is 896 x (sum of w_j + 1) + 11 with TakeLatency 3 and
  // PrepLatency 6. A vector of j costs at most one job of JobCost cycles, five
  // counted cycles and one wait for prep. While c waits, j can finish the
  // turn it is in or resume a turn that a job ahead of the round cut, then
  // take its next turn if the round reaches it before c, each of up to
  // 32 w_j + 31 vectors. The eleven cycles are those of c itself, a turn of
  // its own that does not issue and its own issue.
  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      bound[c] = WaitW'(11);
      for (int other = 0; other < NumCells; other++) begin
        if (other != c) begin
          bound[c] = bound[c] + quanta(weight_q[other], 2 * JobCost);
        end
      end
    end
  end

  logic [NumCells-1:0][   WaitW-1:0] wait_q;
  logic [NumCells-1:0][NumCells-1:0] passed_q;
  logic [NumCells-1:0][NumCells-1:0] untaken_q;
  logic [NumCells-1:0]               early_seen_q;
  logic                              turn_untaken_q;

  // passed_q marks the cells served while the cell waits, untaken_q the cells
  // served after a wait for a tile prep had not taken, early_seen_q a job ahead
  // of the round meanwhile
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q       <= '0;
      passed_q     <= '0;
      untaken_q    <= '0;
      early_seen_q <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (!waiting[c] || served[c]) begin
          wait_q[c]       <= '0;
          passed_q[c]     <= '0;
          untaken_q[c]    <= '0;
          early_seen_q[c] <= 1'b0;
        end else begin
          if (!held && !frozen[c]) begin
            wait_q[c] <= wait_q[c] + 1'b1;
          end
          passed_q[c] <= passed_q[c] | served;
          if (u_dut.commit && turn_untaken_q) begin
            untaken_q[c][turn_cell] <= 1'b1;
          end
          if (u_dut.commit && turn_early) begin
            early_seen_q[c] <= 1'b1;
          end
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

      // the ingress counts each arriving vector, at most one a cycle
      if (cell_state_i[c] == CellActive) begin
        assume (vec_count_i[c] - u_dut.vec_count_q[c] <= VecCountW'(1));
      end
      assume (u_dut.present[c] <= PresentMax);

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

      // Prep takes a tile of a waiting turn's cell within TakeLatency cycles,
      // as mzd_prep does when that cell is the only one that asks for vectors
      // or the first in its visit order.
      if (take_wait[c] && take_age_q[c] == TakeAgeW'(TakeLatency - 1)) begin
        assume (take[c]);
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
  // every counted cycle and never rises.
  //
  // Every other cell j holds a budget for the vectors it can still issue
  // before the cell: the rest of its turn, or the deficit of a turn cut by a
  // job ahead of the round, and the grant of its next turn if the round
  // reaches it first, that is if it lies after the round pointer and before
  // the cell. A vector costs JobCost, and a wait adds the loops of three
  // cycles until prep's tile is ready.
  logic [NumCells-1:0][   WaitW-1:0] remain;
  logic [NumCells-1:0]               load_good;
  logic [NumCells-1:0]               size_good;
  logic [   WaitW-1:0]               turn_rest;
  logic [CellIdxW-1:0]               round_cell;
  logic [NumCells-1:0][CellIdxW-1:0] place;
  logic [NumCells-1:0][   WaitW-1:0] budget;
  logic [NumCells-1:0][   WaitW-1:0] grant_budget;
  logic                              load_wait;
  logic                              size_wait;
  logic                              check_wait;

  // cycles that loops of three add until a tile ready in ready_in cycles,
  // counted from skip cycles ahead, has been seen by a load
  function automatic logic [WaitW-1:0] prep_loops(input logic [ReadyW-1:0] ready_cycles,
                                                  input int unsigned skip);
    logic [WaitW-1:0] sum;
    sum = '0;
    for (int loop = 0; loop < PrepLoops; loop++) begin
      if (int'(ready_cycles) > 3 * loop + int'(skip)) begin
        sum = sum + WaitW'(3);
      end
    end
    return sum;
  endfunction

  assign round_cell = u_dut.round_cell_q;

  always_comb begin
    logic [ WaitW-1:0] turn_cost;
    logic [ WaitW-1:0] start_cost;
    logic [ReadyW-1:0] turn_ready_in;

    // a load, size or check that finds the tile in prep and will wait
    load_wait = !turn_early && !cur_ready[turn_cell] && u_dut.deficit_q[turn_cell] != '0
             && u_dut.present[turn_cell] != '0;
    size_wait = !turn_early && !u_dut.load_ready_q && u_dut.load_present_q != '0
             && u_dut.load_deficit_q != '0;
    check_wait = !turn_early && !u_dut.load_ready_q && !u_dut.present_zero_q
              && u_dut.load_deficit_q != '0;

    // place of each cell in the round, counted from the cell after the
    // round pointer
    for (int c = 0; c < NumCells; c++) begin
      if (CellIdxW'(c) > round_cell) begin
        place[c] = CellIdxW'(c) - round_cell - 1'b1;
      end else begin
        place[c] = CellIdxW'(c + NumCells - 1) - round_cell;
      end
    end

    // the rest of the turn in progress, up to the check that ends it
    turn_ready_in = ready_in[turn_cell];
    turn_cost = WaitW'(JobCost) * WaitW'(u_dut.deficit_q[turn_cell]);
    start_cost = WaitW'(JobCost) * WaitW'(u_dut.start_deficit[turn_cell]);
    unique case (state)
      TurnStart: turn_rest = prep_loops(turn_ready_in, 0) + start_cost + 4;
      JobLoad:   turn_rest = (load_wait ? prep_loops(turn_ready_in, 0) : '0) + turn_cost + 3;
      JobSize:   turn_rest = (size_wait ? prep_loops(turn_ready_in, 2) + 3 : '0) + turn_cost + 2;
      JobCheck:  turn_rest = (check_wait ? prep_loops(turn_ready_in, 1) + 3 : '0) + turn_cost + 1;
      JobSelect: turn_rest = turn_cost;
      default:   turn_rest = turn_cost + WaitW'(JobCost - 1);
    endcase
    // a turn of a cell that leaves ACTIVE ends, and a job ahead of the round
    // is not counted
    if (turn_early || (!turn_active && state != JobIssue)) begin
      turn_rest = '0;
    end

    for (int c = 0; c < NumCells; c++) begin
      if (in_turn && int'(turn_cell) == c) begin
        budget[c] = turn_rest;
      end else if (cell_state_i[c] == CellActive && u_dut.cut_q[c] && u_dut.deficit_q[c] != '0)
      begin
        budget[c] = prep_loops(ready_in[c], 0) + WaitW'(JobCost) * WaitW'(u_dut.deficit_q[c]) + 4;
      end else begin
        budget[c] = '0;
      end
      grant_budget[c] = quanta(weight_q[c], JobCost);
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

      if (in_turn && int'(turn_cell) == c) begin
        unique case (state)
          TurnStart: remain[c] = 5;
          JobLoad:   remain[c] = load_good[c] ? 4 : others + 9;
          JobSize:   remain[c] = size_good[c] ? 3 : size_wait ? others + 11 : others + 8;
          JobCheck:  remain[c] = check_wait ? others + 10 : u_dut.eligible ? 2 : others + 7;
          JobSelect: remain[c] = 1;
          default:   remain[c] = u_dut.job_pend_q ? 0 : others + 10;
        endcase
      end else begin
        remain[c] = others + 6;
      end
    end
  end

  // turn_untaken_q marks a turn that has waited for a tile prep had not
  // taken, turn_resumed_q a turn that resumes after a cut
  logic turn_resumed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_untaken_q <= 1'b0;
      turn_resumed_q <= 1'b0;
    end else if (state == TurnIdle) begin
      turn_untaken_q <= 1'b0;
      turn_resumed_q <= !u_dut.early_valid && u_dut.resume_valid;
    end else if (take_wait[turn_cell] && !turn_early) begin
      turn_untaken_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Checks that find the context in prep
  // ===========================================================================

  logic                miss_q;
  logic                miss_wait_q;
  logic                miss_early_q;
  logic [CellIdxW-1:0] miss_cell_q;
  logic [         7:0] miss_deficit_q;

  // miss_q marks a check of an ACTIVE cell that found the context of its job
  // in prep with input present, miss_wait_q one that will wait unless a job
  // ahead of the round is due, which miss_early_q marks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_q         <= 1'b0;
      miss_wait_q    <= 1'b0;
      miss_early_q   <= 1'b0;
      miss_cell_q    <= '0;
      miss_deficit_q <= '0;
    end else begin
      miss_q <= state == JobCheck && turn_active && !u_dut.load_ready_q && !u_dut.present_zero_q;
      miss_wait_q <= state == JobCheck && turn_active && check_wait;
      miss_early_q <= u_dut.early_valid;
      miss_cell_q <= turn_cell;
      miss_deficit_q <= u_dut.deficit_q[turn_cell];
    end
  end

  // ===========================================================================
  // Jobs ahead of the round
  // ===========================================================================

  // turned_q marks a cell that has had a turn since its last idle spell, and
  // backlog_q counts the cycles it has been backlogged since, up to StartWait
  localparam int unsigned BacklogW = $clog2(StartWait + 1);

  logic [NumCells-1:0]               turned_q;
  logic [NumCells-1:0][BacklogW-1:0] backlog_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turned_q  <= '0;
      backlog_q <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (cell_state_i[c] != CellActive || (u_dut.present[c] == '0 && jobs_empty_i[c])) begin
          turned_q[c] <= 1'b0;
        end else if (state == TurnStart && int'(turn_cell) == c) begin
          turned_q[c] <= 1'b1;
        end

        if (turned_q[c] || !u_dut.backlogged[c]) begin
          backlog_q[c] <= '0;
        end else if (backlog_q[c] != BacklogW'(StartWait)) begin
          backlog_q[c] <= backlog_q[c] + 1'b1;
        end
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
        a_take_age : assert (take_age_q[c] < TakeAgeW'(TakeLatency));
        a_backlog_age : assert (backlog_q[c] == u_dut.age_q[c]);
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

      if (state == JobSize || state == JobCheck || state == JobSelect) begin
        if (turn_active) begin
          a_load_deficit : assert (u_dut.load_deficit_q == u_dut.deficit_q[turn_cell]);
          a_load_present : assert (u_dut.load_present_q <= u_dut.present[turn_cell]);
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
      if (state != TurnIdle && state != TurnStart) begin
        a_turn_not_cut : assert (!u_dut.cut_q[turn_cell]);
      end

      // a job ahead of the round is a single job from a ready context
      if (turn_early && turn_active && (state == TurnStart || state == JobLoad)) begin
        a_early_ready : assert (cur_ready[turn_cell]);
      end
      if (turn_early && turn_active && (state == JobSize || state == JobCheck)) begin
        a_early_loaded : assert (u_dut.load_ready_q);
      end
      if (turn_early && state == JobIssue) begin
        a_early_spent : assert (u_dut.deficit_q[turn_cell] == '0);
      end

      // A check that finds the context in prep keeps the deficit. The turn
      // waits for the tile unless a job ahead of the round is due, which
      // cuts the turn.
      if (miss_q) begin
        a_prep_keeps_deficit : assert (u_dut.deficit_q[miss_cell_q] == miss_deficit_q);
      end
      if (miss_wait_q && !miss_early_q) begin
        a_prep_waits : assert (state == JobLoad);
      end
      if (miss_wait_q && miss_early_q) begin
        a_prep_cut : assert (state == TurnIdle && u_dut.cut_q[miss_cell_q]);
      end

      // one job ahead of the round per idle spell, after StartWait cycles
      // backlogged without a turn
      if (state == TurnIdle && u_dut.early_valid) begin
        a_early_once : assert (!turned_q[u_dut.early_pick]);
        a_early_waited : assert (backlog_q[u_dut.early_pick] == BacklogW'(StartWait));
      end
      a_turned_fresh : assert ((~turned_q) == u_dut.fresh_q);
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
      c_untaken_wait_served : cover (served[0] && wait_q[0] >= WaitW'(20) && untaken_q[0] != '0);
      c_early_job : cover (u_dut.commit && turn_early);
      c_early_cut : cover (cut_now);
      c_resumed_served : cover (u_dut.commit && turn_resumed_q);
      c_early_passed : cover (served[0] && early_seen_q[0] && wait_q[0] >= WaitW'(10));
    end
  end

endmodule
