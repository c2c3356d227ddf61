// =============================================================================
// mzd_build.sv : build wrapper with integer parameters
// =============================================================================

// Tools that cannot set a struct parameter from the command line lint,
// elaborate and synthesize the build corners through this wrapper.
module mzd_build
  import mzd_pkg::*;
#(
    parameter int unsigned NumCells   = 8,
    parameter int unsigned NrMax      = 16,
    parameter int unsigned KMax       = 16,
    parameter int unsigned NumEngines = 2
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  mzd_axis_in_req_t  in_req_i,
    output mzd_axis_in_rsp_t  in_rsp_o,
    output mzd_credit_req_t   credit_req_o,
    input  mzd_credit_rsp_t   credit_rsp_i,
    output mzd_axis_out_req_t out_req_o,
    input  mzd_axis_out_rsp_t out_rsp_i,
    input  mzd_dcredit_req_t  dcredit_req_i,
    output mzd_dcredit_rsp_t  dcredit_rsp_o,
    input  mzd_axil_req_t     axil_req_i,
    output mzd_axil_rsp_t     axil_rsp_o,
    output logic              irq_o
);

  localparam mzd_cfg_t Cfg = '{
      num_cells: NumCells,
      nr_max: NrMax,
      k_max: KMax,
      num_engines: NumEngines
  };

  mzd_top #(
      .Cfg(Cfg)
  ) u_top (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_req_i     (in_req_i),
      .in_rsp_o     (in_rsp_o),
      .credit_req_o (credit_req_o),
      .credit_rsp_i (credit_rsp_i),
      .out_req_o    (out_req_o),
      .out_rsp_i    (out_rsp_i),
      .dcredit_req_i(dcredit_req_i),
      .dcredit_rsp_o(dcredit_rsp_o),
      .axil_req_i   (axil_req_i),
      .axil_rsp_o   (axil_rsp_o),
      .irq_o        (irq_o)
  );

endmodule
