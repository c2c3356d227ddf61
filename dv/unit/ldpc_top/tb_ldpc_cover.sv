// =============================================================================
// tb_ldpc_cover.sv : cover points of mzd_ldpc_top at its ports
// =============================================================================

module tb_ldpc_cover
  import mzd_ldpc_pkg::*;
#(
    parameter mzd_ldpc_cfg_t Cfg = LdpcCfgDefault
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input mzd_ldpc_axis_in_req_t  in_req_i,
    input mzd_ldpc_axis_in_rsp_t  in_rsp_i,
    input mzd_ldpc_axis_out_req_t out_req_i,
    input mzd_ldpc_axis_out_rsp_t out_rsp_i,
    input mzd_ldpc_axil_req_t     axil_req_i,
    input mzd_ldpc_axil_rsp_t     axil_rsp_i
);

  localparam int unsigned ZMax = Cfg.zmax;
  localparam logic [AxilAddrW-1:0] IterCapAddr = 12'h010;
  localparam int unsigned LongStall = 1000;
  localparam int unsigned ReportLimit = 10;

  typedef enum int {
    KindBlock,
    KindDesc,
    KindEarly,
    KindMissing
  } kind_e;

  typedef enum int {
    PhaseFill,
    PhaseDecode,
    PhaseDrain
  } phase_e;

  typedef enum int {
    InDesc,
    InPayload,
    InDiscard,
    InDrop
  } in_state_e;

  typedef enum int {
    EvRepetition,
    EvHarqIn,
    EvEarlyFirst,
    EvIterCap,
    EvDesc,
    EvLengthEarly,
    EvLengthMissing,
    EvOutputStall,
    EvResetFill,
    EvResetDecode,
    EvResetDrain
  } event_e;

  typedef struct {
    logic [TagW-1:0]    tag;
    logic               bg2;
    logic [ZW-1:0]      z;
    logic [LayerW-1:0]  layers;
    logic [FillerW-1:0] fillers;
    logic [NcbW-1:0]    ncb;
    logic [1:0]         rv;
    logic [EW-1:0]      e;
    logic [IterW-1:0]   iterations;
    logic [IterW-1:0]   cap;
    logic               harq_in;
    logic               harq_out;
    logic               soft_out;
    logic               early_term;
    logic [1:0]         crc;
    kind_e              kind;
    phase_e             phase;
  } block_t;

  // ===========================================================================
  // Descriptor rules
  // ===========================================================================
  function automatic block_t descriptor(logic [BeatW-1:0] beat, logic [IterW-1:0] cap);
    block_t block;
    block.tag        = beat[DescTagLsb+:TagW];
    block.bg2        = beat[DescBgBit];
    block.harq_in    = beat[DescHarqInBit];
    block.harq_out   = beat[DescHarqOutBit];
    block.soft_out   = beat[DescSoftOutBit];
    block.early_term = beat[DescEarlyBit];
    block.crc        = beat[DescCrcLsb+:2];
    block.iterations = beat[DescIterLsb+:IterW];
    block.z          = beat[DescZLsb+:ZW];
    block.layers     = beat[DescLayersLsb+:LayerW];
    block.fillers    = beat[DescFillerLsb+:FillerW];
    block.ncb        = beat[DescNcbLsb+:NcbW];
    block.rv         = beat[DescRvLsb+:2];
    block.e          = beat[DescELsb+:EW];
    block.cap        = cap;
    block.kind       = KindBlock;
    block.phase      = PhaseFill;
    return block;
  endfunction

  // odd part 1 is set 0 (a = 2), odd part 2 i + 1 is set i
  function automatic int odd_part(int unsigned z);
    int unsigned value = z;
    for (int step = 0; step < ZW && value != 0 && !value[0]; step++) value = value >> 1;
    return int'(value);
  endfunction

  function automatic int unsigned set_of(int unsigned z);
    return odd_part(z) == 1 ? 0 : (odd_part(z) - 1) / 2;
  endfunction

  function automatic int unsigned kb_of(logic bg2);
    return bg2 ? Bg2Kb : Bg1Kb;
  endfunction

  function automatic int unsigned n_of(block_t block);
    return (block.bg2 ? Bg2Cols - 2 : Bg1Cols - 2) * block.z;
  endfunction

  function automatic logic legal(block_t block);
    int unsigned low;
    low = (kb_of(block.bg2) - 2) * block.z;
    if (block.z < 2 || block.z > ZMax || odd_part(block.z) > 15) return 1'b0;
    if (block.layers < LayersFloor) return 1'b0;
    if (block.layers > (block.bg2 ? Bg2Rows : Bg1Rows)) return 1'b0;
    if (block.fillers >= low) return 1'b0;
    if (block.ncb < low || block.ncb > n_of(block)) return 1'b0;
    return block.e != 0 && block.iterations != 0;
  endfunction

  function automatic int unsigned payload_beats(block_t block);
    int unsigned beats;
    beats = (int'(block.e) + BeatLlrs - 1) / BeatLlrs;
    if (block.harq_in) beats += (int'(block.ncb) - int'(block.fillers) + BeatLlrs - 1) / BeatLlrs;
    return beats;
  endfunction

  // ===========================================================================
  // Covergroups
  // ===========================================================================
  logic        code_bg2;
  int unsigned code_set;

  covergroup cg_ldpc_code;
    cp_graph: coverpoint code_bg2 {bins bg1 = {0}; bins bg2 = {1};}
    cp_set: coverpoint code_set {bins set[] = {[0 : NumSets - 1]};}
    x_graph_set: cross cp_graph, cp_set;
  endgroup

  logic [1:0] short_rv;

  covergroup cg_ldpc_short_buffer;
    cp_rv: coverpoint short_rv {bins rv[] = {[0 : 3]};}
  endgroup

  logic [1:0] crc_type;
  logic       crc_ok;

  covergroup cg_ldpc_crc;
    cp_type: coverpoint crc_type {
      bins crc24a = {Crc24a}; bins crc24b = {Crc24b}; bins crc16 = {Crc16};
    }
    cp_result: coverpoint crc_ok {bins fail = {0}; bins pass = {1};}
    x_type_result: cross cp_type, cp_result;
  endgroup

  event_e event_kind;

  covergroup cg_ldpc_event;
    cp_kind: coverpoint event_kind {
      bins repetition = {EvRepetition};
      bins harq_in = {EvHarqIn};
      bins early_first = {EvEarlyFirst};
      bins iteration_cap = {EvIterCap};
      bins desc_error = {EvDesc};
      bins length_early = {EvLengthEarly};
      bins length_missing = {EvLengthMissing};
      bins output_stall = {EvOutputStall};
      bins reset_fill = {EvResetFill};
      bins reset_decode = {EvResetDecode};
      bins reset_drain = {EvResetDrain};
    }
  endgroup

  cg_ldpc_code         code_cg = new;
  cg_ldpc_short_buffer short_cg = new;
  cg_ldpc_crc          crc_cg = new;
  cg_ldpc_event        event_cg = new;

  function automatic void note_event(event_e kind);
    event_kind = kind;
    event_cg.sample();
  endfunction

  // A disagreement means the port model has drifted and its points mean
  // nothing, so it fails the test through a FAIL line.
  int unsigned mismatches = 0;

  function automatic void mismatch(string message);
    if (mismatches < ReportLimit) $display("FAIL ldpc cover model: %s", message);
    mismatches++;
  endfunction

  // ===========================================================================
  // Returned blocks
  // ===========================================================================
  function automatic void sample_status(block_t block, logic [BeatW-1:0] beat);
    int unsigned run;
    logic        parity;
    logic        desc_bit;
    logic        length_bit;
    run        = beat[StatIterLsb+:IterW];
    parity     = beat[StatParityBit];
    desc_bit   = beat[StatDescErrBit];
    length_bit = beat[StatLengthErrBit];

    if (beat[StatTagLsb+:TagW] != block.tag || desc_bit != (block.kind == KindDesc)
        || length_bit != (block.kind == KindEarly || block.kind == KindMissing)) begin
      mismatch($sformatf(
               "status tag %h DESC %b LENGTH %b, model tag %h kind %s",
               beat[StatTagLsb+:TagW],
               desc_bit,
               length_bit,
               block.tag,
               block.kind.name()
               ));
      return;
    end

    unique case (block.kind)
      KindDesc: note_event(EvDesc);
      KindEarly: note_event(EvLengthEarly);
      KindMissing: note_event(EvLengthMissing);
      default: begin
        code_bg2 = block.bg2;
        code_set = set_of(block.z);
        code_cg.sample();
        if (block.ncb < n_of(block)) begin
          short_rv = block.rv;
          short_cg.sample();
        end
        if (block.crc != CrcNone) begin
          crc_type = block.crc;
          crc_ok   = beat[StatCrcOkBit];
          crc_cg.sample();
        end
        if (int'(block.e) > int'(block.ncb) - int'(block.fillers)) note_event(EvRepetition);
        if (block.harq_in) note_event(EvHarqIn);
        if (block.early_term && run == 1 && parity) note_event(EvEarlyFirst);
        if (block.iterations > block.cap && run == block.cap) note_event(EvIterCap);
      end
    endcase
  endfunction

  // ===========================================================================
  // Port model
  // ===========================================================================
  block_t                      blocks                  [$];
  in_state_e                   in_state = InDesc;
  int unsigned                 beats_left = 0;
  logic                        out_open = 1'b0;
  int unsigned                 stalled = 0;
  logic                        in_reset = 1'b0;
  logic        [    IterW-1:0] cap = IterW'(IterLimit);
  logic        [AxilAddrW-1:0] write_addr = '0;
  logic        [AxilDataW-1:0] write_data = '0;
  logic        [          3:0] write_strb = '0;

  always @(posedge clk_i) begin
    // reset in each bank state
    if (!rst_ni) begin
      if (!in_reset) begin
        foreach (blocks[index]) begin
          if (blocks[index].kind == KindBlock) begin
            unique case (blocks[index].phase)
              PhaseFill: note_event(EvResetFill);
              PhaseDecode: note_event(EvResetDecode);
              default: note_event(EvResetDrain);
            endcase
          end
        end
      end
      blocks.delete();
      in_state = InDesc;
      out_open = 1'b0;
      stalled  = 0;
      cap      = IterW'(IterLimit);
    end
    in_reset = !rst_ni;

    // iteration cap writes, taken at the response
    if (rst_ni && axil_req_i.aw_valid && axil_rsp_i.aw_ready) write_addr = axil_req_i.aw_addr;
    if (rst_ni && axil_req_i.w_valid && axil_rsp_i.w_ready) begin
      write_data = axil_req_i.w_data;
      write_strb = axil_req_i.w_strb;
    end
    if (rst_ni && axil_rsp_i.b_valid && axil_req_i.b_ready && axil_rsp_i.b_resp == AxiRespOkay
        && write_addr[AxilAddrW-1:2] == IterCapAddr[AxilAddrW-1:2] && write_strb[0]) begin
      cap = write_data[IterW-1:0];
    end

    // input framing
    if (rst_ni && in_req_i.tvalid && in_rsp_i.tready) begin
      unique case (in_state)
        InDesc: begin
          block_t block;
          block = descriptor(in_req_i.tdata, cap);
          if (!legal(block)) begin
            block.kind = KindDesc;
            in_state   = in_req_i.tlast ? InDesc : InDiscard;
          end else if (in_req_i.tlast) begin
            block.kind = KindEarly;
          end else begin
            beats_left = payload_beats(block);
            in_state   = InPayload;
          end
          blocks.push_back(block);
        end
        InPayload: begin
          beats_left--;
          if (beats_left != 0 && in_req_i.tlast) begin
            blocks[$].kind = KindEarly;
            in_state = InDesc;
          end else if (beats_left == 0) begin
            blocks[$].phase = PhaseDecode;
            if (!in_req_i.tlast) blocks[$].kind = KindMissing;
            in_state = in_req_i.tlast ? InDesc : InDrop;
          end
        end
        default: if (in_req_i.tlast) in_state = InDesc;
      endcase
    end

    // output packets in block order
    if (rst_ni && out_req_i.tvalid && out_rsp_i.tready) begin
      if (blocks.size() == 0) begin
        mismatch("output beat with no block outstanding");
      end else begin
        logic [DestW-1:0] last_dest;
        if (!out_open) begin
          if (out_req_i.tdest != DestStatus) mismatch("first beat of a block is not a status beat");
          sample_status(blocks[0], out_req_i.tdata);
          blocks[0].phase = PhaseDrain;
          out_open = 1'b1;
        end
        last_dest = DestStatus;
        if (blocks[0].kind == KindBlock && blocks[0].soft_out) last_dest = DestSoft;
        if (blocks[0].kind == KindBlock && blocks[0].harq_out) last_dest = DestHarq;
        if (out_req_i.tlast && out_req_i.tdest == last_dest) begin
          void'(blocks.pop_front());
          out_open = 1'b0;
        end
      end
    end

    // long output stall
    if (rst_ni && out_req_i.tvalid && !out_rsp_i.tready) begin
      stalled++;
      if (stalled == LongStall) note_event(EvOutputStall);
    end else begin
      stalled = 0;
    end
  end

endmodule
