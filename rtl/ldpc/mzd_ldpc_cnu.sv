// =============================================================================
// mzd_ldpc_cnu.sv : one check-node lane, offset min-sum records
// =============================================================================

module mzd_ldpc_cnu
  import mzd_ldpc_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic [OffsetW-1:0] offset_i,

    // record of the layer about to be read
    input logic          old_load_i,
    input mzd_ldpc_rec_t old_rec_i,

    // read side, one edge
    input  logic                         rd_valid_i,
    input  logic                         rd_first_i,
    input  logic                         rd_last_i,
    input  logic                         rd_iter0_i,
    input  logic        [      DegW-1:0] rd_pos_i,
    input  logic        [FinalSlots-1:0] rd_slot_i,
    input  logic signed [      AppW-1:0] app_i,
    output logic signed [      AppW-1:0] q_o,
    output logic                         parity_o,

    // write side, one edge
    input  logic        [FinalSlots-1:0] wr_slot_i,
    input  logic        [      DegW-1:0] wr_pos_i,
    input  logic signed [      AppW-1:0] q_i,
    input  logic                         hard_read_i,
    output logic signed [      AppW-1:0] app_o,
    output logic                         changed_o,

    // finalized record to the record RAM
    input  logic          [FinalSlots-1:0] store_slot_i,
    output mzd_ldpc_rec_t                  store_rec_o
);

  localparam int signed SumW = AppW + 1;

  mzd_ldpc_rec_t            old_q;
  mzd_ldpc_rec_t            acc_q;
  mzd_ldpc_rec_t            acc_next;
  mzd_ldpc_rec_t            final_q  [FinalSlots];

  logic          [MagW-1:0] old_mag;
  logic                     old_sign;
  logic signed   [SumW-1:0] old_r;
  logic signed   [SumW-1:0] q_wide;
  logic          [AppW-1:0] q_abs;
  logic          [MagW-1:0] q_mag;
  logic                     q_sign;
  logic                     parity_q;

  mzd_ldpc_rec_t            wr_rec;
  logic          [MagW-1:0] new_mag;
  logic                     new_sign;
  logic signed   [SumW-1:0] app_wide;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [MagW-1:0] less_offset(logic [MagW-1:0] mag, logic [OffsetW-1:0] off);
    return (mag > MagW'(off)) ? mag - MagW'(off) : '0;
  endfunction

  function automatic logic signed [AppW-1:0] sat_app(logic signed [SumW-1:0] value);
    if (value > SumW'(AppMax)) return AppW'(AppMax);
    if (value < -SumW'(AppMax)) return -AppW'(AppMax);
    return value[AppW-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Read side: Q = APP - R_old and the running minima
  // ---------------------------------------------------------------------------
  assign old_mag  = less_offset((rd_pos_i == old_q.index) ? old_q.min2 : old_q.min1, offset_i);
  assign old_sign = old_q.signs[rd_pos_i] ^ (^old_q.signs);
  assign old_r    = rd_iter0_i ? '0 : (old_sign ? -SumW'(old_mag) : SumW'(old_mag));
  assign q_wide   = SumW'(app_i) - old_r;
  assign q_o      = sat_app(q_wide);
  assign q_sign   = q_o < 0;
  assign q_abs    = q_sign ? AppW'(-q_o) : AppW'(q_o);
  assign q_mag    = (q_abs > AppW'(MagMax)) ? MagW'(MagMax) : MagW'(q_abs);

  always_comb begin
    acc_next = acc_q;
    if (rd_first_i) begin
      acc_next.min1  = q_mag;
      acc_next.min2  = MagW'(MagMax);
      acc_next.index = rd_pos_i;
      acc_next.signs = '0;
    end else if (q_mag < acc_q.min1) begin
      acc_next.min2  = acc_q.min1;
      acc_next.min1  = q_mag;
      acc_next.index = rd_pos_i;
    end else if (q_mag < acc_q.min2) begin
      acc_next.min2 = q_mag;
    end
    acc_next.signs[rd_pos_i] = q_sign;
  end

  // parity over the hard bits of the APP values read
  assign parity_o = (rd_first_i ? 1'b0 : parity_q) ^ (app_i < 0);

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (old_load_i) begin
      old_q <= old_rec_i;
    end
    if (rd_valid_i) begin
      acc_q    <= acc_next;
      parity_q <= parity_o;
    end
  end

  for (genvar slot = 0; slot < FinalSlots; slot++) begin : g_final
    always_ff @(posedge clk_i) begin
      if (rd_valid_i && rd_last_i && rd_slot_i[slot]) begin
        final_q[slot] <= acc_next;
      end
    end
  end

  always_comb begin
    wr_rec      = final_q[0];
    store_rec_o = final_q[0];
    for (int slot = 1; slot < FinalSlots; slot++) begin
      if (wr_slot_i[slot]) wr_rec = final_q[slot];
      if (store_slot_i[slot]) store_rec_o = final_q[slot];
    end
  end

  // ---------------------------------------------------------------------------
  // Write side: APP = Q + R_new
  // ---------------------------------------------------------------------------
  assign new_mag   = less_offset((wr_pos_i == wr_rec.index) ? wr_rec.min2 : wr_rec.min1, offset_i);
  assign new_sign  = (^wr_rec.signs) ^ (q_i < 0);
  assign app_wide  = SumW'(q_i) + (new_sign ? -SumW'(new_mag) : SumW'(new_mag));
  assign app_o     = sat_app(app_wide);
  assign changed_o = (app_o < 0) != hard_read_i;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pos_in_degree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_i |-> rd_pos_i < DegW'(DegreeMax));

  a_slot_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i && rd_last_i |-> $onehot(
      rd_slot_i
  ));

  a_minima_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_i |-> acc_next.min1 <= acc_next.min2);

  a_q_symmetric :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> q_o >= -AppW'(AppMax));
`endif

endmodule
