// =============================================================================
// mzd_tree_sort.sv : two-cycle rank sort of one child batch
// =============================================================================

module mzd_tree_sort
  import mzd_pkg::*;
  import mzd_tree_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            advance_i,
    input  logic            in_valid_i,
    input  mzd_tree_batch_t in_batch_i,
    input  mzd_tree_elem_t  in_elem_i  [Lanes],
    output logic            out_valid_o,
    output mzd_tree_batch_t out_batch_o,
    output mzd_tree_elem_t  out_elem_o [Lanes]
);

  localparam int unsigned KeyW = 1 + CostW;
  localparam int unsigned RankW = LaneW;

  // ===========================================================================
  // Pairwise order
  // ===========================================================================

  // ahead[a][c], a < c: lane a goes before lane c; equal keys keep lane order
  logic            [ KeyW-1:0] key     [Lanes];
  logic            [Lanes-1:0] ahead   [Lanes];
  logic            [Lanes-1:0] ahead_q [Lanes];
  mzd_tree_elem_t              elem_q  [Lanes];
  mzd_tree_batch_t             batch_q;
  logic                        valid_q;

  always_comb begin
    for (int c = 0; c < Lanes; c++) begin
      key[c] = {!in_elem_i[c].valid, in_elem_i[c].valid ? in_elem_i[c].cost : '0};
    end
    for (int a = 0; a < Lanes; a++) begin
      ahead[a] = '0;
      for (int c = a + 1; c < Lanes; c++) begin
        ahead[a][c] = (key[a] <= key[c]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      ahead_q <= ahead;
      elem_q  <= in_elem_i;
      batch_q <= in_batch_i;
    end
  end

  // ===========================================================================
  // Rank and scatter
  // ===========================================================================

  logic            [RankW-1:0] rank        [Lanes];
  mzd_tree_elem_t              sorted      [Lanes];
  mzd_tree_elem_t              sorted_q    [Lanes];
  mzd_tree_batch_t             out_batch_q;
  logic                        out_valid_q;

  always_comb begin
    for (int c = 0; c < Lanes; c++) begin
      rank[c] = '0;
      for (int a = 0; a < Lanes; a++) begin
        if (a < c) begin
          rank[c] = rank[c] + RankW'(ahead_q[a][c]);
        end else if (a > c) begin
          rank[c] = rank[c] + RankW'(!ahead_q[c][a]);
        end
      end
    end
    for (int i = 0; i < Lanes; i++) begin
      sorted[i] = '0;
      for (int c = 0; c < Lanes; c++) begin
        if (rank[c] == RankW'(i)) begin
          sorted[i] = sorted[i] | elem_q[c];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      sorted_q    <= sorted;
      out_batch_q <= batch_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= 1'b0;
      out_valid_q <= 1'b0;
    end else if (advance_i) begin
      valid_q     <= in_valid_i;
      out_valid_q <= valid_q;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_batch_o = out_batch_q;
  assign out_elem_o  = sorted_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  for (genvar i = 1; i < Lanes; i++) begin : g_order
    a_sorted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_valid_o && out_elem_o[i].valid |->
        out_elem_o[i-1].valid && out_elem_o[i-1].cost <= out_elem_o[i].cost);
  end
`endif

endmodule
