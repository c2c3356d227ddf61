// =============================================================================
// mzd_chol.sv : permuted Cholesky factor and unconstrained solution
// =============================================================================

module mzd_chol
  import mzd_pkg::*;
  import mzd_chol_pkg::*;
  import mzd_chol_sched_pkg::*;
(
    input  logic                 clk_i,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions reads the asynchronous reset
    input  logic                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic          [31:0] pivot_floor_i,
    input  logic                 job_valid_i,
    input  mzd_chol_job_t        job_i,
    output logic                 job_ready_o,
    input  logic                 vec_valid_i,
    input  mzd_ord_vec_t         vec_i,
    output logic                 vec_ready_o,
    output logic                 vec_valid_o,
    output mzd_chol_vec_t        vec_o,
    input  logic                 vec_ready_i
);

  localparam int unsigned JobSlots = 2;
  localparam int unsigned SlotDepth = OutSlot + 1;
  localparam int unsigned SigmaMsbW = $clog2(RecipW);
  localparam logic [PhaseW-1:0] LastPhase = '1;
  localparam logic [PhaseW-1:0] OutPhaseW = PhaseW'(OutPhase);
  localparam logic signed [WordW-1:0] WordOne = WordW'(1) << WordFrac;

  typedef struct packed {
    mzd_vinfo_t       info;
    mzd_flags_t       flags;
    logic [PermW-1:0] perm;
    mzd_priors_t      prior;
  } side_t;

  // ===========================================================================
  // Job slots
  // ===========================================================================
  job_store_t job_store;
  job_store_t job_head;
  logic job_head_valid;
  logic job_pop;
  logic [1:0] job_count;
  logic [SigmaMsbW-1:0] sigma_msb;

  // keep the lower triangle, normalize 1/sigma to mantissa and exponent
  always_comb begin
    for (int i = 0; i < DimMax; i++) begin
      for (int j = 0; j <= i; j++) begin
        job_store.lower[i*(i+1)/2+j] = job_i.gram[i][j];
      end
    end
    sigma_msb = '0;
    for (int b = 0; b < RecipW; b++) begin
      if (job_i.inv_sigma[b]) begin
        sigma_msb = SigmaMsbW'(b);
      end
    end
    job_store.sigma = {
      1'b0, ExpW'(RecipFrac - int'(sigma_msb)), MantW'({job_i.inv_sigma, MantFrac'(0)} >> sigma_msb)
    };
  end

  mzd_fifo #(
      .data_t(job_store_t),
      .Depth (JobSlots)
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (job_valid_i),
      .in_data_i  (job_store),
      .in_ready_o (job_ready_o),
      .out_valid_o(job_head_valid),
      .out_data_o (job_head),
      .out_ready_i(job_pop),
      .count_o    (job_count)
  );

  // ===========================================================================
  // Slot timing
  // ===========================================================================
  // Every vector enters at phase 0 and each operation runs at a fixed cycle of
  // its own vector. A stall freezes the whole datapath, so the schedule holds.
  logic [PhaseW-1:0] phase_q;
  logic advance;
  logic accept;
  logic produce;
  logic [SlotDepth-1:0] slot_valid_q;
  logic out_valid_q;

  assign produce = (phase_q == OutPhaseW) && slot_valid_q[OutSlot];
  assign advance = !(produce && out_valid_q);
  assign vec_ready_o = advance && (phase_q == '0) && job_head_valid;
  assign accept = vec_valid_i && vec_ready_o;
  assign job_pop = accept && vec_i.info.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= '0;
      slot_valid_q <= '0;
    end else if (advance) begin
      phase_q <= phase_q + 1'b1;
      if (phase_q == LastPhase) begin
        slot_valid_q <= slot_valid_q << 1;
      end else if (phase_q == '0) begin
        slot_valid_q[0] <= accept;
      end
    end
  end

  // ===========================================================================
  // Permutation into tree-level order
  // ===========================================================================
  logic [DimMax-1:0][DimMax-1:0][GramW-1:0] gram_full;
  logic [DimMax-1:0][DimMax-1:0][GramW-1:0] gram_rows;
  logic [DimMax-1:0][DimW-1:0] perm;
  logic [DimW:0] dims;
  logic [WordW-1:0] in_word[InWords];

  assign perm = vec_i.perm;
  assign dims = {1'b0, vec_i.info.nt_m1, 1'b0} + (DimW + 1)'(2);

  always_comb begin
    for (int i = 0; i < DimMax; i++) begin
      for (int j = 0; j < DimMax; j++) begin
        gram_full[i][j] = (i >= j) ? job_head.lower[i*(i+1)/2+j] : job_head.lower[j*(j+1)/2+i];
      end
    end
    for (int i = 0; i < DimMax; i++) begin
      gram_rows[i] = gram_full[perm[i]];
    end
    // levels at 2Nt and above get the identity
    for (int i = 0; i < DimMax; i++) begin
      for (int j = 0; j <= i; j++) begin
        if ((DimW + 1)'(i) < dims && (DimW + 1)'(j) < dims) begin
          in_word[i*(i+1)/2+j] = WordW'(signed'(gram_rows[i][perm[j]])) <<< (WordFrac - GramFrac);
        end else begin
          in_word[i*(i+1)/2+j] = (i == j) ? WordOne : '0;
        end
      end
    end
    for (int i = 0; i < DimMax; i++) begin
      if ((DimW + 1)'(i) < dims) begin
        in_word[LowerN+i] = WordW'(signed'(vec_i.mf[perm[i]])) <<< (WordFrac - MfFrac);
      end else begin
        in_word[LowerN+i] = '0;
      end
    end
    in_word[LowerN+DimMax] = WordW'(job_head.sigma);
  end

  // ===========================================================================
  // Value chains
  // ===========================================================================
  logic [WordW-1:0] tap[Taps];
  logic [WordW-1:0] source[Sources];

  for (genvar k = 0; k < InWords; k++) begin : g_in
    assign source[Lanes+k] = in_word[k];
  end

  for (genvar v = 0; v < Values; v++) begin : g_value
    logic [ValDepth[v]-1:0][WordW-1:0] chain_tap;

    mzd_chol_chain #(
        .Depth(ValDepth[v]),
        .Kind (ValKind[v]),
        .Phase(ValPhase[v])
    ) u_chain (
        .clk_i    (clk_i),
        .advance_i(advance),
        .phase_i  (phase_q),
        .word_i   (source[ValWriter[v]]),
        .tap_o    (chain_tap)
    );

    for (genvar k = 0; k < ValDepth[v]; k++) begin : g_tap
      assign tap[ValTap[v]+k] = chain_tap[k];
    end
  end

  // ===========================================================================
  // Update lanes
  // ===========================================================================
  for (genvar u = 0; u < UpdLanes; u++) begin : g_upd
    logic [Interval-1:0][LW-1:0] a_pick;
    logic [Interval-1:0][LW-1:0] b_pick;
    logic [Interval-1:0][WordW-1:0] c_pick;

    for (genvar ph = 0; ph < Interval; ph++) begin : g_phase
      assign a_pick[ph] = tap[UpdTapA[u][ph]][LShift+:LW];
      assign b_pick[ph] = tap[UpdTapB[u][ph]][LShift+:LW];
      assign c_pick[ph] = tap[UpdTapC[u][ph]];
    end

    mzd_chol_upd u_lane (
        .clk_i    (clk_i),
        .advance_i(advance),
        .a_i      (a_pick[phase_q]),
        .b_i      (b_pick[phase_q]),
        .c_i      (c_pick[phase_q]),
        .result_o (source[u])
    );
  end

  // ===========================================================================
  // Scale lanes
  // ===========================================================================
  for (genvar u = 0; u < SclLanes; u++) begin : g_scl
    logic [Interval-1:0][WordW-1:0] a_pick;
    logic [Interval-1:0][ScaleW-1:0] r_pick;
    logic [Interval-1:0] sigma_pick;

    for (genvar ph = 0; ph < Interval; ph++) begin : g_phase
      assign a_pick[ph] = tap[SclTapA[u][ph]];
      assign r_pick[ph] = tap[SclTapR[u][ph]][ScaleW-1:0];
      assign sigma_pick[ph] = SclSigma[u][ph] != 0;
    end

    mzd_chol_scl u_lane (
        .clk_i    (clk_i),
        .advance_i(advance),
        .a_i      (a_pick[phase_q]),
        .r_i      (r_pick[phase_q]),
        .sigma_i  (sigma_pick[phase_q]),
        .result_o (source[UpdLanes+u])
    );
  end

  // ===========================================================================
  // Reciprocal square root
  // ===========================================================================
  logic [Interval-1:0][WordW-1:0] pivot_pick;
  rword_t rsqrt;

  for (genvar ph = 0; ph < Interval; ph++) begin : g_pivot
    assign pivot_pick[ph] = tap[RsqTap[ph]];
  end

  mzd_chol_rsqrt u_rsqrt (
      .clk_i    (clk_i),
      .advance_i(advance),
      .pivot_i  (pivot_pick[phase_q]),
      .floor_i  (pivot_floor_i),
      .r_o      (rsqrt)
  );

  assign source[RsqLane] = WordW'(rsqrt);

  // ===========================================================================
  // Side band
  // ===========================================================================
  side_t side_in;
  side_t side_out;

  assign side_in = '{
          info: vec_i.info,
          flags: vec_i.flags,
          perm: vec_i.perm,
          prior: vec_i.prior
      };

  for (genvar k = 0; k < SlotDepth; k++) begin : g_side
    side_t side_q;
    if (k == 0) begin : g_head
      always_ff @(posedge clk_i) begin
        if (accept) begin
          side_q <= side_in;
        end
      end
    end else begin : g_body
      always_ff @(posedge clk_i) begin
        if (advance && phase_q == LastPhase) begin
          side_q <= g_side[k-1].side_q;
        end
      end
    end
  end

  assign side_out = g_side[OutSlot].side_q;

  // ===========================================================================
  // Output
  // ===========================================================================
  mzd_chol_vec_t result;
  logic [DimW:0] out_dims;
  logic pivot_flag;
  logic zero;

  always_comb begin
    out_dims   = {1'b0, side_out.info.nt_m1, 1'b0} + (DimW + 1)'(2);
    pivot_flag = side_out.flags.pivot;
    for (int q = 0; q < DimMax; q++) begin
      if ((DimW + 1)'(q) < out_dims && tap[OutFlagTap[q]][RW-1]) begin
        pivot_flag = 1'b1;
      end
    end
    zero = pivot_flag || side_out.flags.perm;

    result = '0;
    result.info = side_out.info;
    result.flags.perm = side_out.flags.perm;
    // a bad saved order makes the pivots meaningless, so only PERM is reported
    result.flags.pivot = pivot_flag && !side_out.flags.perm;
    result.perm = side_out.perm;
    result.prior = side_out.prior;
    for (int q = 0; q < DimMax; q++) begin
      if ((DimW + 1)'(q) < out_dims && !zero) begin
        for (int p = 0; p <= q; p++) begin
          result.factor[q][p] = tap[OutFactorTap[q][p]][FactorW-1:0];
        end
        result.sol[q] = sol_word(tap[OutSolTap[q]][LShift+:LW]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (advance && produce) begin
      out_valid_q <= 1'b1;
    end else if (vec_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && produce) begin
      vec_o <= result;
    end
  end

  assign vec_valid_o = out_valid_q;

  // L-range word to SolW, saturating
  function automatic logic [SolW-1:0] sol_word(input logic signed [LW-1:0] value);
    if (value > LW'(signed'({1'b0, {(SolW - 1) {1'b1}}}))) begin
      return {1'b0, {(SolW - 1) {1'b1}}};
    end else if (value < LW'(signed'({1'b1, {(SolW - 1) {1'b0}}}))) begin
      return {1'b1, {(SolW - 1) {1'b0}}};
    end
    return SolW'(value);
  endfunction

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vec_valid_o && !vec_ready_i |=> vec_valid_o && $stable(
      vec_o
  ));

  a_in_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vec_valid_i && !vec_ready_o |=> vec_valid_i);

  a_accept_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> phase_q == '0);

  a_accept_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> job_head_valid);

  a_no_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance && produce |-> !out_valid_q);

  a_phase_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance |=> $stable(phase_q));

  a_job_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_count <= 2'(JobSlots));

  a_job_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid_i |-> !$isunknown(job_i));
`endif

endmodule
