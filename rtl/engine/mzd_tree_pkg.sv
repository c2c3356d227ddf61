// =============================================================================
// mzd_tree_pkg.sv : K-best search widths and stage tokens
// =============================================================================

package mzd_tree_pkg;

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int unsigned Lanes = 16;
  localparam int unsigned LaneW = 4;
  localparam int unsigned TriCount = mzd_pkg::DimMax * (mzd_pkg::DimMax + 1) / 2;
  localparam int unsigned ChildW = 9;  // child index within one level, KLimit * PamMax
  localparam int unsigned BitsEffW = 3;  // bits per axis of a level, 0 on a pass-through level
  // Vector starts of a stage are at least StartGap cycles apart, because the lane
  // constants are copied down the pipeline at most that many positions apart.
  // Starts closer than the interval let a level make up time lost to latency jitter.
  localparam int unsigned StartGap = 3;
  localparam int unsigned SlotDepth = 3;  // vectors resident in one stage

  // ===========================================================================
  // Residual arithmetic
  // ===========================================================================

  // residual e is an integer in units of 2^-ResFrac
  localparam int unsigned ResFrac = 14;
  localparam int unsigned ProdShift = mzd_pkg::FactorFrac + mzd_pkg::SolFrac - ResFrac;
  localparam int unsigned AmpW = 16;  // unsigned PAM step, 16 fractional bits
  localparam int unsigned CoefW = 26;  // l' = l * a
  localparam int unsigned WeightW = CoefW + 1;  // 2 l'
  localparam int unsigned TermW = WeightW + mzd_pkg::LevelW;  // 2 l' * level index
  localparam int unsigned BiasW = 34;  // l * s^ sum after clamping
  localparam int unsigned OffsetW = 34;  // per-level constant of the residual
  localparam int unsigned ResW = 36;
  localparam int unsigned ProdAmpW = mzd_pkg::FactorW + AmpW + 1;
  localparam int unsigned ProdSolW = mzd_pkg::FactorW + mzd_pkg::SolW;
  localparam int unsigned SolHalfW = mzd_pkg::SolW / 2;
  localparam int unsigned BiasSumW = 38;

  // l * s^ sums beyond 2^18 LLR^(1/2) saturate every child, so the sum is clamped there
  localparam longint BiasLimit = longint'(1) << (18 + ResFrac);

  // |e| rounded to MagFrac bits and squared; 2^9 and above saturate the cost
  localparam int unsigned MagFrac = 8;
  localparam int unsigned MagW = 17;
  localparam int unsigned MagShift = ResFrac - MagFrac;
  localparam int unsigned SquareW = 2 * MagW;
  localparam int unsigned SquareShift = 2 * MagFrac - mzd_pkg::CostFrac;

  // prior term 2 |L_A| moved from LLR to cost fractional bits
  localparam int unsigned PriorShift = 1 + mzd_pkg::CostFrac - mzd_pkg::LlrFrac;
  localparam int unsigned PriorCostW = mzd_pkg::LlrW + PriorShift + 2;

  localparam logic [mzd_pkg::CostW-1:0] CostMax = '1;

  // ===========================================================================
  // Tokens between stages
  // ===========================================================================

  typedef struct packed {
    logic [TriCount-1:0][CoefW-1:0]          coef;
    logic [mzd_pkg::DimMax-1:0][OffsetW-1:0] offset;
  } mzd_tree_coef_t;

  typedef struct packed {
    mzd_pkg::mzd_vinfo_t       info;
    mzd_pkg::mzd_flags_t       flags;
    logic [mzd_pkg::PermW-1:0] perm;
    mzd_pkg::mzd_priors_t      prior;
  } mzd_tree_pass_t;

  typedef logic [mzd_pkg::DimMax-1:0][mzd_pkg::LevelW-1:0] mzd_tree_path_t;

  typedef struct packed {
    logic [mzd_pkg::KW-1:0]                         count;
    logic [mzd_pkg::KLimit-1:0][mzd_pkg::CostW-1:0] cost;
    mzd_tree_path_t [mzd_pkg::KLimit-1:0]           path;
  } mzd_tree_list_t;

  typedef struct packed {
    mzd_tree_list_t list;
    mzd_tree_pass_t pass;
    mzd_tree_coef_t coef;
  } mzd_tree_tok_t;

  // one child or survivor inside a stage
  typedef struct packed {
    logic                      valid;
    logic [mzd_pkg::CostW-1:0] cost;
    logic [ChildW-1:0]         child;
  } mzd_tree_elem_t;

  // control of one batch of children
  typedef struct packed {
    logic                   first;
    logic                   last;
    logic [mzd_pkg::KW-1:0] count;
    logic [BitsEffW-1:0]    bits;
  } mzd_tree_batch_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic int unsigned mzd_tri(input int unsigned row, input int unsigned col);
    return row * (row + 1) / 2 + col;
  endfunction

  // PAM step a = round(2^16 * sqrt(3 / (2 (P^2 - 1))))
  function automatic logic [AmpW-1:0] mzd_amp(input logic [mzd_pkg::BitsAxisW-1:0] bits_axis_m1);
    unique case (bits_axis_m1)
      2'd0:    return AmpW'(46341);
      2'd1:    return AmpW'(20724);
      2'd2:    return AmpW'(10112);
      default: return AmpW'(5026);
    endcase
  endfunction

endpackage
