// =============================================================================
// ingress_formal.sv : proof harness for mzd_ingress
// =============================================================================

module ingress_formal
  import mzd_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input mzd_axis_in_req_t      axis_req_i,
    input logic                  credit_ready_i,
    input logic [           1:0] enable_i,
    input logic [           1:0] fault_i,
    input logic [           1:0] flush_i,
    input logic [           1:0] flush_done_i,
    input logic                  release_valid_i,
    input logic [     CellW-1:0] release_cell_i,
    input logic [     InAddrW:0] release_beats_i
);

  localparam mzd_cfg_t Cfg = '{num_cells: 2, nr_max: 4, k_max: 4, num_engines: 1};
  localparam int unsigned NumCells = 2;
  localparam int unsigned RingMin = 6;
  localparam int unsigned RingMax = 12;

  // ===========================================================================
  // Rings
  // ===========================================================================

  // no reset, so every ring has one free base and size for the run
  logic          [NumCells-1:0][  InAddrW-1:0] ring_base_q;
  logic          [NumCells-1:0][RingSizeW-1:0] ring_size_q;
  mzd_cell_cfg_t [NumCells-1:0]                cell_cfg;

  always_ff @(posedge clk_i) begin
    ring_base_q <= ring_base_q;
    ring_size_q <= ring_size_q;
  end

  always_comb begin
    cell_cfg = '0;
    for (int c = 0; c < NumCells; c++) begin
      cell_cfg[c].in_base = ring_base_q[c];
      cell_cfg[c].in_size = ring_size_q[c];
    end
  end

  // ===========================================================================
  // Cell states
  // ===========================================================================

  mzd_cell_state_e [NumCells-1:0] state_q;
  logic            [NumCells-1:0] init_q;
  logic            [NumCells-1:0] clear_q;
  logic            [NumCells-1:0] cell_accept;
  logic            [NumCells-1:0] cell_enabled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '{default: CellDisabled};
      init_q  <= '0;
      clear_q <= '0;
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        init_q[c]  <= state_q[c] == CellDisabled && enable_i[c];
        clear_q[c] <= state_q[c] == CellFlushing && flush_done_i[c];
        unique case (state_q[c])
          CellDisabled: if (enable_i[c]) state_q[c] <= CellActive;
          CellActive:
          if (flush_i[c]) state_q[c] <= CellFlushing;
          else if (fault_i[c]) state_q[c] <= CellFaulted;
          CellFaulted: if (flush_i[c]) state_q[c] <= CellFlushing;
          default: if (flush_done_i[c]) state_q[c] <= CellDisabled;
        endcase
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumCells; c++) begin
      cell_accept[c]  = state_q[c] == CellActive;
      cell_enabled[c] = state_q[c] != CellDisabled;
    end
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  mzd_axis_in_rsp_t                                     axis_rsp;
  mzd_credit_req_t                                      credit_req;
  mzd_credit_rsp_t                                      credit_rsp;
  logic                 [NumCells-1:0]                  ev_overrun;
  logic                 [NumCells-1:0]                  ev_drop;
  logic                 [NumCells-1:0]                  ev_format;
  logic                                                 ev_global_drop;
  logic                 [NumCells-1:0]                  hdr_avail;
  logic                 [NumCells-1:0][VecCountW-1:0]   vec_count;
  logic                 [NumCells-1:0]                  in_stalled;
  logic                                                 hdr_req_ready;
  logic                                                 hdr_beat_valid;
  logic                 [ InBeatW-1:0]                  hdr_beat_data;
  logic                                                 hdr_beat_last;
  logic                 [ InAddrW-1:0]                  hdr_vec_offset;
  logic                                                 rd_req_ready;
  logic                                                 rd_beat_valid;
  logic                 [ InBeatW-1:0]                  rd_beat_data;
  logic                                                 rd_done;

  assign credit_rsp.ready = credit_ready_i;

  mzd_ingress #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .axis_req_i      (axis_req_i),
      .axis_rsp_o      (axis_rsp),
      .credit_req_o    (credit_req),
      .credit_rsp_i    (credit_rsp),
      .cell_cfg_i      (cell_cfg),
      .cell_accept_i   (cell_accept),
      .cell_enabled_i  (cell_enabled),
      .cell_init_i     (init_q),
      .cell_clear_i    (clear_q),
      .ev_overrun_o    (ev_overrun),
      .ev_drop_o       (ev_drop),
      .ev_format_o     (ev_format),
      .ev_global_drop_o(ev_global_drop),
      .hdr_avail_o     (hdr_avail),
      .vec_count_o     (vec_count),
      .in_stalled_o    (in_stalled),
      .hdr_req_valid_i (1'b0),
      .hdr_req_cell_i  ('0),
      .hdr_req_ready_o (hdr_req_ready),
      .hdr_beat_valid_o(hdr_beat_valid),
      .hdr_beat_data_o (hdr_beat_data),
      .hdr_beat_last_o (hdr_beat_last),
      .hdr_vec_offset_o(hdr_vec_offset),
      .hdr_beat_ready_i(1'b1),
      .rd_req_valid_i  (1'b0),
      .rd_req_i        ('0),
      .rd_req_ready_o  (rd_req_ready),
      .rd_beat_valid_o (rd_beat_valid),
      .rd_beat_data_o  (rd_beat_data),
      .rd_beat_ready_i (1'b1),
      .rd_done_o       (rd_done),
      .release_valid_i (release_valid_i),
      .release_cell_i  (release_cell_i),
      .release_beats_i (release_beats_i)
  );

  // ===========================================================================
  // Sender view of the credits
  // ===========================================================================

  logic                                credit_fire;
  logic                                beat_fire;
  logic [NumCells-1:0]                 restart;
  logic [NumCells-1:0]                 store;
  logic [NumCells-1:0][RingSizeW-1:0]  used;
  logic [NumCells-1:0][RingSizeW-1:0]  available_q;
  logic [NumCells-1:0]                 counting_q;
  logic [NumCells-1:0]                 beat_for_q;
  logic                                write_valid;
  logic [InAddrW-1:0]                  write_addr;
  logic [NumCells-1:0]                 store_q;

  assign credit_fire = credit_req.valid && credit_ready_i;
  assign beat_fire   = axis_req_i.tvalid && axis_rsp.tready;
  assign restart     = init_q | clear_q;
  assign write_valid = u_dut.u_banks.wr_valid_i;
  assign write_addr  = u_dut.u_banks.wr_addr_i;

  for (genvar c = 0; c < NumCells; c++) begin : g_cell_view
    assign store[c] = u_dut.g_cell[c].u_cell.store_o;
    assign used[c]  = u_dut.g_cell[c].u_cell.used_q;
  end

  // credits count from the init message, as the sender sees them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      available_q <= '0;
      counting_q  <= '0;
      beat_for_q  <= '0;
      store_q     <= '0;
    end else begin
      store_q <= store;
      for (int c = 0; c < NumCells; c++) begin
        logic [RingSizeW-1:0] count;
        count = available_q[c];
        beat_for_q[c] <= beat_fire && axis_req_i.tdest == DestW'(c);
        if (restart[c]) begin
          count = '0;
          counting_q[c] <= 1'b0;
        end else if (credit_fire && credit_req.cell_id == DestW'(c)) begin
          if (credit_req.init) begin
            count = RingSizeW'(credit_req.beats);
            counting_q[c] <= 1'b1;
          end else if (counting_q[c]) begin
            count = count + RingSizeW'(credit_req.beats);
          end
        end
        if (store[c]) begin
          count = count - 1'b1;
        end
        available_q[c] <= count;
      end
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
      assume (ring_size_q[c] >= RingSizeW'(RingMin) && ring_size_q[c] <= RingSizeW'(RingMax));
      assume (32'(ring_base_q[c]) + 32'(ring_size_q[c]) <= InDepth);
    end
    assume (32'(ring_base_q[0]) + 32'(ring_size_q[0]) <= 32'(ring_base_q[1])
            || 32'(ring_base_q[1]) + 32'(ring_size_q[1]) <= 32'(ring_base_q[0]));

    // the scheduler releases stored beats of an enabled cell only
    if (release_valid_i) begin
      assume (release_cell_i < CellW'(NumCells));
      assume (cell_enabled[release_cell_i[0]] && !restart[release_cell_i[0]]);
      assume (release_beats_i != '0);
      assume (RingSizeW'(release_beats_i) <= used[release_cell_i[0]]);
    end
  end

  // ===========================================================================
  // Credits and writes
  // ===========================================================================

  for (genvar c = 0; c < NumCells; c++) begin : g_cell_check
    logic in_ring;
    assign in_ring = (write_addr - ring_base_q[c]) < InAddrW'(ring_size_q[c]);

    always_comb begin
      if (live) begin
        a_credit_in_ring : assert (u_dut.g_cell[c].u_cell.credit_q <= ring_size_q[c]);
        a_sender_in_ring : assert (available_q[c] <= ring_size_q[c]);
      end
      if (live && store[c]) begin
        a_store_has_credit : assert (counting_q[c] && available_q[c] != '0);
      end
      if (live && store_q[c]) begin
        a_write_in_ring : assert (write_valid && in_ring);
      end
    end
  end

  // ===========================================================================
  // Isolation
  // ===========================================================================

  // A cycle in which nothing addresses the cell must leave its state alone,
  // whatever the beats of other cells do.
  for (genvar c = 0; c < NumCells; c++) begin : g_quiet
    typedef struct packed {
      logic [CreditW-1:0]   credit;
      logic [RingSizeW-1:0] used;
      logic [InAddrW-1:0]   write_ptr;
      logic [InAddrW-1:0]   release_ptr;
      logic [1:0]           parse_state;
      logic [3:0]           remain;
      logic [TileVecW-1:0]  vec_left;
      logic                 hdr_avail;
      logic [VecCountW-1:0] vec_count;
    } cell_view_t;

    cell_view_t now;
    cell_view_t before_q;
    logic       quiet;
    logic       quiet_q;

    assign now = '{
            credit: u_dut.g_cell[c].u_cell.credit_q,
            used: u_dut.g_cell[c].u_cell.used_q,
            write_ptr: u_dut.g_cell[c].u_cell.write_ptr_q,
            release_ptr: u_dut.g_cell[c].u_cell.release_ptr_q,
            parse_state: u_dut.g_cell[c].u_cell.state_q,
            remain: u_dut.g_cell[c].u_cell.remain_q,
            vec_left: u_dut.g_cell[c].u_cell.vec_left_q,
            hdr_avail: hdr_avail[c],
            vec_count: vec_count[c]
        };

    assign quiet = !beat_for_q[c] && !restart[c]
        && !(release_valid_i && release_cell_i == CellW'(c))
        && !(credit_fire && credit_req.cell_id == DestW'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        quiet_q <= 1'b0;
      end else begin
        quiet_q <= quiet;
      end
    end

    always_ff @(posedge clk_i) begin
      before_q <= now;
    end

    always_comb begin
      if (live && quiet_q) begin
        a_quiet_state : assert (now == before_q);
        a_quiet_events : assert (!ev_overrun[c] && !ev_drop[c] && !ev_format[c]);
      end
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  always_comb begin
    if (live) begin
      c_ring_full : cover (used[0] == ring_size_q[0] && ring_size_q[0] == RingSizeW'(RingMin));
      c_overrun_other_stores : cover (ev_overrun[1] && store[0]);
      c_refill : cover (store[0] && available_q[0] == RingSizeW'(1) && used[0] == '0);
    end
  end

endmodule
