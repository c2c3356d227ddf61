// =============================================================================
// mzd_ldpc_shift.sv : logarithmic lane shifter with zero fill
// =============================================================================

module mzd_ldpc_shift #(
    parameter  int unsigned InLanes  = 384,
    parameter  int unsigned OutLanes = InLanes,
    parameter  int unsigned LaneW    = 10,
    parameter  int unsigned ShiftW   = $clog2(InLanes + 1),
    // 0 moves lane i + s to lane i, 1 moves lane i to lane i + s
    parameter  bit          Up       = 1'b0,
    localparam int unsigned Lanes    = (InLanes > OutLanes) ? InLanes : OutLanes
) (
    input  logic [  ShiftW-1:0]            shift_i,
    input  logic [ InLanes-1:0][LaneW-1:0] data_i,
    output logic [OutLanes-1:0][LaneW-1:0] data_o
);

  // ---------------------------------------------------------------------------
  // Levels of 2:1 multiplexers
  // ---------------------------------------------------------------------------
  for (genvar level = 0; level <= ShiftW; level++) begin : g_level
    localparam int unsigned Step = (1 << level) >> 1;
    logic [LaneW-1:0] stage[Lanes];

    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      if (level == 0) begin : g_input
        if (lane < InLanes) begin : g_data
          assign stage[lane] = data_i[lane];
        end else begin : g_pad
          assign stage[lane] = '0;
        end
      end else if (!Up && lane + Step < Lanes) begin : g_down
        assign stage[lane] = shift_i[level-1] ? g_level[level-1].stage[lane+Step]
                                              : g_level[level-1].stage[lane];
      end else if (Up && lane >= Step) begin : g_up
        assign stage[lane] = shift_i[level-1] ? g_level[level-1].stage[lane-Step]
                                              : g_level[level-1].stage[lane];
      end else begin : g_fill
        assign stage[lane] = shift_i[level-1] ? '0 : g_level[level-1].stage[lane];
      end
    end
  end

  for (genvar lane = 0; lane < OutLanes; lane++) begin : g_out
    assign data_o[lane] = g_level[ShiftW].stage[lane];
  end

endmodule
