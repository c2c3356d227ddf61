// =============================================================================
// formal_live.sv : reset in the first cycle, live after it
// =============================================================================

module formal_live (
    input  logic clk_i,
    input  logic rst_ni,
    output logic live_o
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign live_o = rst_ni && started_q;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

endmodule
