// =============================================================================
// mzd_sched_slots_sva.sv : bound checker for mzd_sched_slots
// =============================================================================

module mzd_sched_slots_sva
  import mzd_pkg::*;
#(
    parameter  mzd_pkg::mzd_cfg_t Cfg       = mzd_pkg::MzdCfgDefault,
    localparam int unsigned       NumCells  = Cfg.num_cells,
    localparam int unsigned       CellIdxW  = mzd_cell_idx_w(Cfg.num_cells),
    localparam int unsigned       ReadyVecW = $clog2(CtxSlots * TileVecMax + 1)
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input mzd_cell_state_e [NumCells-1:0]                cell_state_i,
    input logic            [NumCells-1:0]                cell_reset_i,
    input logic                                          slot_take_valid_i,
    input logic            [   CellW-1:0]                slot_take_cell_i,
    input logic                                          slot_count_valid_i,
    input logic            [   CellW-1:0]                slot_count_cell_i,
    input logic            [TileVecW-1:0]                slot_count_i,
    input logic                                          ctx_done_valid_i,
    input logic            [   CellW-1:0]                ctx_done_cell_i,
    input mzd_tile_meta_t                                ctx_done_meta_i,
    input logic            [NumCells-1:0][ CtxSlotW-1:0] fill_slot_o,
    input logic            [NumCells-1:0]                fill_live_o,
    input logic                                          use_valid_i,
    input logic            [   CellW-1:0]                use_cell_i,
    input logic                                          use_last_i,
    input logic            [NumCells-1:0]                cur_ready_o,
    input logic            [NumCells-1:0][ CtxSlotW-1:0] cur_slot_o,
    input mzd_tile_meta_t  [NumCells-1:0]                cur_meta_o,
    input logic                                          stream_end_valid_i,
    input logic            [   CellW-1:0]                stream_end_cell_i,
    input logic            [CtxSlotW-1:0]                stream_end_slot_i,
    input logic            [NumCells-1:0][   CtxSlotW:0] tiles_ready_o,
    input logic            [NumCells-1:0][ReadyVecW-1:0] vectors_ready_o,
    input logic            [NumCells-1:0][   CtxSlotW:0] tiles_reserved_o,
    input logic            [NumCells-1:0][ReadyVecW-1:0] vectors_reserved_o
);

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // prep reservations, finished tiles in order, and per slot the dispatched
  // jobs whose context streams have not ended
  int                  reserved_q [NumCells];
  int                  fill_tile_q[NumCells];
  int                  use_tile_q [NumCells];
  logic [    TagW-1:0] tags_q     [NumCells] [       $];
  int                  inflight_q [NumCells] [CtxSlots];

  // per slot, a tile in prep and the count prep reported for it
  int                  take_tile_q[NumCells];
  logic                held_q     [NumCells] [CtxSlots];
  logic                known_q    [NumCells] [CtxSlots];
  int                  count_q    [NumCells] [CtxSlots];

  logic [NumCells-1:0] keep;

  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      keep[c] = cell_state_i[c] == CellActive || cell_state_i[c] == CellFaulted;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCells; c++) begin
        reserved_q[c]  <= 0;
        fill_tile_q[c] <= 0;
        use_tile_q[c]  <= 0;
        take_tile_q[c] <= 0;
        tags_q[c].delete();
        for (int s = 0; s < CtxSlots; s++) begin
          inflight_q[c][s] <= 0;
          held_q[c][s]     <= 1'b0;
          known_q[c][s]    <= 1'b0;
          count_q[c][s]    <= 0;
        end
      end
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        logic take;
        logic count;
        logic done;
        logic used;
        int   newest;
        take   = slot_take_valid_i && int'(slot_take_cell_i) == c;
        count  = slot_count_valid_i && int'(slot_count_cell_i) == c;
        done   = ctx_done_valid_i && int'(ctx_done_cell_i) == c;
        used   = use_valid_i && int'(use_cell_i) == c;
        newest = (take_tile_q[c] + CtxSlots - 1) % CtxSlots;
        if (cell_reset_i[c]) begin
          reserved_q[c]  <= 0;
          fill_tile_q[c] <= 0;
          use_tile_q[c]  <= 0;
          take_tile_q[c] <= 0;
          tags_q[c].delete();
          for (int s = 0; s < CtxSlots; s++) begin
            inflight_q[c][s] <= 0;
            held_q[c][s]     <= 1'b0;
            known_q[c][s]    <= 1'b0;
          end
        end else begin
          reserved_q[c] <= reserved_q[c] + int'(take) - int'(done);
          if (done && keep[c]) begin
            fill_tile_q[c] <= fill_tile_q[c] + 1;
            tags_q[c].push_back(ctx_done_meta_i.hdr.tag);
            held_q[c][fill_tile_q[c]%CtxSlots] <= 1'b0;
          end
          if (count) begin
            count_q[c][newest] <= int'(slot_count_i);
            known_q[c][newest] <= 1'b1;
          end
          if (take) begin
            held_q[c][take_tile_q[c]%CtxSlots]  <= 1'b1;
            known_q[c][take_tile_q[c]%CtxSlots] <= 1'b0;
            take_tile_q[c]                      <= take_tile_q[c] + 1;
          end
          if (used && use_last_i) begin
            use_tile_q[c] <= use_tile_q[c] + 1;
            if (tags_q[c].size() != 0) begin
              void'(tags_q[c].pop_front());
            end
          end
          for (int s = 0; s < CtxSlots; s++) begin
            inflight_q[c][s] <= inflight_q[c][s]
                + int'(used && int'(cur_slot_o[c]) == s)
                - int'(stream_end_valid_i && int'(stream_end_cell_i) == c
                       && int'(stream_end_slot_i) == s);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Expected values
  // ===========================================================================

  logic [NumCells-1:0] fill_ok;
  logic [NumCells-1:0] fill_idle;
  logic [NumCells-1:0] cur_finished;
  logic [NumCells-1:0] cur_slot_ok;
  logic [NumCells-1:0] cur_tag_ok;
  logic [NumCells-1:0] reset_ok;
  logic [NumCells-1:0] ready_count_ok;
  logic [NumCells-1:0] reserved_count_ok;
  logic                stream_end_ok;

  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      fill_ok[c] = fill_live_o[c] && int'(fill_slot_o[c]) == fill_tile_q[c] % CtxSlots;
      fill_idle[c] = inflight_q[c][int'(fill_slot_o[c])] == 0;
      cur_finished[c] = tags_q[c].size() != 0;
      cur_slot_ok[c] = int'(cur_slot_o[c]) == use_tile_q[c] % CtxSlots;
      cur_tag_ok[c] = tags_q[c].size() != 0 && cur_meta_o[c].hdr.tag == tags_q[c][0];
      ready_count_ok[c] = int'(tiles_ready_o[c]) == tags_q[c].size()
          && (!cur_ready_o[c] || vectors_ready_o[c] >= ReadyVecW'(cur_meta_o[c].hdr.count));
      begin
        int tiles;
        int vectors;
        tiles   = 0;
        vectors = 0;
        for (int s = 0; s < CtxSlots; s++) begin
          if (held_q[c][s]) begin
            tiles++;
            if (known_q[c][s]) vectors += count_q[c][s];
          end
        end
        reserved_count_ok[c] = int'(tiles_reserved_o[c]) == tiles
            && int'(tiles_reserved_o[c]) >= reserved_q[c]
            && int'(vectors_reserved_o[c]) == vectors;
      end
      reset_ok[c] = reserved_q[c] == 0 && !keep[c];
      for (int s = 0; s < CtxSlots; s++) begin
        if (inflight_q[c][s] != 0) begin
          reset_ok[c] = 1'b0;
        end
      end
    end
    stream_end_ok = int'(stream_end_cell_i) < NumCells
        && inflight_q[int'(stream_end_cell_i)][int'(stream_end_slot_i)] != 0;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    a_fill_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) reserved_q[c] != 0 |-> fill_ok[c]);

    a_fill_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) reserved_q[c] != 0 |-> fill_idle[c]);

    a_fill_not_waiting :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        reserved_q[c] != 0 |-> fill_tile_q[c] - use_tile_q[c] < CtxSlots);

    a_cur_finished :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cur_ready_o[c] |-> cur_finished[c]);

    a_cur_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cur_ready_o[c] |-> cur_slot_ok[c]);

    a_cur_tag :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cur_ready_o[c] |-> cur_tag_ok[c]);

    // the finished tiles with jobs left, the current one first
    a_ready_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ready_count_ok[c]);

    a_ready_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cur_ready_o[c] == (tiles_ready_o[c] != '0));

    // the tiles in prep, the vectors of those whose count prep has reported,
    // and whether one has no count yet
    a_reserved_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) reserved_count_ok[c]);

    // neighbours: a cell restarts with no prep work and no stream left
    a_reset_clean :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cell_reset_i[c] |-> reset_ok[c]);
  end

  // neighbours: dispatch from a ready tile of an ACTIVE cell, streams end only
  // for dispatched jobs
  a_use_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      use_valid_i |-> cur_ready_o[use_cell_i[CellIdxW-1:0]]
      && cell_state_i[use_cell_i[CellIdxW-1:0]] == CellActive);

  a_stream_end_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stream_end_valid_i |-> stream_end_ok);

