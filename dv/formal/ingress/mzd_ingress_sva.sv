// =============================================================================
// mzd_ingress_sva.sv : bound checker for mzd_ingress
// =============================================================================

module mzd_ingress_sva
  import mzd_pkg::*;
#(
    parameter  mzd_pkg::mzd_cfg_t Cfg      = mzd_pkg::MzdCfgDefault,
    localparam int unsigned       NumCells = Cfg.num_cells
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input mzd_axis_in_req_t                axis_req_i,
    input mzd_axis_in_rsp_t                axis_rsp_o,
    input mzd_credit_req_t                 credit_req_o,
    input mzd_credit_rsp_t                 credit_rsp_i,
    input mzd_cell_cfg_t    [NumCells-1:0] cell_cfg_i,
    input logic             [NumCells-1:0] cell_enabled_i,
    input logic             [NumCells-1:0] cell_init_i,
    input logic             [NumCells-1:0] cell_clear_i,
    input logic             [NumCells-1:0] ev_overrun_o,
    input logic             [NumCells-1:0] ev_drop_o,
    input logic             [NumCells-1:0] ev_format_o,
    input logic                            release_valid_i,
    input logic             [   CellW-1:0] release_cell_i,
    input logic             [NumCells-1:0] beat_hit,
    input logic             [NumCells-1:0] store,
    input logic             [NumCells-1:0] hdr_take,
    input logic                            wr_valid_q,
    input logic             [ InAddrW-1:0] wr_addr_q
);

  // ===========================================================================
  // Sender view of the credits
  // ===========================================================================

  logic [NumCells-1:0][RingSizeW:0] available_q;
  logic [NumCells-1:0]              counting_q;
  logic [NumCells-1:0]              store_q;
  logic                             credit_fire;

  assign credit_fire = credit_req_o.valid && credit_rsp_i.ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      available_q <= '0;
      counting_q  <= '0;
      store_q     <= '0;
    end else begin
      store_q <= store;
      for (int c = 0; c < NumCells; c++) begin
        logic [RingSizeW:0] count;
        count = available_q[c];
        if (cell_init_i[c] || cell_clear_i[c]) begin
          count = '0;
          counting_q[c] <= 1'b0;
        end else if (credit_fire && credit_req_o.cell_id == DestW'(c)) begin
          if (credit_req_o.init) begin
            count = (RingSizeW + 1)'(credit_req_o.beats);
            counting_q[c] <= 1'b1;
          end else if (counting_q[c]) begin
            count = count + (RingSizeW + 1)'(credit_req_o.beats);
          end
        end
        if (store[c]) begin
          count = count - 1'b1;
        end
        available_q[c] <= count;
      end
    end
  end

  // ===========================================================================
  // Cell and credit port state
  // ===========================================================================

  localparam int unsigned MsgCellW = (NumCells > 1) ? $clog2(NumCells) : 1;

  // read from the ingress that this checker is bound into
  logic                msg_valid;
  logic                msg_stale;
  logic [MsgCellW-1:0] msg_cell;
  logic [ CreditW-1:0] msg_beats;
  logic                msg_init;

  assign msg_valid = u_credit.msg_valid_q;
  assign msg_stale = u_credit.msg_stale_q;
  assign msg_cell  = u_credit.msg_cell_q;
  assign msg_beats = u_credit.msg_beats_q;
  assign msg_init  = u_credit.msg_init_q;

  typedef struct packed {
    logic [CreditW-1:0]   credit;
    logic [RingSizeW-1:0] used;
    logic [InAddrW-1:0]   write_ptr;
    logic [InAddrW-1:0]   write_addr;
    logic [InAddrW-1:0]   release_ptr;
    logic [1:0]           parse_state;
    logic [3:0]           remain;
    logic [TileVecW-1:0]  vec_left;
    logic [2:0]           vec_beats;
    logic [InAddrW-1:0]   hdr_pending;
    logic [VecCountW-1:0] vec_count;
  } cell_view_t;

  cell_view_t [NumCells-1:0]              view;
  logic       [NumCells-1:0][CreditW-1:0] pend_beats;
  logic       [NumCells-1:0]              pend_init;
  logic       [NumCells-1:0]              msg_own;
  logic       [NumCells-1:0]              ring_empty;
  logic       [NumCells-1:0][       31:0] balance;

  for (genvar c = 0; c < NumCells; c++) begin : g_view
    assign view[c] = '{
            credit: g_cell[c].u_cell.credit_q,
            used: g_cell[c].u_cell.used_q,
            write_ptr: g_cell[c].u_cell.write_ptr_q,
            write_addr: g_cell[c].u_cell.write_addr_q,
            release_ptr: g_cell[c].u_cell.release_ptr_q,
            parse_state: g_cell[c].u_cell.state_q,
            remain: g_cell[c].u_cell.remain_q,
            vec_left: g_cell[c].u_cell.vec_left_q,
            vec_beats: g_cell[c].u_cell.vec_beats_q,
            hdr_pending: g_cell[c].u_cell.hdr_pending_q,
            vec_count: g_cell[c].u_cell.vec_count_q
        };
    assign pend_beats[c] = g_cell[c].u_cell.pend_beats_q;
    assign pend_init[c] = g_cell[c].u_cell.pend_init_q;
    assign msg_own[c] = msg_valid && !msg_stale && msg_cell == MsgCellW'(c);
    assign ring_empty[c] = view[c].credit == '0 && view[c].used == '0 && pend_beats[c] == '0
        && !(msg_own[c] && !msg_init);
    assign balance[c] = 32'(view[c].credit) + 32'(pend_beats[c]) + 32'(view[c].used)
        + ((msg_own[c] && !msg_init) ? 32'(msg_beats) : 32'd0);
  end

  // ===========================================================================
  // Quiet cells
  // ===========================================================================

  logic [NumCells-1:0] quiet;
  logic [NumCells-1:0] write_in_ring;

  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      quiet[c] = !beat_hit[c] && !cell_init_i[c] && !cell_clear_i[c] && !hdr_take[c]
          && !(release_valid_i && release_cell_i == CellW'(c))
          && !(credit_fire && credit_req_o.cell_id == DestW'(c));
      write_in_ring[c] = (wr_addr_q - cell_cfg_i[c].in_base) < InAddrW'(cell_cfg_i[c].in_size);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_write_has_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_q |-> store_q != '0);

  for (genvar c = 0; c < NumCells; c++) begin : g_cell_check
    logic [RingSizeW-1:0] size;
    logic                 restart;
    assign size    = cell_cfg_i[c].in_size;
    assign restart = cell_init_i[c] || cell_clear_i[c];

    a_credit_in_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni) RingSizeW'(view[c].credit) <= size);

    a_sender_in_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        available_q[c] <= (RingSizeW + 1)'(size));

    a_store_has_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        store[c] |-> counting_q[c] && available_q[c] != '0);

    a_write_in_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        store_q[c] |-> wr_valid_q && write_in_ring[c]);

    a_quiet_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni) quiet[c] |=> $stable(view[c]));

    a_quiet_events :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        quiet[c] |=> !ev_overrun_o[c] && !ev_drop_o[c] && !ev_format_o[c]);

    // one credit set aside for the beat still in the input register
    a_credited_no_overrun :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        axis_req_i.tvalid && axis_rsp_o.tready && axis_req_i.tdest == DestW'(c) && !restart
        && counting_q[c] && available_q[c] > (RingSizeW + 1)'(beat_hit[c])
        |=> restart || !g_cell[c].u_cell.overrun);

    // lemmas that make the properties above inductive
    a_balance :
    assert property (@(posedge clk_i) disable iff (!rst_ni) balance[c] <= 32'(size));

    a_init_pending_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pend_init[c] |-> ring_empty[c] && !msg_own[c]);

    a_init_msg_size :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        msg_valid && msg_init && msg_cell == MsgCellW'(c) |-> msg_beats == CreditW'(size));

    a_init_sent_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        msg_own[c] && msg_init |-> ring_empty[c] && !pend_init[c]);

    a_disabled_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!cell_enabled_i[c] && !cell_clear_i[c]) || cell_init_i[c]
        |-> ring_empty[c] && !pend_init[c] && !msg_own[c]);

    a_sender_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !counting_q[c] |-> ring_empty[c] && available_q[c] == '0);

    a_sender_match :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        counting_q[c] |-> available_q[c] == (RingSizeW + 1)'(view[c].credit));

    a_release_ptr_in_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        size == '0 || RingSizeW'(view[c].release_ptr) < size);

    a_stale_ignored :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        msg_valid && msg_stale && msg_cell == MsgCellW'(c) |-> !counting_q[c]);

    a_stale_freed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        msg_valid && msg_stale && msg_cell == MsgCellW'(c) |-> !msg_init);

    a_write_ptr_in_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cell_enabled_i[c] && !cell_init_i[c] |-> RingSizeW'(view[c].write_ptr) < size);

    a_write_addr_tracks :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cell_enabled_i[c] && !cell_init_i[c]
        |-> view[c].write_addr == cell_cfg_i[c].in_base + view[c].write_ptr);
  end

endmodule

bind mzd_ingress mzd_ingress_sva #(
    .Cfg(Cfg)
) u_ingress_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .axis_req_i     (axis_req_i),
    .axis_rsp_o     (axis_rsp_o),
    .credit_req_o   (credit_req_o),
    .credit_rsp_i   (credit_rsp_i),
    .cell_cfg_i     (cell_cfg_i),
    .cell_enabled_i (cell_enabled_i),
    .cell_init_i    (cell_init_i),
    .cell_clear_i   (cell_clear_i),
    .ev_overrun_o   (ev_overrun_o),
    .ev_drop_o      (ev_drop_o),
    .ev_format_o    (ev_format_o),
    .release_valid_i(release_valid_i),
    .release_cell_i (release_cell_i),
    .beat_hit       (beat_hit),
    .store          (store),
    .hdr_take       (hdr_take),
    .wr_valid_q     (wr_valid_q),
    .wr_addr_q      (wr_addr_q)
);
