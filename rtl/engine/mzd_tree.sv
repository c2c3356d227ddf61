// =============================================================================
// mzd_tree.sv : K-best search over eight level stages
// =============================================================================

module mzd_tree
  import mzd_pkg::*;
  import mzd_tree_pkg::*;
#(
    parameter mzd_pkg::mzd_cfg_t Cfg = mzd_pkg::MzdCfgDefault
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          vec_valid_i,
    input  mzd_chol_vec_t vec_i,
    output logic          vec_ready_o,
    output logic          vec_valid_o,
    output mzd_tree_vec_t vec_o,
    input  logic          vec_ready_i
);

  localparam int unsigned KMax = Cfg.k_max;

  // ===========================================================================
  // Coefficients and level stages
  // ===========================================================================

  logic          [DimMax:0] tok_valid;
  logic          [DimMax:0] tok_ready;
  mzd_tree_tok_t            tok       [DimMax+1];

  mzd_tree_coef #(
      .Cfg(Cfg)
  ) u_coef (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .vec_valid_i(vec_valid_i),
      .vec_i      (vec_i),
      .vec_ready_o(vec_ready_o),
      .tok_valid_o(tok_valid[0]),
      .tok_o      (tok[0]),
      .tok_ready_i(tok_ready[0])
  );

  for (genvar q = 0; q < DimMax; q++) begin : g_level
    mzd_tree_stage #(
        .Cfg  (Cfg),
        .Level(q)
    ) u_stage (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (tok_valid[q]),
        .in_tok_i   (tok[q]),
        .in_ready_o (tok_ready[q]),
        .out_valid_o(tok_valid[q+1]),
        .out_tok_o  (tok[q+1]),
        .out_ready_i(tok_ready[q+1])
    );
  end

  // ===========================================================================
  // Final list
  // ===========================================================================

  // the last stage's survivor register is the output register
  always_comb begin
    vec_o       = '0;
    vec_o.info  = tok[DimMax].pass.info;
    vec_o.flags = tok[DimMax].pass.flags;
    vec_o.perm  = tok[DimMax].pass.perm;
    vec_o.prior = tok[DimMax].pass.prior;
    vec_o.count = tok[DimMax].list.count;
    for (int i = 0; i < KMax; i++) begin
      vec_o.cand[i].cost  = tok[DimMax].list.cost[i];
      vec_o.cand[i].level = tok[DimMax].list.path[i];
    end
  end

  assign vec_valid_o       = tok_valid[DimMax];
  assign tok_ready[DimMax] = vec_ready_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vec_valid_o && !vec_ready_i |=> vec_valid_o && $stable(
      vec_o
  ));

  a_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vec_valid_i && !vec_ready_o |=> vec_valid_i && $stable(
      vec_i
  ));

  for (genvar i = 1; i < KMax; i++) begin : g_out_order
    a_ascending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        vec_valid_o && KW'(i) < vec_o.count |-> vec_o.cand[i-1].cost <= vec_o.cand[i].cost);
  end
`endif

endmodule
