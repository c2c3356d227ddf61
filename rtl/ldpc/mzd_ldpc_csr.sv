// =============================================================================
// mzd_ldpc_csr.sv : LDPC decoder registers, counters and interrupt
// =============================================================================

module mzd_ldpc_csr
  import mzd_ldpc_pkg::*;
#(
    parameter mzd_ldpc_cfg_t Cfg        = LdpcCfgDefault,
    parameter type           axil_req_t = mzd_ldpc_axil_req_t,
    parameter type           axil_rsp_t = mzd_ldpc_axil_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite, protection and address bits 1:0 ignored
    // verilator lint_off UNUSEDSIGNAL
    input  axil_req_t axil_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output axil_rsp_t axil_rsp_o,

    // settings
    output logic               enable_o,
    output logic [OffsetW-1:0] offset_o,
    output logic [  IterW-1:0] iteration_cap_o,

    // one event per status beat sent
    input logic             status_valid_i,
    input logic             status_error_i,
    input logic             status_failed_i,
    input logic [IterW-1:0] status_iterations_i,
    input logic             desc_error_i,
    input logic             length_error_i,

    output logic irq_o
);

  localparam int unsigned CountW = 32;
  localparam int unsigned StrbW = AxilDataW / 8;

  // ===========================================================================
  // Register map
  // ===========================================================================
  localparam logic [AxilAddrW-1:0] RegId = 12'h000;
  localparam logic [AxilAddrW-1:0] RegBuild = 12'h004;
  localparam logic [AxilAddrW-1:0] RegCtrl = 12'h008;
  localparam logic [AxilAddrW-1:0] RegOffset = 12'h00C;
  localparam logic [AxilAddrW-1:0] RegIterCap = 12'h010;
  localparam logic [AxilAddrW-1:0] RegStatus = 12'h014;
  localparam logic [AxilAddrW-1:0] RegIrqEnable = 12'h018;
  localparam logic [AxilAddrW-1:0] RegBlocks = 12'h020;
  localparam logic [AxilAddrW-1:0] RegFailed = 12'h024;
  localparam logic [AxilAddrW-1:0] RegIterations = 12'h028;
  localparam logic [AxilAddrW-1:0] RegDiscarded = 12'h02C;

  // sticky status: descriptor error, length error, block returned
  localparam int unsigned StatusW = 3;

  logic                 enable_q;
  logic [  OffsetW-1:0] offset_q;
  logic [    IterW-1:0] cap_q;
  logic [  StatusW-1:0] status_q;
  logic [  StatusW-1:0] irq_enable_q;
  logic [   CountW-1:0] blocks_q;
  logic [   CountW-1:0] failed_q;
  logic [   CountW-1:0] iterations_q;
  logic [   CountW-1:0] discarded_q;

  logic                 aw_full_q;
  logic [AxilAddrW-1:2] aw_word_q;
  logic                 w_full_q;
  logic [AxilDataW-1:0] w_data_q;
  logic [    StrbW-1:0] w_strb_q;
  logic                 aw_take;
  logic                 w_take;
  logic                 write;
  logic [AxilAddrW-1:0] write_addr;
  logic [AxilDataW-1:0] write_data;
  logic [    StrbW-1:0] write_strb;
  logic [AxilDataW-1:0] write_mask;
  logic [AxilDataW-1:0] write_old;
  // verilator lint_off UNUSEDSIGNAL
  // the widest field is 5 bits
  logic [AxilDataW-1:0] write_value;
  // verilator lint_on UNUSEDSIGNAL
  logic                 write_error;
  logic                 b_valid_q;
  logic                 b_error_q;
  logic                 read;
  logic [AxilDataW-1:0] read_data;
  logic                 read_error;
  logic                 r_valid_q;
  logic [AxilDataW-1:0] r_data_q;
  logic                 r_error_q;
  logic [  StatusW-1:0] status_set;

  // ===========================================================================
  // Bus: one access at a time per channel
  // ===========================================================================
  // The readies come from registers alone, because AXI allows no path from an
  // input to an output (AMBA AXI specification, section A3.1.1). An address or
  // data beat that arrives alone is held, and the write is made at the edge
  // that brings its second half.
  assign aw_take = axil_req_i.aw_valid && axil_rsp_o.aw_ready;
  assign w_take = axil_req_i.w_valid && axil_rsp_o.w_ready;
  assign write = (aw_full_q || aw_take) && (w_full_q || w_take);
  assign read = axil_req_i.ar_valid && axil_rsp_o.ar_ready;

  assign write_addr = {aw_full_q ? aw_word_q : axil_req_i.aw_addr[AxilAddrW-1:2], 2'b00};
  assign write_data = w_full_q ? w_data_q : axil_req_i.w_data;
  assign write_strb = w_full_q ? w_strb_q : axil_req_i.w_strb;

  // byte strobes to a bit mask
  always_comb begin
    for (int unsigned byte_index = 0; byte_index < StrbW; byte_index++) begin
      write_mask[8*byte_index+:8] = {8{write_strb[byte_index]}};
    end
  end

  // A byte without its strobe keeps the current value. STATUS merges into 0,
  // so write_value holds the bits to clear.
  always_comb begin
    unique case (write_addr)
      RegCtrl:      write_old = AxilDataW'(enable_q);
      RegOffset:    write_old = AxilDataW'(offset_q);
      RegIterCap:   write_old = AxilDataW'(cap_q);
      RegIrqEnable: write_old = AxilDataW'(irq_enable_q);
      default:      write_old = '0;
    endcase
  end

  assign write_value = (write_old & ~write_mask) | (write_data & write_mask);

  // refused: an unmapped or read-only address, and an iteration cap of 0
  always_comb begin
    unique case (write_addr)
      RegCtrl, RegOffset, RegStatus, RegIrqEnable: write_error = 1'b0;
      RegIterCap: write_error = (write_value[IterW-1:0] == '0);
      default: write_error = 1'b1;
    endcase
  end

  always_comb begin
    read_error = 1'b0;
    read_data  = '0;
    unique case ({
      axil_req_i.ar_addr[AxilAddrW-1:2], 2'b00
    })
      RegId:         read_data = {16'h4C44, 8'(LdpcVersionMajor), 8'(LdpcVersionMinor)};
      RegBuild:      read_data = AxilDataW'(Cfg.zmax);
      RegCtrl:       read_data = AxilDataW'(enable_q);
      RegOffset:     read_data = AxilDataW'(offset_q);
      RegIterCap:    read_data = AxilDataW'(cap_q);
      RegStatus:     read_data = AxilDataW'(status_q);
      RegIrqEnable:  read_data = AxilDataW'(irq_enable_q);
      RegBlocks:     read_data = blocks_q;
      RegFailed:     read_data = failed_q;
      RegIterations: read_data = iterations_q;
      RegDiscarded:  read_data = discarded_q;
      default:       read_error = 1'b1;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
      aw_word_q <= '0;
      w_full_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      b_valid_q <= 1'b0;
      b_error_q <= 1'b0;
      r_valid_q <= 1'b0;
      r_error_q <= 1'b0;
      r_data_q  <= '0;
    end else begin
      if (write) begin
        aw_full_q <= 1'b0;
      end else if (aw_take) begin
        aw_full_q <= 1'b1;
        aw_word_q <= axil_req_i.aw_addr[AxilAddrW-1:2];
      end
      if (write) begin
        w_full_q <= 1'b0;
      end else if (w_take) begin
        w_full_q <= 1'b1;
        w_data_q <= axil_req_i.w_data;
        w_strb_q <= axil_req_i.w_strb;
      end

      if (write) begin
        b_valid_q <= 1'b1;
        b_error_q <= write_error;
      end else if (axil_req_i.b_ready) begin
        b_valid_q <= 1'b0;
      end
      if (read) begin
        r_valid_q <= 1'b1;
        r_error_q <= read_error;
        r_data_q  <= read_data;
      end else if (axil_req_i.r_ready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    axil_rsp_o          = '0;
    axil_rsp_o.aw_ready = !aw_full_q && !b_valid_q;
    axil_rsp_o.w_ready  = !w_full_q && !b_valid_q;
    axil_rsp_o.b_valid  = b_valid_q;
    axil_rsp_o.b_resp   = b_error_q ? AxiRespSlverr : AxiRespOkay;
    axil_rsp_o.ar_ready = !r_valid_q;
    axil_rsp_o.r_valid  = r_valid_q;
    axil_rsp_o.r_data   = r_data_q;
    axil_rsp_o.r_resp   = r_error_q ? AxiRespSlverr : AxiRespOkay;
  end

  // ===========================================================================
  // Registers and counters
  // ===========================================================================
  assign status_set = {status_valid_i, length_error_i, desc_error_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q     <= 1'b0;
      offset_q     <= OffsetReset;
      cap_q        <= IterW'(IterLimit);
      status_q     <= '0;
      irq_enable_q <= '0;
      blocks_q     <= '0;
      failed_q     <= '0;
      iterations_q <= '0;
      discarded_q  <= '0;
    end else begin
      // a sticky bit set in the cycle of its clear stays set
      status_q <= status_q | status_set;
      if (write && !write_error) begin
        unique case (write_addr)
          RegCtrl:      enable_q <= write_value[0];
          RegOffset:    offset_q <= write_value[OffsetW-1:0];
          RegIterCap:   cap_q <= write_value[IterW-1:0];
          RegStatus:    status_q <= (status_q & ~write_value[StatusW-1:0]) | status_set;
          RegIrqEnable: irq_enable_q <= write_value[StatusW-1:0];
          default:      ;
        endcase
      end
      if (status_valid_i && !status_error_i) begin
        blocks_q     <= blocks_q + 1'b1;
        failed_q     <= failed_q + CountW'(status_failed_i);
        iterations_q <= iterations_q + CountW'(status_iterations_i);
      end
      if (status_valid_i && status_error_i) discarded_q <= discarded_q + 1'b1;
    end
  end

  assign enable_o        = enable_q;
  assign offset_o        = offset_q;
  assign iteration_cap_o = cap_q;
  assign irq_o           = |(status_q & irq_enable_q);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axil_rsp_o.b_valid && !axil_req_i.b_ready |=> axil_rsp_o.b_valid);

  a_r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axil_rsp_o.r_valid && !axil_req_i.r_ready |=> axil_rsp_o.r_valid && $stable(
      axil_rsp_o.r_data
  ));

  a_cap_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cap_q != '0);

  // every field sits in byte 0
  a_byte0_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write && !write_strb[0] |=> $stable(
      {enable_q, offset_q, cap_q, irq_enable_q}
  ));

  a_no_write_held_with_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_q |-> !aw_full_q && !w_full_q);

  a_no_write_ready_with_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_q |-> !axil_rsp_o.aw_ready && !axil_rsp_o.w_ready);

  a_no_read_ready_with_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> !axil_rsp_o.ar_ready);
`endif

endmodule
