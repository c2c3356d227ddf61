// =============================================================================
// mzd_ingress_sva.sv : bound checker for mzd_ingress
// =============================================================================

module mzd_ingress_sva
  import mzd_pkg::*;
#(
    parameter  mzd_pkg::mzd_cfg_t Cfg      = mzd_pkg::MzdCfgDefault,
    localparam int unsigned       NumCells = Cfg.num_cells
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input mzd_credit_req_t                           credit_req_o,
    input mzd_credit_rsp_t                           credit_rsp_i,
    input mzd_cell_cfg_t [NumCells-1:0]              cell_cfg_i,
    input logic          [NumCells-1:0]              cell_init_i,
    input logic          [NumCells-1:0]              cell_clear_i,
    input logic          [NumCells-1:0]              ev_overrun_o,
    input logic          [NumCells-1:0]              ev_drop_o,
    input logic          [NumCells-1:0]              ev_format_o,
    input logic          [NumCells-1:0]              hdr_avail_o,
    input logic          [NumCells-1:0][VecCountW-1:0] vec_count_o,
    input logic                                      release_valid_i,
    input logic          [   CellW-1:0]              release_cell_i,
    input logic          [NumCells-1:0]              beat_hit,
    input logic          [NumCells-1:0]              store,
    input logic          [NumCells-1:0]              hdr_take,
    input logic          [NumCells-1:0][RingSizeW-1:0] used,
    input logic                                      wr_valid_q,
    input logic          [ InAddrW-1:0]              wr_addr_q
);

  // ===========================================================================
  // Sender view of the credits
  // ===========================================================================

  logic [NumCells-1:0][RingSizeW:0] available_q;
  logic [NumCells-1:0]              counting_q;
  logic [NumCells-1:0]              store_q;
  logic [   CellW-1:0]              store_cell_q;
  logic                             credit_fire;

  assign credit_fire = credit_req_o.valid && credit_rsp_i.ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      available_q  <= '0;
      counting_q   <= '0;
      store_q      <= '0;
      store_cell_q <= '0;
    end else begin
      store_q <= store;
      for (int c = 0; c < NumCells; c++) begin
        logic [RingSizeW:0] count;
        count = available_q[c];
        if (store[c]) begin
          store_cell_q <= CellW'(c);
        end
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

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    a_sender_in_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        available_q[c] <= (RingSizeW + 1)'(cell_cfg_i[c].in_size));

    a_store_has_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        store[c] |-> counting_q[c] && available_q[c] != '0);

    a_write_in_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        store_q[c] |-> wr_valid_q && write_in_ring[c]);

    a_quiet_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        quiet[c] |=> $stable(used[c]) && $stable(hdr_avail_o[c]) && $stable(vec_count_o[c]));

    a_quiet_events :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        quiet[c] |=> !ev_overrun_o[c] && !ev_drop_o[c] && !ev_format_o[c]);
  end

endmodule

bind mzd_ingress mzd_ingress_sva #(
    .Cfg(Cfg)
) u_ingress_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .credit_req_o   (credit_req_o),
    .credit_rsp_i   (credit_rsp_i),
    .cell_cfg_i     (cell_cfg_i),
    .cell_init_i    (cell_init_i),
    .cell_clear_i   (cell_clear_i),
    .ev_overrun_o   (ev_overrun_o),
    .ev_drop_o      (ev_drop_o),
    .ev_format_o    (ev_format_o),
    .hdr_avail_o    (hdr_avail_o),
    .vec_count_o    (vec_count_o),
    .release_valid_i(release_valid_i),
    .release_cell_i (release_cell_i),
    .beat_hit       (beat_hit),
    .store          (store),
    .hdr_take       (hdr_take),
    .used           (used),
    .wr_valid_q     (wr_valid_q),
    .wr_addr_q      (wr_addr_q)
);
