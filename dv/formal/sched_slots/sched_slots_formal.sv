// =============================================================================
// sched_slots_formal.sv : proof harness for mzd_sched_slots
// =============================================================================

module sched_slots_formal
  import mzd_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input mzd_cell_state_e [         1:0] cell_state_i,
    input logic            [         1:0] cell_reset_i,
    input logic                           slot_take_valid_i,
    input logic            [   CellW-1:0] slot_take_cell_i,
    input logic                           slot_count_valid_i,
    input logic            [   CellW-1:0] slot_count_cell_i,
    input logic            [TileVecW-1:0] slot_count_i,
    input logic                           ctx_done_valid_i,
    input logic            [   CellW-1:0] ctx_done_cell_i,
    input mzd_tile_meta_t                 ctx_done_meta_i,
    input logic                           use_valid_i,
    input logic            [   CellW-1:0] use_cell_i,
    input logic                           use_last_i,
    input logic                           stream_end_valid_i,
    input logic            [   CellW-1:0] stream_end_cell_i,
    input logic            [CtxSlotW-1:0] stream_end_slot_i
);

  localparam mzd_cfg_t Cfg = '{num_cells: 2, nr_max: 4, k_max: 4, num_engines: 1};
  localparam int unsigned NumCells = 2;
  localparam int unsigned TileNoW = 4;
  localparam int unsigned ReadyVecW = $clog2(CtxSlots * TileVecMax + 1);

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic           [NumCells-1:0]                slot_free;
  logic           [NumCells-1:0][ CtxSlotW-1:0] fill_slot;
  logic           [NumCells-1:0]                fill_live;
  logic           [NumCells-1:0]                cur_ready;
  logic           [NumCells-1:0][ CtxSlotW-1:0] cur_slot;
  mzd_tile_meta_t [NumCells-1:0]                cur_meta;
  logic           [NumCells-1:0][ CtxSlots-1:0] slot_live;
  logic           [NumCells-1:0][   CtxSlotW:0] tiles_ready;
  logic           [NumCells-1:0][ReadyVecW-1:0] vectors_ready;
  logic           [NumCells-1:0][   CtxSlotW:0] tiles_reserved;
  logic           [NumCells-1:0][ReadyVecW-1:0] vectors_reserved;

  mzd_sched_slots #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cell_state_i      (cell_state_i),
      .cell_reset_i      (cell_reset_i),
      .slot_free_o       (slot_free),
      .slot_take_valid_i (slot_take_valid_i),
      .slot_take_cell_i  (slot_take_cell_i),
      .slot_count_valid_i(slot_count_valid_i),
      .slot_count_cell_i (slot_count_cell_i),
      .slot_count_i      (slot_count_i),
      .ctx_done_valid_i  (ctx_done_valid_i),
      .ctx_done_cell_i   (ctx_done_cell_i),
      .ctx_done_meta_i   (ctx_done_meta_i),
      .fill_slot_o       (fill_slot),
      .fill_live_o       (fill_live),
      .use_valid_i       (use_valid_i),
      .use_cell_i        (use_cell_i),
      .use_last_i        (use_last_i),
      .cur_ready_o       (cur_ready),
      .cur_slot_o        (cur_slot),
      .cur_meta_o        (cur_meta),
      .stream_end_valid_i(stream_end_valid_i),
      .stream_end_cell_i (stream_end_cell_i),
      .stream_end_slot_i (stream_end_slot_i),
      .slot_live_o       (slot_live),
      .tiles_ready_o     (tiles_ready),
      .vectors_ready_o   (vectors_ready),
      .tiles_reserved_o  (tiles_reserved),
      .vectors_reserved_o(vectors_reserved)
  );

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic live;

  formal_live u_live (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .live_o(live)
  );

  // ===========================================================================
  // Tiles and jobs per cell
  // ===========================================================================

  logic [NumCells-1:0]                    take;
  logic [NumCells-1:0]                    count;
  logic [NumCells-1:0]                    done;
  logic [NumCells-1:0]                    owed;
  logic [NumCells-1:0]                    keep;
  logic [NumCells-1:0]                    dispatch;
  logic [NumCells-1:0][         2:0]      reserved_q;
  logic [NumCells-1:0][ TileNoW-1:0]      fill_tile_q;
  logic [NumCells-1:0][ TileNoW-1:0]      use_tile_q;
  logic [NumCells-1:0][CtxSlots-1:0][3:0] inflight_q;
  logic [NumCells-1:0][CtxSlots-1:0]      streamed_q;

  formal_prep_model #(
      .NumCells(NumCells),
      .TileNoW (TileNoW)
  ) u_prep (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cell_state_i      (cell_state_i),
      .restart_i         (cell_reset_i),
      .slot_take_valid_i (slot_take_valid_i),
      .slot_take_cell_i  (slot_take_cell_i),
      .slot_count_valid_i(slot_count_valid_i),
      .slot_count_cell_i (slot_count_cell_i),
      .ctx_done_valid_i  (ctx_done_valid_i),
      .ctx_done_cell_i   (ctx_done_cell_i),
      .take_o            (take),
      .count_o           (count),
      .done_o            (done),
      .keep_o            (keep),
      .reserved_o        (reserved_q),
      .fill_tile_o       (fill_tile_q),
      .owed_o            (owed),
      .age_o             (),
      .due_o             ()
  );

  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      dispatch[c] = use_valid_i && use_cell_i == CellW'(c);
    end
  end

  // tiles dispatched and streams of each slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_tile_q <= '0;
      inflight_q <= '0;
      streamed_q <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (cell_reset_i[c]) begin
          use_tile_q[c] <= '0;
          inflight_q[c] <= '0;
          streamed_q[c] <= '0;
        end else begin
          if (dispatch[c] && use_last_i) begin
            use_tile_q[c] <= use_tile_q[c] + 1'b1;
          end
          for (int s = 0; s < CtxSlots; s++) begin
            inflight_q[c][s] <= inflight_q[c][s]
                + 4'(dispatch[c] && cur_slot[c] == CtxSlotW'(s))
                - 4'(stream_end_valid_i && stream_end_cell_i == CellW'(c)
                     && stream_end_slot_i == CtxSlotW'(s));
            if (stream_end_valid_i && stream_end_cell_i == CellW'(c)
                && stream_end_slot_i == CtxSlotW'(s)) begin
              streamed_q[c][s] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Header counts of the slots in prep
  // ===========================================================================

  // A slot is held from the take of a tile into it until that tile finishes in
  // a cell that keeps it. Its count is known once prep has reported it.
  logic [NumCells-1:0][ TileNoW-1:0]               take_tile_q;
  logic [NumCells-1:0][CtxSlots-1:0]               held_q;
  logic [NumCells-1:0][CtxSlots-1:0]               known_q;
  logic [NumCells-1:0][CtxSlots-1:0][TileVecW-1:0] count_q;
  logic [NumCells-1:0][CtxSlotW-1:0]               newest;

  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      newest[c] = take_tile_q[c][1:0] - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_tile_q <= '0;
      held_q      <= '0;
      known_q     <= '0;
      count_q     <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (cell_reset_i[c]) begin
          take_tile_q[c] <= '0;
          held_q[c]      <= '0;
          known_q[c]     <= '0;
        end else begin
          if (done[c] && keep[c]) begin
            held_q[c][fill_tile_q[c][1:0]] <= 1'b0;
          end
          if (count[c]) begin
            count_q[c][newest[c]] <= slot_count_i;
            known_q[c][newest[c]] <= 1'b1;
          end
          if (take[c]) begin
            held_q[c][take_tile_q[c][1:0]]  <= 1'b1;
            known_q[c][take_tile_q[c][1:0]] <= 1'b0;
            take_tile_q[c]                  <= take_tile_q[c] + 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Input assumptions
  // ===========================================================================

  always_comb begin
    // prep takes a free slot and finishes only reserved ones, in order
    if (slot_take_valid_i) begin
      assume (slot_take_cell_i < CellW'(NumCells));
      assume (slot_free[slot_take_cell_i[0]]);
    end
    if (ctx_done_valid_i) begin
      assume (ctx_done_cell_i < CellW'(NumCells));
      assume (reserved_q[ctx_done_cell_i[0]] != '0);
      assume (ctx_done_meta_i.hdr.tag == TagW'({ctx_done_cell_i, fill_tile_q[ctx_done_cell_i[0]]}));
    end

    // Prep reports the count of a tile it has taken when it reads the header,
    // after the take and before it takes the next tile of the cell or
    // finishes this one.
    if (slot_count_valid_i) begin
      assume (slot_count_cell_i < CellW'(NumCells));
      assume (owed[slot_count_cell_i[0]]);
      assume (slot_count_i != '0 && slot_count_i <= TileVecW'(TileVecMax));
    end
    for (int c = 0; c < NumCells; c++) begin
      if (owed[c]) begin
        assume (!take[c]);
        assume (!(done[c] && reserved_q[c] == 3'd1));
      end
    end

    // dispatch uses the current tile of an ACTIVE cell, and a stream ends only
    // for a job dispatched from that slot
    if (use_valid_i) begin
      assume (use_cell_i < CellW'(NumCells));
      assume (cur_ready[use_cell_i[0]]);
      assume (cell_state_i[use_cell_i[0]] == CellActive);
    end
    if (stream_end_valid_i) begin
      assume (stream_end_cell_i < CellW'(NumCells));
      assume (inflight_q[stream_end_cell_i[0]][stream_end_slot_i] != '0);
    end

    // a cell restarts out of DISABLED or FLUSHING, with no prep work and no
    // stream of its jobs left
    for (int c = 0; c < NumCells; c++) begin
      if (cell_reset_i[c]) begin
        assume (!keep[c] && cell_state_i[c] != CellActive);
        assume (reserved_q[c] == '0 && !take[c] && !done[c] && !dispatch[c]);
        assume (inflight_q[c] == '0);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  localparam logic [1:0] StateFree = 2'd0;
  localparam logic [1:0] StateReserved = 2'd1;
  localparam logic [1:0] StateReady = 2'd2;

  logic [NumCells-1:0][   CtxSlotW:0] expect_tiles;
  logic [NumCells-1:0][ReadyVecW-1:0] expect_vectors;

  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      expect_tiles[c]   = '0;
      expect_vectors[c] = '0;
      for (int s = 0; s < CtxSlots; s++) begin
        if (held_q[c][s]) begin
          expect_tiles[c] = expect_tiles[c] + 1'b1;
          if (known_q[c][s]) begin
            expect_vectors[c] = expect_vectors[c] + ReadyVecW'(count_q[c][s]);
          end
        end
      end
    end
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_cell_check
    always_comb begin
      // prep fills slot n mod 4 with tile n, never one with a job in flight or
      // one whose tile still has jobs to dispatch
      if (live && reserved_q[c] != '0) begin
        a_fill_slot : assert (fill_live[c] && fill_slot[c] == fill_tile_q[c][1:0]);
        a_fill_idle : assert (inflight_q[c][fill_slot[c]] == '0);
        a_fill_not_waiting : assert (4'(fill_tile_q[c] - use_tile_q[c]) < 4'd4);
      end

      // dispatch sees the oldest finished tile, in slot n mod 4
      if (live && cur_ready[c]) begin
        a_cur_finished : assert (use_tile_q[c] != fill_tile_q[c]);
        a_cur_slot : assert (cur_slot[c] == use_tile_q[c][1:0]);
        a_cur_tag : assert (cur_meta[c].hdr.tag == TagW'({CellW'(c), use_tile_q[c]}));
        a_ready_vectors : assert (vectors_ready[c] >= ReadyVecW'(cur_meta[c].hdr.count));
      end

      // the counts the turns read: finished tiles with jobs left, the current
      // one first, the tiles in prep and the vectors of those with a count
      if (live) begin
        a_ready_tiles : assert (4'(tiles_ready[c]) == 4'(fill_tile_q[c] - use_tile_q[c]));
        a_ready_first : assert (cur_ready[c] == (tiles_ready[c] != '0));
        a_reserved_tiles :
        assert (tiles_reserved[c] == expect_tiles[c] && 3'(tiles_reserved[c]) >= reserved_q[c]);
        a_reserved_vectors : assert (vectors_reserved[c] == expect_vectors[c]);
      end

      // a count lands in the newest slot, which is still reserved and has
      // no count yet
      if (live && count[c] && cell_state_i[c] == CellActive) begin
        a_count_for_reserved :
        assert (u_dut.state_q[c][u_dut.newest_ptr[c]] == StateReserved
            && !u_dut.known_q[c][u_dut.newest_ptr[c]] && u_dut.newest_ptr[c] == newest[c]);
      end
    end
  end

  // ===========================================================================
  // Invariants for induction
  // ===========================================================================

  // From the current slot on, the ring holds the finished tiles, then the
  // reserved slots, then slots that are free or wait for their last streams.
  // The count model holds exactly the reserved slots, and a cell owed a count
  // has its newest slot reserved without one.
  for (genvar c = 0; c < NumCells; c++) begin : g_cell_invariant
    logic [CtxSlots-1:0][1:0] state;
    logic [         2:0]      reserved_slots;
    logic [         3:0]      ready_tiles;
    logic [CtxSlotW-1:0]      cur_ptr;

    always_comb begin
      reserved_slots = '0;
      for (int s = 0; s < CtxSlots; s++) begin
        state[s] = u_dut.state_q[c][s];
        reserved_slots = reserved_slots + 3'(state[s] == StateReserved);
      end
      ready_tiles = fill_tile_q[c] - use_tile_q[c];
      cur_ptr     = u_dut.cur_ptr_q[c];
    end

    always_comb begin
      if (live) begin
        i_pointers :
        assert (cur_ptr == use_tile_q[c][1:0]
            && u_dut.fill_ptr_q[c] == fill_tile_q[c][1:0]
            && u_dut.take_ptr_q[c] == u_dut.fill_ptr_q[c] + reserved_slots[1:0]);
        i_counts :
        assert (ready_tiles <= 4'd4
            && {1'b0, ready_tiles} + {2'b0, reserved_slots} <= 5'd4
            && reserved_q[c] <= reserved_slots);
        for (int s = 0; s < CtxSlots; s++) begin
          assert (state[s] != 2'd3);
          assert (u_dut.streams_q[c][s] == inflight_q[c][s]);
          if (state[s] != StateReady) begin
            assert (u_dut.streams_q[c][s] == '0 && !u_dut.last_q[c][s]);
          end
          assert ((state[s] == StateReserved) == held_q[c][s]);
          if (held_q[c][s]) begin
            assert (u_dut.known_q[c][s] == known_q[c][s]);
            if (known_q[c][s]) begin
              assert (u_dut.count_q[c][s] == count_q[c][s]);
            end
          end
        end
        i_take_tile : assert (u_dut.take_ptr_q[c] == take_tile_q[c][1:0]);
        if (owed[c]) begin
          i_owed : assert (reserved_q[c] != '0 && held_q[c][newest[c]] && !known_q[c][newest[c]]);
        end
        for (int k = 0; k < CtxSlots; k++) begin
          if (4'(k) < ready_tiles) begin
            assert (state[2'(cur_ptr + 2'(k))] == StateReady
                && !u_dut.last_q[c][2'(cur_ptr + 2'(k))]
                && u_dut.meta_q[c][2'(cur_ptr + 2'(k))].tag
                   == TagW'({CellW'(c), 4'(use_tile_q[c] + 4'(k))}));
          end else if (4'(k) < ready_tiles + 4'(reserved_slots)) begin
            assert (state[2'(cur_ptr+2'(k))] == StateReserved);
          end else begin
            assert (state[2'(cur_ptr + 2'(k))] == StateFree
                || (state[2'(cur_ptr + 2'(k))] == StateReady && u_dut.last_q[c][2'(cur_ptr + 2'(k))]));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  always_comb begin
    if (live) begin
      c_slot_rewritten : cover (done[1] && keep[1] && fill_tile_q[1] == 4'd4 && streamed_q[1][0]);
      c_tile_in_reused_slot : cover (dispatch[0] && use_tile_q[0] == 4'd5);
      c_count_behind_known : cover (count[1] && reserved_q[1] == 3'd2 && vectors_reserved[1] != '0);
    end
  end

endmodule
