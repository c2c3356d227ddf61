// =============================================================================
// mzd_ldpc_banks.sv : two APP and CH banks with one owner per bank state
// =============================================================================

module mzd_ldpc_banks
  import mzd_ldpc_pkg::*;
#(
    parameter  mzd_ldpc_cfg_t Cfg      = LdpcCfgDefault,
    localparam int unsigned   ZMax     = Cfg.zmax,
    localparam int unsigned   ChWordW  = ZMax * LlrW,
    localparam int unsigned   AppWordW = ZMax * AppW,
    localparam int unsigned   Banks    = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // rate recovery: a bank is taken when the next one in turn is free
    input  logic                fill_start_i,
    output logic                fill_ready_o,
    input  logic                fill_done_i,
    input  logic [ ChWords-1:0] fill_written_i,
    input  logic                fill_ch_req_i,
    input  logic                fill_ch_we_i,
    input  logic [ ChAddrW-1:0] fill_ch_addr_i,
    input  logic [ ChWordW-1:0] fill_ch_wdata_i,
    output logic [ ChWordW-1:0] fill_ch_rdata_o,
    input  logic                fill_app_wr_en_i,
    input  logic [    ColW-1:0] fill_app_wr_addr_i,
    input  logic [AppWordW-1:0] fill_app_wr_data_i,

    // core: the oldest filled bank
    output logic                decode_ready_o,
    input  logic                decode_start_i,
    input  logic                decode_done_i,
    input  logic                core_rd_en_i,
    input  logic [    ColW-1:0] core_rd_addr_i,
    output logic [AppWordW-1:0] core_rd_data_o,
    input  logic                core_wr_en_i,
    input  logic [    ColW-1:0] core_wr_addr_i,
    input  logic [AppWordW-1:0] core_wr_data_i,

    // output: the oldest decoded bank
    output logic                drain_ready_o,
    input  logic                drain_start_i,
    input  logic                drain_done_i,
    output logic [ ChWords-1:0] drain_written_o,
    input  logic                drain_app_rd_en_i,
    input  logic [    ColW-1:0] drain_app_rd_addr_i,
    output logic [AppWordW-1:0] drain_app_rd_data_o,
    input  logic                drain_ch_req_i,
    input  logic [ ChAddrW-1:0] drain_ch_addr_i,
    output logic [ ChWordW-1:0] drain_ch_rdata_o,

    // the bank of each stage, for the records kept beside the banks
    output logic fill_bank_o,
    output logic decode_bank_o,
    output logic drain_bank_o
);

  typedef enum logic [2:0] {
    BankFree,
    BankFill,
    BankReady,
    BankDecode,
    BankDone,
    BankDrain
  } bank_state_e;

  bank_state_e                state_q      [Banks];
  logic        [ ChWords-1:0] written_q    [Banks];
  logic                       fill_ptr_q;
  logic                       decode_ptr_q;
  logic                       drain_ptr_q;
  logic        [AppWordW-1:0] app_rdata    [Banks];
  logic        [ ChWordW-1:0] ch_rdata     [Banks];

  // ===========================================================================
  // Ownership: each pointer takes the banks in turn, so blocks keep their order
  // ===========================================================================
  assign fill_ready_o   = (state_q[fill_ptr_q] == BankFree);
  assign decode_ready_o = (state_q[decode_ptr_q] == BankReady);
  assign drain_ready_o  = (state_q[drain_ptr_q] == BankDone);

  for (genvar bank = 0; bank < Banks; bank++) begin : g_state
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[bank] <= BankFree;
      end else begin
        unique case (state_q[bank])
          BankFree:   if (fill_start_i && fill_ptr_q == bank) state_q[bank] <= BankFill;
          BankFill:   if (fill_done_i && fill_ptr_q == bank) state_q[bank] <= BankReady;
          BankReady:  if (decode_start_i && decode_ptr_q == bank) state_q[bank] <= BankDecode;
          BankDecode: if (decode_done_i && decode_ptr_q == bank) state_q[bank] <= BankDone;
          BankDone:   if (drain_start_i && drain_ptr_q == bank) state_q[bank] <= BankDrain;
          BankDrain:  if (drain_done_i && drain_ptr_q == bank) state_q[bank] <= BankFree;
          default:    state_q[bank] <= BankFree;
        endcase
      end
    end

    always_ff @(posedge clk_i) begin
      if (fill_done_i && fill_ptr_q == bank) written_q[bank] <= fill_written_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_ptr_q   <= 1'b0;
      decode_ptr_q <= 1'b0;
      drain_ptr_q  <= 1'b0;
    end else begin
      if (fill_done_i) fill_ptr_q <= !fill_ptr_q;
      if (decode_done_i) decode_ptr_q <= !decode_ptr_q;
      if (drain_done_i) drain_ptr_q <= !drain_ptr_q;
    end
  end

  // ===========================================================================
  // Memories, each port given to the owner of its bank
  // ===========================================================================
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic filling;
    logic decoding;
    logic draining;

    assign filling  = (state_q[bank] == BankFill);
    assign decoding = (state_q[bank] == BankDecode);
    assign draining = (state_q[bank] == BankDrain);

    mzd_ram_1r1w #(
        .Depth(Bg1Cols),
        .Width(AppWordW)
    ) u_app (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  ((decoding && core_rd_en_i) || (draining && drain_app_rd_en_i)),
        .rd_addr_i(decoding ? core_rd_addr_i : drain_app_rd_addr_i),
        .rd_data_o(app_rdata[bank]),
        .wr_en_i  ((filling && fill_app_wr_en_i) || (decoding && core_wr_en_i)),
        .wr_addr_i(filling ? fill_app_wr_addr_i : core_wr_addr_i),
        .wr_data_i(filling ? fill_app_wr_data_i : core_wr_data_i)
    );

    mzd_ram_sp #(
        .Depth(ChWords),
        .Width(ChWordW)
    ) u_ch (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  ((filling && fill_ch_req_i) || (draining && drain_ch_req_i)),
        .we_i   (filling && fill_ch_we_i),
        .addr_i (filling ? fill_ch_addr_i : drain_ch_addr_i),
        .wdata_i(fill_ch_wdata_i),
        .rdata_o(ch_rdata[bank])
    );
  end

  assign fill_ch_rdata_o     = ch_rdata[fill_ptr_q];
  assign core_rd_data_o      = app_rdata[decode_ptr_q];
  assign drain_app_rd_data_o = app_rdata[drain_ptr_q];
  assign drain_ch_rdata_o    = ch_rdata[drain_ptr_q];
  assign drain_written_o     = written_q[drain_ptr_q];
  assign fill_bank_o         = fill_ptr_q;
  assign decode_bank_o       = decode_ptr_q;
  assign drain_bank_o        = drain_ptr_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_fill_takes_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_start_i |-> fill_ready_o);

  a_decode_takes_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decode_start_i |-> decode_ready_o);

  a_drain_takes_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_start_i |-> drain_ready_o);

  a_fill_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_ch_req_i || fill_app_wr_en_i || fill_done_i |-> state_q[fill_ptr_q] == BankFill);

  a_core_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_rd_en_i || core_wr_en_i || decode_done_i |-> state_q[decode_ptr_q] == BankDecode);

  a_drain_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_app_rd_en_i || drain_ch_req_i || drain_done_i |-> state_q[drain_ptr_q] == BankDrain);
`endif

endmodule
