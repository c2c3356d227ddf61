// =============================================================================
// mzd_sched_retire_sva.sv : bound checker for mzd_sched_retire
// =============================================================================

module mzd_sched_retire_sva
  import mzd_pkg::*;
#(
    parameter  mzd_pkg::mzd_cfg_t Cfg        = mzd_pkg::MzdCfgDefault,
    localparam int unsigned       NumCells   = Cfg.num_cells,
    localparam int unsigned       NumEngines = Cfg.num_engines,
    localparam int unsigned       EngineIdxW = (NumEngines > 1) ? $clog2(NumEngines) : 1,
    localparam int unsigned       CellIdxW   = mzd_cell_idx_w(Cfg.num_cells)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [  NumCells-1:0] cell_reset_i,
    input logic                  dispatch_valid_i,
    input logic [     CellW-1:0] dispatch_cell_i,
    input logic [EngineIdxW-1:0] dispatch_engine_i,
    input logic [     InAddrW:0] dispatch_release_i,
    input logic [    OutAddrW:0] dispatch_rec_i,
    input logic [NumEngines-1:0] rd_done_i,
    input logic [NumEngines-1:0] job_done_i,
    input logic [  NumCells-1:0] jobs_full_o,
    input logic [  NumCells-1:0] jobs_empty_o,
    input logic [NumEngines-1:0] engine_space_o,
    input logic                  release_valid_o,
    input logic [     CellW-1:0] release_cell_o,
    input logic [     InAddrW:0] release_beats_o,
    input logic                  commit_valid_o,
    input logic [     CellW-1:0] commit_cell_o,
    input logic [    OutAddrW:0] commit_beats_o
);

  typedef struct {
    logic [InAddrW:0]  release_beats;
    logic [OutAddrW:0] rec_beats;
    bit                read_done;
    bit                rec_done;
  } job_t;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  job_t jobs_q     [int];
  int   cell_jobs_q[  NumCells] [$];
  int   released_q [  NumCells];
  int   read_refs_q[NumEngines] [$];
  int   rec_refs_q [NumEngines] [$];
  int   order_q    [         $];
  int   next_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_q.delete();
      order_q.delete();
      for (int c = 0; c < NumCells; c++) begin
        cell_jobs_q[c].delete();
        released_q[c] <= 0;
      end
      for (int e = 0; e < NumEngines; e++) begin
        read_refs_q[e].delete();
        rec_refs_q[e].delete();
      end
      next_id_q <= 0;
    end else begin
      // dispatch
      if (dispatch_valid_i && int'(dispatch_cell_i) < NumCells) begin
        job_t job;
        job.release_beats = dispatch_release_i;
        job.rec_beats     = dispatch_rec_i;
        job.read_done     = 0;
        job.rec_done      = 0;
        jobs_q[next_id_q] = job;
        cell_jobs_q[int'(dispatch_cell_i)].push_back(next_id_q);
        order_q.push_back(next_id_q);
        read_refs_q[int'(dispatch_engine_i)].push_back(next_id_q);
        rec_refs_q[int'(dispatch_engine_i)].push_back(next_id_q);
        next_id_q <= next_id_q + 1;
      end

      // engine progress, in order per engine
      for (int e = 0; e < NumEngines; e++) begin
        if (rd_done_i[e] && read_refs_q[e].size() != 0) begin
          jobs_q[read_refs_q[e].pop_front()].read_done = 1;
        end
        if (job_done_i[e] && rec_refs_q[e].size() != 0) begin
          jobs_q[rec_refs_q[e].pop_front()].rec_done = 1;
        end
      end

      // release and commit
      for (int c = 0; c < NumCells; c++) begin
        released_q[c] <= released_q[c]
            + int'(release_valid_o && int'(release_cell_o) == c
                   && released_q[c] < cell_jobs_q[c].size())
            - int'(commit_valid_o && int'(commit_cell_o) == c && released_q[c] != 0);
      end
      if (commit_valid_o && int'(commit_cell_o) < NumCells
          && cell_jobs_q[int'(commit_cell_o)].size() != 0) begin
        int id;
        id = cell_jobs_q[int'(commit_cell_o)].pop_front();
        jobs_q.delete(id);
        foreach (order_q[i]) begin
          if (order_q[i] == id) begin
            order_q.delete(i);
            break;
          end
        end
      end

      for (int c = 0; c < NumCells; c++) begin
        if (cell_reset_i[c]) begin
          foreach (cell_jobs_q[c][k]) begin
            order_q = order_q.find(id) with (id != cell_jobs_q[c][k]);
          end
          cell_jobs_q[c].delete();
          released_q[c] <= 0;
        end
      end
    end
  end

  // ===========================================================================
  // Expected values
  // ===========================================================================

  logic                  release_ok;
  logic                  commit_ok;
  logic                  commit_oldest;
  logic [  NumCells-1:0] empty_ok;
  logic [NumEngines-1:0] read_open;
  logic [NumEngines-1:0] record_ready;

  always_comb begin
    int   cell_index;
    job_t job;

    release_ok = 1'b0;
    cell_index = int'(release_cell_o);
    if (cell_index < NumCells && released_q[cell_index] < cell_jobs_q[cell_index].size()) begin
      job = jobs_q[cell_jobs_q[cell_index][released_q[cell_index]]];
      release_ok = job.read_done && job.release_beats == release_beats_o;
    end

    commit_ok  = 1'b0;
    cell_index = int'(commit_cell_o);
    if (cell_index < NumCells && released_q[cell_index] != 0
        && cell_jobs_q[cell_index].size() != 0) begin
      job = jobs_q[cell_jobs_q[cell_index][0]];
      commit_ok = job.rec_done && job.rec_beats == commit_beats_o;
    end

    // the job committed is the oldest uncommitted job of all cells
    commit_oldest = 1'b0;
    if (cell_index < NumCells && cell_jobs_q[cell_index].size() != 0 && order_q.size() != 0) begin
      commit_oldest = order_q[0] == cell_jobs_q[cell_index][0];
    end

    for (int c = 0; c < NumCells; c++) begin
      empty_ok[c] = cell_jobs_q[c].size() == int'(commit_valid_o && int'(commit_cell_o) == c);
    end

    for (int e = 0; e < NumEngines; e++) begin
      read_open[e]    = read_refs_q[e].size() != 0;
      record_ready[e] = rec_refs_q[e].size() != 0 && jobs_q[rec_refs_q[e][0]].read_done;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_release_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_valid_o |-> release_ok);

  a_commit_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_valid_o |-> commit_ok);

  a_commit_dispatch_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_valid_o |-> commit_oldest);

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    a_empty_all_committed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) jobs_empty_o[c] |-> empty_ok[c]);

    // neighbours: a cell restarts only with an empty job FIFO
    a_reset_when_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cell_reset_i[c] |-> jobs_empty_o[c]);
  end

  // neighbours: dispatch only into room, engines finish in order
  a_dispatch_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch_valid_i |-> int'(dispatch_cell_i) < NumCells
      && !jobs_full_o[dispatch_cell_i[CellIdxW-1:0]]
      && engine_space_o[dispatch_engine_i] && !cell_reset_i[dispatch_cell_i[CellIdxW-1:0]]);

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    a_engine_read_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_done_i[e] |-> read_open[e]);

    a_engine_job_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) job_done_i[e] |-> record_ready[e]);
  end

endmodule

bind mzd_sched_retire mzd_sched_retire_sva #(
    .Cfg(Cfg)
) u_retire_sva (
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
    .jobs_full_o       (jobs_full_o),
    .jobs_empty_o      (jobs_empty_o),
    .engine_space_o    (engine_space_o),
    .release_valid_o   (release_valid_o),
    .release_cell_o    (release_cell_o),
    .release_beats_o   (release_beats_o),
    .commit_valid_o    (commit_valid_o),
    .commit_cell_o     (commit_cell_o),
    .commit_beats_o    (commit_beats_o)
);
