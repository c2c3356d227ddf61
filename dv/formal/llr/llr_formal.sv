// =============================================================================
// llr_formal.sv : proof harness for the mzd_llr drain
// =============================================================================

module llr_formal
  import mzd_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            commit_valid_i,
    input logic             [   CellW-1:0] commit_cell_i,
    input logic             [         1:0] record_beats_i,
    input logic                            record_pair_i,
    input logic             [         1:0] out_flush_i,
    input logic                            tready_i,
    input mzd_dcredit_req_t                dcredit_req_i,
    input logic                            dcredit_load_valid_i,
    input logic             [   CellW-1:0] dcredit_load_cell_i,
    input logic             [DcreditW-1:0] dcredit_load_value_i,
    input logic             [         3:0] urgent_i
);

  localparam mzd_cfg_t Cfg = '{num_cells: 2, nr_max: 4, k_max: 4, num_engines: 1};
  localparam int unsigned NumCells = 2;
  localparam int unsigned RingMax = 8;
  localparam int unsigned OffsetW = 3;
  localparam int unsigned SeqW = 4;
  localparam int unsigned StatusByte = 5;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueuePtrW = 2;
  localparam int unsigned JobBeatsMax = 2 * RecBeatsMax;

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

  logic                                           stream_valid;
  logic              [OutAddrW-1:0]               stream_addr;
  logic              [OutBeatW-1:0]               stream_rdata_q;
  logic                                           peek_valid;
  logic              [OutAddrW-1:0]               peek_addr;
  logic              [OutBeatW-1:0]               peek_rdata_q;
  logic              [  OutAddrW:0]               commit_beats;
  logic                                           free_valid;
  logic              [   CellW-1:0]               free_cell;
  logic              [  OutAddrW:0]               free_beats;
  logic              [NumCells-1:0]               drain_busy;
  logic              [NumCells-1:0]               drain_flush_q;
  logic              [NumCells-1:0]               drain_idle_q;
  mzd_axis_out_req_t                              axis_req;
  mzd_axis_out_rsp_t                              axis_rsp;
  mzd_dcredit_rsp_t                               dcredit_rsp;
  logic              [NumCells-1:0][DcreditW-1:0] dcredit_count;
  logic              [NumCells-1:0]               ev_dcredit_ovf;
  logic              [NumCells-1:0]               ev_served;

  assign axis_rsp.tready = tready_i;
  assign commit_beats = record_pair_i ? (OutAddrW + 1)'(2 * record_beats_i)
                                      : (OutAddrW + 1)'(record_beats_i);

  // the flush reaches the drain one cycle late, as in mzd_llr
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_flush_q <= '0;
      drain_idle_q  <= '1;
    end else begin
      drain_flush_q <= out_flush_i;
      drain_idle_q  <= ~drain_busy;
    end
  end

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
      .commit_beats_i      (commit_beats),
      .out_free_valid_o    (free_valid),
      .out_free_cell_o     (free_cell),
      .out_free_beats_o    (free_beats),
      .drain_busy_o        (drain_busy),
      .out_flush_early_i   (out_flush_i),
      .out_flush_i         (drain_flush_q),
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
    logic [1:0]      index;
    logic [1:0]      beats;
  } beat_tag_t;

  localparam int unsigned TagW = $bits(beat_tag_t);

  beat_tag_t [NumCells-1:0][  RingMax-1:0] buffer_q;
  logic      [NumCells-1:0][  OffsetW-1:0] write_off_q;
  logic      [NumCells-1:0][RingSizeW-1:0] held_q;
  logic      [NumCells-1:0][     SeqW-1:0] write_seq_q;
  logic      [NumCells-1:0]                epoch_q;

  function automatic logic [OffsetW-1:0] ring_next(input logic [OffsetW-1:0] offset,
                                                   input logic [RingSizeW-1:0] size);
    return (RingSizeW'(offset) + 1'b1 >= size) ? '0 : offset + 1'b1;
  endfunction

  // record length as the drain reads it from the status byte
  function automatic logic [OutBeatW-1:0] beat_data(input beat_tag_t tag);
    logic [OutBeatW-1:0] data;
    data = '0;
    data[TagW-1:0] = tag;
    unique case (tag.beats)
      2'd1:    data[8*StatusByte+:8] = 8'h00;
      2'd2:    data[8*StatusByte+:8] = 8'h07;
      default: data[8*StatusByte+:8] = 8'h0F;
    endcase
    return data;
  endfunction

  logic commit_fire;

  assign commit_fire = commit_valid_i && commit_cell_i < CellW'(NumCells);

  // a job of one or two records is written whole and committed in one cycle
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
          logic [   SeqW-1:0] seq;
          logic [        1:0] index;
          offset = write_off_q[c];
          seq    = write_seq_q[c];
          index  = '0;
          if (commit_fire && commit_cell_i[0] == 1'(c)) begin
            for (int b = 0; b < JobBeatsMax; b++) begin
              if (b < int'(commit_beats)) begin
                buffer_q[c][offset] <= '{
                    epoch: epoch_q[c],
                    seq: seq,
                    index: index,
                    beats: record_beats_i
                };
                offset = ring_next(offset, ring_size_q[c]);
                if (index == record_beats_i - 1'b1) begin
                  seq   = seq + 1'b1;
                  index = '0;
                end else begin
                  index = index + 1'b1;
                end
              end
            end
          end
          write_off_q[c] <= offset;
          write_seq_q[c] <= seq;
          held_q[c] <= held_q[c]
              + ((commit_fire && commit_cell_i[0] == 1'(c)) ? RingSizeW'(commit_beats) : '0)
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

  logic                              started_q = 1'b0;
  logic                              live;
  logic                              credit_fire;
  logic [NumCells-1:0]               disabled_q;
  logic [NumCells-1:0][DcreditW-1:0] avail_q;
  logic [NumCells-1:0][DcreditW-1:0] avail_loaded;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign live        = rst_ni && started_q;
  assign credit_fire = dcredit_req_i.valid && dcredit_rsp.ready;

  // DISABLED from reset or a flush until the cell's next commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disabled_q <= '1;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        if (out_flush_i[c]) begin
          disabled_q[c] <= 1'b1;
        end else if (commit_fire && commit_cell_i[0] == 1'(c)) begin
          disabled_q[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end

    for (int c = 0; c < NumCells; c++) begin
      assume (ring_size_q[c] >= RingSizeW'(RecBeatsMax) && ring_size_q[c] <= RingSizeW'(RingMax));

      // the scheduler flushes a cell whose drain is idle in this or the
      // previous cycle, and commits nothing to it until the drain has applied
      // the flush
      if (out_flush_i[c]) begin
        assume (!drain_busy[c] || drain_idle_q[c]);
      end
      if (out_flush_i[c] || drain_flush_q[c]) begin
        assume (!(commit_valid_i && commit_cell_i[0] == 1'(c)));
      end

      // DCREDIT is loaded only while the cell is DISABLED, and the sink never
      // grants past the saturation of the count
      if (dcredit_load_valid_i && dcredit_load_cell_i == CellW'(c)) begin
        assume (disabled_q[c]);
      end
      avail_loaded[c] = (dcredit_load_valid_i && dcredit_load_cell_i == CellW'(c))
          ? dcredit_load_value_i : avail_q[c];
      if (credit_fire && dcredit_req_i.cell_id == DestW'(c)) begin
        assume ({1'b0, avail_loaded[c]} + (DcreditW + 1)'(dcredit_req_i.beats)
                <= (DcreditW + 1)'({DcreditW{1'b1}}));
      end
    end

    // the scheduler commits only jobs that fit in the ring
    if (commit_valid_i) begin
      assume (commit_cell_i < CellW'(NumCells));
      assume (record_beats_i != '0);
      assume (held_q[commit_cell_i[0]] + RingSizeW'(commit_beats) <= ring_size_q[commit_cell_i[0]]);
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

  assign out_tag  = beat_tag_t'(axis_req.tdata[TagW-1:0]);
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

  // downstream credits as the sink counts them, taken at each first beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_q <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        logic [DcreditW-1:0] avail;
        avail = avail_loaded[c];
        if (credit_fire && dcredit_req_i.cell_id == DestW'(c)) begin
          avail = avail + DcreditW'(dcredit_req_i.beats);
        end
        if (out_fire && axis_req.tdest == DestW'(c) && out_tag.index == '0) begin
          avail = avail - DcreditW'(out_tag.beats);
        end
        avail_q[c] <= avail;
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
      if (out_tag.index == '0) begin
        a_out_credit : assert (avail_q[axis_req.tdest[0]] >= DcreditW'(out_tag.beats));
      end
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
  // Commit order
  // ===========================================================================

  // A cell's committed beats that are not yet selected form its head entry,
  // the rest of its oldest committed job, and one entry that merges every job
  // committed after that. The age of an entry counts the commits since it
  // opened and saturates, and two saturated ages tell no order.
  localparam int unsigned AgeW = 3;
  localparam logic [AgeW-1:0] AgeMax = '1;

  logic [NumCells-1:0][OutAddrW:0] entry_held_q;
  logic [NumCells-1:0][OutAddrW:0] entry_head_q;
  logic [NumCells-1:0][  AgeW-1:0] head_age_q;
  logic [NumCells-1:0][  AgeW-1:0] rest_age_q;
  logic [NumCells-1:0]             contender;
  logic [NumCells-1:0]             ref_oldest;
  logic [   CellW-1:0]             sel_cell;
  logic [         1:0]             sel_len;

  assign sel_cell = u_dut.sel_cell;
  assign sel_len  = u_dut.sel_len;

  function automatic logic [AgeW-1:0] age_step(input logic [AgeW-1:0] age);
    return (age == AgeMax) ? age : age + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_held_q <= '0;
      entry_head_q <= '0;
      head_age_q   <= '0;
      rest_age_q   <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        logic [OutAddrW:0] held;
        logic [OutAddrW:0] head;
        logic [  AgeW-1:0] head_age;
        logic [  AgeW-1:0] rest_age;
        held     = entry_held_q[c];
        head     = entry_head_q[c];
        head_age = head_age_q[c];
        rest_age = rest_age_q[c];
        if (u_dut.sel_valid && sel_cell == CellW'(c)) begin
          held = held - (OutAddrW + 1)'(sel_len);
          head = head - (OutAddrW + 1)'(sel_len);
          if (head == '0) begin
            head     = held;
            head_age = rest_age;
          end
        end
        if (commit_fire) begin
          head_age = age_step(head_age);
          rest_age = age_step(rest_age);
          if (commit_cell_i[0] == 1'(c)) begin
            if (held == '0) begin
              head     = commit_beats;
              head_age = '0;
            end else if (held == head) begin
              rest_age = '0;
            end
            held = held + commit_beats;
          end
        end
        if (drain_flush_q[c]) begin
          held = '0;
          head = '0;
        end
        entry_held_q[c] <= held;
        entry_head_q[c] <= head;
        head_age_q[c]   <= head_age;
        rest_age_q[c]   <= rest_age;
      end
    end
  end

  // cells whose head is eligible or lacks only its length
  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      contender[c] = u_dut.eligible[c] || u_dut.waiting[c];
    end
    for (int c = 0; c < NumCells; c++) begin
      ref_oldest[c] = contender[c];
      for (int d = 0; d < NumCells; d++) begin
        if (d != c && contender[d] && head_age_q[c] <= head_age_q[d]) begin
          ref_oldest[c] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (live && u_dut.sel_valid) begin
      a_sel_head_job : assert ((OutAddrW + 1)'(sel_len) <= entry_head_q[sel_cell[0]]);
    end
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_order_check
    always_comb begin
      if (live && u_dut.sel_valid && sel_cell != CellW'(c) && contender[c]) begin
        a_sel_oldest :
        assert (head_age_q[sel_cell[0]] > head_age_q[c] || head_age_q[sel_cell[0]] == AgeMax);
      end

      // a head older than every other is served as soon as it can be
      if (live && ref_oldest[c] && u_dut.eligible[c] && !u_dut.cur_active_q && u_dut.space) begin
        a_sel_when_oldest : assert (u_dut.sel_valid && sel_cell == CellW'(c));
      end
    end
  end

`ifndef LLR_COVER
  // ===========================================================================
  // Induction lemmas
  // ===========================================================================

  // Every beat of a cell between the output port and the write offset is
  // checked in order (output queue, stream stage, current record, committed
  // beats), and each must carry the tag that the output check expects next.
  typedef struct packed {
    logic [OutBeatW-1:0] data;
    logic [CellW-1:0]    cell_id;
    logic                last;
    logic [1:0]          beats;
  } queue_beat_t;

  queue_beat_t [QueueDepth-1:0] queue;
  logic        [ QueuePtrW-1:0] queue_read;
  logic        [ QueuePtrW-1:0] queue_write;
  logic        [   QueuePtrW:0] queue_count;

  for (genvar k = 0; k < QueueDepth; k++) begin : g_queue
    assign queue[k] = u_dut.u_out_fifo.storage_q[k];
  end

  assign queue_read  = u_dut.u_out_fifo.read_ptr_q;
  assign queue_write = u_dut.u_out_fifo.write_ptr_q;
  assign queue_count = u_dut.u_out_fifo.count_q;

  function automatic logic tag_follows(input beat_tag_t tag, input logic epoch,
                                       input logic [SeqW-1:0] seq, input logic [1:0] index,
                                       input logic [1:0] beats);
    return tag.epoch == epoch && tag.seq == seq && tag.index == index && tag.beats != '0
        && tag.index < tag.beats && (index == '0 || tag.beats == beats);
  endfunction

  function automatic logic tag_last(input beat_tag_t tag);
    return tag.index == tag.beats - 1'b1;
  endfunction

  function automatic logic [SeqW-1:0] seq_after(input beat_tag_t tag);
    return tag_last(tag) ? tag.seq + 1'b1 : tag.seq;
  endfunction

  function automatic logic [1:0] index_after(input beat_tag_t tag);
    return tag_last(tag) ? '0 : tag.index + 1'b1;
  endfunction

  function automatic logic [OutAddrW-1:0] ring_add(input logic [OutAddrW-1:0] offset,
                                                   input logic [OutAddrW-1:0] count,
                                                   input logic [RingSizeW-1:0] size);
    logic [RingSizeW-1:0] sum;
    sum = RingSizeW'(offset) + RingSizeW'(count);
    return OutAddrW'((sum >= size) ? sum - size : sum);
  endfunction

  logic                cur_active;
  logic [   CellW-1:0] cur_cell;
  logic [         1:0] cur_left;
  logic [         1:0] cur_len;
  logic [OutAddrW-1:0] cur_off;
  logic                st_valid;
  logic [   CellW-1:0] st_cell;
  logic                st_last;
  logic [         1:0] st_len;

  assign cur_active = u_dut.cur_active_q;
  assign cur_cell   = u_dut.cur_cell_q;
  assign cur_left   = u_dut.cur_left_q;
  assign cur_len    = u_dut.cur_len_q;
  assign cur_off    = u_dut.cur_off_q;
  assign st_valid   = u_dut.st_valid_q;
  assign st_cell    = u_dut.st_cell_q;
  assign st_last    = u_dut.st_last_q;
  assign st_len     = u_dut.st_len_q;

  logic [NumCells-1:0] lm_queue_order;
  logic [NumCells-1:0] lm_record_open;
  logic [NumCells-1:0] lm_ring_order;
  logic [NumCells-1:0] lm_offsets;
  logic [NumCells-1:0] lm_held;
  logic [NumCells-1:0] lm_busy;
  logic [NumCells-1:0] lm_head_length;
  logic [NumCells-1:0] lm_credit;
  logic [NumCells-1:0] lm_disabled;
  logic [NumCells-1:0] lm_flush;
  logic [NumCells-1:0] lm_fresh;
  logic [NumCells-1:0] lm_entries;
  logic [NumCells-1:0] lm_head_end;
  logic                lm_ages;
  logic                lm_queue;
  logic                lm_cells;
  logic                lm_current;

  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      logic      [     SeqW-1:0] seq;
      logic      [          1:0] index;
      logic      [          1:0] beats;
      logic      [  OffsetW-1:0] pos;
      logic      [RingSizeW-1:0] unread;
      logic      [RingSizeW-1:0] inflight;
      logic      [RingSizeW-1:0] unstarted;
      logic      [          2:0] records;
      logic                      own_queued;
      logic                      follows;
      beat_tag_t                 tag;
      beat_tag_t                 head;
      logic      [RingSizeW-1:0] committed;
      logic      [ OutAddrW-1:0] read_off;

      committed         = RingSizeW'(u_dut.committed_q[c]);
      read_off          = u_dut.rd_off_q[c];
      seq               = expect_seq_q[c];
      index             = expect_index_q[c];
      beats             = open_beats_q[c];
      inflight          = '0;
      records           = '0;
      own_queued        = 1'b0;

      // output queue, oldest first
      // read_slang misreads a size cast inside an index, so each index is
      // computed into a variable first
      lm_queue_order[c] = 1'b1;
      for (int k = 0; k < QueueDepth; k++) begin
        queue_beat_t entry;
        logic [QueuePtrW-1:0] slot;
        slot  = queue_read + QueuePtrW'(k);
        entry = queue[slot];
        tag   = beat_tag_t'(entry.data[TagW-1:0]);
        if (k < int'(queue_count) && entry.cell_id == CellW'(c)) begin
          follows = tag_follows(tag, epoch_q[c], seq, index, beats);
          own_queued = 1'b1;
          lm_queue_order[c] &= follows && entry.last == tag_last(tag) && entry.beats == tag.beats;
          if (entry.last) begin
            records  = records + 1'b1;
            inflight = inflight + RingSizeW'(entry.beats);
          end
          seq   = seq_after(tag);
          index = index_after(tag);
          beats = tag.beats;
        end
      end

      // stream stage
      tag = beat_tag_t'(stream_rdata_q[TagW-1:0]);
      if (st_valid && st_cell == CellW'(c)) begin
        follows = tag_follows(tag, epoch_q[c], seq, index, beats);
        lm_queue_order[c] &= follows && st_last == tag_last(tag) && st_len == tag.beats;
        if (st_last) begin
          records  = records + 1'b1;
          inflight = inflight + RingSizeW'(st_len);
        end
        seq   = seq_after(tag);
        index = index_after(tag);
        beats = tag.beats;
      end

      // current record, then the committed beats from the read offset
      if (cur_active && cur_cell == CellW'(c)) begin
        lm_record_open[c] = index != '0 && beats == cur_len
            && {1'b0, index} + {1'b0, cur_left} == {1'b0, cur_len};
        lm_offsets[c] = read_off == ring_add(cur_off, OutAddrW'(cur_left), ring_size_q[c]);
        records = records + 1'b1;
        inflight = inflight + RingSizeW'(cur_len);
        pos = OffsetW'(cur_off);
        unread = RingSizeW'(cur_left) + committed;
      end else begin
        lm_record_open[c] = index == '0;
        lm_offsets[c]     = 1'b1;
        pos               = OffsetW'(read_off);
        unread            = committed;
      end
      lm_offsets[c] &= read_off < OutAddrW'(ring_size_q[c])
          && RingSizeW'(u_dut.committed_q[c]) <= ring_size_q[c]
          && RingSizeW'(write_off_q[c]) < ring_size_q[c] && held_q[c] <= ring_size_q[c];

      // first unread beat, then each unread slot against the slot after it
      tag = buffer_q[c][pos];
      if (unread == '0) begin
        lm_ring_order[c] = index == '0 && seq == write_seq_q[c] && pos == write_off_q[c];
      end else begin
        lm_ring_order[c] = tag_follows(tag, epoch_q[c], seq, index, beats) &&
            OffsetW'(ring_add(OutAddrW'(pos), OutAddrW'(unread), ring_size_q[c])) == write_off_q[c];
      end
      for (int j = 0; j < RingMax; j++) begin
        logic      [  OffsetW-1:0] slot;
        logic      [  OffsetW-1:0] next_slot;
        logic      [RingSizeW-1:0] distance;
        beat_tag_t                 slot_tag;
        beat_tag_t                 next_tag;
        slot = OffsetW'(j);
        next_slot = (RingSizeW'(j) + 1'b1 >= ring_size_q[c]) ? '0 : OffsetW'(j + 1);
        slot_tag = buffer_q[c][slot];
        next_tag = buffer_q[c][next_slot];
        distance  = (slot >= pos) ? RingSizeW'(slot - pos)
                                  : RingSizeW'(slot) + ring_size_q[c] - RingSizeW'(pos);
        if (RingSizeW'(j) < ring_size_q[c] && distance < unread) begin
          lm_ring_order[c] &= slot_tag.epoch == epoch_q[c] && slot_tag.beats != '0
              && slot_tag.index < slot_tag.beats;
          if (distance + 1'b1 < unread) begin
            lm_ring_order[c] &= next_tag.epoch == epoch_q[c] &&
                next_tag.seq == seq_after(slot_tag) && next_tag.index == index_after(slot_tag) &&
                (tag_last(slot_tag) || next_tag.beats == slot_tag.beats);
          end else begin
            lm_ring_order[c] &= tag_last(slot_tag) && seq_after(slot_tag) == write_seq_q[c];
          end
        end
      end

      // beat and record counts
      lm_held[c] = int'(held_q[c]) == int'(u_dut.committed_q[c]) + int'(inflight)
          + ((free_valid && free_cell == CellW'(c)) ? int'(free_beats) : 0);
      lm_busy[c] = u_dut.busy_q[c] == records;

      // record length known or being peeked at the read offset
      pos = OffsetW'(read_off);
      head = buffer_q[c][pos];
      lm_head_length[c] = (!u_dut.known_q[c] || (committed != '0 && u_dut.len_q[c] == head.beats))
          && (!(u_dut.peek_valid_q && u_dut.peek_cell_q == CellW'(c))
              || (committed != '0 && u_dut.peek_beats == head.beats));

      // the head entry and the rest as the drain counts them, the head ending
      // where a record starts
      lm_entries[c] = RingSizeW'(entry_held_q[c]) == committed
          && entry_head_q[c] == u_dut.head_left_q[c] && entry_head_q[c] <= entry_held_q[c]
          && (entry_head_q[c] == '0) == (entry_held_q[c] == '0);
      lm_head_end[c] = 1'b1;
      if (RingSizeW'(entry_head_q[c]) < committed) begin
        pos = OffsetW'(ring_add(read_off, OutAddrW'(entry_head_q[c]), ring_size_q[c]));
        lm_head_end[c] = buffer_q[c][pos].index == '0;
      end

      // credits deducted for records whose first beat has not left
      unstarted = inflight - ((expect_index_q[c] != '0) ? RingSizeW'(open_beats_q[c]) : '0);
      lm_credit[c] = {1'b0, avail_q[c]} == {1'b0, u_dut.credit_q[c]} + (DcreditW + 1)'(unstarted);

      lm_disabled[c] = !disabled_q[c] || (committed == '0 && records == '0 && held_q[c] == '0);

      // a cycle after the drain was idle, only a record selected in that
      // cycle can be under way, with its first beat in the stream stage
      lm_fresh[c] = !own_queued && !(free_valid && free_cell == CellW'(c))
          && expect_index_q[c] == '0
          && (!(cur_active && cur_cell == CellW'(c))
              || (st_valid && st_cell == CellW'(c) && cur_left == cur_len - 1'b1
                  && st_len == cur_len))
          && (!(st_valid && st_cell == CellW'(c))
              || (st_len != '0 && st_last == (st_len == 2'd1)));

      // while the drain applies a flush, only the record it started in the
      // pulse cycle can be under way
      lm_flush[c] = lm_fresh[c]
          && write_off_q[c] == '0 && held_q[c] == '0 && write_seq_q[c] == '0
          && expect_seq_q[c] == '0 && disabled_q[c];
    end
  end

  // Open entries in the order of their ages, which differ unless both
  // saturated. Entry 2c is the head of cell c and 2c + 1 its rest.
  always_comb begin
    logic [2*NumCells-1:0]           open;
    logic [2*NumCells-1:0][AgeW-1:0] age;
    logic [2*NumCells-1:0][     1:0] place;
    for (int c = 0; c < NumCells; c++) begin
      open[2*c]    = entry_held_q[c] != '0;
      open[2*c+1]  = entry_held_q[c] != entry_head_q[c];
      age[2*c]     = head_age_q[c];
      age[2*c+1]   = rest_age_q[c];
      place[2*c]   = {1'(c), u_dut.head_slot_q[c]};
      place[2*c+1] = {1'(c), !u_dut.head_slot_q[c]};
    end
    lm_ages = 1'b1;
    for (int x = 0; x < 2 * NumCells; x++) begin
      for (int y = x + 1; y < 2 * NumCells; y++) begin
        if (open[x] && open[y] && !(age[x] == AgeMax && age[y] == AgeMax)) begin
          lm_ages &= age[x] != age[y] && ((place[x] < place[y])
              ? u_dut.older_q[place[x]][place[y]] == (age[x] > age[y])
              : u_dut.older_q[place[y]][place[x]] == (age[y] > age[x]));
        end
      end
    end
  end

  always_comb begin
    lm_queue = queue_count <= (QueuePtrW + 1)'(QueueDepth)
        && queue_write == QueuePtrW'(queue_read + queue_count)
        && queue_count + (QueuePtrW + 1)'(st_valid) <= (QueuePtrW + 1)'(QueueDepth);

    lm_cells = (!cur_active || cur_cell < CellW'(NumCells))
        && (!st_valid || st_cell < CellW'(NumCells))
        && (!u_dut.peek_valid_q || u_dut.peek_cell_q < CellW'(NumCells))
        && (!free_valid || free_cell < CellW'(NumCells));
    for (int k = 0; k < QueueDepth; k++) begin
      logic [QueuePtrW-1:0] slot;
      slot = queue_read + QueuePtrW'(k);
      if (k < int'(queue_count)) begin
        lm_cells &= queue[slot].cell_id < CellW'(NumCells);
      end
    end

    lm_current = (!cur_active || (cur_left != '0 && cur_left < cur_len
        && u_dut.cur_size_q == ring_size_q[cur_cell[0]]
        && u_dut.cur_base_q == ring_base[cur_cell[0]]
        && cur_off < OutAddrW'(u_dut.cur_size_q)
        && u_dut.cur_addr_q == u_dut.cur_base_q + cur_off
        && (!st_valid || (st_cell == cur_cell && !st_last))))
        && (!st_valid || st_last || cur_active);
  end

  always_comb begin
    if (live) begin
      a_lemma_queue : assert (lm_queue);
      a_lemma_cells : assert (lm_cells);
      a_lemma_current : assert (lm_current);
      a_lemma_ages : assert (lm_ages);
    end
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_lemma
    always_comb begin
      if (live) begin
        a_lemma_busy : assert (lm_busy[c]);
        a_lemma_credit : assert (lm_credit[c]);
        a_lemma_entries : assert (lm_entries[c]);
        if (drain_idle_q[c]) begin
          a_lemma_fresh : assert (lm_fresh[c]);
        end
        if (drain_flush_q[c]) begin
          a_lemma_flush : assert (lm_flush[c]);
        end else begin
          a_lemma_queue_order : assert (lm_queue_order[c]);
          a_lemma_record_open : assert (lm_record_open[c]);
          a_lemma_offsets : assert (lm_offsets[c]);
          a_lemma_ring_order : assert (lm_ring_order[c]);
          a_lemma_held : assert (lm_held[c]);
          a_lemma_head_length : assert (lm_head_length[c]);
          a_lemma_head_end : assert (lm_head_end[c]);
          a_lemma_disabled : assert (lm_disabled[c]);
        end
      end
    end
  end

`endif

  // ===========================================================================
  // Covers
  // ===========================================================================

  logic [NumCells-1:0]           straddled_q;
  logic [NumCells-1:0][SeqW-1:0] straddle_seq_q;
  logic [NumCells-1:0]           stalled_q;
  logic [NumCells-1:0]           sent_q;
  logic [NumCells-1:0]           flushed_q;
  logic [NumCells-1:0]           discarded_q;
  logic [NumCells-1:0]           cancelled_q;
  logic [NumCells-1:0]           cancelled_early_q;
  logic [   CellW-1:0]           last_cell_q;
  logic [         1:0]           turns_q;
  logic [   CellW-1:0]           last_sel_q;

  // a record selected across the end of its ring, a stall inside a record,
  // a flush after a record was sent, a flush of unsent or started records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      straddled_q       <= '0;
      straddle_seq_q    <= '0;
      stalled_q         <= '0;
      sent_q            <= '0;
      flushed_q         <= '0;
      discarded_q       <= '0;
      cancelled_q       <= '0;
      cancelled_early_q <= '0;
      last_cell_q       <= '0;
      turns_q           <= '0;
      last_sel_q        <= '1;
    end else begin
      if (u_dut.sel_valid) begin
        last_sel_q <= sel_cell;
      end
      for (int c = 0; c < NumCells; c++) begin
        if (u_dut.sel_valid && u_dut.sel_cell == CellW'(c)
            && RingSizeW'(u_dut.sel_off) + RingSizeW'(u_dut.sel_len) > ring_size_q[c]) begin
          straddled_q[c]    <= 1'b1;
          straddle_seq_q[c] <= buffer_q[c][u_dut.sel_off[OffsetW-1:0]].seq;
        end
        if (axis_req.tvalid && !tready_i && axis_req.tdest == DestW'(c)
            && expect_index_q[c] != '0) begin
          stalled_q[c] <= 1'b1;
        end
        if (out_fire && axis_req.tlast && axis_req.tdest == DestW'(c)) begin
          sent_q[c] <= 1'b1;
        end
        if (out_flush_i[c]) begin
          flushed_q[c] <= sent_q[c];
          if (u_dut.committed_q[c] != '0) begin
            discarded_q[c] <= 1'b1;
          end
        end
        if (u_dut.refund[c]) begin
          cancelled_q[c] <= 1'b1;
        end
        if (u_dut.refund[c] && out_flush_i[c] && drain_busy[c]) begin
          cancelled_early_q[c] <= 1'b1;
        end
      end
      if (out_fire && axis_req.tlast) begin
        last_cell_q <= CellW'(axis_req.tdest);
        if (CellW'(axis_req.tdest) != last_cell_q && turns_q != '1) begin
          turns_q <= turns_q + 1'b1;
        end
      end
    end
  end

  logic out_record_end;

`ifdef LLR_COVER
  // smallest rings and no urgent writers keep the cover search short
  always_comb begin
    if (started_q) begin
      for (int c = 0; c < NumCells; c++) begin
        assume (ring_size_q[c] == RingSizeW'(RecBeatsMax));
      end
      assume (urgent_i == '0);
      assume (!dcredit_load_valid_i);
`ifdef LLR_COVER_WRAP
      assume (out_flush_i == '0);
      assume (tready_i);
`endif
    end
  end
`endif

  assign out_record_end = live && out_fire && axis_req.tlast;

`ifdef LLR_COVER_WRAP
  for (genvar c = 0; c < NumCells; c++) begin : g_cover
    always_comb begin
      if (live) begin
        c_ring_wrap :
        cover (out_record_end && axis_req.tdest == DestW'(c) && straddled_q[c]
                             && out_tag.seq == straddle_seq_q[c]);
      end
    end
  end

`else
  always_comb begin
    if (live) begin
      c_stall_in_record : cover (out_record_end && stalled_q[axis_req.tdest[0]]);
      c_cells_interleaved :
      cover (out_record_end && turns_q == 2'd2 && CellW'(axis_req.tdest) != last_cell_q);
      c_flush_then_records :
      cover (out_record_end && out_tag.epoch && out_tag.seq == 4'd1
                                    && flushed_q[axis_req.tdest[0]]);
      c_flush_discards : cover (out_record_end && out_tag.epoch && discarded_q[axis_req.tdest[0]]);
      c_flush_cancels : cover (out_record_end && out_tag.epoch && cancelled_q[axis_req.tdest[0]]);
      c_flush_cancels_early :
      cover (out_record_end && out_tag.epoch && cancelled_early_q[axis_req.tdest[0]]);

      // the older cell served twice running while the other is eligible, and
      // an eligible cell held back while an older one waits for its peek
      c_older_again :
      cover (u_dut.sel_valid && last_sel_q == sel_cell && u_dut.eligible[!sel_cell[0]]);
      c_wait_for_peek :
      cover (!u_dut.sel_valid && u_dut.eligible != '0 && !u_dut.cur_active_q && u_dut.space);
    end
  end
`endif

endmodule
