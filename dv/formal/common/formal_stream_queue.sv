// =============================================================================
// formal_stream_queue.sv : context streams due per engine
// =============================================================================

// An entry leaves when the engine takes the last word of its stream, so the
// head names the stream that the words on ctx belong to.
module formal_stream_queue
  import mzd_pkg::*;
#(
    parameter  int unsigned NumEngines = 2,
    parameter  int unsigned EntryW     = 8,
    parameter  int unsigned Depth      = 4,
    localparam int unsigned IndexW     = $clog2(Depth),
    localparam int unsigned CountW     = IndexW + 1
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic [NumEngines-1:0]                              push_i,
    input  logic [NumEngines-1:0][     EntryW-1:0]             push_entry_i,
    input  logic [NumEngines-1:0]                              word_fire_i,
    input  logic [NumEngines-1:0][CtxWordIdxW-1:0]             word_i,
    output logic [NumEngines-1:0][      Depth-1:0][EntryW-1:0] entries_o,
    output logic [NumEngines-1:0][     CountW-1:0]             count_o,
    output logic [NumEngines-1:0][CtxWordIdxW-1:0]             next_word_o
);

  localparam logic [CtxWordIdxW-1:0] LastWord = CtxWordIdxW'(CtxStreamWords - 1);

  logic [NumEngines-1:0][      Depth-1:0][EntryW-1:0] entries_q;
  logic [NumEngines-1:0][     CountW-1:0]             count_q;
  logic [NumEngines-1:0][CtxWordIdxW-1:0]             next_word_q;
  logic [NumEngines-1:0]                              stream_end;

  always_comb begin
    for (int e = 0; e < NumEngines; e++) begin
      stream_end[e] = word_fire_i[e] && word_i[e] == LastWord;
    end
  end

  // ===========================================================================
  // Queue and word order
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q   <= '0;
      count_q     <= '0;
      next_word_q <= '0;
    end else begin
      for (int e = 0; e < NumEngines; e++) begin
        logic [CountW-1:0] count;
        count = count_q[e];
        if (stream_end[e]) begin
          for (int i = 0; i < Depth - 1; i++) begin
            entries_q[e][i] <= entries_q[e][i+1];
          end
          count = count - 1'b1;
        end
        if (push_i[e]) begin
          entries_q[e][count[IndexW-1:0]] <= push_entry_i[e];
          count = count + 1'b1;
        end
        count_q[e] <= count;
        if (word_fire_i[e]) begin
          next_word_q[e] <= (word_i[e] == LastWord) ? '0 : word_i[e] + 1'b1;
        end
      end
    end
  end

  assign entries_o   = entries_q;
  assign count_o     = count_q;
  assign next_word_o = next_word_q;

endmodule
