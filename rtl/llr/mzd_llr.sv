// =============================================================================
// mzd_llr.sv : soft output, output buffer and drain
// =============================================================================

module mzd_llr #(
    parameter mzd_pkg::mzd_cfg_t Cfg = mzd_pkg::MzdCfgDefault,
    parameter type axis_req_t = mzd_pkg::mzd_axis_out_req_t,
    parameter type axis_rsp_t = mzd_pkg::mzd_axis_out_rsp_t,
    parameter type dcredit_req_t = mzd_pkg::mzd_dcredit_req_t,
    parameter type dcredit_rsp_t = mzd_pkg::mzd_dcredit_rsp_t,
    localparam int unsigned NumCells = Cfg.num_cells,
    localparam int unsigned NumEngines = Cfg.num_engines
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // rst_ni also disables the assertions, which Verilator counts as a synchronous use
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic [NumEngines-1:0] tree_valid_i,
    input mzd_pkg::mzd_tree_vec_t [NumEngines-1:0] tree_vec_i,
    output logic [NumEngines-1:0] tree_ready_o,
    output logic [NumEngines-1:0] job_done_o,
    input logic commit_valid_i,
    input logic [mzd_pkg::CellW-1:0] commit_cell_i,
    input logic [mzd_pkg::OutAddrW:0] commit_beats_i,
    output logic out_free_valid_o,
    output logic [mzd_pkg::CellW-1:0] out_free_cell_o,
    output logic [mzd_pkg::OutAddrW:0] out_free_beats_o,
    output logic [NumCells-1:0] drain_busy_o,
    input logic [NumCells-1:0] out_flush_i,
    input logic [NumCells-1:0] cell_enabled_i,
    input logic [NumCells-1:0][mzd_pkg::OutAddrW-1:0] ring_base_i,
    input logic [NumCells-1:0][mzd_pkg::RingSizeW-1:0] ring_size_i,
    output axis_req_t axis_req_o,
    input axis_rsp_t axis_rsp_i,
    input dcredit_req_t dcredit_req_i,
    output dcredit_rsp_t dcredit_rsp_o,
    input logic dcredit_load_valid_i,
    input logic [mzd_pkg::CellW-1:0] dcredit_load_cell_i,
    input logic [mzd_pkg::DcreditW-1:0] dcredit_load_value_i,
    output logic [NumCells-1:0][mzd_pkg::DcreditW-1:0] dcredit_count_o,
    output logic [NumCells-1:0] ev_pivot_o,
    output logic [NumCells-1:0] ev_perm_o,
    output logic [NumCells-1:0] ev_dcredit_ovf_o,
    output logic [NumCells-1:0] ev_served_o
);

  import mzd_pkg::*;

  localparam int unsigned Banks = 4;
  localparam int unsigned RecBeatsW = 2;

  // ===========================================================================
  // LLR pipelines
  // ===========================================================================

  logic [NumEngines-1:0]                                rec_valid;
  logic [NumEngines-1:0][RecBeatsMax-1:0][OutBeatW-1:0] rec_data;
  logic [NumEngines-1:0][RecBeatsMax-1:0][OutAddrW-1:0] rec_addr;
  logic [NumEngines-1:0][  RecBeatsW-1:0]               rec_beats;
  logic [NumEngines-1:0][      CellW-1:0]               rec_cell;
  logic [NumEngines-1:0]                                rec_job_last;
  logic [NumEngines-1:0]                                rec_pivot;
  logic [NumEngines-1:0]                                rec_perm;
  logic [NumEngines-1:0]                                rec_pop;

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    mzd_llr_calc #(
        .Cfg(Cfg)
    ) u_calc (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .vec_valid_i   (tree_valid_i[e]),
        .vec_i         (tree_vec_i[e]),
        .vec_ready_o   (tree_ready_o[e]),
        .rec_valid_o   (rec_valid[e]),
        .rec_data_o    (rec_data[e]),
        .rec_addr_o    (rec_addr[e]),
        .rec_beats_o   (rec_beats[e]),
        .rec_cell_o    (rec_cell[e]),
        .rec_job_last_o(rec_job_last[e]),
        .rec_pivot_o   (rec_pivot[e]),
        .rec_perm_o    (rec_perm[e]),
        .rec_pop_i     (rec_pop[e])
    );
  end

  // ===========================================================================
  // Partition and flush registers
  // ===========================================================================

  logic [NumCells-1:0][ OutAddrW-1:0] ring_base_q;
  logic [NumCells-1:0][RingSizeW-1:0] ring_size_q;
  logic [NumCells-1:0]                out_flush_q;

  // The flush reaches the drain one cycle late to keep the input delay off the
  // selection path. The drain uses the unregistered pulse only to cancel
  // records that it selected before the flush applies.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_base_q <= '0;
      ring_size_q <= '0;
      out_flush_q <= '0;
    end else begin
      ring_base_q <= ring_base_i;
      ring_size_q <= ring_size_i;
      out_flush_q <= out_flush_i;
    end
  end

  // ===========================================================================
  // Output buffer
  // ===========================================================================

  logic [   Banks-1:0] urgent;
  logic                stream_valid;
  logic [OutAddrW-1:0] stream_addr;
  logic [OutBeatW-1:0] stream_rdata;
  logic                peek_valid;
  logic [OutAddrW-1:0] peek_addr;
  logic [OutBeatW-1:0] peek_rdata;

  mzd_llr_buffer #(
      .Cfg(Cfg)
  ) u_buffer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rec_valid_i   (rec_valid),
      .rec_data_i    (rec_data),
      .rec_addr_i    (rec_addr),
      .rec_beats_i   (rec_beats),
      .rec_cell_i    (rec_cell),
      .rec_job_last_i(rec_job_last),
      .rec_pivot_i   (rec_pivot),
      .rec_perm_i    (rec_perm),
      .rec_pop_o     (rec_pop),
      .job_done_o    (job_done_o),
      .ev_pivot_o    (ev_pivot_o),
      .ev_perm_o     (ev_perm_o),
      .urgent_o      (urgent),
      .stream_valid_i(stream_valid),
      .stream_addr_i (stream_addr),
      .stream_rdata_o(stream_rdata),
      .peek_valid_i  (peek_valid),
      .peek_addr_i   (peek_addr),
      .peek_rdata_o  (peek_rdata)
  );

  // ===========================================================================
  // Drain
  // ===========================================================================

  mzd_llr_drain #(
      .Cfg          (Cfg),
      .axis_req_t   (axis_req_t),
      .axis_rsp_t   (axis_rsp_t),
      .dcredit_req_t(dcredit_req_t),
      .dcredit_rsp_t(dcredit_rsp_t)
  ) u_drain (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .ring_base_i         (ring_base_q),
      .ring_size_i         (ring_size_q),
      .urgent_i            (urgent),
      .stream_valid_o      (stream_valid),
      .stream_addr_o       (stream_addr),
      .stream_rdata_i      (stream_rdata),
      .peek_valid_o        (peek_valid),
      .peek_addr_o         (peek_addr),
      .peek_rdata_i        (peek_rdata),
      .commit_valid_i      (commit_valid_i),
      .commit_cell_i       (commit_cell_i),
      .commit_beats_i      (commit_beats_i),
      .out_free_valid_o    (out_free_valid_o),
      .out_free_cell_o     (out_free_cell_o),
      .out_free_beats_o    (out_free_beats_o),
      .drain_busy_o        (drain_busy_o),
      .out_flush_early_i   (out_flush_i),
      .out_flush_i         (out_flush_q),
      .axis_req_o          (axis_req_o),
      .axis_rsp_i          (axis_rsp_i),
      .dcredit_req_i       (dcredit_req_i),
      .dcredit_rsp_o       (dcredit_rsp_o),
      .dcredit_load_valid_i(dcredit_load_valid_i),
      .dcredit_load_cell_i (dcredit_load_cell_i),
      .dcredit_load_value_i(dcredit_load_value_i),
      .dcredit_count_o     (dcredit_count_o),
      .ev_dcredit_ovf_o    (ev_dcredit_ovf_o),
      .ev_served_o         (ev_served_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  for (genvar c = 0; c < NumCells; c++) begin : g_assert_cell
    a_ring_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cell_enabled_i[c] |-> $stable(
        ring_base_i[c]
    ) && $stable(
        ring_size_i[c]
    ));

    // the flush comes while the drain is idle or in the cycle after
    a_flush_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_flush_i[c] |-> (!drain_busy_o[c] || $past(
        !drain_busy_o[c]
    )) && !(commit_valid_i && commit_cell_i == CellW'(c)));
  end
`endif

endmodule
