// =============================================================================
// mzd_ldpc_rotate.sv : cyclic lane rotator modulo Z
// =============================================================================

module mzd_ldpc_rotate #(
    parameter  int unsigned Lanes  = 384,
    parameter  int unsigned LaneW  = 10,
    localparam int unsigned ShiftW = $clog2(Lanes + 1)
) (
    input  logic [ShiftW-1:0]            z_i,
    input  logic [ShiftW-1:0]            shift_i,
    input  logic [ Lanes-1:0][LaneW-1:0] data_i,
    output logic [ Lanes-1:0][LaneW-1:0] data_o
);

  logic [ShiftW-1:0]            wrap;
  logic [ Lanes-1:0][LaneW-1:0] down;
  logic [ Lanes-1:0][LaneW-1:0] up;

  // Lane i takes lane i + s while i + s stays below Z, else lane i + s - Z.
  // The first comes from a shift down by s, the second from a shift up by Z - s.
  assign wrap = z_i - shift_i;

  // ---------------------------------------------------------------------------
  // Shifts by s and Z - s
  // ---------------------------------------------------------------------------
  mzd_ldpc_shift #(
      .InLanes(Lanes),
      .LaneW  (LaneW),
      .ShiftW (ShiftW),
      .Up     (1'b0)
  ) u_down (
      .shift_i(shift_i),
      .data_i (data_i),
      .data_o (down)
  );

  mzd_ldpc_shift #(
      .InLanes(Lanes),
      .LaneW  (LaneW),
      .ShiftW (ShiftW),
      .Up     (1'b1)
  ) u_up (
      .shift_i(wrap),
      .data_i (data_i),
      .data_o (up)
  );

  // ---------------------------------------------------------------------------
  // Merge
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_merge
    always_comb begin
      if (ShiftW'(lane) < wrap) begin
        data_o[lane] = down[lane];
      end else if (ShiftW'(lane) < z_i) begin
        data_o[lane] = up[lane];
      end else begin
        data_o[lane] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A shift of Z or more is not checked here, because the core asserts its own shifts.
  initial begin
    a_lanes_fit : assert (Lanes < (1 << ShiftW));
  end
`endif

endmodule
