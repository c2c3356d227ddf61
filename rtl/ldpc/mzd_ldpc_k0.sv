// =============================================================================
// mzd_ldpc_k0.sv : filler gap and starting position k0 of a block
// =============================================================================

module mzd_ldpc_k0
  import mzd_ldpc_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
    input  logic               bg2_i,
    input  logic [        1:0] rv_i,
    input  logic [   NcbW-1:0] ncb_i,
    input  logic [     ZW-1:0] z_i,
    input  logic [FillerW-1:0] fillers_i,
    output logic               done_o,
    // the filler gap of the buffer, and the first position of the LLRs
    output logic [   NcbW-1:0] gap_start_o,
    output logic [   NcbW-1:0] gap_end_o,
    output logic [ChAddrW-1:0] gap_word_o,
    output logic [   NcbW-1:0] start_o,
    output logic [ChAddrW-1:0] start_word_o
);

  localparam int unsigned NumW = NcbW + 8;
  localparam int unsigned QuotW = 6;
  localparam int unsigned StepW = 3;

  logic [ NumW-1:0] rest_q;
  logic [ NumW-1:0] divisor_q;
  logic [ NcbW-1:0] k0_q;
  logic [QuotW-1:0] quotient_q;
  logic [   ZW-1:0] z_q;
  logic [ NcbW-1:0] ncb_q;
  logic [ NcbW-1:0] gap_start_q;
  logic [ NcbW-1:0] gap_end_q;
  logic [ChAddrW-1:0] gap_word_q;
  logic [StepW-1:0] step_q;

  // n Ncb and d Z of Table 5.4.2.1-2, by shifts and adds
  function automatic logic [NumW-1:0] numerator(logic bg2, logic [1:0] rv, logic [NcbW-1:0] ncb);
    logic [NumW-1:0] value;
    value = NumW'(ncb);
    unique case ({
      bg2, rv
    })
      3'b001:  return (value << 4) + value;
      3'b010:  return (value << 5) + value;
      3'b011:  return (value << 5) + (value << 4) + (value << 3);
      3'b101:  return (value << 3) + (value << 2) + value;
      3'b110:  return (value << 4) + (value << 3) + value;
      3'b111:  return (value << 5) + (value << 3) + (value << 1) + value;
      default: return '0;
    endcase
  endfunction

  function automatic logic [NumW-1:0] divisor(logic bg2, logic [ZW-1:0] z);
    logic [NumW-1:0] value;
    value = NumW'(z);
    return bg2 ? (value << 5) + (value << 4) + (value << 1) : (value << 6) + (value << 1);
  endfunction

  // k0 = floor(n Ncb / (d Z)) Z: every quotient bit adds Z at its weight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (start_i) begin
      step_q <= StepW'(QuotW);
    end else if (step_q != '0) begin
      step_q <= step_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rest_q      <= numerator(bg2_i, rv_i, ncb_i);
      divisor_q   <= divisor(bg2_i, z_i) << (QuotW - 1);
      k0_q        <= '0;
      quotient_q  <= '0;
      z_q         <= z_i;
      ncb_q       <= ncb_i;
      gap_end_q   <= NcbW'(k_of(bg2_i, z_i)) - (NcbW'(z_i) << 1);
      gap_start_q <= NcbW'(k_of(bg2_i, z_i)) - NcbW'(fillers_i) - (NcbW'(z_i) << 1);
      gap_word_q  <= bg2_i ? ChAddrW'(Bg2Kb - 2) : ChAddrW'(Bg1Kb - 2);
    end else if (step_q != '0) begin
      if (rest_q >= divisor_q) begin
        rest_q     <= rest_q - divisor_q;
        k0_q       <= k0_q + (NcbW'(z_q) << (step_q - 1'b1));
        quotient_q <= quotient_q | (QuotW'(1) << (step_q - 1'b1));
      end
      divisor_q <= divisor_q >> 1;
    end
  end

  assign done_o      = (step_q == '0);
  assign gap_start_o = gap_start_q;
  assign gap_end_o   = gap_end_q;
  assign gap_word_o  = gap_word_q;

  // k0 inside the filler gap starts after it, at position 0 if the gap ends
  // the buffer
  always_comb begin
    start_o      = k0_q;
    start_word_o = ChAddrW'(quotient_q);
    if (k0_q >= gap_start_q && k0_q < gap_end_q) begin
      start_o      = gap_end_q;
      start_word_o = gap_word_q;
    end
    if (start_o == ncb_q) begin
      start_o      = '0;
      start_word_o = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // n / d is below 1, so the quotient stays below Ncb / Z, at most 66
  a_quotient_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_q == StepW'(QuotW) |-> rest_q < (divisor_q << 1));
`endif

endmodule
