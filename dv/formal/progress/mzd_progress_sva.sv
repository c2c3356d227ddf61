// =============================================================================
// mzd_progress_sva.sv : bound checker for DWRR progress
// =============================================================================

module mzd_progress_sva
  import mzd_pkg::*;
#(
    parameter  mzd_pkg::mzd_cfg_t Cfg        = mzd_pkg::MzdCfgDefault,
    localparam int unsigned       NumCells   = Cfg.num_cells,
    localparam int unsigned       NumEngines = Cfg.num_engines,
    localparam int unsigned       CellIdxW   = mzd_cell_idx_w(Cfg.num_cells),
    localparam int unsigned       RecBeatsW  = OutAddrW + 1,
    localparam int unsigned       DeficitW   = 8
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input mzd_cell_cfg_t   [  NumCells-1:0]                cell_cfg_i,
    input mzd_cell_state_e [  NumCells-1:0]                cell_state_i,
    input logic            [  NumCells-1:0]                cell_reset_i,
    input logic            [  NumCells-1:0][VecCountW-1:0] vec_count_i,
    input logic            [  NumCells-1:0]                cur_ready_i,
    input logic            [  NumCells-1:0]                jobs_full_i,
    input logic            [NumEngines-1:0]                engine_space_i,
    input logic            [NumEngines-1:0]                job_valid_i,
    input mzd_job_t        [NumEngines-1:0]                job_i,
    input logic            [NumEngines-1:0]                job_ready_i,
    input logic            [NumEngines-1:0]                rd_req_valid_i,
    input logic            [NumEngines-1:0]                rd_req_ready_i,
    input logic                                            dispatch_valid_i,
    input logic            [     CellW-1:0]                dispatch_cell_i,
    input logic            [ RecBeatsW-1:0]                dispatch_rec_i,
    input logic                                            out_free_valid_i,
    input logic            [     CellW-1:0]                out_free_cell_i,
    input logic            [ RecBeatsW-1:0]                out_free_beats_i,
    // DWRR turn
    input logic            [           2:0]                turn_state_i,
    input logic            [  CellIdxW-1:0]                turn_cell_i,
    input logic                                            turn_early_i,
    input logic            [  NumCells-1:0][ DeficitW-1:0] deficit_i,
    input logic            [  NumCells-1:0]                candidate_i,
    input logic                                            load_ready_i,
    input logic            [ VecCountW-1:0]                load_present_i,
    input logic                                            prep_wait_i,
    // jobs ahead of the round and resumed turns
    input logic                                            early_valid_i,
    input logic            [  CellIdxW-1:0]                early_pick_i,
    input logic                                            resume_valid_i,
    input logic            [  CellIdxW-1:0]                resume_pick_i
);

  localparam int unsigned WaitW = 16;
  localparam int unsigned RoomMax = QuantumVectors * RecBeatsMax;

  // encodings of turn_state_e in mzd_sched_dwrr
  localparam logic [2:0] TurnIdle = 3'd0;
  localparam logic [2:0] TurnStart = 3'd1;
  localparam logic [2:0] JobLoad = 3'd2;
  localparam logic [2:0] JobSize = 3'd3;
  localparam logic [2:0] JobCheck = 3'd4;
  localparam logic [2:0] JobSelect = 3'd5;
  localparam int unsigned JobCost = 5;

  // ===========================================================================
  // Cell accounting from the ports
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
          if (dispatch_valid_i && dispatch_cell_i == CellW'(c)) begin
            // every engine port carries the same descriptor
            dispatched_q[c] <= dispatched_q[c] + VecCountW'(job_i[0].vectors);
          end
          out_used_q[c] <= out_used_q[c]
              + ((dispatch_valid_i && dispatch_cell_i == CellW'(c)) ? RingSizeW'(dispatch_rec_i) : '0)
              - ((out_free_valid_i && out_free_cell_i == CellW'(c)) ? RingSizeW'(out_free_beats_i)
                                                                     : '0);
        end
      end
    end
  end

  // ===========================================================================
  // Eligible cells and wait counters
  // ===========================================================================

  logic                           turn_active;
  logic [DeficitW-1:0]            turn_deficit;
  logic                           held;
  logic                           reload_q;
  logic                           resumed_q;
  logic                           cut_now;
  logic [NumCells-1:0]            frozen;
  logic [NumCells-1:0]            waiting;
  logic [NumCells-1:0]            served;
  logic [NumCells-1:0][WaitW-1:0] bound;
  logic [NumCells-1:0][WaitW-1:0] wait_q;

  always_comb begin
    turn_active = cell_state_i[turn_cell_i] == CellActive;
    turn_deficit = deficit_i[turn_cell_i];

    // No engine can take a job, in the idle state or for the selected job, a
    // job or read handshake is pending, or the turn loads its job again while
    // it waits for prep. The formal harness bounds those waits by the latency
    // of its prep model.
    held = ((turn_state_i == TurnIdle || (turn_state_i == JobSelect && turn_active))
            && (job_ready_i & engine_space_i) == '0)
        || (job_valid_i & ~job_ready_i) != '0 || (rd_req_valid_i & ~rd_req_ready_i) != '0
        || (reload_q && (turn_state_i == JobLoad || turn_state_i == JobSize
                         || turn_state_i == JobCheck));

    // a wait for prep that a job ahead of the round cuts
    cut_now = turn_state_i == JobCheck && turn_active && !turn_early_i && !load_ready_i
           && load_present_i != '0 && turn_deficit != '0 && early_valid_i;

    for (int c = 0; c < NumCells; c++) begin
      logic [RingSizeW-1:0] out_size;
      logic [RingSizeW-1:0] room_needed;

      out_size = cell_cfg_i[c].out_size;
      room_needed = (out_size < RingSizeW'(RoomMax)) ? out_size : RingSizeW'(RoomMax);

      // a cell whose turn its contexts do not yet hold waits for prep, as a
      // cell whose current context is in prep does
      waiting[c] = cell_state_i[c] == CellActive && cur_ready_i[c] && !jobs_full_i[c]
                && vec_count_i[c] - dispatched_q[c] >= VecCountW'(QuantumVectors)
                && out_used_q[c] <= out_size && out_size - out_used_q[c] >= room_needed
                && candidate_i[c];

      served[c] = 1'b0;
      for (int e = 0; e < NumEngines; e++) begin
        if (job_valid_i[e] && job_ready_i[e] && job_i[e].cell_id == CellW'(c)) begin
          served[c] = 1'b1;
        end
      end

      // jobs of other cells ahead of the round, the checks they cut and the
      // restart of the cut turns, as in progress_formal.sv
      frozen[c] = (turn_state_i == TurnIdle && early_valid_i && int'(early_pick_i) != c)
          || (turn_state_i != TurnIdle && turn_early_i && int'(turn_cell_i) != c)
          || (cut_now && int'(turn_cell_i) != c)
          || (turn_state_i == TurnIdle && !early_valid_i && resume_valid_i
              && int'(resume_pick_i) != c)
          || (resumed_q && (turn_state_i == TurnStart || turn_state_i == JobLoad
                            || turn_state_i == JobSize) && int'(turn_cell_i) != c);

      // the bound of progress_formal.sv with waits for prep held, a job of
      // five cycles: per other cell, the rest of a turn and a grant of
      // one-vector jobs
      bound[c] = WaitW'(11);
      for (int other = 0; other < NumCells; other++) begin
        if (other != c) begin
          bound[c] = bound[c] + WaitW'(64 * JobCost * (int'(cell_cfg_i[other].weight) + 1));
        end
      end
    end
  end

  // a check that waits for prep sends the turn back to its load, and a
  // resumed turn restarts up to its first check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reload_q  <= 1'b0;
      resumed_q <= 1'b0;
    end else begin
      if (turn_state_i == JobCheck) begin
        reload_q <= prep_wait_i && turn_active;
      end else if (turn_state_i == TurnIdle || turn_state_i == TurnStart) begin
        reload_q <= 1'b0;
      end

      if (turn_state_i == TurnIdle) begin
        resumed_q <= !early_valid_i && resume_valid_i;
      end else if (turn_state_i == JobCheck) begin
        resumed_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (!waiting[c] || served[c]) begin
          wait_q[c] <= '0;
        end else if (!held && !frozen[c]) begin
          wait_q[c] <= wait_q[c] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    a_progress :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q[c] <= bound[c]);
  end

  // a check that finds the context in prep ends the turn only when a job
  // ahead of the round is due, and the cell keeps its deficit
  a_prep_ends_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      turn_state_i == JobCheck && !load_ready_i && !prep_wait_i |=> turn_state_i == TurnIdle);

  a_prep_keeps_deficit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      turn_state_i == JobCheck && turn_active && !load_ready_i && load_present_i != '0
      |=> turn_deficit == $past(
      turn_deficit
  ));

endmodule

bind mzd_sched mzd_progress_sva #(
    .Cfg(Cfg)
) u_progress_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cell_cfg_i      (cell_cfg_i),
    .cell_state_i    (state_q),
    .cell_reset_i    (cell_reset),
    .vec_count_i     (vec_count_i),
    .cur_ready_i     (cur_ready),
    .jobs_full_i     (jobs_full),
    .engine_space_i  (ref_space & queue_space),
    .job_valid_i     (job_valid_o),
    .job_i           (job_o),
    .job_ready_i     (job_ready_i),
    .rd_req_valid_i  (rd_req_valid_o),
    .rd_req_ready_i  (rd_req_ready_i),
    .dispatch_valid_i(dispatch_valid),
    .dispatch_cell_i (dispatch_cell),
    .dispatch_rec_i  (dispatch_rec),
    .out_free_valid_i(out_free_valid_i),
    .out_free_cell_i (out_free_cell_i),
    .out_free_beats_i(out_free_beats_i),
    .turn_state_i    (u_dwrr.turn_state_q),
    .turn_cell_i     (u_dwrr.turn_cell_q),
    .turn_early_i    (u_dwrr.turn_early_q),
    .deficit_i       (u_dwrr.deficit_q),
    .candidate_i     (u_dwrr.backlogged),
    .load_ready_i    (u_dwrr.load_ready_q),
    .prep_wait_i     (u_dwrr.prep_wait),
    .load_present_i  (u_dwrr.load_present_q),
    .early_valid_i   (u_dwrr.early_valid),
    .early_pick_i    (u_dwrr.early_pick),
    .resume_valid_i  (u_dwrr.resume_valid),
    .resume_pick_i   (u_dwrr.resume_pick)
);
