// =============================================================================
// mzd_ingress_header.sv : prep header reader and header pointer update
// =============================================================================

module mzd_ingress_header #(
    parameter  int unsigned NumCells  = 8,
    parameter  int unsigned NrMax     = 16,
    parameter  int unsigned Depth     = 4,
    localparam int unsigned CountW    = $clog2(Depth + 1),
    localparam int unsigned HdrBeatsW = 4
) (
    input  logic                                                                clk_i,
    input  logic                                                                rst_ni,
    input  mzd_pkg::mzd_cell_cfg_t [        NumCells-1:0]                       cell_cfg_i,
    input  logic                   [        NumCells-1:0][mzd_pkg::InAddrW-1:0] hdr_ptr_i,
    input  logic                   [        NumCells-1:0]                       cancel_i,
    // requests from prep
    input  logic                                                                req_valid_i,
    input  logic                   [  mzd_pkg::CellW-1:0]                       req_cell_i,
    output logic                                                                req_ready_o,
    output logic                   [        NumCells-1:0]                       take_o,
    // header pointer update
    output logic                   [        NumCells-1:0]                       ptr_update_o,
    output logic                   [mzd_pkg::InAddrW-1:0]                       ptr_value_o,
    // header stream
    output logic                                                                beat_valid_o,
    output logic                   [mzd_pkg::InBeatW-1:0]                       beat_data_o,
    output logic                                                                beat_last_o,
    output logic                   [mzd_pkg::InAddrW-1:0]                       vec_offset_o,
    input  logic                                                                beat_ready_i,
    // bank port
    output logic                                                                rd_valid_o,
    output logic                   [mzd_pkg::InAddrW-1:0]                       rd_addr_o,
    output logic                                                                rd_tag_o,
    input  logic                                                                rd_grant_i,
    input  logic                                                                ret_valid_i,
    input  logic                                                                ret_tag_i,
    input  logic                   [mzd_pkg::InBeatW-1:0]                       ret_data_i,
    // position of the read being issued
    output logic                   [  mzd_pkg::CellW-1:0]                       rd_cell_o,
    output logic                   [mzd_pkg::InAddrW-1:0]                       rd_offset_o
);

  import mzd_pkg::*;

  localparam int unsigned VecBeatsW = 3;
  localparam int unsigned TileBeatsW = RingSizeW;
  localparam int unsigned WrapW = InAddrW + 2;
  localparam int unsigned WrapSteps = WrapW;
  localparam int unsigned StepsPerCycle = 2;
  localparam int unsigned StepRoundsW = $clog2(WrapSteps / StepsPerCycle + 1);
  localparam int unsigned DivisorW = RingSizeW + WrapSteps - 1;

  typedef enum logic [1:0] {
    HeadIdle,
    HeadProbe,
    HeadLayout,
    HeadBody
  } head_state_e;

  localparam int unsigned CellIdxW = (NumCells > 1) ? $clog2(NumCells) : 1;

  head_state_e state_q;
  logic accept;
  logic [CellIdxW-1:0] req_index;
  logic [CellIdxW-1:0] cell_index;

  assign req_ready_o = (state_q == HeadIdle);
  assign req_index   = CellIdxW'(req_cell_i);
  assign accept      = req_valid_i && req_ready_o;

  always_comb begin
    take_o = '0;
    take_o[req_index] = accept;
  end

  // ===========================================================================
  // Address walk
  // ===========================================================================

  logic [CellW-1:0] cell_q;
  logic [InAddrW-1:0] base_q;
  logic [RingSizeW-1:0] size_q;
  logic [InAddrW-1:0] start_q;
  logic [InAddrW-1:0] off_q;
  logic [InAddrW-1:0] addr_q;
  logic [HdrBeatsW-1:0] issue_left_q;
  logic [HdrBeatsW-1:0] hdr_beats_q;
  logic [CountW-1:0] fill;
  logic [CountW-1:0] inflight_q;
  logic room;
  logic issue;
  logic wrap;

  assign room       = (fill + inflight_q) < CountW'(Depth);
  assign rd_valid_o = (issue_left_q != '0) && room;
  assign rd_addr_o  = addr_q;
  assign rd_tag_o   = (state_q == HeadBody) && (issue_left_q == HdrBeatsW'(1));
  assign issue      = rd_valid_o && rd_grant_i;
  assign wrap       = (RingSizeW'(off_q) == size_q - RingSizeW'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_q       <= '0;
      base_q       <= '0;
      size_q       <= '0;
      start_q      <= '0;
      off_q        <= '0;
      addr_q       <= '0;
      issue_left_q <= '0;
    end else if (accept) begin
      cell_q       <= req_cell_i;
      base_q       <= cell_cfg_i[req_index].in_base;
      size_q       <= cell_cfg_i[req_index].in_size;
      start_q      <= hdr_ptr_i[req_index];
      off_q        <= hdr_ptr_i[req_index];
      addr_q       <= cell_cfg_i[req_index].in_base + hdr_ptr_i[req_index];
      issue_left_q <= HdrBeatsW'(1);
    end else if (state_q == HeadLayout) begin
      issue_left_q <= hdr_beats_q - HdrBeatsW'(1);
    end else if (issue) begin
      off_q        <= wrap ? '0 : off_q + InAddrW'(1);
      addr_q       <= wrap ? base_q : addr_q + InAddrW'(1);
      issue_left_q <= issue_left_q - HdrBeatsW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + CountW'(issue) - CountW'(ret_valid_i);
    end
  end

  assign rd_cell_o   = cell_q;
  assign cell_index  = CellIdxW'(cell_q);
  assign rd_offset_o = off_q;

  // ===========================================================================
  // Header beat decode
  // ===========================================================================

  logic probe_legal;
  logic [TileVecW-1:0] probe_count;
  logic [HdrBeatsW-1:0] probe_hdr_beats;
  logic [VecBeatsW-1:0] probe_vec_beats;
  logic [VecBeatsW-1:0] vec_beats_q;
  logic [TileVecW-1:0] count_q;
  logic capture;

  mzd_ingress_hdr_decode #(
      .NrMax(NrMax)
  ) u_decode (
      .beat_i     (ret_data_i),
      .legal_o    (probe_legal),
      .count_o    (probe_count),
      .hdr_beats_o(probe_hdr_beats),
      .vec_beats_o(probe_vec_beats)
  );

  assign capture = (state_q == HeadProbe) && ret_valid_i;

  always_ff @(posedge clk_i) begin
    if (capture) begin
      hdr_beats_q <= probe_hdr_beats;
      vec_beats_q <= probe_vec_beats;
      count_q     <= probe_count;
    end
  end

  // ===========================================================================
  // Tile layout and header pointer
  // ===========================================================================

  // The next header sits a whole tile further on, and a tile may be several
  // times the ring, so the sum is reduced by restoring shift-subtract steps.
  logic [InAddrW-1:0] vec_off_q;
  logic [WrapW-1:0] wrap_x_q;
  logic [DivisorW-1:0] divisor_q;
  logic [StepRoundsW-1:0] rounds_left_q;
  logic [WrapW-1:0] vec_sum;
  logic [TileBeatsW-1:0] tile_beats;
  logic [WrapW-1:0] wrap_next;
  logic [DivisorW-1:0] divisor_next;

  assign vec_sum    = WrapW'(start_q) + WrapW'(hdr_beats_q);
  assign tile_beats = TileBeatsW'(hdr_beats_q) + TileBeatsW'(count_q) * TileBeatsW'(vec_beats_q);

  always_comb begin
    wrap_next    = wrap_x_q;
    divisor_next = divisor_q;
    for (int unsigned step = 0; step < StepsPerCycle; step++) begin
      if (DivisorW'(wrap_next) >= divisor_next) begin
        wrap_next = wrap_next - WrapW'(divisor_next);
      end
      divisor_next = divisor_next >> 1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vec_off_q     <= '0;
      wrap_x_q      <= '0;
      divisor_q     <= '0;
      rounds_left_q <= '0;
    end else if (state_q == HeadLayout) begin
      vec_off_q     <= (vec_sum >= WrapW'(size_q)) ? InAddrW'(vec_sum - WrapW'(size_q))
                                                   : InAddrW'(vec_sum);
      wrap_x_q <= WrapW'(start_q) + WrapW'(tile_beats);
      divisor_q <= DivisorW'(size_q) << (WrapSteps - 1);
      rounds_left_q <= StepRoundsW'(WrapSteps / StepsPerCycle);
    end else if (rounds_left_q != '0) begin
      wrap_x_q      <= wrap_next;
      divisor_q     <= divisor_next;
      rounds_left_q <= rounds_left_q - StepRoundsW'(1);
    end
  end

  // ===========================================================================
  // Header stream
  // ===========================================================================

  typedef struct packed {
    logic               last;
    logic [InBeatW-1:0] data;
  } beat_t;

  beat_t ret_beat;
  beat_t out_beat;
  logic  push_ready;
  logic  fifo_valid;
  logic  layout_valid_q;
  logic  stream_done_q;
  logic  cancel_q;
  logic  pop;
  logic  finish;

  assign ret_beat.last = ret_tag_i;
  assign ret_beat.data = ret_data_i;

  mzd_fifo #(
      .data_t(beat_t),
      .Depth (Depth)
  ) u_prefetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ret_valid_i),
      .in_data_i  (ret_beat),
      .in_ready_o (push_ready),
      .out_valid_o(fifo_valid),
      .out_data_o (out_beat),
      .out_ready_i(pop),
      .count_o    (fill)
  );

  assign beat_valid_o = fifo_valid && layout_valid_q;
  assign beat_data_o  = out_beat.data;
  assign beat_last_o  = out_beat.last;
  assign vec_offset_o = vec_off_q;
  assign pop          = beat_valid_o && beat_ready_i;
  assign finish       = (state_q == HeadBody) && stream_done_q && (rounds_left_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= HeadIdle;
      layout_valid_q <= 1'b0;
      stream_done_q  <= 1'b0;
    end else begin
      unique case (state_q)
        HeadIdle: begin
          if (accept) begin
            state_q <= HeadProbe;
          end
          layout_valid_q <= 1'b0;
          stream_done_q  <= 1'b0;
        end
        HeadProbe: begin
          if (capture) begin
            state_q <= HeadLayout;
          end
        end
        HeadLayout: begin
          state_q        <= HeadBody;
          layout_valid_q <= 1'b1;
        end
        HeadBody: begin
          if (pop && beat_last_o) begin
            stream_done_q  <= 1'b1;
            layout_valid_q <= 1'b0;
          end
          if (finish) begin
            state_q <= HeadIdle;
          end
        end
        default: state_q <= HeadIdle;
      endcase
    end
  end

  // a cell emptied during the read keeps its reset pointer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_q <= 1'b0;
    end else if (accept) begin
      cancel_q <= 1'b0;
    end else if (cancel_i[cell_index]) begin
      cancel_q <= 1'b1;
    end
  end

  always_comb begin
    ptr_update_o = '0;
    ptr_update_o[cell_index] = finish && !cancel_q && !cancel_i[cell_index];
  end

  assign ptr_value_o = InAddrW'(wrap_x_q);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_idle_not_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == HeadIdle && $past(
      state_q == HeadIdle
  ) |-> !stream_done_q);

  a_prefetch_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret_valid_i |-> push_ready);

  a_prefetch_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(fill) + 32'(inflight_q)) <= Depth);

  a_header_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || cancel_q || cancel_i[cell_index])
      capture |-> probe_legal);

  a_pointer_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish |-> (RingSizeW'(wrap_x_q) < size_q));

  a_vec_offset_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_o |-> (RingSizeW'(vec_off_q) < size_q));

  a_req_cell_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i |-> (32'(req_cell_i) < NumCells));

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_cell_i
  ));

  a_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_data_o
  ) && $stable(
      beat_last_o
  ));

  a_return_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret_valid_i |-> (inflight_q != '0));
`endif

endmodule
