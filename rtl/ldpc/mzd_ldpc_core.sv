// =============================================================================
// mzd_ldpc_core.sv : layered offset min-sum decoding of one bank
// =============================================================================

module mzd_ldpc_core
  import mzd_ldpc_pkg::*;
#(
    parameter  mzd_ldpc_cfg_t Cfg      = LdpcCfgDefault,
    localparam int unsigned   ZMax     = Cfg.zmax,
    localparam int unsigned   AppWordW = ZMax * AppW
) (
    input logic clk_i,
    input logic rst_ni,

    // block
    input  logic                       start_i,
    // verilator lint_off UNUSEDSIGNAL
    // rate recovery and output fields are not used here
    input  mzd_ldpc_desc_t             desc_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                       busy_o,
    output logic                       done_o,
    output logic           [IterW-1:0] iterations_o,
    output logic                       parity_o,

    // APP words of the owned bank
    output logic                app_rd_en_o,
    output logic [    ColW-1:0] app_rd_addr_o,
    input  logic [AppWordW-1:0] app_rd_data_i,
    output logic                app_wr_en_o,
    output logic [    ColW-1:0] app_wr_addr_o,
    output logic [AppWordW-1:0] app_wr_data_o
);

  localparam int unsigned Cols = Bg1Cols;
  localparam int unsigned QWordW = ZMax * (AppW + 1);
  localparam int unsigned RecWordW = ZMax * RecW;
  localparam int unsigned RecAddrW = $clog2(RecDepth);
  localparam int unsigned QCountW = $clog2(QDepth + 1);
  localparam int unsigned OpenW = $clog2(LayersOpen + 1);
  localparam int unsigned ShiftW = $clog2(ZMax + 1);

  typedef enum logic [1:0] {
    StIdle,
    StRun,
    StFlush
  } state_e;

  typedef logic [ZMax-1:0][AppW-1:0] app_word_t;

  state_e                          state_q;
  logic           [        ZW-1:0] z_q;
  logic           [   OffsetW-1:0] offset_q;
  logic                            early_term_q;
  logic           [     IterW-1:0] iterations_q;
  logic           [      ZMax-1:0] lane_on_q;

  // sequencer
  logic                            seq_valid;
  mzd_ldpc_edge_t                  seq_edge;
  logic                            seq_stop;

  // issue and scoreboard
  logic           [      Cols-1:0] pending_q;
  logic           [   QCountW-1:0] reserved_q;
  logic           [     OpenW-1:0] open_q;
  logic                            issue;
  logic                            open_layer;
  logic           [FinalSlots-1:0] slot_freeing;
  logic                            slot_wait;
  logic                            rec_read;

  // read pipeline
  logic                            s1_valid_q;
  mzd_ldpc_edge_t                  s1_q;
  logic                            s2_valid_q;
  mzd_ldpc_edge_t                  s2_q;
  app_word_t                       s1_shifted;
  app_word_t                       s2_app_q;
  app_word_t                       s2_q_word;
  logic           [      ZMax-1:0] s2_parity;
  logic           [      ZMax-1:0] s2_hard;

  // finalized records
  logic           [FinalSlots-1:0] alloc_q;
  logic           [FinalSlots-1:0] wb_slot_q;
  logic           [FinalSlots-1:0] store_slot_q;
  logic           [FinalSlots-1:0] release_slot_q;
  logic           [FinalSlots-1:0] slot_held_q;
  logic           [FinalSlots-1:0] slot_dirty_q;
  logic           [FinalSlots-1:0] slot_done_q;
  logic           [FinalSlots-1:0] slot_parity_q;
  logic           [    LayerW-1:0] slot_layer_q     [FinalSlots];
  logic           [     OpenW-1:0] final_q;
  logic                            finalize;
  logic                            layer_even;
  logic                            wb_last;
  logic                            store;
  logic           [    LayerW-1:0] store_layer;
  logic                            release_slot;

  // record RAM
  logic           [  RecWordW-1:0] rec_rdata;
  logic           [  RecWordW-1:0] rec_wdata;
  logic           [  RecAddrW-1:0] rec_addr;

  // Q FIFO
  logic           [     QPtrW-1:0] q_wr_ptr_q;
  logic           [     QPtrW-1:0] q_rd_ptr_q;
  logic           [    QWordW-1:0] q_wdata;
  logic           [    QWordW-1:0] q_rdata;
  logic                            meta_valid;
  mzd_ldpc_edge_t                  meta_head;
  logic                            meta_ready;

  // write-back pipeline
  logic                            wb_pop;
  logic                            next_iteration;
  logic                            continue_q;
  logic                            stop_q;
  logic                            w1_valid_q;
  mzd_ldpc_edge_t                  w1_q;
  logic           [FinalSlots-1:0] w1_slot_q;
  app_word_t                       w1_q_word;
  logic           [      ZMax-1:0] w1_hard;
  app_word_t                       w1_app;
  logic           [      ZMax-1:0] w1_changed;
  logic                            w1_clean;
  logic                            clean_q;
  logic                            w2_valid_q;
  logic           [      ColW-1:0] w2_col_q;
  logic           [        ZW-1:0] w2_inverse_q;
  app_word_t                       w2_app_q;
  app_word_t                       w2_unshifted;
  logic                            w3_valid_q;
  logic           [      ColW-1:0] w3_col_q;
  app_word_t                       w3_app_q;

  logic                            drained;
  logic                            done_q;
  logic           [     IterW-1:0] iterations_run_q;
  logic                            parity_q;

  // ===========================================================================
  // Block state
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StIdle;
      z_q          <= '0;
      offset_q     <= '0;
      early_term_q <= 1'b0;
      iterations_q <= '0;
      lane_on_q    <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q      <= StRun;
            z_q          <= desc_i.z;
            offset_q     <= desc_i.offset;
            early_term_q <= desc_i.early_term;
            iterations_q <= desc_i.iterations;
            for (int lane = 0; lane < ZMax; lane++) begin
              lane_on_q[lane] <= (ZW'(lane) < desc_i.z);
            end
          end
        end
        StRun: begin
          if (stop_q) state_q <= StFlush;
        end
        StFlush: begin
          if (drained) state_q <= StIdle;
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  assign drained = (state_q == StFlush) && !s1_valid_q && !s2_valid_q && !w1_valid_q
                   && !w2_valid_q && !w3_valid_q;

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  assign seq_stop = stop_q;

  mzd_ldpc_seq u_seq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i && state_q == StIdle),
      .stop_i      (seq_stop),
      .bg2_i       (desc_i.bg2),
      .z_i         (desc_i.z),
      .set_i       (desc_i.set),
      .layers_i    (desc_i.layers),
      .iterations_i(desc_i.iterations),
      .edge_valid_o(seq_valid),
      .edge_o      (seq_edge),
      .edge_ready_i(issue)
  );

  // ===========================================================================
  // Issue: scoreboard, Q space, open layers and record slots
  // ===========================================================================
  // A last edge waits until the slot that its record will take is released,
  // because a short layer can otherwise finalize over a record still read.
  // The layer finalizes two cycles later, so a slot certain to be released by
  // then counts as free. The store is certain unless this edge starts a layer,
  // whose record read takes the RAM.
  assign open_layer = seq_edge.first;
  assign slot_freeing = release_slot_q & (~slot_dirty_q | (open_layer ? '0 : store_slot_q))
                        & (slot_done_q | (wb_last ? w1_slot_q : '0));
  assign slot_wait = seq_edge.last && (|(alloc_q & slot_held_q & ~slot_freeing)
                                       || (s1_valid_q && s1_q.last) || finalize);
  assign issue = (state_q == StRun) && !stop_q && seq_valid && !pending_q[seq_edge.col]
                 && (reserved_q < QCountW'(QDepth))
                 && (!open_layer || open_q < OpenW'(LayersOpen)) && !slot_wait;
  assign rec_read = issue && seq_edge.first && (seq_edge.iteration != '0);

  assign app_rd_en_o = issue;
  assign app_rd_addr_o = seq_edge.col;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q  <= '0;
      reserved_q <= '0;
      open_q     <= '0;
    end else if (drained) begin
      pending_q  <= '0;
      reserved_q <= '0;
      open_q     <= '0;
    end else begin
      for (int col = 0; col < Cols; col++) begin
        if (issue && seq_edge.col == ColW'(col)) begin
          pending_q[col] <= 1'b1;
        end else if (w3_valid_q && w3_col_q == ColW'(col)) begin
          pending_q[col] <= 1'b0;
        end
      end
      reserved_q <= reserved_q + QCountW'(issue) - QCountW'(wb_pop);
      open_q     <= open_q + OpenW'(issue && open_layer) - OpenW'(release_slot);
    end
  end

  // ===========================================================================
  // Read pipeline: APP word, forward shift, Q and minima
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) s1_q <= seq_edge;
    if (s1_valid_q) begin
      s2_q     <= s1_q;
      s2_app_q <= s1_shifted;
    end
  end

  mzd_ldpc_rotate #(
      .Lanes(ZMax),
      .LaneW(AppW)
  ) u_forward (
      .z_i    (ShiftW'(z_q)),
      .shift_i(s1_valid_q ? ShiftW'(s1_q.shift) : '0),
      .data_i (app_rd_data_i),
      .data_o (s1_shifted)
  );

  // ===========================================================================
  // Lanes
  // ===========================================================================
  for (genvar lane = 0; lane < ZMax; lane++) begin : g_lane
    mzd_ldpc_rec_t old_rec;
    mzd_ldpc_rec_t store_rec;

    assign old_rec = rec_rdata[lane*RecW+:RecW];
    assign rec_wdata[lane*RecW+:RecW] = store_rec;
    assign s2_hard[lane] = s2_app_q[lane][AppW-1];
    assign w1_q_word[lane] = q_rdata[lane*(AppW+1)+:AppW];
    assign w1_hard[lane] = q_rdata[lane*(AppW+1)+AppW];
    assign q_wdata[lane*(AppW+1)+:AppW+1] = {s2_hard[lane], s2_q_word[lane]};

    mzd_ldpc_cnu u_cnu (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .offset_i    (offset_q),
        .old_load_i  (s1_valid_q && s1_q.first && s1_q.iteration != '0),
        .old_rec_i   (old_rec),
        .rd_valid_i  (s2_valid_q),
        .rd_first_i  (s2_q.first),
        .rd_last_i   (s2_q.last),
        .rd_iter0_i  (s2_q.iteration == '0),
        .rd_pos_i    (s2_q.pos),
        .rd_slot_i   (alloc_q),
        .app_i       (s2_app_q[lane]),
        .q_o         (s2_q_word[lane]),
        .parity_o    (s2_parity[lane]),
        .wr_slot_i   (w1_slot_q),
        .wr_pos_i    (w1_q.pos),
        .q_i         (w1_q_word[lane]),
        .hard_read_i (w1_hard[lane]),
        .app_o       (w1_app[lane]),
        .changed_o   (w1_changed[lane]),
        .store_slot_i(store_slot_q),
        .store_rec_o (store_rec)
    );
  end

  // ===========================================================================
  // Finalized records and the record RAM
  // ===========================================================================
  // A record is stored in the first cycle that no layer start reads the RAM.
  // Its slot is released once it is stored and its write-back has passed.
  function automatic logic [FinalSlots-1:0] rotate(logic [FinalSlots-1:0] slots);
    return {slots[FinalSlots-2:0], slots[FinalSlots-1]};
  endfunction

  assign finalize = s2_valid_q && s2_q.last;
  assign layer_even = !(|(s2_parity & lane_on_q));
  assign wb_last = w1_valid_q && w1_q.last;
  assign store = !rec_read && |(slot_dirty_q & store_slot_q);
  assign release_slot = |(release_slot_q & slot_done_q & ~slot_dirty_q);

  always_comb begin
    store_layer = slot_layer_q[0];
    for (int slot = 1; slot < FinalSlots; slot++) begin
      if (store_slot_q[slot]) store_layer = slot_layer_q[slot];
    end
  end

  assign rec_addr = rec_read ? RecAddrW'(seq_edge.layer) : RecAddrW'(store_layer);

  mzd_ram_sp #(
      .Depth(RecDepth),
      .Width(RecWordW)
  ) u_records (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rec_read || store),
      .we_i   (store),
      .addr_i (rec_addr),
      .wdata_i(rec_wdata),
      .rdata_o(rec_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q        <= FinalSlots'(1);
      wb_slot_q      <= FinalSlots'(1);
      store_slot_q   <= FinalSlots'(1);
      release_slot_q <= FinalSlots'(1);
      slot_held_q    <= '0;
      slot_dirty_q   <= '0;
      slot_done_q    <= '0;
      slot_parity_q  <= '0;
      final_q        <= '0;
    end else if (drained) begin
      alloc_q        <= FinalSlots'(1);
      wb_slot_q      <= FinalSlots'(1);
      store_slot_q   <= FinalSlots'(1);
      release_slot_q <= FinalSlots'(1);
      slot_held_q    <= '0;
      slot_dirty_q   <= '0;
      slot_done_q    <= '0;
      slot_parity_q  <= '0;
      final_q        <= '0;
    end else begin
      slot_held_q  <= (slot_held_q | (finalize ? alloc_q : '0))
                      & ~(release_slot ? release_slot_q : '0);
      slot_dirty_q <= (slot_dirty_q | (finalize ? alloc_q : '0)) & ~(store ? store_slot_q : '0);
      slot_done_q  <= (slot_done_q | (wb_last ? w1_slot_q : '0))
                      & ~(release_slot ? release_slot_q : '0);
      if (finalize) begin
        alloc_q       <= rotate(alloc_q);
        slot_parity_q <= (slot_parity_q & ~alloc_q) | (layer_even ? alloc_q : '0);
      end
      if (store) store_slot_q <= rotate(store_slot_q);
      if (wb_pop && meta_head.last) wb_slot_q <= rotate(wb_slot_q);
      if (release_slot) release_slot_q <= rotate(release_slot_q);
      final_q <= final_q + OpenW'(finalize) - OpenW'(wb_pop && meta_head.last);
    end
  end

  for (genvar slot = 0; slot < FinalSlots; slot++) begin : g_slot_layer
    always_ff @(posedge clk_i) begin
      if (s2_valid_q && s2_q.last && alloc_q[slot]) slot_layer_q[slot] <= s2_q.layer;
    end
  end

  // ===========================================================================
  // Q FIFO: Q words in a RAM, their edges in flops
  // ===========================================================================
  mzd_ram_1r1w #(
      .Depth(QDepth),
      .Width(QWordW)
  ) u_q_words (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (wb_pop),
      .rd_addr_i(q_rd_ptr_q),
      .rd_data_o(q_rdata),
      .wr_en_i  (s2_valid_q),
      .wr_addr_i(q_wr_ptr_q),
      .wr_data_i(q_wdata)
  );

  mzd_fifo #(
      .data_t(mzd_ldpc_edge_t),
      .Depth (QDepth)
  ) u_q_edges (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (drained),
      .in_valid_i (s2_valid_q),
      .in_data_i  (s2_q),
      .in_ready_o (meta_ready),
      .out_valid_o(meta_valid),
      .out_data_o (meta_head),
      .out_ready_i(wb_pop),
      // verilator lint_off PINCONNECTEMPTY
      // room is reserved at issue
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_wr_ptr_q <= '0;
      q_rd_ptr_q <= '0;
    end else if (drained) begin
      q_wr_ptr_q <= '0;
      q_rd_ptr_q <= '0;
    end else begin
      if (s2_valid_q) q_wr_ptr_q <= q_wr_ptr_q + 1'b1;
      if (wb_pop) q_rd_ptr_q <= q_rd_ptr_q + 1'b1;
    end
  end

  // ===========================================================================
  // Write-back: R_new, APP, inverse shift, write
  // ===========================================================================
  // The first write of an iteration waits for the decision on the previous one.
  assign next_iteration = meta_head.first && meta_head.layer == '0 && meta_head.iteration != '0;
  assign wb_pop = (state_q == StRun) && !stop_q && meta_valid && (final_q != '0)
                  && (!next_iteration || continue_q);

  assign w1_clean = ((w1_q.first && w1_q.layer == '0) ? 1'b1 : clean_q)
                    && !(|(w1_changed & lane_on_q))
                    && (!w1_q.last || |(w1_slot_q & slot_parity_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w1_valid_q       <= 1'b0;
      w2_valid_q       <= 1'b0;
      w3_valid_q       <= 1'b0;
      clean_q          <= 1'b0;
      continue_q       <= 1'b0;
      stop_q           <= 1'b0;
      iterations_run_q <= '0;
      parity_q         <= 1'b0;
      done_q           <= 1'b0;
    end else begin
      w1_valid_q <= wb_pop;
      w2_valid_q <= w1_valid_q;
      w3_valid_q <= w2_valid_q;
      done_q     <= drained;
      if (drained) begin
        stop_q     <= 1'b0;
        continue_q <= 1'b0;
      end else begin
        if (wb_pop && next_iteration) continue_q <= 1'b0;
        if (w1_valid_q) clean_q <= w1_clean;
        if (w1_valid_q && w1_q.iter_last) begin
          iterations_run_q <= w1_q.iteration + 1'b1;
          parity_q         <= w1_clean;
          if ((early_term_q && w1_clean) || (w1_q.iteration + 1'b1 == iterations_q)) begin
            stop_q <= 1'b1;
          end else begin
            continue_q <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_pop) begin
      w1_q      <= meta_head;
      w1_slot_q <= wb_slot_q;
    end
    if (w1_valid_q) begin
      w2_col_q     <= w1_q.col;
      w2_inverse_q <= (w1_q.shift == '0) ? '0 : z_q - w1_q.shift;
      w2_app_q     <= w1_app;
    end
    if (w2_valid_q) begin
      w3_col_q <= w2_col_q;
      w3_app_q <= w2_unshifted;
    end
  end

  mzd_ldpc_rotate #(
      .Lanes(ZMax),
      .LaneW(AppW)
  ) u_inverse (
      .z_i    (ShiftW'(z_q)),
      .shift_i(w2_valid_q ? ShiftW'(w2_inverse_q) : '0),
      .data_i (w2_app_q),
      .data_o (w2_unshifted)
  );

  assign app_wr_en_o   = w3_valid_q;
  assign app_wr_addr_o = w3_col_q;
  assign app_wr_data_o = w3_app_q;

  // ===========================================================================
  // Result
  // ===========================================================================
  assign busy_o        = (state_q != StIdle);
  assign done_o        = done_q;
  assign iterations_o  = iterations_run_q;
  assign parity_o      = parity_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_read_not_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      app_rd_en_o |-> !pending_q[app_rd_addr_o]);

  a_write_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) app_wr_en_o |-> pending_q[app_wr_addr_o]);

  a_no_read_of_written_col :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      app_rd_en_o && app_wr_en_o |-> app_rd_addr_o != app_wr_addr_o);

  a_q_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_q |-> meta_ready);

  a_open_layers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && open_layer |-> open_q < OpenW'(LayersOpen));

  a_slot_free_at_final :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && s2_q.last |-> !(|(alloc_q & (slot_dirty_q | slot_done_q)))
                               && final_q < OpenW'(FinalSlots));

  // a layer start never reads a record still waiting in a slot
  a_record_stored_before_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_read |-> !(slot_dirty_q[0] && slot_layer_q[0] == seq_edge.layer)
                && !(slot_dirty_q[1] && slot_layer_q[1] == seq_edge.layer));

  a_no_write_after_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_q |-> !wb_pop);

  a_idle_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StIdle |-> pending_q == '0 && reserved_q == '0 && !meta_valid);

  a_shifts_below_z :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (s1_valid_q |-> s1_q.shift < z_q) and (w2_valid_q |-> w2_inverse_q < z_q));

  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o);
`endif

endmodule
