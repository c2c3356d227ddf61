// =============================================================================
// mzd_chol_pkg.sv : internal formats of mzd_chol
// =============================================================================

package mzd_chol_pkg;

  import mzd_pkg::*;

  // ===========================================================================
  // Formats
  // ===========================================================================

  // Every chain word holds Q15.20. Factor entries, z and s use the L range
  // (Q9.16) inside it, r words pack flag, exponent and mantissa.
  localparam int unsigned WordW = 36;
  localparam int unsigned WordFrac = 20;
  localparam int unsigned LW = 26;
  localparam int unsigned LFrac = 16;
  localparam int unsigned LShift = WordFrac - LFrac;
  localparam int unsigned MantW = 20;  // unsigned Q1.19
  localparam int unsigned MantFrac = 19;
  localparam int unsigned ExpW = 6;  // signed, r = mant * 2^-exp
  localparam int unsigned ScaleW = ExpW + MantW;
  localparam int unsigned RW = 1 + ScaleW;
  localparam int unsigned XW = 20;  // normalized pivot, Q2.18
  localparam int unsigned XFrac = 18;
  localparam int unsigned RomIndexW = 9;
  localparam int unsigned RomW = 20;
  localparam int unsigned C3Frac = 20;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned PhaseW = 3;
  localparam int unsigned LowerN = DimMax * (DimMax + 1) / 2;

  // scale lane shifts: (Q15.20 * Q1.19) down to L or factor format
  localparam int unsigned SclBaseL = WordFrac + MantFrac - LFrac;
  localparam int unsigned SclBaseF = WordFrac + MantFrac - FactorFrac;

  // ===========================================================================
  // Chain kinds
  // ===========================================================================

  localparam int unsigned KindA = 0;
  localparam int unsigned KindL = 1;
  localparam int unsigned KindR = 2;
  localparam int unsigned KindF = 3;

  function automatic int unsigned kind_bits(input int unsigned kind);
    case (kind)
      KindL:   return LW;
      KindR:   return RW;
      KindF:   return FactorW;
      default: return WordW;
    endcase
  endfunction

  // ===========================================================================
  // Job slot
  // ===========================================================================

  typedef logic [RW-1:0] rword_t;

  typedef struct packed {
    logic [LowerN-1:0][GramW-1:0] lower;
    rword_t                       sigma;
  } job_store_t;

endpackage
