// =============================================================================
// mzd_ram_sp.sv : single-port RAM wrapper, one-cycle read latency
// =============================================================================

module mzd_ram_sp #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 256,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

`ifdef MZD_ASAP7_MACROS
  // ---------------------------------------------------------------------------
  // ASAP7 macros
  // ---------------------------------------------------------------------------
  // The 256-word shapes map one to one. Shallower arrays are tiled across the
  // width from the 64-word or 128-word macro, and the top bits of the last
  // tile are tied off.
  if (Depth == 256 && Width == 256) begin : g_macro_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (Depth == 256 && Width == 128) begin : g_macro_256x128
    fakeram_256x128 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (Depth <= 64) begin : g_tiles_64x256
    localparam int unsigned TileW = 256;
    localparam int unsigned Tiles = (Width + TileW - 1) / TileW;

    logic [Tiles*TileW-1:0] wide_wdata;
    logic [Tiles*TileW-1:0] wide_rdata;

    assign wide_wdata = (Tiles * TileW)'(wdata_i);
    assign rdata_o    = wide_rdata[Width-1:0];

    for (genvar t = 0; t < Tiles; t++) begin : g_tile
      fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(6'(addr_i)),
          .wd_in  (wide_wdata[t*TileW+:TileW]),
          .rd_out (wide_rdata[t*TileW+:TileW])
      );
    end
  end else if (Depth <= 128) begin : g_tiles_128x64
    localparam int unsigned TileW = 64;
    localparam int unsigned Tiles = (Width + TileW - 1) / TileW;

    logic [Tiles*TileW-1:0] wide_wdata;
    logic [Tiles*TileW-1:0] wide_rdata;

    assign wide_wdata = (Tiles * TileW)'(wdata_i);
    assign rdata_o    = wide_rdata[Width-1:0];

    for (genvar t = 0; t < Tiles; t++) begin : g_tile
      fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(7'(addr_i)),
          .wd_in  (wide_wdata[t*TileW+:TileW]),
          .rd_out (wide_rdata[t*TileW+:TileW])
      );
    end
  end else begin : g_no_macro
    $error("mzd_ram_sp: no ASAP7 macro for this shape");
  end
`else
  // ---------------------------------------------------------------------------
  // Behavioral model
  // ---------------------------------------------------------------------------
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;
`endif

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_addr_known :
  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}));

  // The enable is checked on its own, because the macro model fills its
  // whole array with X on an unknown enable.
  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_i));
`endif

endmodule
