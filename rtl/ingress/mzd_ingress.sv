// =============================================================================
// mzd_ingress.sv : input stream, cell rings, credits and read ports
// =============================================================================

module mzd_ingress #(
    parameter  mzd_pkg::mzd_cfg_t Cfg          = mzd_pkg::MzdCfgDefault,
    parameter  type               axis_req_t   = mzd_pkg::mzd_axis_in_req_t,
    parameter  type               axis_rsp_t   = mzd_pkg::mzd_axis_in_rsp_t,
    parameter  type               credit_req_t = mzd_pkg::mzd_credit_req_t,
    parameter  type               credit_rsp_t = mzd_pkg::mzd_credit_rsp_t,
    localparam int unsigned       NumCells     = Cfg.num_cells,
    localparam int unsigned       NrMax        = Cfg.nr_max,
    localparam int unsigned       NumEngines   = Cfg.num_engines
) (
    input  logic                                                                  clk_i,
    // the assertions' disable iff samples the reset, which is not a design flop
    // verilator lint_off SYNCASYNCNET
    input  logic                                                                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    // input stream and credits
    input  axis_req_t                                                             axis_req_i,
    output axis_rsp_t                                                             axis_rsp_o,
    output credit_req_t                                                           credit_req_o,
    input  credit_rsp_t                                                           credit_rsp_i,
    // cell control
    input  mzd_pkg::mzd_cell_cfg_t [        NumCells-1:0]                         cell_cfg_i,
    input  logic                   [        NumCells-1:0]                         cell_accept_i,
    input  logic                   [        NumCells-1:0]                         cell_enabled_i,
    input  logic                   [        NumCells-1:0]                         cell_init_i,
    input  logic                   [        NumCells-1:0]                         cell_clear_i,
    output logic                   [        NumCells-1:0]                         init_pending_o,
    // events
    output logic                   [        NumCells-1:0]                         ev_overrun_o,
    output logic                   [        NumCells-1:0]                         ev_drop_o,
    output logic                   [        NumCells-1:0]                         ev_format_o,
    output logic                                                                  ev_global_drop_o,
    // parser status
    output logic                   [        NumCells-1:0]                         hdr_avail_o,
    output logic                   [        NumCells-1:0][mzd_pkg::VecCountW-1:0] vec_count_o,
    output logic                   [        NumCells-1:0]                         in_stalled_o,
    // prep header read
    input  logic                                                                  hdr_req_valid_i,
    input  logic                   [  mzd_pkg::CellW-1:0]                         hdr_req_cell_i,
    output logic                                                                  hdr_req_ready_o,
    output logic                                                                  hdr_beat_valid_o,
    output logic                   [mzd_pkg::InBeatW-1:0]                         hdr_beat_data_o,
    output logic                                                                  hdr_beat_last_o,
    output logic                   [mzd_pkg::InAddrW-1:0]                         hdr_vec_offset_o,
    input  logic                                                                  hdr_beat_ready_i,
    // engine reads
    input  logic                   [      NumEngines-1:0]                         rd_req_valid_i,
    input  mzd_pkg::mzd_rd_req_t   [      NumEngines-1:0]                         rd_req_i,
    output logic                   [      NumEngines-1:0]                         rd_req_ready_o,
    output logic                   [      NumEngines-1:0]                         rd_beat_valid_o,
    output logic                   [      NumEngines-1:0][  mzd_pkg::InBeatW-1:0] rd_beat_data_o,
    input  logic                   [      NumEngines-1:0]                         rd_beat_ready_i,
    output logic                   [      NumEngines-1:0]                         rd_done_o,
    // release
    input  logic                                                                  release_valid_i,
    input  logic                   [  mzd_pkg::CellW-1:0]                         release_cell_i,
    input  logic                   [  mzd_pkg::InAddrW:0]                         release_beats_i
);

  import mzd_pkg::*;

  localparam int unsigned HdrBeatsW = 4;
  localparam int unsigned VecBeatsW = 3;
  localparam int unsigned NumPorts = NumEngines + 1;
  localparam int unsigned HeaderPort = NumEngines;
  localparam int unsigned EngineDepth = 8;
  localparam int unsigned EngineReqs = 2;
  localparam int unsigned HeaderDepth = 4;

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic tready_q;
  logic in_valid_q;
  logic [InBeatW-1:0] in_data_q;
  logic [DestW-1:0] in_dest_q;
  logic in_last_q;

  // TREADY stays low in reset only, so it comes from a flop and not from logic
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tready_q   <= 1'b0;
      in_valid_q <= 1'b0;
    end else begin
      tready_q   <= 1'b1;
      in_valid_q <= axis_req_i.tvalid && tready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (axis_req_i.tvalid && tready_q) begin
      in_data_q <= axis_req_i.tdata;
      in_dest_q <= axis_req_i.tdest;
      in_last_q <= axis_req_i.tlast;
    end
  end

  always_comb begin
    axis_rsp_o        = '0;
    axis_rsp_o.tready = tready_q;
  end

  // ===========================================================================
  // Header decode
  // ===========================================================================

  logic hdr_legal;
  logic [TileVecW-1:0] hdr_count;
  logic [HdrBeatsW-1:0] hdr_beats;
  logic [VecBeatsW-1:0] vec_beats;

  mzd_ingress_hdr_decode #(
      .NrMax(NrMax)
  ) u_decode (
      .beat_i     (in_data_q),
      .legal_o    (hdr_legal),
      .count_o    (hdr_count),
      .hdr_beats_o(hdr_beats),
      .vec_beats_o(vec_beats)
  );

  // ===========================================================================
  // Cells
  // ===========================================================================

  logic dest_legal;
  logic [NumCells-1:0] beat_hit;
  logic [NumCells-1:0] release_hit;
  logic [NumCells-1:0] cancel;
  logic [NumCells-1:0] store;
  logic [NumCells-1:0][InAddrW-1:0] store_addr;
  logic [NumCells-1:0] hdr_take;
  logic [NumCells-1:0] hdr_ptr_update;
  logic [InAddrW-1:0] hdr_ptr_value;
  logic [NumCells-1:0][InAddrW-1:0] hdr_ptr;
  logic [NumCells-1:0] pend_valid;
  logic [NumCells-1:0][CreditW-1:0] pend_beats;
  logic [NumCells-1:0] pend_init;
  logic [NumCells-1:0] pend_load;
  logic [NumCells-1:0] init_held;
  logic [NumCells-1:0] sent;
  logic [CreditW-1:0] sent_beats;
  logic sent_init;
  logic [NumCells-1:0][InAddrW-1:0] release_ptr;
  logic [NumCells-1:0][RingSizeW-1:0] used;

  assign dest_legal = (32'(in_dest_q) < NumCells);
  assign cancel     = cell_init_i | cell_clear_i;

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    assign beat_hit[c]    = in_valid_q && (in_dest_q == DestW'(c));
    assign release_hit[c] = release_valid_i && (release_cell_i == CellW'(c));

    mzd_ingress_cell #(
        .NrMax(NrMax)
    ) u_cell (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .base_i         (cell_cfg_i[c].in_base),
        .size_i         (cell_cfg_i[c].in_size),
        .accept_i       (cell_accept_i[c]),
        .enabled_i      (cell_enabled_i[c]),
        .init_i         (cell_init_i[c]),
        .clear_i        (cell_clear_i[c]),
        .beat_valid_i   (beat_hit[c]),
        .beat_last_i    (in_last_q),
        .hdr_legal_i    (hdr_legal),
        .hdr_beats_i    (hdr_beats),
        .vec_beats_i    (vec_beats),
        .hdr_count_i    (hdr_count),
        .store_o        (store[c]),
        .store_addr_o   (store_addr[c]),
        .ev_overrun_o   (ev_overrun_o[c]),
        .ev_drop_o      (ev_drop_o[c]),
        .ev_format_o    (ev_format_o[c]),
        .hdr_avail_o    (hdr_avail_o[c]),
        .vec_count_o    (vec_count_o[c]),
        .in_stalled_o   (in_stalled_o[c]),
        .hdr_take_i     (hdr_take[c]),
        .hdr_ptr_valid_i(hdr_ptr_update[c]),
        .hdr_ptr_i      (hdr_ptr_value),
        .hdr_ptr_o      (hdr_ptr[c]),
        .release_valid_i(release_hit[c]),
        .release_beats_i(release_beats_i),
        .pend_valid_o   (pend_valid[c]),
        .pend_beats_o   (pend_beats[c]),
        .pend_init_o    (pend_init[c]),
        .pend_load_i    (pend_load[c]),
        .sent_i         (sent[c]),
        .sent_beats_i   (sent_beats),
        .sent_init_i    (sent_init),
        .release_ptr_o  (release_ptr[c]),
        .used_o         (used[c])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_global_drop_o <= 1'b0;
    end else begin
      ev_global_drop_o <= in_valid_q && !dest_legal;
    end
  end

  // ===========================================================================
  // Write request
  // ===========================================================================

  logic wr_valid_q;
  logic [InAddrW-1:0] wr_addr_q;
  logic [InBeatW-1:0] wr_data_q;
  logic [InAddrW-1:0] store_addr_any;

  always_comb begin
    store_addr_any = '0;
    for (int unsigned c = 0; c < NumCells; c++) begin
      store_addr_any = store_addr_any | (store[c] ? store_addr[c] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      wr_addr_q  <= '0;
    end else begin
      wr_valid_q <= (store != '0);
      wr_addr_q  <= store_addr_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (store != '0) begin
      wr_data_q <= in_data_q;
    end
  end

  // ===========================================================================
  // Credit return
  // ===========================================================================

  // A flush must not complete before the cell's init message is taken. Once
  // cleared, the message would still be sent, and the sender cannot tell it
  // from the init message of the next enable.
  assign init_pending_o = pend_init | init_held;

  mzd_ingress_credit #(
      .NumCells    (NumCells),
      .credit_req_t(credit_req_t),
      .credit_rsp_t(credit_rsp_t)
  ) u_credit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pend_valid_i(pend_valid),
      .pend_beats_i(pend_beats),
      .pend_init_i (pend_init),
      .cancel_i    (cancel),
      .pend_load_o (pend_load),
      .init_held_o (init_held),
      .sent_o      (sent),
      .sent_beats_o(sent_beats),
      .sent_init_o (sent_init),
      .credit_req_o(credit_req_o),
      .credit_rsp_i(credit_rsp_i)
  );

  // ===========================================================================
  // Read ports
  // ===========================================================================

  logic [NumPorts-1:0] port_rd_valid;
  logic [NumPorts-1:0][InAddrW-1:0] port_rd_addr;
  logic [NumPorts-1:0] port_rd_tag;
  logic [NumPorts-1:0] port_rd_grant;
  logic [NumPorts-1:0] port_ret_valid;
  logic [NumPorts-1:0] port_ret_tag;
  logic [NumPorts-1:0][InBeatW-1:0] port_ret_data;
  logic [NumPorts-1:0][CellW-1:0] port_rd_cell;
  logic [NumPorts-1:0][InAddrW-1:0] port_rd_offset;

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    mzd_ingress_rdport #(
        .NumCells(NumCells),
        .ReqDepth(EngineReqs),
        .Depth   (EngineDepth)
    ) u_rdport (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .cell_cfg_i  (cell_cfg_i),
        .req_valid_i (rd_req_valid_i[e]),
        .req_i       (rd_req_i[e]),
        .req_ready_o (rd_req_ready_o[e]),
        .beat_valid_o(rd_beat_valid_o[e]),
        .beat_data_o (rd_beat_data_o[e]),
        .beat_ready_i(rd_beat_ready_i[e]),
        .done_o      (rd_done_o[e]),
        .rd_valid_o  (port_rd_valid[e]),
        .rd_addr_o   (port_rd_addr[e]),
        .rd_tag_o    (port_rd_tag[e]),
        .rd_grant_i  (port_rd_grant[e]),
        .ret_valid_i (port_ret_valid[e]),
        .ret_tag_i   (port_ret_tag[e]),
        .ret_data_i  (port_ret_data[e]),
        .rd_cell_o   (port_rd_cell[e]),
        .rd_offset_o (port_rd_offset[e])
    );
  end

  mzd_ingress_header #(
      .NumCells(NumCells),
      .NrMax   (NrMax),
      .Depth   (HeaderDepth)
  ) u_header (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cell_cfg_i  (cell_cfg_i),
      .hdr_ptr_i   (hdr_ptr),
      .cancel_i    (cancel),
      .req_valid_i (hdr_req_valid_i),
      .req_cell_i  (hdr_req_cell_i),
      .req_ready_o (hdr_req_ready_o),
      .take_o      (hdr_take),
      .ptr_update_o(hdr_ptr_update),
      .ptr_value_o (hdr_ptr_value),
      .beat_valid_o(hdr_beat_valid_o),
      .beat_data_o (hdr_beat_data_o),
      .beat_last_o (hdr_beat_last_o),
      .vec_offset_o(hdr_vec_offset_o),
      .beat_ready_i(hdr_beat_ready_i),
      .rd_valid_o  (port_rd_valid[HeaderPort]),
      .rd_addr_o   (port_rd_addr[HeaderPort]),
      .rd_tag_o    (port_rd_tag[HeaderPort]),
      .rd_grant_i  (port_rd_grant[HeaderPort]),
      .ret_valid_i (port_ret_valid[HeaderPort]),
      .ret_tag_i   (port_ret_tag[HeaderPort]),
      .ret_data_i  (port_ret_data[HeaderPort]),
      .rd_cell_o   (port_rd_cell[HeaderPort]),
      .rd_offset_o (port_rd_offset[HeaderPort])
  );

  // ===========================================================================
  // Input SRAM
  // ===========================================================================

  mzd_ingress_banks #(
      .NumPorts(NumPorts)
  ) u_banks (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_valid_i (wr_valid_q),
      .wr_addr_i  (wr_addr_q),
      .wr_data_i  (wr_data_q),
      .rd_valid_i (port_rd_valid),
      .rd_addr_i  (port_rd_addr),
      .rd_tag_i   (port_rd_tag),
      .rd_grant_o (port_rd_grant),
      .ret_valid_o(port_ret_valid),
      .ret_tag_o  (port_ret_tag),
      .ret_data_o (port_ret_data)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_tready_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tready_q |=> axis_rsp_o.tready);

  a_one_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(store));

  a_store_from_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (store & ~beat_hit) == '0);

  a_init_not_cancelled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cancel & init_pending_o) == '0);

  a_release_cell_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_i |-> (32'(release_cell_i) < NumCells));

  // every read lies between the cell's release pointer and its write pointer
  for (genvar p = 0; p < NumPorts; p++) begin : g_read_checks
    logic [  CellW-1:0] read_cell;
    logic [RingSizeW:0] ahead;
    assign read_cell = port_rd_cell[p];
    assign ahead = (port_rd_offset[p] >= release_ptr[read_cell])
                 ? (RingSizeW + 1)'(port_rd_offset[p]) - (RingSizeW + 1)'(release_ptr[read_cell])
                 : (RingSizeW + 1)'(port_rd_offset[p]) + (RingSizeW + 1)'(cell_cfg_i[read_cell].in_size)
                   - (RingSizeW + 1)'(release_ptr[read_cell]);

    a_read_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        port_rd_valid[p] && port_rd_grant[p] |-> (ahead < (RingSizeW + 1)'(used[read_cell])));
  end
`endif

endmodule
