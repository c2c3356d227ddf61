// =============================================================================
// mzd_tree_stage_build.sv : one K-best level stage with integer parameters
// =============================================================================

module mzd_tree_stage_build
  import mzd_pkg::*;
  import mzd_tree_pkg::*;
#(
    parameter int unsigned KMax  = 16,
    parameter int unsigned Level = 0
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          in_valid_i,
    input  mzd_tree_tok_t in_tok_i,
    output logic          in_ready_o,
    output logic          out_valid_o,
    output mzd_tree_tok_t out_tok_o,
    input  logic          out_ready_i
);

  localparam mzd_cfg_t Cfg = '{
      num_cells: MzdCfgDefault.num_cells,
      nr_max: MzdCfgDefault.nr_max,
      k_max: KMax,
      num_engines: MzdCfgDefault.num_engines
  };

  mzd_tree_stage #(
      .Cfg  (Cfg),
      .Level(Level)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_tok_i   (in_tok_i),
      .in_ready_o (in_ready_o),
      .out_valid_o(out_valid_o),
      .out_tok_o  (out_tok_o),
      .out_ready_i(out_ready_i)
  );

endmodule
