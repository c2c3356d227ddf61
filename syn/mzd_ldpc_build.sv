// =============================================================================
// mzd_ldpc_build.sv : LDPC decoder with ZMAX as an integer
// =============================================================================

module mzd_ldpc_build
  import mzd_ldpc_pkg::*;
#(
    parameter int unsigned ZMax = 384
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  mzd_ldpc_axis_in_req_t  axis_in_req_i,
    output mzd_ldpc_axis_in_rsp_t  axis_in_rsp_o,
    output mzd_ldpc_axis_out_req_t axis_out_req_o,
    input  mzd_ldpc_axis_out_rsp_t axis_out_rsp_i,
    input  mzd_ldpc_axil_req_t     axil_req_i,
    output mzd_ldpc_axil_rsp_t     axil_rsp_o,
    output logic                   irq_o
);

  localparam mzd_ldpc_cfg_t Cfg = '{zmax: ZMax};

  mzd_ldpc_top #(
      .Cfg(Cfg)
  ) u_top (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .axis_in_req_i (axis_in_req_i),
      .axis_in_rsp_o (axis_in_rsp_o),
      .axis_out_req_o(axis_out_req_o),
      .axis_out_rsp_i(axis_out_rsp_i),
      .axil_req_i    (axil_req_i),
      .axil_rsp_o    (axil_rsp_o),
      .irq_o         (irq_o)
  );

endmodule
