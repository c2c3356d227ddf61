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
    input logic            [  NumCells-1:0]                cur_ready_i,
    input logic            [  NumCells-1:0][ CtxSlotW-1:0] cur_slot_i,
    input mzd_tile_meta_t  [  NumCells-1:0]                cur_meta_i,
    input logic            [  NumCells-1:0]                jobs_full_i,
    input logic            [NumEngines-1:0]                engine_space_i,
    input logic            [NumEngines-1:0]                job_ready_i,
    input logic            [NumEngines-1:0]                rd_req_ready_i,
    input logic                                            out_free_valid_i,
    input logic            [     CellW-1:0]                out_free_cell_i,
    input logic            [    OutAddrW:0]                out_free_beats_i,
    input logic            [  NumCells-1:0]                slot_free_i,
    input logic            [  NumCells-1:0][   CtxSlotW:0] tiles_held_i,
    input logic            [  NumCells-1:0][   CtxSlotW:0] tiles_ready_i,
    input logic            [  NumCells-1:0][ReadyVecW-1:0] vectors_ready_i
);

  localparam mzd_cfg_t Cfg = '{
      num_cells: NumCells,
      nr_max: 4,
      k_max: 4,
      num_engines: NumEngines
  };
  localparam int unsigned WaitW = 11;
  localparam int unsigned RecBeatsW = OutAddrW + 1;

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
      .cur_ready_i       (cur_ready_i),
      .cur_slot_i        (cur_slot_i),
      .cur_meta_i        (cur_meta_i),
      .jobs_full_i       (jobs_full_i),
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
      .tiles_held_i      (tiles_held_i),
      .tiles_ready_i     (tiles_ready_i),
      .vectors_ready_i   (vectors_ready_i),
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
  logic [NumCells-1:0]            waiting;
  logic [NumCells-1:0]            served;
  logic                           held;
  logic [NumCells-1:0][WaitW-1:0] room_needed;
  logic [NumCells-1:0][WaitW-1:0] turn_cost;
  logic [NumCells-1:0][WaitW-1:0] others;
  logic [NumCells-1:0][WaitW-1:0] bound;

  // A turn issues at most 32 x weight + 31 one-vector jobs of five cycles, and
  // its start, closing check and idle cycle add five. The bound is one turn of
  // every other cell, a wasted turn of the cell itself and its own issue.
  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      turn_cost[c] = WaitW'(5 * (32 * int'(weight_q[c]) + 31) + 5);
    end
    for (int c = 0; c < NumCells; c++) begin
      others[c] = '0;
      for (int other = 0; other < NumCells; other++) begin
        if (other != c) begin
          others[c] = others[c] + turn_cost[other];
        end
      end
      bound[c] = others[c] + 10;
    end
  end

  assign state = u_dut.turn_state_q;
  assign turn_cell = u_dut.turn_cell_q;
  assign turn_active = cell_state_i[turn_cell] == CellActive;

  // a check that finds the context of the turn's job still in prep
  assign prep_miss = state == JobCheck && turn_active && !u_dut.load_ready_q
                  && u_dut.load_present_q != '0;

  always_comb begin
    // Only the engines hold the count: the selected job finds no engine with
    // a free job slot, or a job or read handshake is pending.
    held = (state == JobSelect && turn_active && (job_ready_i & engine_space_i) == '0)
        || (job_valid & ~job_ready_i) != '0 || (rd_req_valid & ~rd_req_ready_i) != '0;

    for (int c = 0; c < NumCells; c++) begin
      room_needed[c] = (out_size_q[c] < RingSizeW'(QuantumVectors * RecBeatsMax))
                     ? WaitW'(out_size_q[c]) : WaitW'(QuantumVectors * RecBeatsMax);
      // a cell whose turn its contexts do not yet hold waits for prep, as a
      // cell whose current context is in prep does
      waiting[c] = cell_state_i[c] == CellActive && cur_ready_i[c] && !jobs_full_i[c]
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
    if (prep_miss) begin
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

  // Upper bound on the cycles not held by the engines before the cell's job
  // handshake, while the cell stays eligible. The proof shows that it falls
  // by at least one in every counted cycle.
  logic [NumCells-1:0][WaitW-1:0] remain;
  logic [NumCells-1:0]            load_good;
  logic [NumCells-1:0]            size_good;

  // turns of the cells after from and before to, in round-robin order
  function automatic logic [WaitW-1:0] turns_between(input int from, input int to,
                                                     input logic [NumCells-1:0][WaitW-1:0] cost);
    logic [WaitW-1:0] sum;
    logic             done;
    sum  = '0;
    done = 1'b0;
    for (int step = 1; step < NumCells; step++) begin
      if ((from + step) % NumCells == to) begin
        done = 1'b1;
      end
      if (!done) begin
        sum = sum + cost[(from+step)%NumCells];
      end
    end
    return sum;
  endfunction

  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      logic [WaitW-1:0] deficit;
      logic [WaitW-1:0] after_turn;
      int               pick;

      deficit = WaitW'(u_dut.deficit_q[turn_cell]);
      after_turn = turns_between(int'(turn_cell), c, turn_cost) + 5;
      pick = int'(u_dut.candidate_pick);

      load_good[c] = cur_ready_i[c] && u_dut.deficit_q[c] != '0
          && u_dut.vec_count_q[c] - u_dut.dispatched_q[c] >= VecCountW'(QuantumVectors);
      size_good[c] = u_dut.load_ready_q && u_dut.load_deficit_q != '0
          && u_dut.load_present_q >= VecCountW'(QuantumVectors)
          && u_dut.load_meta_q.hdr.count > u_dut.load_index_q
          && u_dut.load_cfg_q.out_size == out_size_q[c];

      if (state == TurnIdle) begin
        if (!u_dut.candidate_valid) begin
          remain[c] = others[c] + 6;
        end else if (pick == c) begin
          remain[c] = 6;
        end else begin
          remain[c] = 1 + turn_cost[pick] + turns_between(pick, c, turn_cost) + 5;
        end
      end else if (int'(turn_cell) == c) begin
        unique case (state)
          TurnStart: remain[c] = 5;
          JobLoad:   remain[c] = load_good[c] ? 4 : others[c] + 9;
          JobSize:   remain[c] = size_good[c] ? 3 : others[c] + 8;
          JobCheck:  remain[c] = u_dut.eligible ? 2 : others[c] + 7;
          JobSelect: remain[c] = 1;
          default:   remain[c] = u_dut.job_pend_q ? 0 : others[c] + 10;
        endcase
      end else begin
        unique case (state)
          TurnStart: remain[c] = turn_cost[turn_cell] + after_turn;
          JobLoad:   remain[c] = 5 * deficit + 4 + after_turn;
          JobSize:   remain[c] = 5 * deficit + 3 + after_turn;
          JobCheck:  remain[c] = 5 * deficit + 2 + after_turn;
          JobSelect: remain[c] = 5 * deficit + 1 + after_turn;
          default:   remain[c] = 5 * deficit + 5 + after_turn;
        endcase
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

  // kept_q marks a cell whose last turn ended on a context in prep with a
  // deficit kept, until its next dispatch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_q         <= 1'b0;
      miss_keep_q    <= 1'b0;
      miss_cell_q    <= '0;
      miss_deficit_q <= '0;
      kept_q         <= '0;
    end else begin
      miss_q         <= state == JobCheck && !u_dut.load_ready_q;
      miss_keep_q    <= prep_miss;
      miss_cell_q    <= turn_cell;
      miss_deficit_q <= u_dut.deficit_q[turn_cell];
      for (int c = 0; c < NumCells; c++) begin
        if (cell_reset_i[c] || (u_dut.commit && int'(turn_cell) == c)) begin
          kept_q[c] <= 1'b0;
        end else if (prep_end[c] && u_dut.deficit_q[c] != '0) begin
          kept_q[c] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [NumCells-1:0] mask;
  logic [NumCells-1:0] mask_after;

  // the arbiter masks the last turn's cell and every cell below it
  assign mask       = u_dut.u_turn_rr.mask_q;
  assign mask_after = ~((NumCells'(1) << turn_cell) | ((NumCells'(1) << turn_cell) - 1'b1));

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
      end
    end
  end

  always_comb begin
    if (live) begin
      a_state_known : assert (state <= JobIssue);
      a_issue_engine : assert (int'(u_dut.issue_engine_q) < NumEngines);
      a_turn_cell : assert (int'(turn_cell) < NumCells);
      a_mask_follows_turn :
      assert (mask == mask_after || (int'(turn_cell) == NumCells - 1 && mask == '1));
      a_pend_in_issue : assert ((state == JobIssue) == (u_dut.job_pend_q || u_dut.rd_pend_q));

      // a check that finds the context in prep ends the turn, and the cell
      // keeps its deficit
      if (miss_q) begin
        a_prep_ends_turn : assert (state == TurnIdle);
      end
      if (miss_keep_q) begin
        a_prep_keeps_deficit : assert (u_dut.deficit_q[miss_cell_q] == miss_deficit_q);
      end
      if (state == JobSize || state == JobCheck || state == JobSelect) begin
        if (cell_state_i[turn_cell] == CellActive) begin
          a_load_deficit : assert (u_dut.load_deficit_q == u_dut.deficit_q[turn_cell]);
        end
      end
      if (state == JobCheck || state == JobSelect) begin
        a_size_deficit : assert (8'(u_dut.size_q) <= u_dut.load_deficit_q);
      end
      if (state == JobSelect) begin
        a_size_nonzero : assert (u_dut.size_q != '0);
      end
      if (state == JobSelect || state == JobIssue) begin
        a_job_cell : assert (job[0].cell_id == CellW'(turn_cell));
      end
      if (state == JobSelect) begin
        a_job_vectors : assert (job[0].vectors == u_dut.size_q);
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
    end
  end

endmodule
