// =============================================================================
// mzd_tree_merge.sv : running K-best list merged with sorted batches
// =============================================================================

module mzd_tree_merge
  import mzd_pkg::*;
  import mzd_tree_pkg::*;
#(
    parameter int unsigned KMax = 16
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           advance_i,
    input  logic           in_valid_i,
    input  logic           in_first_i,
    input  mzd_tree_elem_t in_elem_i [Lanes],
    output mzd_tree_elem_t merged_o  [ KMax]
);

  // ===========================================================================
  // One compare layer
  // ===========================================================================

  // The loop holds a single layer of KMax x 16 comparators. Every list and batch
  // entry lands where its own index plus the count of entries of the other side
  // ahead of it says, and both counts are thermometer codes because both sides
  // are sorted. An equal cost keeps the list entry first, as it is the earlier child.
  mzd_tree_elem_t             list_q[KMax];
  mzd_tree_elem_t             list  [KMax];
  logic           [Lanes-1:0] ahead [KMax];

  always_comb begin
    for (int a = 0; a < KMax; a++) begin
      list[a] = in_first_i ? '0 : list_q[a];
      for (int c = 0; c < Lanes; c++) begin
        ahead[a][c] = in_elem_i[c].valid && (!list[a].valid || in_elem_i[c].cost < list[a].cost);
      end
    end
  end

  // ===========================================================================
  // Select
  // ===========================================================================

  always_comb begin
    for (int i = 0; i < KMax; i++) begin
      merged_o[i] = '0;
      for (int a = 0; a <= i; a++) begin
        if (i - a == 0) begin
          if (!ahead[a][0]) merged_o[i] = merged_o[i] | list[a];
        end else if (i - a < Lanes) begin
          if (ahead[a][i-a-1] && !ahead[a][i-a]) merged_o[i] = merged_o[i] | list[a];
        end else if (i - a == Lanes) begin
          if (ahead[a][Lanes-1]) merged_o[i] = merged_o[i] | list[a];
        end
      end
      for (int c = 0; c < Lanes && c <= i; c++) begin
        if (i - c == 0) begin
          if (ahead[0][c]) merged_o[i] = merged_o[i] | in_elem_i[c];
        end else if (i - c < KMax) begin
          if (!ahead[i-c-1][c] && ahead[i-c][c]) merged_o[i] = merged_o[i] | in_elem_i[c];
        end else if (i - c == KMax) begin
          if (!ahead[KMax-1][c]) merged_o[i] = merged_o[i] | in_elem_i[c];
        end
      end
    end
  end

  // The list is reset although the first batch of a vector masks it, so that
  // no power-up X reaches the compare layer of the mapped netlist.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int a = 0; a < KMax; a++) begin
        list_q[a] <= '0;
      end
    end else if (advance_i && in_valid_i) begin
      list_q <= merged_o;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  for (genvar i = 1; i < KMax; i++) begin : g_order
    a_list_sorted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_valid_i && merged_o[i].valid |->
        merged_o[i-1].valid && merged_o[i-1].cost <= merged_o[i].cost);
  end
`endif

endmodule
