// =============================================================================
// mzd_sched_sva.sv : bound checker for mzd_sched
// =============================================================================

module mzd_sched_sva
  import mzd_pkg::*;
#(
    parameter  mzd_pkg::mzd_cfg_t Cfg        = mzd_pkg::MzdCfgDefault,
    localparam int unsigned       NumCells   = Cfg.num_cells,
    localparam int unsigned       NumEngines = Cfg.num_engines,
    localparam int unsigned       EngineIdxW = (NumEngines > 1) ? $clog2(NumEngines) : 1
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic            [NumCells-1:0]         ctl_enable_i,
    input mzd_cell_state_e [NumCells-1:0]         cell_state_o,
    input logic            [NumCells-1:0]         cell_clear_o,
    input logic                                   release_valid_o,
    input logic            [   CellW-1:0]         release_cell_o,
    input logic            [   InAddrW:0]         release_beats_o,
    input logic            [NumEngines-1:0]       rd_req_valid_o,
    input mzd_rd_req_t     [NumEngines-1:0]       rd_req_o,
    input logic            [NumEngines-1:0]       rd_req_ready_i,
    input logic            [NumEngines-1:0]       rd_done_i,
    input logic                                   ctx_wr_valid_i,
    input logic            [   CellW-1:0]         ctx_wr_cell_i,
    input logic            [CtxWordIdxW-1:0]      ctx_wr_word_i,
    input logic            [CtxWordW-1:0]         ctx_wr_data_i,
    input logic                                   ctx_wr_ready_o,
    input logic                                   ctx_done_valid_i,
    input logic            [   CellW-1:0]         ctx_done_cell_i,
    input mzd_tile_meta_t                         ctx_done_meta_i,
    input logic            [NumEngines-1:0]       job_valid_o,
    input mzd_job_t        [NumEngines-1:0]       job_o,
    input logic            [NumEngines-1:0]       job_ready_i,
    input logic            [NumEngines-1:0]       ctx_valid_o,
    input mzd_ctx_word_t   [NumEngines-1:0]       ctx_o,
    input logic            [NumEngines-1:0]       ctx_ready_i,
    input logic            [NumEngines-1:0]       job_done_i,
    input logic                                   commit_valid_o,
    input logic            [   CellW-1:0]         commit_cell_o,
    input logic            [  OutAddrW:0]         commit_beats_o,
    // links between the parts
    input logic                                   dispatch_valid,
    input logic            [   CellW-1:0]         dispatch_cell,
    input logic            [EngineIdxW-1:0]       dispatch_engine,
    input logic                                   dispatch_last,
    input logic                                   accept_valid,
    input logic            [EngineIdxW-1:0]       accept_engine,
    input logic            [   CellW-1:0]         accept_cell,
    input logic            [CtxSlotW-1:0]         accept_slot,
    input logic            [NumCells-1:0]         cell_reset,
    input logic            [NumCells-1:0]         jobs_empty,
    input logic            [NumCells-1:0]         jobs_full,
    input logic            [NumCells-1:0]         cur_ready,
    input logic            [NumCells-1:0][CtxSlotW-1:0] cur_slot,
    input mzd_tile_meta_t  [NumCells-1:0]         cur_meta,
    input logic            [NumEngines-1:0]       ref_space,
    input logic            [NumEngines-1:0]       queue_space,
    input logic            [NumCells-1:0][CtxSlots-1:0][3:0] slot_streams
);

  localparam int unsigned CellIdxW = (NumCells > 1) ? $clog2(NumCells) : 1;

  typedef logic [CtxStreamWords-1:0][CtxWordW-1:0] words_t;

  typedef struct {
    logic [TileVecW-1:0] count;
    logic [TagW-1:0]     tag;
    logic [3:0]          hdr_beats;
    words_t              words;
  } tile_t;

  typedef struct {
    logic [InAddrW:0]  release_beats;
    logic [OutAddrW:0] record_beats;
    bit                read_done;
    bit                records_done;
  } job_t;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  tile_t               tiles_q        [NumCells][$];
  words_t              fill_q         [NumCells];
  logic [TileVecW-1:0] next_index_q   [NumCells];
  logic [3:0]          job_hdr_q      [NumCells];
  int                  cell_jobs_q    [NumCells][$];
  int                  released_q     [NumCells];
  job_t                jobs_q         [int];
  int                  next_id_q;
  int                  read_refs_q    [NumEngines][$];
  int                  record_refs_q  [NumEngines][$];
  words_t              streams_q      [NumEngines][$];
  logic [CtxWordIdxW-1:0] next_word_q [NumEngines];

  logic [NumCells-1:0] restart;
  logic [NumCells-1:0] keep;
  logic                write_fire;

  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      restart[c] = (cell_state_o[c] == CellDisabled && ctl_enable_i[c]) || cell_clear_o[c];
      keep[c]    = cell_state_o[c] == CellActive || cell_state_o[c] == CellFaulted;
    end
  end

  assign write_fire = ctx_wr_valid_i && ctx_wr_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCells; c++) begin
        tiles_q[c].delete();
        cell_jobs_q[c].delete();
        next_index_q[c] <= '0;
        released_q[c]   <= 0;
      end
      for (int e = 0; e < NumEngines; e++) begin
        read_refs_q[e].delete();
        record_refs_q[e].delete();
        streams_q[e].delete();
        next_word_q[e] <= '0;
      end
      jobs_q.delete();
      next_id_q <= 0;
    end else begin
      int id;
      id = next_id_q;

      // prep writes and finished tiles
      if (write_fire && int'(ctx_wr_cell_i) < NumCells && keep[ctx_wr_cell_i[CellIdxW-1:0]]
          && int'(ctx_wr_word_i) < CtxStreamWords) begin
        fill_q[ctx_wr_cell_i[CellIdxW-1:0]][ctx_wr_word_i] <= ctx_wr_data_i;
      end
      if (ctx_done_valid_i && int'(ctx_done_cell_i) < NumCells
          && keep[ctx_done_cell_i[CellIdxW-1:0]]) begin
        tile_t tile;
        tile.count     = ctx_done_meta_i.hdr.count;
        tile.tag       = ctx_done_meta_i.hdr.tag;
        tile.hdr_beats = ctx_done_meta_i.hdr_beats;
        tile.words     = fill_q[ctx_done_cell_i[CellIdxW-1:0]];
        tiles_q[ctx_done_cell_i[CellIdxW-1:0]].push_back(tile);
      end

      for (int e = 0; e < NumEngines; e++) begin
        int c;
        c = int'(job_o[e].cell_id);

        // input read of a job, in issue order per cell and per engine
        if (rd_req_valid_o[e] && rd_req_ready_i[e] && c < NumCells) begin
          job_t job;
          logic [3:0] hdr_beats;
          hdr_beats = (job_valid_o[e] && tiles_q[c].size() != 0) ? tiles_q[c][0].hdr_beats
                                                               : job_hdr_q[c];
          job.release_beats = (InAddrW + 1)'(rd_req_o[e].beats)
              + ((job_o[e].first_index == '0) ? (InAddrW + 1)'(hdr_beats) : '0);
          job.record_beats = (OutAddrW + 1)'(job_o[e].vectors)
              * (OutAddrW + 1)'(mzd_rec_beats(job_o[e].nt_m1, job_o[e].bits_axis_m1));
          job.read_done = 0;
          job.records_done = 0;
          jobs_q[id] = job;
          cell_jobs_q[c].push_back(id);
          read_refs_q[e].push_back(id);
          record_refs_q[e].push_back(id);
          id++;
        end

        // job handshake: the tile advances and the context stream is queued
        if (job_valid_o[e] && job_ready_i[e] && c < NumCells && tiles_q[c].size() != 0) begin
          streams_q[e].push_back(tiles_q[c][0].words);
          job_hdr_q[c] <= tiles_q[c][0].hdr_beats;
          if (TileVecW'(job_o[e].first_index) + TileVecW'(job_o[e].vectors) == tiles_q[c][0].count)
          begin
            void'(tiles_q[c].pop_front());
            next_index_q[c] <= '0;
          end else begin
            next_index_q[c] <= TileVecW'(job_o[e].first_index) + TileVecW'(job_o[e].vectors);
          end
        end

        if (rd_done_i[e] && read_refs_q[e].size() != 0) begin
          jobs_q[read_refs_q[e].pop_front()].read_done = 1;
        end
        if (job_done_i[e] && record_refs_q[e].size() != 0) begin
          jobs_q[record_refs_q[e].pop_front()].records_done = 1;
        end

        if (ctx_valid_o[e] && ctx_ready_i[e]) begin
          if (ctx_o[e].word == CtxWordIdxW'(CtxStreamWords - 1)) begin
            next_word_q[e] <= '0;
            if (streams_q[e].size() != 0) begin
              void'(streams_q[e].pop_front());
            end
          end else begin
            next_word_q[e] <= ctx_o[e].word + 1'b1;
          end
        end
      end
      next_id_q <= id;

      // release and commit
      if (release_valid_o && int'(release_cell_o) < NumCells) begin
        released_q[release_cell_o[CellIdxW-1:0]] <= released_q[release_cell_o[CellIdxW-1:0]] + 1;
      end
      if (commit_valid_o && int'(commit_cell_o) < NumCells
          && cell_jobs_q[commit_cell_o[CellIdxW-1:0]].size() != 0) begin
        jobs_q.delete(cell_jobs_q[commit_cell_o[CellIdxW-1:0]].pop_front());
        released_q[commit_cell_o[CellIdxW-1:0]] <= released_q[commit_cell_o[CellIdxW-1:0]]
            - 1 + int'(release_valid_o && release_cell_o == commit_cell_o);
      end

      for (int c = 0; c < NumCells; c++) begin
        if (restart[c]) begin
          tiles_q[c].delete();
          cell_jobs_q[c].delete();
          next_index_q[c] <= '0;
          released_q[c]   <= 0;
        end
      end
    end
  end

  // ===========================================================================
  // Expected values
  // ===========================================================================

  logic                release_ok;
  logic                commit_ok;
  logic [NumEngines-1:0] job_tile_ok;
  logic [NumEngines-1:0] job_index_ok;
  logic [NumEngines-1:0] word_ok;
  logic [NumEngines-1:0] word_data_ok;
  logic [NumCells-1:0] jobs_none;
  logic                slot_ok;

  always_comb begin
    int     cell_index;
    job_t   job;
    words_t head;

    release_ok = 1'b0;
    cell_index = int'(release_cell_o);
    if (cell_index < NumCells && released_q[cell_index] < cell_jobs_q[cell_index].size()) begin
      job = jobs_q[cell_jobs_q[cell_index][released_q[cell_index]]];
      release_ok = job.read_done && job.release_beats == release_beats_o;
    end

    commit_ok = 1'b0;
    cell_index = int'(commit_cell_o);
    if (cell_index < NumCells && released_q[cell_index] != 0 && cell_jobs_q[cell_index].size() != 0) begin
      job = jobs_q[cell_jobs_q[cell_index][0]];
      commit_ok = job.records_done && job.record_beats == commit_beats_o;
    end

    for (int e = 0; e < NumEngines; e++) begin
      cell_index = int'(job_o[e].cell_id);
      job_tile_ok[e]  = 1'b0;
      job_index_ok[e] = 1'b0;
      if (cell_index < NumCells && tiles_q[cell_index].size() != 0) begin
        job_tile_ok[e]  = job_o[e].tag == tiles_q[cell_index][0].tag;
        job_index_ok[e] = TileVecW'(job_o[e].first_index) == next_index_q[cell_index]
            && job_o[e].vectors != '0 && TileVecW'(job_o[e].first_index)
            + TileVecW'(job_o[e].vectors) <= tiles_q[cell_index][0].count;
      end
      word_ok[e]      = ctx_o[e].word == next_word_q[e];
      word_data_ok[e] = 1'b0;
      if (streams_q[e].size() != 0 && int'(ctx_o[e].word) < CtxStreamWords) begin
        head = streams_q[e][0];
        word_data_ok[e] = ctx_o[e].data == head[ctx_o[e].word];
      end
    end

    for (int c = 0; c < NumCells; c++) begin
      jobs_none[c] = cell_jobs_q[c].size() == 0;
    end

    slot_ok = 1'b1;
    cell_index = int'(ctx_wr_cell_i);
    if (cell_index < NumCells) begin
      slot_ok = tiles_q[cell_index].size() < CtxSlots;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_release_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_valid_o |-> release_ok);

  a_commit_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_valid_o |-> commit_ok);

  a_slot_not_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_fire && keep[ctx_wr_cell_i[CellIdxW-1:0]] |-> slot_ok);

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    a_job_tile :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        job_valid_o[e] && job_ready_i[e] |-> job_tile_ok[e]);

    a_job_index :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        job_valid_o[e] && job_ready_i[e] |-> job_index_ok[e]);

    a_read_matches_job :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_req_valid_o[e] |-> rd_req_o[e].cell_id == job_o[e].cell_id);

    a_word_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctx_valid_o[e] && ctx_ready_i[e] |-> word_ok[e]);

    a_word_data :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctx_valid_o[e] && ctx_ready_i[e] |-> word_data_ok[e]);
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    a_flush_no_job_lost :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cell_clear_o[c] |-> jobs_none[c]);
  end

  // ===========================================================================
  // Links between the parts
  // ===========================================================================

  // the dispatched job whose context stream is not yet queued
  logic                  link_pending_q;
  logic [EngineIdxW-1:0] link_engine_q;
  logic [   CellW-1:0]   link_cell_q;
  logic [CtxSlotW-1:0]   link_slot_q;
  logic [    TagW-1:0]   link_tag_q;
  logic                  dispatch_ok;
  logic                  dispatch_last_ok;
  int                    link_index_q [NumCells];
  logic                  accept_ok;
  logic                  accept_job_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_pending_q <= 1'b0;
      link_engine_q  <= '0;
      link_cell_q    <= '0;
      link_slot_q    <= '0;
      link_tag_q     <= '0;
      for (int c = 0; c < NumCells; c++) begin
        link_index_q[c] <= 0;
      end
    end else begin
      if (accept_valid) begin
        link_pending_q <= 1'b0;
      end
      if (dispatch_valid && int'(dispatch_cell) < NumCells) begin
        link_pending_q <= 1'b1;
        link_engine_q  <= dispatch_engine;
        link_cell_q    <= dispatch_cell;
        link_slot_q    <= cur_slot[dispatch_cell[CellIdxW-1:0]];
        link_tag_q     <= cur_meta[dispatch_cell[CellIdxW-1:0]].hdr.tag;
        link_index_q[int'(dispatch_cell)] <= dispatch_last ? 0
            : int'(job_o[0].first_index) + int'(job_o[0].vectors);
      end
      for (int c = 0; c < NumCells; c++) begin
        if (cell_reset[c]) begin
          link_index_q[c] <= 0;
        end
      end
    end
  end

  always_comb begin
    dispatch_ok = int'(dispatch_cell) < NumCells
        && cell_state_o[dispatch_cell[CellIdxW-1:0]] == CellActive
        && !cell_reset[dispatch_cell[CellIdxW-1:0]] && cur_ready[dispatch_cell[CellIdxW-1:0]]
        && !jobs_full[dispatch_cell[CellIdxW-1:0]] && ref_space[dispatch_engine]
        && queue_space[dispatch_engine] && !link_pending_q;
    // every engine's job port carries the job being dispatched
    dispatch_last_ok = 1'b0;
    if (int'(dispatch_cell) < NumCells) begin
      dispatch_last_ok = int'(job_o[0].first_index) == link_index_q[int'(dispatch_cell)]
          && dispatch_last == (int'(job_o[0].first_index) + int'(job_o[0].vectors)
                               == int'(cur_meta[dispatch_cell[CellIdxW-1:0]].hdr.count));
    end
    accept_ok = link_pending_q && accept_engine == link_engine_q && accept_cell == link_cell_q
        && accept_slot == link_slot_q && queue_space[accept_engine];
    accept_job_ok = job_valid_o[accept_engine] && job_ready_i[accept_engine]
        && job_o[accept_engine].cell_id == link_cell_q && job_o[accept_engine].tag == link_tag_q;
  end

  a_dispatch_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_valid |-> dispatch_ok);

  a_job_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_valid |-> dispatch_last_ok);

  a_accept_dispatched :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_valid |-> accept_ok);

  a_accept_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_valid |-> accept_job_ok);

  // neighbours: an engine ends a job only after taking its context stream
  for (genvar e = 0; e < NumEngines; e++) begin : g_engine_link
    int taken_open_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        taken_open_q <= 0;
      end else begin
        taken_open_q <= taken_open_q + int'(ctx_valid_o[e] && ctx_ready_i[e]
            && ctx_o[e].word == CtxWordIdxW'(CtxStreamWords - 1)) - int'(job_done_i[e]);
      end
    end

    a_engine_job_after_stream :
    assert property (@(posedge clk_i) disable iff (!rst_ni) job_done_i[e] |-> taken_open_q > 0);
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_cell_link
    a_reset_jobs_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cell_reset[c] |-> jobs_empty[c]);

    a_reset_no_stream :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cell_reset[c] |-> slot_streams[c] == '0);
  end

