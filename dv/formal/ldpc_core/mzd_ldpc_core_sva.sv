// =============================================================================
// mzd_ldpc_core_sva.sv : bound checker for the core scoreboard and gate
// =============================================================================

module mzd_ldpc_core_sva
  import mzd_ldpc_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            start_i,
    input logic                            busy_o,
    input logic                            done_o,
    input logic                            app_rd_en_o,
    input logic           [      ColW-1:0] app_rd_addr_o,
    input logic                            app_wr_en_o,
    input logic           [      ColW-1:0] app_wr_addr_o,
    input mzd_ldpc_edge_t                  seq_edge,
    input logic                            stop_q,
    input logic                            continue_q,
    input logic                            rec_read,
    input logic                            store,
    input logic           [    LayerW-1:0] store_layer,
    input logic                            s1_valid_q,
    input logic                            s2_valid_q,
    input mzd_ldpc_edge_t                  s2_q,
    input logic                            w1_valid_q,
    input mzd_ldpc_edge_t                  w1_q,
    input logic                            w2_valid_q,
    input logic                            w3_valid_q,
    input logic           [FinalSlots-1:0] alloc_q,
    input logic           [FinalSlots-1:0] w1_slot_q,
    input logic           [FinalSlots-1:0] store_slot_q,
    input logic           [FinalSlots-1:0] wb_slot_q,
    input logic           [FinalSlots-1:0] release_slot_q,
    input logic           [FinalSlots-1:0] slot_dirty_q,
    input logic           [FinalSlots-1:0] slot_done_q,
    input logic           [   Bg1Cols-1:0] pending_q,
    input logic                            meta_valid,
    input logic                            meta_ready,
    input logic           [     QPtrW-1:0] q_wr_ptr_q,
    input logic           [     QPtrW-1:0] q_rd_ptr_q
);

  localparam int unsigned StopBound = 5;

  typedef struct packed {
    logic [ColW-1:0]  col;
    logic [IterW-1:0] iteration;
  } issued_t;

  // ===========================================================================
  // Reference of the block in flight
  // ===========================================================================

  logic                         block_start;
  logic                         decision;
  logic                         finalize;
  logic                         wb_last;
  logic        [   Bg1Cols-1:0] outstanding_q;
  issued_t                      issued_q        [         $];
  issued_t                      head;
  int unsigned                  decisions_q;
  logic                         stop_seen_q;
  int unsigned                  stop_age_q;
  logic        [FinalSlots-1:0] slot_held_q;
  logic        [FinalSlots-1:0] slot_stored_q;
  logic        [FinalSlots-1:0] slot_read_q;
  logic        [FinalSlots-1:0] slot_free_now;
  logic        [    LayerW-1:0] slot_layer_q    [FinalSlots];
  logic        [     IterW-1:0] slot_iteration_q[FinalSlots];

  assign block_start = start_i && !busy_o;
  assign decision    = w1_valid_q && w1_q.iter_last;
  assign finalize    = s2_valid_q && s2_q.last;
  assign wb_last     = w1_valid_q && w1_q.last;
  assign head        = (issued_q.size() != 0) ? issued_q[0] : '0;

  // The record registers are written at the clock edge, so a slot can take a
  // new record in the cycle of its last read.
  for (genvar slot = 0; slot < FinalSlots; slot++) begin : g_slot_free
    assign slot_free_now[slot] = (slot_stored_q[slot] || (store && store_slot_q[slot]))
        && (slot_read_q[slot] || (wb_last && w1_slot_q[slot]));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      issued_q.delete();
      decisions_q   <= 0;
      stop_seen_q   <= 1'b0;
      stop_age_q    <= 0;
      slot_held_q   <= '0;
      slot_stored_q <= '0;
      slot_read_q   <= '0;
    end else if (block_start || !busy_o) begin
      outstanding_q <= '0;
      issued_q.delete();
      decisions_q   <= 0;
      stop_seen_q   <= 1'b0;
      stop_age_q    <= 0;
      slot_held_q   <= '0;
      slot_stored_q <= '0;
      slot_read_q   <= '0;
    end else begin
      if (app_wr_en_o) begin
        outstanding_q[app_wr_addr_o] <= 1'b0;
        void'(issued_q.pop_front());
      end
      if (app_rd_en_o) begin
        outstanding_q[app_rd_addr_o] <= 1'b1;
        issued_q.push_back('{col: app_rd_addr_o, iteration: seq_edge.iteration});
      end
      if (decision) decisions_q <= decisions_q + 1;
      if (stop_q) stop_seen_q <= 1'b1;
      if (stop_seen_q) stop_age_q <= stop_age_q + 1;

      for (int slot = 0; slot < FinalSlots; slot++) begin
        if (finalize && alloc_q[slot]) begin
          slot_held_q[slot]      <= 1'b1;
          slot_stored_q[slot]    <= 1'b0;
          slot_read_q[slot]      <= 1'b0;
          slot_layer_q[slot]     <= s2_q.layer;
          slot_iteration_q[slot] <= s2_q.iteration;
        end else if (slot_held_q[slot]) begin
          if (store && store_slot_q[slot]) slot_stored_q[slot] <= 1'b1;
          if (wb_last && w1_slot_q[slot]) slot_read_q[slot] <= 1'b1;
          if (slot_free_now[slot]) slot_held_q[slot] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  a_read_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      app_rd_en_o && busy_o |-> !outstanding_q[app_rd_addr_o]);

  a_write_of_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      app_wr_en_o |-> outstanding_q[app_wr_addr_o]);

  a_no_read_of_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      app_rd_en_o && app_wr_en_o |-> app_rd_addr_o != app_wr_addr_o);

  a_q_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_q |-> meta_ready);

  // ===========================================================================
  // Write order and iteration gate
  // ===========================================================================

  a_write_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      app_wr_en_o |-> issued_q.size() != 0 && app_wr_addr_o == head.col);

  a_write_after_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      app_wr_en_o |-> decisions_q >= int'(head.iteration)
                   && decisions_q <= int'(head.iteration) + 1);

  a_no_write_past_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      app_wr_en_o && stop_seen_q |-> int'(head.iteration) < decisions_q);

  // ===========================================================================
  // Stop and idle
  // ===========================================================================

  a_no_read_in_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_q |-> !app_rd_en_o);

  a_stop_ends_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_seen_q |-> stop_age_q < StopBound);

  a_done_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> !busy_o);

  a_idle_ports :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_o |-> !app_rd_en_o && !app_wr_en_o);

  a_idle_scoreboard :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !busy_o |-> pending_q == '0 && !meta_valid && q_wr_ptr_q == q_rd_ptr_q);

  a_idle_pipeline :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !busy_o |-> !s1_valid_q && !s2_valid_q && !w1_valid_q && !w2_valid_q && !w3_valid_q
               && !stop_q && !continue_q);

  a_idle_records :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !busy_o |-> slot_dirty_q == '0 && slot_done_q == '0 && alloc_q == FinalSlots'(1)
               && wb_slot_q == FinalSlots'(1) && store_slot_q == FinalSlots'(1)
               && release_slot_q == FinalSlots'(1));

  // ===========================================================================
  // Finalized records
  // ===========================================================================

  for (genvar slot = 0; slot < FinalSlots; slot++) begin : g_slot
    a_final_slot_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        finalize && alloc_q[slot] |-> !slot_held_q[slot] || slot_free_now[slot]);

    a_store_own_layer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        store && store_slot_q[slot] |-> slot_held_q[slot] && !slot_stored_q[slot]
                                      && store_layer == slot_layer_q[slot]);

    a_write_back_own_layer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        w1_valid_q && w1_slot_q[slot] |-> slot_held_q[slot] && !slot_read_q[slot]
                                        && w1_q.layer == slot_layer_q[slot]
                                        && w1_q.iteration == slot_iteration_q[slot]);

    a_read_stored_record :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rec_read && slot_held_q[slot] && !slot_stored_q[slot]
        |-> slot_layer_q[slot] != seq_edge.layer);
  end

