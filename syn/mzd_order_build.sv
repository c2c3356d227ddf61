// =============================================================================
// mzd_order_build.sv : mzd_order with integer build parameters
// =============================================================================

module mzd_order_build
  import mzd_pkg::*;
#(
    parameter int unsigned NrMax = 16
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        job_valid_i,
    input  mzd_job_t                    job_i,
    output logic                        job_ready_o,
    input  logic                        ctx_valid_i,
    input  mzd_ctx_word_t               ctx_i,
    output logic                        ctx_ready_o,
    input  logic                        beat_valid_i,
    input  logic          [InBeatW-1:0] beat_data_i,
    output logic                        beat_ready_o,
    output logic                        chol_job_valid_o,
    output mzd_chol_job_t               chol_job_o,
    input  logic                        chol_job_ready_i,
    output logic                        vec_valid_o,
    output mzd_ord_vec_t                vec_o,
    input  logic                        vec_ready_i
);

  localparam mzd_cfg_t Cfg = '{
      num_cells: MzdCfgDefault.num_cells,
      nr_max: NrMax,
      k_max: MzdCfgDefault.k_max,
      num_engines: MzdCfgDefault.num_engines
  };

  mzd_order #(
      .Cfg(Cfg)
  ) u_order (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_valid_i     (job_valid_i),
      .job_i           (job_i),
      .job_ready_o     (job_ready_o),
      .ctx_valid_i     (ctx_valid_i),
      .ctx_i           (ctx_i),
      .ctx_ready_o     (ctx_ready_o),
      .beat_valid_i    (beat_valid_i),
      .beat_data_i     (beat_data_i),
      .beat_ready_o    (beat_ready_o),
      .chol_job_valid_o(chol_job_valid_o),
      .chol_job_o      (chol_job_o),
      .chol_job_ready_i(chol_job_ready_i),
      .vec_valid_o     (vec_valid_o),
      .vec_o           (vec_o),
      .vec_ready_i     (vec_ready_i)
  );

endmodule
