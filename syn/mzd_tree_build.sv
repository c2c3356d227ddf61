// =============================================================================
// mzd_tree_build.sv : mzd_tree with integer build parameters
// =============================================================================

module mzd_tree_build
  import mzd_pkg::*;
#(
    parameter int unsigned KMax = 16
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

  localparam mzd_cfg_t Cfg = '{
      num_cells: MzdCfgDefault.num_cells,
      nr_max: MzdCfgDefault.nr_max,
      k_max: KMax,
      num_engines: MzdCfgDefault.num_engines
  };

  mzd_tree #(
      .Cfg(Cfg)
  ) u_tree (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .vec_valid_i(vec_valid_i),
      .vec_i      (vec_i),
      .vec_ready_o(vec_ready_o),
      .vec_valid_o(vec_valid_o),
      .vec_o      (vec_o),
      .vec_ready_i(vec_ready_i)
  );

endmodule
