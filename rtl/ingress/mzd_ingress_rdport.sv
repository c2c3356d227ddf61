// =============================================================================
// mzd_ingress_rdport.sv : engine read port with prefetch FIFO
// =============================================================================

module mzd_ingress_rdport #(
    parameter  int unsigned NumCells = 8,
    parameter  int unsigned ReqDepth = 2,
    parameter  int unsigned Depth    = 8,
    localparam int unsigned CountW   = $clog2(Depth + 1)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  mzd_pkg::mzd_cell_cfg_t [        NumCells-1:0] cell_cfg_i,
    // requests
    input  logic                                          req_valid_i,
    input  mzd_pkg::mzd_rd_req_t                          req_i,
    output logic                                          req_ready_o,
    // beats to the engine
    output logic                                          beat_valid_o,
    output logic                   [mzd_pkg::InBeatW-1:0] beat_data_o,
    input  logic                                          beat_ready_i,
    output logic                                          done_o,
    // bank port
    output logic                                          rd_valid_o,
    output logic                   [mzd_pkg::InAddrW-1:0] rd_addr_o,
    output logic                                          rd_tag_o,
    input  logic                                          rd_grant_i,
    input  logic                                          ret_valid_i,
    input  logic                                          ret_tag_i,
    input  logic                   [mzd_pkg::InBeatW-1:0] ret_data_i,
    // position of the read being issued
    output logic                   [  mzd_pkg::CellW-1:0] rd_cell_o,
    output logic                   [mzd_pkg::InAddrW-1:0] rd_offset_o
);

  import mzd_pkg::*;

  typedef struct packed {
    logic               last;
    logic [InBeatW-1:0] data;
  } beat_t;

  // ===========================================================================
  // Request queue
  // ===========================================================================

  logic head_valid;
  mzd_rd_req_t head;
  logic load;

  // the request queue occupancy is not needed
  // verilator lint_off PINCONNECTEMPTY
  mzd_fifo #(
      .data_t(mzd_rd_req_t),
      .Depth (ReqDepth)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (req_valid_i),
      .in_data_i  (req_i),
      .in_ready_o (req_ready_o),
      .out_valid_o(head_valid),
      .out_data_o (head),
      .out_ready_i(load),
      .count_o    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // ===========================================================================
  // Address walk
  // ===========================================================================

  logic act_valid_q;
  logic [CellW-1:0] act_cell_q;
  logic [InAddrW-1:0] act_off_q;
  logic [InAddrW-1:0] act_addr_q;
  logic [RdBeatsW-1:0] act_left_q;
  logic [InAddrW-1:0] act_base_q;
  logic [RingSizeW-1:0] act_size_q;
  logic [CountW-1:0] fill;
  logic [CountW-1:0] inflight_q;
  logic room;
  logic issue;
  logic last_issue;
  logic wrap;

  assign room       = (fill + inflight_q) < CountW'(Depth);
  assign rd_valid_o = act_valid_q && room;
  assign rd_addr_o  = act_addr_q;
  assign rd_tag_o   = (act_left_q == RdBeatsW'(1));
  assign issue      = rd_valid_o && rd_grant_i;
  assign last_issue = issue && (act_left_q == RdBeatsW'(1));
  assign load       = head_valid && (!act_valid_q || last_issue);
  assign wrap       = (RingSizeW'(act_off_q) == act_size_q - RingSizeW'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_valid_q <= 1'b0;
      act_cell_q  <= '0;
      act_off_q   <= '0;
      act_addr_q  <= '0;
      act_left_q  <= '0;
      act_base_q  <= '0;
      act_size_q  <= '0;
    end else if (load) begin
      act_valid_q <= 1'b1;
      act_cell_q  <= head.cell_id;
      act_off_q   <= head.offset;
      act_addr_q  <= cell_cfg_i[head.cell_id].in_base + head.offset;
      act_left_q  <= head.beats;
      act_base_q  <= cell_cfg_i[head.cell_id].in_base;
      act_size_q  <= cell_cfg_i[head.cell_id].in_size;
    end else if (issue) begin
      act_valid_q <= !last_issue;
      act_off_q   <= wrap ? '0 : act_off_q + InAddrW'(1);
      act_addr_q  <= wrap ? act_base_q : act_addr_q + InAddrW'(1);
      act_left_q  <= act_left_q - RdBeatsW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + CountW'(issue) - CountW'(ret_valid_i);
    end
  end

  assign rd_cell_o   = act_cell_q;
  assign rd_offset_o = act_off_q;

  // ===========================================================================
  // Prefetch FIFO
  // ===========================================================================

  beat_t ret_beat;
  beat_t out_beat;
  logic  push_ready;

  assign ret_beat.last = ret_tag_i;
  assign ret_beat.data = ret_data_i;

  mzd_fifo #(
      .data_t(beat_t),
      .Depth (Depth)
  ) u_prefetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ret_valid_i),
      .in_data_i  (ret_beat),
      .in_ready_o (push_ready),
      .out_valid_o(beat_valid_o),
      .out_data_o (out_beat),
      .out_ready_i(beat_ready_i),
      .count_o    (fill)
  );

  assign beat_data_o = out_beat.data;
  assign done_o      = beat_valid_o && beat_ready_i && out_beat.last;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_prefetch_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret_valid_i |-> push_ready);

  a_prefetch_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(fill) + 32'(inflight_q)) <= Depth);

  a_return_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret_valid_i |-> (inflight_q != '0));

  a_req_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> (req_i.beats != '0));

  a_req_cell_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i |-> (32'(req_i.cell_id) < NumCells));

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ));

  a_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_data_o
  ));
`endif

endmodule
