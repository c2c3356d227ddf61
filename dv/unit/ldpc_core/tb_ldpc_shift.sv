// =============================================================================
// tb_ldpc_shift.sv : rotators and zero-fill shifters over every shift
// =============================================================================

`ifndef LDPC_ZMAX
`define LDPC_ZMAX 384
`endif

module tb_ldpc_shift;

  localparam int unsigned Lanes = `LDPC_ZMAX;
  localparam int unsigned LaneW = 10;
  localparam int unsigned ShiftW = $clog2(Lanes + 1);
  localparam int unsigned BeatLanes = 32;
  localparam int unsigned BeatShiftW = $clog2(BeatLanes);
  localparam int unsigned SetBase[8] = '{2, 3, 5, 7, 9, 11, 13, 15};

  logic [    ShiftW-1:0]            z;
  logic [    ShiftW-1:0]            shift;
  logic [    ShiftW-1:0]            inverse;
  logic [     Lanes-1:0][LaneW-1:0] data;
  logic [     Lanes-1:0][LaneW-1:0] forward;
  logic [     Lanes-1:0][LaneW-1:0] back;

  logic [    ShiftW-1:0]            lane_shift;
  logic [BeatShiftW-1:0]            beat_shift;
  logic [ BeatLanes-1:0][LaneW-1:0] beat;
  logic [ BeatLanes-1:0][LaneW-1:0] beat_down;
  logic [ BeatLanes-1:0][LaneW-1:0] beat_up;
  logic [     Lanes-1:0][LaneW-1:0] word_up;
  logic [ BeatLanes-1:0][LaneW-1:0] word_down;

  // ===========================================================================
  // Rotators as the core uses them
  // ===========================================================================
  mzd_ldpc_rotate #(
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

  mzd_ldpc_rotate #(
      .Lanes(Lanes),
      .LaneW(LaneW)
  ) u_inverse (
      .z_i    (z),
      .shift_i(inverse),
      .data_i (forward),
      .data_o (back)
  );

  // ===========================================================================
  // Zero-fill shifters in the shapes of rate recovery and output
  // ===========================================================================
  mzd_ldpc_shift #(
      .InLanes(BeatLanes),
      .LaneW  (LaneW),
      .ShiftW (BeatShiftW),
      .Up     (1'b0)
  ) u_beat_down (
      .shift_i(beat_shift),
      .data_i (beat),
      .data_o (beat_down)
  );

  mzd_ldpc_shift #(
      .InLanes(BeatLanes),
      .LaneW  (LaneW),
      .ShiftW (BeatShiftW),
      .Up     (1'b1)
  ) u_beat_up (
      .shift_i(beat_shift),
      .data_i (beat),
      .data_o (beat_up)
  );

  mzd_ldpc_shift #(
      .InLanes (BeatLanes),
      .OutLanes(Lanes),
      .LaneW   (LaneW),
      .ShiftW  (ShiftW),
      .Up      (1'b1)
  ) u_word_up (
      .shift_i(lane_shift),
      .data_i (beat),
      .data_o (word_up)
  );

  mzd_ldpc_shift #(
      .InLanes (Lanes),
      .OutLanes(BeatLanes),
      .LaneW   (LaneW),
      .ShiftW  (ShiftW),
      .Up      (1'b0)
  ) u_word_down (
      .shift_i(lane_shift),
      .data_i (data),
      .data_o (word_down)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================
  int failures = 0;
  int sizes = 0;
  int cases = 0;
  int fill_cases = 0;

  task automatic report(string name, int unsigned amount, int unsigned lane,
                        logic [LaneW-1:0] expected, logic [LaneW-1:0] seen);
    if (failures < 10) begin
      $display("FAIL %s shift %0d lane %0d: expected %0h, seen %0h", name, amount, lane, expected,
               seen);
    end
    failures++;
  endtask

  function automatic logic [LaneW-1:0] beat_lane(int position);
    return (position >= 0 && position < BeatLanes) ? beat[position] : '0;
  endfunction

  function automatic logic [LaneW-1:0] word_lane(int position);
    return (position >= 0 && position < Lanes) ? data[position] : '0;
  endfunction

  task automatic check_rotation(int unsigned size, int unsigned amount);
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

  task automatic check_fill(int unsigned amount);
    lane_shift = ShiftW'(amount);
    beat_shift = BeatShiftW'(amount);
    for (int lane = 0; lane < Lanes; lane++) data[lane] = LaneW'($urandom);
    for (int lane = 0; lane < BeatLanes; lane++) beat[lane] = LaneW'($urandom);
    #1;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (word_up[lane] !== beat_lane(lane - amount)) begin
        report("word up", amount, lane, beat_lane(lane - amount), word_up[lane]);
        break;
      end
    end
    for (int lane = 0; lane < BeatLanes; lane++) begin
      if (word_down[lane] !== word_lane(lane + amount)) begin
        report("word down", amount, lane, word_lane(lane + amount), word_down[lane]);
        break;
      end
      if (amount < BeatLanes && beat_down[lane] !== beat_lane(lane + amount)) begin
        report("beat down", amount, lane, beat_lane(lane + amount), beat_down[lane]);
        break;
      end
      if (amount < BeatLanes && beat_up[lane] !== beat_lane(lane - amount)) begin
        report("beat up", amount, lane, beat_lane(lane - amount), beat_up[lane]);
        break;
      end
    end
    fill_cases++;
  endtask

  initial begin
    void'($urandom(17));
    foreach (SetBase[set]) begin
      for (int unsigned size = SetBase[set]; size <= Lanes; size *= 2) begin
        sizes++;
        for (int unsigned amount = 0; amount < size; amount++) check_rotation(size, amount);
      end
    end
    $display("lifting sizes %0d, shifts %0d", sizes, cases);
    for (int unsigned amount = 0; amount < (1 << ShiftW); amount++) check_fill(amount);
    $display("zero-fill shift amounts %0d", fill_cases);
    if (failures == 0) $display("PASS");
    $finish;
  end

endmodule
