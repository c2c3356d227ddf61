// =============================================================================
// formal_prep_model.sv : slots reserved, counts and tiles finished per cell
// =============================================================================

module formal_prep_model
  import mzd_pkg::*;
#(
    parameter  int unsigned NumCells = 2,
    parameter  int unsigned TileNoW  = 4,
    parameter  int unsigned Latency  = 6,
    localparam int unsigned AgeW     = $clog2(Latency + 1)
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  mzd_cell_state_e [NumCells-1:0]              cell_state_i,
    input  logic            [NumCells-1:0]              restart_i,
    input  logic                                        slot_take_valid_i,
    input  logic            [   CellW-1:0]              slot_take_cell_i,
    input  logic                                        slot_count_valid_i,
    input  logic            [   CellW-1:0]              slot_count_cell_i,
    input  logic                                        ctx_done_valid_i,
    input  logic            [   CellW-1:0]              ctx_done_cell_i,
    output logic            [NumCells-1:0]              take_o,
    output logic            [NumCells-1:0]              count_o,
    output logic            [NumCells-1:0]              done_o,
    output logic            [NumCells-1:0]              keep_o,
    output logic            [NumCells-1:0][        2:0] reserved_o,
    output logic            [NumCells-1:0][TileNoW-1:0] fill_tile_o,
    output logic            [NumCells-1:0]              owed_o,
    output logic            [NumCells-1:0][   AgeW-1:0] age_o,
    output logic            [NumCells-1:0]              due_o
);

  logic [NumCells-1:0][        2:0] reserved_q;
  logic [NumCells-1:0][TileNoW-1:0] fill_tile_q;
  logic [NumCells-1:0]              owed_q;
  logic [NumCells-1:0][   AgeW-1:0] age_q;

  // ===========================================================================
  // Prep events per cell
  // ===========================================================================

  // only an ACTIVE or FAULTED cell keeps a finished tile
  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      take_o[c]  = slot_take_valid_i && slot_take_cell_i == CellW'(c);
      count_o[c] = slot_count_valid_i && slot_count_cell_i == CellW'(c);
      done_o[c]  = ctx_done_valid_i && ctx_done_cell_i == CellW'(c);
      keep_o[c]  = cell_state_i[c] == CellActive || cell_state_i[c] == CellFaulted;
    end
  end

  // ===========================================================================
  // Reserved slots, tile number and header counts
  // ===========================================================================

  // owed_q marks a cell whose newest tile has not yet reported its count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q  <= '0;
      fill_tile_q <= '0;
      owed_q      <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (restart_i[c]) begin
          reserved_q[c]  <= '0;
          fill_tile_q[c] <= '0;
          owed_q[c]      <= 1'b0;
        end else begin
          reserved_q[c] <= reserved_q[c] + 3'(take_o[c]) - 3'(done_o[c]);
          if (done_o[c] && keep_o[c]) begin
            fill_tile_q[c] <= fill_tile_q[c] + 1'b1;
          end
          if (take_o[c]) begin
            owed_q[c] <= 1'b1;
          end else if (count_o[c]) begin
            owed_q[c] <= 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Latency
  // ===========================================================================

  // Cycles since the cell's oldest tile in prep became its oldest, which is at
  // its take or at the finish of the tile before it. A harness that bounds
  // prep finishes a tile of the cell by the cycle in which due_o is set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (restart_i[c] || done_o[c] || reserved_q[c] == '0) begin
          age_q[c] <= '0;
        end else if (age_q[c] < AgeW'(Latency - 1)) begin
          age_q[c] <= age_q[c] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      due_o[c] = reserved_q[c] != '0 && age_q[c] >= AgeW'(Latency - 1);
    end
  end

  assign reserved_o  = reserved_q;
  assign fill_tile_o = fill_tile_q;
  assign owed_o      = owed_q;
  assign age_o       = age_q;

endmodule
