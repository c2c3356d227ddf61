// =============================================================================
// mzd_fifo_sva.sv : bound checker for mzd_fifo
// =============================================================================

module mzd_fifo_sva #(
    parameter  type         data_t = logic [7:0],
    parameter  int unsigned Depth  = 2,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              flush_i,
    input logic              push,
    input logic              pop,
    input data_t             in_data_i,
    input data_t             out_data_o,
    input logic [CountW-1:0] count_q
);

  // ===========================================================================
  // Reference queue
  // ===========================================================================

  data_t model_q[$];
  logic  head_match;
  int    model_size;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q.delete();
    end else if (flush_i) begin
      model_q.delete();
    end else begin
      if (pop && model_q.size() != 0) begin
        void'(model_q.pop_front());
      end
      if (push) begin
        model_q.push_back(in_data_i);
      end
    end
  end

  always_comb begin
    model_size = model_q.size();
    head_match = (model_size != 0) && (out_data_o == model_q[0]);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Depth));

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count_q < CountW'(Depth));

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0);

  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop && !flush_i |-> head_match);

  a_count_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count_q) == model_size);

endmodule

bind mzd_fifo mzd_fifo_sva #(
    .data_t(data_t),
    .Depth (Depth)
) u_fifo_sva (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .flush_i   (flush_i),
    .push      (push),
    .pop       (pop),
    .in_data_i (in_data_i),
    .out_data_o(out_data_o),
    .count_q   (count_q)
);
