// =============================================================================
// mzd_prep_pkg.sv : prep internal formats and solver instruction
// =============================================================================

package mzd_prep_pkg;

  // ===========================================================================
  // Gram stage
  // ===========================================================================

  localparam int unsigned GramAccW = 37;  // exact sum, 22 fractional bits
  localparam int unsigned GramAccFrac = 2 * mzd_pkg::SampleFrac;
  localparam int unsigned GramRound = GramAccFrac - mzd_pkg::GramFrac;
  localparam int unsigned NumGramAcc = 16;  // 4 diagonal, 6 complex upper

  // ===========================================================================
  // Solver formats
  // ===========================================================================

  localparam int unsigned MatW = 42;  // G + 2 sigma^2 I, 22 fractional bits
  localparam int unsigned OpW = 32;  // register file, each of re and im
  localparam int unsigned ScaledFrac = 30;  // M, U, D after normalization
  localparam int unsigned UnitFrac = 18;  // L and L^-1, dimensionless
  localparam int unsigned ProdW = 2 * OpW;
  localparam int unsigned AccW = 68;
  localparam int unsigned ShiftW = 8;  // signed shift amount
  localparam int unsigned PadDiag = 1 << (ScaledFrac - 1);  // 0.5 on unused layers

  // ===========================================================================
  // Register file of the solver
  // ===========================================================================

  localparam int unsigned NumRegs = 49;
  localparam int unsigned RegW = 6;
  localparam int unsigned RegOne = 10;
  localparam int unsigned ProgPcW = 7;

  // M lower triangle, i >= j
  function automatic logic [RegW-1:0] mat_reg(input int unsigned i, input int unsigned j);
    return RegW'(i * (i + 1) / 2 + j);
  endfunction

  // W upper triangle, i <= j
  function automatic logic [RegW-1:0] inv_reg(input int unsigned i, input int unsigned j);
    return RegW'(11 + j * (j + 1) / 2 + i);
  endfunction

  // ===========================================================================
  // Solver instruction, one per cycle
  // ===========================================================================

  typedef enum logic [1:0] {
    ShiftPlain   = 2'd0,
    ShiftFactor  = 2'd1,
    ShiftInverse = 2'd2
  } shift_kind_e;

  typedef struct packed {
    logic            mac_valid;
    logic            first;
    logic            last;
    logic [RegW-1:0] a_sel;
    logic            a_conj;
    logic [RegW-1:0] b_sel;
    logic            b_conj;
    logic            b_recip;
    logic [1:0]      recip_sel;
    logic [RegW-1:0] init_sel;
    logic            init_zero;
    logic            subtract;
    logic            real_out;
    logic [RegW-1:0] dst;
    shift_kind_e     shift_kind;
    logic            rcp_valid;
    logic [RegW-1:0] rcp_src;
    logic [1:0]      rcp_dst;
  } prep_instr_t;

endpackage
