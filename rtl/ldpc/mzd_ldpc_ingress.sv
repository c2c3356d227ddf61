// =============================================================================
// mzd_ldpc_ingress.sv : input port, descriptor rules and packet length
// =============================================================================

module mzd_ldpc_ingress
  import mzd_ldpc_pkg::*;
#(
    parameter  mzd_ldpc_cfg_t Cfg           = LdpcCfgDefault,
    parameter  type           axis_in_req_t = mzd_ldpc_axis_in_req_t,
    parameter  type           axis_in_rsp_t = mzd_ldpc_axis_in_rsp_t,
    localparam int unsigned   ZMax          = Cfg.zmax
) (
    input logic clk_i,
    input logic rst_ni,

    // registers, latched at each descriptor
    input logic               enable_i,
    input logic [OffsetW-1:0] offset_i,
    input logic [  IterW-1:0] iteration_cap_i,

    // input stream
    input  axis_in_req_t axis_req_i,
    output axis_in_rsp_t axis_rsp_o,

    // one job per packet, in order: a checked descriptor or an error
    output logic           job_valid_o,
    output mzd_ldpc_desc_t job_desc_o,
    output logic           job_desc_error_o,
    input  logic           job_ready_i,

    // the block's LLR beats, padded after an early TLAST
    output logic             beat_valid_o,
    output logic [BeatW-1:0] beat_data_o,
    input  logic             beat_ready_i,
    output logic             length_error_o
);

  localparam int unsigned BeatsW = EW - $clog2(BeatLlrs) + 2;

  typedef enum logic [2:0] {
    StDesc,
    StJob,
    StPayload,
    StPad,
    StDiscard
  } state_e;

  state_e                      state_q;
  mzd_ldpc_desc_t              desc_q;
  logic                        desc_error_q;
  logic                        discard_q;
  logic                        pad_q;
  logic                        length_error_q;
  logic           [BeatsW-1:0] left_q;

  mzd_ldpc_desc_t              parsed;
  logic                        parsed_error;
  logic           [BeatsW-1:0] parsed_beats;
  logic                        desc_take;
  logic                        payload_take;
  logic                        last_payload;

  // ===========================================================================
  // Descriptor fields and rules
  // ===========================================================================
  // set of a lifting size Z = a 2^j: the odd part of Z, a = 1 standing for 2
  function automatic logic [SetW:0] set_of(logic [ZW-1:0] z);
    logic [ZW-1:0] odd;
    odd = z;
    for (int bit_index = 0; bit_index < ZW - 1; bit_index++) begin
      if (odd[0] == 1'b0 && odd != '0) odd = odd >> 1;
    end
    // {invalid, set}
    if (z < ZW'(2) || z > ZW'(ZMax) || z > ZW'(ZLimit) || odd > ZW'(15)) return {1'b1, SetW'(0)};
    return {1'b0, SetW'(odd >> 1)};
  endfunction

  // The sum is one bit wider than E, because E + 31 wraps in EW bits above 131,040.
  function automatic logic [BeatsW-1:0] beats_of(logic [EW-1:0] llrs);
    return BeatsW'(((EW + 1)'(llrs) + (EW + 1)'(BeatLlrs - 1)) >> $clog2(BeatLlrs));
  endfunction

  always_comb begin
    logic [ BeatW-1:0] beat;
    logic [    SetW:0] lifting;
    logic [  NcbW+1:0] kb_z;
    logic [  NcbW+1:0] n;
    logic [LayerW-1:0] rows;
    beat              = axis_req_i.tdata;
    parsed            = '0;
    parsed.tag        = beat[DescTagLsb+:TagW];
    parsed.bg2        = beat[DescBgBit];
    parsed.harq_in    = beat[DescHarqInBit];
    parsed.harq_out   = beat[DescHarqOutBit];
    parsed.soft_out   = beat[DescSoftOutBit];
    parsed.early_term = beat[DescEarlyBit];
    parsed.crc        = mzd_ldpc_crc_e'(beat[DescCrcLsb+:2]);
    parsed.z          = beat[DescZLsb+:ZW];
    parsed.layers     = beat[DescLayersLsb+:LayerW];
    parsed.fillers    = beat[DescFillerLsb+:FillerW];
    parsed.ncb        = beat[DescNcbLsb+:NcbW];
    parsed.rv         = beat[DescRvLsb+:2];
    parsed.e          = beat[DescELsb+:EW];
    parsed.iterations = beat[DescIterLsb+:IterW];
    parsed.offset     = offset_i;
    if (parsed.iterations > iteration_cap_i) parsed.iterations = iteration_cap_i;
    lifting = set_of(parsed.z);
    parsed.set = lifting[SetW-1:0];

    // (kb - 2) Z and N, by shifts and adds
    kb_z = parsed.bg2 ? (NcbW + 2)'(parsed.z) << 3
                      : ((NcbW + 2)'(parsed.z) << 4) + ((NcbW + 2)'(parsed.z) << 2);
    n    = parsed.bg2 ? ((NcbW + 2)'(parsed.z) << 5) + ((NcbW + 2)'(parsed.z) << 4)
                        + ((NcbW + 2)'(parsed.z) << 1)
                      : ((NcbW + 2)'(parsed.z) << 6) + ((NcbW + 2)'(parsed.z) << 1);
    rows = parsed.bg2 ? LayerW'(Bg2Rows) : LayerW'(Bg1Rows);

    parsed_error = lifting[SetW]
                   || parsed.layers < LayerW'(LayersFloor) || parsed.layers > rows
                   || (NcbW + 2)'(parsed.fillers) >= kb_z
                   || (NcbW + 2)'(parsed.ncb) < kb_z || (NcbW + 2)'(parsed.ncb) > n
                   || parsed.e == '0
                   || beat[DescIterLsb+:IterW] == '0;
    parsed_beats = beats_of(parsed.e) +
        (parsed.harq_in ? beats_of(EW'(parsed.ncb - NcbW'(parsed.fillers))) : '0);
  end

  // ===========================================================================
  // Packet
  // ===========================================================================
  assign desc_take = (state_q == StDesc) && enable_i && axis_req_i.tvalid;
  assign payload_take = (state_q == StPayload) && axis_req_i.tvalid && beat_ready_i;
  assign last_payload = (left_q == BeatsW'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StDesc;
      desc_error_q   <= 1'b0;
      discard_q      <= 1'b0;
      pad_q          <= 1'b0;
      left_q         <= '0;
      length_error_q <= 1'b0;
    end else begin
      length_error_q <= 1'b0;
      unique case (state_q)
        StDesc: begin
          // a bad descriptor is discarded through TLAST, a good one whose
          // packet ends with it is short of every LLR
          if (desc_take) begin
            state_q      <= StJob;
            desc_error_q <= parsed_error;
            discard_q    <= parsed_error && !axis_req_i.tlast;
            pad_q        <= !parsed_error && axis_req_i.tlast;
            left_q       <= parsed_beats;
          end
        end
        StJob: begin
          if (job_ready_i) begin
            if (desc_error_q) begin
              state_q <= discard_q ? StDiscard : StDesc;
            end else if (pad_q) begin
              state_q        <= StPad;
              length_error_q <= 1'b1;
            end else begin
              state_q <= StPayload;
            end
          end
        end
        StPayload: begin
          if (payload_take) begin
            left_q <= left_q - 1'b1;
            if (last_payload) begin
              state_q        <= axis_req_i.tlast ? StDesc : StDiscard;
              length_error_q <= !axis_req_i.tlast;
            end else if (axis_req_i.tlast) begin
              state_q        <= StPad;
              length_error_q <= 1'b1;
            end
          end
        end
        StPad: begin
          if (beat_ready_i) begin
            left_q <= left_q - 1'b1;
            if (last_payload) state_q <= StDesc;
          end
        end
        StDiscard: begin
          if (axis_req_i.tvalid && axis_req_i.tlast) state_q <= StDesc;
        end
        default: state_q <= StDesc;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_take) desc_q <= parsed;
  end

  // ===========================================================================
  // Ports
  // ===========================================================================
  always_comb begin
    axis_rsp_o        = '0;
    axis_rsp_o.tready = desc_take || payload_take || (state_q == StDiscard);
  end

  assign job_valid_o      = (state_q == StJob);
  assign job_desc_o       = desc_q;
  assign job_desc_error_o = desc_error_q;
  assign beat_valid_o     = (state_q == StPayload && axis_req_i.tvalid) || (state_q == StPad);
  assign beat_data_o      = (state_q == StPad) ? '0 : axis_req_i.tdata;

  // an early TLAST, or none on the declared last beat, one cycle later, while
  // the block still fills its bank
  assign length_error_o   = length_error_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_no_input_while_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StDesc && !enable_i |-> !axis_rsp_o.tready);

  a_payload_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StPayload || state_q == StPad |-> left_q != '0);

  a_job_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_desc_o
  ));
`endif

endmodule
