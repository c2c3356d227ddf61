// =============================================================================
// mzd_chol_chain.sv : slot-shifted register chain of one value
// =============================================================================

module mzd_chol_chain
  import mzd_chol_pkg::*;
#(
    parameter int unsigned Depth = 1,
    parameter int unsigned Kind  = KindA,
    parameter int unsigned Phase = 0
) (
    input  logic                         clk_i,
    input  logic                         advance_i,
    input  logic [PhaseW-1:0]            phase_i,
    // verilator lint_off UNUSEDSIGNAL
    // narrow kinds keep only their own field of the word
    input  logic [ WordW-1:0]            word_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic [ Depth-1:0][WordW-1:0] tap_o
);

  localparam int unsigned StoreW = kind_bits(Kind);
  localparam logic [PhaseW-1:0] WritePhase = PhaseW'(Phase);
  localparam logic [PhaseW-1:0] LastPhase = '1;

  logic [StoreW-1:0] stage_q[Depth];
  logic [StoreW-1:0] store;

  // ---------------------------------------------------------------------------
  // Packing
  // ---------------------------------------------------------------------------
  always_comb begin
    case (Kind)
      KindL:   store = StoreW'(word_i[LShift+:LW]);
      default: store = StoreW'(word_i);
    endcase
  end

  for (genvar k = 0; k < Depth; k++) begin : g_tap
    if (Kind == KindL) begin : g_l
      assign tap_o[k] = {{(WordW - LW - LShift) {stage_q[k][StoreW-1]}}, stage_q[k], LShift'(0)};
    end else if (Kind == KindF) begin : g_f
      assign tap_o[k] = {{(WordW - StoreW) {stage_q[k][StoreW-1]}}, stage_q[k]};
    end else begin : g_plain
      assign tap_o[k] = WordW'(stage_q[k]);
    end
  end

  // ---------------------------------------------------------------------------
  // Chain
  // ---------------------------------------------------------------------------
  // A value moves one position at every slot boundary, so readers find the
  // value of their own vector at a position fixed by the schedule.
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      if (phase_i == LastPhase) begin
        for (int k = Depth - 1; k > 0; k--) begin
          stage_q[k] <= stage_q[k-1];
        end
      end
      if (phase_i == WritePhase) begin
        stage_q[0] <= store;
      end
    end
  end

endmodule
