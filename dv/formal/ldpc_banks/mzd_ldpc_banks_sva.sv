// =============================================================================
// mzd_ldpc_banks_sva.sv : bound checker for bank ownership and order
// =============================================================================

module mzd_ldpc_banks_sva
  import mzd_ldpc_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               fill_start_i,
    input logic               fill_ready_o,
    input logic               fill_done_i,
    input logic [ChWords-1:0] fill_written_i,
    input logic               decode_ready_o,
    input logic               decode_start_i,
    input logic               decode_done_i,
    input logic               drain_ready_o,
    input logic               drain_start_i,
    input logic               drain_done_i,
    input logic [ChWords-1:0] drain_written_o,
    input logic               fill_bank_o,
    input logic               decode_bank_o,
    input logic               drain_bank_o
);

  // ===========================================================================
  // Stage models and block numbers
  // ===========================================================================

  logic                      fill_busy_q;
  logic                      decode_busy_q;
  logic                      drain_busy_q;
  logic                      fill_bank_q;
  logic                      decode_bank_q;
  logic                      drain_bank_q;
  int unsigned               fill_count_q;
  int unsigned               filled_q;
  int unsigned               decode_count_q;
  int unsigned               decoded_q;
  int unsigned               drain_count_q;
  int unsigned               drained_q;
  int unsigned               number_q       [2];
  logic        [        1:0] held_q;
  logic        [ChWords-1:0] written_q      [2];
  int unsigned               held_blocks;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_busy_q    <= 1'b0;
      decode_busy_q  <= 1'b0;
      drain_busy_q   <= 1'b0;
      fill_bank_q    <= 1'b0;
      decode_bank_q  <= 1'b0;
      drain_bank_q   <= 1'b0;
      fill_count_q   <= 0;
      filled_q       <= 0;
      decode_count_q <= 0;
      decoded_q      <= 0;
      drain_count_q  <= 0;
      drained_q      <= 0;
      number_q       <= '{default: 0};
      held_q         <= '0;
      written_q      <= '{default: '0};
    end else begin
      if (fill_start_i) begin
        fill_busy_q           <= 1'b1;
        fill_bank_q           <= fill_bank_o;
        number_q[fill_bank_o] <= fill_count_q;
        held_q[fill_bank_o]   <= 1'b1;
        fill_count_q          <= fill_count_q + 1;
      end
      if (fill_done_i) begin
        fill_busy_q            <= 1'b0;
        filled_q               <= filled_q + 1;
        written_q[fill_bank_o] <= fill_written_i;
      end
      if (decode_start_i) begin
        decode_busy_q  <= 1'b1;
        decode_bank_q  <= decode_bank_o;
        decode_count_q <= decode_count_q + 1;
      end
      if (decode_done_i) begin
        decode_busy_q <= 1'b0;
        decoded_q     <= decoded_q + 1;
      end
      if (drain_start_i) begin
        drain_busy_q  <= 1'b1;
        drain_bank_q  <= drain_bank_o;
        drain_count_q <= drain_count_q + 1;
      end
      if (drain_done_i) begin
        drain_busy_q         <= 1'b0;
        drained_q            <= drained_q + 1;
        held_q[drain_bank_o] <= 1'b0;
      end
    end
  end

  assign held_blocks = fill_count_q - drained_q;

  // ===========================================================================
  // Neighbours
  // ===========================================================================

  a_fill_done_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_done_i |-> fill_busy_q);

  a_decode_done_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decode_done_i |-> decode_busy_q);

  a_drain_done_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_done_i |-> drain_busy_q);

  // ===========================================================================
  // Readiness
  // ===========================================================================

  a_fill_ready_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_ready_o == (!fill_busy_q && held_blocks < 2));

  a_decode_ready_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decode_ready_o == (!decode_busy_q && filled_q != decode_count_q));

  a_drain_ready_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_ready_o == (!drain_busy_q && decoded_q != drain_count_q));

  // ===========================================================================
  // Ownership and order
  // ===========================================================================

  a_fill_bank_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_start_i |-> !held_q[fill_bank_o]);

  a_decode_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decode_start_i |-> held_q[decode_bank_o] && number_q[decode_bank_o] == decode_count_q);

  a_drain_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_start_i |-> held_q[drain_bank_o] && number_q[drain_bank_o] == drain_count_q);

  a_fill_bank_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_busy_q |-> fill_bank_o == fill_bank_q);

  a_decode_bank_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decode_busy_q |-> decode_bank_o == decode_bank_q);

  a_drain_bank_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_busy_q |-> drain_bank_o == drain_bank_q);

  a_fill_decode_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_busy_q && decode_busy_q |-> fill_bank_q != decode_bank_q);

  a_fill_drain_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_busy_q && drain_busy_q |-> fill_bank_q != drain_bank_q);

  a_decode_drain_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decode_busy_q && drain_busy_q |-> decode_bank_q != drain_bank_q);

  a_two_stages_at_most :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(fill_busy_q && decode_busy_q && drain_busy_q));

  a_drain_written_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_busy_q |-> drain_written_o == written_q[drain_bank_q]);

endmodule

bind mzd_ldpc_banks mzd_ldpc_banks_sva u_banks_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .fill_start_i   (fill_start_i),
    .fill_ready_o   (fill_ready_o),
    .fill_done_i    (fill_done_i),
    .fill_written_i (fill_written_i),
    .decode_ready_o (decode_ready_o),
    .decode_start_i (decode_start_i),
    .decode_done_i  (decode_done_i),
    .drain_ready_o  (drain_ready_o),
    .drain_start_i  (drain_start_i),
    .drain_done_i   (drain_done_i),
    .drain_written_o(drain_written_o),
    .fill_bank_o    (fill_bank_o),
    .decode_bank_o  (decode_bank_o),
    .drain_bank_o   (drain_bank_o)
);
