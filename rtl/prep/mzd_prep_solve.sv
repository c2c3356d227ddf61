// =============================================================================
// mzd_prep_solve.sv : MMSE matrix by complex LDL factorization and solve
// =============================================================================

module mzd_prep_solve
  import mzd_pkg::*;
  import mzd_prep_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       start_i,
    input  logic        [     NtW-1:0] nt_m1_i,
    input  logic        [ Sigma2W-1:0] sigma2_i,
    input  logic signed [GramAccW-1:0] gram_i  [NumGramAcc],
    output logic                       busy_o,
    output logic                       done_o,
    output logic signed [     OpW-1:0] inv_re_o[   NumRegs],
    output logic signed [     OpW-1:0] inv_im_o[   NumRegs]
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned PosW = 6;
  localparam int unsigned NumRecips = NtMax;
  localparam int unsigned ExtW = AccW + 32;
  localparam int unsigned RegSigma2Shift = GramAccFrac + 1 - Sigma2Frac;
  localparam logic signed [ShiftW-1:0] PlainShift = ShiftW'(UnitFrac);
  localparam logic signed [ShiftW-1:0] FactorShift = ShiftW'(2 * ScaledFrac - UnitFrac);
  localparam logic signed [ShiftW-1:0] InverseShift = ShiftW'(UnitFrac + ScaledFrac - MmseFrac);
  localparam logic signed [ShiftW-1:0] ZeroPivotExp = ShiftW'(40);
  localparam int unsigned Top = ScaledFrac - 1;  // diagonal MSB after normalization
  localparam logic signed [OpW-1:0] OpMax = {1'b0, {(OpW - 1) {1'b1}}};
  localparam logic signed [OpW-1:0] OpMin = {1'b1, {(OpW - 1) {1'b0}}};

  typedef enum logic [2:0] {
    StIdle,
    StMax,
    StScale,
    StRun,
    StHold
  } state_e;

  typedef logic signed [MatW-1:0] mat_t;

  state_e state_q;
  logic [ProgPcW-1:0] pc_q;
  logic prog_last;
  prep_instr_t instr;

  // ---------------------------------------------------------------------------
  // Program
  // ---------------------------------------------------------------------------
  mzd_prep_prog_rom u_rom (
      .pc_i   (pc_q),
      .instr_o(instr),
      .last_o (prog_last)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      pc_q    <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q <= StMax;
          end
        end
        StMax:   state_q <= StScale;
        StScale: begin
          state_q <= StRun;
          pc_q    <= '0;
        end
        StRun: begin
          pc_q <= pc_q + 1'b1;
          if (prog_last) begin
            state_q <= StHold;
          end
        end
        StHold: begin
          if (start_i) begin
            state_q <= StMax;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  assign busy_o = (state_q != StIdle) && (state_q != StHold);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
    end else begin
      done_o <= (state_q == StRun) && prog_last;
    end
  end

  // ---------------------------------------------------------------------------
  // M = C + 2 sigma^2 I and its scale
  // ---------------------------------------------------------------------------
  mat_t diag_q[NtMax];
  mat_t pair_re_q[6];
  mat_t pair_im_q[6];
  logic [NtW-1:0] nt_m1_q;
  logic [PosW-1:0] top_bit_q;
  logic signed [ShiftW-1:0] scale_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      for (int i = 0; i < int'(NtMax); i++) begin
        diag_q[i] <= (i <= int'(nt_m1_i))
            ? MatW'(gram_i[i]) + (MatW'(sigma2_i) <<< RegSigma2Shift) : '0;
      end
      for (int p = 0; p < 6; p++) begin
        pair_re_q[p] <= MatW'(gram_i[4+2*p]);
        pair_im_q[p] <= MatW'(gram_i[5+2*p]);
      end
      nt_m1_q <= nt_m1_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StMax) begin
      mat_t largest;
      largest = diag_q[0];
      for (int i = 1; i < int'(NtMax); i++) begin
        if (diag_q[i] > largest) begin
          largest = diag_q[i];
        end
      end
      top_bit_q <= '0;
      for (int b = 0; b < int'(MatW); b++) begin
        if (largest[b]) begin
          top_bit_q <= PosW'(b);
        end
      end
    end
  end

  // s in M' = M 2^-s, applied in the inverse shift
  assign scale_q = ShiftW'(top_bit_q) - ShiftW'(Top + GramAccFrac - ScaledFrac);

  function automatic logic signed [OpW-1:0] normalize(input mat_t value,
                                                      input logic [PosW-1:0] top_bit);
    // verilator lint_off UNUSEDSIGNAL
    // Only the low OpW bits survive, the magnitude is below 1 after scaling.
    mat_t shifted;
    // verilator lint_on UNUSEDSIGNAL
    if (top_bit <= PosW'(Top)) begin
      shifted = value <<< (Top - int'(top_bit));
    end else begin
      shifted = value >>> (int'(top_bit) - Top);
    end
    return OpW'(shifted);
  endfunction

  // pair index of i < j in accumulator order 01 02 03 12 13 23
  function automatic int unsigned pair_index(input int unsigned i, input int unsigned j);
    return (i == 0) ? j - 1 : (i == 1) ? j + 1 : 5;
  endfunction

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  logic signed [OpW-1:0] rf_re_q[NumRegs];
  logic signed [OpW-1:0] rf_im_q[NumRegs];
  logic wb_valid;
  logic [RegW-1:0] wb_dst;
  logic signed [OpW-1:0] wb_re;
  logic signed [OpW-1:0] wb_im;

  always_ff @(posedge clk_i) begin
    if (state_q == StScale) begin
      for (int i = 0; i < int'(NtMax); i++) begin
        for (int j = 0; j <= i; j++) begin
          if (i == j) begin
            rf_re_q[mat_reg(
                i, j
            )] <= (i <= int'(nt_m1_q)) ? normalize(
                diag_q[i], top_bit_q
            ) : OpW'(PadDiag);
            rf_im_q[mat_reg(i, j)] <= '0;
          end else begin
            rf_re_q[mat_reg(i, j)] <= normalize(pair_re_q[pair_index(j, i)], top_bit_q);
            rf_im_q[mat_reg(i, j)] <= normalize(-pair_im_q[pair_index(j, i)], top_bit_q);
          end
        end
      end
      rf_re_q[RegOne] <= OpW'(1) <<< UnitFrac;
      rf_im_q[RegOne] <= '0;
    end else if (wb_valid) begin
      rf_re_q[wb_dst] <= wb_re;
      rf_im_q[wb_dst] <= wb_im;
    end
  end

  assign inv_re_o = rf_re_q;
  assign inv_im_o = rf_im_q;

  // ---------------------------------------------------------------------------
  // Pivot reciprocals
  // ---------------------------------------------------------------------------
  logic signed [OpW-1:0] recip_mant_q[NumRecips];
  logic signed [ShiftW-1:0] recip_exp_q[NumRecips];
  logic [1:0] recip_dst_q;
  logic rcp_start;
  logic signed [OpW-1:0] pivot;
  logic rcp_busy;
  logic rcp_done;
  logic rcp_zero;
  logic [5:0] rcp_lz;
  logic [32:0] rcp_mant;

  assign rcp_start = (state_q == StRun) && instr.rcp_valid;
  assign pivot = rf_re_q[instr.rcp_src];

  mzd_prep_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(rcp_start),
      .rsqrt_i(1'b0),
      .value_i((pivot > 0) ? pivot : '0),
      .busy_o (rcp_busy),
      .done_o (rcp_done),
      .zero_o (rcp_zero),
      .lz_o   (rcp_lz),
      .mant_o (rcp_mant)
  );

  // D' = n 2^(2-lz), so 1/D' = mant 2^(lz-2)
  always_ff @(posedge clk_i) begin
    if (rcp_start) begin
      recip_dst_q <= instr.rcp_dst;
    end
    if (rcp_done) begin
      if (rcp_zero) begin
        recip_mant_q[recip_dst_q] <= OpMax;
        recip_exp_q[recip_dst_q]  <= ZeroPivotExp;
      end else begin
        recip_mant_q[recip_dst_q] <= (rcp_mant > 33'(OpMax)) ? OpMax : OpW'(rcp_mant);
        recip_exp_q[recip_dst_q]  <= ShiftW'(rcp_lz) - ShiftW'(2);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Multiply-accumulate pipeline: read, two multiply stages, accumulate, store
  // ---------------------------------------------------------------------------
  localparam int unsigned Lag = 3;

  logic [Lag-1:0] valid_q;
  prep_instr_t instr_q[Lag+1];
  logic signed [ShiftW-1:0] shift_q[Lag+1];
  logic signed [OpW-1:0] a_re_q;
  logic signed [OpW-1:0] a_im_q;
  logic signed [OpW-1:0] b_re_q;
  logic signed [OpW-1:0] b_im_q;
  logic signed [ProdW-1:0] prod_rr;
  logic signed [ProdW-1:0] prod_ii;
  logic signed [ProdW-1:0] prod_ri;
  logic signed [ProdW-1:0] prod_ir;
  logic signed [AccW-1:0] acc_re_q;
  logic signed [AccW-1:0] acc_im_q;
  logic acc_last_q;
  logic acc_real_q;
  logic [RegW-1:0] acc_dst_q;

  // read
  always_ff @(posedge clk_i) begin
    logic signed [ShiftW-1:0] exponent;
    a_re_q <= rf_re_q[instr.a_sel];
    a_im_q <= rf_im_q[instr.a_sel];
    b_re_q <= instr.b_recip ? recip_mant_q[instr.recip_sel] : rf_re_q[instr.b_sel];
    b_im_q <= instr.b_recip ? '0 : rf_im_q[instr.b_sel];
    exponent = recip_exp_q[instr.recip_sel];
    unique case (instr.shift_kind)
      ShiftFactor: shift_q[0] <= FactorShift - exponent;
      ShiftInverse: shift_q[0] <= InverseShift - exponent + scale_q;
      default: shift_q[0] <= PlainShift;
    endcase
    instr_q[0] <= instr;
    for (int s = 1; s <= Lag; s++) begin
      instr_q[s] <= instr_q[s-1];
    end
    for (int s = 1; s <= Lag; s++) begin
      shift_q[s] <= shift_q[s-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Lag-2:0], (state_q == StRun) && instr.mac_valid};
    end
  end

  mzd_prep_mul #(
      .AW(OpW),
      .BW(OpW)
  ) u_mul_rr (
      .clk_i(clk_i),
      .a_i  (a_re_q),
      .b_i  (b_re_q),
      .p_o  (prod_rr)
  );

  mzd_prep_mul #(
      .AW(OpW),
      .BW(OpW)
  ) u_mul_ii (
      .clk_i(clk_i),
      .a_i  (a_im_q),
      .b_i  (b_im_q),
      .p_o  (prod_ii)
  );

  mzd_prep_mul #(
      .AW(OpW),
      .BW(OpW)
  ) u_mul_ri (
      .clk_i(clk_i),
      .a_i  (a_re_q),
      .b_i  (b_im_q),
      .p_o  (prod_ri)
  );

  mzd_prep_mul #(
      .AW(OpW),
      .BW(OpW)
  ) u_mul_ir (
      .clk_i(clk_i),
      .a_i  (a_im_q),
      .b_i  (b_re_q),
      .p_o  (prod_ir)
  );

  // accumulate: (a_re + j a_im)(b_re + j b_im) with either factor conjugated
  // verilator lint_off UNUSEDSIGNAL
  // Only the accumulate fields of the delayed instruction are read here.
  prep_instr_t            acc_op;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [AccW-1:0] term_re;
  logic signed [AccW-1:0] term_im;
  logic signed [AccW-1:0] base_re;
  logic signed [AccW-1:0] base_im;

  assign acc_op = instr_q[2];

  always_comb begin
    term_re = (acc_op.a_conj ^ acc_op.b_conj) ? AccW'(prod_rr) + AccW'(prod_ii)
                                              : AccW'(prod_rr) - AccW'(prod_ii);
    term_im = (acc_op.b_conj ? -AccW'(prod_ri) : AccW'(prod_ri))
            + (acc_op.a_conj ? -AccW'(prod_ir) : AccW'(prod_ir));
    if (acc_op.first) begin
      base_re = acc_op.init_zero ? '0 : AccW'(rf_re_q[acc_op.init_sel]) <<< UnitFrac;
      base_im = acc_op.init_zero ? '0 : AccW'(rf_im_q[acc_op.init_sel]) <<< UnitFrac;
    end else begin
      base_re = acc_re_q;
      base_im = acc_im_q;
    end
  end

  // The accumulators are reset although the first term of a sum clears them,
  // because a power-up X can survive that clear in the mapped netlist.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_re_q <= '0;
      acc_im_q <= '0;
    end else if (valid_q[2]) begin
      acc_re_q <= acc_op.subtract ? base_re - term_re : base_re + term_re;
      acc_im_q <= acc_op.subtract ? base_im - term_im : base_im + term_im;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_last_q <= 1'b0;
    end else begin
      acc_last_q <= valid_q[2] && instr_q[2].last;
    end
  end

  always_ff @(posedge clk_i) begin
    acc_real_q <= instr_q[2].real_out;
    acc_dst_q  <= instr_q[2].dst;
  end

  // store: shift, round half up, saturate
  function automatic logic signed [OpW-1:0] store(input logic signed [AccW-1:0] acc,
                                                  input logic signed [ShiftW-1:0] shift);
    logic signed [ExtW-1:0] extended;
    logic signed [ExtW-1:0] rounded;
    int amount;
    amount = int'(shift) + 31;
    if (amount < 0) begin
      amount = 0;
    end
    extended = ExtW'(acc) <<< 32;
    rounded  = ((extended >>> amount) + ExtW'(1)) >>> 1;
    if (rounded > ExtW'(OpMax)) begin
      return OpMax;
    end else if (rounded < ExtW'(OpMin)) begin
      return OpMin;
    end
    return OpW'(rounded);
  endfunction

  assign wb_re = store(acc_re_q, shift_q[Lag]);
  assign wb_im = acc_real_q ? '0 : store(acc_im_q, shift_q[Lag]);

  assign wb_valid = acc_last_q;
  assign wb_dst = acc_dst_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_done_after_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> $past(
      state_q == StRun && prog_last
  ));

  a_start_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);

  a_recip_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rcp_start |-> !rcp_busy);
`endif

endmodule
