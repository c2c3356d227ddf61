// =============================================================================
// mzd_ingress_rr.sv : round-robin arbiter with a thermometer mask
// =============================================================================

module mzd_ingress_rr #(
    parameter int unsigned Width = 4
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] req_i,
    input  logic             advance_i,
    output logic [Width-1:0] grant_o
);

  logic [Width-1:0] mask_q;
  logic [Width-1:0] masked;
  logic [Width-1:0] pick;

  // lowest requester above the last grant, else lowest overall
  assign masked  = req_i & mask_q;
  assign pick    = (masked != '0) ? masked : req_i;
  assign grant_o = pick & (~pick + Width'(1));

  // mask keeps the positions strictly above the last grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && (grant_o != '0)) begin
      mask_q <= ~(grant_o | (grant_o - Width'(1)));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);

  a_grant_when_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) |-> (grant_o != '0));
`endif

endmodule
