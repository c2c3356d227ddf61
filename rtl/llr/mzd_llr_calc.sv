// =============================================================================
// mzd_llr_calc.sv : per-engine max-log LLR pipeline and record queue
// =============================================================================

module mzd_llr_calc #(
    parameter mzd_pkg::mzd_cfg_t Cfg = mzd_pkg::MzdCfgDefault,
    localparam int unsigned KMax = Cfg.k_max,
    localparam int unsigned RecBeatsW = 2
) (
    input  logic                                                                     clk_i,
    input  logic                                                                     rst_ni,
    input  logic                                                                     vec_valid_i,
    input  mzd_pkg::mzd_tree_vec_t                                                   vec_i,
    output logic                                                                     vec_ready_o,
    output logic                                                                     rec_valid_o,
    output logic                   [mzd_pkg::RecBeatsMax-1:0][mzd_pkg::OutBeatW-1:0] rec_data_o,
    output logic                   [mzd_pkg::RecBeatsMax-1:0][mzd_pkg::OutAddrW-1:0] rec_addr_o,
    output logic                   [           RecBeatsW-1:0]                        rec_beats_o,
    output logic                   [      mzd_pkg::CellW-1:0]                        rec_cell_o,
    output logic                                                                     rec_job_last_o,
    output logic                                                                     rec_pivot_o,
    output logic                                                                     rec_perm_o,
    input  logic                                                                     rec_pop_i
);

  import mzd_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned Groups = 8;
  localparam int unsigned PhaseW = 3;
  localparam int unsigned Lanes = (KMax + Groups - 1) / Groups;
  localparam int unsigned KCap = Lanes * Groups;
  localparam int unsigned CandIdxW = $clog2(KCap);
  localparam int unsigned TreeBits = DimMax * BitsAxisMax;

  // The rounded half cost difference is clamped at 511, which still
  // saturates either sign after any prior is subtracted. The sum is two bits
  // wider than a cost, because a saturated cost plus the bias reaches 2^24 + 15.
  localparam int unsigned RoundShift = CostFrac + 1 - LlrFrac;
  localparam int unsigned HalfW = 9;
  localparam int unsigned SumW = CostW + 2;
  localparam int unsigned ValW = HalfW + 1;
  localparam int unsigned DiffW = ValW + 1;
  localparam int unsigned NbitsW = 6;

  localparam int unsigned RecDepth = 3;
  localparam int unsigned RecCountW = $clog2(RecDepth + 1);
  localparam int unsigned RecBytes = RecBeatsMax * OutBeatW / 8;
  localparam int unsigned HeadBytes = 8;

  localparam logic signed [SumW-1:0] RoundBias = SumW'(1 << (RoundShift - 1));
  localparam logic signed [LlrW-1:0] LlrMax = {1'b0, {(LlrW - 1) {1'b1}}};
  localparam logic signed [LlrW-1:0] LlrMin = {1'b1, {(LlrW - 1) {1'b0}}};

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef struct packed {
    mzd_vinfo_t       info;
    mzd_flags_t       flags;
    logic [PermW-1:0] perm;
    mzd_priors_t      prior;
  } vec_meta_t;

  typedef struct packed {
    vec_meta_t                   vec;
    logic [TreeBits-1:0]         ref_bits;
    logic [DimMax-1:0][DimW-1:0] position_level;
  } llr_meta_t;

  typedef struct packed {
    logic [RecBeatsMax-1:0][OutBeatW-1:0] data;
    logic [RecBeatsMax-1:0][OutAddrW-1:0] addr;
    logic [RecBeatsW-1:0]                 beats;
    logic [CellW-1:0]                     cell_id;
    logic                                 job_last;
    logic                                 pivot;
    logic                                 perm;
  } record_t;

  // Gray label of a PAM level, label bit 0 (MSB) in bit 0
  function automatic logic [BitsAxisMax-1:0] level_label(input logic [LevelW-1:0] level,
                                                         input logic [BitsAxisW-1:0] bits_axis_m1);
    logic [LevelW-1:0] mirror;
    logic [LevelW-1:0] gray;
    logic [BitsAxisMax-1:0] label;
    mirror = ~level;
    label  = '0;
    unique case (bits_axis_m1)
      2'd0: begin
        gray = {3'b000, mirror[0]};
        label[0] = gray[0];
      end
      2'd1: begin
        gray = {2'b00, mirror[1:0] ^ {1'b0, mirror[1]}};
        label[0] = gray[1];
        label[1] = gray[0];
      end
      2'd2: begin
        gray = {1'b0, mirror[2:0] ^ {1'b0, mirror[2:1]}};
        label[0] = gray[2];
        label[1] = gray[1];
        label[2] = gray[0];
      end
      default: begin
        gray = mirror ^ {1'b0, mirror[3:1]};
        label[0] = gray[3];
        label[1] = gray[2];
        label[2] = gray[1];
        label[3] = gray[0];
      end
    endcase
    return label;
  endfunction

  // ===========================================================================
  // Intake
  // ===========================================================================

  logic                        alive_q;
  logic                        busy_q;
  logic        [   PhaseW-1:0] phase_q;
  logic        [RecCountW-1:0] inflight_q;
  logic        [RecCountW-1:0] rec_count;
  logic                        last_group;
  logic                        accept;
  logic                        push;

  mzd_cand_t   [     KCap-1:0] cand_q;
  logic        [       KW-1:0] count_q;
  logic signed [     SumW-1:0] bias_q;
  vec_meta_t                   meta_in_q;

  assign last_group = (phase_q == PhaseW'(Groups - 1));
  assign vec_ready_o = alive_q && (!busy_q || last_group) &&
      (({1'b0, inflight_q} + {1'b0, rec_count}) < (RecCountW + 1)'(RecDepth));
  assign accept = vec_valid_i && vec_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q    <= 1'b0;
      busy_q     <= 1'b0;
      phase_q    <= '0;
      inflight_q <= '0;
    end else begin
      alive_q <= 1'b1;
      if (accept) begin
        busy_q  <= 1'b1;
        phase_q <= '0;
      end else if (busy_q) begin
        busy_q  <= !last_group;
        phase_q <= phase_q + 1'b1;
      end
      inflight_q <= inflight_q + RecCountW'(accept) - RecCountW'(push);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      cand_q    <= vec_i.cand[KCap-1:0];
      count_q   <= vec_i.count;
      bias_q    <= RoundBias - $signed(SumW'(vec_i.cand[0].cost));
      meta_in_q <= '{info: vec_i.info, flags: vec_i.flags, perm: vec_i.perm, prior: vec_i.prior};
    end
  end

  // ===========================================================================
  // Stage A: candidate bits and half cost differences
  // ===========================================================================

  logic [BitsAxisW-1:0]                  bits_axis_in;
  logic [   DimMax-1:0][BitsAxisMax-1:0] ref_label;
  logic [    Lanes-1:0][   TreeBits-1:0] lane_diff;
  logic [    Lanes-1:0][      HalfW-1:0] lane_half;
  logic [    Lanes-1:0]                  lane_unsorted;
  logic                                  a_valid_q;
  logic                                  a_first_q;
  logic                                  a_last_q;
  logic [    Lanes-1:0][   TreeBits-1:0] a_diff_q;
  logic [    Lanes-1:0][      HalfW-1:0] a_half_q;

  assign bits_axis_in = meta_in_q.info.bits_axis_m1;

  for (genvar q = 0; q < DimMax; q++) begin : g_ref
    assign ref_label[q] = level_label(cand_q[0].level[q], bits_axis_in);
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic        [CandIdxW-1:0] index;
    mzd_cand_t                  cand;
    logic                       live;
    logic signed [    SumW-1:0] sum;
    logic        [   HalfW-1:0] rounded;

    assign index   = CandIdxW'(phase_q) * CandIdxW'(Lanes) + CandIdxW'(lane);
    assign cand    = cand_q[index];
    assign live    = (KW'(index) < count_q);
    assign sum     = $signed(SumW'(cand.cost)) + bias_q;
    assign rounded = sum[RoundShift+HalfW-1:RoundShift];

    for (genvar q = 0; q < DimMax; q++) begin : g_level
      logic [BitsAxisMax-1:0] label;
      assign label = level_label(cand.level[q], bits_axis_in);
      assign lane_diff[lane][q*BitsAxisMax+:BitsAxisMax] = (label ^ ref_label[q]) &
          {BitsAxisMax{live}};
    end

    assign lane_unsorted[lane] = live && (sum < RoundBias);

    // A difference of 1 to 15 takes one LSB instead of rounding to 0, which
    // keeps the hard decision on candidate 0. Only a tie gives 0.
    always_comb begin
      if (sum < RoundBias) begin
        lane_half[lane] = '0;
      end else if (|sum[SumW-2:RoundShift+HalfW]) begin
        lane_half[lane] = '1;
      end else if (rounded == '0 && sum > RoundBias) begin
        lane_half[lane] = HalfW'(1);
      end else begin
        lane_half[lane] = rounded;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_first_q <= 1'b0;
      a_last_q  <= 1'b0;
    end else begin
      a_valid_q <= busy_q;
      a_first_q <= busy_q && (phase_q == '0);
      a_last_q  <= busy_q && last_group;
    end
  end

  always_ff @(posedge clk_i) begin
    if (busy_q) begin
      a_diff_q <= lane_diff;
      a_half_q <= lane_half;
    end
  end

  // ===========================================================================
  // Per-vector metadata, taken while the last group is read
  // ===========================================================================

  llr_meta_t                        meta_q;
  logic      [DimMax-1:0][DimW-1:0] level_of_dim;
  logic      [DimMax-1:0][DimW-1:0] position_level;

  always_comb begin
    level_of_dim = '0;
    for (int q = 0; q < DimMax; q++) begin
      for (int d = 0; d < DimMax; d++) begin
        if (meta_in_q.perm[q*DimW+:DimW] == DimW'(d)) begin
          level_of_dim[d] = level_of_dim[d] | DimW'(q);
        end
      end
    end
  end

  // output position u holds I of layer u/2 when u is even, else Q of layer u/2
  for (genvar u = 0; u < DimMax; u++) begin : g_position
    logic [DimW-1:0] dim;
    if (u % 2 == 0) begin : g_real
      assign dim = DimW'(u / 2);
    end else begin : g_imag
      assign dim = DimW'(meta_in_q.info.nt_m1) + DimW'(1 + u / 2);
    end
    assign position_level[u] = level_of_dim[dim];
  end

  always_ff @(posedge clk_i) begin
    if (busy_q && last_group) begin
      meta_q.vec            <= meta_in_q;
      meta_q.ref_bits       <= ref_label;
      meta_q.position_level <= position_level;
    end
  end

  // ===========================================================================
  // Stage B: first counter-hypothesis per tree bit
  // ===========================================================================

  logic [TreeBits-1:0]            found_q;
  logic [TreeBits-1:0][HalfW-1:0] half_q;
  logic [TreeBits-1:0]            found_next;
  logic [TreeBits-1:0][HalfW-1:0] half_next;

  always_comb begin
    for (int b = 0; b < TreeBits; b++) begin
      found_next[b] = a_first_q ? 1'b0 : found_q[b];
      half_next[b]  = half_q[b];
      for (int lane = 0; lane < Lanes; lane++) begin
        if (!found_next[b] && a_diff_q[lane][b]) begin
          found_next[b] = 1'b1;
          half_next[b]  = a_half_q[lane];
        end
      end
    end
  end

  // reset for the same reason as the MMSE accumulators of mzd_order_mmse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_q <= '0;
      half_q  <= '0;
    end else if (a_valid_q) begin
      found_q <= found_next;
      half_q  <= half_next;
    end
  end

  // ===========================================================================
  // Stage C1: signed values, de-permuted to output bit order
  // ===========================================================================

  logic                                          c1_go_q;
  logic                                          c2_go_q;
  logic [ DimMax-1:0][BitsAxisMax-1:0][ValW-1:0] tree_value;
  logic [ DimMax-1:0][BitsAxisMax-1:0]           tree_keep;
  logic [ DimMax-1:0][BitsAxisMax-1:0][ValW-1:0] pos_value;
  logic [ DimMax-1:0][BitsAxisMax-1:0]           pos_keep;
  logic [BitsMax-1:0][       ValW-1:0]           out_value;
  logic [BitsMax-1:0]                            out_keep;
  logic [BitsMax-1:0][       ValW-1:0]           c1_value_q;
  logic [BitsMax-1:0]                            c1_keep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_go_q <= 1'b0;
      c2_go_q <= 1'b0;
    end else begin
      c1_go_q <= a_valid_q && a_last_q;
      c2_go_q <= c1_go_q;
    end
  end

  // Without a counter-hypothesis the clip replaces the whole extrinsic
  // value, so no prior is subtracted.
  always_comb begin
    for (int q = 0; q < DimMax; q++) begin
      for (int j = 0; j < BitsAxisMax; j++) begin
        logic [HalfW-1:0] magnitude;
        magnitude = found_q[q*BitsAxisMax+j] ? half_q[q*BitsAxisMax+j] :
            HalfW'(meta_q.vec.info.clip);
        tree_value[q][j] = meta_q.ref_bits[q*BitsAxisMax+j] ? -ValW'(magnitude) : ValW'(magnitude);
        tree_keep[q][j] = found_q[q*BitsAxisMax+j];
      end
    end
  end

  for (genvar u = 0; u < DimMax; u++) begin : g_gather
    assign pos_value[u] = tree_value[meta_q.position_level[u]];
    assign pos_keep[u]  = tree_keep[meta_q.position_level[u]];
  end

  // bit k at position k / b, label bit k % b
  for (genvar k = 0; k < BitsMax; k++) begin : g_bit
    logic [BitsAxisMax-1:0][ValW-1:0] option_value;
    logic [BitsAxisMax-1:0]           option_keep;
    for (genvar m = 0; m < BitsAxisMax; m++) begin : g_option
      if (k / (m + 1) < DimMax) begin : g_in
        assign option_value[m] = pos_value[k/(m+1)][k%(m+1)];
        assign option_keep[m]  = pos_keep[k/(m+1)][k%(m+1)];
      end else begin : g_out
        assign option_value[m] = '0;
        assign option_keep[m]  = 1'b0;
      end
    end
    assign out_value[k] = option_value[meta_q.vec.info.bits_axis_m1];
    assign out_keep[k]  = option_keep[meta_q.vec.info.bits_axis_m1];
  end

  always_ff @(posedge clk_i) begin
    if (c1_go_q) begin
      c1_value_q <= out_value;
      c1_keep_q  <= out_keep;
    end
  end

  // ===========================================================================
  // Stage C2: prior, saturation and record
  // ===========================================================================

  mzd_vinfo_t                                  info;
  logic       [     NbitsW-1:0]                nbits;
  logic                                        zero_all;
  logic       [    BitsMax-1:0][     LlrW-1:0] llr;
  logic       [   RecBytes-1:0][          7:0] rec_bytes;
  logic       [RecBeatsMax-1:0][RingSizeW-1:0] ring_offset;
  record_t                                     rec_in;
  record_t                                     rec_out;
  logic                                        rec_in_ready;

  assign info     = meta_q.vec.info;
  assign nbits    = ((NbitsW'(info.nt_m1) + 1'b1) * (NbitsW'(info.bits_axis_m1) + 1'b1)) << 1;
  assign zero_all = meta_q.vec.flags.pivot || meta_q.vec.flags.perm;

  always_comb begin
    for (int k = 0; k < BitsMax; k++) begin
      logic signed [DiffW-1:0] diff;
      diff = $signed({c1_value_q[k][ValW-1], c1_value_q[k]});
      if (c1_keep_q[k]) begin
        diff = diff - DiffW'($signed(meta_q.vec.prior[k]));
      end
      if (zero_all || (NbitsW'(k) >= nbits)) begin
        llr[k] = '0;
      end else if (diff > DiffW'(LlrMax)) begin
        llr[k] = LlrMax;
      end else if (diff < DiffW'(LlrMin)) begin
        llr[k] = LlrMin;
      end else begin
        llr[k] = diff[LlrW-1:0];
      end
    end
  end

  // record header
  always_comb begin
    rec_bytes    = '0;
    rec_bytes[0] = meta_q.vec.perm[7:0];
    rec_bytes[1] = meta_q.vec.perm[15:8];
    rec_bytes[2] = meta_q.vec.perm[23:16];
    rec_bytes[3] = {6'b0, meta_q.vec.flags.perm, meta_q.vec.flags.pivot};
    rec_bytes[4] = info.index;
    rec_bytes[5] = {4'b0, info.nt_m1, info.bits_axis_m1};
    rec_bytes[6] = info.tag[7:0];
    rec_bytes[7] = info.tag[15:8];
    for (int k = 0; k < BitsMax; k++) begin
      rec_bytes[HeadBytes+k] = llr[k];
    end
  end

  // beat addresses wrap inside the ring by compare and subtract
  assign ring_offset[0] = RingSizeW'(info.out_offset);
  for (genvar i = 1; i < RecBeatsMax; i++) begin : g_offset
    logic [RingSizeW-1:0] step;
    assign step = ring_offset[i-1] + 1'b1;
    assign ring_offset[i] = (step >= info.out_size) ? step - info.out_size : step;
  end

  always_comb begin
    rec_in.data = rec_bytes;
    for (int i = 0; i < RecBeatsMax; i++) begin
      rec_in.addr[i] = info.out_base + ring_offset[i][OutAddrW-1:0];
    end
    rec_in.beats    = RecBeatsW'(mzd_rec_beats(info.nt_m1, info.bits_axis_m1));
    rec_in.cell_id  = info.cell_id;
    rec_in.job_last = info.last;
    rec_in.pivot    = meta_q.vec.flags.pivot;
    rec_in.perm     = meta_q.vec.flags.perm;
  end

  assign push = c2_go_q;

  // ===========================================================================
  // Record queue
  // ===========================================================================

  mzd_fifo #(
      .data_t(record_t),
      .Depth (RecDepth)
  ) u_rec_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_data_i  (rec_in),
      .in_ready_o (rec_in_ready),
      .out_valid_o(rec_valid_o),
      .out_data_o (rec_out),
      .out_ready_i(rec_pop_i),
      .count_o    (rec_count)
  );

  assign rec_data_o     = rec_out.data;
  assign rec_addr_o     = rec_out.addr;
  assign rec_beats_o    = rec_out.beats;
  assign rec_cell_o     = rec_out.cell_id;
  assign rec_job_last_o = rec_out.job_last;
  assign rec_pivot_o    = rec_out.pivot;
  assign rec_perm_o     = rec_out.perm;

  // fields the LLR rule does not use
  logic unused_fields;
  if (KCap < KLimit) begin : g_spare_cand
    assign unused_fields = ^{info.k, info.clip, vec_i.cand[KLimit-1:KCap]};
  end else begin : g_all_cand
    assign unused_fields = ^{info.k, info.clip};
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vec_valid_i && !vec_ready_o |=> vec_valid_i && $stable(
      vec_i
  ));

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> rec_in_ready);

  a_inflight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      {1'b0, inflight_q} + {1'b0, rec_count} <= (RecCountW + 1)'(RecDepth));

  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_pop_i |-> rec_valid_o);

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept && !vec_i.flags.pivot && !vec_i.flags.perm |->
      vec_i.count != '0 && vec_i.count <= KW'(KMax));

  a_sorted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q && !meta_in_q.flags.pivot && !meta_in_q.flags.perm |-> lane_unsorted == '0);
`endif

endmodule
