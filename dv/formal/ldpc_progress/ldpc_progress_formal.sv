// =============================================================================
// ldpc_progress_formal.sv : block length bound of mzd_ldpc_core
// =============================================================================

module ldpc_progress_formal
  import mzd_ldpc_pkg::*;
#(
    parameter int unsigned Bound = 72
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        start_i,
    input mzd_ldpc_desc_t              desc_i,
    input logic           [4*AppW-1:0] app_rd_data_i
);

  localparam mzd_ldpc_cfg_t Cfg = '{zmax: 4};
  localparam int unsigned ZMax = Cfg.zmax;
  localparam int unsigned AgeW = 8;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic busy;
  logic done;

  mzd_ldpc_core #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .desc_i       (desc_i),
      .busy_o       (busy),
      .done_o       (done),
      .iterations_o (),
      .parity_o     (),
      .app_rd_en_o  (),
      .app_rd_addr_o(),
      .app_rd_data_i(app_rd_data_i),
      .app_wr_en_o  (),
      .app_wr_addr_o(),
      .app_wr_data_o()
  );

  // ===========================================================================
  // Reset and input assumptions
  // ===========================================================================

  logic live;

  formal_live u_live (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .live_o(live)
  );

  // the smallest graph: base graph 2, four layers, one iteration
  always_comb begin
    if (live && start_i) begin
      assume (!busy);
      assume (desc_i.bg2);
      assume (desc_i.layers == LayerW'(LayersFloor));
      assume (desc_i.iterations == IterW'(1));
      assume (desc_i.z >= ZW'(2) && desc_i.z <= ZW'(ZMax));
    end
  end

  // ===========================================================================
  // Block age
  // ===========================================================================

  logic [AgeW-1:0] age_q;
  logic            busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q  <= '0;
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy;
      if (start_i && !busy) begin
        age_q <= '0;
      end else if (busy && age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (live) begin
      // every block ends within Bound cycles of its start, with a done pulse
      if (busy) assert (age_q < AgeW'(Bound));
      if (busy_q && !busy) assert (done);
      if (done) assert (busy_q && !busy);
    end
  end

endmodule
