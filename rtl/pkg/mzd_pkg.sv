// =============================================================================
// mzd_pkg.sv : shared types, formats and build configuration
// =============================================================================

package mzd_pkg;

  // ===========================================================================
  // Build configuration
  // ===========================================================================

  typedef struct packed {
    int unsigned num_cells;
    int unsigned nr_max;
    int unsigned k_max;
    int unsigned num_engines;
  } mzd_cfg_t;

  localparam mzd_cfg_t MzdCfgDefault = '{num_cells: 8, nr_max: 16, k_max: 16, num_engines: 2};

  // ===========================================================================
  // Limits of every build
  // ===========================================================================

  localparam int unsigned CellsLimit = 8;
  localparam int unsigned NrFloor = 4;
  localparam int unsigned NrLimit = 16;
  localparam int unsigned KFloor = 4;
  localparam int unsigned KLimit = 32;
  localparam int unsigned EnginesLimit = 4;
  localparam int unsigned NtMax = 4;
  localparam int unsigned DimMax = 2 * NtMax;
  localparam int unsigned BitsAxisMax = 4;
  localparam int unsigned BitsMax = NtMax * 2 * BitsAxisMax;
  localparam int unsigned PamMax = 1 << BitsAxisMax;

  localparam int unsigned CellW = 3;
  localparam int unsigned EngineW = 2;
  localparam int unsigned DestW = 4;
  localparam int unsigned DimW = 3;
  localparam int unsigned LevelW = 4;
  localparam int unsigned KW = 6;
  localparam int unsigned BitsAxisW = 2;
  localparam int unsigned NtW = 2;
  localparam int unsigned NrW = 4;

  // ===========================================================================
  // Streams, memories and rings
  // ===========================================================================

  localparam int unsigned InBeatW = 256;
  localparam int unsigned OutBeatW = 128;
  localparam int unsigned InDepth = 1024;
  localparam int unsigned OutDepth = 1024;
  localparam int unsigned InAddrW = 10;
  localparam int unsigned OutAddrW = 10;
  localparam int unsigned RingSizeW = 11;
  localparam int unsigned CreditW = 11;
  localparam int unsigned DcreditW = 16;
  localparam int unsigned VecCountW = 16;
  localparam int unsigned RdBeatsW = 8;

  localparam int unsigned QuantumVectors = 32;
  localparam int unsigned JobVecW = 6;
  localparam int unsigned TileVecMax = 256;
  localparam int unsigned TileVecW = 9;
  localparam int unsigned IndexW = 8;
  localparam int unsigned TagW = 16;

  localparam int unsigned CtxSlots = 4;
  localparam int unsigned CtxSlotW = 2;
  localparam int unsigned PrepWantW = 9;
  localparam int unsigned CtxWords = 32;
  localparam int unsigned CtxWordIdxW = 5;
  localparam int unsigned CtxWordW = 256;
  localparam int unsigned CtxStreamWords = 25;

  // context slot layout, in words
  localparam int unsigned CtxMetaWord = 0;
  localparam int unsigned CtxChanWord = 1;
  localparam int unsigned CtxGramWord = 9;
  localparam int unsigned CtxMmseWord = 17;

  // tile header packet
  localparam int unsigned HdrBeatsMax = 9;
  localparam int unsigned VecBeatsMax = 4;
  localparam int unsigned PriorBeatsMax = 2;
  localparam int unsigned RecBeatsMax = 3;

  // ===========================================================================
  // Number formats (two's complement unless unsigned)
  // ===========================================================================

  localparam int unsigned SampleW = 16;  // H, y entries
  localparam int unsigned SampleFrac = 11;
  localparam int unsigned Sigma2W = 32;  // unsigned
  localparam int unsigned Sigma2Frac = 16;
  localparam int unsigned GramW = 32;  // G = Hr'Hr
  localparam int unsigned GramFrac = 16;
  localparam int unsigned MmseW = 32;  // A = (G + 2 sigma^2 I)^-1
  localparam int unsigned MmseFrac = 20;
  localparam int unsigned RecipW = 32;  // 1/sigma^2, 1/sigma, unsigned
  localparam int unsigned RecipFrac = 16;
  localparam int unsigned MfW = 32;  // m = Hr'y
  localparam int unsigned MfFrac = 16;
  localparam int unsigned FactorW = 24;  // L / sigma
  localparam int unsigned FactorFrac = 12;
  localparam int unsigned SolW = 24;  // unconstrained solution
  localparam int unsigned SolFrac = 16;
  localparam int unsigned CostW = 24;  // path metric, unsigned, LLR units
  localparam int unsigned CostFrac = 6;
  localparam int unsigned LlrW = 8;
  localparam int unsigned LlrFrac = 2;
  localparam int unsigned PermW = DimMax * DimW;

  // ===========================================================================
  // External buses
  // ===========================================================================

  typedef struct packed {
    logic               tvalid;
    logic [InBeatW-1:0] tdata;
    logic [DestW-1:0]   tdest;
    logic               tlast;
  } mzd_axis_in_req_t;

  typedef struct packed {logic tready;} mzd_axis_in_rsp_t;

  typedef struct packed {
    logic                tvalid;
    logic [OutBeatW-1:0] tdata;
    logic [DestW-1:0]    tdest;
    logic                tlast;
  } mzd_axis_out_req_t;

  typedef struct packed {logic tready;} mzd_axis_out_rsp_t;

  // input credits returned to the sender
  typedef struct packed {
    logic               valid;
    logic [DestW-1:0]   cell_id;
    logic [CreditW-1:0] beats;
    logic               init;
  } mzd_credit_req_t;

  typedef struct packed {logic ready;} mzd_credit_rsp_t;

  // downstream credits granted by the sink
  typedef struct packed {
    logic               valid;
    logic [DestW-1:0]   cell_id;
    logic [CreditW-1:0] beats;
  } mzd_dcredit_req_t;

  typedef struct packed {logic ready;} mzd_dcredit_rsp_t;

  localparam int unsigned AxilAddrW = 12;
  localparam int unsigned AxilDataW = 32;

  typedef struct packed {
    logic                   aw_valid;
    logic [AxilAddrW-1:0]   aw_addr;
    logic [2:0]             aw_prot;
    logic                   w_valid;
    logic [AxilDataW-1:0]   w_data;
    logic [AxilDataW/8-1:0] w_strb;
    logic                   b_ready;
    logic                   ar_valid;
    logic [AxilAddrW-1:0]   ar_addr;
    logic [2:0]             ar_prot;
    logic                   r_ready;
  } mzd_axil_req_t;

  typedef struct packed {
    logic                 aw_ready;
    logic                 w_ready;
    logic                 b_valid;
    logic [1:0]           b_resp;
    logic                 ar_ready;
    logic                 r_valid;
    logic [AxilDataW-1:0] r_data;
    logic [1:0]           r_resp;
  } mzd_axil_rsp_t;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlverr = 2'b10;

  // ===========================================================================
  // Cell configuration and state
  // ===========================================================================

  typedef enum logic [1:0] {
    CellDisabled = 2'd0,
    CellActive   = 2'd1,
    CellFaulted  = 2'd2,
    CellFlushing = 2'd3
  } mzd_cell_state_e;

  typedef struct packed {
    logic [BitsAxisW-1:0] bits_axis_m1;
    logic [KW-1:0]        k;
    logic                 order_complex;
    logic [LlrW-1:0]      clip;
    logic [2:0]           weight;
    logic [InAddrW-1:0]   in_base;
    logic [RingSizeW-1:0] in_size;
    logic [OutAddrW-1:0]  out_base;
    logic [RingSizeW-1:0] out_size;
  } mzd_cell_cfg_t;

  // ===========================================================================
  // Tiles, jobs and context
  // ===========================================================================

  typedef struct packed {
    logic [NtW-1:0]      nt_m1;
    logic [NrW-1:0]      nr_m1;
    logic [TileVecW-1:0] count;
    logic                priors;
    logic                reuse_order;
    logic [1:0]          prior_beats;
    logic [TagW-1:0]     tag;
    logic [Sigma2W-1:0]  sigma2;
  } mzd_tile_hdr_t;

  // context word 0 of a slot
  typedef struct packed {
    mzd_tile_hdr_t      hdr;
    logic [InAddrW-1:0] vec_offset;
    logic [3:0]         hdr_beats;
    logic [2:0]         vec_beats;
    logic [RecipW-1:0]  inv_sigma2;
    logic [RecipW-1:0]  inv_sigma;
  } mzd_tile_meta_t;

  typedef struct packed {
    logic [CtxWordIdxW-1:0] word;
    logic [CtxWordW-1:0]    data;
  } mzd_ctx_word_t;

  typedef struct packed {
    logic [CellW-1:0]     cell_id;
    logic [NtW-1:0]       nt_m1;
    logic [NrW-1:0]       nr_m1;
    logic [BitsAxisW-1:0] bits_axis_m1;
    logic [KW-1:0]        k;
    logic                 order_complex;
    logic [LlrW-1:0]      clip;
    logic                 priors;
    logic                 reuse_order;
    logic [1:0]           prior_beats;
    logic [2:0]           vec_beats;
    logic [JobVecW-1:0]   vectors;
    logic [IndexW-1:0]    first_index;
    logic [TagW-1:0]      tag;
    logic [OutAddrW-1:0]  out_base;
    logic [RingSizeW-1:0] out_size;
    logic [OutAddrW-1:0]  out_offset;
  } mzd_job_t;

  // input SRAM read request of one job
  typedef struct packed {
    logic [CellW-1:0]    cell_id;
    logic [InAddrW-1:0]  offset;
    logic [RdBeatsW-1:0] beats;
  } mzd_rd_req_t;

  // ===========================================================================
  // Engine tokens
  // ===========================================================================

  typedef struct packed {
    logic [CellW-1:0]     cell_id;
    logic [NtW-1:0]       nt_m1;
    logic [BitsAxisW-1:0] bits_axis_m1;
    logic [KW-1:0]        k;
    logic [LlrW-1:0]      clip;
    logic [IndexW-1:0]    index;
    logic [TagW-1:0]      tag;
    logic [OutAddrW-1:0]  out_base;
    logic [RingSizeW-1:0] out_size;
    logic [OutAddrW-1:0]  out_offset;
    logic                 last;
  } mzd_vinfo_t;

  typedef struct packed {
    logic pivot;
    logic perm;
  } mzd_flags_t;

  typedef logic [BitsMax-1:0][LlrW-1:0] mzd_priors_t;

  typedef struct packed {
    logic [DimMax-1:0][DimMax-1:0][GramW-1:0] gram;
    logic [RecipW-1:0]                        inv_sigma;
  } mzd_chol_job_t;

  typedef struct packed {
    mzd_vinfo_t                 info;
    mzd_flags_t                 flags;
    logic [PermW-1:0]           perm;
    mzd_priors_t                prior;
    logic [DimMax-1:0][MfW-1:0] mf;
  } mzd_ord_vec_t;

  typedef struct packed {
    mzd_vinfo_t                                 info;
    mzd_flags_t                                 flags;
    logic [PermW-1:0]                           perm;
    mzd_priors_t                                prior;
    logic [DimMax-1:0][DimMax-1:0][FactorW-1:0] factor;
    logic [DimMax-1:0][SolW-1:0]                sol;
  } mzd_chol_vec_t;

  typedef struct packed {
    logic [CostW-1:0]              cost;
    logic [DimMax-1:0][LevelW-1:0] level;
  } mzd_cand_t;

  typedef struct packed {
    mzd_vinfo_t             info;
    mzd_flags_t             flags;
    logic [PermW-1:0]       perm;
    mzd_priors_t            prior;
    logic [KW-1:0]          count;
    mzd_cand_t [KLimit-1:0] cand;
  } mzd_tree_vec_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // width of a cell index narrowed to the cells of the build
  function automatic int unsigned mzd_cell_idx_w(input int unsigned num_cells);
    return (num_cells > 1) ? $clog2(num_cells) : 1;
  endfunction

  // engine interval in cycles per vector
  function automatic int unsigned mzd_interval(input logic [KW-1:0] k,
                                               input logic [BitsAxisW-1:0] bits_axis_m1);
    int unsigned levels;
    int unsigned lanes_cycles;
    levels = 1 << (int'(bits_axis_m1) + 1);
    lanes_cycles = (int'(k) * levels + 15) / 16;
    return (lanes_cycles > 8) ? lanes_cycles : 8;
  endfunction

  // beats of one output record
  function automatic int unsigned mzd_rec_beats(input logic [NtW-1:0] nt_m1,
                                                input logic [BitsAxisW-1:0] bits_axis_m1);
    int unsigned nbits;
    nbits = (int'(nt_m1) + 1) * 2 * (int'(bits_axis_m1) + 1);
    return (8 + nbits + 15) / 16;
  endfunction

  // beats of the header packet and of one vector packet
  function automatic int unsigned mzd_hdr_beats(input logic [NtW-1:0] nt_m1,
                                                input logic [NrW-1:0] nr_m1);
    return 1 + ((int'(nr_m1) + 1) * (int'(nt_m1) + 1) + 7) / 8;
  endfunction

  function automatic int unsigned mzd_vec_beats(input logic [NrW-1:0] nr_m1,
                                                input logic [1:0] prior_beats);
    return (int'(nr_m1) + 1 + 7) / 8 + int'(prior_beats);
  endfunction

endpackage
