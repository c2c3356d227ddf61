// =============================================================================
// tb_ldpc_top.sv : mzd_ldpc_top with packets, errors, resets and registers
// =============================================================================

`ifndef LDPC_ZMAX
`define LDPC_ZMAX 384
`endif

module tb_ldpc_top;
  import mzd_ldpc_pkg::*;

  localparam int unsigned ZMax = `LDPC_ZMAX;
  localparam mzd_ldpc_cfg_t Cfg = '{zmax: ZMax};
  localparam int unsigned MaxBeats = 16384;
  localparam int unsigned ProgressCycles = 60_000;
  localparam longint TotalCycles = 3_000_000;
  localparam int unsigned StallCycles = 6_000;
  localparam int unsigned DecodeHold = 300;
  localparam int unsigned DisabledHold = 64;
  localparam int unsigned ResetCycles = 6;
  localparam int unsigned SyncStages = 2;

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
    string       action;
  } packet_t;

  typedef enum int {
    KindNone,
    KindBlock,
    KindDesc,
    KindLength
  } kind_e;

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
  mzd_ldpc_axil_req_t     axil_bfm_req;
  mzd_ldpc_axil_rsp_t     axil_rsp;
  logic                   irq;

  // the register port is driven by the bus model, or directly by bus_timing
  mzd_ldpc_axil_req_t     bfm_req;
  mzd_ldpc_axil_req_t     drive_req = '0;
  logic                   drive_on = 1'b0;
  assign axil_req = drive_on ? drive_req : bfm_req;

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

  mzd_axil_bfm #(
      .req_t(mzd_ldpc_axil_req_t),
      .rsp_t(mzd_ldpc_axil_rsp_t)
  ) u_axil (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (axil_bfm_req),
      .rsp_i (axil_rsp)
  );

  // passes the bus model through until the register timing test takes the port
  tb_axil_timing #(
      .req_t      (mzd_ldpc_axil_req_t),
      .rsp_t      (mzd_ldpc_axil_rsp_t),
      .WriteFirst (1'b0),
      .JointWrite (1'b0),
      .ProtIgnored(1'b1)
  ) u_regs (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .bfm_req_i(axil_bfm_req),
      .req_o    (bfm_req),
      .rsp_i    (axil_rsp)
  );

  tb_ldpc_cover #(
      .Cfg(Cfg)
  ) u_cover (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .in_req_i  (in_req),
      .in_rsp_i  (in_rsp),
      .out_req_i (out_req),
      .out_rsp_i (out_rsp),
      .axil_req_i(axil_req),
      .axil_rsp_i(axil_rsp)
  );

  // ===========================================================================
  // State shared by the sender, the collector and the checks
  // ===========================================================================
  string              case_dir;
  string              phase = "reset";
  packet_t            packets                                [$];
  kind_e              kinds                                  [$];
  int                 failures = 0;
  longint             cycle = 0;
  longint             last_progress = 0;
  longint             in_beats_total = 0;
  logic               in_taken;
  logic               out_taken;

  // the sender and the collector stop at abort, a reset follows
  logic               abort = 1'b0;
  int                 collected = 0;
  int                 sent = 0;
  logic               hold_first = 1'b0;
  logic               bus_busy = 1'b0;
  logic               writes_busy = 1'b0;
  logic               enable_on = 1'b0;
  int unsigned        offset_now = OffsetReset;
  int unsigned        cap_now = IterCapReset;
  logic        [31:0] irq_enable = StatusDesc | StatusLength;
  int                 reset_edges = 0;
  string              reset_kind;

  function automatic void fail(string message);
    $display("FAIL %s", message);
    failures++;
  endfunction

  function automatic logic is_reset(int index);
    return packets[index].action.substr(0, 4) == "reset";
  endfunction

  function automatic void read_packets();
    int      handle;
    packet_t p;
    handle = $fopen({case_dir, "/packets.txt"}, "r");
    if (handle == 0) $fatal(1, "FAIL cannot open %s/packets.txt", case_dir);
    while ($fscanf(
        handle,
        "%s %d %d %d %d %d %d %d %s",
        p.name,
        p.offset,
        p.cap,
        p.in_beats,
        p.out_beats,
        p.counted,
        p.failed,
        p.iterations,
        p.action
    ) == 9) begin
      packets.push_back(p);
      kinds.push_back(KindNone);
    end
    $fclose(handle);
    if (packets.size() == 0) $fatal(1, "FAIL no packets in %s", case_dir);
  endfunction

  // ===========================================================================
  // Monitors
  // ===========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    in_taken <= in_req.tvalid && in_rsp.tready;
    out_taken <= out_req.tvalid && out_rsp.tready;
    if ((in_req.tvalid && in_rsp.tready) || (out_req.tvalid && out_rsp.tready)) begin
      last_progress <= cycle;
    end
    if (in_req.tvalid && in_rsp.tready) in_beats_total <= in_beats_total + 1;
    if (cycle - last_progress > longint'(ProgressCycles) || cycle > TotalCycles) begin
      $fatal(1, "FAIL watchdog at cycle %0d: input valid %0d ready %0d, output valid %0d, phase %s",
             cycle, in_req.tvalid, in_rsp.tready, out_req.tvalid, phase);
    end
  end

  // Ports stay quiet in reset and in the synchronizer's cycles after it
  always @(posedge clk) begin
    if (!rst_n || reset_edges > 0) begin
      if (in_rsp.tready) fail($sformatf("input TREADY in reset, cycle %0d", cycle));
      if (out_req.tvalid) fail($sformatf("output TVALID in reset, cycle %0d", cycle));
      if (axil_rsp.aw_ready || axil_rsp.w_ready || axil_rsp.b_valid || axil_rsp.ar_ready
          || axil_rsp.r_valid) begin
        fail($sformatf("AXI4-Lite ready or valid in reset, cycle %0d", cycle));
      end
    end
    reset_edges <= !rst_n ? SyncStages : (reset_edges > 0 ? reset_edges - 1 : 0);
  end

  // The register port has no path from an input to an output (AMBA AXI
  // specification, section A3.1.1), so its outputs change only in the time
  // step of a rising edge, and rising edges fall on odd time units.
  int                 moved_cycles = 0;
  longint             moved_cycle = -1;
  mzd_ldpc_axil_rsp_t axil_rsp_before = '0;
  always @(axil_rsp) begin
    if (rst_n && $realtime - 2.0 * $floor($realtime / 2.0) != 1.0 && moved_cycle != cycle) begin
      if (moved_cycles < 8) begin
        fail($sformatf(
             "register port output moved between edges, cycle %0d: ready AW %0d->%0d W %0d->%0d AR %0d->%0d, valid B %0d->%0d R %0d->%0d",
             cycle,
             axil_rsp_before.aw_ready,
             axil_rsp.aw_ready,
             axil_rsp_before.w_ready,
             axil_rsp.w_ready,
             axil_rsp_before.ar_ready,
             axil_rsp.ar_ready,
             axil_rsp_before.b_valid,
             axil_rsp.b_valid,
             axil_rsp_before.r_valid,
             axil_rsp.r_valid
             ));
      end else begin
        failures++;
      end
      moved_cycles++;
      moved_cycle = cycle;
    end
    axil_rsp_before = axil_rsp;
  end

  // A stalled output beat stays valid and unchanged
  mzd_ldpc_axis_out_req_t held;
  logic                   held_valid = 1'b0;
  always @(posedge clk) begin
    if (rst_n && held_valid && out_req != held) begin
      fail($sformatf(
           "output beat changed or dropped under back-pressure, cycle %0d: held dest %0d %h, now valid %0d dest %0d %h",
           cycle,
           held.tdest,
           held.tdata[63:0],
           out_req.tvalid,
           out_req.tdest,
           out_req.tdata[63:0]
           ));
    end
    held_valid <= rst_n && out_req.tvalid && !out_rsp.tready;
    held <= out_req;
  end

  // ===========================================================================
  // Register access through the bus model, one process at a time
  // ===========================================================================
  // The bus model returns just after a rising edge. Every access here returns
  // at the next falling edge, so that a caller driving a stream port
  // afterwards never races the design's flops.
  task automatic bus_lock();
    while (bus_busy) @(negedge clk);
    bus_busy = 1'b1;
  endtask

  task automatic reg_write(logic [AxilAddrW-1:0] addr, logic [31:0] data, logic [1:0] resp_expected,
                           logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    bus_lock();
    if (addr == AxilAddrW'(RegCtrl) && data[0] && strb[0]) enable_on = 1'b1;
    u_axil.write_strb(addr, data, strb, resp);
    if (addr == AxilAddrW'(RegCtrl) && !data[0] && strb[0]) enable_on = 1'b0;
    @(negedge clk);
    bus_busy = 1'b0;
    if (resp != resp_expected) begin
      fail($sformatf("write 0x%03h: response %0d, expected %0d", addr, resp, resp_expected));
    end
  endtask

  task automatic reg_read(logic [AxilAddrW-1:0] addr, output logic [31:0] data,
                          input logic [1:0] resp_expected = AxiRespOkay);
    logic [1:0] resp;
    bus_lock();
    u_axil.read(addr, data, resp);
    @(negedge clk);
    bus_busy = 1'b0;
    if (resp != resp_expected) begin
      fail($sformatf("read 0x%03h: response %0d, expected %0d", addr, resp, resp_expected));
    end
  endtask

  task automatic reg_expect(logic [AxilAddrW-1:0] addr, logic [31:0] value, string what,
                            logic [31:0] mask = '1, logic [1:0] resp_expected = AxiRespOkay);
    logic [31:0] data;
    reg_read(addr, data, resp_expected);
    if ((data & mask) != (value & mask)) begin
      fail($sformatf("%s: read 0x%08h, expected 0x%08h", what, data & mask, value & mask));
    end
  endtask

  task automatic irq_expect(logic value, string what);
    repeat (2) @(negedge clk);
    if (irq !== value) fail($sformatf("%s: irq %b, expected %b", what, irq, value));
  endtask

  // ===========================================================================
  // Header against the package
  // ===========================================================================
  function automatic void check_header();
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
    beat = {192'b0, StatusProbe1, StatusProbe0};
    if (ProbeTag != 32'(beat[StatTagLsb+:TagW]) || ProbeIterations != 32'(beat[StatIterLsb+:IterW])
        || ProbeParity != 32'(beat[StatParityBit]) || ProbeCrcOk != 32'(beat[StatCrcOkBit])
        || ProbeDesc != 32'(beat[StatDescErrBit]) || ProbeLength != 32'(beat[StatLengthErrBit])
        || ProbeK != 32'(beat[StatKLsb+:KW])) begin
      fail("header status accessors read a field wrongly");
    end
    if (IdMark != 32'h4C44 || IdMajor != LdpcVersionMajor || IdMinor != LdpcVersionMinor) begin
      fail("header ID accessors or version wrong");
    end
    if (CrcTypes != {16'h0, 4'(Crc16), 4'(Crc24b), 4'(Crc24a), 4'(CrcNone)}
        || Dests != {20'h0, 4'(DestHarq), 4'(DestSoft), 4'(DestStatus)}) begin
      fail("header CRC or TDEST codes wrong");
    end
    if (OffsetReset != 32'(mzd_ldpc_pkg::OffsetReset) || IterCapReset != IterLimit
        || OffsetMask != 32'((1 << OffsetW) - 1) || IterCapMask != 32'((1 << IterW) - 1)
        || BuildZmaxMask != 32'((1 << ZW) - 1)) begin
      fail("header register fields wrong");
    end
  endfunction

  // ===========================================================================
  // Every row of the register table
  // ===========================================================================
  task automatic register_rows();
    logic [31:0] counters[4] = '{RegBlocks, RegFailed, RegIterations, RegDiscarded};
    logic [31:0] caps[4] = '{1, 11, 17, 31};
    logic [AxilAddrW-1:0] unmapped[4] = '{12'h01C, 12'h030, 12'h100, 12'hFFC};
    phase = "registers";

    // read-only rows refuse writes
    reg_expect(AxilAddrW'(RegId), IdValue, "ID");
    reg_write(AxilAddrW'(RegId), 32'h0, AxiRespSlverr);
    reg_expect(AxilAddrW'(RegId), IdValue, "ID after a refused write");
    reg_expect(AxilAddrW'(RegBuild), ZMax, "BUILD");
    reg_write(AxilAddrW'(RegBuild), 32'h1, AxiRespSlverr);
    reg_expect(AxilAddrW'(RegBuild), ZMax, "BUILD after a refused write");
    foreach (counters[index]) begin
      reg_expect(AxilAddrW'(counters[index]), 0, $sformatf("counter 0x%03h", counters[index]));
      reg_write(AxilAddrW'(counters[index]), 32'h5, AxiRespSlverr);
      reg_expect(AxilAddrW'(counters[index]), 0, $sformatf(
                 "counter 0x%03h after a refused write", counters[index]));
    end

    // read-write rows
    reg_expect(AxilAddrW'(RegCtrl), 0, "CTRL after reset", CtrlEnable);
    reg_write(AxilAddrW'(RegCtrl), CtrlEnable, AxiRespOkay);
    reg_expect(AxilAddrW'(RegCtrl), CtrlEnable, "CTRL set", CtrlEnable);
    reg_write(AxilAddrW'(RegCtrl), 0, AxiRespOkay);
    reg_expect(AxilAddrW'(RegCtrl), 0, "CTRL cleared", CtrlEnable);
    reg_expect(AxilAddrW'(RegOffset), OffsetReset, "OFFSET after reset", OffsetMask);
    for (int value = 0; value < 8; value++) begin
      reg_write(AxilAddrW'(RegOffset), value, AxiRespOkay);
      reg_expect(AxilAddrW'(RegOffset), value, $sformatf("OFFSET %0d", value), OffsetMask);
    end
    reg_write(AxilAddrW'(RegOffset), 32'hFFFF_FFF5, AxiRespOkay);
    reg_expect(AxilAddrW'(RegOffset), 5, "OFFSET with the upper bits set", OffsetMask);
    reg_write(AxilAddrW'(RegOffset), OffsetReset, AxiRespOkay);
    reg_expect(AxilAddrW'(RegIterCap), IterCapReset, "ITER_CAP after reset", IterCapMask);
    foreach (caps[index]) begin
      reg_write(AxilAddrW'(RegIterCap), caps[index], AxiRespOkay);
      reg_expect(AxilAddrW'(RegIterCap), caps[index], "ITER_CAP", IterCapMask);
    end
    reg_write(AxilAddrW'(RegIterCap), 0, AxiRespSlverr);
    reg_expect(AxilAddrW'(RegIterCap), 31, "ITER_CAP after a refused 0", IterCapMask);
    reg_expect(AxilAddrW'(RegStatus), 0, "STATUS after reset", StatusAll);
    reg_write(AxilAddrW'(RegStatus), StatusAll, AxiRespOkay);
    reg_expect(AxilAddrW'(RegStatus), 0, "STATUS after a clear of nothing", StatusAll);
    reg_expect(AxilAddrW'(RegIrqEnable), 0, "IRQ_ENABLE after reset", StatusAll);
    reg_write(AxilAddrW'(RegIrqEnable), StatusAll, AxiRespOkay);
    reg_expect(AxilAddrW'(RegIrqEnable), StatusAll, "IRQ_ENABLE set", StatusAll);
    irq_expect(1'b0, "every enable with STATUS clear");
    reg_write(AxilAddrW'(RegIrqEnable), 0, AxiRespOkay);
    reg_expect(AxilAddrW'(RegIrqEnable), 0, "IRQ_ENABLE cleared", StatusAll);

    // address bits 1:0 are ignored
    reg_expect(AxilAddrW'(RegId + 3), IdValue, "ID at byte address 3");
    reg_write(AxilAddrW'(RegOffset + 2), 6, AxiRespOkay);
    reg_expect(AxilAddrW'(RegOffset), 6, "OFFSET written at byte address 2", OffsetMask);
    reg_write(AxilAddrW'(RegOffset), OffsetReset, AxiRespOkay);

    // unmapped addresses
    foreach (unmapped[index]) begin
      reg_expect(unmapped[index], 0, $sformatf("unmapped 0x%03h", unmapped[index]), '1,
                 AxiRespSlverr);
      reg_write(unmapped[index], 32'hFFFF_FFFF, AxiRespSlverr);
    end
    reg_expect(AxilAddrW'(RegOffset), OffsetReset, "OFFSET after unmapped writes", OffsetMask);
    reg_expect(AxilAddrW'(RegIterCap), 31, "ITER_CAP after unmapped writes", IterCapMask);
    reg_expect(AxilAddrW'(RegCtrl), 0, "CTRL after unmapped writes", CtrlEnable);
  endtask

  // ===========================================================================
  // Counters and sticky status at a quiet point, then a clear of STATUS
  // ===========================================================================
  task automatic quiet_check(int first, int upto, string where);
    int unsigned blocks = 0;
    int unsigned failed = 0;
    int unsigned iterations = 0;
    int unsigned discarded = 0;
    logic [31:0] status = 0;
    logic [31:0] seen;
    for (int index = first; index < upto; index++) begin
      if (packets[index].counted == 1) begin
        blocks++;
        failed += packets[index].failed;
        iterations += packets[index].iterations;
      end else if (packets[index].counted == 2) begin
        discarded++;
      end
      if (kinds[index] != KindNone) status |= StatusBlock;
      if (kinds[index] == KindDesc) status |= StatusDesc;
      if (kinds[index] == KindLength) status |= StatusLength;
    end
    reg_expect(AxilAddrW'(RegBlocks), blocks, {"BLOCKS ", where});
    reg_expect(AxilAddrW'(RegFailed), failed, {"FAILED ", where});
    reg_expect(AxilAddrW'(RegIterations), iterations, {"ITERATIONS ", where});
    reg_expect(AxilAddrW'(RegDiscarded), discarded, {"DISCARDED ", where});
    reg_read(AxilAddrW'(RegStatus), seen);
    if ((seen & StatusAll) != status) begin
      fail($sformatf("STATUS %s: read 0x%0h, expected 0x%0h", where, seen & StatusAll, status));
    end
    irq_expect(|(status & irq_enable), {"interrupt ", where});
    reg_write(AxilAddrW'(RegStatus), StatusAll, AxiRespOkay);
    reg_expect(AxilAddrW'(RegStatus), 0, {"STATUS cleared ", where}, StatusAll);
    irq_expect(1'b0, {"interrupt after the clear ", where});
    $display("%s: blocks %0d, failed %0d, iterations %0d, discarded %0d, status 0x%0h", where,
             blocks, failed, iterations, discarded, status);
  endtask

  // ===========================================================================
  // An error's status beat has left: sticky bit, counter and interrupt
  // ===========================================================================
  task automatic error_check(int first, int index);
    logic [31:0] bit_of;
    logic [31:0] status;
    logic [31:0] discarded;
    int unsigned returned = 0;
    int unsigned issued = 0;
    bit_of = (kinds[index] == KindDesc) ? StatusDesc : StatusLength;
    out_rsp.tready = 1'b0;
    repeat (4) @(negedge clk);
    reg_read(AxilAddrW'(RegStatus), status);
    if ((status & (bit_of | StatusBlock)) != (bit_of | StatusBlock)) begin
      fail($sformatf("%s: STATUS 0x%0h after its status beat", packets[index].name, status));
    end
    for (int other = first; other <= index; other++) returned += (packets[other].counted == 2);
    for (int other = first; other <= sent && other < packets.size(); other++) begin
      issued += (packets[other].counted == 2);
    end
    reg_read(AxilAddrW'(RegDiscarded), discarded);
    if (discarded < returned || discarded > issued) begin
      fail(
          $sformatf(
          "%s: DISCARDED %0d, expected %0d to %0d", packets[index].name, discarded, returned, issued
          ));
    end
    reg_write(AxilAddrW'(RegIrqEnable), 0, AxiRespOkay);
    irq_expect(1'b0, {packets[index].name, " with the interrupt disabled"});
    reg_write(AxilAddrW'(RegIrqEnable), bit_of, AxiRespOkay);
    irq_expect(1'b1, {packets[index].name, " with its interrupt enabled"});
    reg_write(AxilAddrW'(RegIrqEnable), irq_enable, AxiRespOkay);
  endtask

  // ===========================================================================
  // Input packets with random gaps
  // ===========================================================================
  logic [BeatW-1:0] beats                [MaxBeats];
  logic             lasts                [MaxBeats];
  logic             disabled_next = 1'b0;

  task automatic load_beats(int index);
    int          handle;
    int unsigned last;
    handle = $fopen($sformatf("%s/packet%0d_in.txt", case_dir, index), "r");
    if (handle == 0) $fatal(1, "FAIL cannot open the input of packet %0d", index);
    for (int line = 0; line < packets[index].in_beats; line++) begin
      void'($fscanf(handle, "%d %h", last, beats[line]));
      lasts[line] = last[0];
    end
    $fclose(handle);
  endtask

  // Registers of the next packet are written once this descriptor is taken,
  // while its payload streams in. The arguments pass through module variables
  // because the task also runs as a forked process.
  int   next_index;
  logic next_disable;

  task automatic registers_for_next();
    int   index = next_index;
    logic disable_after = next_disable;
    writes_busy = 1'b1;
    if (index < packets.size() && packets[index].offset != offset_now) begin
      offset_now = packets[index].offset;
      reg_write(AxilAddrW'(RegOffset), offset_now, AxiRespOkay);
    end
    if (index < packets.size() && packets[index].cap != cap_now) begin
      cap_now = packets[index].cap;
      reg_write(AxilAddrW'(RegIterCap), cap_now, AxiRespOkay);
    end
    if (disable_after) reg_write(AxilAddrW'(RegCtrl), 0, AxiRespOkay);
    writes_busy = 1'b0;
  endtask

  task automatic send_range(int first, int last);
    for (int index = first; index <= last; index++) begin
      packet_t     p = packets[index];
      int unsigned beat = 0;
      sent  = index;
      phase = $sformatf("input %0d %s", index, p.name);

      // a reset packet starts from an empty decoder
      if (is_reset(index)) begin
        while (collected != index) @(negedge clk);
        quiet_check(first, index, {"before ", p.name});
      end
      while (writes_busy) @(negedge clk);
      next_index   = index;
      next_disable = 1'b0;
      registers_for_next();
      load_beats(index);
      if (disabled_next) begin
        in_req.tvalid = 1'b1;
        in_req.tdata  = beats[0];
        in_req.tlast  = lasts[0];
        repeat (DisabledHold) begin
          @(negedge clk);
          if (in_taken) fail($sformatf("%s: descriptor taken while disabled", p.name));
        end
        in_req.tvalid = 1'b0;
        reg_write(AxilAddrW'(RegCtrl), CtrlEnable, AxiRespOkay);
        disabled_next = 1'b0;
      end

      while (beat < p.in_beats) begin
        if (abort) begin
          in_req.tvalid = 1'b0;
          return;
        end
        if (p.action == "reset_fill" && beat == p.in_beats / 2) begin
          in_req.tvalid = 1'b0;
          $display("%s: reset after %0d of %0d input beats", p.name, beat, p.in_beats);
          abort = 1'b1;
          return;
        end
        in_req.tvalid = hold_first || ($urandom_range(3) != 0);
        in_req.tdata  = beats[beat];
        in_req.tlast  = lasts[beat];
        @(negedge clk);
        if (in_taken) begin
          if (beat == 0 && !enable_on)
            fail($sformatf("%s: descriptor taken while disabled", p.name));
          hold_first = 1'b0;
          beat++;
          if (beat == 1 && !is_reset(index)) begin
            next_index   = index + 1;
            next_disable = (p.action == "disable");
            writes_busy  = 1'b1;
            fork
              registers_for_next();
            join_none
          end
        end
      end
      in_req.tvalid = 1'b0;
      if (p.action == "disable") disabled_next = 1'b1;

      if (p.action == "reset_decode") begin
        repeat (DecodeHold) begin
          @(negedge clk);
          if (out_req.tvalid) fail($sformatf("%s: output before the reset in decode", p.name));
        end
        $display("%s: reset %0d cycles after the last input beat", p.name, DecodeHold);
        abort = 1'b1;
      end
      if (is_reset(index)) begin
        while (!abort) @(negedge clk);
        return;
      end
    end
  endtask

  // ===========================================================================
  // Output beats in order under random back-pressure
  // ===========================================================================
  task automatic collect_range(int first, int last);
    for (int index = first; index <= last; index++) begin
      packet_t             p = packets[index];
      int                  handle;
      int unsigned         dest;
      int unsigned         last_flag;
      logic        [255:0] data;

      // long stall with the input kept busy
      if (p.action == "stall") begin
        longint taken;
        out_rsp.tready = 1'b0;
        taken = in_beats_total;
        repeat (StallCycles) @(negedge clk);
        $display("%s: output held %0d cycles, %0d input beats taken meanwhile", p.name,
                 StallCycles, in_beats_total - taken);
        if (in_beats_total == taken) fail($sformatf("%s: input stopped during the stall", p.name));
      end

      // nothing of a block lost in fill or decode
      if (p.action == "reset_fill" || p.action == "reset_decode") begin
        out_rsp.tready = 1'b1;
        while (!abort) begin
          @(negedge clk);
          if (out_taken) fail($sformatf("%s: output beat before the reset", p.name));
        end
        out_rsp.tready = 1'b0;
        return;
      end

      handle = $fopen($sformatf("%s/packet%0d_out.txt", case_dir, index), "r");
      for (int beat = 0; beat < p.out_beats; beat++) begin
        void'($fscanf(handle, "%d %d %h", dest, last_flag, data));
        if (beat == 0)
          kinds[index] = data[StatDescErrBit] ? KindDesc :
                                      data[StatLengthErrBit] ? KindLength : KindBlock;
        if (p.action == "reset_drain" && beat == p.out_beats / 2) begin
          $display("%s: reset after %0d of %0d output beats", p.name, beat, p.out_beats);
          out_rsp.tready = 1'b0;
          abort = 1'b1;
          $fclose(handle);
          return;
        end
        forever begin
          out_rsp.tready = ($urandom_range(99) >= 25);
          @(posedge clk);
          if (out_req.tvalid && out_rsp.tready) break;
          @(negedge clk);
        end
        if (out_req.tdest != DestW'(dest) || out_req.tlast != last_flag[0]
            || out_req.tdata != data) begin
          fail($sformatf(
               "%s: output beat %0d expected dest %0d last %0d %h, seen dest %0d last %0d %h",
               p.name,
               beat,
               dest,
               last_flag,
               data,
               out_req.tdest,
               out_req.tlast,
               out_req.tdata
               ));
        end
        @(negedge clk);
      end
      $fclose(handle);
      if (kinds[index] == KindDesc || kinds[index] == KindLength) error_check(first, index);
      collected = index + 1;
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
  // Reset in mid-block, then the first accesses after it
  // ===========================================================================
  task automatic after_reset(string kind);
    logic [31:0] data;
    logic [ 1:0] resp;
    if (kind == "reset_decode") begin
      u_axil.read_now(AxilAddrW'(RegId), data, resp);
      if (data != IdValue || resp != AxiRespOkay) begin
        fail($sformatf("first read after reset: 0x%08h response %0d", data, resp));
      end
    end else begin
      u_axil.write_now(AxilAddrW'(RegCtrl), CtrlEnable, resp);
      if (resp != AxiRespOkay) fail($sformatf("first write after reset: response %0d", resp));
    end
    @(negedge clk);
    bus_busy = 1'b0;

    // reset values
    reg_expect(AxilAddrW'(RegOffset), OffsetReset, "OFFSET after a reset", OffsetMask);
    reg_expect(AxilAddrW'(RegIterCap), IterCapReset, "ITER_CAP after a reset", IterCapMask);
    reg_expect(AxilAddrW'(RegStatus), 0, "STATUS after a reset", StatusAll);
    reg_expect(AxilAddrW'(RegIrqEnable), 0, "IRQ_ENABLE after a reset", StatusAll);
    reg_expect(AxilAddrW'(RegBlocks), 0, "BLOCKS after a reset");
    reg_expect(AxilAddrW'(RegDiscarded), 0, "DISCARDED after a reset");
    if (kind == "reset_decode") begin
      reg_expect(AxilAddrW'(RegCtrl), 0, "CTRL after a reset", CtrlEnable);
      reg_write(AxilAddrW'(RegCtrl), CtrlEnable, AxiRespOkay);
    end
    reg_write(AxilAddrW'(RegIrqEnable), irq_enable, AxiRespOkay);
  endtask

  // The next packet's descriptor and the output's TREADY are offered through
  // the reset, and a register access waits from inside it. The access and the
  // reset value checks run beside the next segment.
  task automatic reset_mid_block(int index, int next);
    phase = {"reset in ", packets[index].action};
    @(negedge clk);
    rst_n = 1'b0;
    enable_on = 1'b0;
    offset_now = OffsetReset;
    cap_now = IterCapReset;
    out_rsp.tready = 1'b1;
    if (next < packets.size()) begin
      load_beats(next);
      in_req.tvalid = 1'b1;
      in_req.tdata  = beats[0];
      in_req.tlast  = lasts[0];
      hold_first    = 1'b1;
    end
    repeat (ResetCycles) @(negedge clk);

    bus_busy   = 1'b1;
    enable_on  = (packets[index].action != "reset_decode");
    reset_kind = packets[index].action;
    fork
      after_reset(reset_kind);
    join_none
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Partial writes: a byte without its strobe keeps its value
  // ===========================================================================
  task automatic partial_writes();
    logic [BeatW-1:0] beat = '0;
    phase = "partial writes";
    reg_write(AxilAddrW'(RegCtrl), CtrlEnable, AxiRespOkay);

    // a bad descriptor sets DESC and BLOCK
    beat[DescTagLsb+:TagW] = 16'h0BAD;
    beat[DescZLsb+:ZW] = 9'd17;
    beat[DescIterLsb+:IterW] = 5'd8;
    beat[DescLayersLsb+:LayerW] = 6'd46;
    beat[DescELsb+:EW] = 17'd100;
    in_req.tvalid = 1'b1;
    in_req.tdata = beat;
    in_req.tlast = 1'b1;
    do @(negedge clk); while (!in_taken);
    in_req.tvalid  = 1'b0;
    out_rsp.tready = 1'b1;
    do @(negedge clk); while (!out_taken);
    repeat (4) @(negedge clk);
    reg_expect(AxilAddrW'(RegStatus), StatusDesc | StatusBlock, "STATUS before partial writes",
               StatusAll);

    // byte 0 without its strobe
    reg_write(AxilAddrW'(RegCtrl), 0, AxiRespOkay, 4'b1110);
    reg_expect(AxilAddrW'(RegCtrl), CtrlEnable, "CTRL after a write without byte 0", CtrlEnable);
    reg_write(AxilAddrW'(RegOffset), 5, AxiRespOkay, 4'b1110);
    reg_expect(AxilAddrW'(RegOffset), OffsetReset, "OFFSET after a write without byte 0",
               OffsetMask);
    reg_write(AxilAddrW'(RegIterCap), 9, AxiRespOkay, 4'b1110);
    reg_expect(AxilAddrW'(RegIterCap), IterCapReset, "ITER_CAP after a write without byte 0",
               IterCapMask);
    reg_write(AxilAddrW'(RegIrqEnable), StatusAll, AxiRespOkay, 4'b1110);
    reg_expect(AxilAddrW'(RegIrqEnable), 0, "IRQ_ENABLE after a write without byte 0", StatusAll);
    reg_write(AxilAddrW'(RegStatus), StatusAll, AxiRespOkay, 4'b1110);
    reg_expect(AxilAddrW'(RegStatus), StatusDesc | StatusBlock,
               "STATUS after a clear without byte 0", StatusAll);

    // byte 0 alone, the other bytes carry data that must be dropped
    reg_write(AxilAddrW'(RegCtrl), 32'hFFFF_FF00, AxiRespOkay, 4'b0001);
    reg_expect(AxilAddrW'(RegCtrl), 0, "CTRL after a write of byte 0", CtrlEnable);
    reg_write(AxilAddrW'(RegOffset), 32'h0000_0705, AxiRespOkay, 4'b0001);
    reg_expect(AxilAddrW'(RegOffset), 5, "OFFSET after a write of byte 0", OffsetMask);
    reg_write(AxilAddrW'(RegIterCap), 32'h0000_1F09, AxiRespOkay, 4'b0001);
    reg_expect(AxilAddrW'(RegIterCap), 9, "ITER_CAP after a write of byte 0", IterCapMask);
    reg_write(AxilAddrW'(RegIrqEnable), StatusAll, AxiRespOkay, 4'b0001);
    reg_expect(AxilAddrW'(RegIrqEnable), StatusAll, "IRQ_ENABLE after a write of byte 0",
               StatusAll);
    reg_write(AxilAddrW'(RegStatus), StatusDesc, AxiRespOkay, 4'b0001);
    reg_expect(AxilAddrW'(RegStatus), StatusBlock, "STATUS after a clear of byte 0", StatusAll);
  endtask

  // ===========================================================================
  // Register port timing: inputs change at falling edges only
  // ===========================================================================
  typedef enum int {
    ChannelAw,
    ChannelW,
    ChannelB,
    ChannelAr,
    ChannelR
  } channel_e;

  function automatic logic fired(channel_e channel);
    case (channel)
      ChannelAw: return axil_req.aw_valid && axil_rsp.aw_ready;
      ChannelW:  return axil_req.w_valid && axil_rsp.w_ready;
      ChannelB:  return axil_rsp.b_valid && axil_req.b_ready;
      ChannelAr: return axil_req.ar_valid && axil_rsp.ar_ready;
      default:   return axil_rsp.r_valid && axil_req.r_ready;
    endcase
  endfunction

  // the number of the rising edge, from 1 up to limit, at which the channel transfers, else 0
  task automatic edge_of(channel_e channel, int limit, output int found);
    found = 0;
    for (int count = 1; count <= limit && found == 0; count++) begin
      @(posedge clk);
      if (fired(channel)) found = count;
    end
  endtask

  task automatic port_expect(logic condition, string what);
    if (!condition) fail($sformatf("%s, cycle %0d", what, cycle));
  endtask

  // register model of the random traffic
  typedef struct packed {
    logic [AxilAddrW-1:0] addr;
    logic [31:0]          data;
    logic [3:0]           strb;
  } bus_write_t;

  typedef struct packed {
    logic [31:0] data;
    logic [1:0]  resp;
  } bus_read_t;

  logic [31:0] model_offset;
  logic [31:0] model_cap;
  logic [31:0] model_irq_enable;

  function automatic bus_read_t model_read(logic [AxilAddrW-1:0] addr);
    case ({
      addr[AxilAddrW-1:2], 2'b00
    })
      AxilAddrW'(RegId):        return '{data: IdValue, resp: AxiRespOkay};
      AxilAddrW'(RegOffset):    return '{data: model_offset, resp: AxiRespOkay};
      AxilAddrW'(RegIterCap):   return '{data: model_cap, resp: AxiRespOkay};
      AxilAddrW'(RegStatus):    return '{data: 0, resp: AxiRespOkay};
      AxilAddrW'(RegIrqEnable): return '{data: model_irq_enable, resp: AxiRespOkay};
      AxilAddrW'(RegBlocks):    return '{data: 0, resp: AxiRespOkay};
      default:                  return '{data: 0, resp: AxiRespSlverr};
    endcase
  endfunction

  function automatic logic [1:0] model_write(bus_write_t op);
    logic [31:0] byte0;
    byte0 = op.strb[0] ? op.data : 0;
    case ({
      op.addr[AxilAddrW-1:2], 2'b00
    })
      AxilAddrW'(RegOffset): if (op.strb[0]) model_offset = byte0 & OffsetMask;
      AxilAddrW'(RegIterCap): begin
        if (op.strb[0] && (byte0 & IterCapMask) == 0) return AxiRespSlverr;
        if (op.strb[0]) model_cap = byte0 & IterCapMask;
      end
      AxilAddrW'(RegStatus): ;
      AxilAddrW'(RegIrqEnable): if (op.strb[0]) model_irq_enable = byte0 & StatusAll;
      default: return AxiRespSlverr;
    endcase
    return AxiRespOkay;
  endfunction

  function automatic logic [AxilAddrW-1:0] random_address();
    logic [31:0] choices[7] = '{
        RegOffset,
        RegIterCap,
        RegIrqEnable,
        RegStatus,
        RegId,
        RegBlocks,
        32'h01C
    };
    return AxilAddrW'(choices[$urandom_range(6)]) | AxilAddrW'($urandom_range(3));
  endfunction

  task automatic bus_timing();
    localparam int unsigned Accesses = 400;
    localparam int unsigned TrafficCycles = 20_000;
    localparam int unsigned Window = 60;
    int                         found;
    int                         moved_before;
    longint                     cycles_before;
    int                         writes;
    int                         reads;
    bus_write_t                 write_ops       [$];
    logic       [AxilAddrW-1:0] read_ops        [$];
    logic       [AxilAddrW-1:0] aw_queue        [$];
    bus_write_t                 w_queue         [$];
    logic       [          1:0] b_expected      [$];
    bus_read_t                  r_expected      [$];
    bus_read_t                  expected;
    bus_write_t                 op;
    int                         aw_next = 0;
    int                         w_next = 0;
    int                         ar_next = 0;
    int                         b_count = 0;
    int                         r_count = 0;
    int                         refused = 0;
    int                         held_offers = 0;
    int                         pairs = 0;
    logic                       aw_fire;
    logic                       w_fire;
    logic                       b_fire;
    logic                       ar_fire;
    logic                       r_fire;
    logic                       write_now;
    phase = "bus timing";
    repeat (2 * ResetCycles) @(negedge clk);
    drive_on = 1'b1;

    // AW alone, then W, no response held
    moved_before = moved_cycles;
    drive_req.aw_valid = 1'b1;
    drive_req.aw_addr = AxilAddrW'(RegOffset);
    drive_req.w_data = 32'd5;
    drive_req.w_strb = 4'hF;
    edge_of(ChannelAw, 3, found);
    port_expect(found == 1, $sformatf("AW alone taken at edge %0d, expected 1", found));
    @(negedge clk);
    if (found != 0) drive_req.aw_valid = 1'b0;
    drive_req.w_valid = 1'b1;
    edge_of(ChannelW, 3, found);
    port_expect(found == 1, $sformatf("W taken at edge %0d, expected 1", found));
    @(negedge clk);
    drive_req.aw_valid = 1'b0;
    drive_req.w_valid  = 1'b0;

    // write response held, then BREADY raised with no write offered
    port_expect(axil_rsp.b_valid && axil_rsp.b_resp == AxiRespOkay, "write response after W");
    repeat (3) begin
      port_expect(!axil_rsp.aw_ready && !axil_rsp.w_ready, "AW or W ready while B is held");
      @(negedge clk);
    end
    drive_req.b_ready = 1'b1;
    port_expect(!axil_rsp.aw_ready && !axil_rsp.w_ready, "AW or W ready in the cycle B transfers");
    edge_of(ChannelB, 1, found);
    port_expect(found == 1, "write response not taken");
    @(negedge clk);
    drive_req.b_ready = 1'b0;
    port_expect(!axil_rsp.b_valid && axil_rsp.aw_ready && axil_rsp.w_ready,
                "AW and W not ready after B transferred");

    // AR with no response held, then the response held and RREADY raised
    drive_req.ar_valid = 1'b1;
    drive_req.ar_addr  = AxilAddrW'(RegOffset);
    edge_of(ChannelAr, 3, found);
    port_expect(found == 1, $sformatf("AR taken at edge %0d, expected 1", found));
    @(negedge clk);
    drive_req.ar_valid = 1'b0;
    port_expect(axil_rsp.r_valid && axil_rsp.r_data == 32'd5 && axil_rsp.r_resp == AxiRespOkay,
                $sformatf(
                "read of OFFSET: valid %0d data 0x%08h resp %0d, expected 5",
                axil_rsp.r_valid,
                axil_rsp.r_data,
                axil_rsp.r_resp
                ));
    repeat (3) begin
      port_expect(!axil_rsp.ar_ready, "AR ready while R is held");
      @(negedge clk);
    end
    drive_req.r_ready = 1'b1;
    port_expect(!axil_rsp.ar_ready, "AR ready in the cycle R transfers");
    edge_of(ChannelR, 1, found);
    port_expect(found == 1, "read response not taken");
    @(negedge clk);
    drive_req.r_ready = 1'b0;
    port_expect(!axil_rsp.r_valid && axil_rsp.ar_ready, "AR not ready after R transferred");

    // AW, W and AR together: the read returns the value from before the write
    drive_req.aw_valid = 1'b1;
    drive_req.w_valid  = 1'b1;
    drive_req.w_data   = 32'd3;
    drive_req.ar_valid = 1'b1;
    edge_of(ChannelAr, 3, found);
    port_expect(found == 1 && fired(ChannelAw) && fired(ChannelW),
                "AW, W and AR not taken at one edge");
    @(negedge clk);
    drive_req.aw_valid = 1'b0;
    drive_req.w_valid  = 1'b0;
    drive_req.ar_valid = 1'b0;
    port_expect(axil_rsp.r_data == 32'd5 && axil_rsp.b_valid && axil_rsp.b_resp == AxiRespOkay,
                $sformatf(
                "read with its write returned 0x%08h, expected the old value 5", axil_rsp.r_data));
    drive_req.b_ready = 1'b1;
    drive_req.r_ready = 1'b1;
    @(negedge clk);
    drive_req.b_ready = 1'b0;
    drive_req.r_ready = 1'b0;
    $display("bus_timing: directed steps moved an output between edges in %0d cycles",
             moved_cycles - moved_before);

    // back to back, AW and W together, every response taken at once
    writes = 0;
    reads = 0;
    drive_req.aw_valid = 1'b1;
    drive_req.w_valid = 1'b1;
    drive_req.b_ready = 1'b1;
    repeat (Window) begin
      @(posedge clk);
      writes += int'(fired(ChannelAw) && fired(ChannelW));
    end
    @(negedge clk);
    drive_req.aw_valid = 1'b0;
    drive_req.w_valid  = 1'b0;
    repeat (2) @(negedge clk);
    drive_req.b_ready  = 1'b0;
    drive_req.ar_valid = 1'b1;
    drive_req.r_ready  = 1'b1;
    repeat (Window) begin
      @(posedge clk);
      reads += int'(fired(ChannelAr));
    end
    @(negedge clk);
    drive_req.ar_valid = 1'b0;
    repeat (2) @(negedge clk);
    drive_req.r_ready = 1'b0;
    $display("bus_timing: back to back, %0d writes and %0d reads in %0d cycles each", writes,
             reads, Window);
    port_expect(writes == Window / 2 && reads == Window / 2,
                "back-to-back accesses not one every two cycles");

    // random traffic against the register model, responses held at random
    model_offset = 3;
    model_cap = IterCapReset;
    model_irq_enable = 0;
    for (int index = 0; index < Accesses; index++) begin
      op.addr = random_address();
      op.data = $urandom();
      if ($urandom_range(3) == 0) op.data[7:0] = 0;
      op.strb = ($urandom_range(1) == 1) ? 4'hF : 4'($urandom());
      write_ops.push_back(op);
      read_ops.push_back(random_address());
    end
    moved_before  = moved_cycles;
    cycles_before = cycle;
    while ((b_count < Accesses || r_count < Accesses) && cycle - cycles_before < TrafficCycles)
    begin
      @(posedge clk);
      aw_fire = fired(ChannelAw);
      w_fire  = fired(ChannelW);
      b_fire  = fired(ChannelB);
      ar_fire = fired(ChannelAr);
      r_fire  = fired(ChannelR);
      if (axil_rsp.b_valid && !axil_req.b_ready) held_offers += int'(axil_req.aw_valid);
      if (axil_rsp.r_valid && !axil_req.r_ready) held_offers += int'(axil_req.ar_valid);

      // responses first, then the accesses of this edge
      if (r_fire) begin
        r_count++;
        if (r_expected.size() == 0) fail("read response with no read outstanding");
        else begin
          expected = r_expected.pop_front();
          if (axil_rsp.r_data != expected.data || axil_rsp.r_resp != expected.resp)
            fail($sformatf(
                 "read %0d: 0x%08h resp %0d, expected 0x%08h resp %0d",
                 r_count,
                 axil_rsp.r_data,
                 axil_rsp.r_resp,
                 expected.data,
                 expected.resp
                 ));
        end
      end
      if (b_fire) begin
        b_count++;
        if (b_expected.size() == 0) fail("write response with no write outstanding");
        else if (axil_rsp.b_resp != b_expected.pop_front())
          fail($sformatf("write %0d: resp %0d", b_count, axil_rsp.b_resp));
      end
      if ((aw_fire || w_fire) && (axil_rsp.b_valid || b_expected.size() != 0))
        fail("AW or W taken while a write response is owed");
      if (ar_fire && (axil_rsp.r_valid || r_expected.size() != 0))
        fail("AR taken while a read response is owed");
      if (ar_fire) r_expected.push_back(model_read(read_ops[ar_next]));
      write_now = 1'b0;
      if (aw_fire) aw_queue.push_back(write_ops[aw_next].addr);
      if (w_fire) w_queue.push_back(write_ops[w_next]);
      if (aw_queue.size() != 0 && w_queue.size() != 0) begin
        op = w_queue.pop_front();
        op.addr = aw_queue.pop_front();
        b_expected.push_back(model_write(op));
        refused += int'(b_expected[$] != AxiRespOkay);
        write_now = 1'b1;
      end
      pairs += int'(write_now && ar_fire);
      if (aw_fire) aw_next++;
      if (w_fire) w_next++;
      if (ar_fire) ar_next++;

      // inputs for the next edge, each valid held until it transfers
      @(negedge clk);
      if (!drive_req.aw_valid || aw_fire)
        drive_req.aw_valid = aw_next < Accesses && $urandom_range(2) == 0;
      if (!drive_req.w_valid || w_fire)
        drive_req.w_valid = w_next < Accesses && $urandom_range(2) == 0;
      if (!drive_req.ar_valid || ar_fire)
        drive_req.ar_valid = ar_next < Accesses && $urandom_range(2) == 0;
      if (aw_next < Accesses) drive_req.aw_addr = write_ops[aw_next].addr;
      if (w_next < Accesses) begin
        drive_req.w_data = write_ops[w_next].data;
        drive_req.w_strb = write_ops[w_next].strb;
      end
      if (ar_next < Accesses) drive_req.ar_addr = read_ops[ar_next];
      drive_req.b_ready = $urandom_range(3) == 0;
      drive_req.r_ready = $urandom_range(3) == 0;
    end
    drive_req = '0;
    @(negedge clk);
    if (b_count != Accesses || r_count != Accesses)
      fail($sformatf(
           "traffic ended with %0d of %0d writes and %0d of %0d reads answered",
           b_count,
           Accesses,
           r_count,
           Accesses
           ));
    $display("bus_timing: %0d writes (%0d refused), %0d reads, %0d %s, %0d %s", b_count, refused,
             r_count, held_offers, "cycles offered against a held response", pairs,
             "reads taken with a write");
    $display("bus_timing: port outputs moved between edges in %0d of %0d cycles",
             moved_cycles - moved_before, cycle - cycles_before);
    drive_on = 1'b0;
  endtask

  // ===========================================================================
  // Register port timing and access order
  // ===========================================================================
  localparam int unsigned RegsRandomCycles = 20_000;

  task automatic regs_no_comb_path();
    logic [AxilAddrW-1:0] unmapped[4] = '{12'h01C, 12'h030, 12'h100, 12'hFFC};
    phase = "register port timing";
    u_regs.add_rw(AxilAddrW'(RegOffset), OffsetMask, OffsetReset, 0, '1, OffsetMask);
    u_regs.add_rw(AxilAddrW'(RegCtrl), CtrlEnable, 0, 0, '1, CtrlEnable);
    u_regs.add_rw(AxilAddrW'(RegIterCap), IterCapMask, IterCapReset, 1, IterCapMask, IterCapMask);
    u_regs.add_rw(AxilAddrW'(RegStatus), 0, 0, 0, '1, StatusAll);
    u_regs.add_rw(AxilAddrW'(RegIrqEnable), StatusAll, 0, 0, '1, StatusAll);
    u_regs.add_ro(AxilAddrW'(RegId), IdValue);
    u_regs.add_ro(AxilAddrW'(RegBuild), ZMax);
    u_regs.add_ro(AxilAddrW'(RegBlocks), 0);
    u_regs.add_ro(AxilAddrW'(RegFailed), 0);
    u_regs.add_ro(AxilAddrW'(RegIterations), 0);
    u_regs.add_ro(AxilAddrW'(RegDiscarded), 0);
    foreach (unmapped[index]) u_regs.add_unmapped(unmapped[index]);

    u_regs.start();
    u_regs.directed(AxilAddrW'(RegOffset), 32'hA5C3_1E6D);
    u_regs.random_traffic(RegsRandomCycles);
    u_regs.stop();
    u_regs.summary();

    reg_expect(AxilAddrW'(RegOffset), u_regs.value_of(AxilAddrW'(RegOffset)),
               "OFFSET after the traffic", OffsetMask);
    reg_expect(AxilAddrW'(RegIterCap), u_regs.value_of(AxilAddrW'(RegIterCap)),
               "ITER_CAP after the traffic", IterCapMask);
    if (u_regs.moved_cycles != 0) begin
      fail($sformatf(
           "register port outputs moved between clock edges in %0d cycles (%0d of %0d probes)",
           u_regs.moved_cycles,
           u_regs.probes_moved,
           u_regs.probes
           ));
    end
    if (u_regs.errors != 0) fail($sformatf("%0d register access errors", u_regs.errors));
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    string test;
    int    first;
    int    last;
    rst_n   = 1'b0;
    in_req  = '0;
    out_rsp = '0;
    void'($urandom(43));
    u_axil.random_r_ready = 1'b1;
    if (!$value$plusargs("TEST=%s", test)) test = "packets";
    check_header();
    repeat (ResetCycles) @(negedge clk);
    if (test == "partial_writes") begin
      rst_n = 1'b1;
      partial_writes();
      if (failures == 0) $display("PASS partial writes");
    end else if (test == "bus_timing") begin
      rst_n = 1'b1;
      bus_timing();
      if (failures == 0) $display("PASS bus timing");
    end else if (test == "regs_no_comb_path") begin
      rst_n = 1'b1;
      repeat (20) @(negedge clk);
      regs_no_comb_path();
      if (failures == 0) $display("PASS register port timing");
    end else begin
      if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "FAIL no +CASE_DIR");
      read_packets();

      // a register access from inside the reset
      bus_busy = 1'b1;
      fork
        begin
          logic [31:0] data;
          logic [ 1:0] resp;
          u_axil.read_now(AxilAddrW'(RegId), data, resp);
          if (data != IdValue || resp != AxiRespOkay) begin
            fail($sformatf("first read after reset: 0x%08h response %0d", data, resp));
          end
          @(negedge clk);
          bus_busy = 1'b0;
        end
      join_none
      @(negedge clk);
      rst_n = 1'b1;
      repeat (20) @(negedge clk);
      register_rows();

      // disabled: a descriptor waits
      phase = "disabled";
      in_req.tvalid = 1'b1;
      repeat (20) begin
        @(negedge clk);
        if (in_rsp.tready) fail("TREADY while disabled");
      end
      in_req.tvalid = 1'b0;
      reg_write(AxilAddrW'(RegIrqEnable), irq_enable, AxiRespOkay);
      reg_write(AxilAddrW'(RegCtrl), CtrlEnable, AxiRespOkay);

      // segments end at a reset packet or at the last packet
      first = 0;
      while (first < packets.size()) begin
        last = first;
        while (last < packets.size() - 1 && !is_reset(last)) last++;
        abort = 1'b0;
        phase = "packets";
        fork
          send_range(first, last);
          collect_range(first, last);
        join
        if (is_reset(last)) begin
          reset_mid_block(last, last + 1);
        end else begin
          quiet_check(first, last + 1, "at the end");
        end
        first = last + 1;
      end

      $display("packets %0d", packets.size());
      if (failures == 0) $display("PASS %0d packets", packets.size());
    end
    $finish;
  end

endmodule