endmodule

bind mzd_sched_slots mzd_sched_slots_sva #(
    .Cfg(Cfg)
) u_slots_sva (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cell_state_i      (cell_state_i),
    .cell_reset_i      (cell_reset_i),
    .slot_take_valid_i (slot_take_valid_i),
    .slot_take_cell_i  (slot_take_cell_i),
    .slot_count_valid_i(slot_count_valid_i),
    .slot_count_cell_i (slot_count_cell_i),
    .slot_count_i      (slot_count_i),
    .ctx_done_valid_i  (ctx_done_valid_i),
    .ctx_done_cell_i   (ctx_done_cell_i),
    .ctx_done_meta_i   (ctx_done_meta_i),
    .fill_slot_o       (fill_slot_o),
    .fill_live_o       (fill_live_o),
    .use_valid_i       (use_valid_i),
    .use_cell_i        (use_cell_i),
    .use_last_i        (use_last_i),
    .cur_ready_o       (cur_ready_o),
    .cur_slot_o        (cur_slot_o),
    .cur_meta_o        (cur_meta_o),
    .stream_end_valid_i(stream_end_valid_i),
    .stream_end_cell_i (stream_end_cell_i),
    .stream_end_slot_i (stream_end_slot_i),
    .tiles_ready_o     (tiles_ready_o),
    .vectors_ready_o   (vectors_ready_o),
    .tiles_reserved_o  (tiles_reserved_o),
    .vectors_reserved_o(vectors_reserved_o)
);
