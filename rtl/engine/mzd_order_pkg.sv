// =============================================================================
// mzd_order_pkg.sv : internal types and widths of mzd_order
// =============================================================================

package mzd_order_pkg;

  import mzd_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned LaneW = 32;  // one I/Q lane
  localparam int unsigned Lanes = InBeatW / LaneW;  // lanes per beat
  localparam int unsigned YBeatsMax = (NrLimit + Lanes - 1) / Lanes;
  localparam int unsigned PriorBytes = 3 + BitsMax;  // perm bytes, then LLRs
  localparam int unsigned PriorW = PriorBytes * 8;
  localparam int unsigned EntryW = 7;  // H entry index t*Nr+r
  localparam int unsigned ProdW = 2 * SampleW + 1;  // re*re + im*im
  localparam int unsigned MfAccW = ProdW + 4;  // 16 terms
  localparam int unsigned MfShift = 2 * SampleFrac - MfFrac;
  localparam int unsigned MmseProdW = 48;  // A*m, MmseFrac bits
  localparam int unsigned MmseAccW = MmseProdW + 3;  // 8 terms
  localparam int unsigned RW = 24;  // MMSE output r
  localparam int unsigned RFrac = 16;
  localparam int unsigned ScaleW = 16;  // 1/(2a), unsigned
  localparam int unsigned ScaleFrac = 13;
  localparam int unsigned UW = 27;  // |r|/(2a), unsigned
  localparam int unsigned UFrac = 16;
  localparam int unsigned RelW = UW - 1;  // distance to boundary
  localparam int unsigned OutSlots = 6;  // output ring entries
  localparam int unsigned OutSlotW = 3;
  localparam int unsigned IiW = 6;
  localparam int unsigned StepsPerVec = 8;

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef logic [Lanes-1:0][LaneW-1:0] lanes_t;

  // one vector packet as assembled from the beat stream
  typedef struct packed {
    logic                              slot;
    logic [PriorW-1:0]                 prior;
    logic [YBeatsMax-1:0][InBeatW-1:0] y;
  } mzd_order_pkt_t;

  // per-vector control carried from issue to rank
  typedef struct packed {
    logic                 slot;
    logic [OutSlotW-1:0]  entry;
    logic                 last;
    logic [NtW-1:0]       nt_m1;
    logic [NrW-1:0]       nr_m1;
    logic [BitsAxisW-1:0] bits_axis_m1;
    logic                 order_complex;
    logic                 reuse_order;
    logic [PermW-1:0]     saved_perm;
    logic                 saved_ok;
  } mzd_order_ctl_t;

endpackage
