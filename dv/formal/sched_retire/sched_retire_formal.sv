// =============================================================================
// sched_retire_formal.sv : proof harness for mzd_sched_retire
// =============================================================================

module sched_retire_formal
  import mzd_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic [       1:0] cell_reset_i,
    input logic              dispatch_valid_i,
    input logic [ CellW-1:0] dispatch_cell_i,
    input logic              dispatch_engine_i,
    input logic [ InAddrW:0] dispatch_release_i,
    input logic [OutAddrW:0] dispatch_rec_i,
    input logic [       1:0] rd_done_i,
    input logic [       1:0] job_done_i,
    input logic              pick_i
);

  localparam mzd_cfg_t Cfg = '{num_cells: 2, nr_max: 4, k_max: 4, num_engines: 2};
  localparam int unsigned NumCells = 2;
  localparam int unsigned NumEngines = 2;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic [  NumCells-1:0] jobs_full;
  logic [  NumCells-1:0] jobs_empty;
  logic [  NumCells-1:0] unreleased;
  logic [NumEngines-1:0] engine_space;
  logic                  release_valid;
  logic [     CellW-1:0] release_cell;
  logic [     InAddrW:0] release_beats;
  logic                  commit_valid;
  logic [     CellW-1:0] commit_cell;
  logic [    OutAddrW:0] commit_beats;

  mzd_sched_retire #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cell_reset_i      (cell_reset_i),
      .dispatch_valid_i  (dispatch_valid_i),
      .dispatch_cell_i   (dispatch_cell_i),
      .dispatch_engine_i (dispatch_engine_i),
      .dispatch_release_i(dispatch_release_i),
      .dispatch_rec_i    (dispatch_rec_i),
      .rd_done_i         (rd_done_i),
      .job_done_i        (job_done_i),
      .jobs_full_o       (jobs_full),
      .jobs_empty_o      (jobs_empty),
      .unreleased_o      (unreleased),
      .engine_space_o    (engine_space),
      .release_valid_o   (release_valid),
      .release_cell_o    (release_cell),
      .release_beats_o   (release_beats),
      .commit_valid_o    (commit_valid),
      .commit_cell_o     (commit_cell),
      .commit_beats_o    (commit_beats)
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

  // no reset, so the solver picks the tracked cell
  logic [CellW-1:0] tracked_cell_q;

  always_ff @(posedge clk_i) begin
    tracked_cell_q <= tracked_cell_q;
  end

  // ===========================================================================
  // Engine model
  // ===========================================================================

  logic [NumEngines-1:0]      dispatch_to;
  logic [NumEngines-1:0][3:0] reads_open_q;
  logic [NumEngines-1:0][3:0] records_open_q;
  logic [NumEngines-1:0][3:0] reads_done_open_q;

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      dispatch_to[e] = dispatch_valid_i && dispatch_engine_i == 1'(e);
    end
  end

  formal_engine_model #(
      .NumEngines(NumEngines)
  ) u_engines (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .read_start_i        (dispatch_to),
      .read_done_i         (rd_done_i),
      .job_start_i         ('0),
      .stream_read_i       ('0),
      .stream_taken_i      ('0),
      .job_done_i          (job_done_i),
      .reads_open_o        (reads_open_q),
      .records_open_o      (records_open_q),
      .reads_done_open_o   (reads_done_open_q),
      .jobs_open_o         (),
      .streams_taken_open_o(),
      .streams_read_open_o ()
  );

  // ===========================================================================
  // Input assumptions
  // ===========================================================================

  always_comb begin
    // dispatch checks the cell's job FIFO and the engine's references
    if (dispatch_valid_i) begin
      assume (dispatch_cell_i < CellW'(NumCells));
      assume (!jobs_full[dispatch_cell_i[0]]);
      assume (engine_space[dispatch_engine_i]);
      assume (!cell_reset_i[dispatch_cell_i[0]]);
    end

    // a cell restarts only with an empty job FIFO
    for (int c = 0; c < NumCells; c++) begin
      if (cell_reset_i[c]) begin
        assume (jobs_empty[c]);
      end
    end

    // an engine ends reads in order, and a job only after its read
    for (int e = 0; e < NumEngines; e++) begin
      if (rd_done_i[e]) begin
        assume (reads_open_q[e] != '0);
      end
      if (job_done_i[e]) begin
        assume (reads_done_open_q[e] != '0);
      end
    end
  end

  // ===========================================================================
  // Tracked job of one cell
  // ===========================================================================

  logic              tracked_dispatch;
  logic              tracked_release;
  logic              tracked_commit;
  logic              tracked_reset;
  logic              tracked_picked;

  logic [       3:0] unreleased_q;
  logic [       3:0] uncommitted_q;
  logic [       3:0] commits_q;
  logic              tracking_q;
  logic              released_q;
  logic              read_seen_q;
  logic              records_seen_q;
  logic [       3:0] release_ahead_q;
  logic [       3:0] commit_ahead_q;
  logic [       3:0] read_ahead_q;
  logic [       3:0] records_ahead_q;
  logic              tracked_engine_q;
  logic [       2:0] tracked_pos_q;
  logic [ InAddrW:0] expect_release_q;
  logic [OutAddrW:0] expect_records_q;

  assign tracked_dispatch = dispatch_valid_i && dispatch_cell_i == tracked_cell_q;
  assign tracked_release  = release_valid && release_cell == tracked_cell_q;
  assign tracked_commit   = commit_valid && commit_cell == tracked_cell_q;
  assign tracked_reset    = tracked_cell_q < CellW'(NumCells) && cell_reset_i[tracked_cell_q[0]];

  formal_tracked_job #(
      .NumEngines(NumEngines),
      .EngineIdxW(1)
  ) u_tracked (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .restart_i       (tracked_reset),
      .start_i         (tracked_dispatch),
      .pick_i          (pick_i),
      .start_engine_i  (dispatch_engine_i),
      .start_release_i (dispatch_release_i),
      .start_records_i (dispatch_rec_i),
      .release_i       (tracked_release),
      .commit_i        (tracked_commit),
      .read_done_i     (rd_done_i),
      .job_done_i      (job_done_i),
      .reads_open_i    (reads_open_q),
      .records_open_i  (records_open_q),
      .picked_o        (tracked_picked),
      .unreleased_o    (unreleased_q),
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

  // Jobs of all cells not yet committed, and how many of them the tracked job
  // found ahead of it. A cell restarts only with no jobs, so neither count
  // changes at a restart.
  logic [4:0] all_uncommitted_q;
  logic [4:0] global_ahead_q;
  logic       held_behind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      all_uncommitted_q <= '0;
      global_ahead_q    <= '0;
    end else begin
      all_uncommitted_q <= all_uncommitted_q + 5'(dispatch_valid_i) - 5'(commit_valid);
      if (tracked_picked) begin
        global_ahead_q <= all_uncommitted_q - 5'(commit_valid);
      end else if (tracking_q && commit_valid && global_ahead_q != '0) begin
        global_ahead_q <= global_ahead_q - 1'b1;
      end
    end
  end

  // a later job of the other cell was ready to commit while the tracked job
  // was the oldest
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_behind_q <= 1'b0;
    end else if (tracked_picked) begin
      held_behind_q <= 1'b0;
    end else if (tracking_q && global_ahead_q == '0 && tracked_cell_q < CellW'(NumCells)
                 && u_dut.count_q[!tracked_cell_q[0]] != '0
                 && u_dut.released_q[!tracked_cell_q[0]][u_dut.head_q[!tracked_cell_q[0]]]
                 && u_dut.rec_done_q[!tracked_cell_q[0]][u_dut.head_q[!tracked_cell_q[0]]]) begin
      held_behind_q <= 1'b1;
    end
  end

  // commits of the cell, and the reference place of the tracked job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commits_q     <= '0;
      tracked_pos_q <= '0;
    end else if (!tracked_reset) begin
      if (tracked_commit && commits_q != 4'hf) begin
        commits_q <= commits_q + 1'b1;
      end
      if (tracked_picked) begin
        tracked_pos_q <= dispatch_engine_i ? u_dut.g_engine[1].u_rec_ref.write_ptr_q
                                           : u_dut.g_engine[0].u_rec_ref.write_ptr_q;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (live) begin
      a_release_cell : assert (!release_valid || release_cell < CellW'(NumCells));
      a_commit_cell : assert (!commit_valid || commit_cell < CellW'(NumCells));
    end

    // nothing leaves that was not issued
    if (live && tracked_release) begin
      a_release_issued : assert (unreleased_q != '0);
    end
    if (live && tracked_commit) begin
      a_commit_issued : assert (uncommitted_q != '0);
    end

    // the tracked job leaves in issue order, once, with its own beat counts
    if (live && tracking_q && tracked_release && release_ahead_q == '0) begin
      a_release_in_order : assert (!released_q && read_seen_q);
      a_release_beats : assert (release_beats == expect_release_q);
    end
    if (live && tracking_q && tracked_commit && commit_ahead_q == '0) begin
      a_commit_in_order : assert (released_q && records_seen_q);
      a_commit_beats : assert (commit_beats == expect_records_q);
    end

    // the tracked job is committed after every job issued before it, of any
    // cell, and before every job issued after it
    if (live && tracking_q && commit_valid) begin
      a_commit_dispatch_order :
      assert ((global_ahead_q == '0) == (tracked_commit && commit_ahead_q == '0));
    end

    // an empty job FIFO means every issued job is committed or leaving now
    if (live && tracked_cell_q < CellW'(NumCells) && jobs_empty[tracked_cell_q[0]]) begin
      a_empty_all_committed : assert (uncommitted_q == 4'(tracked_commit));
    end
  end

  // ===========================================================================
  // Invariants for induction
  // ===========================================================================

  typedef struct packed {
    logic [CellW-1:0] cell_id;
    logic [2:0]       index;
  } job_ref_t;

  logic     [  NumCells-1:0][2:0] head;
  logic     [  NumCells-1:0][3:0] count;
  logic     [  NumCells-1:0][7:0] read_done;
  logic     [  NumCells-1:0][7:0] rec_done;
  logic     [  NumCells-1:0][7:0] released;
  job_ref_t [NumEngines-1:0][7:0] read_store;
  job_ref_t [NumEngines-1:0][7:0] rec_store;
  logic     [NumEngines-1:0][2:0] read_ptr;
  logic     [NumEngines-1:0][2:0] rec_ptr;
  logic     [NumEngines-1:0][2:0] read_wr_ptr;
  logic     [NumEngines-1:0][2:0] rec_wr_ptr;
  logic     [NumEngines-1:0][3:0] read_count;
  logic     [NumEngines-1:0][3:0] rec_count;
  logic     [NumEngines-1:0][7:0] read_held;
  logic     [NumEngines-1:0][7:0] rec_held;

  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      head[c]      = u_dut.head_q[c];
      count[c]     = u_dut.count_q[c];
      read_done[c] = u_dut.read_done_q[c];
      rec_done[c]  = u_dut.rec_done_q[c];
      released[c]  = u_dut.released_q[c];
    end
  end

  // reference FIFOs by storage position
  for (genvar e = 0; e < NumEngines; e++) begin : g_refs
    always_comb begin
      read_ptr[e]    = u_dut.g_engine[e].u_read_ref.read_ptr_q;
      rec_ptr[e]     = u_dut.g_engine[e].u_rec_ref.read_ptr_q;
      read_wr_ptr[e] = u_dut.g_engine[e].u_read_ref.write_ptr_q;
      rec_wr_ptr[e]  = u_dut.g_engine[e].u_rec_ref.write_ptr_q;
      read_count[e]  = u_dut.g_engine[e].u_read_ref.count_q;
      rec_count[e]   = u_dut.g_engine[e].u_rec_ref.count_q;
      for (int p = 0; p < 8; p++) begin
        read_store[e][p] = u_dut.g_engine[e].u_read_ref.storage_q[p];
        rec_store[e][p]  = u_dut.g_engine[e].u_rec_ref.storage_q[p];
        read_held[e][p]  = {1'b0, 3'(3'(p) - read_ptr[e])} < read_count[e];
        rec_held[e][p]   = {1'b0, 3'(3'(p) - rec_ptr[e])} < rec_count[e];
      end
    end
  end

  logic     [3:0] tracked_offset;
  logic     [2:0] tracked_index;
  logic           tracked_leaving;
  logic     [3:0] release_wait;
  job_ref_t       tracked_ref;

  // dispatch order FIFO by storage position
  logic     [3:0] order_ptr;
  logic     [3:0] order_wr_ptr;
  logic     [4:0] order_count;
  logic     [4:0] order_cell1;
  logic     [4:0] global_offset;
  logic     [3:0] cell_before;
  logic           order_tracked;

  always_comb begin
    order_ptr     = u_dut.u_order.read_ptr_q;
    order_wr_ptr  = u_dut.u_order.write_ptr_q;
    order_count   = u_dut.u_order.count_q;
    global_offset = global_ahead_q - 5'(commit_valid);
    order_cell1   = '0;
    cell_before   = '0;
    order_tracked = 1'b0;
    for (int p = 0; p < 16; p++) begin
      logic [3:0] slot;
      slot = order_ptr + 4'(p);
      if (5'(p) < order_count && u_dut.u_order.storage_q[slot] == 1'b1) begin
        order_cell1 = order_cell1 + 1'b1;
      end
      if (5'(p) < global_offset && u_dut.u_order.storage_q[slot] == tracked_cell_q[0]) begin
        cell_before = cell_before + 1'b1;
      end
      if (5'(p) == global_offset) begin
        order_tracked = u_dut.u_order.storage_q[slot] == tracked_cell_q[0];
      end
    end
  end

  always_comb begin
    tracked_offset = commit_ahead_q - 4'(tracked_commit);
    tracked_index = head[tracked_cell_q[0]] + tracked_offset[2:0];
    tracked_leaving = tracked_commit && commit_ahead_q == '0;
    tracked_ref = '{cell_id: tracked_cell_q, index: tracked_index};
    release_wait    = tracked_offset
        - 4'(tracked_offset != '0 && released[tracked_cell_q[0]][head[tracked_cell_q[0]]]);
  end

  always_comb begin
    if (live) begin
      // job FIFOs: a window from the head, only the head released, read done
      // before release and before records
      for (int c = 0; c < NumCells; c++) begin
        assert (count[c] <= 4'd8);
        assert (u_dut.tail_q[c] == head[c] + count[c][2:0]);
        assert (u_dut.unreleased_q[c] == count[c] - 4'(count[c] != '0 && released[c][head[c]]));
        for (int k = 0; k < 8; k++) begin
          if (4'(k) < count[c]) begin
            if (k != 0) begin
              assert (!released[c][3'(head[c]+3'(k))]);
            end
            if (released[c][3'(head[c]+3'(k))] || rec_done[c][3'(head[c]+3'(k))]) begin
              assert (read_done[c][3'(head[c]+3'(k))]);
            end
          end
        end
      end

      // a release on the output is the head job of its cell
      if (release_valid) begin
        i_release_head :
        assert (count[release_cell[0]] != '0
            && released[release_cell[0]][head[release_cell[0]]]
            && release_beats == u_dut.release_beats_q[release_cell[0]][head[release_cell[0]]]);
      end

      // reference FIFOs: both written together, the read references are the
      // newest record references, and each names an unfinished job
      for (int e = 0; e < NumEngines; e++) begin
        assert (rec_count[e] <= 4'd8 && read_count[e] <= rec_count[e]);
        assert (read_wr_ptr[e] == rec_wr_ptr[e]);
        assert (rec_wr_ptr[e] == rec_ptr[e] + rec_count[e][2:0]);
        assert (read_wr_ptr[e] == read_ptr[e] + read_count[e][2:0]);
        assert (reads_open_q[e] == read_count[e] && records_open_q[e] == rec_count[e]
            && reads_done_open_q[e] == rec_count[e] - read_count[e]);
        for (int p = 0; p < 8; p++) begin
          if (read_held[e][p]) begin
            assert (rec_held[e][p] && read_store[e][p] == rec_store[e][p]);
          end
          if (rec_held[e][p]) begin
            assert (rec_store[e][p].cell_id < CellW'(NumCells));
            assert ({1'b0, 3'(rec_store[e][p].index - head[rec_store[e][p].cell_id[0]])}
                < count[rec_store[e][p].cell_id[0]]);
            assert (!rec_done[rec_store[e][p].cell_id[0]][rec_store[e][p].index]);
            assert (read_done[rec_store[e][p].cell_id[0]][rec_store[e][p].index]
                == !read_held[e][p]);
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

      // dispatch order: one entry per job held, in each cell's order
      i_order_window :
      assert (order_count <= 5'd16 && order_wr_ptr == order_ptr + order_count[3:0]
          && order_count == 5'(count[0]) + 5'(count[1]) && order_cell1 == 5'(count[1])
          && all_uncommitted_q == order_count + 5'(commit_valid));

      // tracked cell counters
      if (tracked_cell_q < CellW'(NumCells)) begin
        i_tracked_counts :
        assert (unreleased_q == u_dut.unreleased_q[tracked_cell_q[0]]
            + 4'(tracked_release) && uncommitted_q == count[tracked_cell_q[0]]
            + 4'(tracked_commit));
      end else begin
        i_tracked_idle : assert (!tracking_q && unreleased_q == '0 && uncommitted_q == '0);
      end

      // the tracked job in its cell's window and in its engine's references
      if (tracking_q && tracked_leaving) begin
        i_leaving :
        assert (released_q && records_seen_q && release_ahead_q == '0 && !tracked_release
            && global_ahead_q == '0);
      end
      if (tracking_q && !tracked_leaving) begin
        i_tracked_window : assert (tracked_offset < count[tracked_cell_q[0]]);
        i_tracked_order :
        assert (global_offset < order_count && order_tracked && cell_before == tracked_offset
            && global_ahead_q >= 5'(commit_valid));
        i_tracked_beats :
        assert (
            u_dut.release_beats_q[tracked_cell_q[0]][tracked_index] == expect_release_q
            && u_dut.rec_beats_q[tracked_cell_q[0]][tracked_index] == expect_records_q);
        i_tracked_done :
        assert (read_done[tracked_cell_q[0]][tracked_index] == read_seen_q
            && rec_done[tracked_cell_q[0]][tracked_index] == records_seen_q);
        if (released_q) begin
          i_tracked_released :
          assert (released[tracked_cell_q[0]][tracked_index]
              && tracked_offset == '0 && release_ahead_q == '0 && !tracked_release);
        end else if (released[tracked_cell_q[0]][tracked_index]) begin
          i_tracked_releasing :
          assert (tracked_offset == '0 && release_ahead_q == '0 && tracked_release);
        end else begin
          i_release_ahead : assert (release_ahead_q == release_wait + 4'(tracked_release));
        end
        if (!records_seen_q) begin
          i_tracked_rec_ref :
          assert (rec_held[tracked_engine_q][tracked_pos_q]
              && rec_store[tracked_engine_q][tracked_pos_q] == tracked_ref
              && records_ahead_q == {1'b0, 3'(tracked_pos_q - rec_ptr[tracked_engine_q])});
        end
        if (!read_seen_q) begin
          i_tracked_read_ref :
          assert (read_held[tracked_engine_q][tracked_pos_q]
              && read_ahead_q == {1'b0, 3'(tracked_pos_q - read_ptr[tracked_engine_q])});
        end
      end
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  always_comb begin
    if (live) begin
      c_commit_tracked : cover (tracking_q && tracked_commit && commit_ahead_q == '0);
      c_commit_wrapped :
      cover (tracking_q && tracked_commit && commit_ahead_q == '0 && commits_q >= 4'd8);
      c_commit_held_behind :
      cover (tracking_q && tracked_commit && commit_ahead_q == '0 && held_behind_q);
      c_commit_other_engine :
      cover (tracking_q && tracked_commit && commit_ahead_q == '0
                                     && tracked_engine_q && commits_q != '0);
    end
  end

endmodule
