// =============================================================================
// mzd_llr_drain_sva.sv : bound checker for the drain's commit order
// =============================================================================

module mzd_llr_drain_sva
  import mzd_pkg::*;
#(
    parameter  mzd_pkg::mzd_cfg_t Cfg      = mzd_pkg::MzdCfgDefault,
    localparam int unsigned       NumCells = Cfg.num_cells
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                commit_valid_i,
    input logic [   CellW-1:0] commit_cell_i,
    input logic [  OutAddrW:0] commit_beats_i,
    input logic [NumCells-1:0] out_flush_i,
    input logic                sel_valid_i,
    input logic [   CellW-1:0] sel_cell_i,
    input logic [         1:0] sel_len_i,
    input logic [NumCells-1:0] eligible_i,
    input logic [NumCells-1:0] waiting_i,
    input logic                cur_active_i,
    input logic                space_i
);

  // An entry holds the beats of a job not yet selected and the number of the
  // commit that opened it. The second entry of a cell takes every later job.
  typedef struct {
    int     beats;
    longint opened;
  } entry_t;

  // ===========================================================================
  // Reference entries
  // ===========================================================================

  entry_t entries_q [NumCells][$];
  longint commits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCells; c++) begin
        entries_q[c].delete();
      end
      commits_q <= 0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (out_flush_i[c]) begin
          entries_q[c].delete();
        end else begin
          if (sel_valid_i && int'(sel_cell_i) == c && entries_q[c].size() != 0) begin
            entries_q[c][0].beats -= int'(sel_len_i);
            if (entries_q[c][0].beats <= 0) begin
              void'(entries_q[c].pop_front());
            end
          end
          if (commit_valid_i && int'(commit_cell_i) == c) begin
            if (entries_q[c].size() < 2) begin
              entry_t entry;
              entry.beats  = int'(commit_beats_i);
              entry.opened = commits_q;
              entries_q[c].push_back(entry);
            end else begin
              entries_q[c][1].beats += int'(commit_beats_i);
            end
          end
        end
      end
      if (commit_valid_i) begin
        commits_q <= commits_q + 1;
      end
    end
  end

  // ===========================================================================
  // Expected selection
  // ===========================================================================

  logic             sel_in_head;
  logic             sel_oldest;
  logic             oldest_valid;
  logic [CellW-1:0] oldest_cell;
  logic             oldest_served;

  always_comb begin
    longint opened;
    longint first;
    sel_in_head  = 1'b0;
    sel_oldest   = 1'b0;
    oldest_valid = 1'b0;
    oldest_cell  = '0;
    first        = 0;

    // oldest head among the cells that are eligible or wait for their length
    for (int c = 0; c < NumCells; c++) begin
      if ((eligible_i[c] || waiting_i[c]) && entries_q[c].size() != 0) begin
        opened = entries_q[c][0].opened;
        if (!oldest_valid || opened < first) begin
          oldest_valid = 1'b1;
          oldest_cell  = CellW'(c);
          first        = opened;
        end
      end
    end

    if (int'(sel_cell_i) < NumCells && entries_q[sel_cell_i].size() != 0) begin
      sel_in_head = int'(sel_len_i) <= entries_q[sel_cell_i][0].beats;
      sel_oldest  = oldest_valid && oldest_cell == sel_cell_i;
    end

    oldest_served = !oldest_valid || !eligible_i[oldest_cell] || cur_active_i || !space_i
        || (sel_valid_i && sel_cell_i == oldest_cell);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_sel_head_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_valid_i |-> sel_in_head);

  a_sel_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_valid_i |-> sel_oldest);

  a_sel_when_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) oldest_served);

endmodule

bind mzd_llr_drain mzd_llr_drain_sva #(
    .Cfg(Cfg)
) u_drain_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .commit_valid_i(commit_valid_i),
    .commit_cell_i (commit_cell_i),
    .commit_beats_i(commit_beats_i),
    .out_flush_i   (out_flush_i),
    .sel_valid_i   (sel_valid),
    .sel_cell_i    (sel_cell),
    .sel_len_i     (sel_len),
    .eligible_i    (eligible),
    .waiting_i     (waiting),
    .cur_active_i  (cur_active_q),
    .space_i       (space)
);
