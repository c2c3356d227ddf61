// =============================================================================
// mzd_order_slice.sv : PAM slicing and reliability per real dimension
// =============================================================================

module mzd_order_slice (
    input  logic                                                                         clk_i,
    input  logic                                                                         rst_ni,
    input  logic                                                                         start_i,
    input  mzd_order_pkg::mzd_order_ctl_t                                                ctl_i,
    input  logic                          [mzd_pkg::DimMax-1:0][  mzd_order_pkg::RW-1:0] r_i,
    output logic                                                                         done_o,
    output mzd_order_pkg::mzd_order_ctl_t                                                done_ctl_o,
    output logic                          [mzd_pkg::DimMax-1:0][mzd_order_pkg::RelW-1:0] rel_o
);

  import mzd_pkg::*;
  import mzd_order_pkg::*;

  // ===========================================================================
  // Constants per modulation
  // ===========================================================================
  // Scale 1/(2a) turns |r| into units of the level spacing, so decision
  // boundaries fall on integers j <= P/2 - 1 and the reliability is the
  // distance to the boundary between the nearest and second-nearest level:
  // (r - x2)^2 - (r - x1)^2 = 8a^2 |u - j|, a factor common to the vector.
  localparam logic [3:0][ScaleW-1:0] Scale = '{
      16'd53405,  // 256-QAM, sqrt(170)/2
      16'd26545,  // 64-QAM,  sqrt(42)/2
      16'd12953,  // 16-QAM,  sqrt(10)/2
      16'd5793  // QPSK,    sqrt(2)/2
  };
  localparam logic [3:0][3:0] Boundary = '{4'd7, 4'd3, 4'd1, 4'd0};
  localparam logic [UW-1:0] Half = UW'(1) << (UFrac - 1);

  // ===========================================================================
  // Dimension sequence
  // ===========================================================================
  logic                      busy_q;
  logic           [DimW-1:0] dim_q;
  logic signed    [  RW-1:0] r_q        [DimMax];
  mzd_order_ctl_t            ctl_q;
  mzd_order_ctl_t            ctl_late_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      dim_q  <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      dim_q  <= '0;
    end else if (busy_q) begin
      dim_q <= dim_q + 1'b1;
      if (dim_q == DimW'(DimMax - 1)) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      ctl_q <= ctl_i;
      for (int d = 0; d < DimMax; d++) begin
        r_q[d] <= r_i[d];
      end
    end
    if (busy_q && dim_q == DimW'(DimMax - 1)) begin
      ctl_late_q <= ctl_q;
    end
  end

  // ===========================================================================
  // Stage 1: magnitude
  // ===========================================================================
  logic                   v1_q;
  logic                   last1_q;
  logic        [DimW-1:0] dim1_q;
  logic        [  RW-1:0] mag1_q;
  logic        [     1:0] mod1_q;
  logic signed [  RW-1:0] r_sel;

  assign r_sel = r_q[dim_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v1_q <= 1'b0;
    end else begin
      v1_q <= busy_q;
    end
  end

  always_ff @(posedge clk_i) begin
    last1_q <= (dim_q == DimW'(DimMax - 1));
    dim1_q  <= dim_q;
    mod1_q  <= ctl_q.bits_axis_m1;
    mag1_q  <= r_sel[RW-1] ? RW'(-r_sel) : RW'(r_sel);
  end

  // ===========================================================================
  // Stage 2: scale to level spacing
  // ===========================================================================
  logic                 v2_q;
  logic                 last2_q;
  logic [     DimW-1:0] dim2_q;
  logic [          1:0] mod2_q;
  logic [       UW-1:0] u2_q;
  logic [RW+ScaleW-1:0] scaled;

  assign scaled = mag1_q * Scale[mod1_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v2_q <= 1'b0;
    end else begin
      v2_q <= v1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    last2_q <= last1_q;
    dim2_q  <= dim1_q;
    mod2_q  <= mod1_q;
    u2_q    <= UW'(scaled >> (RFrac + ScaleFrac - UFrac));
  end

  // ===========================================================================
  // Stage 3: round and outer distance
  // ===========================================================================
  logic            v3_q;
  logic            last3_q;
  logic [DimW-1:0] dim3_q;
  logic [     1:0] mod3_q;
  logic [  UW-1:0] rounded3_q;
  logic [  UW-1:0] outer3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v3_q <= 1'b0;
    end else begin
      v3_q <= v2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    last3_q    <= last2_q;
    dim3_q     <= dim2_q;
    mod3_q     <= mod2_q;
    rounded3_q <= u2_q + Half;
    outer3_q   <= u2_q - (UW'(Boundary[mod2_q]) << UFrac);
  end

  // ===========================================================================
  // Stage 4: reliability
  // ===========================================================================
  logic [UW-UFrac-1:0] nearest;
  logic [UFrac-1:0]    fraction;

  assign nearest  = rounded3_q[UW-1:UFrac];
  assign fraction = rounded3_q[UFrac-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
    end else begin
      done_o <= v3_q && last3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v3_q) begin
      if (nearest > (UW - UFrac)'(Boundary[mod3_q])) begin
        rel_o[dim3_q] <= RelW'(outer3_q);
      end else if (fraction[UFrac-1]) begin
        rel_o[dim3_q] <= RelW'(fraction - Half[UFrac-1:0]);
      end else begin
        rel_o[dim3_q] <= RelW'(Half[UFrac-1:0] - fraction);
      end
    end
  end

  assign done_ctl_o = ctl_late_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> !busy_q || dim_q == DimW'(DimMax - 1));

  a_rel_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      v3_q && nearest > (UW - UFrac)'(Boundary[mod3_q]) |-> !outer3_q[UW-1]);
`endif

endmodule
