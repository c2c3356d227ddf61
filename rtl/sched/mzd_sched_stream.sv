// =============================================================================
// mzd_sched_stream.sv : context RAM port, prep writes and engine streams
// =============================================================================

module mzd_sched_stream
  import mzd_pkg::*;
#(
    parameter  mzd_pkg::mzd_cfg_t Cfg        = mzd_pkg::MzdCfgDefault,
    localparam int unsigned       NumCells   = Cfg.num_cells,
    localparam int unsigned       NumEngines = Cfg.num_engines,
    localparam int unsigned       EngineIdxW = (NumEngines > 1) ? $clog2(NumEngines) : 1,
    localparam int unsigned       CellIdxW   = mzd_cell_idx_w(Cfg.num_cells)
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  mzd_cell_state_e [   NumCells-1:0]               cell_state_i,
    input  logic            [   NumCells-1:0][CtxSlotW-1:0] fill_slot_i,
    input  logic            [   NumCells-1:0][CtxSlots-1:0] slot_live_i,
    // prep writes
    input  logic                                            ctx_wr_valid_i,
    input  logic            [      CellW-1:0]               ctx_wr_cell_i,
    input  logic            [CtxWordIdxW-1:0]               ctx_wr_word_i,
    input  logic            [   CtxWordW-1:0]               ctx_wr_data_i,
    output logic                                            ctx_wr_ready_o,
    // streams due
    input  logic                                            push_valid_i,
    input  logic            [ EngineIdxW-1:0]               push_engine_i,
    input  logic            [      CellW-1:0]               push_cell_i,
    input  logic            [   CtxSlotW-1:0]               push_slot_i,
    output logic            [ NumEngines-1:0]               queue_space_o,
    // engines
    output logic            [ NumEngines-1:0]               ctx_valid_o,
    output mzd_ctx_word_t   [ NumEngines-1:0]               ctx_o,
    input  logic            [ NumEngines-1:0]               ctx_ready_i,
    // slot use finished
    output logic                                            stream_end_valid_o,
    output logic            [      CellW-1:0]               stream_end_cell_o,
    output logic            [   CtxSlotW-1:0]               stream_end_slot_o
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueCntW = $clog2(QueueDepth + 1);
  localparam int unsigned WordDepth = 2;
  localparam int unsigned WordCntW = $clog2(WordDepth + 1);
  localparam int unsigned RamAddrW = CellW + CtxSlotW + CtxWordIdxW;
  localparam logic [CtxWordIdxW-1:0] LastWord = CtxWordIdxW'(CtxStreamWords - 1);

  typedef struct packed {
    logic [CellW-1:0]    cell_id;
    logic [CtxSlotW-1:0] slot;
  } stream_t;

  // ===========================================================================
  // Stream queues and word buffers per engine
  // ===========================================================================

  stream_t [ NumEngines-1:0]                  head;
  logic    [ NumEngines-1:0]                  head_valid;
  logic    [ NumEngines-1:0]                  head_pop;
  logic    [ NumEngines-1:0][CtxWordIdxW-1:0] word_q;
  logic    [ NumEngines-1:0]                  read_want;
  logic    [ NumEngines-1:0][   WordCntW-1:0] buffered;
  logic    [ NumEngines-1:0]                  inflight;

  logic                                       read_any;
  logic    [ EngineIdxW-1:0]                  read_pick;
  logic    [ NumEngines-1:0]                  unused_read_grant;
  logic                                       read_grant;
  logic                                       write_grant;
  logic                                       write_keep;
  logic                                       prep_turn_q;

  logic                                       ram_valid_q;
  logic    [ EngineIdxW-1:0]                  ram_engine_q;
  logic    [CtxWordIdxW-1:0]                  ram_word_q;
  logic    [   CtxWordW-1:0]                  ram_rdata;
  logic                                       ram_req;
  logic    [   RamAddrW-1:0]                  ram_addr;
  stream_t                                    push_entry;

  assign push_entry.cell_id = push_cell_i;
  assign push_entry.slot    = push_slot_i;

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    logic          [QueueCntW-1:0] queue_count;
    logic                          word_space;
    mzd_ctx_word_t                 word_in;

    mzd_fifo #(
        .data_t(stream_t),
        .Depth (QueueDepth)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (push_valid_i && push_engine_i == EngineIdxW'(e)),
        .in_data_i  (push_entry),
        .in_ready_o (queue_space_o[e]),
        .out_valid_o(head_valid[e]),
        .out_data_o (head[e]),
        .out_ready_i(head_pop[e]),
        .count_o    (queue_count)
    );

    // verilator lint_off UNUSEDSIGNAL
    // the queue's in_ready gives its space, and the word buffer's room is
    // tracked through its count
    logic unused_count;
    assign unused_count = ^{queue_count, word_space};
    // verilator lint_on UNUSEDSIGNAL

    assign word_in.word = ram_word_q;
    assign word_in.data = ram_rdata;
    assign inflight[e]  = ram_valid_q && ram_engine_q == EngineIdxW'(e);

    // a read is issued only when its word is sure to find room
    mzd_fifo #(
        .data_t(mzd_ctx_word_t),
        .Depth (WordDepth)
    ) u_words (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (inflight[e]),
        .in_data_i  (word_in),
        .in_ready_o (word_space),
        .out_valid_o(ctx_valid_o[e]),
        .out_data_o (ctx_o[e]),
        .out_ready_i(ctx_ready_i[e]),
        .count_o    (buffered[e])
    );

    assign read_want[e] = head_valid[e]
        && (WordCntW'(buffered[e]) + WordCntW'(inflight[e])) < WordCntW'(WordDepth);
    assign head_pop[e] = read_grant && read_pick == EngineIdxW'(e) && word_q[e] == LastWord;
  end

  mzd_rr_arb #(
      .Width(NumEngines)
  ) u_read_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (read_want),
      .advance_i(!write_grant),
      .valid_o  (read_any),
      .grant_o  (unused_read_grant),
      .index_o  (read_pick)
  );

  // ===========================================================================
  // Port arbitration
  // ===========================================================================

  // Prep and the streams alternate while both wait, so neither can starve.
  assign ctx_wr_ready_o = !read_any || prep_turn_q;
  assign write_grant = ctx_wr_valid_i && ctx_wr_ready_o;
  assign read_grant = read_any && !write_grant;
  assign write_keep     = cell_state_i[ctx_wr_cell_i[CellIdxW-1:0]] == CellActive
                       || cell_state_i[ctx_wr_cell_i[CellIdxW-1:0]] == CellFaulted;

  assign ram_req = read_grant || (write_grant && write_keep);
  assign ram_addr = write_grant ? {ctx_wr_cell_i, fill_slot_i[ctx_wr_cell_i[CellIdxW-1:0]], ctx_wr_word_i}
                                : {head[read_pick].cell_id, head[read_pick].slot, word_q[read_pick]};

  mzd_sched_ctx_ram #(
      .Cfg(Cfg)
  ) u_ctx_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (write_grant),
      .addr_i (ram_addr),
      .wdata_i(ctx_wr_data_i),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_turn_q  <= 1'b0;
      word_q       <= '0;
      ram_valid_q  <= 1'b0;
      ram_engine_q <= '0;
      ram_word_q   <= '0;
    end else begin
      if (read_any && ctx_wr_valid_i) begin
        prep_turn_q <= !prep_turn_q;
      end

      ram_valid_q <= read_grant;
      if (read_grant) begin
        ram_engine_q      <= read_pick;
        ram_word_q        <= word_q[read_pick];
        word_q[read_pick] <= (word_q[read_pick] == LastWord) ? '0 : word_q[read_pick] + 1'b1;
      end
    end
  end

  assign stream_end_valid_o = read_grant && word_q[read_pick] == LastWord;
  assign stream_end_cell_o  = head[read_pick].cell_id;
  assign stream_end_slot_o  = head[read_pick].slot;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Context isolation: every streamed word comes from a live slot of the cell
  // whose job is being streamed, and the address carries that cell.
  a_stream_own_cell :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_grant |-> ram_addr[RamAddrW-1-:CellW] == head[read_pick].cell_id
      && slot_live_i[head[read_pick].cell_id[CellIdxW-1:0]][head[read_pick].slot]);

  a_write_to_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_grant && write_keep
      |-> slot_live_i[ctx_wr_cell_i[CellIdxW-1:0]][fill_slot_i[ctx_wr_cell_i[CellIdxW-1:0]]]);

  a_push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_i |-> queue_space_o[push_engine_i]);

  a_word_buffer_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_valid_q |-> buffered[ram_engine_q] < WordCntW'(WordDepth));

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine_assert
    a_ctx_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ctx_valid_o[e] && !ctx_ready_i[e] |=> ctx_valid_o[e] && $stable(
        ctx_o[e]
    ));
  end
`endif

endmodule
