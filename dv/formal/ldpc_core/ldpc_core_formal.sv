// =============================================================================
// ldpc_core_formal.sv : proof harness for mzd_ldpc_core control
// =============================================================================

module ldpc_core_formal
  import mzd_ldpc_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        start_i,
    input mzd_ldpc_desc_t              desc_i,
    input logic           [4*AppW-1:0] app_rd_data_i
);

  localparam mzd_ldpc_cfg_t Cfg = '{zmax: 4};
  localparam int unsigned ZMax = Cfg.zmax;
  localparam int unsigned StopBound = 5;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic            busy;
  logic            done;
  logic            app_rd_en;
  logic [ColW-1:0] app_rd_addr;
  logic            app_wr_en;
  logic [ColW-1:0] app_wr_addr;

  mzd_ldpc_core #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .desc_i       (desc_i),
      .busy_o       (busy),
      .done_o       (done),
      .iterations_o (),
      .parity_o     (),
      .app_rd_en_o  (app_rd_en),
      .app_rd_addr_o(app_rd_addr),
      .app_rd_data_i(app_rd_data_i),
      .app_wr_en_o  (app_wr_en),
      .app_wr_addr_o(app_wr_addr),
      .app_wr_data_o()
  );

  // ===========================================================================
  // Reset and free constants
  // ===========================================================================

  logic live;

  formal_live u_live (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .live_o(live)
  );

  // no reset, so the solver picks the tracked column
  logic [ColW-1:0] tracked_col_q;

  always_ff @(posedge clk_i) begin
    tracked_col_q <= tracked_col_q;
  end

  // ===========================================================================
  // Input assumptions
  // ===========================================================================

  // a block starts on an idle core with a descriptor that passed its checks
  always_comb begin
    assume (tracked_col_q < ColW'(Bg1Cols));
    if (live && start_i) begin
      assume (!busy);
      assume (desc_i.z >= ZW'(2) && desc_i.z <= ZW'(ZMax));
      assume (desc_i.layers >= LayerW'(LayersFloor) && desc_i.layers <= LayerW'(Bg1Rows));
      assume (desc_i.iterations != '0 && desc_i.iterations <= IterW'(IterLimit));
`ifdef LDPC_FORMAL_SHORT_LAYERS
      assume (desc_i.layers == LayerW'(LayersFloor));
`endif
    end
  end

  // ===========================================================================
  // Internal events
  // ===========================================================================

  mzd_ldpc_edge_t       issue_edge;
  logic                 decision;
  logic                 stopping;
  logic                 finalize;
  logic           [1:0] final_slot;
  logic                 wb_read;
  logic           [1:0] wb_slot;
  logic                 store;
  logic           [1:0] store_slot;

  assign issue_edge = u_dut.seq_edge;
  assign decision   = u_dut.w1_valid_q && u_dut.w1_q.iter_last;
  assign stopping   = u_dut.stop_q;
  assign finalize   = u_dut.s2_valid_q && u_dut.s2_q.last;
  assign final_slot = u_dut.alloc_q;
  assign wb_read    = u_dut.w1_valid_q;
  assign wb_slot    = u_dut.w1_slot_q;
  assign store      = u_dut.store;
  assign store_slot = u_dut.store_slot_q;

  // ===========================================================================
  // Block counts
  // ===========================================================================

  logic             block_start;
  logic [IterW-1:0] decisions_q;
  logic             stop_seen_q;
  logic [      2:0] stop_age_q;
  logic             tracked_pending_q;

  assign block_start = start_i && !busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decisions_q       <= '0;
      stop_seen_q       <= 1'b0;
      stop_age_q        <= '0;
      tracked_pending_q <= 1'b0;
    end else if (block_start) begin
      decisions_q       <= '0;
      stop_seen_q       <= 1'b0;
      stop_age_q        <= '0;
      tracked_pending_q <= 1'b0;
    end else begin
      if (decision) decisions_q <= decisions_q + 1'b1;
      if (stopping) stop_seen_q <= 1'b1;
      if (stop_seen_q && busy) stop_age_q <= stop_age_q + 1'b1;
      if (app_rd_en && app_rd_addr == tracked_col_q) begin
        tracked_pending_q <= 1'b1;
      end else if (app_wr_en && app_wr_addr == tracked_col_q) begin
        tracked_pending_q <= 1'b0;
      end
      if (!busy) tracked_pending_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Iteration of each write
  // ===========================================================================

  logic [IterW-1:0] w2_iteration_q;
  logic [IterW-1:0] written_iteration;

  always_ff @(posedge clk_i) begin
    if (u_dut.w1_valid_q) w2_iteration_q <= u_dut.w1_q.iteration;
    if (u_dut.w2_valid_q) written_iteration <= w2_iteration_q;
  end

  // ===========================================================================
  // Finalized record slots
  // ===========================================================================

  logic [       1:0] slot_held_q;
  logic [       1:0] slot_free_now;
  logic [       1:0] slot_stored_q;
  logic [       1:0] slot_read_q;
  logic [LayerW-1:0] slot_layer_q    [2];
  logic [ IterW-1:0] slot_iteration_q[2];

  // The record registers are written at the clock edge, so a slot can take a
  // new record in the cycle of its last read.
  for (genvar slot = 0; slot < 2; slot++) begin : g_slot_free
    assign slot_free_now[slot] = (slot_stored_q[slot] || (store && store_slot[slot]))
        && (slot_read_q[slot] || (wb_read && u_dut.w1_q.last && wb_slot[slot]));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_held_q   <= '0;
      slot_stored_q <= '0;
      slot_read_q   <= '0;
    end else if (!busy) begin
      slot_held_q   <= '0;
      slot_stored_q <= '0;
      slot_read_q   <= '0;
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        if (finalize && final_slot[slot]) begin
          slot_held_q[slot]      <= 1'b1;
          slot_stored_q[slot]    <= 1'b0;
          slot_read_q[slot]      <= 1'b0;
          slot_layer_q[slot]     <= u_dut.s2_q.layer;
          slot_iteration_q[slot] <= u_dut.s2_q.iteration;
        end else if (slot_held_q[slot]) begin
          if (store && store_slot[slot]) slot_stored_q[slot] <= 1'b1;
          if (wb_read && u_dut.w1_q.last && wb_slot[slot]) slot_read_q[slot] <= 1'b1;
          if (slot_free_now[slot]) slot_held_q[slot] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (live) begin
      // scoreboard: a column is read again only after its write
      if (app_rd_en && app_rd_addr == tracked_col_q) assert (!tracked_pending_q);
      if (app_wr_en && app_wr_addr == tracked_col_q) assert (tracked_pending_q);
      assert (!(app_rd_en && app_wr_en && app_rd_addr == app_wr_addr));

      // write-back of iteration i+1 only after a continue on iteration i
      if (u_dut.wb_pop) begin
        assert (u_dut.meta_head.iteration <= decisions_q);
        assert (u_dut.meta_head.iteration + 1'b1 >= decisions_q);
        assert (!stop_seen_q);
      end
      if (app_wr_en) begin
        assert (written_iteration <= decisions_q);
        if (stop_seen_q) assert (written_iteration < decisions_q);
      end
      if (u_dut.s2_valid_q) assert (u_dut.meta_ready);

      // a stop ends the block within StopBound cycles and reads nothing more
      if (stopping) assert (!app_rd_en);
      if (stop_seen_q) assert (stop_age_q < 3'(StopBound));
      if (done) assert (!busy);

      // an idle core holds nothing of the block
      if (!busy) begin
        assert (!app_rd_en && !app_wr_en);
        assert (u_dut.pending_q == '0);
        assert (u_dut.reserved_q == '0);
        assert (u_dut.open_q == '0);
        assert (!u_dut.meta_valid);
        assert (u_dut.q_wr_ptr_q == u_dut.q_rd_ptr_q);
        assert (!u_dut.s1_valid_q && !u_dut.s2_valid_q);
        assert (!u_dut.w1_valid_q && !u_dut.w2_valid_q && !u_dut.w3_valid_q);
        assert (u_dut.slot_held_q == '0);
        assert (u_dut.slot_dirty_q == '0 && u_dut.slot_done_q == '0);
        assert (u_dut.final_q == '0);
        assert (u_dut.alloc_q == 2'b01 && u_dut.wb_slot_q == 2'b01);
        assert (u_dut.store_slot_q == 2'b01 && u_dut.release_slot_q == 2'b01);
        assert (!u_dut.stop_q && !u_dut.continue_q);
      end

      // a finalized record stays until it is stored and its write-back read it
      for (int slot = 0; slot < 2; slot++) begin
        if (finalize && final_slot[slot]) begin
          assert (!slot_held_q[slot] || slot_free_now[slot]);
        end
        if (store && store_slot[slot]) begin
          assert (slot_held_q[slot] && !slot_stored_q[slot]);
          assert (u_dut.store_layer == slot_layer_q[slot]);
        end
        if (wb_read && wb_slot[slot]) begin
          assert (slot_held_q[slot] && !slot_read_q[slot]);
          assert (u_dut.w1_q.layer == slot_layer_q[slot]);
          assert (u_dut.w1_q.iteration == slot_iteration_q[slot]);
        end
        if (u_dut.rec_read && slot_held_q[slot] && !slot_stored_q[slot]) begin
          assert (slot_layer_q[slot] != issue_edge.layer);
        end
      end
    end
  end

  // ===========================================================================
  // Cover
  // ===========================================================================

  always_comb begin
    if (live) begin
      cover (app_wr_en && written_iteration == IterW'(1));
      cover (done && decisions_q == IterW'(1));
      cover (finalize && final_slot[0] && u_dut.s2_q.layer == LayerW'(2));
    end
  end

endmodule
