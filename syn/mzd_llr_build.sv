// =============================================================================
// mzd_llr_build.sv : mzd_llr with integer build parameters
// =============================================================================

module mzd_llr_build
  import mzd_pkg::*;
#(
    parameter int unsigned NumCells   = 8,
    parameter int unsigned KMax       = 16,
    parameter int unsigned NumEngines = 2
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic              [NumEngines-1:0]                tree_valid_i,
    input  mzd_tree_vec_t     [NumEngines-1:0]                tree_vec_i,
    output logic              [NumEngines-1:0]                tree_ready_o,
    output logic              [NumEngines-1:0]                job_done_o,
    input  logic                                              commit_valid_i,
    input  logic              [     CellW-1:0]                commit_cell_i,
    input  logic              [    OutAddrW:0]                commit_beats_i,
    output logic                                              out_free_valid_o,
    output logic              [     CellW-1:0]                out_free_cell_o,
    output logic              [    OutAddrW:0]                out_free_beats_o,
    output logic              [  NumCells-1:0]                drain_busy_o,
    input  logic              [  NumCells-1:0]                out_flush_i,
    input  logic              [  NumCells-1:0]                cell_enabled_i,
    input  logic              [  NumCells-1:0][ OutAddrW-1:0] ring_base_i,
    input  logic              [  NumCells-1:0][RingSizeW-1:0] ring_size_i,
    output mzd_axis_out_req_t                                 axis_req_o,
    input  mzd_axis_out_rsp_t                                 axis_rsp_i,
    input  mzd_dcredit_req_t                                  dcredit_req_i,
    output mzd_dcredit_rsp_t                                  dcredit_rsp_o,
    input  logic                                              dcredit_load_valid_i,
    input  logic              [     CellW-1:0]                dcredit_load_cell_i,
    input  logic              [  DcreditW-1:0]                dcredit_load_value_i,
    output logic              [  NumCells-1:0][ DcreditW-1:0] dcredit_count_o,
    output logic              [  NumCells-1:0]                ev_pivot_o,
    output logic              [  NumCells-1:0]                ev_perm_o,
    output logic              [  NumCells-1:0]                ev_dcredit_ovf_o,
    output logic              [  NumCells-1:0]                ev_served_o
);

  localparam mzd_cfg_t Cfg = '{
      num_cells: NumCells,
      nr_max: MzdCfgDefault.nr_max,
      k_max: KMax,
      num_engines: NumEngines
  };

  mzd_llr #(
      .Cfg(Cfg)
  ) u_llr (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .tree_valid_i        (tree_valid_i),
      .tree_vec_i          (tree_vec_i),
      .tree_ready_o        (tree_ready_o),
      .job_done_o          (job_done_o),
      .commit_valid_i      (commit_valid_i),
      .commit_cell_i       (commit_cell_i),
      .commit_beats_i      (commit_beats_i),
      .out_free_valid_o    (out_free_valid_o),
      .out_free_cell_o     (out_free_cell_o),
      .out_free_beats_o    (out_free_beats_o),
      .drain_busy_o        (drain_busy_o),
      .out_flush_i         (out_flush_i),
      .cell_enabled_i      (cell_enabled_i),
      .ring_base_i         (ring_base_i),
      .ring_size_i         (ring_size_i),
      .axis_req_o          (axis_req_o),
      .axis_rsp_i          (axis_rsp_i),
      .dcredit_req_i       (dcredit_req_i),
      .dcredit_rsp_o       (dcredit_rsp_o),
      .dcredit_load_valid_i(dcredit_load_valid_i),
      .dcredit_load_cell_i (dcredit_load_cell_i),
      .dcredit_load_value_i(dcredit_load_value_i),
      .dcredit_count_o     (dcredit_count_o),
      .ev_pivot_o          (ev_pivot_o),
      .ev_perm_o           (ev_perm_o),
      .ev_dcredit_ovf_o    (ev_dcredit_ovf_o),
      .ev_served_o         (ev_served_o)
  );

endmodule
