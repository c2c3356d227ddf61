// =============================================================================
// mzd_ingress_credit.sv : credit return port, merged per cell
// =============================================================================

module mzd_ingress_credit #(
    parameter int unsigned NumCells = 8,
    parameter type credit_req_t = mzd_pkg::mzd_credit_req_t,
    parameter type credit_rsp_t = mzd_pkg::mzd_credit_rsp_t
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic        [        NumCells-1:0]                       pend_valid_i,
    input  logic        [        NumCells-1:0][mzd_pkg::CreditW-1:0] pend_beats_i,
    input  logic        [        NumCells-1:0]                       pend_init_i,
    input  logic        [        NumCells-1:0]                       cancel_i,
    output logic        [        NumCells-1:0]                       pend_load_o,
    output logic        [        NumCells-1:0]                       init_held_o,
    output logic        [        NumCells-1:0]                       sent_o,
    output logic        [mzd_pkg::CreditW-1:0]                       sent_beats_o,
    output logic                                                     sent_init_o,
    output credit_req_t                                              credit_req_o,
    input  credit_rsp_t                                              credit_rsp_i
);

  import mzd_pkg::*;

  localparam int unsigned CellIdxW = (NumCells > 1) ? $clog2(NumCells) : 1;

  logic msg_valid_q;
  logic [CellIdxW-1:0] msg_cell_q;
  logic [CreditW-1:0] msg_beats_q;
  logic msg_init_q;
  logic msg_stale_q;
  logic handshake;
  logic slot_free;
  logic [NumCells-1:0] candidates;
  logic [NumCells-1:0] pick;
  logic unused_pick_valid;
  logic [CellIdxW-1:0] unused_pick_index;
  logic [CellIdxW-1:0] pick_cell;
  logic [CreditW-1:0] pick_beats;
  logic pick_init;

  assign handshake  = msg_valid_q && credit_rsp_i.ready;
  assign slot_free  = !msg_valid_q || credit_rsp_i.ready;

  // ===========================================================================
  // Cell selection
  // ===========================================================================

  // a cell that is being emptied this cycle is skipped so its stale total is never sent
  assign candidates = pend_valid_i & ~cancel_i;

  mzd_rr_arb #(
      .Width(NumCells)
  ) u_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (candidates),
      .advance_i(slot_free),
      .valid_o  (unused_pick_valid),
      .grant_o  (pick),
      .index_o  (unused_pick_index)
  );

  always_comb begin
    pick_cell  = '0;
    pick_beats = '0;
    pick_init  = 1'b0;
    for (int unsigned c = 0; c < NumCells; c++) begin
      if (pick[c]) begin
        pick_cell  = CellIdxW'(c);
        pick_beats = pend_beats_i[c];
        pick_init  = pend_init_i[c];
      end
    end
  end

  assign pend_load_o = slot_free ? pick : '0;

  // ===========================================================================
  // Message register
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_valid_q <= 1'b0;
      msg_stale_q <= 1'b0;
      msg_cell_q  <= '0;
      msg_beats_q <= '0;
      msg_init_q  <= 1'b0;
    end else if (slot_free) begin
      msg_valid_q <= (pick != '0);
      msg_stale_q <= 1'b0;
      msg_cell_q  <= pick_cell;
      msg_beats_q <= pick_beats;
      msg_init_q  <= pick_init;
    end else if (cancel_i[msg_cell_q]) begin
      msg_stale_q <= 1'b1;
    end
  end

  // a freed-beat message held over a cell's init or clear is still sent, but no longer counts
  always_comb begin
    sent_o = '0;
    sent_o[msg_cell_q] = handshake && !msg_stale_q;
  end

  always_comb begin
    init_held_o = '0;
    init_held_o[msg_cell_q] = msg_valid_q && msg_init_q;
  end

  assign sent_beats_o = msg_beats_q;
  assign sent_init_o  = msg_init_q;

  always_comb begin
    credit_req_o         = '0;
    credit_req_o.valid   = msg_valid_q;
    credit_req_o.cell_id = DestW'(msg_cell_q);
    credit_req_o.beats   = msg_beats_q;
    credit_req_o.init    = msg_init_q;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_msg_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      msg_valid_q && !credit_rsp_i.ready |=> msg_valid_q && $stable(
      msg_cell_q
  ) && $stable(
      msg_beats_q
  ) && $stable(
      msg_init_q
  ));

  a_msg_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) msg_valid_q |-> (msg_beats_q != '0));

  a_msg_cell_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      msg_valid_q |-> (32'(msg_cell_q) < NumCells));
`endif

endmodule
