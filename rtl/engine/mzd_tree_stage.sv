// =============================================================================
// mzd_tree_stage.sv : one K-best level with 16 metric lanes
// =============================================================================

module mzd_tree_stage
  import mzd_pkg::*;
  import mzd_tree_pkg::*;
#(
    parameter mzd_pkg::mzd_cfg_t Cfg = mzd_pkg::MzdCfgDefault,
    parameter int unsigned Level = 0
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          in_valid_i,
    input  mzd_tree_tok_t in_tok_i,
    output logic          in_ready_o,
    output logic          out_valid_o,
    output mzd_tree_tok_t out_tok_o,
    input  logic          out_ready_i
);

  localparam int unsigned KMax = Cfg.k_max;
  localparam int unsigned Slots = (KMax + 7) / 8;  // parents started per cycle
  localparam int unsigned Terms = (Level > 0) ? Level : 1;  // earlier levels
  localparam bit HasTerms = (Level > 0);
  localparam int unsigned IdxW = $clog2(KMax);
  localparam int unsigned PtrW = KW + 1;
  localparam int unsigned GapW = $clog2(StartGap + 1);
  localparam int unsigned SumW = KW + BitsAxisMax + 1;
  localparam int unsigned AxisBits = BitsAxisMax;
  localparam int unsigned PriorIdxW = $clog2(BitsMax);
  localparam bit HasRest = (Level + 1 < DimMax);  // rows of later levels to carry
  localparam int unsigned RestFirst = HasRest ? mzd_tri(Level + 1, 0) : 0;
  localparam int unsigned RestCoefs = HasRest ? TriCount - RestFirst : 1;
  localparam int unsigned RestRows = HasRest ? DimMax - 1 - Level : 1;

  // a parent path holds the levels above this one only
  typedef logic [Terms-1:0][LevelW-1:0] prefix_t;
  typedef prefix_t [KMax-1:0] hold_t;

  typedef struct packed {
    logic [RestCoefs-1:0][CoefW-1:0]  coef;
    logic [RestRows-1:0][OffsetW-1:0] offset;
  } rest_t;

  logic                           advance;

  // ===========================================================================
  // Level setup from the incoming token
  // ===========================================================================

  logic [      NtW-1:0]           in_nt_m1;
  logic [BitsAxisW-1:0]           in_bits_m1;
  logic [       KW-1:0]           in_k_raw;
  logic                           in_active;
  logic [ BitsEffW-1:0]           in_bits;
  logic [       KW-1:0]           in_k;
  logic [     DimW-1:0]           in_dim;
  logic [   BitsEffW:0]           axis_bits;
  logic [  PriorIdxW:0]           prior_base;
  logic [ AxisBits-1:0][LlrW-1:0] in_axis;

  assign in_nt_m1   = in_tok_i.pass.info.nt_m1;
  assign in_bits_m1 = in_tok_i.pass.info.bits_axis_m1;
  assign in_k_raw   = in_tok_i.pass.info.k;
  assign in_active  = (4'(Level) < {1'b0, in_nt_m1, 1'b0} + 4'd2);
  assign in_bits    = in_active ? BitsEffW'(in_bits_m1) + 1'b1 : '0;
  assign in_dim     = in_tok_i.pass.perm[DimW*Level+:DimW];
  assign axis_bits  = {2'b0, in_bits_m1} + 1'b1;

  always_comb begin
    if (in_k_raw == '0) begin
      in_k = KW'(1);
    end else if (32'(in_k_raw) > KMax) begin
      in_k = KW'(KMax);
    end else begin
      in_k = in_k_raw;
    end
  end

  // first prior of this axis: I of layer d at d*2b, Q of layer d-Nt at (d-Nt)*2b+b
  always_comb begin
    logic [DimW-1:0] layer;
    logic            axis_q;
    axis_q = ({1'b0, in_dim} >= {1'b0, in_nt_m1} + 1'b1);
    layer = axis_q ? in_dim - DimW'(in_nt_m1) - 1'b1 : in_dim;
    prior_base = (PriorIdxW + 1)'(layer) * (PriorIdxW + 1)'({axis_bits, 1'b0})
               + (axis_q ? (PriorIdxW + 1)'(axis_bits) : '0);
    for (int j = 0; j < AxisBits; j++) begin
      in_axis[j] = in_tok_i.pass.prior[PriorIdxW'(prior_base+(PriorIdxW+1)'(j))];
    end
  end

  // ===========================================================================
  // Parent list
  // ===========================================================================

  logic                                 list_valid_q;
  logic        [      KW-1:0]           list_count_q;
  logic        [   CostW-1:0]           list_cost_q   [   KMax];
  prefix_t                              list_prefix_q [   KMax];
  logic signed [   CoefW-1:0]           list_coef_q   [Level+1];
  logic signed [ OffsetW-1:0]           list_offset_q;
  logic        [AxisBits-1:0][LlrW-1:0] list_axis_q;
  logic        [BitsEffW-1:0]           list_bits_q;
  logic        [      KW-1:0]           list_k_q;

  logic                                 load;
  logic                                 list_free;
  logic                                 pass_in_ready;
  logic                                 hold_in_ready;
  logic                                 rest_in_ready;

  assign in_ready_o = list_free && pass_in_ready && rest_in_ready;
  assign load       = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i) begin
    if (load) begin
      list_count_q <= in_tok_i.list.count;
      for (int r = 0; r < KMax; r++) begin
        list_cost_q[r]   <= in_tok_i.list.cost[r];
        list_prefix_q[r] <= HasTerms ? in_tok_i.list.path[r][Terms-1:0] : '0;
      end
      for (int p = 0; p <= Level; p++) begin
        list_coef_q[p] <= in_active ? $signed(in_tok_i.coef.coef[mzd_tri(Level, p)]) : '0;
      end
      list_offset_q <= in_active ? $signed(in_tok_i.coef.offset[Level]) : '0;
      list_axis_q   <= in_active ? in_axis : '0;
      list_bits_q   <= in_bits;
      list_k_q      <= in_k;
    end
  end

  // ===========================================================================
  // Issue
  // ===========================================================================

  logic [PtrW-1:0] ptr_q;
  logic [GapW-1:0] gap_q;
  logic [PtrW-1:0] group;
  logic            first;
  logic            last;
  logic            fire;
  logic [SumW-1:0] children;
  logic [  KW-1:0] count_next;

  // parents per cycle: all children of a parent in one batch, at most Slots parents
  always_comb begin
    group = PtrW'(1);
    for (int g = 2; g <= 16; g = g * 2) begin
      if (g <= Slots && (g << list_bits_q) <= Lanes) begin
        group = PtrW'(g);
      end
    end
  end

  assign first = (ptr_q == '0);
  assign last = (ptr_q + group >= PtrW'(list_count_q));
  assign fire = list_valid_q && advance && (!first || (gap_q >= GapW'(StartGap) && hold_in_ready));
  assign list_free = !list_valid_q || (fire && last);
  assign children = SumW'(list_count_q) << list_bits_q;
  assign count_next = (children < SumW'(list_k_q)) ? KW'(children) : list_k_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_valid_q <= 1'b0;
      ptr_q        <= '0;
      gap_q        <= GapW'(StartGap);
    end else begin
      if (load) begin
        list_valid_q <= 1'b1;
      end else if (fire && last) begin
        list_valid_q <= 1'b0;
      end
      if (fire) begin
        ptr_q <= last ? '0 : ptr_q + group;
      end
      if (fire && first) begin
        gap_q <= GapW'(1);
      end else if (advance && gap_q < GapW'(StartGap)) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Per-vector lane constants
  // ===========================================================================

  logic signed [   WeightW-1:0] weight_q    [ Terms];
  logic signed [     CoefW-1:0] diag_coef_q;
  logic signed [   OffsetW-1:0] offset_q;
  logic        [  BitsEffW-1:0] bits_q;
  logic signed [      ResW-1:0] multiple    [PamMax];
  logic signed [      ResW-1:0] own_level   [PamMax];
  logic signed [      ResW-1:0] own         [ Lanes];
  logic        [PriorCostW-1:0] prior       [ Lanes];
  logic        [PriorCostW-1:0] prior_q     [ Lanes];

  // The own terms are expanded from registered inputs. The lanes copy them two
  // cycles after the first issue, before the next start can change them.
  always_ff @(posedge clk_i) begin
    if (fire && first) begin
      for (int p = 0; p < Terms; p++) begin
        weight_q[p] <= HasTerms ? WeightW'(list_coef_q[p]) <<< 1 : '0;
      end
      diag_coef_q <= list_coef_q[Level];
      offset_q    <= list_offset_q;
      bits_q      <= list_bits_q;
      prior_q     <= prior;
    end
  end

  // own term 2 l'_qq * i + C of each lane's level index i
  always_comb begin
    logic signed [ResW-1:0] diag;
    diag         = ResW'(diag_coef_q) <<< 1;
    multiple[0]  = '0;
    multiple[1]  = diag;
    multiple[2]  = diag <<< 1;
    multiple[3]  = diag + (diag <<< 1);
    multiple[4]  = diag <<< 2;
    multiple[5]  = diag + (diag <<< 2);
    multiple[6]  = multiple[3] <<< 1;
    multiple[7]  = (diag <<< 3) - diag;
    multiple[8]  = diag <<< 3;
    multiple[9]  = diag + (diag <<< 3);
    multiple[10] = multiple[5] <<< 1;
    multiple[11] = multiple[3] + (diag <<< 3);
    multiple[12] = multiple[3] <<< 2;
    multiple[13] = multiple[5] + (diag <<< 3);
    multiple[14] = multiple[7] <<< 1;
    multiple[15] = (diag <<< 4) - diag;
    for (int i = 0; i < PamMax; i++) begin
      own_level[i] = ResW'(offset_q) + multiple[i];
    end
    for (int l = 0; l < Lanes; l++) begin
      own[l] = own_level[0];
      for (int b = 1; b <= BitsAxisMax; b++) begin
        if (bits_q >= BitsEffW'(b)) own[l] = own_level[l%(1<<b)];
      end
    end
  end

  // prior cost of each lane's level
  always_comb begin
    logic        [LevelW-1:0] level;
    logic        [LevelW-1:0] label;
    logic        [LevelW-1:0] mirror;
    logic                     bit_one;
    logic                     disagree;
    logic signed [  LlrW-1:0] llr;
    logic        [    LlrW:0] magnitude;
    level     = '0;
    disagree  = 1'b0;
    label     = '0;
    mirror    = '0;
    bit_one   = 1'b0;
    llr       = '0;
    magnitude = '0;
    for (int l = 0; l < Lanes; l++) begin
      level  = LevelW'(l) & LevelW'((1 << list_bits_q) - 1);
      mirror   = ~level & LevelW'((1 << list_bits_q) - 1);
      label    = mirror ^ (mirror >> 1);
      prior[l] = '0;
      for (int j = 0; j < AxisBits; j++) begin
        bit_one   = label[2'(list_bits_q-BitsEffW'(j)-1'b1)];
        llr       = $signed(list_axis_q[j]);
        magnitude = (LlrW + 1)'((llr < 0) ? -int'(llr) : int'(llr));
        disagree  = (BitsEffW'(j) < list_bits_q) && ((llr > 0 && bit_one) || (llr < 0 && !bit_one));
        prior[l]  = prior[l] + ((PriorCostW'(magnitude) << PriorShift) & {PriorCostW{disagree}});
      end
    end
  end

  // ===========================================================================
  // Parent selection
  // ===========================================================================

  logic                                    b1_valid_q;
  mzd_tree_batch_t                         b1_q;
  logic            [   KW-1:0]             b1_base_q;
  logic            [Slots-1:0]             b1_slot_q;
  logic            [CostW-1:0]             b1_cost_q  [Slots];
  logic            [Terms-1:0][LevelW-1:0] b1_level_q [Slots];

  always_ff @(posedge clk_i) begin
    logic [PtrW-1:0] rank;
    if (advance) begin
      b1_q.first <= first;
      b1_q.last  <= last;
      b1_q.count <= count_next;
      b1_q.bits  <= list_bits_q;
      b1_base_q  <= KW'(ptr_q);
      for (int u = 0; u < Slots; u++) begin
        rank = ptr_q + PtrW'(u);
        b1_slot_q[u] <= (PtrW'(u) < group) && (rank < PtrW'(list_count_q));
        if (rank < PtrW'(KMax)) begin
          b1_cost_q[u]  <= list_cost_q[rank[IdxW-1:0]];
          b1_level_q[u] <= list_prefix_q[rank[IdxW-1:0]];
        end else begin
          b1_cost_q[u]  <= '0;
          b1_level_q[u] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_valid_q <= 1'b0;
    end else if (advance) begin
      b1_valid_q <= fire;
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic            b7_valid_q;
  mzd_tree_batch_t b7_q;
  mzd_tree_elem_t  b7_elem_q  [Lanes];

  mzd_tree_lanes #(
      .Level(Level),
      .Slots(Slots)
  ) u_lanes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .advance_i  (advance),
      .in_valid_i (b1_valid_q),
      .in_batch_i (b1_q),
      .in_base_i  (b1_base_q),
      .in_slot_i  (b1_slot_q),
      .in_cost_i  (b1_cost_q),
      .in_level_i (b1_level_q),
      .weight_i   (weight_q),
      .own_i      (own),
      .prior_i    (prior_q),
      .out_valid_o(b7_valid_q),
      .out_batch_o(b7_q),
      .out_elem_o (b7_elem_q)
  );

  // ===========================================================================
  // Selection
  // ===========================================================================

  logic            b9_valid;
  mzd_tree_batch_t b9;
  mzd_tree_elem_t  b9_elem  [Lanes];
  mzd_tree_elem_t  merged   [ KMax];

  mzd_tree_sort u_sort (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .advance_i  (advance),
      .in_valid_i (b7_valid_q),
      .in_batch_i (b7_q),
      .in_elem_i  (b7_elem_q),
      .out_valid_o(b9_valid),
      .out_batch_o(b9),
      .out_elem_o (b9_elem)
  );

  mzd_tree_merge #(
      .KMax(KMax)
  ) u_merge (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .advance_i (advance),
      .in_valid_i(b9_valid),
      .in_first_i(b9.first),
      .in_elem_i (b9_elem),
      .merged_o  (merged)
  );

  // ===========================================================================
  // Survivors
  // ===========================================================================

  logic                          out_valid_q;
  logic           [      KW-1:0] out_count_q;
  logic           [BitsEffW-1:0] out_bits_q;
  mzd_tree_elem_t                out_elem_q  [KMax];
  logic                          handoff;

  // a finished list waits here; the whole level stalls behind it
  assign advance = !(b9_valid && b9.last && out_valid_q);
  assign handoff = out_valid_q && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (advance && b9_valid && b9.last) begin
      out_valid_q <= 1'b1;
    end else if (handoff) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && b9_valid && b9.last) begin
      out_elem_q  <= merged;
      out_count_q <= b9.count;
      out_bits_q  <= b9.bits;
    end
  end

  // ===========================================================================
  // Resident vectors
  // ===========================================================================

  hold_t          hold_head;
  mzd_tree_pass_t pass_head;
  mzd_tree_coef_t rest_out;
  logic           hold_out_valid;
  logic           pass_out_valid;
  logic           rest_out_valid;

  if (HasTerms) begin : g_hold
    hold_t hold_in;

    always_comb begin
      for (int r = 0; r < KMax; r++) begin
        hold_in[r] = list_prefix_q[r];
      end
    end

    mzd_fifo #(
        .data_t(hold_t),
        .Depth (SlotDepth)
    ) u_hold_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (fire && first),
        .in_data_i  (hold_in),
        .in_ready_o (hold_in_ready),
        .out_valid_o(hold_out_valid),
        .out_data_o (hold_head),
        .out_ready_i(handoff),
        // verilator lint_off PINCONNECTEMPTY
        // occupancy is read from in_ready_o only
        .count_o    ()
        // verilator lint_on PINCONNECTEMPTY
    );
  end else begin : g_no_hold
    // every parent of the first level is the root
    assign hold_in_ready  = 1'b1;
    assign hold_out_valid = 1'b1;
    assign hold_head      = '0;
  end

  mzd_fifo #(
      .data_t(mzd_tree_pass_t),
      .Depth (SlotDepth)
  ) u_pass_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (load),
      .in_data_i  (in_tok_i.pass),
      .in_ready_o (pass_in_ready),
      .out_valid_o(pass_out_valid),
      .out_data_o (pass_head),
      .out_ready_i(handoff),
      // verilator lint_off PINCONNECTEMPTY
      // occupancy is read from in_ready_o only
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // coefficient rows of the later levels only
  if (HasRest) begin : g_rest
    rest_t rest_in;
    rest_t rest_head;

    assign rest_in.coef   = in_tok_i.coef.coef[TriCount-1:RestFirst];
    assign rest_in.offset = in_tok_i.coef.offset[DimMax-1:Level+1];

    mzd_fifo #(
        .data_t(rest_t),
        .Depth (SlotDepth)
    ) u_rest_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (load),
        .in_data_i  (rest_in),
        .in_ready_o (rest_in_ready),
        .out_valid_o(rest_out_valid),
        .out_data_o (rest_head),
        .out_ready_i(handoff),
        // verilator lint_off PINCONNECTEMPTY
        // occupancy is read from in_ready_o only
        .count_o    ()
        // verilator lint_on PINCONNECTEMPTY
    );

    always_comb begin
      rest_out                            = '0;
      rest_out.coef[TriCount-1:RestFirst] = rest_head.coef;
      rest_out.offset[DimMax-1:Level+1]   = rest_head.offset;
    end
  end else begin : g_no_rest
    assign rest_in_ready  = 1'b1;
    assign rest_out_valid = 1'b1;
    assign rest_out       = '0;
  end

  // ===========================================================================
  // Outgoing token
  // ===========================================================================

  // survivor i extends parent child >> bits with level child & (P-1)
  always_comb begin
    logic [ChildW-1:0] parent;
    logic [LevelW-1:0] level;
    parent               = '0;
    level                = '0;
    out_tok_o            = '0;
    out_tok_o.pass       = pass_head;
    out_tok_o.list.count = out_count_q;
    out_tok_o.coef       = rest_out;
    for (int i = 0; i < KMax; i++) begin
      if (KW'(i) < out_count_q) begin
        parent                 = out_elem_q[i].child >> out_bits_q;
        level                  = LevelW'(out_elem_q[i].child & ChildW'((1 << out_bits_q) - 1));
        out_tok_o.list.cost[i] = out_elem_q[i].cost;
        if (HasTerms && parent < ChildW'(KMax)) begin
          out_tok_o.list.path[i][Terms-1:0] = hold_head[parent];
        end
        out_tok_o.list.path[i][Level] = level;
      end
    end
  end

  assign out_valid_o = out_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_resident :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q |-> hold_out_valid && pass_out_valid && rest_out_valid);

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_tok_o
  ));

  a_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_tok_i
  ));

  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q |-> out_count_q != '0 && 32'(out_count_q) <= KMax);

  a_survivors_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_q |-> out_elem_q[0].valid);

  a_start_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire && first |-> gap_q >= GapW'(StartGap));
`endif

endmodule
