// =============================================================================
// mzd_ldpc_seq.sv : proof model of the edge sequencer
// =============================================================================

// Edges of any graph with 3 to 19 distinct columns per layer, one per cycle
// while the core takes them, as the real sequencer gives them. Layer,
// iteration and flags follow the real walk. LDPC_FORMAL_SHORT_LAYERS gives
// every layer 3 edges out of columns 0 to 7, so that a short run reaches
// later iterations.
module mzd_ldpc_seq
  import mzd_ldpc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic              start_i,
    input logic              stop_i,
    // verilator lint_off UNUSEDSIGNAL
    input logic              bg2_i,
    input logic [    ZW-1:0] z_i,
    input logic [  SetW-1:0] set_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [LayerW-1:0] layers_i,
    input logic [ IterW-1:0] iterations_i,

    output logic           edge_valid_o,
    output mzd_ldpc_edge_t edge_o,
    input  logic           edge_ready_i
);

  localparam int unsigned DegreeMin = 3;
`ifdef LDPC_FORMAL_SHORT_LAYERS
  localparam int unsigned Columns = 8;
`else
  localparam int unsigned Columns = Bg1Cols;
`endif

  logic                         running_q;
  logic           [   DegW-1:0] pos_q;
  logic           [ LayerW-1:0] layer_q;
  logic           [  IterW-1:0] iteration_q;
  logic           [ LayerW-1:0] layers_q;
  logic           [  IterW-1:0] iterations_q;
  logic           [     ZW-1:0] z_q;
  logic           [Columns-1:0] used_q;
  logic                         out_valid_q;
  mzd_ldpc_edge_t               out_q;
  logic                         move;
  logic                         emit;
  logic                         iter_last;

  // left undriven on purpose, the proof scripts turn them into free inputs
  logic           [   ColW-1:0] free_col;
  logic           [     ZW-1:0] free_shift;
  logic                         free_last;

  assign move      = !out_valid_q || edge_ready_i;
  assign emit      = running_q && move;
  assign iter_last = free_last && (layer_q == layers_q - 1'b1);

  // ===========================================================================
  // Edge choice
  // ===========================================================================
  always_comb begin
    if (emit) begin
      assume (free_col < ColW'(Columns));
      assume (!used_q[free_col]);
      assume (free_shift < z_q);
      if (pos_q < DegW'(DegreeMin - 1)) assume (!free_last);
      if (pos_q == DegW'(DegreeMax - 1)) assume (free_last);
`ifdef LDPC_FORMAL_SHORT_LAYERS
      if (pos_q == DegW'(DegreeMin - 1)) assume (free_last);
`endif
    end
  end

  // ===========================================================================
  // Walk
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q    <= 1'b0;
      pos_q        <= '0;
      layer_q      <= '0;
      iteration_q  <= '0;
      layers_q     <= '0;
      iterations_q <= '0;
      z_q          <= '0;
      used_q       <= '0;
      out_valid_q  <= 1'b0;
    end else if (start_i) begin
      running_q    <= 1'b1;
      pos_q        <= '0;
      layer_q      <= '0;
      iteration_q  <= '0;
      layers_q     <= layers_i;
      iterations_q <= iterations_i;
      z_q          <= z_i;
      used_q       <= '0;
      out_valid_q  <= 1'b0;
    end else if (stop_i) begin
      running_q   <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (move) out_valid_q <= emit;
      if (emit) begin
        if (iter_last && iteration_q == iterations_q - 1'b1) running_q <= 1'b0;
        if (free_last) begin
          pos_q  <= '0;
          used_q <= '0;
          if (iter_last) begin
            layer_q     <= '0;
            iteration_q <= iteration_q + 1'b1;
          end else begin
            layer_q <= layer_q + 1'b1;
          end
        end else begin
          pos_q            <= pos_q + 1'b1;
          used_q[free_col] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      out_q.col       <= free_col;
      out_q.shift     <= free_shift;
      out_q.pos       <= pos_q;
      out_q.layer     <= layer_q;
      out_q.iteration <= iteration_q;
      out_q.first     <= (pos_q == '0);
      out_q.last      <= free_last;
      out_q.iter_last <= iter_last;
    end
  end

  assign edge_valid_o = out_valid_q;
  assign edge_o       = out_q;

endmodule
