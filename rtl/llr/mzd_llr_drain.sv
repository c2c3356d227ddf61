// =============================================================================
// mzd_llr_drain.sv : record drain with downstream credits
// =============================================================================

module mzd_llr_drain #(
    parameter mzd_pkg::mzd_cfg_t Cfg = mzd_pkg::MzdCfgDefault,
    parameter type axis_req_t = mzd_pkg::mzd_axis_out_req_t,
    parameter type axis_rsp_t = mzd_pkg::mzd_axis_out_rsp_t,
    parameter type dcredit_req_t = mzd_pkg::mzd_dcredit_req_t,
    parameter type dcredit_rsp_t = mzd_pkg::mzd_dcredit_rsp_t,
    localparam int unsigned NumCells = Cfg.num_cells,
    localparam int unsigned Banks = 4
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic         [         NumCells-1:0][ mzd_pkg::OutAddrW-1:0] ring_base_i,
    input  logic         [         NumCells-1:0][mzd_pkg::RingSizeW-1:0] ring_size_i,
    input  logic         [            Banks-1:0]                         urgent_i,
    output logic                                                         stream_valid_o,
    output logic         [mzd_pkg::OutAddrW-1:0]                         stream_addr_o,
    input  logic         [mzd_pkg::OutBeatW-1:0]                         stream_rdata_i,
    output logic                                                         peek_valid_o,
    output logic         [mzd_pkg::OutAddrW-1:0]                         peek_addr_o,
    input  logic         [mzd_pkg::OutBeatW-1:0]                         peek_rdata_i,
    input  logic                                                         commit_valid_i,
    input  logic         [   mzd_pkg::CellW-1:0]                         commit_cell_i,
    input  logic         [  mzd_pkg::OutAddrW:0]                         commit_beats_i,
    output logic                                                         out_free_valid_o,
    output logic         [   mzd_pkg::CellW-1:0]                         out_free_cell_o,
    output logic         [  mzd_pkg::OutAddrW:0]                         out_free_beats_o,
    output logic         [         NumCells-1:0]                         drain_busy_o,
    input  logic         [         NumCells-1:0]                         out_flush_early_i,
    input  logic         [         NumCells-1:0]                         out_flush_i,
    output axis_req_t                                                    axis_req_o,
    input  axis_rsp_t                                                    axis_rsp_i,
    input  dcredit_req_t                                                 dcredit_req_i,
    output dcredit_rsp_t                                                 dcredit_rsp_o,
    input  logic                                                         dcredit_load_valid_i,
    input  logic         [   mzd_pkg::CellW-1:0]                         dcredit_load_cell_i,
    input  logic         [mzd_pkg::DcreditW-1:0]                         dcredit_load_value_i,
    output logic         [         NumCells-1:0][ mzd_pkg::DcreditW-1:0] dcredit_count_o,
    output logic         [         NumCells-1:0]                         ev_dcredit_ovf_o,
    output logic         [         NumCells-1:0]                         ev_served_o
);

  import mzd_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned RecBeatsW = 2;
  localparam int unsigned CommitW = OutAddrW + 1;
  localparam int unsigned OutDepthBeats = 4;
  localparam int unsigned OutCountW = $clog2(OutDepthBeats + 1);
  localparam int unsigned BusyW = 3;
  localparam int unsigned StatusByte = 5;
  localparam int unsigned Entries = 2 * NumCells;
  localparam int unsigned EntryW = $clog2(Entries);

  typedef struct packed {
    logic [OutBeatW-1:0]  data;
    logic [CellW-1:0]     cell_id;
    logic                 last;
    logic [RecBeatsW-1:0] beats;
  } out_beat_t;

  function automatic logic [OutAddrW-1:0] ring_step(input logic [OutAddrW-1:0] offset,
                                                    input logic [RecBeatsW-1:0] beats,
                                                    input logic [RingSizeW-1:0] size);
    logic [RingSizeW-1:0] sum;
    sum = RingSizeW'(offset) + RingSizeW'(beats);
    if (sum >= size) begin
      sum = sum - size;
    end
    return sum[OutAddrW-1:0];
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  logic                                alive_q;
  logic [ NumCells-1:0][ OutAddrW-1:0] rd_off_q;
  logic [ NumCells-1:0][  CommitW-1:0] committed_q;
  logic [ NumCells-1:0][ DcreditW-1:0] credit_q;
  logic [ NumCells-1:0]                known_q;
  logic [ NumCells-1:0][RecBeatsW-1:0] len_q;
  logic [ NumCells-1:0][    BusyW-1:0] busy_q;

  logic                                cur_active_q;
  logic [RecBeatsW-1:0]                cur_left_q;
  logic [ OutAddrW-1:0]                cur_addr_q;
  logic [ OutAddrW-1:0]                cur_off_q;
  logic [    CellW-1:0]                cur_cell_q;
  logic [RecBeatsW-1:0]                cur_len_q;
  logic [ OutAddrW-1:0]                cur_base_q;
  logic [RingSizeW-1:0]                cur_size_q;

  logic                                peek_valid_q;
  logic [    CellW-1:0]                peek_cell_q;
  logic                                bg_wait_q;

  logic                                st_valid_q;
  logic [    CellW-1:0]                st_cell_q;
  logic                                st_last_q;
  logic [RecBeatsW-1:0]                st_len_q;

  // ===========================================================================
  // Commit entries
  // ===========================================================================

  // Each cell has two entries: the head holds the beats left of its oldest
  // committed job, the other merges every job committed after it. A commit
  // that opens an entry makes it the youngest of all, and older_q[a][b] for
  // a < b tells whether entry a was opened before entry b.
  logic [ NumCells-1:0][  CommitW-1:0] head_left_q;
  logic [ NumCells-1:0]                head_slot_q;
  logic [  Entries-1:0][  Entries-1:0] older_q;

  logic [ NumCells-1:0][   EntryW-1:0] head_entry;
  logic [ NumCells-1:0][ NumCells-1:0] head_older;

  for (genvar c = 0; c < NumCells; c++) begin : g_entry
    assign head_entry[c] = EntryW'(2 * c) + EntryW'(head_slot_q[c]);
  end

  if (NumCells == 1) begin : g_one_cell
    // verilator lint_off UNUSEDSIGNAL
    // a single cell has no other head to order against
    logic unused_order;
    assign unused_order = ^{older_q, head_entry};
    // verilator lint_on UNUSEDSIGNAL
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_older
    for (genvar d = 0; d < NumCells; d++) begin : g_pair
      if (c < d) begin : g_below
        assign head_older[c][d] = older_q[head_entry[c]][head_entry[d]];
      end else if (c > d) begin : g_above
        assign head_older[c][d] = !older_q[head_entry[d]][head_entry[c]];
      end else begin : g_self
        assign head_older[c][d] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Record heads
  // ===========================================================================

  logic [ NumCells-1:0][ OutAddrW-1:0] first_addr;
  logic [ NumCells-1:0][    BankW-1:0] first_bank;
  logic [RecBeatsW-1:0]                peek_beats;
  logic [ NumCells-1:0]                peek_hit;
  logic [ NumCells-1:0]                known_now;
  logic [ NumCells-1:0][RecBeatsW-1:0] len_now;
  logic [ NumCells-1:0]                eligible;
  logic [ NumCells-1:0]                waiting;

  assign peek_beats = RecBeatsW'(mzd_rec_beats(
      peek_rdata_i[8*StatusByte+2+:NtW], peek_rdata_i[8*StatusByte+:BitsAxisW]
  ));

  for (genvar c = 0; c < NumCells; c++) begin : g_head
    assign first_addr[c] = ring_base_i[c] + rd_off_q[c];
    assign first_bank[c] = first_addr[c][BankW-1:0];
    assign peek_hit[c] = peek_valid_q && (peek_cell_q == CellW'(c)) && !out_flush_i[c];

    // a head length that arrives this cycle is used at once, so one-beat
    // records of a single cell still leave back to back
    assign known_now[c] = known_q[c] || peek_hit[c];
    assign len_now[c] = known_q[c] ? len_q[c] : peek_beats;
    assign eligible[c]   = alive_q && (committed_q[c] != '0) && known_now[c] &&
        (credit_q[c] >= DcreditW'(len_now[c])) && !urgent_i[first_bank[c]] && !out_flush_i[c];

    // lacks only its head length, whatever its credits
    assign waiting[c] = alive_q && (committed_q[c] != '0) && !known_now[c] &&
        !urgent_i[first_bank[c]] && !out_flush_i[c];
  end

  // ===========================================================================
  // Record selection and stream reads
  // ===========================================================================

  logic [OutCountW-1:0] out_count;
  logic                 space;
  logic                 cont;
  logic                 sel_valid;
  logic [    CellW-1:0] sel_cell;
  logic [RecBeatsW-1:0] sel_len;
  logic [ OutAddrW-1:0] sel_off;
  logic [ OutAddrW-1:0] sel_base;
  logic [RingSizeW-1:0] sel_size;
  logic [ OutAddrW-1:0] sel_addr;
  logic [ OutAddrW-1:0] next_off;
  logic [ OutAddrW-1:0] next_addr;
  logic                 stream_last;
  logic [    CellW-1:0] stream_cell;
  logic [RecBeatsW-1:0] stream_len;

  // The scheduler pulses the flush one cycle after it saw drain_busy_o low,
  // and the pulse is applied one cycle after it arrives. A record selected in
  // the check cycle or the pulse cycle is cancelled before its first beat is
  // queued.
  logic [ NumCells-1:0] flushing;
  logic [ NumCells-1:0] refund;
  logic [ NumCells-1:0] halt;
  logic                 cancel_beat;
  logic                 cancel_record;

  for (genvar c = 0; c < NumCells; c++) begin : g_cancel
    assign flushing[c] = out_flush_early_i[c] || out_flush_i[c];
    assign refund[c]   = flushing[c] && st_valid_q && (st_cell_q == CellW'(c));
    assign halt[c]     = flushing[c] && cur_active_q && (cur_cell_q == CellW'(c));
  end

  assign cancel_beat = |refund;
  assign cancel_record = |halt;

  assign space = ({1'b0, out_count} + (OutCountW + 1)'(st_valid_q)) <
      (OutCountW + 1)'(OutDepthBeats);
  assign cont = cur_active_q && space && !cancel_record;

  // The oldest head among eligible and waiting cells is served. While it
  // waits for its peek no younger cell is selected, which costs one cycle
  // because its peek goes first.
  logic [NumCells-1:0] candidate;
  logic [NumCells-1:0] oldest;
  logic [NumCells-1:0] pick;

  always_comb begin
    candidate = eligible | waiting;
    for (int c = 0; c < NumCells; c++) begin
      oldest[c] = candidate[c];
      for (int d = 0; d < NumCells; d++) begin
        if (d != c && candidate[d] && !head_older[c][d]) begin
          oldest[c] = 1'b0;
        end
      end
    end
    pick     = oldest & eligible;
    sel_cell = '0;
    for (int c = 0; c < NumCells; c++) begin
      sel_cell = sel_cell | (pick[c] ? CellW'(c) : '0);
    end
    sel_valid = (pick != '0) && !cur_active_q && space;
  end

  assign sel_len        = len_now[sel_cell];
  assign sel_off        = rd_off_q[sel_cell];
  assign sel_base       = ring_base_i[sel_cell];
  assign sel_size       = ring_size_i[sel_cell];
  assign sel_addr       = first_addr[sel_cell];
  assign next_off       = ring_step(sel_off, RecBeatsW'(1), sel_size);
  assign next_addr      = sel_base + next_off;

  assign stream_valid_o = cont || sel_valid;
  assign stream_addr_o  = cont ? cur_addr_q : sel_addr;
  assign stream_last    = cont ? (cur_left_q == RecBeatsW'(1)) : (sel_len == RecBeatsW'(1));
  assign stream_cell    = cont ? cur_cell_q : sel_cell;
  assign stream_len     = cont ? cur_len_q : sel_len;

  // ===========================================================================
  // Head peeks
  // ===========================================================================

  logic [NumCells-1:0] bg_need;
  logic [NumCells-1:0] bg_pick;
  logic                bg_any;
  logic [   CellW-1:0] bg_cell;
  logic                bg_ok;
  logic                fast_ok;
  logic                use_bg;
  logic                use_fast;

  for (genvar c = 0; c < NumCells; c++) begin : g_need
    assign bg_need[c] = alive_q && !known_q[c] && (committed_q[c] != '0) &&
        !(peek_valid_q && (peek_cell_q == CellW'(c))) && !out_flush_i[c] &&
        !urgent_i[first_bank[c]];
  end

  // oldest head first
  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      bg_pick[c] = bg_need[c];
      for (int d = 0; d < NumCells; d++) begin
        if (d != c && bg_need[d] && !head_older[c][d]) begin
          bg_pick[c] = 1'b0;
        end
      end
    end
    bg_any  = bg_need != '0;
    bg_cell = '0;
    for (int c = 0; c < NumCells; c++) begin
      bg_cell = bg_cell | (bg_pick[c] ? CellW'(c) : '0);
    end
  end

  // The record after a one-beat record is peeked in the same cycle, next to
  // the stream read. A waiting background peek wins every other cycle.
  assign fast_ok = sel_valid && (sel_len == RecBeatsW'(1)) &&
      (committed_q[sel_cell] > CommitW'(1)) && !urgent_i[next_addr[BankW-1:0]] &&
      (next_addr[BankW-1:0] != sel_addr[BankW-1:0]);
  assign bg_ok = bg_any && !(stream_valid_o && (first_bank[bg_cell] == stream_addr_o[BankW-1:0]));
  assign use_bg = bg_ok && (bg_wait_q || !fast_ok);
  assign use_fast = fast_ok && !use_bg;

  assign peek_valid_o = use_bg || use_fast;
  assign peek_addr_o = use_bg ? first_addr[bg_cell] : next_addr;

  // ===========================================================================
  // Per-cell counts
  // ===========================================================================

  logic      dcredit_fire;
  logic      pop;
  logic      pop_last;
  out_beat_t head;

  assign dcredit_fire = alive_q && dcredit_req_i.valid &&
      (dcredit_req_i.cell_id < DestW'(NumCells));

  logic [NumCells-1:0]               consume;
  logic [NumCells-1:0][ CommitW-1:0] committed_next;
  logic [NumCells-1:0][DcreditW-1:0] credit_next;
  logic [NumCells-1:0]               credit_ovf;
  logic [NumCells-1:0][   BusyW-1:0] busy_next;
  logic [NumCells-1:0][ CommitW-1:0] head_left_next;
  logic [NumCells-1:0]               head_slot_next;
  logic                              entry_open;
  logic [  EntryW-1:0]               entry_index;

  always_comb begin
    entry_open  = 1'b0;
    entry_index = '0;
    for (int c = 0; c < NumCells; c++) begin
      logic [DcreditW-1:0] credit_base;
      logic [  DcreditW:0] credit_sum;
      logic [ CommitW-1:0] held;
      logic [ CommitW-1:0] left;
      logic                slot;
      consume[c] = sel_valid && (sel_cell == CellW'(c));

      // committed beats
      committed_next[c] = committed_q[c];
      if (consume[c]) begin
        committed_next[c] = committed_next[c] - CommitW'(sel_len);
      end
      if (commit_valid_i && (commit_cell_i == CellW'(c))) begin
        committed_next[c] = committed_next[c] + commit_beats_i;
      end

      // head entry: once its job is sent, the merged entry becomes the head
      held = committed_q[c];
      left = head_left_q[c];
      slot = head_slot_q[c];
      if (consume[c]) begin
        held = held - CommitW'(sel_len);
        left = left - CommitW'(sel_len);
        if (left == '0) begin
          left = held;
          slot = !slot;
        end
      end
      if (commit_valid_i && (commit_cell_i == CellW'(c))) begin
        if (held == '0) begin
          left        = commit_beats_i;
          entry_open  = 1'b1;
          entry_index = EntryW'(2 * c) + EntryW'(slot);
        end else if (left == held) begin
          entry_open  = 1'b1;
          entry_index = EntryW'(2 * c) + EntryW'(!slot);
        end
      end
      head_left_next[c] = left;
      head_slot_next[c] = slot;

      // records between selection and their last beat
      busy_next[c] = busy_q[c] + BusyW'(consume[c]) -
          BusyW'(pop_last && (head.cell_id == CellW'(c)));
      if (flushing[c]) begin
        busy_next[c] = BusyW'(consume[c]);
      end

      // downstream credits: load, then consume, then add with saturation
      credit_base = credit_q[c];
      if (dcredit_load_valid_i && (dcredit_load_cell_i == CellW'(c))) begin
        credit_base = dcredit_load_value_i;
      end
      if (consume[c]) begin
        credit_base = (credit_base >= DcreditW'(sel_len)) ? credit_base - DcreditW'(sel_len) : '0;
      end
      credit_sum = {1'b0, credit_base};
      if (dcredit_fire && (dcredit_req_i.cell_id == DestW'(c))) begin
        credit_sum = credit_sum + (DcreditW + 1)'(dcredit_req_i.beats);
      end

      // a cancelled record returns its credits unless the count is loaded
      if (refund[c] && !(dcredit_load_valid_i && (dcredit_load_cell_i == CellW'(c)))) begin
        credit_sum = credit_sum + (DcreditW + 1)'(st_len_q);
      end
      credit_ovf[c]  = credit_sum[DcreditW];
      credit_next[c] = credit_sum[DcreditW] ? '1 : credit_sum[DcreditW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q          <= 1'b0;
      rd_off_q         <= '0;
      committed_q      <= '0;
      head_left_q      <= '0;
      head_slot_q      <= '0;
      older_q          <= '0;
      credit_q         <= '0;
      known_q          <= '0;
      len_q            <= '0;
      busy_q           <= '0;
      ev_dcredit_ovf_o <= '0;
    end else begin
      alive_q          <= 1'b1;
      busy_q           <= busy_next;
      credit_q         <= credit_next;
      ev_dcredit_ovf_o <= credit_ovf;
      head_slot_q      <= head_slot_next;

      // an opened entry is younger than every other
      for (int a = 0; a < Entries; a++) begin
        for (int b = a + 1; b < Entries; b++) begin
          if (entry_open && entry_index == EntryW'(b)) begin
            older_q[a][b] <= 1'b1;
          end else if (entry_open && entry_index == EntryW'(a)) begin
            older_q[a][b] <= 1'b0;
          end
        end
      end

      for (int c = 0; c < NumCells; c++) begin
        if (out_flush_i[c]) begin
          rd_off_q[c]    <= '0;
          committed_q[c] <= '0;
          head_left_q[c] <= '0;
          known_q[c]     <= 1'b0;
        end else begin
          committed_q[c] <= committed_next[c];
          head_left_q[c] <= head_left_next[c];
          if (consume[c]) begin
            rd_off_q[c] <= ring_step(sel_off, sel_len, sel_size);
            known_q[c]  <= 1'b0;
          end else if (peek_hit[c]) begin
            known_q[c] <= 1'b1;
            len_q[c]   <= peek_beats;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Drain control
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_active_q <= 1'b0;
      cur_left_q   <= '0;
      cur_cell_q   <= '0;
      cur_len_q    <= '0;
      peek_valid_q <= 1'b0;
      peek_cell_q  <= '0;
      bg_wait_q    <= 1'b0;
      st_valid_q   <= 1'b0;
      st_cell_q    <= '0;
      st_last_q    <= 1'b0;
      st_len_q     <= '0;
    end else begin
      if (cancel_record) begin
        cur_active_q <= 1'b0;
      end else if (cont) begin
        cur_left_q   <= cur_left_q - 1'b1;
        cur_active_q <= (cur_left_q != RecBeatsW'(1));
      end else if (sel_valid && (sel_len != RecBeatsW'(1))) begin
        cur_active_q <= 1'b1;
        cur_left_q   <= sel_len - 1'b1;
        cur_cell_q   <= sel_cell;
        cur_len_q    <= sel_len;
      end

      peek_valid_q <= peek_valid_o;
      peek_cell_q  <= use_bg ? bg_cell : sel_cell;
      bg_wait_q    <= bg_any && !use_bg;

      st_valid_q <= stream_valid_o;
      st_cell_q  <= stream_cell;
      st_last_q  <= stream_last;
      st_len_q   <= stream_len;
    end
  end

  // beat addresses of a record in progress
  always_ff @(posedge clk_i) begin
    if (cont) begin
      cur_off_q  <= ring_step(cur_off_q, RecBeatsW'(1), cur_size_q);
      cur_addr_q <= cur_base_q + ring_step(cur_off_q, RecBeatsW'(1), cur_size_q);
    end else if (sel_valid) begin
      cur_off_q  <= next_off;
      cur_addr_q <= next_addr;
      cur_base_q <= sel_base;
      cur_size_q <= sel_size;
    end
  end

  // ===========================================================================
  // Output queue and AXI4-Stream
  // ===========================================================================

  out_beat_t                 st_beat;
  logic                      push_valid;
  logic                      push_ready;
  logic                      head_valid;
  logic                      out_free_valid_q;
  logic      [    CellW-1:0] out_free_cell_q;
  logic      [RecBeatsW-1:0] out_free_beats_q;
  logic      [ NumCells-1:0] served_q;

  assign st_beat = '{
          data: stream_rdata_i,
          cell_id: st_cell_q,
          last: st_last_q,
          beats: st_len_q
      };

  assign push_valid = st_valid_q && !cancel_beat;

  mzd_fifo #(
      .data_t(out_beat_t),
      .Depth (OutDepthBeats)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push_valid),
      .in_data_i  (st_beat),
      .in_ready_o (push_ready),
      .out_valid_o(head_valid),
      .out_data_o (head),
      .out_ready_i(axis_rsp_i.tready),
      .count_o    (out_count)
  );

  assign pop      = head_valid && axis_rsp_i.tready;
  assign pop_last = pop && head.last;

  always_comb begin
    axis_req_o        = '0;
    axis_req_o.tvalid = head_valid;
    axis_req_o.tdata  = head.data;
    axis_req_o.tdest  = DestW'(head.cell_id);
    axis_req_o.tlast  = head.last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_free_valid_q <= 1'b0;
      out_free_cell_q  <= '0;
      out_free_beats_q <= '0;
      served_q         <= '0;
    end else begin
      out_free_valid_q <= pop_last;
      out_free_cell_q  <= head.cell_id;
      out_free_beats_q <= head.beats;
      for (int c = 0; c < NumCells; c++) begin
        served_q[c] <= pop_last && (head.cell_id == CellW'(c));
      end
    end
  end

  assign out_free_valid_o = out_free_valid_q;
  assign out_free_cell_o  = out_free_cell_q;
  assign out_free_beats_o = CommitW'(out_free_beats_q);
  assign ev_served_o      = served_q;
  assign dcredit_count_o  = credit_q;

  // only the record length fields of a peeked beat matter
  logic unused_peek;
  assign unused_peek = ^{peek_rdata_i[OutBeatW-1:8*StatusByte+NtW+BitsAxisW],
                         peek_rdata_i[8*StatusByte-1:0]};

  always_comb begin
    dcredit_rsp_o       = '0;
    dcredit_rsp_o.ready = alive_q;
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_busy
    assign drain_busy_o[c] = (busy_q[c] != '0);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_axis_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axis_req_o.tvalid && !axis_rsp_i.tready |=> axis_req_o.tvalid &&
      $stable(
      axis_req_o.tdata
  ) && $stable(
      axis_req_o.tdest
  ) && $stable(
      axis_req_o.tlast
  ));

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_valid_q |-> push_ready);

  a_sel_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sel_valid |-> committed_q[sel_cell] >= CommitW'(sel_len));

  a_sel_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sel_valid |-> credit_q[sel_cell] >= DcreditW'(sel_len));

  a_len_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel_valid |-> sel_len != '0);

  // a record never spans two entries
  a_sel_in_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sel_valid |-> head_left_q[sel_cell] >= CommitW'(sel_len));

  a_pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick) && $onehot0(bg_pick));

  a_pick_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sel_valid |-> (candidate & ~head_older[sel_cell]) == '0);

  // record on the port
  logic [RecBeatsW-1:0] out_left_q;
  logic [    CellW-1:0] out_cell_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_left_q <= '0;
      out_cell_q <= '0;
    end else if (pop) begin
      out_left_q <= ((out_left_q == '0) ? head.beats : out_left_q) - 1'b1;
      out_cell_q <= head.cell_id;
    end
  end

  a_port_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop |-> ((out_left_q == '0) ? head.last == (head.beats == RecBeatsW'(1))
      : head.cell_id == out_cell_q && head.last == (out_left_q == RecBeatsW'(1))));

  a_stream_peek_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stream_valid_o && peek_valid_o |-> stream_addr_o[BankW-1:0] != peek_addr_o[BankW-1:0]);

  if (NumCells < (1 << CellW)) begin : g_assert_cells
    a_commit_cell :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        commit_valid_i |-> commit_cell_i < CellW'(NumCells));
  end

  for (genvar c = 0; c < NumCells; c++) begin : g_assert_cell
    a_commit_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        committed_q[c] <= CommitW'(OutDepth) && committed_q[c] <= ring_size_i[c]);

    a_head_left :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        head_left_q[c] <= committed_q[c] && (head_left_q[c] == '0) == (committed_q[c] == '0));

    // only a record selected in the cycle before the flush can be under way
    a_flush_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_flush_i[c] |-> busy_q[c] == BusyW'(refund[c])
        && !(commit_valid_i && commit_cell_i == CellW'(c)));

    a_flush_early_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_flush_early_i[c] |-> busy_q[c] == BusyW'(refund[c])
        && !(commit_valid_i && commit_cell_i == CellW'(c)));

    // a cancelled record has queued nothing
    a_cancel_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni) refund[c] |-> $past(
        sel_valid && sel_cell == CellW'(c)
    ));

    a_cancel_whole :
    assert property (@(posedge clk_i) disable iff (!rst_ni) halt[c] |-> refund[c]);

    a_busy_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        busy_q[c] != '1 && !(pop_last && head.cell_id == CellW'(c) && busy_q[c] == '0));
  end
`endif

endmodule
