// =============================================================================
// mzd_tree_sort.sv : two-cycle merge sort of one child batch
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

  localparam int unsigned KeyW = 1 + CostW + ChildW;
  localparam int unsigned Layers = LaneW * (LaneW + 1) / 2;
  localparam int unsigned FirstLayers = Layers / 2;

  // The child index breaks ties, because it rises with the lane inside a batch.
  // Keys are then unique among valid children, so the network order equals the
  // stable order of cost over lanes.
  function automatic logic [KeyW-1:0] sort_key(input mzd_tree_elem_t elem);
    return {!elem.valid, elem.cost, elem.child};
  endfunction

  // ===========================================================================
  // Odd-even merge sort network
  // ===========================================================================

  mzd_tree_elem_t  early       [Lanes];
  mzd_tree_elem_t  late        [Lanes];
  mzd_tree_elem_t  early_q     [Lanes];
  mzd_tree_elem_t  sorted_q    [Lanes];
  mzd_tree_batch_t batch_q;
  mzd_tree_batch_t out_batch_q;
  logic            valid_q;
  logic            out_valid_q;

  // merge size 2^(s+1), compare distance 2^t, the first layers before the register
  always_comb begin
    int unsigned    layer;
    int unsigned    size;
    int unsigned    distance;
    int unsigned    low;
    int unsigned    high;
    mzd_tree_elem_t swap;
    layer    = 0;
    size     = 0;
    distance = 0;
    low      = 0;
    high     = 0;
    swap     = '0;
    early    = in_elem_i;
    late     = early_q;
    for (int s = 0; s < LaneW; s++) begin
      for (int t = s; t >= 0; t--) begin
        layer    = s * (s + 1) / 2 + (s - t);
        size     = 2 << s;
        distance = 1 << t;
        for (int j = distance % (size / 2); j + distance < Lanes; j += 2 * distance) begin
          for (int i = 0; i < distance && i + j + distance < Lanes; i++) begin
            low  = i + j;
            high = i + j + distance;
            if (low / size == high / size) begin
              if (layer < FirstLayers) begin
                if (sort_key(early[low]) > sort_key(early[high])) begin
                  swap        = early[low];
                  early[low]  = early[high];
                  early[high] = swap;
                end
              end else if (sort_key(late[low]) > sort_key(late[high])) begin
                swap       = late[low];
                late[low]  = late[high];
                late[high] = swap;
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      early_q     <= early;
      batch_q     <= in_batch_i;
      sorted_q    <= late;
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
