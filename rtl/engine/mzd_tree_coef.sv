// =============================================================================
// mzd_tree_coef.sv : per-vector residual coefficients for the search
// =============================================================================

module mzd_tree_coef
  import mzd_pkg::*;
  import mzd_tree_pkg::*;
#(
    parameter mzd_pkg::mzd_cfg_t Cfg = mzd_pkg::MzdCfgDefault
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          vec_valid_i,
    input  mzd_chol_vec_t vec_i,
    output logic          vec_ready_o,
    output logic          tok_valid_o,
    output mzd_tree_tok_t tok_o,
    input  logic          tok_ready_i
);

  localparam int unsigned RowW = DimW;
  localparam int unsigned SumCoefW = CoefW + 3;
  localparam logic [RowW-1:0] LastRow = RowW'(DimMax - 1);
  localparam int unsigned YLoW = SolHalfW + 1;

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic                                                    in_valid_q;
  logic           [   DimMax-1:0][DimMax-1:0][FactorW-1:0] fac_q;
  logic           [   DimMax-1:0][  SolW-1:0]              sol_q;
  logic           [BitsAxisW-1:0]                          bits_q;
  logic           [      NtW-1:0]                          nt_q;
  logic           [     RowW-1:0]                          row_q;

  logic                                                    advance;
  logic                                                    issue;
  logic                                                    issue_last;
  logic                                                    accept;
  logic                                                    pass_in_ready;
  logic                                                    pass_out_valid;
  mzd_tree_pass_t                                          pass_head;
  mzd_tree_pass_t                                          pass_in;

  assign issue       = in_valid_q && advance;
  assign issue_last  = issue && (row_q == LastRow);
  assign vec_ready_o = (!in_valid_q || issue_last) && pass_in_ready;
  assign accept      = vec_valid_i && vec_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      row_q      <= '0;
    end else begin
      if (accept) begin
        in_valid_q <= 1'b1;
      end else if (issue_last) begin
        in_valid_q <= 1'b0;
      end
      if (issue) begin
        row_q <= row_q + 1'b1;
      end
    end
  end

  // lower triangle only
  always_ff @(posedge clk_i) begin
    if (accept) begin
      for (int q = 0; q < DimMax; q++) begin
        for (int p = 0; p < DimMax; p++) begin
          fac_q[q][p] <= (p <= q) ? vec_i.factor[q][p] : '0;
        end
      end
      sol_q  <= vec_i.sol;
      bits_q <= vec_i.info.bits_axis_m1;
      nt_q   <= vec_i.info.nt_m1;
    end
  end

  // ===========================================================================
  // Pass-through fields
  // ===========================================================================

  assign pass_in.info  = vec_i.info;
  assign pass_in.flags = vec_i.flags;
  assign pass_in.perm  = vec_i.perm;
  assign pass_in.prior = vec_i.prior;

  mzd_fifo #(
      .data_t(mzd_tree_pass_t),
      .Depth (2)
  ) u_pass_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (accept),
      .in_data_i  (pass_in),
      .in_ready_o (pass_in_ready),
      .out_valid_o(pass_out_valid),
      .out_data_o (pass_head),
      .out_ready_i(tok_valid_o && tok_ready_i),
      // verilator lint_off PINCONNECTEMPTY
      // occupancy is read from in_ready_o only
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ===========================================================================
  // Row products
  // ===========================================================================

  logic                               f1_valid_q;
  logic                               f2_valid_q;
  logic                               f3_valid_q;
  logic                               f4_valid_q;
  logic        [            RowW-1:0] f1_row_q;
  logic        [            RowW-1:0] f2_row_q;
  logic        [            RowW-1:0] f3_row_q;
  logic        [            RowW-1:0] f4_row_q;
  logic                               f1_active_q;
  logic                               f2_active_q;
  logic                               f3_active_q;
  logic                               f4_active_q;
  logic        [       BitsAxisW-1:0] f1_bits_q;
  logic        [       BitsAxisW-1:0] f2_bits_q;
  logic        [       BitsAxisW-1:0] f3_bits_q;
  logic        [       BitsAxisW-1:0] f4_bits_q;

  logic signed [        ProdAmpW-1:0] f1_amp_q    [DimMax];
  logic signed [FactorW+SolHalfW-1:0] f1_hi_q     [DimMax];
  logic signed [    FactorW+YLoW-1:0] f1_lo_q     [DimMax];
  logic signed [           CoefW-1:0] f2_coef_q   [DimMax];
  logic signed [           BiasW-1:0] f2_bias_q   [DimMax];
  logic signed [           CoefW-1:0] f3_coef_q   [DimMax];
  logic signed [        SumCoefW-1:0] f3_sum_q    [     2];
  logic signed [        BiasSumW-1:0] f3_bias_q   [     2];
  logic signed [           CoefW-1:0] f4_coef_q   [DimMax];
  logic signed [        SumCoefW-1:0] f4_sum_q;
  logic signed [           BiasW-1:0] f4_bias_q;

  logic        [            AmpW-1:0] amp;
  logic                               row_active;
  logic signed [         FactorW-1:0] row_fac     [DimMax];
  logic signed [        ProdAmpW-1:0] amp_round   [DimMax];
  logic signed [        ProdSolW-1:0] sol_round   [DimMax];
  logic signed [        BiasSumW-1:0] bias_sum;

  assign amp        = mzd_amp(bits_q);
  assign row_active = (4'(row_q) < {1'b0, nt_q, 1'b0} + 4'd2);

  always_comb begin
    for (int p = 0; p < DimMax; p++) begin
      row_fac[p] = $signed(fac_q[row_q][p]);
    end
  end

  // stage 1: one row of l * a and l * s^ (the latter split in two halves)
  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int p = 0; p < DimMax; p++) begin
        f1_amp_q[p] <= row_fac[p] * $signed({1'b0, amp});
        f1_hi_q[p]  <= row_fac[p] * $signed(sol_q[p][SolW-1:SolHalfW]);
        f1_lo_q[p]  <= row_fac[p] * $signed({1'b0, sol_q[p][SolHalfW-1:0]});
      end
      f1_row_q    <= row_q;
      f1_active_q <= row_active;
      f1_bits_q   <= bits_q;
    end
  end

  // stage 2: round both products to the residual unit, half up
  always_comb begin
    for (int p = 0; p < DimMax; p++) begin
      amp_round[p] = f1_amp_q[p] + ProdAmpW'(1 << (ProdShift - 1));
      sol_round[p] = (ProdSolW'(f1_hi_q[p]) <<< SolHalfW) + ProdSolW'(f1_lo_q[p])
                   + ProdSolW'(1 << (ProdShift - 1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int p = 0; p < DimMax; p++) begin
        f2_coef_q[p] <= CoefW'(amp_round[p] >>> ProdShift);
        f2_bias_q[p] <= BiasW'(sol_round[p] >>> ProdShift);
      end
      f2_row_q    <= f1_row_q;
      f2_active_q <= f1_active_q;
      f2_bits_q   <= f1_bits_q;
    end
  end

  // stage 3: half sums
  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int h = 0; h < 2; h++) begin
        f3_sum_q[h] <= SumCoefW'(f2_coef_q[4*h]) + SumCoefW'(f2_coef_q[4*h+1])
                     + SumCoefW'(f2_coef_q[4*h+2]) + SumCoefW'(f2_coef_q[4*h+3]);
        f3_bias_q[h] <= BiasSumW'(f2_bias_q[4*h]) + BiasSumW'(f2_bias_q[4*h+1])
                      + BiasSumW'(f2_bias_q[4*h+2]) + BiasSumW'(f2_bias_q[4*h+3]);
      end
      f3_coef_q   <= f2_coef_q;
      f3_row_q    <= f2_row_q;
      f3_active_q <= f2_active_q;
      f3_bits_q   <= f2_bits_q;
    end
  end

  // stage 4: full sums, bias clamped
  assign bias_sum = f3_bias_q[0] + f3_bias_q[1];

  always_ff @(posedge clk_i) begin
    if (advance) begin
      if (bias_sum > BiasSumW'(BiasLimit)) begin
        f4_bias_q <= BiasW'(BiasLimit);
      end else if (bias_sum < -BiasSumW'(BiasLimit)) begin
        f4_bias_q <= -BiasW'(BiasLimit);
      end else begin
        f4_bias_q <= BiasW'(bias_sum);
      end
      f4_sum_q    <= f3_sum_q[0] + f3_sum_q[1];
      f4_coef_q   <= f3_coef_q;
      f4_row_q    <= f3_row_q;
      f4_active_q <= f3_active_q;
      f4_bits_q   <= f3_bits_q;
    end
  end

  // valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
      f3_valid_q <= 1'b0;
      f4_valid_q <= 1'b0;
    end else if (advance) begin
      f1_valid_q <= issue;
      f2_valid_q <= f1_valid_q;
      f3_valid_q <= f2_valid_q;
      f4_valid_q <= f3_valid_q;
    end
  end

  // ===========================================================================
  // Token assembly
  // ===========================================================================

  mzd_tree_coef_t               asm_q;
  logic                         asm_done_q;
  logic                         write_row;
  logic signed    [OffsetW-1:0] offset;

  // C = -(P-1) * sum l' - clamp(sum l s^)
  assign offset = OffsetW'(f4_sum_q) - (OffsetW'(f4_sum_q) <<< ({1'b0, f4_bits_q} + 3'd1))
                - OffsetW'(f4_bias_q);

  // a finished token blocks the next vector's first row
  assign advance = !(f4_valid_q && asm_done_q && !tok_ready_i);
  assign write_row = f4_valid_q && advance;

  always_ff @(posedge clk_i) begin
    if (write_row) begin
      for (int q = 0; q < DimMax; q++) begin
        if (f4_row_q == RowW'(q)) begin
          for (int p = 0; p <= q; p++) begin
            asm_q.coef[mzd_tri(q, p)] <= f4_active_q ? f4_coef_q[p] : '0;
          end
          asm_q.offset[q] <= f4_active_q ? offset : '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_done_q <= 1'b0;
    end else if (write_row && f4_row_q == LastRow) begin
      asm_done_q <= 1'b1;
    end else if (tok_valid_o && tok_ready_i) begin
      asm_done_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Root token
  // ===========================================================================

  always_comb begin
    tok_o            = '0;
    tok_o.list.count = KW'(1);
    tok_o.pass       = pass_head;
    tok_o.coef       = asm_q;
  end

  assign tok_valid_o = asm_done_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_pass_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tok_valid_o |-> pass_out_valid);

  a_tok_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tok_valid_o && !tok_ready_i |=> tok_valid_o && $stable(
      tok_o
  ));

  a_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vec_valid_i && !vec_ready_o |=> vec_valid_i);

  a_k_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vec_valid_i |-> vec_i.info.k != '0 && 32'(vec_i.info.k) <= Cfg.k_max);
`endif

endmodule
