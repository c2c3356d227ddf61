// =============================================================================
// mzd_order_mf.sv : matched filter m = Hr'yr, 32 multipliers
// =============================================================================

module mzd_order_mf (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input mzd_order_pkg::mzd_order_ctl_t ctl_i,
    input logic [mzd_order_pkg::YBeatsMax-1:0][mzd_pkg::InBeatW-1:0] y_i,
    output logic y_done_o,
    // H read
    output logic h_slot_o,
    output logic [mzd_order_pkg::EntryW-1:0] h_base_o,
    input mzd_order_pkg::lanes_t h_lanes_i,
    // one layer every other cycle
    output logic layer_valid_o,
    output logic [mzd_pkg::NtW-1:0] layer_o,
    output logic signed [mzd_pkg::MfW-1:0] m_re_o,
    output logic signed [mzd_pkg::MfW-1:0] m_im_o,
    output mzd_order_pkg::mzd_order_ctl_t layer_ctl_o,
    // whole vector, real-dimension order
    output logic done_o,
    output mzd_order_pkg::mzd_order_ctl_t done_ctl_o,
    output logic [mzd_pkg::DimMax-1:0][mzd_pkg::MfW-1:0] mf_o
);

  import mzd_pkg::*;
  import mzd_order_pkg::*;

  localparam int unsigned TreeW1 = ProdW + 1;
  localparam int unsigned TreeW2 = ProdW + 2;
  localparam int unsigned TreeW3 = ProdW + 3;
  localparam int unsigned HalfLanes = Lanes / 2;
  localparam int unsigned QuarterLanes = Lanes / 4;
  localparam logic [MfAccW-1:0] RoundBias = MfAccW'(1) << (MfShift - 1);

  // ===========================================================================
  // Step sequence
  // ===========================================================================
  // Step s reads layer s/2, receive half s%2 (entries 8h .. 8h+7). Step 0
  // runs in the start cycle so that the packet can be popped after step 7 and
  // the next vector can start eight cycles after this one.
  logic                        busy_q;
  logic           [       2:0] step_q;
  logic                        active;
  logic           [       2:0] step;
  mzd_order_ctl_t              ctl_q;
  mzd_order_ctl_t              ctl_cur;
  mzd_order_ctl_t              ctl_late_q;
  logic           [   NtW-1:0] step_layer;
  logic                        step_half;
  logic           [EntryW-1:0] layer_base;

  assign active = start_i || busy_q;
  assign step = start_i ? '0 : step_q;
  assign ctl_cur = start_i ? ctl_i : ctl_q;
  assign step_layer = step[2:1];
  assign step_half = step[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (active) begin
      busy_q <= (step != 3'(StepsPerVec - 1));
      step_q <= step + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      ctl_q <= ctl_i;
    end
    if (y_done_o) begin
      ctl_late_q <= ctl_cur;
    end
  end

  assign y_done_o = active && step == 3'(StepsPerVec - 1);

  // entry t*Nr + 8h of the layer-major H words
  always_comb begin
    layer_base = '0;
    if (step_layer[0]) begin
      layer_base = layer_base + EntryW'(ctl_cur.nr_m1) + 1'b1;
    end
    if (step_layer[1]) begin
      layer_base = layer_base + ((EntryW'(ctl_cur.nr_m1) + 1'b1) << 1);
    end
    h_base_o = layer_base + (EntryW'(step_half) << 3);
  end

  assign h_slot_o = ctl_cur.slot;

  // ===========================================================================
  // Stage 1: operands
  // ===========================================================================
  logic                      v1_q;
  logic                      half1_q;
  logic        [    NtW-1:0] layer1_q;
  logic signed [SampleW-1:0] h_re1_q  [Lanes];
  logic signed [SampleW-1:0] h_im1_q  [Lanes];
  logic signed [SampleW-1:0] y_re1_q  [Lanes];
  logic signed [SampleW-1:0] y_im1_q  [Lanes];
  logic        [  Lanes-1:0] lane_on;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      lane_on[l] = (32'(step_half) * Lanes + l <= 32'(ctl_cur.nr_m1)) && (step_layer <= ctl_cur.nt_m1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v1_q <= 1'b0;
    end else begin
      v1_q <= active;
    end
  end

  always_ff @(posedge clk_i) begin
    half1_q  <= step_half;
    layer1_q <= step_layer;
    for (int l = 0; l < Lanes; l++) begin
      h_re1_q[l] <= lane_on[l] ? h_lanes_i[l][SampleW-1:0] : '0;
      h_im1_q[l] <= lane_on[l] ? h_lanes_i[l][LaneW-1:SampleW] : '0;
      if (YBeatsMax > 1 && step_half) begin
        y_re1_q[l] <= y_i[YBeatsMax-1][LaneW*l+:SampleW];
        y_im1_q[l] <= y_i[YBeatsMax-1][LaneW*l+SampleW+:SampleW];
      end else begin
        y_re1_q[l] <= y_i[0][LaneW*l+:SampleW];
        y_im1_q[l] <= y_i[0][LaneW*l+SampleW+:SampleW];
      end
    end
  end

  // ===========================================================================
  // Stage 2: conj(h) * y per lane
  // ===========================================================================
  logic                    v2_q;
  logic                    half2_q;
  logic        [  NtW-1:0] layer2_q;
  logic signed [ProdW-1:0] p_re2_q  [Lanes];
  logic signed [ProdW-1:0] p_im2_q  [Lanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v2_q <= 1'b0;
    end else begin
      v2_q <= v1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    half2_q  <= half1_q;
    layer2_q <= layer1_q;
    for (int l = 0; l < Lanes; l++) begin
      p_re2_q[l] <= ProdW'(h_re1_q[l] * y_re1_q[l]) + ProdW'(h_im1_q[l] * y_im1_q[l]);
      p_im2_q[l] <= ProdW'(h_re1_q[l] * y_im1_q[l]) - ProdW'(h_im1_q[l] * y_re1_q[l]);
    end
  end

  // ===========================================================================
  // Stages 3 to 5: adder tree
  // ===========================================================================
  logic                              v3_q;
  logic                              v4_q;
  logic                              v5_q;
  logic        [       2:0]          half_pipe_q;
  logic        [       2:0][NtW-1:0] layer_pipe_q;
  logic signed [TreeW1-1:0]          s_re3_q      [   HalfLanes];
  logic signed [TreeW1-1:0]          s_im3_q      [   HalfLanes];
  logic signed [TreeW2-1:0]          s_re4_q      [QuarterLanes];
  logic signed [TreeW2-1:0]          s_im4_q      [QuarterLanes];
  logic signed [TreeW3-1:0]          s_re5_q;
  logic signed [TreeW3-1:0]          s_im5_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v3_q <= 1'b0;
      v4_q <= 1'b0;
      v5_q <= 1'b0;
    end else begin
      v3_q <= v2_q;
      v4_q <= v3_q;
      v5_q <= v4_q;
    end
  end

  always_ff @(posedge clk_i) begin
    half_pipe_q  <= {half_pipe_q[1:0], half2_q};
    layer_pipe_q <= {layer_pipe_q[1:0], layer2_q};
    for (int l = 0; l < HalfLanes; l++) begin
      s_re3_q[l] <= TreeW1'(p_re2_q[2*l]) + TreeW1'(p_re2_q[2*l+1]);
      s_im3_q[l] <= TreeW1'(p_im2_q[2*l]) + TreeW1'(p_im2_q[2*l+1]);
    end
    for (int l = 0; l < QuarterLanes; l++) begin
      s_re4_q[l] <= TreeW2'(s_re3_q[2*l]) + TreeW2'(s_re3_q[2*l+1]);
      s_im4_q[l] <= TreeW2'(s_im3_q[2*l]) + TreeW2'(s_im3_q[2*l+1]);
    end
    s_re5_q <= TreeW3'(s_re4_q[0]) + TreeW3'(s_re4_q[1]);
    s_im5_q <= TreeW3'(s_im4_q[0]) + TreeW3'(s_im4_q[1]);
  end

  // ===========================================================================
  // Stage 6: both halves of a layer
  // ===========================================================================
  logic                     v6_q;
  logic        [   NtW-1:0] layer6_q;
  logic signed [MfAccW-1:0] acc_re_q;
  logic signed [MfAccW-1:0] acc_im_q;
  logic signed [MfAccW-1:0] sum_re6_q;
  logic signed [MfAccW-1:0] sum_im6_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v6_q <= 1'b0;
    end else begin
      v6_q <= v5_q && half_pipe_q[2];
    end
  end

  always_ff @(posedge clk_i) begin
    if (v5_q && !half_pipe_q[2]) begin
      acc_re_q <= MfAccW'(s_re5_q) + RoundBias;
      acc_im_q <= MfAccW'(s_im5_q) + RoundBias;
    end
    layer6_q  <= layer_pipe_q[2];
    sum_re6_q <= acc_re_q + MfAccW'(s_re5_q);
    sum_im6_q <= acc_im_q + MfAccW'(s_im5_q);
  end

  // ===========================================================================
  // Stage 7: round to MfFrac
  // ===========================================================================
  // The rounding bias was added with the first half, so this stage is a shift.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layer_valid_o <= 1'b0;
    end else begin
      layer_valid_o <= v6_q;
    end
  end

  always_ff @(posedge clk_i) begin
    layer_o <= layer6_q;
    m_re_o  <= MfW'(sum_re6_q >>> MfShift);
    m_im_o  <= MfW'(sum_im6_q >>> MfShift);
  end

  assign layer_ctl_o = ctl_late_q;

  // ===========================================================================
  // Collection in real-dimension order
  // ===========================================================================
  logic [DimW-1:0] im_dim;

  assign im_dim = DimW'(ctl_late_q.nt_m1) + DimW'(layer_o) + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
    end else begin
      done_o <= layer_valid_o && layer_o == NtW'(NtMax - 1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (layer_valid_o) begin
      for (int d = 0; d < DimMax; d++) begin
        if (layer_o <= ctl_late_q.nt_m1 && d == 32'(layer_o)) begin
          mf_o[d] <= m_re_o;
        end else if (layer_o <= ctl_late_q.nt_m1 && d == 32'(im_dim)) begin
          mf_o[d] <= m_im_o;
        end else if (layer_o == '0) begin
          mf_o[d] <= '0;
        end
      end
    end
  end

  assign done_ctl_o = ctl_late_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // no stage is valid unless the stage before it was
  a_valid_chain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) v2_q |-> $past(v1_q));

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q);

  a_layer_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      layer_valid_o && layer_o != NtW'(NtMax - 1) |=> !layer_valid_o ##1 layer_valid_o);
`endif

endmodule
