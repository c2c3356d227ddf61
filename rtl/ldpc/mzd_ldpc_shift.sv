// =============================================================================
// mzd_ldpc_shift.sv : cyclic lane rotator modulo Z
// =============================================================================

module mzd_ldpc_shift #(
    parameter  int unsigned Lanes  = 384,
    parameter  int unsigned LaneW  = 10,
    localparam int unsigned ShiftW = $clog2(Lanes + 1)
) (
    input  logic [ShiftW-1:0]            z_i,
    input  logic [ShiftW-1:0]            shift_i,
    input  logic [ Lanes-1:0][LaneW-1:0] data_i,
    output logic [ Lanes-1:0][LaneW-1:0] data_o
);

  localparam int unsigned Levels = ShiftW;

  logic [ShiftW-1:0] wrap;

  // Lane i takes lane i + s while i + s stays below Z, else lane i + s - Z.
  // The first comes from a shift down by s, the second from a shift up by Z - s.
  assign wrap = z_i - shift_i;

  // ---------------------------------------------------------------------------
  // Shift down by s
  // ---------------------------------------------------------------------------
  for (genvar level = 0; level <= Levels; level++) begin : g_down
    localparam int unsigned Step = (1 << level) >> 1;
    logic [LaneW-1:0] stage[Lanes];

    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      if (level == 0) begin : g_input
        assign stage[lane] = data_i[lane];
      end else if (lane + Step < Lanes) begin : g_take
        assign stage[lane] = shift_i[level-1] ? g_down[level-1].stage[lane+Step]
                                              : g_down[level-1].stage[lane];
      end else begin : g_fill
        assign stage[lane] = shift_i[level-1] ? '0 : g_down[level-1].stage[lane];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shift up by Z - s
  // ---------------------------------------------------------------------------
  for (genvar level = 0; level <= Levels; level++) begin : g_up
    localparam int unsigned Step = (1 << level) >> 1;
    logic [LaneW-1:0] stage[Lanes];

    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      if (level == 0) begin : g_input
        assign stage[lane] = data_i[lane];
      end else if (lane >= Step) begin : g_take
        assign stage[lane] = wrap[level-1] ? g_up[level-1].stage[lane-Step]
                                           : g_up[level-1].stage[lane];
      end else begin : g_fill
        assign stage[lane] = wrap[level-1] ? '0 : g_up[level-1].stage[lane];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Merge
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_merge
    always_comb begin
      if (ShiftW'(lane) < wrap) begin
        data_o[lane] = g_down[Levels].stage[lane];
      end else if (ShiftW'(lane) < z_i) begin
        data_o[lane] = g_up[Levels].stage[lane];
      end else begin
        data_o[lane] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // shifts of Z or more have no meaning; the core checks its shifts
  initial begin
    a_lanes_fit : assert (Lanes < (1 << ShiftW));
  end
`endif

endmodule
