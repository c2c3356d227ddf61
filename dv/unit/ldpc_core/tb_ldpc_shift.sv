// =============================================================================
// tb_ldpc_shift.sv : both rotators over every lifting size and shift
// =============================================================================

`ifndef LDPC_ZMAX
`define LDPC_ZMAX 384
`endif

module tb_ldpc_shift;

  localparam int unsigned Lanes = `LDPC_ZMAX;
  localparam int unsigned LaneW = 10;
  localparam int unsigned ShiftW = $clog2(Lanes + 1);
  localparam int unsigned SetBase[8] = '{2, 3, 5, 7, 9, 11, 13, 15};

  logic [ShiftW-1:0] z;
  logic [ShiftW-1:0] shift;
  logic [ShiftW-1:0] inverse;
  logic [Lanes-1:0][LaneW-1:0] data;
  logic [Lanes-1:0][LaneW-1:0] forward;
  logic [Lanes-1:0][LaneW-1:0] back;

  mzd_ldpc_shift #(
      .Lanes(Lanes),
      .LaneW(LaneW)
  ) u_forward (
      .z_i    (z),
      .shift_i(shift),
      .data_i (data),
      .data_o (forward)
  );

  // the core undoes a shift s with a shift of Z - s
  assign inverse = (shift == '0) ? '0 : z - shift;

  mzd_ldpc_shift #(
      .Lanes(Lanes),
      .LaneW(LaneW)
  ) u_inverse (
      .z_i    (z),
      .shift_i(inverse),
      .data_i (forward),
      .data_o (back)
  );

  int failures = 0;
  int sizes = 0;
  int cases = 0;

  task automatic check(int unsigned size, int unsigned amount);
    z     = ShiftW'(size);
    shift = ShiftW'(amount);
    for (int lane = 0; lane < Lanes; lane++) data[lane] = LaneW'($urandom);
    #1;
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [LaneW-1:0] expected;
      logic [LaneW-1:0] restored;
      expected = (lane < size) ? data[(lane+amount)%size] : '0;
      restored = (lane < size) ? data[lane] : '0;
      if (forward[lane] !== expected || back[lane] !== restored) begin
        if (failures < 10) begin
          $display("FAIL Z %0d shift %0d lane %0d: expected %0h and %0h, seen %0h and %0h", size,
                   amount, lane, expected, restored, forward[lane], back[lane]);
        end
        failures++;
        break;
      end
    end
    cases++;
  endtask

  initial begin
    void'($urandom(17));
    foreach (SetBase[set]) begin
      for (int unsigned size = SetBase[set]; size <= Lanes; size *= 2) begin
        sizes++;
        for (int unsigned amount = 0; amount < size; amount++) check(size, amount);
      end
    end
    $display("lifting sizes %0d, shifts %0d", sizes, cases);
    if (failures == 0) $display("PASS");
    $finish;
  end

endmodule
