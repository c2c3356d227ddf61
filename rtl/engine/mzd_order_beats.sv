// =============================================================================
// mzd_order_beats.sv : vector packet assembly from the beat stream
// =============================================================================

module mzd_order_beats #(
    parameter mzd_pkg::mzd_cfg_t Cfg = mzd_pkg::MzdCfgDefault,
    localparam int unsigned NrMax = Cfg.nr_max
) (
    input logic clk_i,
    input logic rst_ni,
    // jobs of both slots
    input logic [1:0] slot_open_i,
    input logic [1:0][2:0] slot_vec_beats_i,
    input logic [1:0][1:0] slot_prior_beats_i,
    input logic [1:0][mzd_pkg::JobVecW-1:0] slot_vectors_i,
    output logic slot_filled_o,
    output logic slot_filled_id_o,
    // beat stream
    input logic beat_valid_i,
    input logic [mzd_pkg::InBeatW-1:0] beat_data_i,
    output logic beat_ready_o,
    // packets
    output logic pkt_valid_o,
    output mzd_order_pkg::mzd_order_pkt_t pkt_o,
    input logic pkt_pop_i
);

  import mzd_pkg::*;
  import mzd_order_pkg::*;

  localparam int unsigned YBeats = (NrMax + Lanes - 1) / Lanes;
  localparam int unsigned PktDepth = 2;
  localparam int unsigned TailBytes = PriorBytes - InBeatW / 8;

  // ---------------------------------------------------------------------------
  // Beat position
  // ---------------------------------------------------------------------------
  logic               slot_q;
  logic [        2:0] beat_q;
  logic [JobVecW-1:0] packet_q;
  logic [        2:0] vec_beats;
  logic [        1:0] prior_beats;
  logic [        2:0] y_beats;
  logic               last_beat;
  logic               last_packet;
  logic               fifo_ready;
  logic               beat_fire;

  assign vec_beats = slot_vec_beats_i[slot_q];
  assign prior_beats = slot_prior_beats_i[slot_q];
  assign y_beats = vec_beats - 3'(prior_beats);
  assign last_beat = (beat_q == vec_beats - 1'b1);
  assign last_packet = (packet_q == slot_vectors_i[slot_q] - 1'b1);

  assign beat_ready_o = slot_open_i[slot_q] && (!last_beat || fifo_ready);
  assign beat_fire = beat_valid_i && beat_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q           <= 1'b0;
      beat_q           <= '0;
      packet_q         <= '0;
      slot_filled_o    <= 1'b0;
      slot_filled_id_o <= 1'b0;
    end else begin
      slot_filled_o <= 1'b0;
      if (beat_fire) begin
        beat_q <= last_beat ? '0 : beat_q + 1'b1;
        if (last_beat) begin
          packet_q <= last_packet ? '0 : packet_q + 1'b1;
          if (last_packet) begin
            slot_q           <= !slot_q;
            slot_filled_o    <= 1'b1;
            slot_filled_id_o <= slot_q;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assembly
  // ---------------------------------------------------------------------------
  logic           [ YBeats-1:0][InBeatW-1:0] y_q;
  logic           [InBeatW-1:0]              prior_lo_q;
  logic           [InBeatW-1:0]              prior_beat;
  logic           [        2:0]              prior_index;
  mzd_order_pkt_t                            pkt;

  assign prior_index = beat_q - y_beats;

  always_ff @(posedge clk_i) begin
    if (beat_fire) begin
      for (int b = 0; b < YBeats; b++) begin
        if (32'(beat_q) == b && beat_q < y_beats) begin
          y_q[b] <= beat_data_i;
        end
      end
      if (beat_q >= y_beats && prior_index == 3'd0) begin
        prior_lo_q <= beat_data_i;
      end
    end
  end

  // Bytes past the record read as zero, so absent prior beats are masked here
  // rather than left at the previous packet's contents.
  always_comb begin
    pkt = '0;
    pkt.slot = slot_q;
    for (int b = 0; b < YBeats; b++) begin
      if (b < y_beats) begin
        pkt.y[b] = (32'(beat_q) == b) ? beat_data_i : y_q[b];
      end
    end
    prior_beat = (prior_index == 3'd0) ? beat_data_i : prior_lo_q;
    if (prior_beats != 2'd0) begin
      pkt.prior[InBeatW-1:0] = prior_beat;
    end
    if (prior_beats == 2'd2) begin
      pkt.prior[PriorW-1:InBeatW] = beat_data_i[TailBytes*8-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Packet FIFO
  // ---------------------------------------------------------------------------
  // fill level is not needed, valid and ready suffice
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(PktDepth+1)-1:0] pkt_count;
  // verilator lint_on UNUSEDSIGNAL

  mzd_fifo #(
      .data_t(mzd_order_pkt_t),
      .Depth (PktDepth)
  ) u_pkt_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (beat_fire && last_beat),
      .in_data_i  (pkt),
      .in_ready_o (fifo_ready),
      .out_valid_o(pkt_valid_o),
      .out_data_o (pkt_o),
      .out_ready_i(pkt_pop_i),
      .count_o    (pkt_count)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_beats_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_open_i[slot_q] |-> vec_beats > 3'(prior_beats) && 32'(y_beats) <= YBeats);

  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pkt_pop_i |-> pkt_valid_o);

  a_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_i && !beat_ready_o |=> beat_valid_i && $stable(
      beat_data_i
  ));
`endif

endmodule
