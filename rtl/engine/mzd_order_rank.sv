// =============================================================================
// mzd_order_rank.sv : stable reliability sort into a permutation
// =============================================================================

module mzd_order_rank (
    input  logic                                                                         clk_i,
    input  logic                                                                         rst_ni,
    input  logic                                                                         start_i,
    input  mzd_order_pkg::mzd_order_ctl_t                                                ctl_i,
    input  logic                          [mzd_pkg::DimMax-1:0][mzd_order_pkg::RelW-1:0] rel_i,
    output logic                                                                         done_o,
    output mzd_order_pkg::mzd_order_ctl_t                                                done_ctl_o,
    output logic                          [ mzd_pkg::PermW-1:0]                          perm_o,
    output logic                                                                         perm_bad_o
);

  import mzd_pkg::*;
  import mzd_order_pkg::*;

  localparam int unsigned RankW = DimW;

  // ===========================================================================
  // Stage 1: keys
  // ===========================================================================
  // Complex mode keys layer t by min(rel_t, rel_Nt+t) in key slot t.
  logic                        v1_q;
  mzd_order_ctl_t              ctl1_q;
  logic           [  RelW-1:0] key1_q [DimMax];
  logic           [DimMax-1:0] on1_q;
  logic           [    DimW:0] count;

  assign count = ctl_i.order_complex ? (DimW + 1)'(ctl_i.nt_m1) + 1'b1 :
                                       ((DimW + 1)'(ctl_i.nt_m1) + 1'b1) << 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v1_q <= 1'b0;
    end else begin
      v1_q <= start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      ctl1_q <= ctl_i;
      for (int d = 0; d < DimMax; d++) begin
        on1_q[d]  <= (d < 32'(count));
        key1_q[d] <= rel_i[d];
        if (ctl_i.order_complex && d < NtMax) begin
          logic [RelW-1:0] other;
          other = rel_i[DimW'(ctl_i.nt_m1)+DimW'(d)+1'b1];
          if (other < rel_i[d]) begin
            key1_q[d] <= other;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2: pairwise order
  // ===========================================================================
  // ahead_q[e][d]: key e ranks before key d (greater, or equal with e < d)
  logic                                    v2_q;
  mzd_order_ctl_t                          ctl2_q;
  logic           [DimMax-1:0]             on2_q;
  logic           [DimMax-1:0][DimMax-1:0] ahead2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v2_q <= 1'b0;
    end else begin
      v2_q <= v1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    ctl2_q <= ctl1_q;
    on2_q  <= on1_q;
    for (int e = 0; e < DimMax; e++) begin
      for (int d = 0; d < DimMax; d++) begin
        if (e < d) begin
          ahead2_q[e][d] <= on1_q[e] && key1_q[e] >= key1_q[d];
        end else if (e > d) begin
          ahead2_q[e][d] <= on1_q[e] && key1_q[e] > key1_q[d];
        end else begin
          ahead2_q[e][d] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Stage 3: rank counts
  // ===========================================================================
  logic                                   v3_q;
  mzd_order_ctl_t                         ctl3_q;
  logic           [DimMax-1:0]            on3_q;
  logic           [DimMax-1:0][RankW-1:0] rank3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v3_q <= 1'b0;
    end else begin
      v3_q <= v2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    ctl3_q <= ctl2_q;
    on3_q  <= on2_q;
    for (int d = 0; d < DimMax; d++) begin
      logic [RankW-1:0] ahead;
      ahead = '0;
      for (int e = 0; e < DimMax; e++) begin
        ahead = ahead + RankW'(ahead2_q[e][d]);
      end
      rank3_q[d] <= ahead;
    end
  end

  // ===========================================================================
  // Stage 4: permutation
  // ===========================================================================
  logic [DimMax-1:0][DimW-1:0] sorted;

  always_comb begin
    for (int i = 0; i < DimMax; i++) begin
      sorted[i] = DimW'(i);
    end
    for (int d = 0; d < DimMax; d++) begin
      if (on3_q[d]) begin
        if (ctl3_q.order_complex) begin
          sorted[{rank3_q[d][DimW-2:0], 1'b0}] = DimW'(d);
          sorted[{rank3_q[d][DimW-2:0], 1'b1}] = DimW'(ctl3_q.nt_m1) + DimW'(d) + 1'b1;
        end else begin
          sorted[rank3_q[d]] = DimW'(d);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
    end else begin
      done_o <= v3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v3_q) begin
      done_ctl_o <= ctl3_q;
      perm_o     <= ctl3_q.reuse_order ? ctl3_q.saved_perm : sorted;
      perm_bad_o <= ctl3_q.reuse_order && !ctl3_q.saved_ok;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_ranks_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      v3_q |-> (on3_q[0] == 1'b0 || on3_q[1] == 1'b0 || rank3_q[0] != rank3_q[1]));

  a_perm_bijective :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      v3_q && !ctl3_q.reuse_order |-> $countones(
      perm_seen(sorted)
  ) == DimMax);
`endif

  function automatic logic [DimMax-1:0] perm_seen(input logic [DimMax-1:0][DimW-1:0] perm);
    logic [DimMax-1:0] seen;
    seen = '0;
    for (int i = 0; i < DimMax; i++) begin
      seen[perm[i]] = 1'b1;
    end
    return seen;
  endfunction

endmodule
