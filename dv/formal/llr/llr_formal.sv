// =============================================================================
// llr_formal.sv : proof harness for the mzd_llr drain
// =============================================================================

module llr_formal
  import mzd_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                commit_valid_i,
    input logic [   CellW-1:0] commit_cell_i,
    input logic [         1:0] record_beats_i,
    input logic [         1:0] out_flush_i,
    input logic                tready_i,
    input mzd_dcredit_req_t    dcredit_req_i,
    input logic                dcredit_load_valid_i,
    input logic [   CellW-1:0] dcredit_load_cell_i,
    input logic [DcreditW-1:0] dcredit_load_value_i,
    input logic [         3:0] urgent_i
);

  localparam mzd_cfg_t Cfg = '{num_cells: 2, nr_max: 4, k_max: 4, num_engines: 1};
  localparam int unsigned NumCells = 2;
  localparam int unsigned RingMax = 8;
  localparam int unsigned OffsetW = 3;
  localparam int unsigned SeqW = 4;
  localparam int unsigned StatusByte = 5;

  // ===========================================================================
  // Rings
  // ===========================================================================

  // Ring c starts at beat 8c. The sizes have no reset, so each holds one free
  // value for the run.
  logic [NumCells-1:0][ OutAddrW-1:0] ring_base;
  logic [NumCells-1:0][RingSizeW-1:0] ring_size_q;

  always_ff @(posedge clk_i) begin
    ring_size_q <= ring_size_q;
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_ring
    assign ring_base[c] = OutAddrW'(RingMax * c);
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                               stream_valid;
  logic [OutAddrW-1:0]                stream_addr;
  logic [OutBeatW-1:0]                stream_rdata_q;
  logic                               peek_valid;
  logic [OutAddrW-1:0]                peek_addr;
  logic [OutBeatW-1:0]                peek_rdata_q;
  logic                               free_valid;
  logic [   CellW-1:0]                free_cell;
  logic [  OutAddrW:0]                free_beats;
  logic [NumCells-1:0]                drain_busy;
  mzd_axis_out_req_t                  axis_req;
  mzd_axis_out_rsp_t                  axis_rsp;
  mzd_dcredit_rsp_t                   dcredit_rsp;
  logic [NumCells-1:0][DcreditW-1:0]  dcredit_count;
  logic [NumCells-1:0]                ev_dcredit_ovf;
  logic [NumCells-1:0]                ev_served;

  assign axis_rsp.tready = tready_i;

  mzd_llr_drain #(
      .Cfg          (Cfg),
      .axis_req_t   (mzd_axis_out_req_t),
      .axis_rsp_t   (mzd_axis_out_rsp_t),
      .dcredit_req_t(mzd_dcredit_req_t),
      .dcredit_rsp_t(mzd_dcredit_rsp_t)
  ) u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .ring_base_i         (ring_base),
      .ring_size_i         (ring_size_q),
      .urgent_i            (urgent_i),
      .stream_valid_o      (stream_valid),
      .stream_addr_o       (stream_addr),
      .stream_rdata_i      (stream_rdata_q),
      .peek_valid_o        (peek_valid),
      .peek_addr_o         (peek_addr),
      .peek_rdata_i        (peek_rdata_q),
      .commit_valid_i      (commit_valid_i),
      .commit_cell_i       (commit_cell_i),
      .commit_beats_i      ((OutAddrW + 1)'(record_beats_i)),
      .out_free_valid_o    (free_valid),
      .out_free_cell_o     (free_cell),
      .out_free_beats_o    (free_beats),
      .drain_busy_o        (drain_busy),
      .out_flush_i         (out_flush_i),
      .axis_req_o          (axis_req),
      .axis_rsp_i          (axis_rsp),
      .dcredit_req_i       (dcredit_req_i),
      .dcredit_rsp_o       (dcredit_rsp),
      .dcredit_load_valid_i(dcredit_load_valid_i),
      .dcredit_load_cell_i (dcredit_load_cell_i),
      .dcredit_load_value_i(dcredit_load_value_i),
      .dcredit_count_o     (dcredit_count),
      .ev_dcredit_ovf_o    (ev_dcredit_ovf),
      .ev_served_o         (ev_served)
  );

  // ===========================================================================
  // Output buffer model
  // ===========================================================================

  typedef struct packed {
    logic            epoch;
    logic [SeqW-1:0] seq;
    logic [     1:0] index;
    logic [     1:0] beats;
  } beat_tag_t;

  beat_tag_t [NumCells-1:0][RingMax-1:0] buffer_q;
  logic      [NumCells-1:0][OffsetW-1:0] write_off_q;
  logic      [NumCells-1:0][RingSizeW-1:0] held_q;
  logic      [NumCells-1:0][SeqW-1:0]    write_seq_q;
  logic      [NumCells-1:0]              epoch_q;

  function automatic logic [OffsetW-1:0] ring_next(input logic [OffsetW-1:0] offset,
                                                   input logic [RingSizeW-1:0] size);
    return (RingSizeW'(offset) + 1'b1 >= size) ? '0 : offset + 1'b1;
  endfunction

  // record length as the drain reads it from the status byte
  function automatic logic [OutBeatW-1:0] beat_data(input beat_tag_t tag);
    logic [OutBeatW-1:0] data;
    data = '0;
    data[$bits(beat_tag_t)-1:0] = tag;
    unique case (tag.beats)
      2'd1:    data[8*StatusByte+:8] = 8'h00;
      2'd2:    data[8*StatusByte+:8] = 8'h07;
      default: data[8*StatusByte+:8] = 8'h0F;
    endcase
    return data;
  endfunction

  logic                commit_fire;

  assign commit_fire = commit_valid_i && commit_cell_i < CellW'(NumCells);

  // a record is written whole and committed in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_off_q <= '0;
      held_q      <= '0;
      write_seq_q <= '0;
      epoch_q     <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (out_flush_i[c]) begin
          write_off_q[c] <= '0;
          held_q[c]      <= '0;
          write_seq_q[c] <= '0;
          epoch_q[c]     <= !epoch_q[c];
        end else begin
          logic [OffsetW-1:0] offset;
          offset = write_off_q[c];
          if (commit_fire && commit_cell_i[0] == 1'(c)) begin
            for (int b = 0; b < 3; b++) begin
              if (b < int'(record_beats_i)) begin
                buffer_q[c][offset] <= '{
                    epoch: epoch_q[c],
                    seq: write_seq_q[c],
                    index: 2'(b),
                    beats: record_beats_i
                };
                offset = ring_next(offset, ring_size_q[c]);
              end
            end
            write_seq_q[c] <= write_seq_q[c] + 1'b1;
          end
          write_off_q[c] <= offset;
          held_q[c] <= held_q[c]
              + ((commit_fire && commit_cell_i[0] == 1'(c)) ? RingSizeW'(record_beats_i) : '0)
              - ((free_valid && free_cell == CellW'(c)) ? RingSizeW'(free_beats) : '0);
        end
      end
    end
  end

  // one-cycle read latency on both ports, reads outside both rings return 0
  always_ff @(posedge clk_i) begin
    stream_rdata_q <= '0;
    peek_rdata_q   <= '0;
    if (stream_valid && stream_addr < OutAddrW'(RingMax * NumCells)) begin
      stream_rdata_q <= beat_data(buffer_q[stream_addr[OffsetW]][stream_addr[OffsetW-1:0]]);
    end
    if (peek_valid && peek_addr < OutAddrW'(RingMax * NumCells)) begin
      peek_rdata_q <= beat_data(buffer_q[peek_addr[OffsetW]][peek_addr[OffsetW-1:0]]);
    end
  end

  // ===========================================================================
  // Input assumptions
  // ===========================================================================

  logic started_q = 1'b0;
  logic live;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign live = rst_ni && started_q;

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end

    for (int c = 0; c < NumCells; c++) begin
      assume (ring_size_q[c] >= RingSizeW'(RecBeatsMax) && ring_size_q[c] <= RingSizeW'(RingMax));

      // the scheduler flushes an idle cell and never commits to it that cycle
      if (out_flush_i[c]) begin
        assume (!drain_busy[c]);
        assume (!(commit_valid_i && commit_cell_i[0] == 1'(c)));
      end
    end

    // the scheduler commits only records that fit in the ring
    if (commit_valid_i) begin
      assume (commit_cell_i < CellW'(NumCells));
      assume (record_beats_i != '0);
      assume (held_q[commit_cell_i[0]] + RingSizeW'(record_beats_i) <= ring_size_q[commit_cell_i[0]]);
    end
  end

  // ===========================================================================
  // Output order per cell
  // ===========================================================================

  beat_tag_t                          out_tag;
  logic                               out_fire;
  logic      [NumCells-1:0][SeqW-1:0] expect_seq_q;
  logic      [NumCells-1:0][     1:0] expect_index_q;
  logic      [NumCells-1:0][     1:0] open_beats_q;

  assign out_tag  = beat_tag_t'(axis_req.tdata[$bits(beat_tag_t)-1:0]);
  assign out_fire = axis_req.tvalid && tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_seq_q   <= '0;
      expect_index_q <= '0;
      open_beats_q   <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (out_flush_i[c]) begin
          expect_seq_q[c]   <= '0;
          expect_index_q[c] <= '0;
        end else if (out_fire && axis_req.tdest == DestW'(c)) begin
          if (axis_req.tlast) begin
            expect_seq_q[c]   <= expect_seq_q[c] + 1'b1;
            expect_index_q[c] <= '0;
          end else begin
            expect_index_q[c] <= expect_index_q[c] + 1'b1;
          end
          open_beats_q[c] <= out_tag.beats;
        end
      end
    end
  end

  always_comb begin
    if (live && out_fire) begin
      a_out_cell : assert (axis_req.tdest < DestW'(NumCells));
      a_out_epoch : assert (out_tag.epoch == epoch_q[axis_req.tdest[0]]);
      a_out_record : assert (out_tag.seq == expect_seq_q[axis_req.tdest[0]]);
      a_out_beat : assert (out_tag.index == expect_index_q[axis_req.tdest[0]]);
      a_out_last : assert (axis_req.tlast == (out_tag.index == out_tag.beats - 1'b1));
    end
    if (live && free_valid) begin
      a_free_cell : assert (free_cell < CellW'(NumCells));
      a_free_beats : assert (free_beats == (OutAddrW + 1)'(open_beats_q[free_cell[0]]));
    end
  end

  // a flush never cuts a record
  for (genvar c = 0; c < NumCells; c++) begin : g_cell_check
    always_comb begin
      if (live && out_flush_i[c]) begin
        a_flush_between_records : assert (expect_index_q[c] == '0);
      end
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  always_comb begin
    if (live) begin
      c_third_record : cover (out_fire && axis_req.tlast && out_tag.seq == 4'd2
                              && out_tag.beats == 2'd3);
      c_after_flush : cover (out_fire && axis_req.tlast && out_tag.epoch && out_tag.seq == 4'd1);
      c_both_cells : cover (out_fire && axis_req.tlast && axis_req.tdest == 4'd1
                            && expect_seq_q[0] == 4'd2 && expect_seq_q[1] == 4'd1);
    end
  end

endmodule
