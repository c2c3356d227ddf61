// =============================================================================
// mzd_sched_rr.sv : round-robin pick after the last grant
// =============================================================================

module mzd_sched_rr #(
    parameter  int unsigned Width  = 8,
    localparam int unsigned IndexW = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [ Width-1:0] req_i,
    input  logic [IndexW-1:0] last_i,
    output logic              valid_o,
    output logic [IndexW-1:0] pick_o
);

  logic [ Width-1:0] upper;
  logic [IndexW-1:0] upper_pick;
  logic [IndexW-1:0] lower_pick;

  // requests above the last grant
  always_comb begin
    for (int unsigned i = 0; i < Width; i++) begin
      upper[i] = req_i[i] && (IndexW'(i) > last_i);
    end
  end

  // lowest index of each group
  always_comb begin
    upper_pick = '0;
    lower_pick = '0;
    for (int i = Width - 1; i >= 0; i--) begin
      if (upper[i]) begin
        upper_pick = IndexW'(i);
      end
      if (req_i[i]) begin
        lower_pick = IndexW'(i);
      end
    end
  end

  assign valid_o = |req_i;
  assign pick_o  = (|upper) ? upper_pick : lower_pick;

endmodule
