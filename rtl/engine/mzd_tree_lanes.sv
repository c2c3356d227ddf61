// =============================================================================
// mzd_tree_lanes.sv : residual, square and cost of 16 children
// =============================================================================

module mzd_tree_lanes
  import mzd_pkg::*;
  import mzd_tree_pkg::*;
#(
    parameter  int unsigned Level = 0,
    parameter  int unsigned Slots = 2,
    localparam int unsigned Terms = (Level > 0) ? Level : 1
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         advance_i,
    input  logic                                         in_valid_i,
    input  mzd_tree_batch_t                              in_batch_i,
    input  logic            [        KW-1:0]             in_base_i,
    input  logic            [     Slots-1:0]             in_slot_i,
    input  logic            [     CostW-1:0]             in_cost_i  [Slots],
    input  logic            [     Terms-1:0][LevelW-1:0] in_level_i [Slots],
    input  logic signed     [   WeightW-1:0]             weight_i   [Terms],
    input  logic signed     [      ResW-1:0]             own_i      [Lanes],
    input  logic            [PriorCostW-1:0]             prior_i    [Lanes],
    output logic                                         out_valid_o,
    output mzd_tree_batch_t                              out_batch_o,
    output mzd_tree_elem_t                               out_elem_o [Lanes]
);

  localparam bit HasTerms = (Level > 0);

  logic signed     [      ResW-1:0] own_late_q  [Lanes];
  logic            [PriorCostW-1:0] prior_mid_q [Lanes];
  logic            [PriorCostW-1:0] prior_late_q[Lanes];

  // ===========================================================================
  // Interference of each parent
  // ===========================================================================

  logic                             b2_valid_q;
  mzd_tree_batch_t                  b2_q;
  logic            [        KW-1:0] b2_base_q;
  logic            [     Slots-1:0] b2_slot_q;
  logic            [     CostW-1:0] b2_cost_q   [Slots];
  logic signed     [     TermW-1:0] b2_term_q   [Slots] [Terms];

  // 2 l'_qp * i_p as four gated shifts of the weight
  always_ff @(posedge clk_i) begin
    logic signed [TermW-1:0] term;
    if (advance_i) begin
      for (int u = 0; u < Slots; u++) begin
        for (int p = 0; p < Terms; p++) begin
          term = '0;
          for (int k = 0; k < LevelW; k++) begin
            term = term + ((TermW'(weight_i[p]) <<< k) & {TermW{in_level_i[u][p][k]}});
          end
          b2_term_q[u][p] <= term;
        end
      end
      b2_q      <= in_batch_i;
      b2_base_q <= in_base_i;
      b2_slot_q <= in_slot_i;
      b2_cost_q <= in_cost_i;
    end
  end

  logic                        b3_valid_q;
  mzd_tree_batch_t             b3_q;
  logic            [   KW-1:0] b3_base_q;
  logic            [Slots-1:0] b3_slot_q;
  logic            [CostW-1:0] b3_cost_q  [Slots];
  logic signed     [ ResW-1:0] b3_sum_q   [Slots] [2];

  always_ff @(posedge clk_i) begin
    logic signed [ResW-1:0] sum;
    if (advance_i) begin
      for (int u = 0; u < Slots; u++) begin
        for (int h = 0; h < 2; h++) begin
          sum = '0;
          for (int p = 0; p < Terms; p++) begin
            if (HasTerms && (p >> 2) == h) sum = sum + ResW'(b2_term_q[u][p]);
          end
          b3_sum_q[u][h] <= sum;
        end
      end
      b3_q      <= b2_q;
      b3_base_q <= b2_base_q;
      b3_slot_q <= b2_slot_q;
      b3_cost_q <= b2_cost_q;
    end
  end

  // the batches of one vector are still in flight when the next vector starts
  always_ff @(posedge clk_i) begin
    if (advance_i && b2_valid_q && b2_q.first) begin
      own_late_q  <= own_i;
      prior_mid_q <= prior_i;
    end
  end

  // ===========================================================================
  // Lanes: residual, square, cost
  // ===========================================================================

  logic                        b4_valid_q;
  mzd_tree_batch_t             b4_q;
  logic            [   KW-1:0] b4_base_q;
  logic            [Lanes-1:0] b4_lane_q;
  logic            [CostW-1:0] b4_cost_q  [Slots];
  logic signed     [ ResW-1:0] b4_res_q   [Lanes];

  always_ff @(posedge clk_i) begin
    int unsigned u;
    if (advance_i) begin
      for (int l = 0; l < Lanes; l++) begin
        u = l >> b3_q.bits;
        if (u < Slots) begin
          b4_lane_q[l] <= b3_slot_q[u];
          b4_res_q[l]  <= b3_sum_q[u][0] + b3_sum_q[u][1] + own_late_q[l];
        end else begin
          b4_lane_q[l] <= 1'b0;
          b4_res_q[l]  <= own_late_q[l];
        end
      end
      b4_q      <= b3_q;
      b4_base_q <= b3_base_q;
      b4_cost_q <= b3_cost_q;
    end
  end

  logic                        b5_valid_q;
  mzd_tree_batch_t             b5_q;
  logic            [   KW-1:0] b5_base_q;
  logic            [Lanes-1:0] b5_lane_q;
  logic            [CostW-1:0] b5_cost_q  [Slots];
  logic            [ MagW-1:0] b5_mag_q   [Lanes];
  logic            [Lanes-1:0] b5_big_q;

  // |e| rounded half up to MagFrac bits: -e + h is ~e + h + 1
  always_ff @(posedge clk_i) begin
    // verilator lint_off UNUSEDSIGNAL
    // the bits below MagShift are rounded away
    logic [ResW-1:0] rounded;
    // verilator lint_on UNUSEDSIGNAL
    logic            negative;
    if (advance_i) begin
      for (int l = 0; l < Lanes; l++) begin
        negative = b4_res_q[l][ResW-1];
        rounded  = (negative ? ~b4_res_q[l] : b4_res_q[l])
                 + ResW'(negative ? (1 << (MagShift - 1)) + 1 : (1 << (MagShift - 1)));
        b5_mag_q[l] <= rounded[MagShift+:MagW];
        b5_big_q[l] <= |rounded[ResW-1:MagShift+MagW];
      end
      b5_q      <= b4_q;
      b5_base_q <= b4_base_q;
      b5_lane_q <= b4_lane_q;
      b5_cost_q <= b4_cost_q;
    end
  end

  logic                          b6_valid_q;
  mzd_tree_batch_t               b6_q;
  logic            [     KW-1:0] b6_base_q;
  logic            [  Lanes-1:0] b6_lane_q;
  logic            [  CostW-1:0] b6_cost_q  [Slots];
  logic            [  CostW-1:0] b6_step_q  [Lanes];
  logic            [  Lanes-1:0] b6_big_q;
  logic            [SquareW-1:0] square     [Lanes];

  // The 16 squarers are written as rows of m_i * m_j with i <= j, because a
  // plain multiply builds both halves of the symmetric partial product array.
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      square[l] = '0;
      for (int i = 0; i < MagW; i++) begin
        square[l] = square[l] + (((SquareW'(b5_mag_q[l] >> (i + 1)) << (2 * i + 2))
                                  | (SquareW'(1) << (2 * i))) & {SquareW{b5_mag_q[l][i]}});
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int l = 0; l < Lanes; l++) begin
        b6_step_q[l] <= square[l][SquareShift+:CostW];
      end
      b6_big_q  <= b5_big_q;
      b6_q      <= b5_q;
      b6_base_q <= b5_base_q;
      b6_lane_q <= b5_lane_q;
      b6_cost_q <= b5_cost_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i && b5_valid_q && b5_q.first) begin
      prior_late_q <= prior_mid_q;
    end
  end

  logic            b7_valid_q;
  mzd_tree_batch_t b7_q;
  mzd_tree_elem_t  b7_elem_q  [Lanes];

  always_ff @(posedge clk_i) begin
    int unsigned u;
    logic [CostW+1:0] total;
    if (advance_i) begin
      for (int l = 0; l < Lanes; l++) begin
        u     = l >> b6_q.bits;
        total = (CostW + 2)'(b6_step_q[l]) + (CostW + 2)'(prior_late_q[l]);
        if (u < Slots) begin
          total = total + (CostW + 2)'(b6_cost_q[u]);
        end
        b7_elem_q[l].valid <= b6_lane_q[l];
        b7_elem_q[l].cost  <= (b6_big_q[l] || total > (CostW + 2)'(CostMax)) ? CostMax
                                                                              : total[CostW-1:0];
        b7_elem_q[l].child <= (ChildW'(b6_base_q) << b6_q.bits) + ChildW'(l);
      end
      b7_q <= b6_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b2_valid_q <= 1'b0;
      b3_valid_q <= 1'b0;
      b4_valid_q <= 1'b0;
      b5_valid_q <= 1'b0;
      b6_valid_q <= 1'b0;
      b7_valid_q <= 1'b0;
    end else if (advance_i) begin
      b2_valid_q <= in_valid_i;
      b3_valid_q <= b2_valid_q;
      b4_valid_q <= b3_valid_q;
      b5_valid_q <= b4_valid_q;
      b6_valid_q <= b5_valid_q;
      b7_valid_q <= b6_valid_q;
    end
  end

  assign out_valid_o = b7_valid_q;
  assign out_batch_o = b7_q;
  assign out_elem_o  = b7_elem_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_slots_in_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> in_slot_i[0] || !in_batch_i.first);

  a_lane_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(out_batch_o));
`endif

endmodule
