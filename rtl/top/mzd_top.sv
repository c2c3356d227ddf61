// =============================================================================
// mzd_top.sv : Manzini-MIMO detector top level
// =============================================================================

module mzd_top
  import mzd_pkg::*;
#(
    parameter mzd_cfg_t Cfg = MzdCfgDefault,
    parameter type axis_in_req_t = mzd_axis_in_req_t,
    parameter type axis_in_rsp_t = mzd_axis_in_rsp_t,
    parameter type axis_out_req_t = mzd_axis_out_req_t,
    parameter type axis_out_rsp_t = mzd_axis_out_rsp_t,
    parameter type credit_req_t = mzd_credit_req_t,
    parameter type credit_rsp_t = mzd_credit_rsp_t,
    parameter type dcredit_req_t = mzd_dcredit_req_t,
    parameter type dcredit_rsp_t = mzd_dcredit_rsp_t,
    parameter type axil_req_t = mzd_axil_req_t,
    parameter type axil_rsp_t = mzd_axil_rsp_t
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  axis_in_req_t  in_req_i,
    output axis_in_rsp_t  in_rsp_o,
    output credit_req_t   credit_req_o,
    input  credit_rsp_t   credit_rsp_i,
    output axis_out_req_t out_req_o,
    input  axis_out_rsp_t out_rsp_i,
    input  dcredit_req_t  dcredit_req_i,
    output dcredit_rsp_t  dcredit_rsp_o,
    input  axil_req_t     axil_req_i,
    output axil_rsp_t     axil_rsp_o,
    output logic          irq_o
);

  localparam int unsigned NumCells = Cfg.num_cells;
  localparam int unsigned NumEngines = Cfg.num_engines;

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n;

  mzd_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  // configuration and control
  mzd_cell_cfg_t [NumCells-1:0] cell_cfg;
  logic [31:0] pivot_floor;
  logic [NumCells-1:0] ctl_enable;
  logic [NumCells-1:0] ctl_disable;
  logic [NumCells-1:0] ctl_flush;
  mzd_cell_state_e [NumCells-1:0] cell_state;
  logic [NumCells-1:0] cell_accept;
  logic [NumCells-1:0] cell_enabled;
  logic [NumCells-1:0] cell_init;
  logic [NumCells-1:0] cell_clear;
  logic [NumCells-1:0] init_pending;
  logic [NumCells-1:0] flush_hold;

  // events
  logic [NumCells-1:0] ev_overrun;
  logic [NumCells-1:0] ev_drop;
  logic [NumCells-1:0] ev_format;
  logic [NumCells-1:0] ev_pivot;
  logic [NumCells-1:0] ev_perm;
  logic [NumCells-1:0] ev_dcredit_ovf;
  logic [NumCells-1:0] ev_served;
  logic ev_global_drop;

  // ingress to prep and sched
  logic [NumCells-1:0] hdr_avail;
  logic [NumCells-1:0][VecCountW-1:0] vec_count;
  logic [NumCells-1:0] in_stalled;
  logic hdr_req_valid;
  logic [CellW-1:0] hdr_req_cell;
  logic hdr_req_ready;
  logic hdr_beat_valid;
  logic [InBeatW-1:0] hdr_beat_data;
  logic hdr_beat_last;
  logic [InAddrW-1:0] hdr_vec_offset;
  logic hdr_beat_ready;
  logic release_valid;
  logic [CellW-1:0] release_cell;
  logic [InAddrW:0] release_beats;

  // engine input reads
  logic [NumEngines-1:0] rd_req_valid;
  mzd_rd_req_t [NumEngines-1:0] rd_req;
  logic [NumEngines-1:0] rd_req_ready;
  logic [NumEngines-1:0] rd_beat_valid;
  logic [NumEngines-1:0][InBeatW-1:0] rd_beat_data;
  logic [NumEngines-1:0] rd_beat_ready;
  logic [NumEngines-1:0] rd_done;

  // prep to sched
  logic [NumCells-1:0] slot_free;
  logic [NumCells-1:0][PrepWantW-1:0] prep_want;
  logic slot_take_valid;
  logic [CellW-1:0] slot_take_cell;
  logic slot_count_valid;
  logic [CellW-1:0] slot_count_cell;
  logic [TileVecW-1:0] slot_count;
  logic ctx_wr_valid;
  logic [CellW-1:0] ctx_wr_cell;
  logic [CtxWordIdxW-1:0] ctx_wr_word;
  logic [CtxWordW-1:0] ctx_wr_data;
  logic ctx_wr_ready;
  logic ctx_done_valid;
  logic [CellW-1:0] ctx_done_cell;
  mzd_tile_meta_t ctx_done_meta;
  logic [NumCells-1:0] prep_busy;

  // sched to engines
  logic [NumEngines-1:0] job_valid;
  mzd_job_t [NumEngines-1:0] job;
  logic [NumEngines-1:0] job_ready;
  logic [NumEngines-1:0] ctx_valid;
  mzd_ctx_word_t [NumEngines-1:0] ctx;
  logic [NumEngines-1:0] ctx_ready;
  logic [NumEngines-1:0] job_done;

  // engines to llr
  logic [NumEngines-1:0] tree_valid;
  mzd_tree_vec_t [NumEngines-1:0] tree_vec;
  logic [NumEngines-1:0] tree_ready;

  // output ring accounting
  logic commit_valid;
  logic [CellW-1:0] commit_cell;
  logic [OutAddrW:0] commit_beats;
  logic out_free_valid;
  logic [CellW-1:0] out_free_cell;
  logic [OutAddrW:0] out_free_beats;
  logic [NumCells-1:0] drain_busy;
  logic [NumCells-1:0] out_flush;
  logic [NumCells-1:0][OutAddrW-1:0] out_ring_base;
  logic [NumCells-1:0][RingSizeW-1:0] out_ring_size;

  // downstream credit registers
  logic dcredit_load_valid;
  logic [CellW-1:0] dcredit_load_cell;
  logic [DcreditW-1:0] dcredit_load_value;
  logic [NumCells-1:0][DcreditW-1:0] dcredit_count;

  // ===========================================================================
  // Registers
  // ===========================================================================

  mzd_csr #(
      .Cfg       (Cfg),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_csr (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .axil_req_i          (axil_req_i),
      .axil_rsp_o          (axil_rsp_o),
      .cell_cfg_o          (cell_cfg),
      .pivot_floor_o       (pivot_floor),
      .ctl_enable_o        (ctl_enable),
      .ctl_disable_o       (ctl_disable),
      .ctl_flush_o         (ctl_flush),
      .cell_state_i        (cell_state),
      .dcredit_load_valid_o(dcredit_load_valid),
      .dcredit_load_cell_o (dcredit_load_cell),
      .dcredit_load_value_o(dcredit_load_value),
      .dcredit_count_i     (dcredit_count),
      .ev_overrun_i        (ev_overrun),
      .ev_drop_i           (ev_drop),
      .ev_format_i         (ev_format),
      .ev_pivot_i          (ev_pivot),
      .ev_perm_i           (ev_perm),
      .ev_dcredit_ovf_i    (ev_dcredit_ovf),
      .ev_served_i         (ev_served),
      .ev_global_drop_i    (ev_global_drop),
      .irq_o               (irq_o)
  );

  // ===========================================================================
  // Input
  // ===========================================================================

  mzd_ingress #(
      .Cfg         (Cfg),
      .axis_req_t  (axis_in_req_t),
      .axis_rsp_t  (axis_in_rsp_t),
      .credit_req_t(credit_req_t),
      .credit_rsp_t(credit_rsp_t)
  ) u_ingress (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .axis_req_i      (in_req_i),
      .axis_rsp_o      (in_rsp_o),
      .credit_req_o    (credit_req_o),
      .credit_rsp_i    (credit_rsp_i),
      .cell_cfg_i      (cell_cfg),
      .cell_accept_i   (cell_accept),
      .cell_enabled_i  (cell_enabled),
      .cell_init_i     (cell_init),
      .cell_clear_i    (cell_clear),
      .init_pending_o  (init_pending),
      .ev_overrun_o    (ev_overrun),
      .ev_drop_o       (ev_drop),
      .ev_format_o     (ev_format),
      .ev_global_drop_o(ev_global_drop),
      .hdr_avail_o     (hdr_avail),
      .vec_count_o     (vec_count),
      .in_stalled_o    (in_stalled),
      .hdr_req_valid_i (hdr_req_valid),
      .hdr_req_cell_i  (hdr_req_cell),
      .hdr_req_ready_o (hdr_req_ready),
      .hdr_beat_valid_o(hdr_beat_valid),
      .hdr_beat_data_o (hdr_beat_data),
      .hdr_beat_last_o (hdr_beat_last),
      .hdr_vec_offset_o(hdr_vec_offset),
      .hdr_beat_ready_i(hdr_beat_ready),
      .rd_req_valid_i  (rd_req_valid),
      .rd_req_i        (rd_req),
      .rd_req_ready_o  (rd_req_ready),
      .rd_beat_valid_o (rd_beat_valid),
      .rd_beat_data_o  (rd_beat_data),
      .rd_beat_ready_i (rd_beat_ready),
      .rd_done_o       (rd_done),
      .release_valid_i (release_valid),
      .release_cell_i  (release_cell),
      .release_beats_i (release_beats)
  );

  // ===========================================================================
  // Tile preparation
  // ===========================================================================

  mzd_prep #(
      .Cfg(Cfg)
  ) u_prep (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .hdr_avail_i       (hdr_avail),
      .slot_free_i       (slot_free),
      .want_i            (prep_want),
      .slot_take_valid_o (slot_take_valid),
      .slot_take_cell_o  (slot_take_cell),
      .slot_count_valid_o(slot_count_valid),
      .slot_count_cell_o (slot_count_cell),
      .slot_count_o      (slot_count),
      .hdr_req_valid_o   (hdr_req_valid),
      .hdr_req_cell_o    (hdr_req_cell),
      .hdr_req_ready_i   (hdr_req_ready),
      .hdr_beat_valid_i  (hdr_beat_valid),
      .hdr_beat_data_i   (hdr_beat_data),
      .hdr_beat_last_i   (hdr_beat_last),
      .hdr_vec_offset_i  (hdr_vec_offset),
      .hdr_beat_ready_o  (hdr_beat_ready),
      .ctx_wr_valid_o    (ctx_wr_valid),
      .ctx_wr_cell_o     (ctx_wr_cell),
      .ctx_wr_word_o     (ctx_wr_word),
      .ctx_wr_data_o     (ctx_wr_data),
      .ctx_wr_ready_i    (ctx_wr_ready),
      .ctx_done_valid_o  (ctx_done_valid),
      .ctx_done_cell_o   (ctx_done_cell),
      .ctx_done_meta_o   (ctx_done_meta),
      .busy_o            (prep_busy)
  );

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  // an init message not yet taken holds the flush like prep work of the cell
  assign flush_hold = prep_busy | init_pending;

  mzd_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cell_cfg_i        (cell_cfg),
      .ctl_enable_i      (ctl_enable),
      .ctl_disable_i     (ctl_disable),
      .ctl_flush_i       (ctl_flush),
      .cell_state_o      (cell_state),
      .cell_accept_o     (cell_accept),
      .cell_enabled_o    (cell_enabled),
      .cell_init_o       (cell_init),
      .cell_clear_o      (cell_clear),
      .ev_fault_i        (ev_overrun | ev_format),
      .vec_count_i       (vec_count),
      .in_stalled_i      (in_stalled),
      .release_valid_o   (release_valid),
      .release_cell_o    (release_cell),
      .release_beats_o   (release_beats),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_o          (rd_req),
      .rd_req_ready_i    (rd_req_ready),
      .rd_done_i         (rd_done),
      .slot_free_o       (slot_free),
      .slot_take_valid_i (slot_take_valid),
      .slot_take_cell_i  (slot_take_cell),
      .slot_count_valid_i(slot_count_valid),
      .slot_count_cell_i (slot_count_cell),
      .slot_count_i      (slot_count),
      .ctx_wr_valid_i    (ctx_wr_valid),
      .ctx_wr_cell_i     (ctx_wr_cell),
      .ctx_wr_word_i     (ctx_wr_word),
      .ctx_wr_data_i     (ctx_wr_data),
      .ctx_wr_ready_o    (ctx_wr_ready),
      .ctx_done_valid_i  (ctx_done_valid),
      .ctx_done_cell_i   (ctx_done_cell),
      .ctx_done_meta_i   (ctx_done_meta),
      .prep_busy_i       (flush_hold),
      .prep_want_o       (prep_want),
      .job_valid_o       (job_valid),
      .job_o             (job),
      .job_ready_i       (job_ready),
      .ctx_valid_o       (ctx_valid),
      .ctx_o             (ctx),
      .ctx_ready_i       (ctx_ready),
      .job_done_i        (job_done),
      .commit_valid_o    (commit_valid),
      .commit_cell_o     (commit_cell),
      .commit_beats_o    (commit_beats),
      .out_free_valid_i  (out_free_valid),
      .out_free_cell_i   (out_free_cell),
      .out_free_beats_i  (out_free_beats),
      .drain_busy_i      (drain_busy),
      .out_flush_o       (out_flush)
  );

  // ===========================================================================
  // Engines
  // ===========================================================================

  for (genvar engine = 0; engine < NumEngines; engine++) begin : g_engine
    mzd_engine #(
        .Cfg(Cfg)
    ) u_engine (
        .clk_i        (clk_i),
        .rst_ni       (rst_n),
        .pivot_floor_i(pivot_floor),
        .job_valid_i  (job_valid[engine]),
        .job_i        (job[engine]),
        .job_ready_o  (job_ready[engine]),
        .ctx_valid_i  (ctx_valid[engine]),
        .ctx_i        (ctx[engine]),
        .ctx_ready_o  (ctx_ready[engine]),
        .beat_valid_i (rd_beat_valid[engine]),
        .beat_data_i  (rd_beat_data[engine]),
        .beat_ready_o (rd_beat_ready[engine]),
        .vec_valid_o  (tree_valid[engine]),
        .vec_o        (tree_vec[engine]),
        .vec_ready_i  (tree_ready[engine])
    );
  end

  // ===========================================================================
  // Soft output and drain
  // ===========================================================================

  for (genvar c = 0; c < NumCells; c++) begin : g_out_ring
    assign out_ring_base[c] = cell_cfg[c].out_base;
    assign out_ring_size[c] = cell_cfg[c].out_size;
  end

  mzd_llr #(
      .Cfg          (Cfg),
      .axis_req_t   (axis_out_req_t),
      .axis_rsp_t   (axis_out_rsp_t),
      .dcredit_req_t(dcredit_req_t),
      .dcredit_rsp_t(dcredit_rsp_t)
  ) u_llr (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .tree_valid_i        (tree_valid),
      .tree_vec_i          (tree_vec),
      .tree_ready_o        (tree_ready),
      .job_done_o          (job_done),
      .commit_valid_i      (commit_valid),
      .commit_cell_i       (commit_cell),
      .commit_beats_i      (commit_beats),
      .out_free_valid_o    (out_free_valid),
      .out_free_cell_o     (out_free_cell),
      .out_free_beats_o    (out_free_beats),
      .drain_busy_o        (drain_busy),
      .out_flush_i         (out_flush),
      .cell_enabled_i      (cell_enabled),
      .ring_base_i         (out_ring_base),
      .ring_size_i         (out_ring_size),
      .axis_req_o          (out_req_o),
      .axis_rsp_i          (out_rsp_i),
      .dcredit_req_i       (dcredit_req_i),
      .dcredit_rsp_o       (dcredit_rsp_o),
      .dcredit_load_valid_i(dcredit_load_valid),
      .dcredit_load_cell_i (dcredit_load_cell),
      .dcredit_load_value_i(dcredit_load_value),
      .dcredit_count_o     (dcredit_count),
      .ev_pivot_o          (ev_pivot),
      .ev_perm_o           (ev_perm),
      .ev_dcredit_ovf_o    (ev_dcredit_ovf),
      .ev_served_o         (ev_served)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_cfg_cells :
  assert property (@(posedge clk_i) Cfg.num_cells >= 1 && Cfg.num_cells <= CellsLimit);

  a_cfg_engines :
  assert property (@(posedge clk_i) Cfg.num_engines >= 1 && Cfg.num_engines <= EnginesLimit);

  a_cfg_k :
  assert property (@(posedge clk_i) Cfg.k_max >= KFloor && Cfg.k_max <= KLimit);

  a_cfg_nr :
  assert property (@(posedge clk_i) Cfg.nr_max >= NrFloor && Cfg.nr_max <= NrLimit);

  // A reset that is low from time zero gives the flops no reset event, so they
  // clear only at the first clock edge. The check starts at the second edge.
  logic past_valid_q;
  initial past_valid_q = 1'b0;
  always @(posedge clk_i) past_valid_q <= 1'b1;

  a_quiet_in_reset :
  assert property (@(posedge clk_i) past_valid_q && !rst_n && $past(
      !rst_n
  ) |-> !in_rsp_o.tready && !out_req_o.tvalid && !credit_req_o.valid && !dcredit_rsp_o.ready);

  a_states_known :
  assert property (@(posedge clk_i) disable iff (!rst_n) !$isunknown(cell_state));
`endif

endmodule
