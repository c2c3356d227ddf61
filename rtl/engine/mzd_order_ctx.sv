// =============================================================================
// mzd_order_ctx.sv : per-slot H and A storage, Cholesky job
// =============================================================================

module mzd_order_ctx #(
    parameter mzd_pkg::mzd_cfg_t Cfg = mzd_pkg::MzdCfgDefault,
    localparam int unsigned NrMax = Cfg.nr_max
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    // load of one slot
    input  logic                                                     load_valid_i,
    input  logic                                                     load_slot_i,
    output logic                                                     load_busy_o,
    output logic                                                     load_done_o,
    output logic                                                     load_done_slot_o,
    // context stream
    input  logic                                                     ctx_valid_i,
    input  mzd_pkg::mzd_ctx_word_t                                   ctx_i,
    output logic                                                     ctx_ready_o,
    // Cholesky job
    output logic                                                     chol_job_valid_o,
    output mzd_pkg::mzd_chol_job_t                                   chol_job_o,
    input  logic                                                     chol_job_ready_i,
    output logic                                                     chol_sent_o,
    output logic                                                     chol_sent_slot_o,
    // H read, eight consecutive entries from base
    input  logic                                                     h_slot_i,
    input  logic                   [mzd_order_pkg::EntryW-1:0]       h_base_i,
    output mzd_order_pkg::lanes_t                                    h_lanes_o,
    // A read, one column
    input  logic                                                     a_slot_i,
    input  logic                   [        mzd_pkg::DimW-1:0]       a_col_i,
    output logic                   [      mzd_pkg::DimMax-1:0][31:0] a_col_o
);

  import mzd_pkg::*;
  import mzd_order_pkg::*;

  localparam int unsigned HWords = (NrMax * NtMax + Lanes - 1) / Lanes;
  localparam int unsigned LastWord = CtxStreamWords - 1;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  lanes_t                                         h_q              [2][HWords];
  lanes_t                                         a_q              [2][DimMax];
  logic           [     DimMax-1:0][CtxWordW-1:0] gram_q;
  logic           [     RecipW-1:0]               inv_sigma_q;
  logic           [     RecipW-1:0]               inv_sigma_load_q;

  // ---------------------------------------------------------------------------
  // Loader
  // ---------------------------------------------------------------------------
  logic                                           loading_q;
  logic                                           load_slot_q;
  logic           [CtxWordIdxW-1:0]               expect_q;
  logic                                           gram_full_q;
  logic                                           gram_word;
  logic                                           ctx_fire;
  // only 1/sigma of the tile meta word goes to mzd_chol
  // verilator lint_off UNUSEDSIGNAL
  mzd_tile_meta_t                                 meta;
  // verilator lint_on UNUSEDSIGNAL

  assign gram_word = (ctx_i.word >= CtxWordIdxW'(CtxGramWord)) &&
                     (ctx_i.word < CtxWordIdxW'(CtxMmseWord));

  // The single Gram buffer holds a job until mzd_chol takes it, so a second
  // job's G rows wait here rather than overwrite it.
  assign ctx_ready_o = loading_q && !(gram_word && gram_full_q);
  assign ctx_fire = ctx_valid_i && ctx_ready_o;
  assign load_busy_o = loading_q;
  assign meta = mzd_tile_meta_t'(ctx_i.data[$bits(mzd_tile_meta_t)-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loading_q        <= 1'b0;
      load_slot_q      <= 1'b0;
      expect_q         <= '0;
      load_done_o      <= 1'b0;
      load_done_slot_o <= 1'b0;
    end else begin
      load_done_o <= 1'b0;
      if (load_valid_i) begin
        loading_q   <= 1'b1;
        load_slot_q <= load_slot_i;
        expect_q    <= '0;
      end else if (ctx_fire) begin
        expect_q <= expect_q + 1'b1;
        if (ctx_i.word == CtxWordIdxW'(LastWord)) begin
          loading_q        <= 1'b0;
          load_done_o      <= 1'b1;
          load_done_slot_o <= load_slot_q;
        end
      end
    end
  end

  // context words into the slot
  always_ff @(posedge clk_i) begin
    if (ctx_fire) begin
      if (ctx_i.word == CtxWordIdxW'(CtxMetaWord)) begin
        inv_sigma_load_q <= meta.inv_sigma;
      end
      for (int w = 0; w < HWords; w++) begin
        if (ctx_i.word == CtxWordIdxW'(CtxChanWord + w)) begin
          h_q[load_slot_q][w] <= ctx_i.data;
        end
      end
      for (int i = 0; i < DimMax; i++) begin
        if (ctx_i.word == CtxWordIdxW'(CtxGramWord + i)) begin
          gram_q[i] <= ctx_i.data;
        end
        if (ctx_i.word == CtxWordIdxW'(CtxMmseWord + i)) begin
          a_q[load_slot_q][i] <= ctx_i.data;
        end
      end
      if (ctx_i.word == CtxWordIdxW'(CtxGramWord)) begin
        inv_sigma_q <= inv_sigma_load_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cholesky job
  // ---------------------------------------------------------------------------
  logic chol_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gram_full_q <= 1'b0;
      chol_slot_q <= 1'b0;
    end else begin
      if (ctx_fire && ctx_i.word == CtxWordIdxW'(CtxMmseWord - 1)) begin
        gram_full_q <= 1'b1;
        chol_slot_q <= load_slot_q;
      end else if (chol_job_valid_o && chol_job_ready_i) begin
        gram_full_q <= 1'b0;
      end
    end
  end

  assign chol_job_valid_o = gram_full_q;
  assign chol_job_o.inv_sigma = inv_sigma_q;
  assign chol_sent_o = chol_job_valid_o && chol_job_ready_i;
  assign chol_sent_slot_o = chol_slot_q;

  always_comb begin
    for (int i = 0; i < DimMax; i++) begin
      chol_job_o.gram[i] = gram_q[i];
    end
  end

  // ---------------------------------------------------------------------------
  // H read
  // ---------------------------------------------------------------------------
  // Eight entries from any base straddle at most two words, so two word reads
  // and a lane shift replace a full 64:1 mux per lane.
  logic   [ EntryW-4:0]            base_word;
  logic   [        2:0]            base_lane;
  lanes_t                          word_lo;
  lanes_t                          word_hi;
  logic   [2*Lanes-1:0][LaneW-1:0] window;

  assign base_word = h_base_i[EntryW-1:3];
  assign base_lane = h_base_i[2:0];

  always_comb begin
    word_lo = '0;
    word_hi = '0;
    for (int w = 0; w < HWords; w++) begin
      if (32'(base_word) == w) begin
        word_lo = h_q[h_slot_i][w];
      end
      if (32'(base_word) + 1 == w) begin
        word_hi = h_q[h_slot_i][w];
      end
    end
    window = {word_hi, word_lo};
    for (int l = 0; l < Lanes; l++) begin
      h_lanes_o[l] = window[32'(base_lane)+l];
    end
  end

  // ---------------------------------------------------------------------------
  // A read
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < DimMax; i++) begin
      a_col_o[i] = a_q[a_slot_i][i][a_col_i];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_word_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_fire |-> ctx_i.word == expect_q);

  a_load_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_valid_i |-> !loading_q);

  a_ctx_in_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_valid_i |-> loading_q || load_valid_i)
  else $error("mzd_order_ctx: context word without a job");

  a_chol_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chol_job_valid_o && !chol_job_ready_i |=> chol_job_valid_o && $stable(
      chol_job_o
  ));
`endif

endmodule
