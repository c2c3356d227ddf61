// =============================================================================
// mzd_ram_1r1w.sv : proof model of the one-read one-write RAM
// =============================================================================

// Only one address, chosen freely at reset, keeps its data. A read of any
// other address returns an unconstrained word.
module mzd_ram_1r1w #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    // verilator lint_off UNUSEDSIGNAL
    input  logic             rst_ni,
    // verilator lint_on UNUSEDSIGNAL
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i
);

  logic [AddrW-1:0] tracked_addr_q;
  logic [Width-1:0] tracked_data_q;
  logic [Width-1:0] rdata_q;

  // left undriven on purpose, the proof scripts turn it into a free input
  logic [Width-1:0] free_word;

  // tracked address never changes and has no reset
  always_ff @(posedge clk_i) begin
    tracked_addr_q <= tracked_addr_q;
  end

  // a read of the address written in the same cycle returns the old word
  always_ff @(posedge clk_i) begin
    if (wr_en_i && wr_addr_i == tracked_addr_q) begin
      tracked_data_q <= wr_data_i;
    end
    if (rd_en_i) begin
      rdata_q <= (rd_addr_i == tracked_addr_q) ? tracked_data_q : free_word;
    end
  end

  assign rd_data_o = rdata_q;

endmodule
