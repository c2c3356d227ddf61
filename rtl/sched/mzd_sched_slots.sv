// =============================================================================
// mzd_sched_slots.sv : context slot states, ring pointers and tile metas
// =============================================================================

module mzd_sched_slots
  import mzd_pkg::*;
#(
    parameter  mzd_pkg::mzd_cfg_t Cfg        = mzd_pkg::MzdCfgDefault,
    localparam int unsigned       NumCells   = Cfg.num_cells,
    localparam int unsigned       CellIdxW   = mzd_cell_idx_w(Cfg.num_cells),
    localparam int unsigned       StreamCntW = 4,
    localparam int unsigned       ReadyVecW  = $clog2(CtxSlots * TileVecMax + 1)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  mzd_cell_state_e [NumCells-1:0]                cell_state_i,
    input  logic            [NumCells-1:0]                cell_reset_i,
    // prep
    output logic            [NumCells-1:0]                slot_free_o,
    input  logic                                          slot_take_valid_i,
    input  logic            [   CellW-1:0]                slot_take_cell_i,
    input  logic                                          slot_count_valid_i,
    input  logic            [   CellW-1:0]                slot_count_cell_i,
    input  logic            [TileVecW-1:0]                slot_count_i,
    input  logic                                          ctx_done_valid_i,
    input  logic            [   CellW-1:0]                ctx_done_cell_i,
    input  mzd_tile_meta_t                                ctx_done_meta_i,
    output logic            [NumCells-1:0][ CtxSlotW-1:0] fill_slot_o,
    output logic            [NumCells-1:0]                fill_live_o,
    // dispatch
    input  logic                                          use_valid_i,
    input  logic            [   CellW-1:0]                use_cell_i,
    input  logic                                          use_last_i,
    output logic            [NumCells-1:0]                cur_ready_o,
    output logic            [NumCells-1:0][ CtxSlotW-1:0] cur_slot_o,
    output mzd_tile_meta_t  [NumCells-1:0]                cur_meta_o,
    // context streams
    input  logic                                          stream_end_valid_i,
    input  logic            [   CellW-1:0]                stream_end_cell_i,
    input  logic            [CtxSlotW-1:0]                stream_end_slot_i,
    output logic            [NumCells-1:0][ CtxSlots-1:0] slot_live_o,
    output logic            [NumCells-1:0][   CtxSlotW:0] tiles_ready_o,
    output logic            [NumCells-1:0][ReadyVecW-1:0] vectors_ready_o,
    output logic            [NumCells-1:0][   CtxSlotW:0] tiles_reserved_o,
    output logic            [NumCells-1:0][ReadyVecW-1:0] vectors_reserved_o
);

  typedef enum logic [1:0] {
    SlotFree     = 2'd0,
    SlotReserved = 2'd1,
    SlotReady    = 2'd2
  } slot_state_e;

  // fields of word 0 that dispatch needs; the reciprocals travel in the stream
  typedef struct packed {
    logic [NtW-1:0]      nt_m1;
    logic [NrW-1:0]      nr_m1;
    logic [TileVecW-1:0] count;
    logic                priors;
    logic                reuse_order;
    logic [1:0]          prior_beats;
    logic [TagW-1:0]     tag;
    logic [InAddrW-1:0]  vec_offset;
    logic [3:0]          hdr_beats;
    logic [2:0]          vec_beats;
  } slot_meta_t;

  slot_state_e [NumCells-1:0][CtxSlots-1:0]                 state_q;
  logic        [NumCells-1:0][CtxSlots-1:0][StreamCntW-1:0] streams_q;
  logic        [NumCells-1:0][CtxSlots-1:0]                 last_q;
  slot_meta_t  [NumCells-1:0][CtxSlots-1:0]                 meta_q;
  logic        [NumCells-1:0][CtxSlots-1:0][  TileVecW-1:0] count_q;
  logic        [NumCells-1:0][CtxSlots-1:0]                 known_q;
  logic        [NumCells-1:0][CtxSlotW-1:0]                 take_ptr_q;
  logic        [NumCells-1:0][CtxSlotW-1:0]                 fill_ptr_q;
  logic        [NumCells-1:0][CtxSlotW-1:0]                 cur_ptr_q;

  slot_meta_t                                               done_meta;
  logic        [NumCells-1:0][CtxSlotW-1:0]                 newest_ptr;

  for (genvar c = 0; c < NumCells; c++) begin : g_newest
    assign newest_ptr[c] = take_ptr_q[c] - 1'b1;
  end

  // verilator lint_off UNUSEDSIGNAL
  // sigma2 and the reciprocals are read by the engines from word 0
  mzd_tile_meta_t done_meta_full;
  // verilator lint_on UNUSEDSIGNAL

  assign done_meta_full = ctx_done_meta_i;

  always_comb begin
    done_meta.nt_m1       = done_meta_full.hdr.nt_m1;
    done_meta.nr_m1       = done_meta_full.hdr.nr_m1;
    done_meta.count       = done_meta_full.hdr.count;
    done_meta.priors      = done_meta_full.hdr.priors;
    done_meta.reuse_order = done_meta_full.hdr.reuse_order;
    done_meta.prior_beats = done_meta_full.hdr.prior_beats;
    done_meta.tag         = done_meta_full.hdr.tag;
    done_meta.vec_offset  = done_meta_full.vec_offset;
    done_meta.hdr_beats   = done_meta_full.hdr_beats;
    done_meta.vec_beats   = done_meta_full.vec_beats;
  end

  // ===========================================================================
  // Slot state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumCells; c++) begin
        for (int unsigned s = 0; s < CtxSlots; s++) begin
          state_q[c][s] <= SlotFree;
        end
      end
      streams_q  <= '0;
      last_q     <= '0;
      take_ptr_q <= '0;
      fill_ptr_q <= '0;
      cur_ptr_q  <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCells; c++) begin
        if (cell_reset_i[c]) begin
          for (int unsigned s = 0; s < CtxSlots; s++) begin
            state_q[c][s]   <= SlotFree;
            streams_q[c][s] <= '0;
            last_q[c][s]    <= 1'b0;
          end
          take_ptr_q[c] <= '0;
          fill_ptr_q[c] <= '0;
          cur_ptr_q[c]  <= '0;
        end else begin
          // free a slot once its last job has left
          for (int unsigned s = 0; s < CtxSlots; s++) begin
            if (state_q[c][s] == SlotReady && last_q[c][s] && streams_q[c][s] == '0) begin
              state_q[c][s] <= SlotFree;
              last_q[c][s]  <= 1'b0;
            end
          end

          // reserve
          if (slot_take_valid_i && slot_take_cell_i == CellW'(c) && slot_free_o[c]) begin
            state_q[c][take_ptr_q[c]] <= SlotReserved;
            take_ptr_q[c]             <= take_ptr_q[c] + 1'b1;
          end

          // prep done; a flushing cell discards it
          if (ctx_done_valid_i && ctx_done_cell_i == CellW'(c) && fill_live_o[c] &&
              (cell_state_i[c] == CellActive || cell_state_i[c] == CellFaulted)) begin
            state_q[c][fill_ptr_q[c]] <= SlotReady;
            fill_ptr_q[c]             <= fill_ptr_q[c] + 1'b1;
          end

          // dispatch and stream counts
          for (int unsigned s = 0; s < CtxSlots; s++) begin
            if (use_valid_i && use_cell_i == CellW'(c) && cur_ptr_q[c] == CtxSlotW'(s)) begin
              if (!(stream_end_valid_i && stream_end_cell_i == CellW'(c) &&
                    stream_end_slot_i == CtxSlotW'(s))) begin
                streams_q[c][s] <= streams_q[c][s] + 1'b1;
              end
              if (use_last_i) begin
                last_q[c][s] <= 1'b1;
              end
            end else if (stream_end_valid_i && stream_end_cell_i == CellW'(c) &&
                         stream_end_slot_i == CtxSlotW'(s)) begin
              streams_q[c][s] <= streams_q[c][s] - 1'b1;
            end
          end
          if (use_valid_i && use_cell_i == CellW'(c) && use_last_i) begin
            cur_ptr_q[c] <= cur_ptr_q[c] + 1'b1;
          end
        end
      end
    end
  end

  // The count of a reserved tile arrives with its header, a few cycles after
  // the take, and always belongs to the cell's newest reservation.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      known_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCells; c++) begin
        if (cell_reset_i[c]) begin
          known_q[c] <= '0;
        end else if (slot_take_valid_i && slot_take_cell_i == CellW'(c) && slot_free_o[c]) begin
          known_q[c][take_ptr_q[c]] <= 1'b0;
        end else if (slot_count_valid_i && slot_count_cell_i == CellW'(c)
                     && state_q[c][newest_ptr[c]] == SlotReserved) begin
          count_q[c][newest_ptr[c]] <= slot_count_i;
          known_q[c][newest_ptr[c]] <= 1'b1;
        end
      end
    end
  end

  // Tile metas are reset because the dispatcher loads the meta of a slot that
  // is not yet ready and masks it, and a power-up X can survive such a mask in
  // the mapped netlist.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCells; c++) begin
        if (ctx_done_valid_i && ctx_done_cell_i == CellW'(c) && fill_live_o[c]) begin
          meta_q[c][fill_ptr_q[c]] <= done_meta;
        end
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    for (int unsigned c = 0; c < NumCells; c++) begin
      slot_free_o[c] = cell_state_i[c] == CellActive && state_q[c][take_ptr_q[c]] == SlotFree;
      fill_slot_o[c] = fill_ptr_q[c];
      fill_live_o[c] = state_q[c][fill_ptr_q[c]] == SlotReserved;
      cur_ready_o[c] = state_q[c][cur_ptr_q[c]] == SlotReady && !last_q[c][cur_ptr_q[c]];
      cur_slot_o[c] = cur_ptr_q[c];

      cur_meta_o[c] = '0;
      cur_meta_o[c].hdr.nt_m1 = meta_q[c][cur_ptr_q[c]].nt_m1;
      cur_meta_o[c].hdr.nr_m1 = meta_q[c][cur_ptr_q[c]].nr_m1;
      cur_meta_o[c].hdr.count = meta_q[c][cur_ptr_q[c]].count;
      cur_meta_o[c].hdr.priors = meta_q[c][cur_ptr_q[c]].priors;
      cur_meta_o[c].hdr.reuse_order = meta_q[c][cur_ptr_q[c]].reuse_order;
      cur_meta_o[c].hdr.prior_beats = meta_q[c][cur_ptr_q[c]].prior_beats;
      cur_meta_o[c].hdr.tag = meta_q[c][cur_ptr_q[c]].tag;
      cur_meta_o[c].vec_offset = meta_q[c][cur_ptr_q[c]].vec_offset;
      cur_meta_o[c].hdr_beats = meta_q[c][cur_ptr_q[c]].hdr_beats;
      cur_meta_o[c].vec_beats = meta_q[c][cur_ptr_q[c]].vec_beats;

      // tiles with jobs still to issue, and tiles in prep
      tiles_ready_o[c] = '0;
      vectors_ready_o[c] = '0;
      tiles_reserved_o[c] = '0;
      vectors_reserved_o[c] = '0;
      for (int unsigned s = 0; s < CtxSlots; s++) begin
        slot_live_o[c][s] = state_q[c][s] != SlotFree;
        if (state_q[c][s] == SlotReady && !last_q[c][s]) begin
          tiles_ready_o[c]   = tiles_ready_o[c] + 1'b1;
          vectors_ready_o[c] = vectors_ready_o[c] + ReadyVecW'(meta_q[c][s].count);
        end
        if (state_q[c][s] == SlotReserved) begin
          tiles_reserved_o[c] = tiles_reserved_o[c] + 1'b1;
          if (known_q[c][s]) begin
            vectors_reserved_o[c] = vectors_reserved_o[c] + ReadyVecW'(count_q[c][s]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_take_needs_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_take_valid_i |-> slot_free_o[slot_take_cell_i[CellIdxW-1:0]]);

  a_done_needs_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_done_valid_i && cell_state_i[ctx_done_cell_i[CellIdxW-1:0]] != CellDisabled
      |-> fill_live_o[ctx_done_cell_i[CellIdxW-1:0]]);

  a_count_for_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_count_valid_i && cell_state_i[slot_count_cell_i[CellIdxW-1:0]] == CellActive
      |-> state_q[slot_count_cell_i[CellIdxW-1:0]][newest_ptr[slot_count_cell_i[CellIdxW-1:0]]]
          == SlotReserved
      && !known_q[slot_count_cell_i[CellIdxW-1:0]][newest_ptr[slot_count_cell_i[CellIdxW-1:0]]]);

  a_use_needs_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      use_valid_i |-> cur_ready_o[use_cell_i[CellIdxW-1:0]]);

  a_stream_end_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stream_end_valid_i |-> streams_q[stream_end_cell_i[CellIdxW-1:0]][stream_end_slot_i] != '0);

  for (genvar c = 0; c < NumCells; c++) begin : g_cell_assert
    a_disabled_slots_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cell_state_i[c] == CellDisabled |-> slot_live_o[c] == '0);
  end
`endif

endmodule