endmodule

bind mzd_sched mzd_sched_sva #(
    .Cfg(Cfg)
) u_sched_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ctl_enable_i    (ctl_enable_i),
    .cell_state_o    (cell_state_o),
    .cell_clear_o    (cell_clear_o),
    .release_valid_o (release_valid_o),
    .release_cell_o  (release_cell_o),
    .release_beats_o (release_beats_o),
    .rd_req_valid_o  (rd_req_valid_o),
    .rd_req_o        (rd_req_o),
    .rd_req_ready_i  (rd_req_ready_i),
    .rd_done_i       (rd_done_i),
    .ctx_wr_valid_i  (ctx_wr_valid_i),
    .ctx_wr_cell_i   (ctx_wr_cell_i),
    .ctx_wr_word_i   (ctx_wr_word_i),
    .ctx_wr_data_i   (ctx_wr_data_i),
    .ctx_wr_ready_o  (ctx_wr_ready_o),
    .ctx_done_valid_i(ctx_done_valid_i),
    .ctx_done_cell_i (ctx_done_cell_i),
    .ctx_done_meta_i (ctx_done_meta_i),
    .job_valid_o     (job_valid_o),
    .job_o           (job_o),
    .job_ready_i     (job_ready_i),
    .ctx_valid_o     (ctx_valid_o),
    .ctx_o           (ctx_o),
    .ctx_ready_i     (ctx_ready_i),
    .job_done_i      (job_done_i),
    .commit_valid_o  (commit_valid_o),
    .commit_cell_o   (commit_cell_o),
    .commit_beats_o  (commit_beats_o),
    .dispatch_valid  (dispatch_valid),
    .dispatch_cell   (dispatch_cell),
    .dispatch_engine (dispatch_engine),
    .dispatch_last   (dispatch_last),
    .accept_valid    (accept_valid),
    .accept_engine   (accept_engine),
    .accept_cell     (accept_cell),
    .accept_slot     (accept_slot),
    .cell_reset      (cell_reset),
    .jobs_empty      (jobs_empty),
    .jobs_full       (jobs_full),
    .cur_ready       (cur_ready),
    .cur_slot        (cur_slot),
    .cur_meta        (cur_meta),
    .ref_space       (ref_space),
    .queue_space     (queue_space),
    .slot_streams    (u_slots.streams_q)
);
