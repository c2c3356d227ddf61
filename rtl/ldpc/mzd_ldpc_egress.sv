// =============================================================================
// mzd_ldpc_egress.sv : status, hard bits with CRC, soft LLRs and HARQ buffer
// =============================================================================

module mzd_ldpc_egress
  import mzd_ldpc_pkg::*;
#(
    parameter  mzd_ldpc_cfg_t Cfg            = LdpcCfgDefault,
    parameter  type           axis_out_req_t = mzd_ldpc_axis_out_req_t,
    parameter  type           axis_out_rsp_t = mzd_ldpc_axis_out_rsp_t,
    localparam int unsigned   ZMax           = Cfg.zmax,
    localparam int unsigned   ChWordW        = ZMax * LlrW,
    localparam int unsigned   AppWordW       = ZMax * AppW
) (
    input logic clk_i,
    input logic rst_ni,

    // one block: its descriptor, decoding result and errors
    input  logic                         start_i,
    input  mzd_ldpc_desc_t               desc_i,
    input  logic           [  IterW-1:0] iterations_i,
    input  logic                         parity_i,
    input  logic                         desc_error_i,
    input  logic                         length_error_i,
    input  logic           [ChWords-1:0] ch_written_i,
    output logic                         busy_o,
    output logic                         done_o,

    // each status beat sent, for the counters
    output logic             status_valid_o,
    output logic             status_error_o,
    output logic             status_failed_o,
    output logic [IterW-1:0] status_iterations_o,

    // APP and CH words of the bank, read only
    output logic                app_rd_en_o,
    output logic [    ColW-1:0] app_rd_addr_o,
    input  logic [AppWordW-1:0] app_rd_data_i,
    output logic                ch_req_o,
    output logic [ ChAddrW-1:0] ch_addr_o,
    input  logic [ ChWordW-1:0] ch_rdata_i,

    // output stream
    output axis_out_req_t axis_req_o,
    input  axis_out_rsp_t axis_rsp_i
);

  localparam int unsigned PackW = BeatW + ZMax;
  localparam int unsigned FillW = $clog2(PackW + 1);
  localparam int unsigned LaneShiftW = $clog2(ZMax + 1);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned CrcW = 24;

  typedef enum logic [2:0] {
    StIdle,
    StCrc,
    StStatus,
    StHard,
    StSoft,
    StHarq,
    StDone
  } state_e;

  typedef struct packed {
    logic [BeatW-1:0] data;
    logic [DestW-1:0] dest;
    logic             last;
  } beat_t;

  typedef logic [ZMax-1:0][LlrW-1:0] llr_word_t;
  typedef logic [BeatLlrs-1:0][LlrW-1:0] llr_beat_t;

  state_e                          state_q;
  // verilator lint_off UNUSEDSIGNAL
  // the decoding fields are not used here
  mzd_ldpc_desc_t                  desc_q;
  // verilator lint_on UNUSEDSIGNAL
  logic           [     IterW-1:0] iterations_q;
  logic                            parity_q;
  logic                            desc_error_q;
  logic                            length_error_q;
  logic           [   ChWords-1:0] written_q;
  logic                            error_block;
  logic           [        KW-1:0] k_info_q;
  logic           [      NcbW-1:0] gap_start_q;
  logic           [      NcbW-1:0] gap_end_q;
  logic           [   ChAddrW-1:0] gap_word_q;
  logic           [      NcbW-1:0] k0_q;
  logic           [   ChAddrW-1:0] k0_word_q;
  logic                            status_push;

  // output queue
  logic                            out_push;
  beat_t                           out_beat;
  logic                            out_room;
  logic           [ OutCountW-1:0] out_count;
  logic                            out_valid;
  beat_t                           out_head;

  // hard bit passes
  logic           [      ColW-1:0] col_q;
  logic           [        KW-1:0] col_bits_left_q;
  logic                            col_issue;
  logic                            col_valid_q;
  logic           [        ZW-1:0] col_count_q;
  logic           [     PackW-1:0] pack_q;
  logic           [     FillW-1:0] fill_q;
  logic           [      ZMax-1:0] hard;
  logic           [     PackW-1:0] appended;
  logic           [     FillW-1:0] pad_bits;
  logic                            chunk_ready;
  logic                            tail_ready;
  logic                            consume;
  logic                            chunk_last;
  logic                            pass_end;
  logic           [      CrcW-1:0] remainder;
  logic                            crc_ok;

  // soft and HARQ sections
  logic                            walking;
  logic                            walk_load;
  logic           [      NcbW-1:0] load_pos;
  logic           [   ChAddrW-1:0] load_word;
  logic           [        EW-1:0] load_count;
  logic           [   ChAddrW-1:0] word;
  // verilator lint_off UNUSEDSIGNAL
  // the walk counts lanes in ZW bits, of which a smaller ZMAX uses the low ones
  logic           [        ZW-1:0] lane;
  // verilator lint_on UNUSEDSIGNAL
  logic           [      SrcW-1:0] offset;
  logic           [      CntW-1:0] count;
  logic                            beat_done;
  logic                            section_done;
  logic                            seg_issue;
  logic                            seg_valid_q;
  logic           [LaneShiftW-1:0] seg_lane_q;
  logic           [      SrcW-1:0] seg_offset_q;
  logic           [      CntW-1:0] seg_count_q;
  logic                            seg_beat_done_q;
  logic                            seg_last_q;
  logic                            seg_soft_q;
  logic                            seg_written_q;
  llr_word_t                       values;
  llr_beat_t                       picked;
  llr_beat_t                       placed;
  llr_beat_t                       gather_q;
  llr_beat_t                       merged;
  logic           [  BeatLlrs-1:0] placed_mask;

  // ===========================================================================
  // Block
  // ===========================================================================
  assign error_block = desc_error_q || length_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else begin
      unique case (state_q)
        StIdle: if (start_i) state_q <= StCrc;
        StCrc: if (error_block || desc_q.crc == CrcNone || pass_end) state_q <= StStatus;
        StStatus: if (status_push) state_q <= error_block ? StDone : StHard;
        StHard:
        if (pass_end) begin
          state_q <= desc_q.soft_out ? StSoft : (desc_q.harq_out ? StHarq : StDone);
        end
        StSoft: if (seg_issue && section_done) state_q <= desc_q.harq_out ? StHarq : StDone;
        StHarq: if (seg_issue && section_done) state_q <= StDone;
        StDone: if (!seg_valid_q) state_q <= StIdle;
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && start_i) begin
      desc_q         <= desc_i;
      iterations_q   <= iterations_i;
      parity_q       <= parity_i;
      desc_error_q   <= desc_error_i;
      length_error_q <= length_error_i;
      written_q      <= ch_written_i;
      k_info_q       <= k_of(desc_i.bg2, desc_i.z) - KW'(desc_i.fillers);
    end
  end

  // k0 is ready long before the soft LLRs, after the CRC and hard bit passes
  // A descriptor outside its rules can carry Z 0, so k0 is not started for it
  mzd_ldpc_k0 u_k0 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (state_q == StIdle && start_i && !desc_error_i),
      .bg2_i       (desc_i.bg2),
      .rv_i        (desc_i.rv),
      .ncb_i       (desc_i.ncb),
      .z_i         (desc_i.z),
      .fillers_i   (desc_i.fillers),
      // verilator lint_off PINCONNECTEMPTY
      .done_o      (),
      // verilator lint_on PINCONNECTEMPTY
      .gap_start_o (gap_start_q),
      .gap_end_o   (gap_end_q),
      .gap_word_o  (gap_word_q),
      .start_o     (k0_q),
      .start_word_o(k0_word_q)
  );

  // ===========================================================================
  // Status beat
  // ===========================================================================
  assign status_push = (state_q == StStatus) && out_room;

  always_comb begin
    logic [BeatW-1:0] status;
    status = '0;
    status[StatTagLsb+:TagW] = desc_q.tag;
    status[StatIterLsb+:IterW] = error_block ? '0 : iterations_q;
    status[StatParityBit] = !error_block && parity_q;
    status[StatCrcOkBit] = !error_block && crc_ok;
    status[StatDescErrBit] = desc_error_q;
    status[StatLengthErrBit] = length_error_q;
    status[StatKLsb+:KW] = error_block ? '0 : k_info_q;
    out_beat = '{data: status, dest: DestStatus, last: error_block};
    if (state_q == StHard) begin
      out_beat = '{data: pack_q[BeatW-1:0], dest: DestStatus, last: chunk_last};
    end else if (seg_valid_q) begin
      out_beat = '{data: merged, dest: seg_soft_q ? DestSoft : DestHarq, last: seg_last_q};
    end
  end

  // ===========================================================================
  // Hard bits: one APP column at a time into a bit packer. The CRC pass
  // puts (256 - K' mod 256) mod 256 zeros ahead of the bits, which leave the
  // remainder unchanged, so that every chunk it takes is whole.
  // ===========================================================================
  assign col_issue = ((state_q == StCrc && !error_block && desc_q.crc != CrcNone)
                      || state_q == StHard)
                     && col_bits_left_q != '0 && !col_valid_q && !chunk_ready;
  assign chunk_ready = (fill_q >= FillW'(BeatW));
  assign tail_ready = (state_q == StHard) && col_bits_left_q == '0 && !col_valid_q
                      && fill_q != '0 && !chunk_ready;
  assign consume = !col_valid_q && (chunk_ready || tail_ready)
                   && (state_q == StCrc || (state_q == StHard && out_room));
  assign chunk_last = (col_bits_left_q == '0) && !col_valid_q && (fill_q <= FillW'(BeatW));
  assign pass_end = (col_bits_left_q == '0) && !col_valid_q && (fill_q == '0);

  for (genvar index = 0; index < ZMax; index++) begin : g_hard
    assign hard[index] = (ZW'(index) < col_count_q) && app_rd_data_i[index*AppW+AppW-1];
  end

  assign appended = pack_q | (PackW'(hard) << fill_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_valid_q <= 1'b0;
    end else begin
      col_valid_q <= col_issue;
    end
  end

  // the zeros ahead of the CRC pass: (256 - K' mod 256) mod 256, the low byte of -K'
  assign pad_bits = FillW'(8'(KW'(0) - (k_of(desc_i.bg2, desc_i.z) - KW'(desc_i.fillers))));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_q           <= '0;
      col_count_q     <= '0;
      col_bits_left_q <= '0;
      pack_q          <= '0;
      fill_q          <= '0;
    end else if (state_q == StIdle && start_i) begin
      col_q           <= '0;
      col_bits_left_q <= k_of(desc_i.bg2, desc_i.z) - KW'(desc_i.fillers);
      pack_q          <= '0;
      fill_q          <= pad_bits;
    end else if (status_push) begin
      col_q           <= '0;
      col_bits_left_q <= k_info_q;
      pack_q          <= '0;
      fill_q          <= '0;
    end else begin
      if (col_issue) begin
        col_q <= col_q + 1'b1;
        col_count_q <= (col_bits_left_q < KW'(desc_q.z)) ? ZW'(col_bits_left_q) : desc_q.z;
        col_bits_left_q <= (col_bits_left_q < KW'(desc_q.z)) ? '0 : col_bits_left_q - KW'(desc_q.z);
      end
      if (col_valid_q) begin
        pack_q <= appended;
        fill_q <= fill_q + FillW'(col_count_q);
      end else if (consume) begin
        pack_q <= pack_q >> BeatW;
        fill_q <= chunk_ready ? fill_q - FillW'(BeatW) : '0;
      end
    end
  end

  mzd_ldpc_crc u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(state_q == StIdle && start_i),
      .valid_i(state_q == StCrc && consume),
      .crc_i  (desc_q.crc),
      .chunk_i(pack_q[BeatW-1:0]),
      .crc_o  (remainder)
  );

  assign crc_ok = (desc_q.crc != CrcNone) && (remainder == '0);

  // ===========================================================================
  // Soft LLRs in the order of e_k, then the stored buffer in position order
  // ===========================================================================
  assign walking = (state_q == StSoft || state_q == StHarq);
  assign walk_load = (state_q == StHard && pass_end)
                     || (state_q == StSoft && seg_issue && section_done);

  always_comb begin
    load_pos   = k0_q;
    load_word  = k0_word_q;
    load_count = desc_q.e;
    if (state_q == StSoft || !desc_q.soft_out) begin
      load_pos   = '0;
      load_word  = '0;
      load_count = EW'(desc_q.ncb - NcbW'(desc_q.fillers));
    end
  end

  mzd_ldpc_walk u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .z_i           (desc_q.z),
      .ncb_i         (desc_q.ncb),
      .gap_start_i   (gap_start_q),
      .gap_end_i     (gap_end_q),
      .gap_end_word_i(gap_word_q),
      .load_i        (walk_load),
      .load_pos_i    (load_pos),
      .load_word_i   (load_word),
      .load_count_i  (load_count),
      .step_i        (seg_issue),
      .word_o        (word),
      .lane_o        (lane),
      .offset_o      (offset),
      .count_o       (count),
      .beat_done_o   (beat_done),
      .section_done_o(section_done),
      // verilator lint_off PINCONNECTEMPTY
      .new_pass_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // one segment in flight, with room kept for the beat it may close
  assign seg_issue = walking && (32'(out_count) + 32'(seg_valid_q) < OutDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_valid_q <= 1'b0;
    end else begin
      seg_valid_q <= seg_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_issue) begin
      seg_lane_q      <= LaneShiftW'(lane);
      seg_offset_q    <= offset;
      seg_count_q     <= count;
      seg_beat_done_q <= beat_done;
      seg_last_q      <= section_done;
      seg_soft_q      <= (state_q == StSoft);
      seg_written_q   <= written_q[word];
    end
    if (seg_valid_q) gather_q <= merged;
  end

  // soft LLR sat8(APP - CH), or the stored buffer CH
  for (genvar lane_index = 0; lane_index < ZMax; lane_index++) begin : g_value
    logic signed [AppW:0] app;
    logic signed [AppW:0] ch;
    logic signed [AppW:0] diff;
    assign app  = (AppW + 1)'(signed'(app_rd_data_i[lane_index*AppW+:AppW]));
    assign ch   = seg_written_q ? (AppW + 1)'(signed'(ch_rdata_i[lane_index*LlrW+:LlrW])) : '0;
    assign diff = app - ch;
    always_comb begin
      if (!seg_soft_q) begin
        values[lane_index] = LlrW'(ch);
      end else if (diff > (AppW + 1)'(LlrMax)) begin
        values[lane_index] = LlrW'(LlrMax);
      end else if (diff < -(AppW + 1)'(LlrMax)) begin
        values[lane_index] = LlrW'(-LlrMax);
      end else begin
        values[lane_index] = LlrW'(diff);
      end
    end
  end

  // lanes lane to lane + count - 1 of the word into the beat from offset on
  mzd_ldpc_shift #(
      .InLanes (ZMax),
      .OutLanes(BeatLlrs),
      .LaneW   (LlrW),
      .ShiftW  (LaneShiftW),
      .Up      (1'b0)
  ) u_from_lane (
      .shift_i(seg_lane_q),
      .data_i (values),
      .data_o (picked)
  );

  mzd_ldpc_shift #(
      .InLanes(BeatLlrs),
      .LaneW  (LlrW),
      .ShiftW (SrcW),
      .Up     (1'b1)
  ) u_to_offset (
      .shift_i(seg_offset_q),
      .data_i (picked),
      .data_o (placed)
  );

  assign placed_mask = BeatLlrs'(((64'(1) << seg_count_q) - 1) << seg_offset_q);

  for (genvar llr = 0; llr < BeatLlrs; llr++) begin : g_merge
    // a beat starts at offset 0, so the LLRs of an earlier beat are dropped
    assign merged[llr] = placed_mask[llr] ? placed[llr]
                                          : ((seg_offset_q == '0) ? '0 : gather_q[llr]);
  end

  assign ch_req_o = seg_issue;
  assign ch_addr_o = word;

  assign app_rd_en_o = col_issue || seg_issue;
  assign app_rd_addr_o = col_issue ? col_q : ColW'(word) + ColW'(2);

  // ===========================================================================
  // Output queue and port
  // ===========================================================================
  assign out_push = status_push || (state_q == StHard && consume)
                    || (seg_valid_q && seg_beat_done_q);
  assign out_room = (out_count != OutCountW'(OutDepth));

  mzd_fifo #(
      .data_t(beat_t),
      .Depth (OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_data_i  (out_beat),
      // verilator lint_off PINCONNECTEMPTY
      .in_ready_o (),
      // verilator lint_on PINCONNECTEMPTY
      .out_valid_o(out_valid),
      .out_data_o (out_head),
      .out_ready_i(axis_rsp_i.tready),
      .count_o    (out_count)
  );

  always_comb begin
    axis_req_o        = '0;
    axis_req_o.tvalid = out_valid;
    axis_req_o.tdata  = out_head.data;
    axis_req_o.tdest  = out_head.dest;
    axis_req_o.tlast  = out_head.last;
  end

  // a block fails on PARITY, or on its CRC where it has one
  assign status_valid_o      = status_push;
  assign status_error_o      = error_block;
  assign status_failed_o     = !parity_q || (desc_q.crc != CrcNone && !crc_ok);
  assign status_iterations_o = iterations_q;

  assign busy_o              = (state_q != StIdle);
  assign done_o              = (state_q == StDone) && !seg_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_room);

  a_one_push_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {status_push, state_q == StHard && consume, seg_valid_q && seg_beat_done_q}
  ));

  // the zeros ahead of the bits make the CRC pass end on a whole chunk
  a_crc_chunks_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StCrc && col_bits_left_q == '0 && !col_valid_q |-> fill_q == '0 || chunk_ready);

  a_stream_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axis_req_o.tvalid && !axis_rsp_i.tready |=> axis_req_o.tvalid && $stable(
      axis_req_o
  ));

  a_packer_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(fill_q) <= PackW);
`endif

endmodule
