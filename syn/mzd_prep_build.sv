// =============================================================================
// mzd_prep_build.sv : mzd_prep with integer build parameters
// =============================================================================

module mzd_prep_build
  import mzd_pkg::*;
#(
    parameter int unsigned NumCells = 8
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic           [   NumCells-1:0]                hdr_avail_i,
    input  logic           [   NumCells-1:0]                slot_free_i,
    input  logic           [   NumCells-1:0][PrepWantW-1:0] want_i,
    output logic                                            slot_take_valid_o,
    output logic           [      CellW-1:0]                slot_take_cell_o,
    output logic                                            slot_count_valid_o,
    output logic           [      CellW-1:0]                slot_count_cell_o,
    output logic           [   TileVecW-1:0]                slot_count_o,
    output logic                                            hdr_req_valid_o,
    output logic           [      CellW-1:0]                hdr_req_cell_o,
    input  logic                                            hdr_req_ready_i,
    input  logic                                            hdr_beat_valid_i,
    input  logic           [    InBeatW-1:0]                hdr_beat_data_i,
    input  logic                                            hdr_beat_last_i,
    input  logic           [    InAddrW-1:0]                hdr_vec_offset_i,
    output logic                                            hdr_beat_ready_o,
    output logic                                            ctx_wr_valid_o,
    output logic           [      CellW-1:0]                ctx_wr_cell_o,
    output logic           [CtxWordIdxW-1:0]                ctx_wr_word_o,
    output logic           [   CtxWordW-1:0]                ctx_wr_data_o,
    input  logic                                            ctx_wr_ready_i,
    output logic                                            ctx_done_valid_o,
    output logic           [      CellW-1:0]                ctx_done_cell_o,
    output mzd_tile_meta_t                                  ctx_done_meta_o,
    output logic           [   NumCells-1:0]                busy_o
);

  localparam mzd_cfg_t Cfg = '{
      num_cells: NumCells,
      nr_max: MzdCfgDefault.nr_max,
      k_max: MzdCfgDefault.k_max,
      num_engines: MzdCfgDefault.num_engines
  };

  mzd_prep #(
      .Cfg(Cfg)
  ) u_prep (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .hdr_avail_i       (hdr_avail_i),
      .slot_free_i       (slot_free_i),
      .want_i            (want_i),
      .slot_take_valid_o (slot_take_valid_o),
      .slot_take_cell_o  (slot_take_cell_o),
      .slot_count_valid_o(slot_count_valid_o),
      .slot_count_cell_o (slot_count_cell_o),
      .slot_count_o      (slot_count_o),
      .hdr_req_valid_o   (hdr_req_valid_o),
      .hdr_req_cell_o    (hdr_req_cell_o),
      .hdr_req_ready_i   (hdr_req_ready_i),
      .hdr_beat_valid_i  (hdr_beat_valid_i),
      .hdr_beat_data_i   (hdr_beat_data_i),
      .hdr_beat_last_i   (hdr_beat_last_i),
      .hdr_vec_offset_i  (hdr_vec_offset_i),
      .hdr_beat_ready_o  (hdr_beat_ready_o),
      .ctx_wr_valid_o    (ctx_wr_valid_o),
      .ctx_wr_cell_o     (ctx_wr_cell_o),
      .ctx_wr_word_o     (ctx_wr_word_o),
      .ctx_wr_data_o     (ctx_wr_data_o),
      .ctx_wr_ready_i    (ctx_wr_ready_i),
      .ctx_done_valid_o  (ctx_done_valid_o),
      .ctx_done_cell_o   (ctx_done_cell_o),
      .ctx_done_meta_o   (ctx_done_meta_o),
      .busy_o            (busy_o)
  );

endmodule
