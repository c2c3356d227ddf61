// =============================================================================
// mzd_llr_sva.sv : bound checker for mzd_llr output order
// =============================================================================

module mzd_llr_sva
  import mzd_pkg::*;
#(
    parameter  mzd_pkg::mzd_cfg_t Cfg        = mzd_pkg::MzdCfgDefault,
    localparam int unsigned       NumCells   = Cfg.num_cells,
    localparam int unsigned       NumEngines = Cfg.num_engines
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic              [NumEngines-1:0] tree_valid_i,
    input mzd_tree_vec_t     [NumEngines-1:0] tree_vec_i,
    input logic              [NumEngines-1:0] tree_ready_o,
    input logic                               commit_valid_i,
    input logic              [     CellW-1:0] commit_cell_i,
    input logic              [    OutAddrW:0] commit_beats_i,
    input logic              [  NumCells-1:0] out_flush_i,
    input mzd_axis_out_req_t                  axis_req_o,
    input mzd_axis_out_rsp_t                  axis_rsp_i,
    input logic                               out_free_valid_o,
    input logic              [     CellW-1:0] out_free_cell_o,
    input logic              [    OutAddrW:0] out_free_beats_o,
    input mzd_dcredit_req_t                   dcredit_req_i,
    input mzd_dcredit_rsp_t                   dcredit_rsp_o,
    input logic                               dcredit_load_valid_i,
    input logic              [     CellW-1:0] dcredit_load_cell_i,
    input logic              [  DcreditW-1:0] dcredit_load_value_i
);

  localparam int unsigned IndexByte = 4;
  localparam int unsigned FormatByte = 5;
  localparam int unsigned TagByte = 6;

  // ===========================================================================
  // Record tracking per cell
  // ===========================================================================

  logic                                  out_fire;
  logic [      CellW-1:0]                out_cell;
  logic [   NumCells-1:0][          1:0] beat_q;
  logic [   NumCells-1:0][          1:0] length_q;
  logic [IndexW+TagW-1:0]                expect_q    [NumCells] [int];
  int                                    read_off_q  [NumCells];
  int                                    ring_size_q [NumCells];
  logic [   NumCells-1:0][OutAddrW+16:0] owed_q;
  logic [            1:0]                head_length;
  logic [     IndexW-1:0]                head_index;
  logic [       TagW-1:0]                head_tag;

  assign out_fire = axis_req_o.tvalid && axis_rsp_i.tready;
  assign out_cell = CellW'(axis_req_o.tdest);
  assign head_length = 2'(mzd_rec_beats(
      axis_req_o.tdata[8*FormatByte+2+:NtW], axis_req_o.tdata[8*FormatByte+:BitsAxisW]
  ));
  assign head_index = axis_req_o.tdata[8*IndexByte+:IndexW];
  assign head_tag = axis_req_o.tdata[8*TagByte+:TagW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q   <= '0;
      length_q <= '0;
      owed_q   <= '0;
      for (int c = 0; c < NumCells; c++) begin
        expect_q[c].delete();
        read_off_q[c]  <= 0;
        ring_size_q[c] <= 1;
      end
    end else begin
      // records are expected at the ring offset their vector carries
      for (int e = 0; e < NumEngines; e++) begin
        if (tree_valid_i[e] && tree_ready_o[e] && int'(tree_vec_i[e].info.cell_id) < NumCells) begin
          expect_q[tree_vec_i[e].info.cell_id][int'(tree_vec_i[e].info.out_offset)] = {
            tree_vec_i[e].info.tag, tree_vec_i[e].info.index
          };
          ring_size_q[tree_vec_i[e].info.cell_id] <= int'(tree_vec_i[e].info.out_size);
        end
      end

      for (int c = 0; c < NumCells; c++) begin
        logic [OutAddrW+16:0] owed;
        owed = owed_q[c];
        if (commit_valid_i && commit_cell_i == CellW'(c)) begin
          owed = owed + (OutAddrW + 17)'(commit_beats_i);
        end
        if (out_flush_i[c]) begin
          owed = '0;
          beat_q[c] <= '0;
          read_off_q[c] <= 0;
          expect_q[c].delete();
        end else if (out_fire && out_cell == CellW'(c)) begin
          owed = owed - 1'b1;
          if (beat_q[c] == '0) begin
            length_q[c] <= head_length;
            expect_q[c].delete(read_off_q[c]);
            read_off_q[c] <= (read_off_q[c] + int'(head_length)) % ring_size_q[c];
          end
          beat_q[c] <= axis_req_o.tlast ? '0 : beat_q[c] + 1'b1;
        end
        owed_q[c] <= owed;
      end
    end
  end

  // ===========================================================================
  // Downstream credits as the sink counts them
  // ===========================================================================

  // The count is taken when a record's first beat leaves and is not
  // saturated, so a count above the block's own only makes the check weaker.
  longint avail_q[NumCells];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCells; c++) begin
        avail_q[c] <= 0;
      end
    end else begin
      for (int c = 0; c < NumCells; c++) begin
        longint avail;
        avail = avail_q[c];
        if (dcredit_load_valid_i && dcredit_load_cell_i == CellW'(c)) begin
          avail = longint'(dcredit_load_value_i);
        end
        if (dcredit_req_i.valid && dcredit_rsp_o.ready && dcredit_req_i.cell_id == DestW'(c)) begin
          avail = avail + longint'(dcredit_req_i.beats);
        end
        if (out_fire && out_cell == CellW'(c) && beat_q[c] == '0) begin
          avail = avail - longint'(head_length);
        end
        avail_q[c] <= avail;
      end
    end
  end

  // the first beat of a record is the record stored at the cell's read offset
  logic head_follows;
  logic last_at_end;

  always_comb begin
    head_follows = 1'b1;
    last_at_end  = 1'b1;
    if (int'(out_cell) < NumCells) begin
      if (beat_q[out_cell] == '0) begin
        head_follows = expect_q[out_cell].exists(read_off_q[out_cell]) &&
            expect_q[out_cell][read_off_q[out_cell]] == {head_tag, head_index};
      end
      last_at_end = axis_req_o.tlast == (beat_q[out_cell] == (beat_q[out_cell] == '0
          ? head_length - 1'b1 : length_q[out_cell] - 1'b1));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  a_out_cell :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_fire |-> int'(out_cell) < NumCells);

  a_record_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_fire |-> head_follows);

  a_record_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_fire |-> last_at_end);

  a_record_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire && int'(out_cell) < NumCells && beat_q[out_cell] == '0
      |-> avail_q[out_cell] >= longint'(head_length));

  // freed beats are those of the cell's record that ended in the cycle before
  a_free_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_free_valid_o |-> int'(out_free_cell_o) < NumCells
      && out_free_beats_o == (OutAddrW + 1)'(length_q[out_free_cell_o]));

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    a_sent_committed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_fire && out_cell == CellW'(c) |-> owed_q[c] != '0);

    a_flush_between_records :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_flush_i[c] |-> beat_q[c] == '0);
  end

endmodule

bind mzd_llr mzd_llr_sva #(
    .Cfg(Cfg)
) u_llr_sva (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .tree_valid_i        (tree_valid_i),
    .tree_vec_i          (tree_vec_i),
    .tree_ready_o        (tree_ready_o),
    .commit_valid_i      (commit_valid_i),
    .commit_cell_i       (commit_cell_i),
    .commit_beats_i      (commit_beats_i),
    .out_flush_i         (out_flush_i),
    .axis_req_o          (axis_req_o),
    .axis_rsp_i          (axis_rsp_i),
    .out_free_valid_o    (out_free_valid_o),
    .out_free_cell_o     (out_free_cell_o),
    .out_free_beats_o    (out_free_beats_o),
    .dcredit_req_i       (dcredit_req_i),
    .dcredit_rsp_o       (dcredit_rsp_o),
    .dcredit_load_valid_i(dcredit_load_valid_i),
    .dcredit_load_cell_i (dcredit_load_cell_i),
    .dcredit_load_value_i(dcredit_load_value_i)
);
