// =============================================================================
// mzd_ldpc_k0.sv : starting position k0 of a redundancy version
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
    output logic               done_o,
    output logic [   NcbW-1:0] k0_o,
    output logic [ChAddrW-1:0] word_o
);

  localparam int unsigned NumW = NcbW + 8;
  localparam int unsigned QuotW = 6;
  localparam int unsigned StepW = 3;

  logic [ NumW-1:0] rest_q;
  logic [ NumW-1:0] divisor_q;
  logic [ NcbW-1:0] k0_q;
  logic [QuotW-1:0] quotient_q;
  logic [   ZW-1:0] z_q;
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
      rest_q     <= numerator(bg2_i, rv_i, ncb_i);
      divisor_q  <= divisor(bg2_i, z_i) << (QuotW - 1);
      k0_q       <= '0;
      quotient_q <= '0;
      z_q        <= z_i;
    end else if (step_q != '0) begin
      if (rest_q >= divisor_q) begin
        rest_q     <= rest_q - divisor_q;
        k0_q       <= k0_q + (NcbW'(z_q) << (step_q - 1'b1));
        quotient_q <= quotient_q | (QuotW'(1) << (step_q - 1'b1));
      end
      divisor_q <= divisor_q >> 1;
    end
  end

  assign done_o = (step_q == '0);
  assign k0_o   = k0_q;
  assign word_o = ChAddrW'(quotient_q);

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
