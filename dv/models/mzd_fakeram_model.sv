// =============================================================================
// mzd_fakeram_model.sv : behaviour shared by the fakeram macro models
// =============================================================================

module mzd_fakeram_model #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 256,
    parameter int unsigned AddrW = $clog2(Depth)
) (
    output logic [Width-1:0] rd_out,
    input  logic [AddrW-1:0] addr_in,
    input  logic             we_in,
    input  logic [Width-1:0] wd_in,
    input  logic             clk,
    input  logic             ce_in
);

  // clock to rd_out of the Liberty views (0.218 ns)
  localparam realtime ReadDelay = 0.218ns;

  logic [Width-1:0] mem[Depth];

  // Reads and writes
  // rd_out holds on write and idle cycles, as in the behavioral model of
  // mzd_ram_sp. An unknown ce_in, or an unknown address or write enable while
  // ce_in is high, fills the whole array with X, because the macro makes no
  // promise about its contents then. Each signal is tested on its own,
  // because Icarus 13 returns 1 from $isunknown of a concatenation.
  always @(posedge clk) begin
    if (ce_in !== 1'b0 && (ce_in !== 1'b1 || $isunknown(we_in) || $isunknown(addr_in))) begin
      for (int unsigned row = 0; row < Depth; row++) begin
        mem[row] <= 'x;
      end
      rd_out <= #(ReadDelay) 'x;
    end else if (ce_in === 1'b1) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= #(ReadDelay) mem[addr_in];
      end
    end
  end

endmodule
