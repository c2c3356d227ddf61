// =============================================================================
// mzd_ram_1r1w.sv : one-read one-write RAM wrapper, one-cycle read
// =============================================================================

module mzd_ram_1r1w #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i
);

`ifdef MZD_ASAP7_MACROS
  // ---------------------------------------------------------------------------
  // ASAP7 register files, tiled across the width
  // ---------------------------------------------------------------------------
  // The shallowest shape that holds the depth is taken, 32 x 46 below 33
  // words because it costs less area per bit than 64 x 64.
  localparam int unsigned TileW = (Depth <= 32) ? 46 : 64;
  localparam int unsigned Tiles = (Width + TileW - 1) / TileW;
  localparam int unsigned TileDepth = (Depth <= 32) ? 32 : ((Depth <= 64) ? 64 : 128);
  localparam int unsigned TileAddrW = $clog2(TileDepth);

  logic [Tiles*TileW-1:0] wide_wdata;
  logic [Tiles*TileW-1:0] wide_rdata;
  logic [  TileAddrW-1:0] tile_raddr;
  logic [  TileAddrW-1:0] tile_waddr;

  assign wide_wdata = (Tiles * TileW)'(wr_data_i);
  assign tile_raddr = TileAddrW'(rd_addr_i);
  assign tile_waddr = TileAddrW'(wr_addr_i);
  assign rd_data_o  = wide_rdata[Width-1:0];

  for (genvar t = 0; t < Tiles; t++) begin : g_tile
    if (TileDepth == 32) begin : g_32
      fakeregfile_32x46 u_macro (
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (tile_raddr),
          .rdata_out(wide_rdata[t*TileW+:TileW]),
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (tile_waddr),
          .wdata_in (wide_wdata[t*TileW+:TileW]),
          .wmask_in ({TileW{1'b1}})
      );
    end else if (TileDepth == 64) begin : g_64
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (tile_raddr),
          .rdata_out(wide_rdata[t*TileW+:TileW]),
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (tile_waddr),
          .wdata_in (wide_wdata[t*TileW+:TileW]),
          .wmask_in ({TileW{1'b1}})
      );
    end else begin : g_128
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (tile_raddr),
          .rdata_out(wide_rdata[t*TileW+:TileW]),
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (tile_waddr),
          .wdata_in (wide_wdata[t*TileW+:TileW]),
          .wmask_in ({TileW{1'b1}})
      );
    end
  end

  if (Depth > 128) begin : g_no_macro
    $error("mzd_ram_1r1w: no ASAP7 register file this deep");
  end
`else
  // ---------------------------------------------------------------------------
  // Behavioral model
  // ---------------------------------------------------------------------------
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rdata_q <= mem_q[rd_addr_i];
    end
  end

  assign rd_data_o = rdata_q;
`endif

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_enables_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({rd_en_i, wr_en_i}));

  a_read_addr_known :
  assert property (@(posedge clk_i) rd_en_i |-> !$isunknown(rd_addr_i));

  a_write_addr_known :
  assert property (@(posedge clk_i) wr_en_i |-> !$isunknown(wr_addr_i));

  a_addr_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rd_en_i |-> 32'(rd_addr_i) < Depth) and (wr_en_i |-> 32'(wr_addr_i) < Depth));

  // The register files give no defined value for a read of the word written
  // in the same cycle, so the users never do it.
  a_no_read_during_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_en_i && wr_en_i |-> rd_addr_i != wr_addr_i);
`endif

endmodule
