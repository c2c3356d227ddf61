// =============================================================================
// mzd_prep_recip.sv : reciprocal and reciprocal square root, Newton
// =============================================================================

module mzd_prep_recip #(
    localparam int unsigned InW   = 32,
    localparam int unsigned LzW   = 6,
    localparam int unsigned MantW = 33
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             start_i,
    input  logic             rsqrt_i,
    input  logic [  InW-1:0] value_i,
    output logic             busy_o,
    output logic             done_o,
    output logic             zero_o,
    output logic [  LzW-1:0] lz_o,
    output logic [MantW-1:0] mant_o
);

  // ---------------------------------------------------------------------------
  // Formats
  // ---------------------------------------------------------------------------
  // n is the input shifted left until bit 31 is set (Q0.32). x, the estimate,
  // is Q2.30. Recip runs 2 Newton steps of 2 products, rsqrt 3 steps of 3.
  localparam int unsigned MulW = 36;
  localparam int unsigned ProdW = 2 * MulW;
  localparam int unsigned Frac = 30;
  localparam int unsigned SeedW = 12;
  localparam int unsigned SeedFrac = 10;
  localparam int unsigned OpW = 4;
  localparam logic [OpW-1:0] RecipOps = 4'd4;
  localparam logic [OpW-1:0] RsqrtOps = 4'd9;
  localparam logic signed [MulW-1:0] Two = MulW'(2) <<< Frac;
  localparam logic signed [MulW-1:0] Three = MulW'(3) <<< Frac;

  typedef enum logic [1:0] {
    StIdle,
    StIssue,
    StWait
  } state_e;

  state_e state_q;
  logic rsqrt_q;
  logic [OpW-1:0] op_q;
  logic [InW-1:0] norm_q;
  logic [LzW-1:0] lz_q;
  logic zero_q;
  logic signed [MulW-1:0] est_q;
  logic signed [MulW-1:0] mul_a;
  logic signed [MulW-1:0] mul_b;
  logic signed [ProdW-1:0] product;
  logic [SeedW-1:0] seed;
  logic [LzW-1:0] lz;
  logic [InW-1:0] norm;
  logic signed [MulW-1:0] prod_q30;
  logic signed [MulW-1:0] prod_q32;
  logic signed [MulW-1:0] operand_n;
  logic last_op;

  // ---------------------------------------------------------------------------
  // Normalize
  // ---------------------------------------------------------------------------
  always_comb begin
    lz = LzW'(InW);
    for (int bit_index = 0; bit_index < InW; bit_index++) begin
      if (value_i[bit_index]) begin
        lz = LzW'(InW - 1 - bit_index);
      end
    end
    norm = value_i << lz;
  end

  mzd_prep_seed_rom u_seed (
      .rsqrt_i(rsqrt_q),
      .index_i(rsqrt_q ? {lz_q[0], norm_q[30:26]} : norm_q[30:25]),
      .seed_o (seed)
  );

  // q for rsqrt is n/2 when the exponent is odd
  assign operand_n = (rsqrt_q && lz_q[0]) ? MulW'({1'b0, norm_q} >> 1) : MulW'({1'b0, norm_q});
  assign prod_q30  = MulW'(product >>> Frac);
  assign prod_q32  = MulW'(product >>> (InW));

  // ---------------------------------------------------------------------------
  // Newton step operands
  // ---------------------------------------------------------------------------
  always_comb begin
    mul_a = est_q;
    mul_b = est_q;
    if (!rsqrt_q) begin
      unique case (op_q)
        4'd0: begin
          mul_a = operand_n;
          mul_b = MulW'(seed) <<< (Frac - SeedFrac);
        end
        4'd1, 4'd3: mul_b = Two - prod_q32;
        4'd2: begin
          mul_a = operand_n;
          mul_b = prod_q30;
        end
        default: ;
      endcase
    end else begin
      unique case (op_q)
        4'd0: begin
          mul_a = MulW'(seed) <<< (Frac - SeedFrac);
          mul_b = MulW'(seed) <<< (Frac - SeedFrac);
        end
        4'd1, 4'd4, 4'd7: begin
          mul_a = operand_n;
          mul_b = prod_q30;
        end
        4'd2, 4'd5, 4'd8: mul_b = (Three - prod_q32) >>> 1;
        4'd3, 4'd6: begin
          mul_a = prod_q30;
          mul_b = prod_q30;
        end
        default: ;
      endcase
    end
  end

  mzd_prep_mul #(
      .AW(MulW),
      .BW(MulW)
  ) u_mul (
      .clk_i(clk_i),
      .a_i  (mul_a),
      .b_i  (mul_b),
      .p_o  (product)
  );

  assign last_op = (op_q == (rsqrt_q ? RsqrtOps : RecipOps));

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      op_q    <= '0;
      rsqrt_q <= 1'b0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q <= StIssue;
            op_q    <= '0;
            rsqrt_q <= rsqrt_i;
          end
        end
        StIssue: state_q <= last_op ? StIdle : StWait;
        StWait: begin
          op_q    <= op_q + 1'b1;
          state_q <= StIssue;
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  // Estimate register holds the value that the next two-product pair scales
  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && start_i) begin
      norm_q <= norm;
      lz_q   <= lz;
      zero_q <= (value_i == '0);
    end
    if (state_q == StIssue) begin
      if (op_q == '0) begin
        est_q <= MulW'(seed) <<< (Frac - SeedFrac);
      end else if (!rsqrt_q && op_q == 4'd2) begin
        est_q <= prod_q30;
      end else if (rsqrt_q && (op_q == 4'd3 || op_q == 4'd6)) begin
        est_q <= prod_q30;
      end
    end
  end

  assign busy_o = (state_q != StIdle);
  assign done_o = (state_q == StIssue) && last_op;
  assign zero_o = zero_q;
  assign lz_o   = lz_q;
  assign mant_o = MantW'(prod_q30);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == StIdle);

  a_done_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> !$isunknown(mant_o));
`endif

endmodule