endmodule

bind mzd_ldpc_core mzd_ldpc_core_sva u_core_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .start_i       (start_i),
    .busy_o        (busy_o),
    .done_o        (done_o),
    .app_rd_en_o   (app_rd_en_o),
    .app_rd_addr_o (app_rd_addr_o),
    .app_wr_en_o   (app_wr_en_o),
    .app_wr_addr_o (app_wr_addr_o),
    .seq_edge      (seq_edge),
    .stop_q        (stop_q),
    .continue_q    (continue_q),
    .rec_read      (rec_read),
    .store         (store),
    .store_layer   (store_layer),
    .s1_valid_q    (s1_valid_q),
    .s2_valid_q    (s2_valid_q),
    .s2_q          (s2_q),
    .w1_valid_q    (w1_valid_q),
    .w1_q          (w1_q),
    .w2_valid_q    (w2_valid_q),
    .w3_valid_q    (w3_valid_q),
    .alloc_q       (alloc_q),
    .w1_slot_q     (w1_slot_q),
    .store_slot_q  (store_slot_q),
    .wb_slot_q     (wb_slot_q),
    .release_slot_q(release_slot_q),
    .slot_dirty_q  (slot_dirty_q),
    .slot_done_q   (slot_done_q),
    .pending_q     (pending_q),
    .meta_valid    (meta_valid),
    .meta_ready    (meta_ready),
    .q_wr_ptr_q    (q_wr_ptr_q),
    .q_rd_ptr_q    (q_rd_ptr_q)
);
