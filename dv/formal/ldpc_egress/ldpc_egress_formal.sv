// =============================================================================
// ldpc_egress_formal.sv : proof harness for the mzd_ldpc_egress stream
// =============================================================================

module ldpc_egress_formal
  import mzd_ldpc_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         start_i,
    input mzd_ldpc_desc_t               desc_i,
    input logic           [  IterW-1:0] iterations_i,
    input logic                         parity_i,
    input logic                         desc_error_i,
    input logic                         length_error_i,
    input logic           [ChWords-1:0] ch_written_i,
    input logic           [ 4*AppW-1:0] app_rd_data_i,
    input logic           [ 4*LlrW-1:0] ch_rdata_i,
    input logic                         tready_i
);

  localparam mzd_ldpc_cfg_t Cfg = '{zmax: 4};

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                   busy;
  mzd_ldpc_axis_out_req_t axis_req;
  mzd_ldpc_axis_out_rsp_t axis_rsp;

  assign axis_rsp.tready = tready_i;

  mzd_ldpc_egress #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (start_i),
      .desc_i             (desc_i),
      .iterations_i       (iterations_i),
      .parity_i           (parity_i),
      .desc_error_i       (desc_error_i),
      .length_error_i     (length_error_i),
      .ch_written_i       (ch_written_i),
      .busy_o             (busy),
      .done_o             (),
      .status_valid_o     (),
      .status_error_o     (),
      .status_failed_o    (),
      .status_iterations_o(),
      .app_rd_en_o        (),
      .app_rd_addr_o      (),
      .app_rd_data_i      (app_rd_data_i),
      .ch_req_o           (),
      .ch_addr_o          (),
      .ch_rdata_i         (ch_rdata_i),
      .axis_req_o         (axis_req),
      .axis_rsp_i         (axis_rsp)
  );

  // ===========================================================================
  // Reset and input assumptions
  // ===========================================================================

  logic live;

  formal_live u_live (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .live_o(live)
  );

  always_comb begin
    if (live && start_i) assume (!busy);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic                   held_q;
  mzd_ldpc_axis_out_req_t last_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= axis_req.tvalid && !tready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    last_req_q <= axis_req;
  end

  always_comb begin
    if (live) begin
      // a beat offered stays, unchanged, until it is taken
      if (held_q) begin
        assert (axis_req.tvalid);
        assert (axis_req.tdata == last_req_q.tdata);
        assert (axis_req.tdest == last_req_q.tdest);
        assert (axis_req.tlast == last_req_q.tlast);
      end

      // the output queue is never written while full
      if (u_dut.out_push) assert (u_dut.out_room);

      // queue lemmas for the induction
      assert (u_dut.u_out.count_q <= 3'(4));
      assert (u_dut.u_out.write_ptr_q == 2'(u_dut.u_out.read_ptr_q + u_dut.u_out.count_q));
    end
  end

  // ===========================================================================
  // Cover
  // ===========================================================================

  always_comb begin
    if (live) begin
      cover (held_q && axis_req.tlast);
      cover (held_q && axis_req.tdest == DestSoft);
    end
  end

endmodule
