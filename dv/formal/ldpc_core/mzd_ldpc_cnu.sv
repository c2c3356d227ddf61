// =============================================================================
// mzd_ldpc_cnu.sv : proof model of one check node lane
// =============================================================================

// Every output is left undriven, so the proof scripts turn it into a free
// input. Q words, parity, APP words and records then take any value.
module mzd_ldpc_cnu
  import mzd_ldpc_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic          [   OffsetW-1:0] offset_i,
    input  logic                           old_load_i,
    input  mzd_ldpc_rec_t                  old_rec_i,
    input  logic                           rd_valid_i,
    input  logic                           rd_first_i,
    input  logic                           rd_last_i,
    input  logic                           rd_iter0_i,
    input  logic          [      DegW-1:0] rd_pos_i,
    input  logic          [FinalSlots-1:0] rd_slot_i,
    input  logic signed   [      AppW-1:0] app_i,
    input  logic          [FinalSlots-1:0] wr_slot_i,
    input  logic          [      DegW-1:0] wr_pos_i,
    input  logic signed   [      AppW-1:0] q_i,
    input  logic                           hard_read_i,
    input  logic          [FinalSlots-1:0] store_slot_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic signed   [      AppW-1:0] q_o,
    output logic                           parity_o,
    output logic signed   [      AppW-1:0] app_o,
    output logic                           changed_o,
    output mzd_ldpc_rec_t                  store_rec_o
);

endmodule
