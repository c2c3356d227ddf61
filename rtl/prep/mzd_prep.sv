// =============================================================================
// mzd_prep.sv : per-tile Gram matrix, MMSE matrix and noise reciprocals
// =============================================================================

module mzd_prep
  import mzd_pkg::*;
  import mzd_prep_pkg::*;
#(
    parameter mzd_pkg::mzd_cfg_t Cfg = mzd_pkg::MzdCfgDefault,
    localparam int unsigned NumCells = Cfg.num_cells
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // cell selection
    input  logic           [   NumCells-1:0]                hdr_avail_i,
    input  logic           [   NumCells-1:0]                slot_free_i,
    input  logic           [   NumCells-1:0][PrepWantW-1:0] want_i,
    output logic                                            slot_take_valid_o,
    output logic           [      CellW-1:0]                slot_take_cell_o,
    output logic                                            slot_count_valid_o,
    output logic           [      CellW-1:0]                slot_count_cell_o,
    output logic           [   TileVecW-1:0]                slot_count_o,
    // header read
    output logic                                            hdr_req_valid_o,
    output logic           [      CellW-1:0]                hdr_req_cell_o,
    input  logic                                            hdr_req_ready_i,
    input  logic                                            hdr_beat_valid_i,
    input  logic           [    InBeatW-1:0]                hdr_beat_data_i,
    input  logic                                            hdr_beat_last_i,
    input  logic           [    InAddrW-1:0]                hdr_vec_offset_i,
    output logic                                            hdr_beat_ready_o,
    // context writes
    output logic                                            ctx_wr_valid_o,
    output logic           [      CellW-1:0]                ctx_wr_cell_o,
    output logic           [CtxWordIdxW-1:0]                ctx_wr_word_o,
    output logic           [   CtxWordW-1:0]                ctx_wr_data_o,
    input  logic                                            ctx_wr_ready_i,
    output logic                                            ctx_done_valid_o,
    output logic           [      CellW-1:0]                ctx_done_cell_o,
    output mzd_tile_meta_t                                  ctx_done_meta_o,
    output logic           [   NumCells-1:0]                busy_o
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------
  localparam int unsigned CellIdxW = mzd_pkg::mzd_cell_idx_w(Cfg.num_cells);
  localparam int unsigned ChanBeats = HdrBeatsMax - 1;
  localparam int unsigned BeatIdxW = $clog2(HdrBeatsMax);
  localparam int unsigned InFlightW = 2;
  localparam int unsigned EntriesW = 7;
  localparam int unsigned RecipMantW = 33;
  localparam int unsigned RecipExtW = 40;
  localparam int unsigned LastWord = CtxStreamWords - 1;
  localparam int unsigned HoldDelay = 2;
  localparam logic [RecipW-1:0] RecipMax = '1;

  typedef logic [ChanBeats-1:0][InBeatW-1:0] chan_t;

  typedef enum logic [2:0] {
    StIdle,
    StRequest,
    StReceive,
    StCompute,
    StHandoff
  } front_state_e;

  typedef enum logic [1:0] {
    SigIdle,
    SigRecip,
    SigRsqrt,
    SigDone
  } sigma_state_e;

  // ===========================================================================
  // Cell choice, visits sized by the DWRR grants
  // ===========================================================================
  logic [NumCells-1:0] hold_q;
  logic [NumCells-1:0] eligible;
  logic [NumCells-1:0] take_mask;
  logic [CellIdxW-1:0] visit_cell_q;
  logic [PrepWantW-1:0] visit_left_q;
  logic pick_valid;
  logic pick_new;
  logic [CellIdxW-1:0] pick;
  logic [PrepWantW-1:0] pick_want;
  logic pick_valid_q;
  logic pick_new_q;
  logic [CellIdxW-1:0] pick_q;
  logic [PrepWantW-1:0] pick_want_q;
  logic take;
  logic visit_end;
  logic header_beat;
  logic [TileVecW-1:0] header_count;
  logic [HoldDelay-1:0] release_q;
  logic [CellW-1:0] release_cell_q[HoldDelay];

  assign eligible = hdr_avail_i & slot_free_i & ~hold_q & ~take_mask;

  // A visit takes tiles until their vectors cover what the cell wanted at its
  // start, the rest of its DWRR grant, then moves to the next cell in cell
  // order that wants vectors. A visit whose cell no longer wants vectors ends,
  // so the scheduler can move prep to a grant that comes first. The contexts
  // are then filled grant by grant in the order of the turns.
  always_comb begin
    logic [CellIdxW:0] next;
    next       = '0;
    pick_valid = 1'b0;
    pick_new   = 1'b0;
    pick       = visit_cell_q;
    pick_want  = '0;
    if (eligible[visit_cell_q] && visit_left_q != '0 && want_i[visit_cell_q] != '0) begin
      pick_valid = 1'b1;
    end else begin
      for (int step = 1; step <= int'(NumCells); step++) begin
        next = {1'b0, visit_cell_q} + (CellIdxW + 1)'(step);
        if (next >= (CellIdxW + 1)'(NumCells)) begin
          next = next - (CellIdxW + 1)'(NumCells);
        end
        if (!pick_valid && eligible[CellIdxW'(next)] && want_i[CellIdxW'(next)] != '0) begin
          pick_valid = 1'b1;
          pick_new   = 1'b1;
          pick       = CellIdxW'(next);
          pick_want  = want_i[CellIdxW'(next)];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_new_q   <= 1'b0;
      pick_q       <= '0;
      pick_want_q  <= '0;
      visit_cell_q <= CellIdxW'(NumCells - 1);
      visit_left_q <= '0;
    end else begin
      pick_valid_q <= pick_valid;
      pick_new_q   <= pick_new;
      pick_q       <= pick;
      pick_want_q  <= pick_want;
      if (take) begin
        visit_cell_q <= pick_q;
        if (pick_new_q) begin
          visit_left_q <= pick_want_q;
        end
      end else if (visit_end) begin
        visit_left_q <= '0;
      end else if (header_beat) begin
        visit_left_q <= (visit_left_q > PrepWantW'(header_count)) ?
            visit_left_q - PrepWantW'(header_count) : '0;
      end
    end
  end

  // ===========================================================================
  // Front stage: take, header read, Gram matrix, noise reciprocals
  // ===========================================================================
  front_state_e front_q;
  sigma_state_e sigma_state_q;
  logic [CellW-1:0] front_cell_q;
  logic [BeatIdxW-1:0] beat_idx_q;
  chan_t chan_q;
  mzd_tile_hdr_t front_hdr_q;
  logic [InAddrW-1:0] front_offset_q;
  logic [RecipW-1:0] inv_sigma2_q;
  logic [RecipW-1:0] inv_sigma_q;
  logic beat_take;
  logic gram_start;
  logic gram_busy;
  logic gram_done;
  logic gram_ready_q;
  logic signed [GramAccW-1:0] gram[NumGramAcc];
  logic handoff;
  logic back_free;

  // The pick is a cycle old, so it is taken only if the cell still has its
  // header and slot, which a flush can remove.
  assign take = (front_q == StIdle) && pick_valid_q && hdr_avail_i[pick_q] && slot_free_i[pick_q];
  assign take_mask = take ? NumCells'(1) << pick_q : '0;

  // A visit ends early when its cell has no header or slot while prep is
  // free, so that it never resumes on tiles of a later grant.
  assign visit_end = (front_q == StIdle) && !take && !eligible[visit_cell_q];
  assign beat_take = (front_q == StReceive) && hdr_beat_valid_i;
  assign header_beat = beat_take && (beat_idx_q == '0);
  assign header_count = TileVecW'(hdr_beat_data_i[31:16]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_q      <= StIdle;
      front_cell_q <= '0;
      beat_idx_q   <= '0;
      gram_ready_q <= 1'b0;
    end else begin
      unique case (front_q)
        StIdle: begin
          if (take) begin
            front_q      <= StRequest;
            front_cell_q <= CellW'(pick_q);
          end
        end
        StRequest: begin
          if (hdr_req_ready_i) begin
            front_q    <= StReceive;
            beat_idx_q <= '0;
          end
        end
        StReceive: begin
          if (beat_take) begin
            beat_idx_q <= beat_idx_q + 1'b1;
            if (hdr_beat_last_i) begin
              front_q <= StCompute;
            end
          end
        end
        StCompute: begin
          if (gram_done) begin
            gram_ready_q <= 1'b1;
          end
          if ((gram_done || gram_ready_q) && sigma_state_q == SigDone) begin
            front_q      <= StHandoff;
            gram_ready_q <= 1'b0;
          end
        end
        StHandoff: begin
          if (back_free) begin
            front_q <= StIdle;
          end
        end
        default: front_q <= StIdle;
      endcase
    end
  end

  // the Gram stage starts once the last beat sits in the channel buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gram_start <= 1'b0;
    end else begin
      gram_start <= (front_q == StReceive) && beat_take && hdr_beat_last_i;
    end
  end
  assign handoff = (front_q == StHandoff) && back_free;

  assign slot_take_valid_o = take;
  assign slot_take_cell_o = CellW'(pick_q);
  assign slot_count_valid_o = header_beat;
  assign slot_count_cell_o = front_cell_q;
  assign slot_count_o = header_count;
  assign hdr_req_valid_o = (front_q == StRequest);
  assign hdr_req_cell_o = front_cell_q;
  assign hdr_beat_ready_o = (front_q == StReceive);

  // A taken cell is held until its header count has dropped, two cycles
  // after the last header beat.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q         <= '0;
      release_q      <= '0;
      release_cell_q <= '{default: '0};
    end else begin
      release_q         <= {release_q[HoldDelay-2:0], beat_take && hdr_beat_last_i};
      release_cell_q[0] <= front_cell_q;
      for (int s = 1; s < int'(HoldDelay); s++) begin
        release_cell_q[s] <= release_cell_q[s-1];
      end
      for (int c = 0; c < int'(NumCells); c++) begin
        if (take && pick_q == CellIdxW'(c)) begin
          hold_q[c] <= 1'b1;
        end else if (release_q[HoldDelay-1] && release_cell_q[HoldDelay-1] == CellW'(c)) begin
          hold_q[c] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Header and channel beats
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (header_beat) begin
      front_hdr_q.nt_m1       <= NtW'(hdr_beat_data_i[7:0] - 8'd1);
      front_hdr_q.nr_m1       <= NrW'(hdr_beat_data_i[15:8] - 8'd1);
      front_hdr_q.count       <= header_count;
      front_hdr_q.priors      <= hdr_beat_data_i[32];
      front_hdr_q.reuse_order <= hdr_beat_data_i[33];
      front_hdr_q.prior_beats <= hdr_beat_data_i[41:40];
      front_hdr_q.tag         <= hdr_beat_data_i[63:48];
      front_hdr_q.sigma2      <= hdr_beat_data_i[95:64];
      front_offset_q          <= hdr_vec_offset_i;
      chan_q                  <= '0;
    end else if (beat_take) begin
      chan_q[beat_idx_q-1'b1] <= hdr_beat_data_i;
    end
  end

  mzd_prep_gram u_gram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(gram_start),
      .nt_m1_i(front_hdr_q.nt_m1),
      .nr_m1_i(front_hdr_q.nr_m1),
      .chan_i (chan_q),
      .busy_o (gram_busy),
      .done_o (gram_done),
      .gram_o (gram)
  );

  // ---------------------------------------------------------------------------
  // 1/sigma^2 and 1/sigma
  // ---------------------------------------------------------------------------
  logic sigma_start;
  logic sigma_busy;
  logic sigma_done;
  logic sigma_zero;
  logic [5:0] sigma_lz;
  logic [RecipMantW-1:0] sigma_mant;

  assign sigma_start = (sigma_state_q == SigRecip || sigma_state_q == SigRsqrt) && !sigma_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sigma_state_q <= SigIdle;
    end else if (header_beat) begin
      sigma_state_q <= SigRecip;
    end else if (sigma_done) begin
      sigma_state_q <= (sigma_state_q == SigRecip) ? SigRsqrt : SigDone;
    end else if (handoff) begin
      sigma_state_q <= SigIdle;
    end
  end

  // Start only once per phase: the unit is busy from the cycle after start
  logic sigma_started_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sigma_started_q <= 1'b0;
    end else if (header_beat || sigma_done) begin
      sigma_started_q <= 1'b0;
    end else if (sigma_start) begin
      sigma_started_q <= 1'b1;
    end
  end

  mzd_prep_recip u_sigma_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(sigma_start && !sigma_started_q),
      .rsqrt_i(sigma_state_q == SigRsqrt),
      .value_i(front_hdr_q.sigma2),
      .busy_o (sigma_busy),
      .done_o (sigma_done),
      .zero_o (sigma_zero),
      .lz_o   (sigma_lz),
      .mant_o (sigma_mant)
  );

  // round half up after a right shift by amount >= 1, saturate
  function automatic logic [RecipW-1:0] scale_recip(input logic [RecipExtW-1:0] value,
                                                    input int amount);
    logic [RecipExtW-1:0] rounded;
    rounded = ((value >> (amount - 1)) + RecipExtW'(1)) >> 1;
    return (rounded > RecipExtW'(RecipMax)) ? RecipMax : RecipW'(rounded);
  endfunction

  // 1/sigma^2 = mant 2^(lz-30); 1/sigma = mant 2^(k-14), k = floor((lz-16)/2)
  always_ff @(posedge clk_i) begin
    if (sigma_done) begin
      if (sigma_state_q == SigRecip) begin
        inv_sigma2_q <= sigma_zero ? RecipMax :
            scale_recip(RecipExtW'(sigma_mant) << 2, 32 - int'(sigma_lz));
      end else begin
        inv_sigma_q <= sigma_zero ? RecipMax :
            scale_recip(RecipExtW'(sigma_mant), 22 - (int'(sigma_lz) >> 1));
      end
    end
  end

  // ===========================================================================
  // Back stage: LDL solve and context writes
  // ===========================================================================
  logic back_busy_q;
  logic [CellW-1:0] back_cell_q;
  mzd_tile_meta_t back_meta_q;
  chan_t back_chan_q;
  logic signed [GramAccW-1:0] back_gram_q[NumGramAcc];
  logic solve_busy;
  logic solve_done;
  logic solved_q;
  logic signed [OpW-1:0] inv_re[NumRegs];
  logic signed [OpW-1:0] inv_im[NumRegs];
  logic [CtxWordIdxW-1:0] word_q;
  logic out_valid_q;
  logic out_advance;
  logic word_ready;
  logic [CtxWordW-1:0] word_data;
  logic last_accepted;
  mzd_tile_meta_t front_meta;

  assign back_free = !back_busy_q;

  // meta of the tile leaving the front stage
  always_comb begin
    logic [EntriesW-1:0] entries;
    logic [EntriesW-1:0] rows;
    rows                  = EntriesW'(front_hdr_q.nr_m1) + 1'b1;
    entries               = rows * (EntriesW'(front_hdr_q.nt_m1) + 1'b1);
    front_meta.hdr        = front_hdr_q;
    front_meta.vec_offset = front_offset_q;
    front_meta.hdr_beats  = 4'(1 + ((int'(entries) + 7) >> 3));
    front_meta.vec_beats  = 3'(((int'(rows) + 7) >> 3) + int'(front_hdr_q.prior_beats));
    front_meta.inv_sigma2 = inv_sigma2_q;
    front_meta.inv_sigma  = inv_sigma_q;
  end

  always_ff @(posedge clk_i) begin
    if (handoff) begin
      back_cell_q <= front_cell_q;
      back_meta_q <= front_meta;
      back_chan_q <= chan_q;
      back_gram_q <= gram;
    end
  end

  mzd_prep_solve u_solve (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (handoff),
      .nt_m1_i (front_hdr_q.nt_m1),
      .sigma2_i(front_hdr_q.sigma2),
      .gram_i  (gram),
      .busy_o  (solve_busy),
      .done_o  (solve_done),
      .inv_re_o(inv_re),
      .inv_im_o(inv_im)
  );

  // ---------------------------------------------------------------------------
  // Rows of the real-valued form [[Re Z, -Im Z], [Im Z, Re Z]]
  // ---------------------------------------------------------------------------
  typedef logic signed [OpW-1:0] cplx_mat_t[NtMax][NtMax];

  function automatic logic signed [OpW-1:0] neg_sat(input logic signed [OpW-1:0] value);
    return (value == {1'b1, {(OpW - 1) {1'b0}}}) ? {1'b0, {(OpW - 1) {1'b1}}} : -value;
  endfunction

  function automatic logic [CtxWordW-1:0] real_row(input cplx_mat_t zr, input cplx_mat_t zi,
                                                   input logic [NtW-1:0] nt_m1,
                                                   input logic [DimW-1:0] row);
    logic [CtxWordW-1:0] data;
    int nt;
    int p;
    int q;
    int a;
    int b;
    logic signed [OpW-1:0] z_re;
    logic signed [OpW-1:0] z_im;
    data = '0;
    nt   = int'(nt_m1) + 1;
    for (int col = 0; col < int'(DimMax); col++) begin
      if (int'(row) < 2 * nt && col < 2 * nt) begin
        p = (int'(row) >= nt) ? 1 : 0;
        q = (col >= nt) ? 1 : 0;
        a = int'(row) - p * nt;
        b = col - q * nt;
        if (a <= b) begin
          z_re = zr[a][b];
          z_im = zi[a][b];
        end else begin
          z_re = zr[b][a];
          z_im = neg_sat(zi[b][a]);
        end
        if (p == q) begin
          data[32*col+:32] = z_re;
        end else if (p == 1) begin
          data[32*col+:32] = z_im;
        end else begin
          data[32*col+:32] = neg_sat(z_im);
        end
      end
    end
    return data;
  endfunction

  cplx_mat_t gram_re;
  cplx_mat_t gram_im;
  cplx_mat_t mmse_re;
  cplx_mat_t mmse_im;

  // G entries rounded half away from zero, so that G stays exactly symmetric
  function automatic logic signed [OpW-1:0] round_gram(input logic signed [GramAccW-1:0] value);
    logic signed [GramAccW-1:0] half;
    half = value[GramAccW-1] ? GramAccW'((1 << (GramRound - 1)) - 1) : GramAccW'(1 << (GramRound - 1));
    return OpW'((value + half) >>> GramRound);
  endfunction

  always_comb begin
    gram_re = '{default: '0};
    gram_im = '{default: '0};
    mmse_re = '{default: '0};
    mmse_im = '{default: '0};
    for (int i = 0; i < int'(NtMax); i++) begin
      gram_re[i][i] = round_gram(back_gram_q[i]);
      for (int j = i + 1; j < int'(NtMax); j++) begin
        int p;
        p = (i == 0) ? j - 1 : (i == 1) ? j + 1 : 5;
        gram_re[i][j] = round_gram(back_gram_q[4+2*p]);
        gram_im[i][j] = round_gram(back_gram_q[5+2*p]);
      end
      for (int j = i; j < int'(NtMax); j++) begin
        mmse_re[i][j] = inv_re[inv_reg(i, j)];
        mmse_im[i][j] = inv_im[inv_reg(i, j)];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Context writer
  // ---------------------------------------------------------------------------
  always_comb begin
    word_data = '0;
    if (word_q == CtxWordIdxW'(CtxMetaWord)) begin
      word_data = CtxWordW'(back_meta_q);
    end else if (word_q < CtxWordIdxW'(CtxGramWord)) begin
      word_data = back_chan_q[word_q-CtxWordIdxW'(CtxChanWord)];
    end else if (word_q < CtxWordIdxW'(CtxMmseWord)) begin
      word_data = real_row(gram_re, gram_im, back_meta_q.hdr.nt_m1,
                           DimW'(word_q - CtxWordIdxW'(CtxGramWord)));
    end else begin
      word_data = real_row(mmse_re, mmse_im, back_meta_q.hdr.nt_m1,
                           DimW'(word_q - CtxWordIdxW'(CtxMmseWord)));
    end
  end

  assign word_ready = back_busy_q && (word_q <= CtxWordIdxW'(LastWord)) &&
      ((word_q < CtxWordIdxW'(CtxMmseWord)) || solved_q);
  assign out_advance = !out_valid_q || ctx_wr_ready_i;
  assign last_accepted = out_valid_q && ctx_wr_ready_i && (ctx_wr_word_o == CtxWordIdxW'(LastWord));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_busy_q <= 1'b0;
      solved_q    <= 1'b0;
      word_q      <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (handoff) begin
        back_busy_q <= 1'b1;
        solved_q    <= 1'b0;
        word_q      <= '0;
      end else if (last_accepted) begin
        back_busy_q <= 1'b0;
      end
      if (solve_done) begin
        solved_q <= 1'b1;
      end
      if (out_advance) begin
        out_valid_q <= word_ready;
        if (word_ready) begin
          word_q <= word_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_advance && word_ready) begin
      ctx_wr_word_o <= word_q;
      ctx_wr_data_o <= word_data;
    end
  end

  assign ctx_wr_valid_o = out_valid_q;
  assign ctx_wr_cell_o  = back_cell_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_done_valid_o <= 1'b0;
    end else begin
      ctx_done_valid_o <= last_accepted;
    end
  end

  assign ctx_done_cell_o = back_cell_q;
  assign ctx_done_meta_o = back_meta_q;

  // ===========================================================================
  // Tiles in flight per cell
  // ===========================================================================
  logic [NumCells-1:0][InFlightW-1:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      for (int c = 0; c < int'(NumCells); c++) begin
        in_flight_q[c] <= in_flight_q[c]
            + InFlightW'(take && pick_q == CellIdxW'(c))
            - InFlightW'(ctx_done_valid_o && ctx_done_cell_o == CellW'(c));
      end
    end
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_busy
    assign busy_o[c] = (in_flight_q[c] != '0);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hdr_req_valid_o && !hdr_req_ready_i |=> hdr_req_valid_o && $stable(
      hdr_req_cell_o
  ));

  a_ctx_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_wr_valid_o && !ctx_wr_ready_i |=> ctx_wr_valid_o && $stable(
      ctx_wr_word_o
  ) && $stable(
      ctx_wr_data_o
  ) && $stable(
      ctx_wr_cell_o
  ));

  a_take_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_take_valid_o |-> hdr_avail_i[CellIdxW'(slot_take_cell_o)] && slot_free_i[CellIdxW'(slot_take_cell_o)]);

  a_take_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> !hold_q[pick_q]);

  a_visit_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take |-> (pick_new_q ? pick_want_q : visit_left_q) != '0);

  a_header_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_take && hdr_beat_last_i && !header_beat |->
      4'(beat_idx_q) + 4'd1 == front_meta.hdr_beats);

  a_in_flight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take |-> in_flight_q[CellIdxW'(slot_take_cell_o)] != '1);

  a_done_after_solve :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_done_valid_o |-> !solve_busy);

  a_gram_idle_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gram_start |-> !gram_busy);
`endif

endmodule
