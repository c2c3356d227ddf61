// =============================================================================
// mzd_sched.sv : cell states, context slots and DWRR job dispatch
// =============================================================================

module mzd_sched
  import mzd_pkg::*;
#(
    parameter  mzd_pkg::mzd_cfg_t Cfg        = mzd_pkg::MzdCfgDefault,
    localparam int unsigned       NumCells   = Cfg.num_cells,
    localparam int unsigned       NumEngines = Cfg.num_engines,
    localparam int unsigned       EngineIdxW = (NumEngines > 1) ? $clog2(NumEngines) : 1,
    localparam int unsigned       CellIdxW   = mzd_cell_idx_w(Cfg.num_cells)
) (
    input  logic                                             clk_i,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions reads the asynchronous reset
    input  logic                                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  mzd_cell_cfg_t   [   NumCells-1:0]                cell_cfg_i,
    input  logic            [   NumCells-1:0]                ctl_enable_i,
    input  logic            [   NumCells-1:0]                ctl_disable_i,
    input  logic            [   NumCells-1:0]                ctl_flush_i,
    output mzd_cell_state_e [   NumCells-1:0]                cell_state_o,
    // ingress
    output logic            [   NumCells-1:0]                cell_accept_o,
    output logic            [   NumCells-1:0]                cell_enabled_o,
    output logic            [   NumCells-1:0]                cell_init_o,
    output logic            [   NumCells-1:0]                cell_clear_o,
    input  logic            [   NumCells-1:0]                ev_fault_i,
    input  logic            [   NumCells-1:0][VecCountW-1:0] vec_count_i,
    input  logic            [   NumCells-1:0]                in_stalled_i,
    output logic                                             release_valid_o,
    output logic            [      CellW-1:0]                release_cell_o,
    output logic            [      InAddrW:0]                release_beats_o,
    output logic            [ NumEngines-1:0]                rd_req_valid_o,
    output mzd_rd_req_t     [ NumEngines-1:0]                rd_req_o,
    input  logic            [ NumEngines-1:0]                rd_req_ready_i,
    input  logic            [ NumEngines-1:0]                rd_done_i,
    // prep
    output logic            [   NumCells-1:0]                slot_free_o,
    input  logic                                             slot_take_valid_i,
    input  logic            [      CellW-1:0]                slot_take_cell_i,
    input  logic                                             slot_count_valid_i,
    input  logic            [      CellW-1:0]                slot_count_cell_i,
    input  logic            [   TileVecW-1:0]                slot_count_i,
    input  logic                                             ctx_wr_valid_i,
    input  logic            [      CellW-1:0]                ctx_wr_cell_i,
    input  logic            [CtxWordIdxW-1:0]                ctx_wr_word_i,
    input  logic            [   CtxWordW-1:0]                ctx_wr_data_i,
    output logic                                             ctx_wr_ready_o,
    input  logic                                             ctx_done_valid_i,
    input  logic            [      CellW-1:0]                ctx_done_cell_i,
    input  mzd_tile_meta_t                                   ctx_done_meta_i,
    input  logic            [   NumCells-1:0]                prep_busy_i,
    output logic            [   NumCells-1:0][PrepWantW-1:0] prep_want_o,
    // engines
    output logic            [ NumEngines-1:0]                job_valid_o,
    output mzd_job_t        [ NumEngines-1:0]                job_o,
    input  logic            [ NumEngines-1:0]                job_ready_i,
    output logic            [ NumEngines-1:0]                ctx_valid_o,
    output mzd_ctx_word_t   [ NumEngines-1:0]                ctx_o,
    input  logic            [ NumEngines-1:0]                ctx_ready_i,
    input  logic            [ NumEngines-1:0]                job_done_i,
    // llr
    output logic                                             commit_valid_o,
    output logic            [      CellW-1:0]                commit_cell_o,
    output logic            [     OutAddrW:0]                commit_beats_o,
    input  logic                                             out_free_valid_i,
    input  logic            [      CellW-1:0]                out_free_cell_i,
    input  logic            [     OutAddrW:0]                out_free_beats_i,
    input  logic            [   NumCells-1:0]                drain_busy_i,
    output logic            [   NumCells-1:0]                out_flush_o
);

  localparam int unsigned RelBeatsW = InAddrW + 1;
  localparam int unsigned RecBeatsW = OutAddrW + 1;
  localparam int unsigned ReadyVecW = $clog2(CtxSlots * TileVecMax + 1);

  // ===========================================================================
  // Cell state machines
  // ===========================================================================

  mzd_cell_state_e [NumCells-1:0] state_q;
  logic            [NumCells-1:0] enable_go;
  logic            [NumCells-1:0] flush_go;
  logic            [NumCells-1:0] flush_done;
  logic            [NumCells-1:0] cell_reset;
  logic            [NumCells-1:0] jobs_empty;
  logic            [NumCells-1:0] init_q;
  logic            [NumCells-1:0] clear_q;

  always_comb begin
    for (int unsigned c = 0; c < NumCells; c++) begin
      enable_go[c] = state_q[c] == CellDisabled && ctl_enable_i[c];
      flush_go[c]  = (state_q[c] == CellActive || state_q[c] == CellFaulted)
                  && (ctl_disable_i[c] || ctl_flush_i[c]);

      // prep, engines, LLR pipelines and drain all clear of the cell
      flush_done[c] = state_q[c] == CellFlushing && !prep_busy_i[c] && jobs_empty[c]
                   && !drain_busy_i[c]
                   && !(slot_take_valid_i && slot_take_cell_i == CellW'(c))
                   && !(ctx_wr_valid_i && ctx_wr_cell_i == CellW'(c))
                   && !(ctx_done_valid_i && ctx_done_cell_i == CellW'(c));

      cell_reset[c] = enable_go[c] || flush_done[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: CellDisabled};
      init_q  <= '0;
      clear_q <= '0;
    end else begin
      init_q  <= enable_go;
      clear_q <= flush_done;
      for (int unsigned c = 0; c < NumCells; c++) begin
        unique case (state_q[c])
          CellDisabled: begin
            if (enable_go[c]) begin
              state_q[c] <= CellActive;
            end
          end
          CellActive: begin
            if (flush_go[c]) begin
              state_q[c] <= CellFlushing;
            end else if (ev_fault_i[c]) begin
              state_q[c] <= CellFaulted;
            end
          end
          CellFaulted: begin
            if (flush_go[c]) begin
              state_q[c] <= CellFlushing;
            end
          end
          CellFlushing: begin
            if (flush_done[c]) begin
              state_q[c] <= CellDisabled;
            end
          end
          default: state_q[c] <= CellDisabled;
        endcase
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumCells; c++) begin
      cell_state_o[c]   = state_q[c];
      cell_accept_o[c]  = state_q[c] == CellActive;
      cell_enabled_o[c] = state_q[c] != CellDisabled;
    end
  end

  assign cell_init_o  = init_q;
  assign cell_clear_o = clear_q;
  assign out_flush_o  = clear_q;

  // ===========================================================================
  // Context slots
  // ===========================================================================

  logic           [  NumCells-1:0][ CtxSlotW-1:0] fill_slot;
  logic           [  NumCells-1:0]                fill_live;
  logic           [  NumCells-1:0]                cur_ready;
  logic           [  NumCells-1:0][ CtxSlotW-1:0] cur_slot;
  mzd_tile_meta_t [  NumCells-1:0]                cur_meta;
  logic           [  NumCells-1:0][   CtxSlotW:0] tiles_ready;
  logic           [  NumCells-1:0][ReadyVecW-1:0] vectors_ready;
  logic           [  NumCells-1:0][   CtxSlotW:0] tiles_reserved;
  logic           [  NumCells-1:0][ReadyVecW-1:0] vectors_reserved;
  logic           [  NumCells-1:0][ CtxSlots-1:0] slot_live;

  logic                                           dispatch_valid;
  logic           [     CellW-1:0]                dispatch_cell;
  logic           [EngineIdxW-1:0]                dispatch_engine;
  logic                                           dispatch_last;
  logic           [ RelBeatsW-1:0]                dispatch_release;
  logic           [ RecBeatsW-1:0]                dispatch_rec;

  logic                                           accept_valid;
  logic           [EngineIdxW-1:0]                accept_engine;
  logic           [     CellW-1:0]                accept_cell;
  logic           [  CtxSlotW-1:0]                accept_slot;

  logic                                           stream_end_valid;
  logic           [     CellW-1:0]                stream_end_cell;
  logic           [  CtxSlotW-1:0]                stream_end_slot;

  mzd_sched_slots #(
      .Cfg(Cfg)
  ) u_slots (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cell_state_i      (state_q),
      .cell_reset_i      (cell_reset),
      .slot_free_o       (slot_free_o),
      .slot_take_valid_i (slot_take_valid_i),
      .slot_take_cell_i  (slot_take_cell_i),
      .slot_count_valid_i(slot_count_valid_i),
      .slot_count_cell_i (slot_count_cell_i),
      .slot_count_i      (slot_count_i),
      .ctx_done_valid_i  (ctx_done_valid_i),
      .ctx_done_cell_i   (ctx_done_cell_i),
      .ctx_done_meta_i   (ctx_done_meta_i),
      .fill_slot_o       (fill_slot),
      .fill_live_o       (fill_live),
      .use_valid_i       (dispatch_valid),
      .use_cell_i        (dispatch_cell),
      .use_last_i        (dispatch_last),
      .cur_ready_o       (cur_ready),
      .cur_slot_o        (cur_slot),
      .cur_meta_o        (cur_meta),
      .stream_end_valid_i(stream_end_valid),
      .stream_end_cell_i (stream_end_cell),
      .stream_end_slot_i (stream_end_slot),
      .slot_live_o       (slot_live),
      .tiles_ready_o     (tiles_ready),
      .vectors_ready_o   (vectors_ready),
      .tiles_reserved_o  (tiles_reserved),
      .vectors_reserved_o(vectors_reserved)
  );

  // ===========================================================================
  // DWRR and job issue
  // ===========================================================================

  logic [  NumCells-1:0] jobs_full;
  logic [  NumCells-1:0] unreleased;
  logic [NumEngines-1:0] ref_space;
  logic [NumEngines-1:0] queue_space;

  mzd_sched_dwrr #(
      .Cfg(Cfg)
  ) u_dwrr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cell_cfg_i        (cell_cfg_i),
      .cell_state_i      (state_q),
      .cell_reset_i      (cell_reset),
      .vec_count_i       (vec_count_i),
      .in_stalled_i      (in_stalled_i),
      .unreleased_i      (unreleased),
      .cur_ready_i       (cur_ready),
      .cur_slot_i        (cur_slot),
      .cur_meta_i        (cur_meta),
      .jobs_full_i       (jobs_full),
      .jobs_empty_i      (jobs_empty),
      .engine_space_i    (ref_space & queue_space),
      .job_valid_o       (job_valid_o),
      .job_o             (job_o),
      .job_ready_i       (job_ready_i),
      .rd_req_valid_o    (rd_req_valid_o),
      .rd_req_o          (rd_req_o),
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
      .slot_free_i       (slot_free_o),
      .tiles_ready_i     (tiles_ready),
      .vectors_ready_i   (vectors_ready),
      .tiles_reserved_i  (tiles_reserved),
      .vectors_reserved_i(vectors_reserved),
      .prep_want_o       (prep_want_o)
  );

  // ===========================================================================
  // Context streams
  // ===========================================================================

  mzd_sched_stream #(
      .Cfg(Cfg)
  ) u_stream (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cell_state_i      (state_q),
      .fill_slot_i       (fill_slot),
      .slot_live_i       (slot_live),
      .ctx_wr_valid_i    (ctx_wr_valid_i),
      .ctx_wr_cell_i     (ctx_wr_cell_i),
      .ctx_wr_word_i     (ctx_wr_word_i),
      .ctx_wr_data_i     (ctx_wr_data_i),
      .ctx_wr_ready_o    (ctx_wr_ready_o),
      .push_valid_i      (accept_valid),
      .push_engine_i     (accept_engine),
      .push_cell_i       (accept_cell),
      .push_slot_i       (accept_slot),
      .queue_space_o     (queue_space),
      .ctx_valid_o       (ctx_valid_o),
      .ctx_o             (ctx_o),
      .ctx_ready_i       (ctx_ready_i),
      .stream_end_valid_o(stream_end_valid),
      .stream_end_cell_o (stream_end_cell),
      .stream_end_slot_o (stream_end_slot)
  );

  // ===========================================================================
  // Job FIFOs and retirement
  // ===========================================================================

  mzd_sched_retire #(
      .Cfg(Cfg)
  ) u_retire (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cell_reset_i      (cell_reset),
      .dispatch_valid_i  (dispatch_valid),
      .dispatch_cell_i   (dispatch_cell),
      .dispatch_engine_i (dispatch_engine),
      .dispatch_release_i(dispatch_release),
      .dispatch_rec_i    (dispatch_rec),
      .rd_done_i         (rd_done_i),
      .job_done_i        (job_done_i),
      .jobs_full_o       (jobs_full),
      .jobs_empty_o      (jobs_empty),
      .unreleased_o      (unreleased),
      .engine_space_o    (ref_space),
      .release_valid_o   (release_valid_o),
      .release_cell_o    (release_cell_o),
      .release_beats_o   (release_beats_o),
      .commit_valid_o    (commit_valid_o),
      .commit_cell_o     (commit_cell_o),
      .commit_beats_o    (commit_beats_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [CellIdxW-1:0] ctx_wr_index;
  assign ctx_wr_index = ctx_wr_cell_i[CellIdxW-1:0];

  a_fill_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_wr_valid_i && (state_q[ctx_wr_index] == CellActive || state_q[ctx_wr_index] == CellFaulted)
      |-> fill_live[ctx_wr_index]);

  a_stream_follows_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept_valid |-> job_valid_o[accept_engine] && job_ready_i[accept_engine]
      && job_o[accept_engine].cell_id == accept_cell);

  a_dispatch_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch_valid |-> state_q[dispatch_cell[CellIdxW-1:0]] == CellActive);

  a_enable_only_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ctl_enable_i & ~enable_go) == '0);

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine_assert
    a_job_valid_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        job_valid_o[e] && !job_ready_i[e] |=> job_valid_o[e]);

    a_rd_req_valid_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_req_valid_o[e] && !rd_req_ready_i[e] |=> rd_req_valid_o[e]);
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_cell_assert
    a_flush_waits_for_jobs :
    assert property (@(posedge clk_i) disable iff (!rst_ni) clear_q[c] |-> jobs_empty[c]);

    a_state_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(state_q[c]));
  end
`endif

endmodule
