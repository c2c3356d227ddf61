// =============================================================================
// fifo_formal.sv : proof harness for mzd_fifo
// =============================================================================

module fifo_formal #(
    parameter int unsigned Depth = 3
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flush_i,
    input logic       in_valid_i,
    input logic [7:0] in_data_i,
    input logic       out_ready_i,
    input logic       pick_i
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  logic              in_ready;
  logic              out_valid;
  logic [       7:0] out_data;
  logic [CountW-1:0] count;

  mzd_fifo #(
      .data_t(logic [7:0]),
      .Depth (Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_data_i  (in_data_i),
      .in_ready_o (in_ready),
      .out_valid_o(out_valid),
      .out_data_o (out_data),
      .out_ready_i(out_ready_i),
      .count_o    (count)
  );

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // ===========================================================================
  // Tracked entry
  // ===========================================================================

  logic              push;
  logic              pop;
  logic              tracking_q;
  logic [       7:0] tracked_q;
  logic [CountW-1:0] ahead_q;

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      tracked_q  <= '0;
      ahead_q    <= '0;
    end else if (flush_i) begin
      tracking_q <= 1'b0;
    end else if (tracking_q) begin
      if (pop) begin
        tracking_q <= ahead_q != '0;
        ahead_q    <= ahead_q - 1'b1;
      end
    end else if (push && pick_i) begin
      tracking_q <= 1'b1;
      tracked_q  <= in_data_i;
      ahead_q    <= count - CountW'(pop);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_ni && started_q) begin
      a_count_bound : assert (count <= CountW'(Depth));
      a_no_overflow : assert (!(push && count == CountW'(Depth)));
      a_no_underflow : assert (!(pop && count == '0));
      a_order : assert (!(tracking_q && pop && ahead_q == '0) || out_data == tracked_q);
    end
  end

endmodule
