// =============================================================================
// mzd_sched_stream_sva.sv : bound checker for mzd_sched_stream
// =============================================================================

module mzd_sched_stream_sva
  import mzd_pkg::*;
#(
    parameter  mzd_pkg::mzd_cfg_t Cfg        = mzd_pkg::MzdCfgDefault,
    localparam int unsigned       NumCells   = Cfg.num_cells,
    localparam int unsigned       NumEngines = Cfg.num_engines,
    localparam int unsigned       EngineIdxW = (NumEngines > 1) ? $clog2(NumEngines) : 1,
    localparam int unsigned       CellIdxW   = mzd_cell_idx_w(Cfg.num_cells)
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input mzd_cell_state_e [   NumCells-1:0]               cell_state_i,
    input logic            [   NumCells-1:0][CtxSlotW-1:0] fill_slot_i,
    input logic                                            ctx_wr_valid_i,
    input logic            [      CellW-1:0]               ctx_wr_cell_i,
    input logic            [CtxWordIdxW-1:0]               ctx_wr_word_i,
    input logic            [   CtxWordW-1:0]               ctx_wr_data_i,
    input logic                                            ctx_wr_ready_o,
    input logic                                            push_valid_i,
    input logic            [ EngineIdxW-1:0]               push_engine_i,
    input logic            [      CellW-1:0]               push_cell_i,
    input logic            [   CtxSlotW-1:0]               push_slot_i,
    input logic            [ NumEngines-1:0]               queue_space_o,
    input logic            [ NumEngines-1:0]               ctx_valid_o,
    input mzd_ctx_word_t   [ NumEngines-1:0]               ctx_o,
    input logic            [ NumEngines-1:0]               ctx_ready_i,
    input logic                                            stream_end_valid_o,
    input logic            [      CellW-1:0]               stream_end_cell_o,
    input logic            [   CtxSlotW-1:0]               stream_end_slot_o,
    input logic            [ EngineIdxW-1:0]               read_pick
);

  localparam logic [CtxWordIdxW-1:0] LastWord = CtxWordIdxW'(CtxStreamWords - 1);

  typedef logic [CtxWordW-1:0] words_t[CtxStreamWords];

  typedef struct {
    int     cell_id;
    int     slot;
    words_t words;
  } stream_t;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // context of every slot as written, and each stream with the context its
  // slot held when the stream was queued
  logic    [   CtxWordW-1:0] slots_q    [  NumCells] [CtxSlots] [CtxWords];
  int                        pending_q  [  NumCells] [CtxSlots];
  stream_t                   streams_q  [NumEngines] [       $];
  int                        ended_q    [NumEngines];
  logic    [CtxWordIdxW-1:0] next_word_q[NumEngines];

  logic                      write_fire;
  logic                      write_keep;
  logic    [ NumEngines-1:0] word_fire;

  assign write_fire = ctx_wr_valid_i && ctx_wr_ready_o;
  assign write_keep = int'(ctx_wr_cell_i) < NumCells
      && (cell_state_i[ctx_wr_cell_i[CellIdxW-1:0]] == CellActive
          || cell_state_i[ctx_wr_cell_i[CellIdxW-1:0]] == CellFaulted);

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      word_fire[e] = ctx_valid_o[e] && ctx_ready_i[e];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCells; c++) begin
        for (int s = 0; s < CtxSlots; s++) begin
          pending_q[c][s] <= 0;
        end
      end
      for (int e = 0; e < NumEngines; e++) begin
        streams_q[e].delete();
        ended_q[e]     <= 0;
        next_word_q[e] <= '0;
      end
    end else begin
      if (write_fire && write_keep) begin
        slots_q[int'(ctx_wr_cell_i)][int'(fill_slot_i[ctx_wr_cell_i[CellIdxW-1:0]])]
            [int'(ctx_wr_word_i)] <= ctx_wr_data_i;
      end

      for (int e = 0; e < NumEngines; e++) begin
        if (word_fire[e]) begin
          next_word_q[e] <= (ctx_o[e].word == LastWord) ? '0 : ctx_o[e].word + 1'b1;
          if (ctx_o[e].word == LastWord && streams_q[e].size() != 0) begin
            void'(streams_q[e].pop_front());
          end
        end
      end

      if (push_valid_i && int'(push_cell_i) < NumCells) begin
        stream_t stream;
        stream.cell_id = int'(push_cell_i);
        stream.slot    = int'(push_slot_i);
        for (int w = 0; w < CtxStreamWords; w++) begin
          stream.words[w] = slots_q[int'(push_cell_i)][int'(push_slot_i)][w];
        end
        streams_q[int'(push_engine_i)].push_back(stream);
      end

      for (int c = 0; c < NumCells; c++) begin
        for (int s = 0; s < CtxSlots; s++) begin
          pending_q[c][s] <= pending_q[c][s]
              + int'(push_valid_i && int'(push_cell_i) == c && int'(push_slot_i) == s)
              - int'(stream_end_valid_o && int'(stream_end_cell_o) == c
                     && int'(stream_end_slot_o) == s);
        end
      end
      for (int e = 0; e < NumEngines; e++) begin
        ended_q[e] <= ended_q[e] + int'(stream_end_valid_o && int'(read_pick) == e)
            - int'(word_fire[e] && ctx_o[e].word == LastWord);
      end
    end
  end

  // ===========================================================================
  // Expected values
  // ===========================================================================

  logic [NumEngines-1:0] has_stream;
  logic [NumEngines-1:0] word_ok;
  logic [NumEngines-1:0] data_ok;
  logic [NumEngines-1:0] ended_ok;
  logic                  end_own_ok;
  logic                  end_due_ok;
  logic                  write_idle;

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      has_stream[e] = streams_q[e].size() != 0;
      word_ok[e]    = ctx_o[e].word == next_word_q[e];
      data_ok[e]    = 1'b0;
      if (streams_q[e].size() != 0 && int'(ctx_o[e].word) < CtxStreamWords) begin
        data_ok[e] = ctx_o[e].data == streams_q[e][0].words[int'(ctx_o[e].word)];
      end
      ended_ok[e] = ended_q[e] != 0;
    end

    end_own_ok = 1'b0;
    if (ended_q[int'(read_pick)] < streams_q[int'(read_pick)].size()) begin
      end_own_ok = streams_q[int'(read_pick)][ended_q[int'(read_pick)]].cell_id
                   == int'(stream_end_cell_o)
                && streams_q[int'(read_pick)][ended_q[int'(read_pick)]].slot
                   == int'(stream_end_slot_o);
    end
    end_due_ok = int'(stream_end_cell_o) < NumCells
        && pending_q[int'(stream_end_cell_o)][int'(stream_end_slot_o)] != 0;

    write_idle = 1'b1;
    if (int'(ctx_wr_cell_i) < NumCells) begin
      write_idle = pending_q[int'(ctx_wr_cell_i)][int'(fill_slot_i[ctx_wr_cell_i[CellIdxW-1:0]])] == 0;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_stream_end_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stream_end_valid_o |-> end_due_ok);

  a_stream_end_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stream_end_valid_o |-> end_own_ok);

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    a_stream_queue :
    assert property (@(posedge clk_i) disable iff (!rst_ni) streams_q[e].size() <= 3);

    a_word_has_stream :
    assert property (@(posedge clk_i) disable iff (!rst_ni) word_fire[e] |-> has_stream[e]);

    a_word_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) word_fire[e] |-> word_ok[e]);

    a_word_data :
    assert property (@(posedge clk_i) disable iff (!rst_ni) word_fire[e] |-> data_ok[e]);

    a_done_after_end :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        word_fire[e] && ctx_o[e].word == LastWord |-> ended_ok[e]);
  end

  // neighbours: no write into a slot with a stream due, a stream queued only
  // with room
  a_write_not_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_fire && write_keep |-> write_idle);

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_i |-> int'(push_cell_i) < NumCells && queue_space_o[push_engine_i]);

endmodule

bind mzd_sched_stream mzd_sched_stream_sva #(
    .Cfg(Cfg)
) u_stream_sva (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cell_state_i      (cell_state_i),
    .fill_slot_i       (fill_slot_i),
    .ctx_wr_valid_i    (ctx_wr_valid_i),
    .ctx_wr_cell_i     (ctx_wr_cell_i),
    .ctx_wr_word_i     (ctx_wr_word_i),
    .ctx_wr_data_i     (ctx_wr_data_i),
    .ctx_wr_ready_o    (ctx_wr_ready_o),
    .push_valid_i      (push_valid_i),
    .push_engine_i     (push_engine_i),
    .push_cell_i       (push_cell_i),
    .push_slot_i       (push_slot_i),
    .queue_space_o     (queue_space_o),
    .ctx_valid_o       (ctx_valid_o),
    .ctx_o             (ctx_o),
    .ctx_ready_i       (ctx_ready_i),
    .stream_end_valid_o(stream_end_valid_o),
    .stream_end_cell_o (stream_end_cell_o),
    .stream_end_slot_o (stream_end_slot_o),
    .read_pick         (read_pick)
);
