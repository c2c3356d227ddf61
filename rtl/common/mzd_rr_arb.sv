// =============================================================================
// mzd_rr_arb.sv : round-robin arbiter, one grant per cycle
// =============================================================================

module mzd_rr_arb #(
    parameter  int unsigned Width  = 4,
    localparam int unsigned IndexW = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [ Width-1:0] req_i,
    input  logic              advance_i,
    output logic              valid_o,
    output logic [ Width-1:0] grant_o,
    output logic [IndexW-1:0] index_o
);

  logic [Width-1:0] mask_q;
  logic [Width-1:0] masked;
  logic [Width-1:0] pick;

  // lowest requester above the last grant, else lowest overall
  assign masked  = req_i & mask_q;
  assign pick    = (masked != '0) ? masked : req_i;
  assign grant_o = pick & (~pick + Width'(1));
  assign valid_o = (req_i != '0);

  always_comb begin
    index_o = '0;
    for (int unsigned i = 0; i < Width; i++) begin
      if (grant_o[i]) begin
        index_o = IndexW'(i);
      end
    end
  end

  // positions strictly above the last advanced grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && valid_o) begin
      mask_q <= ~(grant_o | (grant_o - Width'(1)));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);

  a_grant_when_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> (grant_o != '0));
`endif

endmodule
