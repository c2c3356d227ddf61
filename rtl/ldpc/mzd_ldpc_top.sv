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
  logic                         ports_open_q;
  axis_in_req_t                 ingress_req;
  axis_out_rsp_t                decode_rsp;
  axil_req_t                    csr_req;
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
  // Port gate
  // ===========================================================================
  // The handshakes open one cycle after the internal reset is released, from
  // a flop of their own, so that the reset tree drives no data path. Both
  // sides of every handshake are gated, so no transfer is seen by one side
  // only.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ports_open_q <= 1'b0;
    end else begin
      ports_open_q <= 1'b1;
    end
  end

  always_comb begin
    ingress_req           = axis_in_req_i;
    ingress_req.tvalid    = axis_in_req_i.tvalid && ports_open_q;
    decode_rsp            = axis_out_rsp_i;
    decode_rsp.tready     = axis_out_rsp_i.tready && ports_open_q;
    csr_req               = axil_req_i;
    csr_req.aw_valid      = axil_req_i.aw_valid && ports_open_q;
    csr_req.w_valid       = axil_req_i.w_valid && ports_open_q;
    csr_req.b_ready       = axil_req_i.b_ready && ports_open_q;
    csr_req.ar_valid      = axil_req_i.ar_valid && ports_open_q;
    csr_req.r_ready       = axil_req_i.r_ready && ports_open_q;

    axis_in_rsp_o         = ingress_rsp;
    axis_in_rsp_o.tready  = ingress_rsp.tready && ports_open_q;
    axis_out_req_o        = decode_req;
    axis_out_req_o.tvalid = decode_req.tvalid && ports_open_q;
    axil_rsp_o            = csr_rsp;
    axil_rsp_o.aw_ready   = csr_rsp.aw_ready && ports_open_q;
    axil_rsp_o.w_ready    = csr_rsp.w_ready && ports_open_q;
    axil_rsp_o.b_valid    = csr_rsp.b_valid && ports_open_q;
    axil_rsp_o.ar_ready   = csr_rsp.ar_ready && ports_open_q;
    axil_rsp_o.r_valid    = csr_rsp.r_valid && ports_open_q;
  end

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
      .axis_req_i      (ingress_req),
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
      .axis_rsp_i         (decode_rsp),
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
      .axil_req_i         (csr_req),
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

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_n |-> !axis_in_rsp_o.tready && !axis_out_req_o.tvalid);
`endif

endmodule
