// =============================================================================
// mzd_ldpc_walk.sv : circular buffer walk in segments of one beat and word
// =============================================================================

module mzd_ldpc_walk
  import mzd_ldpc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // buffer of the block
    input logic [     ZW-1:0] z_i,
    input logic [   NcbW-1:0] ncb_i,
    input logic [   NcbW-1:0] gap_start_i,
    input logic [   NcbW-1:0] gap_end_i,
    input logic [ChAddrW-1:0] gap_end_word_i,

    // a section: its first position and word, and its LLR count
    input logic               load_i,
    input logic [   NcbW-1:0] load_pos_i,
    input logic [ChAddrW-1:0] load_word_i,
    input logic [     EW-1:0] load_count_i,

    // the current segment, taken by step_i
    input  logic               step_i,
    output logic [ChAddrW-1:0] word_o,
    output logic [     ZW-1:0] lane_o,
    output logic [   SrcW-1:0] offset_o,
    output logic [   CntW-1:0] count_o,
    output logic               beat_done_o,
    output logic               section_done_o,
    output logic               new_pass_o
);

  logic [   NcbW-1:0] pos_q;
  logic [ChAddrW-1:0] word_q;
  logic [     ZW-1:0] lane_q;
  logic [   SrcW-1:0] offset_q;
  logic [     EW-1:0] left_q;
  logic               new_pass_q;
  logic [   NcbW-1:0] boundary;
  logic [   NcbW-1:0] pos_step;
  logic [   NcbW-1:0] pos_next;
  logic [ChAddrW-1:0] word_next;
  logic [     ZW-1:0] lane_next;
  logic               wrap_next;

  // ---------------------------------------------------------------------------
  // Segment: inside one beat, one word and one region of the buffer
  // ---------------------------------------------------------------------------
  assign boundary = (pos_q < gap_start_i) ? gap_start_i : ncb_i;

  always_comb begin
    logic [EW-1:0] room;
    room = EW'(BeatLlrs) - EW'(offset_q);
    if (EW'(z_i - lane_q) < room) room = EW'(z_i - lane_q);
    if (EW'(boundary - pos_q) < room) room = EW'(boundary - pos_q);
    if (left_q < room) room = left_q;
    count_o = CntW'(room);
  end

  // the filler gap is skipped and the end of the buffer wraps
  always_comb begin
    pos_step  = pos_q + NcbW'(count_o);
    pos_next  = pos_step;
    word_next = word_q;
    lane_next = lane_q + ZW'(count_o);
    wrap_next = 1'b0;
    if (lane_next == z_i) begin
      word_next = word_q + 1'b1;
      lane_next = '0;
    end
    if (pos_step == gap_start_i) begin
      pos_next  = gap_end_i;
      word_next = gap_end_word_i;
      lane_next = '0;
    end
    if (pos_next == ncb_i) begin
      pos_next  = '0;
      word_next = '0;
      lane_next = '0;
      wrap_next = 1'b1;
    end
  end

  assign section_done_o = (left_q == EW'(count_o));
  assign beat_done_o    = section_done_o || (32'(offset_q) + 32'(count_o) == BeatLlrs);
  assign word_o         = word_q;
  assign lane_o         = lane_q;
  assign offset_o       = offset_q;
  assign new_pass_o     = new_pass_q;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q      <= '0;
      word_q     <= '0;
      lane_q     <= '0;
      offset_q   <= '0;
      left_q     <= '0;
      new_pass_q <= 1'b0;
    end else if (load_i) begin
      pos_q      <= load_pos_i;
      word_q     <= load_word_i;
      lane_q     <= '0;
      offset_q   <= '0;
      left_q     <= load_count_i;
      new_pass_q <= 1'b1;
    end else if (step_i) begin
      pos_q      <= pos_next;
      word_q     <= word_next;
      lane_q     <= lane_next;
      offset_q   <= beat_done_o ? '0 : offset_q + SrcW'(count_o);
      left_q     <= left_q - EW'(count_o);
      new_pass_q <= wrap_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_step_has_llrs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_i |-> left_q != '0 && count_o != '0);

  a_position_in_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_i |-> pos_q < ncb_i && !(pos_q >= gap_start_i && pos_q < gap_end_i));

  a_word_matches_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_i |-> 32'(word_q) * 32'(z_i) + 32'(lane_q) == 32'(pos_q));
`endif

endmodule
