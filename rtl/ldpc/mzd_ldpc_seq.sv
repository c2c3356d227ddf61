// =============================================================================
// mzd_ldpc_seq.sv : edge sequencer over layers and iterations
// =============================================================================

module mzd_ldpc_seq
  import mzd_ldpc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // block
    input logic              start_i,
    input logic              stop_i,
    input logic              bg2_i,
    input logic [    ZW-1:0] z_i,
    input logic [  SetW-1:0] set_i,
    input logic [LayerW-1:0] layers_i,
    input logic [ IterW-1:0] iterations_i,

    // edges
    output logic           edge_valid_o,
    output mzd_ldpc_edge_t edge_o,
    input  logic           edge_ready_i
);

  localparam int unsigned WideW = 2 * BgShiftW;

  logic                          running_q;
  logic           [EdgeIdxW-1:0] index_q;
  logic           [EdgeIdxW-1:0] base_q;
  logic           [    DegW-1:0] pos_q;
  logic           [  LayerW-1:0] layer_q;
  logic           [   IterW-1:0] iteration_q;
  logic           [  LayerW-1:0] layers_q;
  logic           [   IterW-1:0] iterations_q;
  logic           [      ZW-1:0] z_q;
  logic           [    SetW-1:0] set_q;

  logic           [    ColW-1:0] rom_col;
  logic                          rom_last;
  logic           [BgShiftW-1:0] rom_shift;
  logic                          iter_last;
  logic                          block_last;

  logic                          fetch_valid_q;
  mzd_ldpc_edge_t                fetch_q;
  logic                          out_valid_q;
  mzd_ldpc_edge_t                out_q;
  logic                          out_move;
  logic                          fetch_move;
  logic                          fetch;

  // ---------------------------------------------------------------------------
  // Edge table
  // ---------------------------------------------------------------------------
  mzd_ldpc_bg_rom u_rom (
      .index_i(index_q),
      .set_i  (set_q),
      .col_o  (rom_col),
      .last_o (rom_last),
      .shift_o(rom_shift)
  );

  assign iter_last  = rom_last && (layer_q == layers_q - 1'b1);
  assign block_last = iter_last && (iteration_q == iterations_q - 1'b1);

  // V mod Z by restoring subtraction, Z at least 2 and V below 2^9
  function automatic logic [ZW-1:0] mod_z(logic [BgShiftW-1:0] value, logic [ZW-1:0] z);
    logic [WideW-1:0] rest;
    rest = WideW'(value);
    for (int step = BgShiftW - 1; step >= 0; step--) begin
      if (rest >= (WideW'(z) << step)) rest = rest - (WideW'(z) << step);
    end
    return ZW'(rest);
  endfunction

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------
  assign out_move   = !out_valid_q || edge_ready_i;
  assign fetch_move = !fetch_valid_q || out_move;
  assign fetch      = running_q && fetch_move;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q    <= 1'b0;
      index_q      <= '0;
      base_q       <= '0;
      pos_q        <= '0;
      layer_q      <= '0;
      iteration_q  <= '0;
      layers_q     <= '0;
      iterations_q <= '0;
      z_q          <= '0;
      set_q        <= '0;
    end else if (start_i) begin
      running_q    <= 1'b1;
      index_q      <= bg2_i ? EdgeIdxW'(Bg2Base) : '0;
      base_q       <= bg2_i ? EdgeIdxW'(Bg2Base) : '0;
      pos_q        <= '0;
      layer_q      <= '0;
      iteration_q  <= '0;
      layers_q     <= layers_i;
      iterations_q <= iterations_i;
      z_q          <= z_i;
      set_q        <= set_i;
    end else if (stop_i) begin
      running_q <= 1'b0;
    end else if (fetch) begin
      if (block_last) begin
        running_q <= 1'b0;
      end
      if (iter_last) begin
        index_q     <= base_q;
        pos_q       <= '0;
        layer_q     <= '0;
        iteration_q <= iteration_q + 1'b1;
      end else if (rom_last) begin
        index_q <= index_q + 1'b1;
        pos_q   <= '0;
        layer_q <= layer_q + 1'b1;
      end else begin
        index_q <= index_q + 1'b1;
        pos_q   <= pos_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fetch and shift stages
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
      out_valid_q   <= 1'b0;
    end else if (start_i || stop_i) begin
      fetch_valid_q <= 1'b0;
      out_valid_q   <= 1'b0;
    end else begin
      if (fetch_move) fetch_valid_q <= fetch;
      if (out_move) out_valid_q <= fetch_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch) begin
      fetch_q.col       <= rom_col;
      fetch_q.shift     <= ZW'(rom_shift);
      fetch_q.pos       <= pos_q;
      fetch_q.layer     <= layer_q;
      fetch_q.iteration <= iteration_q;
      fetch_q.first     <= (pos_q == '0);
      fetch_q.last      <= rom_last;
      fetch_q.iter_last <= iter_last;
    end
    if (out_move && fetch_valid_q) begin
      out_q       <= fetch_q;
      out_q.shift <= mod_z(BgShiftW'(fetch_q.shift), z_q);
    end
  end

  assign edge_valid_o = out_valid_q;
  assign edge_o       = out_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_edge_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || start_i || stop_i)
      edge_valid_o && !edge_ready_i |=> edge_valid_o && $stable(
      edge_o
  ));

  a_shift_below_z :
  assert property (@(posedge clk_i) disable iff (!rst_ni) edge_valid_o |-> edge_o.shift < z_q);

  a_layers_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> layers_i >= LayerW'(LayersFloor) && iterations_i != '0);

  a_index_in_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      running_q |-> index_q < EdgeIdxW'(Bg1Edges + Bg2Edges));
`endif

endmodule
