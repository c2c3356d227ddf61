// =============================================================================
// sched_formal.sv : proof harness for mzd_sched
// =============================================================================

module sched_formal
  import mzd_pkg::*;
#(
    parameter int unsigned NumEngines = 1
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input mzd_cell_cfg_t  [            1:0] cell_cfg_i,
    input logic           [            1:0] ctl_enable_i,
    input logic           [            1:0] ctl_disable_i,
    input logic           [            1:0] ctl_flush_i,
    input logic           [            1:0] ev_fault_i,
    input logic           [            1:0] vec_arrive_i,
    input logic           [            1:0] in_stalled_i,
    input logic           [ NumEngines-1:0] rd_req_ready_i,
    input logic           [ NumEngines-1:0] rd_done_i,
    input logic                             slot_take_valid_i,
    input logic           [      CellW-1:0] slot_take_cell_i,
    input logic                             slot_count_valid_i,
    input logic           [      CellW-1:0] slot_count_cell_i,
    input logic                             ctx_wr_valid_i,
    input logic           [      CellW-1:0] ctx_wr_cell_i,
    input logic           [CtxWordIdxW-1:0] ctx_wr_word_i,
    input logic           [   CtxWordW-1:0] ctx_wr_data_i,
    input logic                             ctx_done_valid_i,
    input logic           [      CellW-1:0] ctx_done_cell_i,
    input mzd_tile_meta_t                   ctx_done_meta_i,
    input logic           [ NumEngines-1:0] job_ready_i,
    input logic           [ NumEngines-1:0] ctx_ready_i,
    input logic           [ NumEngines-1:0] job_done_i,
    input logic                             out_free_valid_i,
    input logic           [      CellW-1:0] out_free_cell_i,
    input logic           [     OutAddrW:0] out_free_beats_i,
    input logic                             pick_i
);

  localparam mzd_cfg_t Cfg = '{num_cells: 2, nr_max: 4, k_max: 4, num_engines: NumEngines};
  localparam int unsigned NumCells = 2;
  localparam int unsigned TileNoW = 4;
  localparam int unsigned CountW = 5;
  localparam int unsigned StreamDepth = 4;
  localparam int unsigned StreamIdxW = 2;
  localparam int unsigned TagBits = CellW + 1 + TileNoW + CtxWordIdxW;
  localparam logic [CtxWordIdxW-1:0] LastWord = CtxWordIdxW'(CtxStreamWords - 1);

  // ===========================================================================
  // Device under test
  // ===========================================================================

  mzd_cell_state_e [  NumCells-1:0]                cell_state;
  logic            [  NumCells-1:0]                cell_accept;
  logic            [  NumCells-1:0]                cell_enabled;
  logic            [  NumCells-1:0]                cell_init;
  logic            [  NumCells-1:0]                cell_clear;
  logic            [  NumCells-1:0][VecCountW-1:0] vec_count_q;
  logic                                            release_valid;
  logic            [     CellW-1:0]                release_cell;
  logic            [     InAddrW:0]                release_beats;
  logic            [NumEngines-1:0]                rd_req_valid;
  mzd_rd_req_t     [NumEngines-1:0]                rd_req;
  logic            [  NumCells-1:0]                slot_free;
  logic            [  TileVecW-1:0]                slot_count;
  logic                                            ctx_wr_ready;
  logic            [  NumCells-1:0]                prep_busy;
  logic            [NumEngines-1:0]                job_valid;
  mzd_job_t        [NumEngines-1:0]                job;
  logic            [NumEngines-1:0]                ctx_valid;
  mzd_ctx_word_t   [NumEngines-1:0]                ctx;
  logic                                            commit_valid;
  logic            [     CellW-1:0]                commit_cell;
  logic            [    OutAddrW:0]                commit_beats;
  logic            [  NumCells-1:0]                out_flush;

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
      .vec_count_i       (vec_count_q),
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
      .slot_count_i      (slot_count),
      .ctx_wr_valid_i    (ctx_wr_valid_i),
      .ctx_wr_cell_i     (ctx_wr_cell_i),
      .ctx_wr_word_i     (ctx_wr_word_i),
      .ctx_wr_data_i     (ctx_wr_data_i),
      .ctx_wr_ready_o    (ctx_wr_ready),
      .ctx_done_valid_i  (ctx_done_valid_i),
      .ctx_done_cell_i   (ctx_done_cell_i),
      .ctx_done_meta_i   (ctx_done_meta_i),
      .prep_busy_i       (prep_busy),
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
      .drain_busy_i      ('0),
      .out_flush_o       (out_flush)
  );

  // ===========================================================================
  // Reset and free constants
  // ===========================================================================

  logic live;

  formal_live u_live (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .live_o(live)
  );

  // these registers have no reset, so each holds one free value for the run
  logic [   CellW-1:0]                tracked_cell_q;
  logic [NumCells-1:0][ TileVecW-1:0] tile_count_q;
  logic [NumCells-1:0][          3:0] hdr_beats_q;
  logic [NumCells-1:0][RingSizeW-1:0] out_size_q;

  always_ff @(posedge clk_i) begin
    tracked_cell_q <= tracked_cell_q;
    tile_count_q   <= tile_count_q;
    hdr_beats_q    <= hdr_beats_q;
    out_size_q     <= out_size_q;
  end

  // the tracked RAM address of the context RAM model
  logic [7:0] tracked_addr;
  assign tracked_addr = u_dut.u_stream.u_ctx_ram.g_macro[0].u_ram.tracked_addr_q;

  // ===========================================================================
  // Cell events
  // ===========================================================================

  logic [NumCells-1:0] enable_go;
  logic [NumCells-1:0] cell_restart;

  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      enable_go[c]    = cell_state[c] == CellDisabled && ctl_enable_i[c];
      cell_restart[c] = enable_go[c] || cell_clear[c];
    end
  end

  // ===========================================================================
  // Ingress model
  // ===========================================================================

  // vector counts clear on init and clear, as the ingress does one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vec_count_q <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (cell_init[c] || cell_clear[c]) begin
          vec_count_q[c] <= '0;
        end else if (vec_arrive_i[c] && cell_enabled[c]) begin
          vec_count_q[c] <= vec_count_q[c] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Prep model
  // ===========================================================================

  logic [NumCells-1:0]              epoch_q;
  logic [NumCells-1:0]              take;
  logic [NumCells-1:0]              owed;
  logic [NumCells-1:0][        2:0] reserved_q;
  logic [NumCells-1:0][TileNoW-1:0] fill_tile_q;
  logic [NumCells-1:0]              tracked_word_written_q;
  logic [NumCells-1:0]              done;
  logic [NumCells-1:0]              write_keep;
  logic                             write_fire;

  assign write_fire = ctx_wr_valid_i && ctx_wr_ready;

  formal_prep_model #(
      .NumCells(NumCells),
      .TileNoW (TileNoW)
  ) u_prep (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cell_state_i      (cell_state),
      .restart_i         (cell_restart),
      .slot_take_valid_i (slot_take_valid_i),
      .slot_take_cell_i  (slot_take_cell_i),
      .slot_count_valid_i(slot_count_valid_i),
      .slot_count_cell_i (slot_count_cell_i),
      .ctx_done_valid_i  (ctx_done_valid_i),
      .ctx_done_cell_i   (ctx_done_cell_i),
      .take_o            (take),
      .count_o           (),
      .done_o            (done),
      .keep_o            (write_keep),
      .reserved_o        (reserved_q),
      .fill_tile_o       (fill_tile_q),
      .owed_o            (owed),
      .age_o             (),
      .due_o             ()
  );

  // every tile of a cell has the cell's count, which prep reads from the header
  assign slot_count = tile_count_q[slot_count_cell_i[0]];

  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      prep_busy[c] = reserved_q[c] != '0;
    end
  end

  // tile epoch per enable, and the tracked word written for the tile in prep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q                <= '0;
      tracked_word_written_q <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (enable_go[c]) begin
          epoch_q[c] <= !epoch_q[c];
        end
        if (cell_restart[c] || done[c]) begin
          tracked_word_written_q[c] <= 1'b0;
        end else if (write_fire && ctx_wr_cell_i == CellW'(c)
                     && ctx_wr_word_i == tracked_addr[4:0]) begin
          tracked_word_written_q[c] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Engine model
  // ===========================================================================

  logic [NumEngines-1:0]      job_fire;
  logic [NumEngines-1:0]      rd_fire;
  logic [NumEngines-1:0]      word_fire;
  logic [NumEngines-1:0]      stream_end;
  logic [NumEngines-1:0][3:0] reads_open_q;
  logic [NumEngines-1:0][3:0] jobs_open_q;
  logic [NumEngines-1:0][3:0] reads_done_open_q;
  logic [NumEngines-1:0][3:0] streams_done_open_q;
  logic [NumEngines-1:0][3:0] records_open_q;

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      job_fire[e]   = job_valid[e] && job_ready_i[e];
      rd_fire[e]    = rd_req_valid[e] && rd_req_ready_i[e];
      word_fire[e]  = ctx_valid[e] && ctx_ready_i[e];
      stream_end[e] = word_fire[e] && ctx[e].word == LastWord;
    end
  end

  // reads, jobs, finished reads and finished streams still owed a job_done
  formal_engine_model #(
      .NumEngines(NumEngines)
  ) u_engines (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .read_start_i        (rd_fire),
      .read_done_i         (rd_done_i),
      .job_start_i         (job_fire),
      .stream_read_i       ('0),
      .stream_taken_i      (stream_end),
      .job_done_i          (job_done_i),
      .reads_open_o        (reads_open_q),
      .records_open_o      (records_open_q),
      .reads_done_open_o   (reads_done_open_q),
      .jobs_open_o         (jobs_open_q),
      .streams_taken_open_o(streams_done_open_q),
      .streams_read_open_o ()
  );

  // ===========================================================================
  // LLR model
  // ===========================================================================

  logic [NumCells-1:0][OutAddrW:0] out_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_held_q <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (cell_restart[c]) begin
          out_held_q[c] <= '0;
        end else begin
          out_held_q[c] <= out_held_q[c]
              + ((commit_valid && commit_cell == CellW'(c)) ? commit_beats : '0)
              - ((out_free_valid_i && out_free_cell_i == CellW'(c)) ? out_free_beats_i : '0);
        end
      end
    end
  end

  // ===========================================================================
  // Input assumptions
  // ===========================================================================

  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      // rings and header lengths stay fixed, as the registers allow
      assume (cell_cfg_i[c].out_size == out_size_q[c]);
      assume (out_size_q[c] >= RingSizeW'(RecBeatsMax) && out_size_q[c] <= RingSizeW'(OutDepth));
      assume (cell_cfg_i[c].weight >= 3'd1 && cell_cfg_i[c].weight <= 3'd4);
      assume (tile_count_q[c] >= TileVecW'(1) && tile_count_q[c] <= TileVecW'(TileVecMax));
      assume (hdr_beats_q[c] >= 4'd2 && hdr_beats_q[c] <= 4'(HdrBeatsMax));

      // the registers enable a DISABLED cell only
      if (ctl_enable_i[c]) begin
        assume (cell_state[c] == CellDisabled);
      end
    end

    // prep takes a free slot, writes and finishes only reserved ones
    if (slot_take_valid_i) begin
      assume (slot_take_cell_i < CellW'(NumCells));
      assume (slot_free[slot_take_cell_i[0]]);
    end
    if (ctx_wr_valid_i) begin
      assume (ctx_wr_cell_i < CellW'(NumCells));
      assume (reserved_q[ctx_wr_cell_i[0]] != '0);
      assume (ctx_wr_data_i[TagBits-1:0]
              == {ctx_wr_cell_i, epoch_q[ctx_wr_cell_i[0]], fill_tile_q[ctx_wr_cell_i[0]],
                  ctx_wr_word_i});
    end
    // prep reports a count after the take and before the cell's next take
    // or the finish of that tile
    if (slot_count_valid_i) begin
      assume (slot_count_cell_i < CellW'(NumCells));
      assume (owed[slot_count_cell_i[0]]);
    end
    for (int c = 0; c < NumCells; c++) begin
      if (owed[c]) begin
        assume (!take[c]);
        assume (!(done[c] && reserved_q[c] == 3'd1));
      end
    end
    if (ctx_done_valid_i) begin
      assume (ctx_done_cell_i < CellW'(NumCells));
      assume (reserved_q[ctx_done_cell_i[0]] != '0);
      assume (tracked_word_written_q[ctx_done_cell_i[0]]);
      assume (!(ctx_wr_valid_i && ctx_wr_cell_i == ctx_done_cell_i));
      assume (ctx_done_meta_i.hdr.count == tile_count_q[ctx_done_cell_i[0]]);
      assume (ctx_done_meta_i.hdr_beats == hdr_beats_q[ctx_done_cell_i[0]]);
      assume (ctx_done_meta_i.hdr.tag
              == TagW'({ctx_done_cell_i, epoch_q[ctx_done_cell_i[0]],
                        fill_tile_q[ctx_done_cell_i[0]]}));
      assume (ctx_done_meta_i.vec_beats >= 3'd1
              && ctx_done_meta_i.vec_beats <= 3'(VecBeatsMax + PriorBeatsMax));
    end

    // an engine ends reads in request order, and a job only after its input
    // and its context
    for (int e = 0; e < NumEngines; e++) begin
      if (rd_done_i[e]) begin
        assume (reads_open_q[e] != '0);
      end
      if (job_done_i[e]) begin
        assume (jobs_open_q[e] != '0);
        assume (reads_done_open_q[e] != '0);
        assume (streams_done_open_q[e] != '0);
      end
    end

    // the drain frees only committed beats
    if (out_free_valid_i) begin
      assume (out_free_cell_i < CellW'(NumCells));
      assume (out_free_beats_i != '0);
      assume (out_free_beats_i <= out_held_q[out_free_cell_i[0]]);
    end
  end

  // ===========================================================================
  // Issue order and tile coverage per cell
  // ===========================================================================

  logic [NumCells-1:0][ TileNoW-1:0] issue_tile_q;
  logic [NumCells-1:0][TileVecW-1:0] issue_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_tile_q  <= '0;
      issue_index_q <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (cell_restart[c]) begin
          issue_tile_q[c]  <= '0;
          issue_index_q[c] <= '0;
        end else begin
          for (int e = 0; e < NumEngines; e++) begin
            if (job_fire[e] && job[e].cell_id == CellW'(c)) begin
              if (TileVecW'(job[e].first_index) + TileVecW'(job[e].vectors) == tile_count_q[c])
              begin
                issue_tile_q[c]  <= issue_tile_q[c] + 1'b1;
                issue_index_q[c] <= '0;
              end else begin
                issue_index_q[c] <= TileVecW'(job[e].first_index) + TileVecW'(job[e].vectors);
              end
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Context streams per engine
  // ===========================================================================

  typedef struct packed {
    logic [CellW-1:0]   cell_id;
    logic               epoch;
    logic [TileNoW-1:0] tile;
  } stream_t;

  stream_t [NumEngines-1:0][StreamDepth-1:0] streams_q;
  logic    [NumEngines-1:0][   StreamIdxW:0] stream_count_q;
  logic    [NumEngines-1:0][CtxWordIdxW-1:0] next_word_q;
  stream_t [NumEngines-1:0]                  stream_head;
  stream_t [NumEngines-1:0]                  stream_new;
  logic    [NumEngines-1:0][CtxWordIdxW-1:0] ctx_word;

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      stream_head[e] = streams_q[e][0];
      stream_new[e] = '{
          cell_id: job[e].cell_id,
          epoch: job[e].tag[TileNoW],
          tile: job[e].tag[TileNoW-1:0]
      };
      ctx_word[e] = ctx[e].word;
    end
  end

  formal_stream_queue #(
      .NumEngines(NumEngines),
      .EntryW    ($bits(stream_t)),
      .Depth     (StreamDepth)
  ) u_streams (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (job_fire),
      .push_entry_i(stream_new),
      .word_fire_i (word_fire),
      .word_i      (ctx_word),
      .entries_o   (streams_q),
      .count_o     (stream_count_q),
      .next_word_o (next_word_q)
  );

  // ===========================================================================
  // Tracked job of one cell
  // ===========================================================================

  logic [        3:0] issued_open_q;
  logic [        3:0] uncommitted_q;
  logic               tracking_q;
  logic               released_q;
  logic               read_seen_q;
  logic               records_seen_q;
  logic [        3:0] release_ahead_q;
  logic [        3:0] commit_ahead_q;
  logic [        3:0] read_ahead_q;
  logic [        3:0] records_ahead_q;
  logic [EngineW-1:0] tracked_engine_q;
  logic [  InAddrW:0] expect_release_q;
  logic [ OutAddrW:0] expect_records_q;

  logic               tracked_rd;
  logic [EngineW-1:0] tracked_rd_engine;
  logic [  InAddrW:0] rd_release;
  logic [ OutAddrW:0] rd_records;
  logic               tracked_release;
  logic               tracked_commit;

  always_comb begin
    tracked_rd        = 1'b0;
    tracked_rd_engine = '0;
    rd_release        = '0;
    rd_records        = '0;
    for (int e = 0; e < NumEngines; e++) begin
      if (rd_fire[e] && rd_req[e].cell_id == tracked_cell_q) begin
        tracked_rd = 1'b1;
        tracked_rd_engine = EngineW'(e);
        rd_release        = (InAddrW + 1)'(rd_req[e].beats)
                          + ((job[e].first_index == '0) ? (InAddrW + 1)'(hdr_beats_q[tracked_cell_q[0]]) : '0);
        rd_records = (OutAddrW + 1)'(job[e].vectors) *
            (OutAddrW + 1)'(mzd_rec_beats(job[e].nt_m1, job[e].bits_axis_m1));
      end
    end
    tracked_release = release_valid && release_cell == tracked_cell_q;
    tracked_commit  = commit_valid && commit_cell == tracked_cell_q;
  end

  formal_tracked_job #(
      .NumEngines(NumEngines),
      .EngineIdxW(EngineW)
  ) u_tracked (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .restart_i       (cell_restart[tracked_cell_q[0]]),
      .start_i         (tracked_rd),
      .pick_i          (pick_i),
      .start_engine_i  (tracked_rd_engine),
      .start_release_i (rd_release),
      .start_records_i (rd_records),
      .release_i       (tracked_release),
      .commit_i        (tracked_commit),
      .read_done_i     (rd_done_i),
      .job_done_i      (job_done_i),
      .reads_open_i    (reads_open_q),
      .records_open_i  (records_open_q),
      .picked_o        (),
      .unreleased_o    (issued_open_q),
      .uncommitted_o   (uncommitted_q),
      .tracking_o      (tracking_q),
      .released_o      (released_q),
      .read_seen_o     (read_seen_q),
      .records_seen_o  (records_seen_q),
      .release_ahead_o (release_ahead_q),
      .commit_ahead_o  (commit_ahead_q),
      .read_ahead_o    (read_ahead_q),
      .records_ahead_o (records_ahead_q),
      .engine_o        (tracked_engine_q),
      .expect_release_o(expect_release_q),
      .expect_records_o(expect_records_q)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

  // issue: each job carries its own tile and continues where the last ended
  for (genvar e = 0; e < NumEngines; e++) begin : g_engine_check
    always_comb begin
      if (live && job_fire[e]) begin
        a_job_cell : assert (job[e].cell_id < CellW'(NumCells));
        a_job_tile :
        assert (job[e].tag == TagW'({job[e].cell_id, epoch_q[job[e].cell_id[0]],
                                                   issue_tile_q[job[e].cell_id[0]]}));
        a_job_index : assert (TileVecW'(job[e].first_index) == issue_index_q[job[e].cell_id[0]]);
        a_job_size :
        assert (job[e].vectors != '0 && TileVecW'(job[e].first_index)
            + TileVecW'(job[e].vectors) <= tile_count_q[job[e].cell_id[0]]);
      end
      if (live && rd_fire[e]) begin
        a_read_matches_job : assert (rd_req[e].cell_id == job[e].cell_id);
      end
    end

    // context words: own cell and tile, in word order
    always_comb begin
      if (live) begin
        a_stream_queue : assert (stream_count_q[e] <= (StreamIdxW + 1)'(3));
      end
      if (live && word_fire[e]) begin
        a_word_has_job : assert (stream_count_q[e] != '0);
        a_word_order : assert (ctx[e].word == next_word_q[e]);
      end
      if (live && word_fire[e]
          && {stream_head[e].cell_id[0], stream_head[e].tile[1:0], ctx[e].word} == tracked_addr)
      begin
        a_word_data :
        assert (ctx[e].data[TagBits-1:0]
            == {stream_head[e].cell_id, stream_head[e].epoch, stream_head[e].tile, ctx[e].word});
      end
    end
  end

  // retirement of the tracked cell in issue order
  always_comb begin
    if (live && tracked_release) begin
      a_release_issued : assert (issued_open_q != '0);
    end
    if (live && tracked_commit) begin
      a_commit_issued : assert (uncommitted_q != '0);
    end
    if (live && tracking_q && tracked_release && release_ahead_q == '0) begin
      a_release_in_order : assert (!released_q && read_seen_q);
      a_release_beats : assert (release_beats == expect_release_q);
    end
    if (live && tracking_q && tracked_commit && commit_ahead_q == '0) begin
      a_commit_in_order : assert (released_q && records_seen_q);
      a_commit_beats : assert (commit_beats == expect_records_q);
    end

    // a flush completes only when every issued job of the cell is committed
    if (live && cell_clear[tracked_cell_q[0]]) begin
      a_flush_no_job_lost : assert (uncommitted_q == '0);
    end

    // the slot being filled is not the one still issuing
    if (live && write_fire && write_keep[ctx_wr_cell_i[0]]
        && issue_tile_q[ctx_wr_cell_i[0]] != fill_tile_q[ctx_wr_cell_i[0]]) begin
      a_slot_not_pending :
      assert (issue_tile_q[ctx_wr_cell_i[0]][1:0] != fill_tile_q[ctx_wr_cell_i[0]][1:0]);
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  always_comb begin
    if (live) begin
      c_second_job : cover (job_fire[0] && job[0].first_index != '0);
      c_release_tracked : cover (tracking_q && tracked_release && release_ahead_q == '0);
      c_words_streamed : cover (word_fire[0] && ctx[0].word == 5'd3);
    end
  end

endmodule
