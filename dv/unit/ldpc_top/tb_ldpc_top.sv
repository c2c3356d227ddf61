// =============================================================================
// tb_ldpc_top.sv : mzd_ldpc_top with packets, errors and registers
// =============================================================================

`ifndef LDPC_ZMAX
`define LDPC_ZMAX 384
`endif

module tb_ldpc_top;
  import mzd_ldpc_pkg::*;

  localparam int unsigned ZMax = `LDPC_ZMAX;
  localparam mzd_ldpc_cfg_t Cfg = '{zmax: ZMax};
  localparam int unsigned MaxBeats = 16384;
  localparam int unsigned WatchdogCycles = 400_000;

  // register offsets and values from the C header
  `include "ldpc_regs.svh"

  typedef struct {
    string       name;
    int unsigned offset;
    int unsigned cap;
    int unsigned in_beats;
    int unsigned out_beats;
    int unsigned counted;
    int unsigned failed;
    int unsigned iterations;
  } packet_t;

  logic clk = 1'b0;
  // Reset falls at time zero as an event, so that the asynchronous reset of
  // the synchronizer acts before the first edge.
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  mzd_ldpc_axis_in_req_t  in_req;
  mzd_ldpc_axis_in_rsp_t  in_rsp;
  mzd_ldpc_axis_out_req_t out_req;
  mzd_ldpc_axis_out_rsp_t out_rsp;
  mzd_ldpc_axil_req_t     axil_req;
  mzd_ldpc_axil_rsp_t     axil_rsp;
  logic                   irq;

  mzd_ldpc_top #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .axis_in_req_i (in_req),
      .axis_in_rsp_o (in_rsp),
      .axis_out_req_o(out_req),
      .axis_out_rsp_i(out_rsp),
      .axil_req_i    (axil_req),
      .axil_rsp_o    (axil_rsp),
      .irq_o         (irq)
  );

  string   case_dir;
  string   phase = "reset";
  packet_t packets         [$];
  int      failures = 0;
  longint  cycle = 0;
  logic    in_taken;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "FAIL watchdog after %0d cycles: input state %0d, output valid %0d, phase %s",
             cycle, u_dut.u_ingress.state_q, out_req.tvalid, phase);
    end
  end
  always @(posedge clk) in_taken <= in_req.tvalid && in_rsp.tready;

  function automatic void fail(string message);
    $display("FAIL %s", message);
    failures++;
  endfunction

  function automatic void read_packets();
    int      handle;
    packet_t p;
    handle = $fopen({case_dir, "/packets.txt"}, "r");
    if (handle == 0) $fatal(1, "FAIL cannot open %s/packets.txt", case_dir);
    while ($fscanf(
        handle,
        "%s %d %d %d %d %d %d %d",
        p.name,
        p.offset,
        p.cap,
        p.in_beats,
        p.out_beats,
        p.counted,
        p.failed,
        p.iterations
    ) == 8) begin
      packets.push_back(p);
    end
    $fclose(handle);
    if (packets.size() == 0) $fatal(1, "FAIL no packets in %s", case_dir);
  endfunction

  // ===========================================================================
  // AXI4-Lite, one access at a time: driven at the falling edge, handshakes
  // sampled at the rising edge
  // ===========================================================================
  task automatic reg_write(logic [AxilAddrW-1:0] addr, logic [31:0] data,
                           logic [1:0] resp_expected);
    @(negedge clk);
    axil_req.aw_valid = 1'b1;
    axil_req.aw_addr  = addr;
    axil_req.w_valid  = 1'b1;
    axil_req.w_data   = data;
    axil_req.w_strb   = 4'hF;
    do @(posedge clk); while (!(axil_rsp.aw_ready && axil_rsp.w_ready));
    @(negedge clk);
    axil_req.aw_valid = 1'b0;
    axil_req.w_valid  = 1'b0;
    axil_req.b_ready  = 1'b1;
    do @(posedge clk); while (!axil_rsp.b_valid);
    if (axil_rsp.b_resp != resp_expected) begin
      fail($sformatf(
           "write 0x%03h: response %0d, expected %0d", addr, axil_rsp.b_resp, resp_expected));
    end
    @(negedge clk);
    axil_req.b_ready = 1'b0;
  endtask

  task automatic reg_read(logic [AxilAddrW-1:0] addr, output logic [31:0] data);
    @(negedge clk);
    axil_req.ar_valid = 1'b1;
    axil_req.ar_addr  = addr;
    do @(posedge clk); while (!axil_rsp.ar_ready);
    @(negedge clk);
    axil_req.ar_valid = 1'b0;
    axil_req.r_ready  = 1'b1;
    do @(posedge clk); while (!axil_rsp.r_valid);
    data = axil_rsp.r_data;
    @(negedge clk);
    axil_req.r_ready = 1'b0;
  endtask

  task automatic reg_expect(logic [AxilAddrW-1:0] addr, logic [31:0] value, string what);
    logic [31:0] data;
    reg_read(addr, data);
    if (data != value) fail($sformatf("%s: read 0x%08h, expected 0x%08h", what, data, value));
  endtask

  // the header's descriptor words against the field positions of the block
  function automatic void check_header_descriptor();
    logic [BeatW-1:0] beat;
    beat = {96'b0, DescWord4, DescWord3, DescWord2, DescWord1, DescWord0};
    if (beat[DescTagLsb+:TagW] != 16'hFFFF || !beat[DescBgBit] || !beat[DescHarqInBit]
        || !beat[DescHarqOutBit] || !beat[DescSoftOutBit] || !beat[DescEarlyBit]
        || beat[DescCrcLsb+:2] != 2'd3 || beat[DescIterLsb+:IterW] != 5'd31
        || beat[DescZLsb+:ZW] != 9'd384 || beat[DescLayersLsb+:LayerW] != 6'd46
        || beat[DescFillerLsb+:FillerW] != 14'h3FFF || beat[DescNcbLsb+:NcbW] != 15'h7FFF
        || beat[DescRvLsb+:2] != 2'd3 || beat[DescELsb+:EW] != 17'h1FFFF) begin
      fail($sformatf("header descriptor words place a field wrongly: %h", beat));
    end
  endfunction

  // ===========================================================================
  // Input packets with random gaps; registers change between packets
  // ===========================================================================
  task automatic send_packets();
    int unsigned offset = mzd_ldpc_pkg::OffsetReset;
    int unsigned cap = IterLimit;
    foreach (packets[index]) begin
      logic        [BeatW-1:0] beats    [MaxBeats];
      logic                    lasts    [MaxBeats];
      int                      handle;
      int unsigned             last;
      int unsigned             beat = 0;
      if (packets[index].offset != offset) begin
        offset = packets[index].offset;
        reg_write(AxilAddrW'(RegOffset), offset, AxiRespOkay);
      end
      if (packets[index].cap != cap) begin
        cap = packets[index].cap;
        reg_write(AxilAddrW'(RegIterCap), cap, AxiRespOkay);
      end
      phase  = $sformatf("input %0d", index);
      handle = $fopen($sformatf("%s/packet%0d_in.txt", case_dir, index), "r");
      for (int line = 0; line < packets[index].in_beats; line++) begin
        void'($fscanf(handle, "%d %h", last, beats[line]));
        lasts[line] = last[0];
      end
      $fclose(handle);
      while (beat < packets[index].in_beats) begin
        in_req.tvalid = ($urandom_range(3) != 0);
        in_req.tdata  = beats[beat];
        in_req.tlast  = lasts[beat];
        @(negedge clk);
        if (in_taken) beat++;
      end
      in_req.tvalid = 1'b0;
    end
  endtask

  // ===========================================================================
  // Output beats in order under random back-pressure
  // ===========================================================================
  task automatic collect_packets();
    longint limit;
    limit = cycle + WatchdogCycles;
    foreach (packets[index]) begin
      int                  handle;
      int unsigned         dest;
      int unsigned         last;
      logic        [255:0] data;
      handle = $fopen($sformatf("%s/packet%0d_out.txt", case_dir, index), "r");
      for (int beat = 0; beat < packets[index].out_beats; beat++) begin
        void'($fscanf(handle, "%d %d %h", dest, last, data));
        forever begin
          out_rsp.tready = ($urandom_range(99) >= 25);
          @(posedge clk);
          if (cycle > limit)
            $fatal(1, "FAIL %s: watchdog at output beat %0d", packets[index].name, beat);
          if (out_req.tvalid && out_rsp.tready) break;
          @(negedge clk);
        end
        if (out_req.tdest != DestW'(dest) || out_req.tlast != last[0] || out_req.tdata != data) begin
          fail($sformatf(
               "%s: output beat %0d expected dest %0d last %0d %h, seen dest %0d last %0d %h",
               packets[index].name,
               beat,
               dest,
               last,
               data,
               out_req.tdest,
               out_req.tlast,
               out_req.tdata
               ));
        end
        @(negedge clk);
      end
      $fclose(handle);
    end
    out_rsp.tready = 1'b1;
    repeat (50) begin
      @(posedge clk);
      if (out_req.tvalid) begin
        fail("an output beat past the expected ones");
        break;
      end
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    logic [31:0] value;
    int unsigned blocks = 0;
    int unsigned failed = 0;
    int unsigned iterations = 0;
    int unsigned discarded = 0;
    rst_n    = 1'b0;
    in_req   = '0;
    out_rsp  = '0;
    axil_req = '0;
    void'($urandom(43));
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "FAIL no +CASE_DIR");
    read_packets();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // a register access in the first cycle after reset: the reset synchronizer
    // and the port gate hold the block three more cycles, so the access waits
    reg_expect(AxilAddrW'(RegId), IdValue, "ID");
    reg_expect(AxilAddrW'(RegBuild), ZMax, "BUILD");
    reg_expect(AxilAddrW'(RegOffset), mzd_ldpc_pkg::OffsetReset, "OFFSET after reset");
    reg_expect(AxilAddrW'(RegIterCap), IterCapReset, "ITER_CAP after reset");
    check_header_descriptor();
    reg_write(AxilAddrW'(RegIterCap), 0, AxiRespSlverr);
    reg_expect(AxilAddrW'(RegIterCap), IterCapReset, "ITER_CAP after a refused write");
    reg_write(12'h100, 1, AxiRespSlverr);

    phase = "disabled";
    // disabled: a descriptor waits
    in_req.tvalid = 1'b1;
    repeat (20) begin
      @(negedge clk);
      if (in_rsp.tready) fail("TREADY while disabled");
    end
    in_req.tvalid = 1'b0;
    reg_write(AxilAddrW'(RegIrqEnable), StatusDesc, AxiRespOkay);
    reg_write(AxilAddrW'(RegCtrl), CtrlEnable, AxiRespOkay);

    phase = "packets";
    fork
      send_packets();
      collect_packets();
    join

    foreach (packets[index]) begin
      if (packets[index].counted == 1) begin
        blocks++;
        failed += packets[index].failed;
        iterations += packets[index].iterations;
      end else if (packets[index].counted == 2) begin
        discarded++;
      end
    end
    phase = "counters";
    reg_expect(AxilAddrW'(RegBlocks), blocks, "BLOCKS");
    reg_expect(AxilAddrW'(RegFailed), failed, "FAILED");
    reg_expect(AxilAddrW'(RegIterations), iterations, "ITERATIONS");
    reg_expect(AxilAddrW'(RegDiscarded), discarded, "DISCARDED");
    reg_expect(AxilAddrW'(RegStatus), StatusAll, "STATUS");
    if (!irq) fail("no interrupt on a descriptor error");
    reg_write(AxilAddrW'(RegStatus), StatusDesc, AxiRespOkay);
    reg_expect(AxilAddrW'(RegStatus), StatusAll & ~StatusDesc, "STATUS after clearing DESC");
    @(negedge clk);
    if (irq) fail("interrupt after its status bit was cleared");
    $display("packets %0d, blocks %0d, failed %0d, discarded %0d", packets.size(), blocks, failed,
             discarded);
    if (failures == 0) $display("PASS %0d packets", packets.size());
    $finish;
  end

endmodule
