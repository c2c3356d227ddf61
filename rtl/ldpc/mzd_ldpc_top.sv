// =============================================================================
// mzd_ldpc_top.sv : layered 5G NR LDPC decoder with HARQ combining
// =============================================================================

module mzd_ldpc_top
  import mzd_ldpc_pkg::*;
#(
    parameter mzd_ldpc_cfg_t Cfg            = LdpcCfgDefault,
    parameter type           axis_in_req_t  = mzd_ldpc_axis_in_req_t,
    parameter type           axis_in_rsp_t  = mzd_ldpc_axis_in_rsp_t,
    parameter type           axis_out_req_t = mzd_ldpc_axis_out_req_t,
    parameter type           axis_out_rsp_t = mzd_ldpc_axis_out_rsp_t,
    parameter type           axil_req_t     = mzd_ldpc_axil_req_t,
    parameter type           axil_rsp_t     = mzd_ldpc_axil_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  axis_in_req_t  axis_in_req_i,
    output axis_in_rsp_t  axis_in_rsp_o,
    output axis_out_req_t axis_out_req_o,
    input  axis_out_rsp_t axis_out_rsp_i,
    input  axil_req_t     axil_req_i,
    output axil_rsp_t     axil_rsp_o,
    output logic          irq_o
);

  logic                         rst_n;
  logic                         enable;
  logic           [OffsetW-1:0] offset;
  logic           [  IterW-1:0] iteration_cap;
  logic                         job_valid;
  mzd_ldpc_desc_t               job_desc;
  logic                         job_desc_error;
  logic                         job_ready;
  logic                         beat_valid;
  logic           [  BeatW-1:0] beat_data;
  logic                         beat_ready;
  logic                         length_error;
  logic                         status_valid;
  logic                         status_error;
  logic                         status_failed;
  logic           [  IterW-1:0] status_iterations;
  axis_in_rsp_t                 ingress_rsp;
  axis_out_req_t                decode_req;
  axil_rsp_t                    csr_rsp;

  // ===========================================================================
  // Reset: asynchronous assert, synchronous release
  // ===========================================================================
  mzd_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ===========================================================================
  // Units
  // ===========================================================================
  mzd_ldpc_ingress #(
      .Cfg          (Cfg),
      .axis_in_req_t(axis_in_req_t),
      .axis_in_rsp_t(axis_in_rsp_t)
  ) u_ingress (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .enable_i        (enable),
      .offset_i        (offset),
      .iteration_cap_i (iteration_cap),
      .axis_req_i      (axis_in_req_i),
      .axis_rsp_o      (ingress_rsp),
      .job_valid_o     (job_valid),
      .job_desc_o      (job_desc),
      .job_desc_error_o(job_desc_error),
      .job_ready_i     (job_ready),
      .beat_valid_o    (beat_valid),
      .beat_data_o     (beat_data),
      .beat_ready_i    (beat_ready),
      .length_error_o  (length_error)
  );

  mzd_ldpc_decode #(
      .Cfg           (Cfg),
      .axis_out_req_t(axis_out_req_t),
      .axis_out_rsp_t(axis_out_rsp_t)
  ) u_decode (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .job_valid_i        (job_valid),
      .job_desc_i         (job_desc),
      .job_desc_error_i   (job_desc_error),
      .job_ready_o        (job_ready),
      .beat_valid_i       (beat_valid),
      .beat_data_i        (beat_data),
      .beat_ready_o       (beat_ready),
      .length_error_i     (length_error),
      .axis_req_o         (decode_req),
      .axis_rsp_i         (axis_out_rsp_i),
      .status_valid_o     (status_valid),
      .status_error_o     (status_error),
      .status_failed_o    (status_failed),
      .status_iterations_o(status_iterations)
  );

  mzd_ldpc_csr #(
      .Cfg       (Cfg),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_csr (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .axil_req_i         (axil_req_i),
      .axil_rsp_o         (csr_rsp),
      .enable_o           (enable),
      .offset_o           (offset),
      .iteration_cap_o    (iteration_cap),
      .status_valid_i     (status_valid),
      .status_error_i     (status_error),
      .status_failed_i    (status_failed),
      .status_iterations_i(status_iterations),
      .desc_error_i       (job_valid && job_ready && job_desc_error),
      .length_error_i     (length_error),
      .irq_o              (irq_o)
  );

  // no port takes or presents a transfer while the logic behind it is in reset
  always_comb begin
    axis_in_rsp_o  = rst_n ? ingress_rsp : '0;
    axis_out_req_o = rst_n ? decode_req : '0;
    axil_rsp_o     = rst_n ? csr_rsp : '0;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_n |-> !axis_in_rsp_o.tready && !axis_out_req_o.tvalid);
`endif

endmodule
