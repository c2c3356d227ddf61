// =============================================================================
// mzd_sched_retire.sv : per-cell job FIFOs, input release and retirement
// =============================================================================

module mzd_sched_retire
  import mzd_pkg::*;
#(
    parameter  mzd_pkg::mzd_cfg_t Cfg        = mzd_pkg::MzdCfgDefault,
    localparam int unsigned       NumCells   = Cfg.num_cells,
    localparam int unsigned       NumEngines = Cfg.num_engines,
    localparam int unsigned       EngineIdxW = (NumEngines > 1) ? $clog2(NumEngines) : 1,
    localparam int unsigned       CellIdxW   = mzd_cell_idx_w(Cfg.num_cells),
    localparam int unsigned       RelBeatsW  = InAddrW + 1,
    localparam int unsigned       RecBeatsW  = OutAddrW + 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [  NumCells-1:0] cell_reset_i,
    // dispatch record
    input  logic                  dispatch_valid_i,
    input  logic [     CellW-1:0] dispatch_cell_i,
    input  logic [EngineIdxW-1:0] dispatch_engine_i,
    input  logic [ RelBeatsW-1:0] dispatch_release_i,
    input  logic [ RecBeatsW-1:0] dispatch_rec_i,
    // engine progress
    input  logic [NumEngines-1:0] rd_done_i,
    input  logic [NumEngines-1:0] job_done_i,
    // occupancy
    output logic [  NumCells-1:0] jobs_full_o,
    output logic [  NumCells-1:0] jobs_empty_o,
    output logic [  NumCells-1:0] unreleased_o,
    output logic [NumEngines-1:0] engine_space_o,
    // ingress release
    output logic                  release_valid_o,
    output logic [     CellW-1:0] release_cell_o,
    output logic [ RelBeatsW-1:0] release_beats_o,
    // llr commit
    output logic                  commit_valid_o,
    output logic [     CellW-1:0] commit_cell_o,
    output logic [ RecBeatsW-1:0] commit_beats_o
);

  localparam int unsigned JobDepth = 8;
  localparam int unsigned JobIdxW = $clog2(JobDepth);
  localparam int unsigned JobCntW = $clog2(JobDepth + 1);
  localparam int unsigned RefDepth = 8;
  localparam int unsigned RefCntW = $clog2(RefDepth + 1);
  localparam int unsigned OrderDepth = NumCells * JobDepth;
  localparam int unsigned OrderCntW = $clog2(OrderDepth + 1);
  localparam int unsigned StallLag = 4;

  typedef struct packed {
    logic [CellW-1:0]   cell_id;
    logic [JobIdxW-1:0] index;
  } job_ref_t;

  // ===========================================================================
  // Per-cell job FIFOs
  // ===========================================================================

  logic     [  NumCells-1:0][JobDepth-1:0][ RelBeatsW-1:0] release_beats_q;
  logic     [  NumCells-1:0][JobDepth-1:0][ RecBeatsW-1:0] rec_beats_q;
  logic     [  NumCells-1:0][JobDepth-1:0][EngineIdxW-1:0] engine_q;
  logic     [  NumCells-1:0][JobDepth-1:0]                 read_done_q;
  logic     [  NumCells-1:0][JobDepth-1:0]                 rec_done_q;
  logic     [  NumCells-1:0][JobDepth-1:0]                 released_q;
  logic     [  NumCells-1:0][ JobIdxW-1:0]                 head_q;
  logic     [  NumCells-1:0][ JobIdxW-1:0]                 tail_q;
  logic     [  NumCells-1:0][ JobCntW-1:0]                 count_q;
  logic     [  NumCells-1:0][ JobCntW-1:0]                 unreleased_q;
  logic     [  NumCells-1:0][StallLag-1:0]                 recent_q;

  // ===========================================================================
  // Per-engine job references
  // ===========================================================================

  job_ref_t [NumEngines-1:0]                               read_ref;
  job_ref_t [NumEngines-1:0]                               rec_ref;
  logic     [NumEngines-1:0]                               read_ref_valid;
  logic     [NumEngines-1:0]                               rec_ref_valid;
  logic     [NumEngines-1:0]                               read_ref_space;
  logic     [NumEngines-1:0]                               rec_ref_space;
  job_ref_t                                                push_ref;

  logic     [  CellIdxW-1:0]                               dispatch_index;

  assign dispatch_index   = dispatch_cell_i[CellIdxW-1:0];
  assign push_ref.cell_id = dispatch_cell_i;
  assign push_ref.index   = tail_q[dispatch_index];

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    logic ref_push;
    logic [RefCntW-1:0] read_count;
    logic [RefCntW-1:0] rec_count;

    assign ref_push = dispatch_valid_i && dispatch_engine_i == EngineIdxW'(e);

    mzd_fifo #(
        .data_t(job_ref_t),
        .Depth (RefDepth)
    ) u_read_ref (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (ref_push),
        .in_data_i  (push_ref),
        .in_ready_o (read_ref_space[e]),
        .out_valid_o(read_ref_valid[e]),
        .out_data_o (read_ref[e]),
        .out_ready_i(rd_done_i[e]),
        .count_o    (read_count)
    );

    mzd_fifo #(
        .data_t(job_ref_t),
        .Depth (RefDepth)
    ) u_rec_ref (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (ref_push),
        .in_data_i  (push_ref),
        .in_ready_o (rec_ref_space[e]),
        .out_valid_o(rec_ref_valid[e]),
        .out_data_o (rec_ref[e]),
        .out_ready_i(job_done_i[e]),
        .count_o    (rec_count)
    );

    // verilator lint_off UNUSEDSIGNAL
    // in_ready already gives the space, the counts are not needed
    logic unused_counts;
    assign unused_counts = ^{read_count, rec_count};
    // verilator lint_on UNUSEDSIGNAL

    assign engine_space_o[e] = read_ref_space[e] && rec_ref_space[e];
  end

  // ===========================================================================
  // Dispatch order
  // ===========================================================================

  // Every uncommitted job holds one entry, so the FIFO never fills before the
  // job FIFOs do. A cell restarts only without jobs and so without entries.
  logic                 order_space;
  logic                 order_valid;
  logic [ CellIdxW-1:0] order_cell;
  logic [OrderCntW-1:0] order_count;
  logic                 commit_any;

  mzd_fifo #(
      .data_t(logic [CellIdxW-1:0]),
      .Depth (OrderDepth)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (dispatch_valid_i),
      .in_data_i  (dispatch_index),
      .in_ready_o (order_space),
      .out_valid_o(order_valid),
      .out_data_o (order_cell),
      .out_ready_i(commit_any),
      .count_o    (order_count)
  );

  // ===========================================================================
  // Release and commit picks
  // ===========================================================================

  logic [NumCells-1:0] release_want;
  logic                release_any;
  logic [CellIdxW-1:0] release_pick;
  logic [CellIdxW-1:0] commit_pick;
  logic [NumCells-1:0] unused_release_grant;

  always_comb begin
    for (int unsigned c = 0; c < NumCells; c++) begin
      jobs_full_o[c]  = count_q[c] == JobCntW'(JobDepth);
      jobs_empty_o[c] = count_q[c] == '0;
      unreleased_o[c] = unreleased_q[c] != '0 || recent_q[c] != '0;
      release_want[c] = !jobs_empty_o[c] && read_done_q[c][head_q[c]] && !released_q[c][head_q[c]];
    end
  end

  // The oldest job of all cells is the head job of the cell at the front of
  // the order. It waits only for its engine and its release, never for the
  // drain, so holding younger jobs behind it cannot deadlock.
  assign commit_pick = order_cell;
  assign commit_any  = order_valid && !jobs_empty_o[commit_pick]
      && released_q[commit_pick][head_q[commit_pick]] && rec_done_q[commit_pick][head_q[commit_pick]];

  mzd_rr_arb #(
      .Width(NumCells)
  ) u_release_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (release_want),
      .advance_i(1'b1),
      .valid_o  (release_any),
      .grant_o  (unused_release_grant),
      .index_o  (release_pick)
  );

  // ===========================================================================
  // FIFO state
  // ===========================================================================

  logic [NumCells-1:0] push;
  logic [NumCells-1:0] pop;
  logic [NumCells-1:0] freed;

  always_comb begin
    for (int unsigned c = 0; c < NumCells; c++) begin
      push[c]  = dispatch_valid_i && dispatch_cell_i == CellW'(c);
      pop[c]   = commit_any && commit_pick == CellIdxW'(c);
      freed[c] = release_any && release_pick == CellIdxW'(c);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_done_q  <= '0;
      rec_done_q   <= '0;
      released_q   <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      count_q      <= '0;
      unreleased_q <= '0;
      recent_q     <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCells; c++) begin
        if (cell_reset_i[c]) begin
          read_done_q[c]  <= '0;
          rec_done_q[c]   <= '0;
          released_q[c]   <= '0;
          head_q[c]       <= '0;
          tail_q[c]       <= '0;
          count_q[c]      <= '0;
          unreleased_q[c] <= '0;
          recent_q[c]     <= '0;
        end else begin
          // engine progress marks
          for (int unsigned e = 0; e < NumEngines; e++) begin
            if (rd_done_i[e] && read_ref[e].cell_id == CellW'(c)) begin
              read_done_q[c][read_ref[e].index] <= 1'b1;
            end
            if (job_done_i[e] && rec_ref[e].cell_id == CellW'(c)) begin
              rec_done_q[c][rec_ref[e].index] <= 1'b1;
            end
          end

          if (freed[c]) begin
            released_q[c][head_q[c]] <= 1'b1;
          end

          if (push[c]) begin
            read_done_q[c][tail_q[c]] <= 1'b0;
            rec_done_q[c][tail_q[c]]  <= 1'b0;
            released_q[c][tail_q[c]]  <= 1'b0;
            tail_q[c]                 <= tail_q[c] + 1'b1;
          end
          if (pop[c]) begin
            head_q[c] <= head_q[c] + 1'b1;
          end
          count_q[c]      <= count_q[c] + JobCntW'(push[c]) - JobCntW'(pop[c]);
          unreleased_q[c] <= unreleased_q[c] + JobCntW'(push[c]) - JobCntW'(freed[c]);

          // A release reaches the ingress stall flag four cycles later, so it
          // still counts as pending until then.
          recent_q[c]     <= {recent_q[c][StallLag-2:0], freed[c]};
        end
      end
    end
  end

  // entry payloads
  always_ff @(posedge clk_i) begin
    if (dispatch_valid_i) begin
      release_beats_q[dispatch_index][tail_q[dispatch_index]] <= dispatch_release_i;
      rec_beats_q[dispatch_index][tail_q[dispatch_index]]     <= dispatch_rec_i;
      engine_q[dispatch_index][tail_q[dispatch_index]]        <= dispatch_engine_i;
    end
  end

  // ===========================================================================
  // Release and commit outputs
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_o <= 1'b0;
      release_cell_o  <= '0;
      release_beats_o <= '0;
      commit_valid_o  <= 1'b0;
      commit_cell_o   <= '0;
      commit_beats_o  <= '0;
    end else begin
      release_valid_o <= release_any;
      commit_valid_o  <= commit_any;
      if (release_any) begin
        release_cell_o  <= CellW'(release_pick);
        release_beats_o <= release_beats_q[release_pick][head_q[release_pick]];
      end
      if (commit_any) begin
        commit_cell_o  <= CellW'(commit_pick);
        commit_beats_o <= rec_beats_q[commit_pick][head_q[commit_pick]];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_push_not_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dispatch_valid_i |-> !jobs_full_o[dispatch_index] && engine_space_o[dispatch_engine_i]);

  function automatic int unsigned jobs_held();
    int unsigned total;
    total = 0;
    for (int unsigned c = 0; c < NumCells; c++) begin
      total += int'(count_q[c]);
    end
    return total;
  endfunction

  a_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_valid_i |-> order_space);

  a_order_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(order_count) == jobs_held());

  a_order_front_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      order_valid |-> int'(order_cell) < NumCells && !jobs_empty_o[order_cell]);

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine_assert
    a_read_done_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_done_i[e] |-> read_ref_valid[e]
        && engine_q[read_ref[e].cell_id[CellIdxW-1:0]][read_ref[e].index] == EngineIdxW'(e)
        && !read_done_q[read_ref[e].cell_id[CellIdxW-1:0]][read_ref[e].index]);

    a_job_done_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        job_done_i[e] |-> rec_ref_valid[e]
        && engine_q[rec_ref[e].cell_id[CellIdxW-1:0]][rec_ref[e].index] == EngineIdxW'(e)
        && !rec_done_q[rec_ref[e].cell_id[CellIdxW-1:0]][rec_ref[e].index]);

    // a read can only finish before the job's records
    a_read_before_records :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        job_done_i[e] |-> read_done_q[rec_ref[e].cell_id[CellIdxW-1:0]][rec_ref[e].index]);
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_cell_assert
    a_reset_when_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cell_reset_i[c] |-> jobs_empty_o[c]);

    a_unreleased_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) unreleased_q[c] <= count_q[c]);

    a_commit_after_release :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        commit_any && commit_pick == CellIdxW'(c) |-> released_q[c][head_q[c]]);
  end
`endif

endmodule
