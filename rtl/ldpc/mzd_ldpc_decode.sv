// =============================================================================
// mzd_ldpc_decode.sv : rate recovery, two banks, core and output in order
// =============================================================================

module mzd_ldpc_decode
  import mzd_ldpc_pkg::*;
#(
    parameter  mzd_ldpc_cfg_t Cfg            = LdpcCfgDefault,
    parameter  type           axis_out_req_t = mzd_ldpc_axis_out_req_t,
    parameter  type           axis_out_rsp_t = mzd_ldpc_axis_out_rsp_t,
    localparam int unsigned   ZMax           = Cfg.zmax,
    localparam int unsigned   ChWordW        = ZMax * LlrW,
    localparam int unsigned   AppWordW       = ZMax * AppW
) (
    input logic clk_i,
    input logic rst_ni,

    // a job per packet: a checked descriptor and the block's LLR beats, or
    // a descriptor error; a length error arrives while the block fills
    input  logic                       job_valid_i,
    input  mzd_ldpc_desc_t             job_desc_i,
    input  logic                       job_desc_error_i,
    output logic                       job_ready_o,
    input  logic                       beat_valid_i,
    input  logic           [BeatW-1:0] beat_data_i,
    output logic                       beat_ready_o,
    input  logic                       length_error_i,

    // output stream
    output axis_out_req_t             axis_req_o,
    input  axis_out_rsp_t             axis_rsp_i,
    output logic                      status_valid_o,
    output logic                      status_error_o,
    output logic                      status_failed_o,
    output logic          [IterW-1:0] status_iterations_o
);

  localparam int unsigned Banks = 2;

  mzd_ldpc_desc_t                desc_q             [Banks];
  logic           [   IterW-1:0] iterations_q       [Banks];
  logic                          parity_q           [Banks];
  logic                          desc_error_q       [Banks];
  logic                          length_error_q     [Banks];
  logic                          fill_bank;
  logic                          decode_bank;
  logic                          drain_bank;
  logic                          skip_fill_q;
  logic                          skip_core_q;
  logic                          bank_error;
  logic                          fill_done;
  logic                          decode_done;

  // rate recovery
  logic                          fill_start;
  logic                          fill_ready;
  logic                          ratedm_busy;
  logic                          ratedm_done;
  logic           [ ChWords-1:0] ratedm_written;
  logic                          ratedm_ch_req;
  logic                          ratedm_ch_we;
  logic           [ ChAddrW-1:0] ratedm_ch_addr;
  logic           [ ChWordW-1:0] ratedm_ch_wdata;
  logic           [ ChWordW-1:0] ratedm_ch_rdata;
  logic                          ratedm_app_wr_en;
  logic           [    ColW-1:0] ratedm_app_wr_addr;
  logic           [AppWordW-1:0] ratedm_app_wr_data;

  // core
  logic                          decode_ready;
  logic                          decode_start;
  logic                          core_busy;
  logic                          core_done;
  logic           [   IterW-1:0] core_iterations;
  logic                          core_parity;
  logic                          core_rd_en;
  logic           [    ColW-1:0] core_rd_addr;
  logic           [AppWordW-1:0] core_rd_data;
  logic                          core_wr_en;
  logic           [    ColW-1:0] core_wr_addr;
  logic           [AppWordW-1:0] core_wr_data;

  // output
  logic                          drain_ready;
  logic                          drain_start;
  logic                          egress_busy;
  logic                          egress_done;
  logic           [ ChWords-1:0] drain_written;
  logic                          egress_app_rd_en;
  logic           [    ColW-1:0] egress_app_rd_addr;
  logic           [AppWordW-1:0] egress_app_rd_data;
  logic                          egress_ch_req;
  logic           [ ChAddrW-1:0] egress_ch_addr;
  logic           [ ChWordW-1:0] egress_ch_rdata;

  // ===========================================================================
  // Sequencing: every stage takes the banks in turn
  // ===========================================================================
  // A job with an error passes through its bank without rate recovery or
  // decoding, so its status keeps its place among the blocks.
  assign fill_start   = job_valid_i && fill_ready && !ratedm_busy && !skip_fill_q;
  assign job_ready_o  = fill_start;
  assign bank_error   = desc_error_q[decode_bank] || length_error_q[decode_bank];
  assign decode_start = decode_ready && !core_busy && !skip_core_q;
  assign drain_start  = drain_ready && !egress_busy;
  assign fill_done    = ratedm_done || skip_fill_q;
  assign decode_done  = core_done || skip_core_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_fill_q <= 1'b0;
      skip_core_q <= 1'b0;
    end else begin
      skip_fill_q <= fill_start && job_desc_error_i;
      skip_core_q <= decode_start && bank_error;
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    always_ff @(posedge clk_i) begin
      if (fill_start && fill_bank == bank) begin
        desc_q[bank]         <= job_desc_i;
        desc_error_q[bank]   <= job_desc_error_i;
        length_error_q[bank] <= 1'b0;
      end else if (length_error_i && fill_bank == bank) begin
        // the block of a length error still fills its bank
        length_error_q[bank] <= 1'b1;
      end
      if (decode_done && decode_bank == bank) begin
        iterations_q[bank] <= skip_core_q ? '0 : core_iterations;
        parity_q[bank]     <= !skip_core_q && core_parity;
      end
    end
  end

  // ===========================================================================
  // Units
  // ===========================================================================
  mzd_ldpc_ratedm #(
      .Cfg(Cfg)
  ) u_ratedm (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (fill_start && !job_desc_error_i),
      .desc_i       (job_desc_i),
      .busy_o       (ratedm_busy),
      .done_o       (ratedm_done),
      .ch_written_o (ratedm_written),
      .beat_valid_i (beat_valid_i),
      .beat_data_i  (beat_data_i),
      .beat_ready_o (beat_ready_o),
      .ch_req_o     (ratedm_ch_req),
      .ch_we_o      (ratedm_ch_we),
      .ch_addr_o    (ratedm_ch_addr),
      .ch_wdata_o   (ratedm_ch_wdata),
      .ch_rdata_i   (ratedm_ch_rdata),
      .app_wr_en_o  (ratedm_app_wr_en),
      .app_wr_addr_o(ratedm_app_wr_addr),
      .app_wr_data_o(ratedm_app_wr_data)
  );

  mzd_ldpc_banks #(
      .Cfg(Cfg)
  ) u_banks (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .fill_start_i       (fill_start),
      .fill_ready_o       (fill_ready),
      .fill_done_i        (fill_done),
      .fill_written_i     (ratedm_written),
      .fill_ch_req_i      (ratedm_ch_req),
      .fill_ch_we_i       (ratedm_ch_we),
      .fill_ch_addr_i     (ratedm_ch_addr),
      .fill_ch_wdata_i    (ratedm_ch_wdata),
      .fill_ch_rdata_o    (ratedm_ch_rdata),
      .fill_app_wr_en_i   (ratedm_app_wr_en),
      .fill_app_wr_addr_i (ratedm_app_wr_addr),
      .fill_app_wr_data_i (ratedm_app_wr_data),
      .decode_ready_o     (decode_ready),
      .decode_start_i     (decode_start),
      .decode_done_i      (decode_done),
      .core_rd_en_i       (core_rd_en),
      .core_rd_addr_i     (core_rd_addr),
      .core_rd_data_o     (core_rd_data),
      .core_wr_en_i       (core_wr_en),
      .core_wr_addr_i     (core_wr_addr),
      .core_wr_data_i     (core_wr_data),
      .drain_ready_o      (drain_ready),
      .drain_start_i      (drain_start),
      .drain_done_i       (egress_done),
      .drain_written_o    (drain_written),
      .drain_app_rd_en_i  (egress_app_rd_en),
      .drain_app_rd_addr_i(egress_app_rd_addr),
      .drain_app_rd_data_o(egress_app_rd_data),
      .drain_ch_req_i     (egress_ch_req),
      .drain_ch_addr_i    (egress_ch_addr),
      .drain_ch_rdata_o   (egress_ch_rdata),
      .fill_bank_o        (fill_bank),
      .decode_bank_o      (decode_bank),
      .drain_bank_o       (drain_bank)
  );

  mzd_ldpc_core #(
      .Cfg(Cfg)
  ) u_core (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (decode_start && !bank_error),
      .desc_i       (desc_q[decode_bank]),
      .busy_o       (core_busy),
      .done_o       (core_done),
      .iterations_o (core_iterations),
      .parity_o     (core_parity),
      .app_rd_en_o  (core_rd_en),
      .app_rd_addr_o(core_rd_addr),
      .app_rd_data_i(core_rd_data),
      .app_wr_en_o  (core_wr_en),
      .app_wr_addr_o(core_wr_addr),
      .app_wr_data_o(core_wr_data)
  );

  mzd_ldpc_egress #(
      .Cfg           (Cfg),
      .axis_out_req_t(axis_out_req_t),
      .axis_out_rsp_t(axis_out_rsp_t)
  ) u_egress (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (drain_start),
      .desc_i             (desc_q[drain_bank]),
      .iterations_i       (iterations_q[drain_bank]),
      .parity_i           (parity_q[drain_bank]),
      .desc_error_i       (desc_error_q[drain_bank]),
      .length_error_i     (length_error_q[drain_bank]),
      .ch_written_i       (drain_written),
      .busy_o             (egress_busy),
      .done_o             (egress_done),
      .status_valid_o     (status_valid_o),
      .status_error_o     (status_error_o),
      .status_failed_o    (status_failed_o),
      .status_iterations_o(status_iterations_o),
      .app_rd_en_o        (egress_app_rd_en),
      .app_rd_addr_o      (egress_app_rd_addr),
      .app_rd_data_i      (egress_app_rd_data),
      .ch_req_o           (egress_ch_req),
      .ch_addr_o          (egress_ch_addr),
      .ch_rdata_i         (egress_ch_rdata),
      .axis_req_o         (axis_req_o),
      .axis_rsp_i         (axis_rsp_i)
  );


  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_length_error_while_filling :
  assert property (@(posedge clk_i) disable iff (!rst_ni) length_error_i |-> ratedm_busy);

  a_no_beats_for_an_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skip_fill_q |-> !beat_ready_o);

  a_beats_only_while_filling :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_ready_o |-> ratedm_busy);

  // the stages follow one another through the banks in the same order
  a_decode_follows_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decode_start |-> !core_busy);

  a_drain_follows_decode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_start |-> !egress_busy);
`endif

endmodule
