// =============================================================================
// sched_links_formal.sv : proof harness for the links inside mzd_sched
// =============================================================================

module sched_links_formal
  import mzd_pkg::*;
(
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input mzd_cell_cfg_t  [            1:0]                cell_cfg_i,
    input logic           [            1:0]                ctl_enable_i,
    input logic           [            1:0]                ctl_disable_i,
    input logic           [            1:0]                ctl_flush_i,
    input logic           [            1:0]                ev_fault_i,
    input logic           [            1:0][VecCountW-1:0] vec_count_i,
    input logic           [            1:0]                in_stalled_i,
    input logic           [            1:0]                rd_req_ready_i,
    input logic           [            1:0]                rd_done_i,
    input logic                                            slot_take_valid_i,
    input logic           [      CellW-1:0]                slot_take_cell_i,
    input logic                                            slot_count_valid_i,
    input logic           [      CellW-1:0]                slot_count_cell_i,
    input logic           [   TileVecW-1:0]                slot_count_i,
    input logic                                            ctx_wr_valid_i,
    input logic           [      CellW-1:0]                ctx_wr_cell_i,
    input logic           [CtxWordIdxW-1:0]                ctx_wr_word_i,
    input logic           [   CtxWordW-1:0]                ctx_wr_data_i,
    input logic                                            ctx_done_valid_i,
    input logic           [      CellW-1:0]                ctx_done_cell_i,
    input mzd_tile_meta_t                                  ctx_done_meta_i,
    input logic           [            1:0]                prep_busy_i,
    input logic           [            1:0]                job_ready_i,
    input logic           [            1:0]                ctx_ready_i,
    input logic           [            1:0]                job_done_i,
    input logic                                            out_free_valid_i,
    input logic           [      CellW-1:0]                out_free_cell_i,
    input logic           [     OutAddrW:0]                out_free_beats_i,
    input logic           [            1:0]                drain_busy_i
);

  localparam mzd_cfg_t Cfg = '{num_cells: 2, nr_max: 4, k_max: 4, num_engines: 2};
  localparam int unsigned NumCells = 2;
  localparam int unsigned NumEngines = 2;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  mzd_cell_state_e [  NumCells-1:0] cell_state;
  logic            [  NumCells-1:0] cell_accept;
  logic            [  NumCells-1:0] cell_enabled;
  logic            [  NumCells-1:0] cell_init;
  logic            [  NumCells-1:0] cell_clear;
  logic                             release_valid;
  logic            [     CellW-1:0] release_cell;
  logic            [     InAddrW:0] release_beats;
  logic            [NumEngines-1:0] rd_req_valid;
  mzd_rd_req_t     [NumEngines-1:0] rd_req;
  logic            [  NumCells-1:0] slot_free;
  logic                             ctx_wr_ready;
  logic            [NumEngines-1:0] job_valid;
  mzd_job_t        [NumEngines-1:0] job;
  logic            [NumEngines-1:0] ctx_valid;
  mzd_ctx_word_t   [NumEngines-1:0] ctx;
  logic                             commit_valid;
  logic            [     CellW-1:0] commit_cell;
  logic            [    OutAddrW:0] commit_beats;
  logic            [  NumCells-1:0] out_flush;

  mzd_sched #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cell_cfg_i        (cell_cfg_i),
      .ctl_enable_i      (ctl_enable_i),
      .ctl_disable_i     (ctl_disable_i),
      .ctl_flush_i       (ctl_flush_i),
      .cell_state_o      (cell_state),
      .cell_accept_o     (cell_accept),
      .cell_enabled_o    (cell_enabled),
      .cell_init_o       (cell_init),
      .cell_clear_o      (cell_clear),
      .ev_fault_i        (ev_fault_i),
      .vec_count_i       (vec_count_i),
      .in_stalled_i      (in_stalled_i),
      .release_valid_o   (release_valid),
      .release_cell_o    (release_cell),
      .release_beats_o   (release_beats),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_o          (rd_req),
      .rd_req_ready_i    (rd_req_ready_i),
      .rd_done_i         (rd_done_i),
      .slot_free_o       (slot_free),
      .slot_take_valid_i (slot_take_valid_i),
      .slot_take_cell_i  (slot_take_cell_i),
      .slot_count_valid_i(slot_count_valid_i),
      .slot_count_cell_i (slot_count_cell_i),
      .slot_count_i      (slot_count_i),
      .ctx_wr_valid_i    (ctx_wr_valid_i),
      .ctx_wr_cell_i     (ctx_wr_cell_i),
      .ctx_wr_word_i     (ctx_wr_word_i),
      .ctx_wr_data_i     (ctx_wr_data_i),
      .ctx_wr_ready_o    (ctx_wr_ready),
      .ctx_done_valid_i  (ctx_done_valid_i),
      .ctx_done_cell_i   (ctx_done_cell_i),
      .ctx_done_meta_i   (ctx_done_meta_i),
      .prep_busy_i       (prep_busy_i),
      .job_valid_o       (job_valid),
      .job_o             (job),
      .job_ready_i       (job_ready_i),
      .ctx_valid_o       (ctx_valid),
      .ctx_o             (ctx),
      .ctx_ready_i       (ctx_ready_i),
      .job_done_i        (job_done_i),
      .commit_valid_o    (commit_valid),
      .commit_cell_o     (commit_cell),
      .commit_beats_o    (commit_beats),
      .out_free_valid_i  (out_free_valid_i),
      .out_free_cell_i   (out_free_cell_i),
      .out_free_beats_i  (out_free_beats_i),
      .drain_busy_i      (drain_busy_i),
      .out_flush_o       (out_flush)
  );

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic live;

  formal_live u_live (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .live_o(live)
  );

  // cell numbers and tile sizes
  always_comb begin
    if (slot_take_valid_i) begin
      assume (slot_take_cell_i < CellW'(NumCells));
    end
    if (slot_count_valid_i) begin
      assume (slot_count_cell_i < CellW'(NumCells));
    end
    if (ctx_wr_valid_i) begin
      assume (ctx_wr_cell_i < CellW'(NumCells));
    end
    if (ctx_done_valid_i) begin
      assume (ctx_done_cell_i < CellW'(NumCells));
      assume (ctx_done_meta_i.hdr.count <= TileVecW'(TileVecMax));
    end
    if (out_free_valid_i) begin
      assume (out_free_cell_i < CellW'(NumCells));
    end
  end

  // ===========================================================================
  // Engines and context streams
  // ===========================================================================

  // Per engine: accepted jobs, streams taken in full and streams read in full
  // but not yet taken, each until the engine ends the job.
  localparam logic [CtxWordIdxW-1:0] LastWord = CtxWordIdxW'(CtxStreamWords - 1);

  logic [NumEngines-1:0]      job_fire;
  logic [NumEngines-1:0]      stream_taken;
  logic [NumEngines-1:0]      stream_read;
  logic [NumEngines-1:0][3:0] jobs_open_q;
  logic [NumEngines-1:0][3:0] taken_open_q;
  logic [NumEngines-1:0][3:0] read_open_q;

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      job_fire[e]     = job_valid[e] && job_ready_i[e];
      stream_taken[e] = ctx_valid[e] && ctx_ready_i[e] && ctx[e].word == LastWord;
      stream_read[e]  = u_dut.stream_end_valid && u_dut.u_stream.read_pick == 1'(e);
    end
  end

  formal_engine_model #(
      .NumEngines(NumEngines)
  ) u_engines (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .read_start_i        ('0),
      .read_done_i         ('0),
      .job_start_i         (job_fire),
      .stream_read_i       (stream_read),
      .stream_taken_i      (stream_taken),
      .job_done_i          (job_done_i),
      .reads_open_o        (),
      .records_open_o      (),
      .reads_done_open_o   (),
      .jobs_open_o         (jobs_open_q),
      .streams_taken_open_o(taken_open_q),
      .streams_read_open_o (read_open_q)
  );

  // An engine ends a job only after taking its context stream. The last word
  // of a stream reaches the engine only after the stream was read in full,
  // which a_done_after_end proves in sched_stream.
  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      if (job_done_i[e]) begin
        assume (jobs_open_q[e] != '0 && taken_open_q[e] != '0);
      end
      if (stream_taken[e]) begin
        assume (read_open_q[e] != '0);
      end
    end
  end

  // ===========================================================================
  // Internal links
  // ===========================================================================

  logic                  dispatch_valid;
  logic [     CellW-1:0] dispatch_cell;
  logic                  dispatch_engine;
  logic                  accept_valid;
  logic                  accept_engine;
  logic [     CellW-1:0] accept_cell;
  logic [  CtxSlotW-1:0] accept_slot;
  logic [  NumCells-1:0] cell_reset;
  logic [  NumCells-1:0] jobs_empty;
  logic [  NumCells-1:0] jobs_full;
  logic [  NumCells-1:0] cur_ready;
  logic [NumEngines-1:0] ref_space;
  logic [NumEngines-1:0] queue_space;

  assign dispatch_valid  = u_dut.dispatch_valid;
  assign dispatch_cell   = u_dut.dispatch_cell;
  assign dispatch_engine = u_dut.dispatch_engine;
  assign accept_valid    = u_dut.accept_valid;
  assign accept_engine   = u_dut.accept_engine;
  assign accept_cell     = u_dut.accept_cell;
  assign accept_slot     = u_dut.accept_slot;
  assign cell_reset      = u_dut.cell_reset;
  assign jobs_empty      = u_dut.jobs_empty;
  assign jobs_full       = u_dut.jobs_full;
  assign cur_ready       = u_dut.cur_ready;
  assign ref_space       = u_dut.ref_space;
  assign queue_space     = u_dut.queue_space;

  // the dispatched job whose stream is not yet queued
  logic                                  pending_q;
  logic                                  pending_engine_q;
  logic     [   CellW-1:0]               pending_cell_q;
  logic     [CtxSlotW-1:0]               pending_slot_q;
  logic     [    TagW-1:0]               pending_tag_q;
  logic     [  IndexW-1:0]               pending_index_q;
  logic     [ JobVecW-1:0]               pending_vectors_q;
  logic     [TileVecW-1:0]               pending_count_q;

  // per cell, the vector the next job of the current tile starts at
  logic     [NumCells-1:0][TileVecW-1:0] next_index_q;
  logic     [TileVecW-1:0]               dispatch_end;
  mzd_job_t                              dispatch_job;
  logic     [TileVecW-1:0]               dispatch_count;

  assign dispatch_job   = u_dut.u_dwrr.job_q;
  assign dispatch_count = u_dut.cur_meta[dispatch_cell[0]].hdr.count;
  assign dispatch_end   = TileVecW'(dispatch_job.first_index) + TileVecW'(dispatch_job.vectors);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q         <= 1'b0;
      pending_engine_q  <= 1'b0;
      pending_cell_q    <= '0;
      pending_slot_q    <= '0;
      pending_tag_q     <= '0;
      pending_index_q   <= '0;
      pending_vectors_q <= '0;
      pending_count_q   <= '0;
      next_index_q      <= '0;
    end else begin
      if (accept_valid) begin
        pending_q <= 1'b0;
      end
      if (dispatch_valid) begin
        pending_q                      <= 1'b1;
        pending_engine_q               <= dispatch_engine;
        pending_cell_q                 <= dispatch_cell;
        pending_slot_q                 <= u_dut.cur_slot[dispatch_cell[0]];
        pending_tag_q                  <= u_dut.cur_meta[dispatch_cell[0]].hdr.tag;
        pending_index_q                <= IndexW'(next_index_q[dispatch_cell[0]]);
        pending_vectors_q              <= dispatch_job.vectors;
        pending_count_q                <= dispatch_count;
        next_index_q[dispatch_cell[0]] <= u_dut.dispatch_last ? '0 : dispatch_end;
      end
      for (int c = 0; c < NumCells; c++) begin
        if (cell_reset[c]) begin
          next_index_q[c] <= '0;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    // a job is dispatched from the current tile of an ACTIVE cell, into room
    // in its cell's job FIFO and in its engine's references and stream queue
    if (live && dispatch_valid) begin
      a_dispatch_room :
      assert (dispatch_cell < CellW'(NumCells)
          && cell_state[dispatch_cell[0]] == CellActive && !cell_reset[dispatch_cell[0]]
          && cur_ready[dispatch_cell[0]] && !jobs_full[dispatch_cell[0]]
          && ref_space[dispatch_engine] && queue_space[dispatch_engine] && !pending_q);
    end

    // each dispatch queues exactly one stream, for its own engine, cell and
    // slot, with room in the queue, as the job with its tile's tag leaves
    if (live && accept_valid) begin
      a_accept_dispatched :
      assert (pending_q && accept_engine == pending_engine_q
          && accept_cell == pending_cell_q && accept_slot == pending_slot_q
          && queue_space[accept_engine]);
      a_accept_job :
      assert (job_valid[accept_engine] && job_ready_i[accept_engine]
          && job[accept_engine].cell_id == pending_cell_q
          && job[accept_engine].tag == pending_tag_q);

      // the job starts where the last job of its tile ended and stays inside
      // the tile
      a_job_index :
      assert (job[accept_engine].first_index == pending_index_q
          && job[accept_engine].vectors == pending_vectors_q && pending_vectors_q != '0
          && TileVecW'(pending_index_q) + TileVecW'(pending_vectors_q) <= pending_count_q);
    end

    // the tile's last job is the one that reaches its end
    if (live && dispatch_valid) begin
      a_job_last :
      assert (dispatch_job.first_index == IndexW'(next_index_q[dispatch_cell[0]])
          && u_dut.dispatch_last == (dispatch_end == dispatch_count));
    end
  end

  // a cell restarts only with an empty job FIFO and no context stream due
  for (genvar c = 0; c < NumCells; c++) begin : g_cell_check
    always_comb begin
      if (live && cell_reset[c]) begin
        a_reset_jobs_empty : assert (jobs_empty[c]);
        a_reset_no_stream : assert (u_dut.u_slots.streams_q[c] == '0);
      end
    end
  end

  // ===========================================================================
  // Invariants for induction
  // ===========================================================================

  typedef enum logic [2:0] {
    TurnIdle,
    TurnStart,
    JobLoad,
    JobSize,
    JobCheck,
    JobSelect,
    JobIssue
  } turn_state_e;

  logic [2:0] turn_state;
  logic       turn_cell;
  logic       loaded;

  assign turn_state = u_dut.u_dwrr.turn_state_q;
  assign turn_cell  = u_dut.u_dwrr.turn_cell_q;
  logic [NumEngines-1:0][1:0] queue_count;

  assign queue_count[0] = u_dut.u_stream.g_engine[0].u_queue.count_q;
  assign queue_count[1] = u_dut.u_stream.g_engine[1].u_queue.count_q;
  assign loaded = turn_state == JobSize || turn_state == JobCheck || turn_state == JobSelect;

  always_comb begin
    if (live) begin
      i_turn_state : assert (turn_state <= 3'(JobIssue));
      i_queue_count : assert (queue_count[0] <= 2'd2 && queue_count[1] <= 2'd2);

      // the loaded job still names the cell's current slot, and its tile once
      // that tile was ready
      if (loaded) begin
        i_loaded_slot : assert (u_dut.u_dwrr.load_slot_q == u_dut.cur_slot[turn_cell]);
        if (u_dut.u_dwrr.load_ready_q) begin
          i_loaded_tile :
          assert (cur_ready[turn_cell]
              && u_dut.u_dwrr.load_meta_q.hdr.tag == u_dut.cur_meta[turn_cell].hdr.tag);
        end
      end
      if (turn_state == JobSelect) begin
        i_checked :
        assert (u_dut.u_dwrr.load_ready_q && !jobs_full[turn_cell]
            && u_dut.u_dwrr.job_q.cell_id == CellW'(turn_cell)
            && u_dut.u_dwrr.job_q.tag == u_dut.u_dwrr.load_meta_q.hdr.tag && !pending_q);
      end

      // the issued job until its handshake
      if (turn_state == JobIssue) begin
        i_issue : assert (u_dut.u_dwrr.job_q.cell_id == CellW'(turn_cell));
      end
      i_pend_issue :
      assert (!(u_dut.u_dwrr.job_pend_q || u_dut.u_dwrr.rd_pend_q) || turn_state == JobIssue);
      i_pending : assert (pending_q == (turn_state == JobIssue && u_dut.u_dwrr.job_pend_q));
      if (pending_q) begin
        i_pending_job :
        assert (pending_engine_q == u_dut.u_dwrr.issue_engine_q
            && pending_cell_q == CellW'(turn_cell)
            && pending_slot_q == u_dut.u_dwrr.load_slot_q
            && pending_tag_q == u_dut.u_dwrr.job_q.tag
            && queue_count[pending_engine_q] != 2'd2);
      end

      // job sizing from the loaded index and tile
      if (loaded) begin
        i_loaded_index : assert (u_dut.u_dwrr.load_index_q == next_index_q[turn_cell]);
        if (u_dut.u_dwrr.load_ready_q) begin
          i_loaded_count :
          assert (u_dut.u_dwrr.load_meta_q.hdr.count == u_dut.cur_meta[turn_cell].hdr.count);
        end
      end
      if ((turn_state == JobCheck || turn_state == JobSelect) && u_dut.u_dwrr.load_ready_q) begin
        i_sized :
        assert (TileVecW'(u_dut.u_dwrr.size_q)
            <= u_dut.u_dwrr.load_meta_q.hdr.count - u_dut.u_dwrr.load_index_q);
      end
      if (turn_state == JobSelect) begin
        i_checked_index :
        assert (u_dut.u_dwrr.job_q.first_index == IndexW'(u_dut.u_dwrr.load_index_q)
            && u_dut.u_dwrr.job_q.vectors == u_dut.u_dwrr.size_q && u_dut.u_dwrr.size_q != '0
            && u_dut.u_dwrr.last_q == (u_dut.u_dwrr.load_index_q
                + TileVecW'(u_dut.u_dwrr.size_q) == u_dut.u_dwrr.load_meta_q.hdr.count));
      end
      if (pending_q) begin
        i_pending_index :
        assert (pending_index_q == u_dut.u_dwrr.job_q.first_index
            && pending_vectors_q == u_dut.u_dwrr.job_q.vectors && pending_vectors_q != '0
            && TileVecW'(pending_index_q) + TileVecW'(pending_vectors_q) <= pending_count_q);
      end

      // a DISABLED cell has no jobs, and a tile in progress is ready
      for (int c = 0; c < NumCells; c++) begin
        assert (u_dut.u_dwrr.next_index_q[c] == next_index_q[c]);
        if (next_index_q[c] != '0) begin
          assert (cur_ready[c] && next_index_q[c] < u_dut.cur_meta[c].hdr.count);
        end
        for (int slot = 0; slot < CtxSlots; slot++) begin
          if (u_dut.u_slots.state_q[c][slot] == 2'd2) begin
            assert (u_dut.u_slots.meta_q[c][slot].count <= TileVecW'(TileVecMax));
          end
        end
        assert (u_dut.u_retire.count_q[c] <= 4'd8);
        if (cell_state[c] == CellDisabled) begin
          assert (jobs_empty[c]);
        end
      end
    end
  end

  // ===========================================================================
  // Invariants for streams due
  // ===========================================================================

  // The record references of an engine hold its unfinished jobs in order:
  // streams taken, streams read, streams queued, then the dispatched job. The
  // slots count exactly the queued streams and the dispatched job.
  typedef struct packed {
    logic [CellW-1:0] cell_id;
    logic [2:0]       index;
  } job_ref_t;

  typedef struct packed {
    logic [CellW-1:0]    cell_id;
    logic [CtxSlotW-1:0] slot;
  } stream_ref_t;

  job_ref_t    [NumEngines-1:0][         7:0]      rec_store;
  logic        [NumEngines-1:0][         2:0]      rec_ptr;
  logic        [NumEngines-1:0][         2:0]      rec_wr_ptr;
  logic        [NumEngines-1:0]                    queue_ptr_ok;
  logic        [NumEngines-1:0][         3:0]      rec_count;
  logic        [NumEngines-1:0][         7:0]      rec_held;
  stream_ref_t [NumEngines-1:0][         1:0]      queue_entry;
  logic        [NumEngines-1:0]                    pending_here;
  logic        [NumEngines-1:0][         3:0]      done_ahead;
  logic        [  NumCells-1:0][CtxSlots-1:0][3:0] streams_listed;

  for (genvar e = 0; e < NumEngines; e++) begin : g_refs
    always_comb begin
      rec_ptr[e] = u_dut.u_retire.g_engine[e].u_rec_ref.read_ptr_q;
      rec_wr_ptr[e] = u_dut.u_retire.g_engine[e].u_rec_ref.write_ptr_q;
      rec_count[e] = u_dut.u_retire.g_engine[e].u_rec_ref.count_q;
      for (int p = 0; p < 8; p++) begin
        rec_store[e][p] = u_dut.u_retire.g_engine[e].u_rec_ref.storage_q[p];
        rec_held[e][p]  = {1'b0, 3'(3'(p) - rec_ptr[e])} < rec_count[e];
      end
      for (int k = 0; k < 2; k++) begin
        queue_entry[e][k] = u_dut.u_stream.g_engine[e].u_queue.storage_q[
            1'(u_dut.u_stream.g_engine[e].u_queue.read_ptr_q + 1'(k))];
      end
      queue_ptr_ok[e] = u_dut.u_stream.g_engine[e].u_queue.write_ptr_q
          == 1'(u_dut.u_stream.g_engine[e].u_queue.read_ptr_q + queue_count[e][0]);
      pending_here[e] = pending_q && pending_engine_q == 1'(e);
      done_ahead[e] = taken_open_q[e] + read_open_q[e];
    end
  end

  always_comb begin
    streams_listed = '0;
    for (int e = 0; e < NumEngines; e++) begin
      for (int k = 0; k < 2; k++) begin
        if (2'(k) < queue_count[e]) begin
          streams_listed[queue_entry[e][k].cell_id[0]][queue_entry[e][k].slot] =
              streams_listed[queue_entry[e][k].cell_id[0]][queue_entry[e][k].slot] + 1'b1;
        end
      end
      if (pending_here[e]) begin
        streams_listed[pending_cell_q[0]][pending_slot_q] =
            streams_listed[pending_cell_q[0]][pending_slot_q] + 1'b1;
      end
    end
  end

  always_comb begin
    if (live) begin
      i_streams_listed : assert (u_dut.u_slots.streams_q == streams_listed);
      for (int c = 0; c < NumCells; c++) begin
        assert (u_dut.u_retire.tail_q[c]
            == u_dut.u_retire.head_q[c] + u_dut.u_retire.count_q[c][2:0]);
      end
      for (int e = 0; e < NumEngines; e++) begin
        assert (6'(jobs_open_q[e]) + 6'(pending_here[e]) == 6'(rec_count[e]));
        assert (6'(rec_count[e]) == 6'(taken_open_q[e]) + 6'(read_open_q[e])
                                    + 6'(queue_count[e]) + 6'(pending_here[e]));
        assert (rec_count[e] <= 4'd8 && rec_wr_ptr[e] == rec_ptr[e] + rec_count[e][2:0]);
        assert (queue_ptr_ok[e]);
        for (int k = 0; k < 2; k++) begin
          if (2'(k) < queue_count[e]) begin
            assert (queue_entry[e][k].cell_id
                == rec_store[e][3'(rec_ptr[e] + done_ahead[e][2:0] + 3'(k))].cell_id);
          end
        end
        if (pending_here[e]) begin
          assert (pending_cell_q == rec_store[e][3'(rec_ptr[e]+rec_count[e][2:0]-3'd1)].cell_id);
        end
        for (int p = 0; p < 8; p++) begin
          if (rec_held[e][p]) begin
            assert (rec_store[e][p].cell_id < CellW'(NumCells));
            assert ({1'b0, 3'(rec_store[e][p].index
                    - u_dut.u_retire.head_q[rec_store[e][p].cell_id[0]])}
                < u_dut.u_retire.count_q[rec_store[e][p].cell_id[0]]);
            assert (!u_dut.u_retire.rec_done_q[rec_store[e][p].cell_id[0]][rec_store[e][p].index]);
            for (int f = 0; f < NumEngines; f++) begin
              for (int q = 0; q < 8; q++) begin
                if (rec_held[f][q] && (f > e || (f == e && q > p))) begin
                  assert (rec_store[e][p] != rec_store[f][q]);
                end
              end
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  always_comb begin
    if (live) begin
      c_accept_engine1 : cover (accept_valid && accept_engine && pending_slot_q != '0);
      c_second_job : cover (accept_valid && job[accept_engine].first_index != '0);
    end
  end

endmodule
