// =============================================================================
// mzd_ldpc_pkg.sv : LDPC decoder types, formats and build configuration
// =============================================================================

package mzd_ldpc_pkg;

  // ===========================================================================
  // Build configuration
  // ===========================================================================

  typedef struct packed {int unsigned zmax;} mzd_ldpc_cfg_t;

  localparam mzd_ldpc_cfg_t LdpcCfgDefault = '{zmax: 384};

  // ===========================================================================
  // Code
  // ===========================================================================

  localparam int unsigned ZLimit = 384;
  localparam int unsigned NumSets = 8;
  localparam int unsigned Bg1Rows = 46;
  localparam int unsigned Bg2Rows = 42;
  localparam int unsigned Bg1Cols = 68;
  localparam int unsigned Bg2Cols = 52;
  localparam int unsigned Bg1Kb = 22;
  localparam int unsigned Bg2Kb = 10;
  localparam int unsigned Bg1Edges = 316;
  localparam int unsigned Bg2Edges = 197;
  localparam int unsigned Bg2Base = Bg1Edges;
  localparam int unsigned LayersFloor = 4;
  localparam int unsigned DegreeMax = 19;
  localparam int unsigned IterLimit = 31;

  localparam int unsigned ZW = 9;
  localparam int unsigned SetW = 3;
  localparam int unsigned ColW = 7;
  localparam int unsigned LayerW = 6;
  localparam int unsigned EdgeIdxW = 10;
  localparam int unsigned BgShiftW = 9;
  localparam int unsigned DegW = 5;
  localparam int unsigned IterW = 5;

  // ===========================================================================
  // Number formats
  // ===========================================================================

  // LLRs carry 2 fractional bits. APP and Q saturate symmetrically to
  // +-AppMax, check-to-variable magnitudes to MagMax.
  localparam int unsigned LlrW = 8;
  localparam int unsigned AppW = 10;
  localparam int unsigned MagW = 6;
  localparam int unsigned OffsetW = 3;
  localparam int signed AppMax = 511;
  localparam int signed LlrMax = 127;
  localparam int unsigned MagMax = 63;
  localparam logic [OffsetW-1:0] OffsetReset = 3'd2;

  // one lane of a check-to-variable record
  typedef struct packed {
    logic [DegreeMax-1:0] signs;
    logic [DegW-1:0]      index;
    logic [MagW-1:0]      min2;
    logic [MagW-1:0]      min1;
  } mzd_ldpc_rec_t;

  localparam int unsigned RecW = $bits(mzd_ldpc_rec_t);

  // ===========================================================================
  // Streams and descriptor
  // ===========================================================================

  localparam int unsigned BeatW = 256;
  localparam int unsigned BeatLlrs = BeatW / LlrW;
  localparam int unsigned SrcW = 5;
  localparam int unsigned CntW = 6;
  localparam int unsigned TagW = 16;
  localparam int unsigned DestW = 2;
  localparam int unsigned FillerW = 14;
  localparam int unsigned NcbW = 15;
  localparam int unsigned EW = 17;
  localparam int unsigned KW = 14;
  localparam int unsigned ChWords = 66;
  localparam int unsigned ChAddrW = 7;

  typedef enum logic [1:0] {
    CrcNone = 2'd0,
    Crc24a  = 2'd1,
    Crc24b  = 2'd2,
    Crc16   = 2'd3
  } mzd_ldpc_crc_e;

  typedef enum logic [DestW-1:0] {
    DestStatus = 2'd0,
    DestSoft   = 2'd1,
    DestHarq   = 2'd2
  } mzd_ldpc_dest_e;

  // descriptor fields in the first beat of a packet
  localparam int unsigned DescTagLsb = 0;
  localparam int unsigned DescBgBit = 16;
  localparam int unsigned DescHarqInBit = 17;
  localparam int unsigned DescHarqOutBit = 18;
  localparam int unsigned DescSoftOutBit = 19;
  localparam int unsigned DescEarlyBit = 20;
  localparam int unsigned DescCrcLsb = 21;
  localparam int unsigned DescIterLsb = 24;
  localparam int unsigned DescZLsb = 32;
  localparam int unsigned DescLayersLsb = 48;
  localparam int unsigned DescFillerLsb = 64;
  localparam int unsigned DescNcbLsb = 80;
  localparam int unsigned DescRvLsb = 96;
  localparam int unsigned DescELsb = 128;

  // status fields in the first beat of a status packet
  localparam int unsigned StatTagLsb = 0;
  localparam int unsigned StatIterLsb = 16;
  localparam int unsigned StatParityBit = 21;
  localparam int unsigned StatCrcOkBit = 22;
  localparam int unsigned StatDescErrBit = 24;
  localparam int unsigned StatLengthErrBit = 25;
  localparam int unsigned StatKLsb = 32;

  typedef struct packed {
    logic [TagW-1:0]    tag;
    logic               bg2;
    logic [ZW-1:0]      z;
    logic [SetW-1:0]    set;
    logic [LayerW-1:0]  layers;
    logic [FillerW-1:0] fillers;
    logic [NcbW-1:0]    ncb;
    logic [1:0]         rv;
    logic [EW-1:0]      e;
    logic [IterW-1:0]   iterations;
    logic               harq_in;
    logic               harq_out;
    logic               soft_out;
    logic               early_term;
    mzd_ldpc_crc_e      crc;
    logic [OffsetW-1:0] offset;
  } mzd_ldpc_desc_t;

  typedef struct packed {
    logic             tvalid;
    logic [BeatW-1:0] tdata;
    logic             tlast;
  } mzd_ldpc_axis_in_req_t;

  typedef struct packed {logic tready;} mzd_ldpc_axis_in_rsp_t;

  typedef struct packed {
    logic             tvalid;
    logic [BeatW-1:0] tdata;
    logic [DestW-1:0] tdest;
    logic             tlast;
  } mzd_ldpc_axis_out_req_t;

  typedef struct packed {logic tready;} mzd_ldpc_axis_out_rsp_t;

  // ===========================================================================
  // Registers
  // ===========================================================================

  localparam int unsigned AxilAddrW = 12;
  localparam int unsigned AxilDataW = 32;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam int unsigned LdpcVersionMajor = 0;
  localparam int unsigned LdpcVersionMinor = 1;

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
  } mzd_ldpc_axil_req_t;

  typedef struct packed {
    logic                 aw_ready;
    logic                 w_ready;
    logic                 b_valid;
    logic [1:0]           b_resp;
    logic                 ar_ready;
    logic                 r_valid;
    logic [AxilDataW-1:0] r_data;
    logic [1:0]           r_resp;
  } mzd_ldpc_axil_rsp_t;

  // ===========================================================================
  // Core
  // ===========================================================================

  // Q words between read and write-back, and layers open at once: the one
  // accumulating and two finalized records
  localparam int unsigned QDepth = 32;
  localparam int unsigned QPtrW = 5;
  localparam int unsigned LayersOpen = 3;
  localparam int unsigned FinalSlots = 2;
  localparam int unsigned RecDepth = 64;

  // K, 22 Z or 10 Z, by shifts and adds
  function automatic logic [KW-1:0] k_of(logic bg2, logic [ZW-1:0] z);
    logic [KW-1:0] value;
    value = KW'(z);
    return bg2 ? (value << 3) + (value << 1) : (value << 4) + (value << 2) + (value << 1);
  endfunction

  // one edge from the sequencer
  typedef struct packed {
    logic [ColW-1:0]   col;
    logic [ZW-1:0]     shift;
    logic [DegW-1:0]   pos;
    logic [LayerW-1:0] layer;
    logic [IterW-1:0]  iteration;
    logic              first;
    logic              last;
    logic              iter_last;
  } mzd_ldpc_edge_t;

endpackage
