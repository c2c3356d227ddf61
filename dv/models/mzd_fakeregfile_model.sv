// =============================================================================
// mzd_fakeregfile_model.sv : behaviour shared by the register file models
// =============================================================================

module mzd_fakeregfile_model #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    parameter int unsigned AddrW = $clog2(Depth)
) (
    output logic [Width-1:0] rdata_out,
    input  logic [AddrW-1:0] raddr_in,
    input  logic             ren_in,
    input  logic [Width-1:0] wdata_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic             wen_in,
    input  logic [Width-1:0] wmask_in,
    input  logic             rclk,
    input  logic             wclk
);

  // clock to rdata_out of the Liberty views (0.218 ns)
  localparam realtime ReadDelay = 0.218ns;

  logic    [Width-1:0] mem        [Depth];
  logic    [AddrW-1:0] read_addr;
  logic    [AddrW-1:0] write_addr;
  realtime             read_time;
  realtime             write_time;

  initial begin
    read_time  = -1.0;
    write_time = -1.0;
  end

  // Unknown controls
  // An unknown enable, or an unknown address while its enable is high, fills
  // the whole array and the read data with X, because the macro makes no
  // promise about its contents then. Each signal is tested on its own,
  // because Icarus 13 returns 1 from $isunknown of a concatenation.
  task automatic corrupt();
    for (int unsigned row = 0; row < Depth; row++) begin
      mem[row] <= 'x;
    end
    rdata_out <= #(ReadDelay) 'x;
  endtask

  // Write port
  // A word read and written on the same edge reads X, whichever clock
  // process runs first, because the Liberty views give no value for it.
  always @(posedge wclk) begin
    if (wen_in !== 1'b0 && (wen_in !== 1'b1 || $isunknown(waddr_in))) begin
      corrupt();
    end else if (wen_in === 1'b1) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
      write_time = $realtime;
      write_addr = waddr_in;
      if (read_time == $realtime && read_addr == waddr_in) begin
        rdata_out <= #(ReadDelay) 'x;
      end
    end
  end

  // Read port
  // rdata_out holds while ren_in is low, as in the behavioral model of
  // mzd_ram_1r1w.
  always @(posedge rclk) begin
    if (ren_in !== 1'b0 && (ren_in !== 1'b1 || $isunknown(raddr_in))) begin
      corrupt();
    end else if (ren_in === 1'b1) begin
      read_time = $realtime;
      read_addr = raddr_in;
      if (write_time == $realtime && write_addr == raddr_in) begin
        rdata_out <= #(ReadDelay) 'x;
      end else begin
        rdata_out <= #(ReadDelay) mem[raddr_in];
      end
    end
  end

endmodule
