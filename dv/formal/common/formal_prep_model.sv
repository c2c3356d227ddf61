// =============================================================================
// formal_prep_model.sv : slots reserved and tiles finished per cell
// =============================================================================

module formal_prep_model
  import mzd_pkg::*;
#(
    parameter int unsigned NumCells = 2,
    parameter int unsigned TileNoW  = 4
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  mzd_cell_state_e [NumCells-1:0]              cell_state_i,
    input  logic            [NumCells-1:0]              restart_i,
    input  logic                                        slot_take_valid_i,
    input  logic            [   CellW-1:0]              slot_take_cell_i,
    input  logic                                        ctx_done_valid_i,
    input  logic            [   CellW-1:0]              ctx_done_cell_i,
    output logic            [NumCells-1:0]              take_o,
    output logic            [NumCells-1:0]              done_o,
    output logic            [NumCells-1:0]              keep_o,
    output logic            [NumCells-1:0][        2:0] reserved_o,
    output logic            [NumCells-1:0][TileNoW-1:0] fill_tile_o
);

  logic [NumCells-1:0][        2:0] reserved_q;
  logic [NumCells-1:0][TileNoW-1:0] fill_tile_q;

  // ===========================================================================
  // Prep events per cell
  // ===========================================================================

  // only an ACTIVE or FAULTED cell keeps a finished tile
  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      take_o[c] = slot_take_valid_i && slot_take_cell_i == CellW'(c);
      done_o[c] = ctx_done_valid_i && ctx_done_cell_i == CellW'(c);
      keep_o[c] = cell_state_i[c] == CellActive || cell_state_i[c] == CellFaulted;
    end
  end

  // ===========================================================================
  // Reserved slots and tile number
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q  <= '0;
      fill_tile_q <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (restart_i[c]) begin
          reserved_q[c]  <= '0;
          fill_tile_q[c] <= '0;
        end else begin
          reserved_q[c] <= reserved_q[c] + 3'(take_o[c]) - 3'(done_o[c]);
          if (done_o[c] && keep_o[c]) begin
            fill_tile_q[c] <= fill_tile_q[c] + 1'b1;
          end
        end
      end
    end
  end

  assign reserved_o  = reserved_q;
  assign fill_tile_o = fill_tile_q;

endmodule
