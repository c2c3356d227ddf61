// =============================================================================
// mzd_sched_dwrr.sv : DWRR turns, job sizing and job issue
// =============================================================================

module mzd_sched_dwrr
  import mzd_pkg::*;
#(
    parameter  mzd_pkg::mzd_cfg_t Cfg        = mzd_pkg::MzdCfgDefault,
    // cycles a cell waits for its first turn before it starts ahead of the
    // round, so the bound of "Input and Scheduling" 2.9 meets the target
    parameter  int unsigned       StartWait  = 2560,
    localparam int unsigned       NumCells   = Cfg.num_cells,
    localparam int unsigned       NumEngines = Cfg.num_engines,
    localparam int unsigned       EngineIdxW = (NumEngines > 1) ? $clog2(NumEngines) : 1,
    localparam int unsigned       CellIdxW   = mzd_cell_idx_w(Cfg.num_cells),
    localparam int unsigned       RelBeatsW  = InAddrW + 1,
    localparam int unsigned       RecBeatsW  = OutAddrW + 1,
    localparam int unsigned       DeficitW   = 8,
    localparam int unsigned       ReadyVecW  = $clog2(CtxSlots * TileVecMax + 1)
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  mzd_cell_cfg_t   [  NumCells-1:0]                cell_cfg_i,
    input  mzd_cell_state_e [  NumCells-1:0]                cell_state_i,
    input  logic            [  NumCells-1:0]                cell_reset_i,
    // ingress counters
    input  logic            [  NumCells-1:0][VecCountW-1:0] vec_count_i,
    input  logic            [  NumCells-1:0]                in_stalled_i,
    input  logic            [  NumCells-1:0]                unreleased_i,
    // current tile per cell
    input  logic            [  NumCells-1:0]                cur_ready_i,
    input  logic            [  NumCells-1:0][ CtxSlotW-1:0] cur_slot_i,
    input  mzd_tile_meta_t  [  NumCells-1:0]                cur_meta_i,
    // room for another job
    input  logic            [  NumCells-1:0]                jobs_full_i,
    input  logic            [  NumCells-1:0]                jobs_empty_i,
    input  logic            [NumEngines-1:0]                engine_space_i,
    // engines
    output logic            [NumEngines-1:0]                job_valid_o,
    output mzd_job_t        [NumEngines-1:0]                job_o,
    input  logic            [NumEngines-1:0]                job_ready_i,
    output logic            [NumEngines-1:0]                rd_req_valid_o,
    output mzd_rd_req_t     [NumEngines-1:0]                rd_req_o,
    input  logic            [NumEngines-1:0]                rd_req_ready_i,
    // output ring frees
    input  logic                                            out_free_valid_i,
    input  logic            [     CellW-1:0]                out_free_cell_i,
    input  logic            [ RecBeatsW-1:0]                out_free_beats_i,
    // dispatch record
    output logic                                            dispatch_valid_o,
    output logic            [     CellW-1:0]                dispatch_cell_o,
    output logic            [EngineIdxW-1:0]                dispatch_engine_o,
    output logic                                            dispatch_last_o,
    output logic            [ RelBeatsW-1:0]                dispatch_release_o,
    output logic            [ RecBeatsW-1:0]                dispatch_rec_o,
    // job accepted, context stream due
    output logic                                            accept_valid_o,
    output logic            [EngineIdxW-1:0]                accept_engine_o,
    output logic            [     CellW-1:0]                accept_cell_o,
    output logic            [  CtxSlotW-1:0]                accept_slot_o,
    // context slots and tiles wanted from prep
    input  logic            [  NumCells-1:0]                slot_free_i,
    input  logic            [  NumCells-1:0][   CtxSlotW:0] tiles_ready_i,
    input  logic            [  NumCells-1:0][ReadyVecW-1:0] vectors_ready_i,
    input  logic            [  NumCells-1:0][   CtxSlotW:0] tiles_reserved_i,
    input  logic            [  NumCells-1:0][ReadyVecW-1:0] vectors_reserved_i,
    output logic            [  NumCells-1:0][PrepWantW-1:0] prep_want_o
);

  // ===========================================================================
  // Widths and states
  // ===========================================================================

  localparam int unsigned RecBeatsMaxW = 2;
  localparam int unsigned JobRecW = 7;
  localparam int unsigned NbitsW = 6;
  localparam int unsigned ThirdMul = 171;
  localparam int unsigned ThirdShift = 9;
  localparam int unsigned ThirdW = 16;
  localparam int unsigned DeficitMax = 4 * QuantumVectors + QuantumVectors - 1;
  localparam int unsigned QuantumW = $clog2(QuantumVectors);
  localparam logic [JobVecW-1:0] QuantumVec = JobVecW'(QuantumVectors);
  localparam int unsigned StartWaitW = $clog2(StartWait + 1);

  typedef enum logic [2:0] {
    TurnIdle,
    TurnStart,
    JobLoad,
    JobSize,
    JobCheck,
    JobSelect,
    JobIssue
  } turn_state_e;

  turn_state_e                                       turn_state_q;
  logic           [    CellIdxW-1:0]                 turn_cell_q;
  logic                                              turn_early_q;

  // per-cell accounting
  logic           [    NumCells-1:0][  DeficitW-1:0] deficit_q;
  logic           [    NumCells-1:0][ VecCountW-1:0] vec_count_q;
  logic           [    NumCells-1:0][ VecCountW-1:0] dispatched_q;
  logic           [    NumCells-1:0][  TileVecW-1:0] next_index_q;
  logic           [    NumCells-1:0][   InAddrW-1:0] rd_ptr_q;
  logic           [    NumCells-1:0][  OutAddrW-1:0] out_ptr_q;
  logic           [    NumCells-1:0][ RingSizeW-1:0] out_used_q;
  logic           [    NumCells-1:0]                 stalled_q;
  logic           [    NumCells-1:0]                 cut_q;
  logic           [    NumCells-1:0]                 fresh_q;
  logic           [    NumCells-1:0][StartWaitW-1:0] age_q;

  // loaded job state
  // verilator lint_off UNUSEDSIGNAL
  // weight is read at the turn start and in_base belongs to the ingress
  mzd_cell_cfg_t                                     load_cfg_q;
  // verilator lint_on UNUSEDSIGNAL
  logic           [    CtxSlotW-1:0]                 load_slot_q;
  logic                                              load_ready_q;
  logic           [   VecCountW-1:0]                 load_present_q;
  logic           [    TileVecW-1:0]                 load_index_q;
  logic           [    DeficitW-1:0]                 load_deficit_q;
  logic                                              load_stalled_q;
  logic                                              load_unreleased_q;
  logic           [     InAddrW-1:0]                 load_rd_ptr_q;
  logic           [    OutAddrW-1:0]                 load_out_ptr_q;

  // verilator lint_off UNUSEDSIGNAL
  // sigma2 and the reciprocals go to the engine through the context stream
  mzd_tile_meta_t                                    load_meta_q;
  // verilator lint_on UNUSEDSIGNAL

  // sized job
  logic           [     JobVecW-1:0]                 size_q;
  logic           [     JobVecW-1:0]                 limit_q;
  logic           [RecBeatsMaxW-1:0]                 rec_per_vec_q;
  logic                                              partial_q;
  logic                                              present_zero_q;

  // checked job
  mzd_job_t                                          job_q;
  mzd_rd_req_t                                       rd_q;
  logic                                              last_q;
  logic           [   RelBeatsW-1:0]                 release_q;
  logic           [   RecBeatsW-1:0]                 rec_q;
  logic           [     InAddrW-1:0]                 rd_next_q;
  logic           [    OutAddrW-1:0]                 out_next_q;

  // issue
  logic           [  EngineIdxW-1:0]                 issue_engine_q;
  logic                                              job_pend_q;
  logic                                              rd_pend_q;

  // ===========================================================================
  // Turn selection
  // ===========================================================================

  logic           [    NumCells-1:0][  DeficitW-1:0] start_deficit;
  logic           [    NumCells-1:0][ VecCountW-1:0] present;
  logic           [    NumCells-1:0]                 backlogged;
  logic           [    NumCells-1:0]                 resume;
  logic           [    NumCells-1:0]                 early;
  logic                                              candidate_valid;
  logic           [    CellIdxW-1:0]                 candidate_pick;
  logic                                              resume_valid;
  logic           [    CellIdxW-1:0]                 resume_pick;
  logic                                              early_valid;
  logic           [    CellIdxW-1:0]                 early_pick;
  logic                                              turn_go;
  logic                                              engine_found;
  logic           [    NumCells-1:0]                 unused_candidate_grant;
  logic           [    NumCells-1:0]                 unused_resume_grant;
  logic           [    NumCells-1:0]                 unused_early_grant;

  // Every backlogged cell takes its turn in round order, and the turn waits
  // for the contexts of its grant while prep makes them, so a cell bound by
  // prep still receives its share. A cell that has waited StartWait cycles for
  // its first turn after an idle spell is served one job ahead of the round,
  // and a turn that waits for prep then ends and resumes after it with the
  // deficit it kept.
  always_comb begin
    for (int unsigned c = 0; c < NumCells; c++) begin
      logic [DeficitW:0] grant;
      logic [DeficitW:0] top;
      logic [DeficitW:0] sum;

      // deficit at the turn start
      grant = (DeficitW + 1)'({cell_cfg_i[c].weight, QuantumW'(0)});
      top   = grant + (DeficitW + 1)'(QuantumVectors - 1);
      if ((cut_q[c] && deficit_q[c] != '0) || deficit_q[c] >= DeficitW'(QuantumVectors)) begin
        grant = '0;
      end
      sum = grant + (DeficitW + 1)'(deficit_q[c]);
      start_deficit[c] = DeficitW'((sum > top) ? top : sum);

      present[c] = vec_count_q[c] - dispatched_q[c];
      backlogged[c] = cell_state_i[c] == CellActive && present[c] != '0;
      resume[c] = backlogged[c] && cut_q[c] && deficit_q[c] != '0;
      early[c] = backlogged[c] && fresh_q[c] && age_q[c] == StartWaitW'(StartWait)
              && cur_ready_i[c];
    end
  end

  // The round pointer moves on ordinary turns only, so an early or resumed
  // turn keeps the order of the round.
  mzd_rr_arb #(
      .Width(NumCells)
  ) u_turn_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (backlogged),
      .advance_i(turn_go && !early_valid && !resume_valid),
      .valid_o  (candidate_valid),
      .grant_o  (unused_candidate_grant),
      .index_o  (candidate_pick)
  );

  mzd_rr_arb #(
      .Width(NumCells)
  ) u_resume_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (resume),
      .advance_i(turn_go && !early_valid),
      .valid_o  (resume_valid),
      .grant_o  (unused_resume_grant),
      .index_o  (resume_pick)
  );

  mzd_rr_arb #(
      .Width(NumCells)
  ) u_early_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (early),
      .advance_i(turn_go),
      .valid_o  (early_valid),
      .grant_o  (unused_early_grant),
      .index_o  (early_pick)
  );

  assign turn_go = turn_state_q == TurnIdle;

  // first turn after an idle spell
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '1;
      age_q   <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCells; c++) begin
        if (cell_state_i[c] != CellActive || (present[c] == '0 && jobs_empty_i[c])) begin
          fresh_q[c] <= 1'b1;
        end else if (turn_state_q == TurnStart && turn_cell_q == CellIdxW'(c)) begin
          fresh_q[c] <= 1'b0;
        end

        if (!fresh_q[c] || !backlogged[c]) begin
          age_q[c] <= '0;
        end else if (age_q[c] != StartWaitW'(StartWait)) begin
          age_q[c] <= age_q[c] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Job sizing
  // ===========================================================================

  logic [      NbitsW-1:0] nbits;
  logic [RecBeatsMaxW-1:0] rec_per_vec;
  logic [     JobVecW-1:0] ring_cap;
  logic [      ThirdW-1:0] third;
  logic [    TileVecW-1:0] left;
  logic [     JobVecW-1:0] left_cap;
  logic [     JobVecW-1:0] deficit_vec;
  logic [     JobVecW-1:0] present_cap;
  logic [     JobVecW-1:0] size_limit;
  logic [     JobVecW-1:0] size_next;

  always_comb begin
    nbits = NbitsW'((int'(load_meta_q.hdr.nt_m1) + 1) * 2 * (int'(load_cfg_q.bits_axis_m1) + 1));
    rec_per_vec = RecBeatsMaxW'((nbits + NbitsW'(23)) >> 4);

    // floor(out ring / record beats), at most one quantum
    third = ThirdW'(load_cfg_q.out_size[6:0]) * ThirdW'(ThirdMul);
    unique case (rec_per_vec)
      2'd1:
      ring_cap = (load_cfg_q.out_size >= RingSizeW'(32)) ? QuantumVec
                                                                : JobVecW'(load_cfg_q.out_size);
      2'd2:
      ring_cap = (load_cfg_q.out_size >= RingSizeW'(64)) ? QuantumVec
                                                                : JobVecW'(load_cfg_q.out_size >> 1);
      default:
      ring_cap = (load_cfg_q.out_size >= RingSizeW'(96)) ? QuantumVec
                                                                   : JobVecW'(third >> ThirdShift);
    endcase

    left = load_meta_q.hdr.count - load_index_q;
    left_cap = (left >= TileVecW'(QuantumVectors)) ? QuantumVec : JobVecW'(left);
    deficit_vec = (load_deficit_q >= DeficitW'(QuantumVectors)) ? QuantumVec
                                                                : JobVecW'(load_deficit_q);
    present_cap = (load_present_q >= VecCountW'(QuantumVectors)) ? QuantumVec
                                                                  : JobVecW'(load_present_q);

    size_limit = ring_cap;
    if (left_cap < size_limit) begin
      size_limit = left_cap;
    end
    if (deficit_vec < size_limit) begin
      size_limit = deficit_vec;
    end
    size_next = (present_cap < size_limit) ? present_cap : size_limit;
  end

  // ===========================================================================
  // Job check
  // ===========================================================================

  logic        [  JobRecW-1:0] job_rec;
  logic        [  JobRecW-1:0] limit_rec;
  logic        [ RdBeatsW-1:0] job_rd;
  logic        [RingSizeW-1:0] out_room;
  logic                        job_first;
  logic                        job_last;
  logic                        eligible;
  logic                        starved;
  logic        [  InAddrW-1:0] rd_offset;
  logic        [RingSizeW-1:0] rd_sum;
  logic        [RingSizeW-1:0] out_sum;
  mzd_job_t                    job_next;
  mzd_rd_req_t                 rd_next;

  always_comb begin
    job_rec = JobRecW'(size_q) * JobRecW'(rec_per_vec_q);
    job_rd = RdBeatsW'(size_q) * RdBeatsW'(load_meta_q.vec_beats);
    out_room = load_cfg_q.out_size - out_used_q[turn_cell_q];
    job_first = load_index_q == '0;
    job_last = (load_index_q + TileVecW'(size_q)) == load_meta_q.hdr.count;

    eligible = cell_state_i[turn_cell_q] == CellActive && load_ready_q && !jobs_full_i[turn_cell_q]
               && !present_zero_q && !partial_q && size_q != '0
               && RingSizeW'(job_rec) <= out_room;

    // input is all that keeps a whole job back
    limit_rec = JobRecW'(limit_q) * JobRecW'(rec_per_vec_q);
    starved = partial_q && !load_stalled_q && load_ready_q && !jobs_full_i[turn_cell_q]
              && RingSizeW'(limit_rec) <= out_room;

    rd_offset = job_first ? load_meta_q.vec_offset : load_rd_ptr_q;
    rd_sum = RingSizeW'(rd_offset) + RingSizeW'(job_rd);
    out_sum = RingSizeW'(load_out_ptr_q) + RingSizeW'(job_rec);

    job_next = '0;
    job_next.cell_id = CellW'(turn_cell_q);
    job_next.nt_m1 = load_meta_q.hdr.nt_m1;
    job_next.nr_m1 = load_meta_q.hdr.nr_m1;
    job_next.bits_axis_m1 = load_cfg_q.bits_axis_m1;
    job_next.k = load_cfg_q.k;
    job_next.order_complex = load_cfg_q.order_complex;
    job_next.clip = load_cfg_q.clip;
    job_next.priors = load_meta_q.hdr.priors;
    job_next.reuse_order = load_meta_q.hdr.reuse_order;
    job_next.prior_beats = load_meta_q.hdr.prior_beats;
    job_next.vec_beats = load_meta_q.vec_beats;
    job_next.vectors = size_q;
    job_next.first_index = load_index_q[IndexW-1:0];
    job_next.tag = load_meta_q.hdr.tag;
    job_next.out_base = load_cfg_q.out_base;
    job_next.out_size = load_cfg_q.out_size;
    job_next.out_offset = load_out_ptr_q;

    rd_next = '0;
    rd_next.cell_id = CellW'(turn_cell_q);
    rd_next.offset = rd_offset;
    rd_next.beats = job_rd;
  end

  // An ordinary or resumed turn waits for the context of its current tile,
  // unless a cell is due to start early. Prep takes the rest of a started
  // grant first, so the wait is bounded by the prep time of that grant.
  logic prep_wait;

  assign prep_wait = !turn_early_q && !load_ready_q && !present_zero_q && load_deficit_q != '0
                  && !early_valid;

  // ===========================================================================
  // Engine choice and issue
  // ===========================================================================

  logic [NumEngines-1:0] engine_ok;
  logic [EngineIdxW-1:0] engine_pick;
  logic                  turn_active;
  logic                  commit;
  logic                  job_fire;
  logic                  rd_fire;
  logic                  issue_done;

  always_comb begin
    engine_ok    = job_ready_i & engine_space_i;
    engine_found = |engine_ok;
    engine_pick  = '0;
    for (int e = NumEngines - 1; e >= 0; e--) begin
      if (engine_ok[e]) begin
        engine_pick = EngineIdxW'(e);
      end
    end
  end

  assign turn_active = cell_state_i[turn_cell_q] == CellActive;
  assign commit      = turn_state_q == JobSelect && turn_active && engine_found;
  assign job_fire    = job_pend_q && job_ready_i[issue_engine_q];
  assign rd_fire     = rd_pend_q && rd_req_ready_i[issue_engine_q];
  assign issue_done  = (!job_pend_q || job_fire) && (!rd_pend_q || rd_fire);

  always_comb begin
    for (int unsigned e = 0; e < NumEngines; e++) begin
      job_valid_o[e]    = job_pend_q && issue_engine_q == EngineIdxW'(e);
      rd_req_valid_o[e] = rd_pend_q && issue_engine_q == EngineIdxW'(e);
      job_o[e]          = job_q;
      rd_req_o[e]       = rd_q;
    end
  end

  assign dispatch_valid_o   = commit;
  assign dispatch_cell_o    = CellW'(turn_cell_q);
  assign dispatch_engine_o  = engine_pick;
  assign dispatch_last_o    = last_q;
  assign dispatch_release_o = release_q;
  assign dispatch_rec_o     = rec_q;

  assign accept_valid_o     = job_fire;
  assign accept_engine_o    = issue_engine_q;
  assign accept_cell_o      = job_q.cell_id;
  assign accept_slot_o      = load_slot_q;

  // ===========================================================================
  // Turn state machine
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_state_q   <= TurnIdle;
      turn_cell_q    <= CellIdxW'(NumCells - 1);
      turn_early_q   <= 1'b0;
      issue_engine_q <= '0;
      job_pend_q     <= 1'b0;
      rd_pend_q      <= 1'b0;
    end else begin
      unique case (turn_state_q)
        TurnIdle: begin
          if (early_valid) begin
            turn_cell_q  <= early_pick;
            turn_early_q <= 1'b1;
            turn_state_q <= TurnStart;
          end else if (resume_valid) begin
            turn_cell_q  <= resume_pick;
            turn_early_q <= 1'b0;
            turn_state_q <= TurnStart;
          end else if (candidate_valid) begin
            turn_cell_q  <= candidate_pick;
            turn_early_q <= 1'b0;
            turn_state_q <= TurnStart;
          end
        end
        // A turn whose cell leaves ACTIVE for even one cycle is dropped before
        // commit. A flush can complete and the cell be enabled again while a
        // job is in load, size or check, and that job belongs to the old epoch.
        TurnStart: turn_state_q <= turn_active ? JobLoad : TurnIdle;
        JobLoad:   turn_state_q <= turn_active ? JobSize : TurnIdle;
        JobSize:   turn_state_q <= turn_active ? JobCheck : TurnIdle;
        // A job that cannot be issued ends the turn, except while its context
        // is in prep.
        JobCheck: begin
          if (eligible) begin
            turn_state_q <= JobSelect;
          end else if (prep_wait && turn_active) begin
            turn_state_q <= JobLoad;
          end else begin
            turn_state_q <= TurnIdle;
          end
        end
        JobSelect: begin
          if (!turn_active) begin
            turn_state_q <= TurnIdle;
          end else if (engine_found) begin
            issue_engine_q <= engine_pick;
            job_pend_q     <= 1'b1;
            rd_pend_q      <= 1'b1;
            turn_state_q   <= JobIssue;
          end
        end
        JobIssue: begin
          if (job_fire) begin
            job_pend_q <= 1'b0;
          end
          if (rd_fire) begin
            rd_pend_q <= 1'b0;
          end
          if (issue_done) begin
            turn_state_q <= turn_early_q ? TurnIdle : JobLoad;
          end
        end
        default:   turn_state_q <= TurnIdle;
      endcase
    end
  end

  // ===========================================================================
  // Job pipeline registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_cfg_q        <= '0;
      load_meta_q       <= '0;
      load_slot_q       <= '0;
      load_ready_q      <= 1'b0;
      load_present_q    <= '0;
      load_index_q      <= '0;
      load_deficit_q    <= '0;
      load_stalled_q    <= 1'b0;
      load_unreleased_q <= 1'b0;
      load_rd_ptr_q     <= '0;
      load_out_ptr_q    <= '0;
      size_q            <= '0;
      limit_q           <= '0;
      rec_per_vec_q     <= '0;
      partial_q         <= 1'b0;
      present_zero_q    <= 1'b0;
      last_q            <= 1'b0;
      release_q         <= '0;
      rec_q             <= '0;
      rd_next_q         <= '0;
      out_next_q        <= '0;
    end else begin
      if (turn_state_q == JobLoad) begin
        load_cfg_q        <= cell_cfg_i[turn_cell_q];
        load_meta_q       <= cur_meta_i[turn_cell_q];
        load_slot_q       <= cur_slot_i[turn_cell_q];
        load_ready_q      <= cur_ready_i[turn_cell_q];
        load_present_q    <= vec_count_q[turn_cell_q] - dispatched_q[turn_cell_q];
        load_index_q      <= next_index_q[turn_cell_q];
        load_deficit_q    <= deficit_q[turn_cell_q];
        load_stalled_q    <= stalled_q[turn_cell_q];
        load_unreleased_q <= unreleased_i[turn_cell_q];
        load_rd_ptr_q     <= rd_ptr_q[turn_cell_q];
        load_out_ptr_q    <= out_ptr_q[turn_cell_q];
      end

      if (turn_state_q == JobSize) begin
        size_q         <= size_next;
        limit_q        <= size_limit;
        rec_per_vec_q  <= rec_per_vec;
        // a short job only when no release of the cell can still make room
        partial_q      <= present_cap < size_limit && !(load_stalled_q && !load_unreleased_q);
        present_zero_q <= load_present_q == '0;
      end

      if (turn_state_q == JobCheck) begin
        last_q <= job_last;
        release_q <= RelBeatsW'(job_rd) + (job_first ? RelBeatsW'(load_meta_q.hdr_beats) : '0);
        rec_q <= RecBeatsW'(job_rec);
        rd_next_q  <= (rd_sum >= load_cfg_q.in_size) ? InAddrW'(rd_sum - load_cfg_q.in_size)
                                                      : InAddrW'(rd_sum);
        out_next_q <= (out_sum >= load_cfg_q.out_size) ? OutAddrW'(out_sum - load_cfg_q.out_size)
                                                        : OutAddrW'(out_sum);
      end
    end
  end

  // descriptors are datapath only
  always_ff @(posedge clk_i) begin
    if (turn_state_q == JobCheck) begin
      job_q <= job_next;
      rd_q  <= rd_next;
    end
  end

  // ===========================================================================
  // Per-cell accounting
  // ===========================================================================

  // vectors of ready contexts not yet issued
  logic [NumCells-1:0][ReadyVecW-1:0] ready_now;

  always_comb begin
    for (int unsigned c = 0; c < NumCells; c++) begin
      ready_now[c] = vectors_ready_i[c] - ReadyVecW'(next_index_q[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q    <= '0;
      vec_count_q  <= '0;
      dispatched_q <= '0;
      next_index_q <= '0;
      rd_ptr_q     <= '0;
      out_ptr_q    <= '0;
      out_used_q   <= '0;
      stalled_q    <= '0;
      cut_q        <= '0;
    end else begin
      vec_count_q <= vec_count_i;
      stalled_q   <= in_stalled_i;

      for (int unsigned c = 0; c < NumCells; c++) begin
        if (cell_reset_i[c]) begin
          deficit_q[c]    <= '0;
          cut_q[c]        <= 1'b0;
          dispatched_q[c] <= '0;
          next_index_q[c] <= '0;
          rd_ptr_q[c]     <= '0;
          out_ptr_q[c]    <= '0;
          out_used_q[c]   <= '0;
        end else begin
          // deficit
          if (cell_state_i[c] != CellActive) begin
            deficit_q[c] <= '0;
            cut_q[c]     <= 1'b0;
          end else if (turn_cell_q == CellIdxW'(c)) begin
            // an early turn holds one quantum for its single job
            if (turn_state_q == TurnStart) begin
              deficit_q[c] <= turn_early_q ? DeficitW'(QuantumVectors) : start_deficit[c];
              cut_q[c]     <= 1'b0;
            end else if (turn_state_q == JobCheck && !eligible
                         && (present_zero_q || starved || turn_early_q)) begin
              deficit_q[c] <= '0;
            end else if (commit) begin
              deficit_q[c] <= turn_early_q ? '0 : deficit_q[c] - DeficitW'(size_q);
            end
            if (turn_state_q == JobCheck && !turn_early_q && !load_ready_q && !present_zero_q
                && !prep_wait && deficit_q[c] != '0) begin
              cut_q[c] <= 1'b1;
            end
          end

          // vectors, tile index and ring pointers
          if (commit && turn_cell_q == CellIdxW'(c)) begin
            dispatched_q[c] <= dispatched_q[c] + VecCountW'(size_q);
            next_index_q[c] <= last_q ? '0 : next_index_q[c] + TileVecW'(size_q);
            rd_ptr_q[c]     <= rd_next_q;
            out_ptr_q[c]    <= out_next_q;
          end

          // output ring reservation
          out_used_q[c] <= out_used_q[c]
              + ((commit && turn_cell_q == CellIdxW'(c)) ? RingSizeW'(rec_q) : '0)
              - ((out_free_valid_i && out_free_cell_i == CellW'(c)) ? RingSizeW'(out_free_beats_i) : '0);
        end
      end
    end
  end

  // ===========================================================================
  // Tiles wanted from prep
  // ===========================================================================

  // A cell wants the vectors that its current grant needs beyond its ready
  // contexts and the tiles in prep, and once those are held, the vectors of
  // its next grant.
  localparam int unsigned OwedW = ReadyVecW + 2;

  logic [NumCells-1:0][PrepWantW-1:0] want;
  logic [NumCells-1:0]                want_current;
  logic [NumCells-1:0]                servable;
  logic [NumCells-1:0]                starting;

  always_comb begin
    for (int unsigned c = 0; c < NumCells; c++) begin
      logic signed [OwedW-1:0] owed;
      logic signed [OwedW-1:0] next_grant;

      owed = $signed(OwedW'(deficit_q[c]) - OwedW'(ready_now[c]) - OwedW'(vectors_reserved_i[c]));
      next_grant = owed + $signed(OwedW'({cell_cfg_i[c].weight, QuantumW'(0)}));
      want_current[c] = owed > 0;
      if (owed > 0) begin
        want[c] = PrepWantW'(owed);
      end else if (next_grant > 0) begin
        want[c] = PrepWantW'(next_grant);
      end else begin
        want[c] = '0;
      end

      // input beyond the held contexts, so a header prep can take
      servable[c] = slot_free_i[c] && present[c] > VecCountW'(ready_now[c])
          + VecCountW'(vectors_reserved_i[c]);
      starting[c] = fresh_q[c] && servable[c] && tiles_ready_i[c] == '0
                 && tiles_reserved_i[c] == '0;
    end
  end

  // The first tile of a cell that starts after an idle spell comes first, so
  // its start does not wait for the grants of the other cells. Then comes the
  // rest of a grant that has started. A next grant is asked for in the order
  // of the turns that will use it: a cell asks only while no cell that comes
  // before it in the round, counted from the cell of the last ordinary turn,
  // wants vectors that prep can take now. Prep visits cells in cell order, so
  // it would otherwise fill the cells that follow its last visit and leave the
  // next turns short. A cell without input beyond its contexts holds nobody
  // back, because its next header may not have arrived.
  logic [NumCells-1:0]                need;
  logic [NumCells-1:0]                earlier_need;
  logic [CellIdxW-1:0]                round_cell_q;
  logic [NumCells-1:0][PrepWantW-1:0] want_q;

  logic                               current_wait;
  logic                               start_wait;

  always_comb begin
    current_wait = 1'b0;
    start_wait   = |starting;
    for (int unsigned c = 0; c < NumCells; c++) begin
      need[c] = want[c] != '0 && servable[c];
      current_wait = current_wait | (want_current[c] && servable[c]);
    end
    // cells in round order from the one after round_cell_q, up to c
    for (int unsigned c = 0; c < NumCells; c++) begin
      logic reached;
      earlier_need[c] = 1'b0;
      reached = 1'b0;
      for (int unsigned step = 1; step <= NumCells; step++) begin
        logic [CellIdxW:0] other;
        other = (CellIdxW + 1)'(round_cell_q) + (CellIdxW + 1)'(step);
        if (other >= (CellIdxW + 1)'(NumCells)) begin
          other = other - (CellIdxW + 1)'(NumCells);
        end
        if (other == (CellIdxW + 1)'(c)) begin
          reached = 1'b1;
        end
        if (!reached) begin
          earlier_need[c] = earlier_need[c] | need[CellIdxW'(other)];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_q       <= '0;
      round_cell_q <= CellIdxW'(NumCells - 1);
    end else begin
      if (turn_go && !early_valid && !resume_valid && candidate_valid) begin
        round_cell_q <= candidate_pick;
      end
      for (int unsigned c = 0; c < NumCells; c++) begin
        if (!starting[c] && (start_wait || (!want_current[c] && (current_wait || earlier_need[c]))))
        begin
          want_q[c] <= '0;
        end else begin
          want_q[c] <= want[c];
        end
      end
    end
  end

  assign prep_want_o = want_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_pend_q && !job_ready_i[issue_engine_q] |=> job_pend_q && $stable(
      job_q
  ));

  a_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_pend_q && !rd_req_ready_i[issue_engine_q] |=> rd_pend_q && $stable(
      rd_q
  ));

  a_job_size_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit |-> size_q != '0 && size_q <= QuantumVec && DeficitW'(size_q) <= deficit_q[turn_cell_q]);

  a_job_fits_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit |-> RingSizeW'(rec_q) + out_used_q[turn_cell_q] <= load_cfg_q.out_size);

  a_turn_waits_for_prep_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      turn_state_q == JobCheck && !eligible && !(prep_wait && turn_active)
      |=> turn_state_q == TurnIdle);

  a_early_single_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      turn_state_q == JobIssue && turn_early_q && issue_done |=> turn_state_q == TurnIdle);

  a_early_after_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      turn_state_q == TurnIdle && early_valid
      |-> fresh_q[early_pick] && age_q[early_pick] == StartWaitW'(StartWait));

  a_early_no_deficit_left :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      turn_early_q && turn_state_q == JobIssue |-> deficit_q[turn_cell_q] == '0);

  logic [DeficitW-1:0] turn_deficit;
  assign turn_deficit = deficit_q[turn_cell_q];

  a_prep_keeps_deficit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      turn_state_q == JobCheck && turn_active && !load_ready_q && !present_zero_q
      |=> turn_deficit == $past(
      turn_deficit
  ));

  a_accept_cell :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_fire |-> job_q.cell_id == rd_q.cell_id);

  a_cut_turn_no_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      turn_state_q == TurnStart && turn_active && cut_q[turn_cell_q] && turn_deficit != '0
      |=> turn_deficit <= $past(
      turn_deficit
  ));

  // a turn that starts with its deficit in ready contexts never meets one in prep
  logic [NumCells-1:0][ReadyVecW-1:0] ready_q;
  logic                               turn_covered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q        <= '0;
      turn_covered_q <= 1'b0;
    end else begin
      ready_q <= ready_now;
      if (turn_state_q == TurnStart) begin
        turn_covered_q <= !turn_early_q
            && ready_q[turn_cell_q] >= ReadyVecW'(start_deficit[turn_cell_q]);
      end
    end
  end

  a_covered_turn_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      turn_state_q == JobCheck && turn_active && turn_covered_q && turn_deficit != '0
      |-> load_ready_q);

  for (genvar c = 0; c < NumCells; c++) begin : g_cell_assert
    a_deficit_capped :
    assert property (@(posedge clk_i) disable iff (!rst_ni) deficit_q[c] <= DeficitW'(DeficitMax));
  end

  a_free_not_above_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_free_valid_i && cell_state_i[out_free_cell_i[CellIdxW-1:0]] != CellDisabled
      |-> RingSizeW'(out_free_beats_i) <= out_used_q[out_free_cell_i[CellIdxW-1:0]]);
`endif

endmodule
