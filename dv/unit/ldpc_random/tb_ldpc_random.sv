// =============================================================================
// tb_ldpc_random.sv : random packets and throughput of mzd_ldpc_top
// =============================================================================

`ifndef LDPC_ZMAX
`define LDPC_ZMAX 384
`endif

module tb_ldpc_random;
  import mzd_ldpc_pkg::*;

  localparam int unsigned ZMax = `LDPC_ZMAX;
  localparam mzd_ldpc_cfg_t Cfg = '{zmax: ZMax};
  localparam longint IdleLimit = 200_000;
  localparam int unsigned SettleCycles = 100;
  localparam int unsigned ThroughputSkip = 3;
  localparam int unsigned StallMax = 4000;
  localparam int unsigned StallGapMax = 20000;
  localparam int unsigned DisablePct = 3;
  localparam int unsigned DisableCycles = 60;
  localparam int unsigned ThroughputIterations = 8;
  localparam real ThroughputTarget = 6.0;

  `include "ldpc_regs.svh"

  typedef struct {
    string       kind;
    int unsigned offset;
    int unsigned cap;
    int unsigned gap_pct;
    int unsigned ready_pct;
    int unsigned in_beats;
    int unsigned out_beats;
    int unsigned counted;
    int unsigned failed;
    int unsigned iterations;
  } packet_t;

  typedef struct {
    int unsigned      packet;
    logic [DestW-1:0] dest;
    logic             last;
    logic [BeatW-1:0] data;
  } out_beat_t;

  // ===========================================================================
  // Clock, reset and design
  // ===========================================================================

  logic clk = 1'b0;
  // reset falls at time zero as an event, so the synchronizer resets before
  // the first edge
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

  // ===========================================================================
  // Bus models
  // ===========================================================================

  // The shared stream source carries a TDEST and input credits that this
  // port lacks, so it runs with credits ignored and its TDEST unconnected.
  mzd_pkg::mzd_axis_in_req_t src_req;
  mzd_pkg::mzd_axis_in_rsp_t src_rsp;
  mzd_pkg::mzd_dcredit_req_t sink_credit_req;

  mzd_axis_src_bfm #(
      .NumDest(1)
  ) u_src (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_o       (src_req),
      .rsp_i       (src_rsp),
      .credit_req_i('0),
      .credit_rsp_o()
  );

  assign in_req.tvalid  = src_req.tvalid;
  assign in_req.tdata   = src_req.tdata;
  assign in_req.tlast   = src_req.tlast;
  assign src_rsp.tready = in_rsp.tready;

  // The sink only drives TREADY here. Its records keep three beats of a
  // detector packet, so every beat is compared by the monitor below.
  mzd_ldpc_axis_out_rsp_t sink_rsp;
  logic                   out_stall = 1'b0;

  mzd_axis_sink_bfm #(
      .req_t  (mzd_ldpc_axis_out_req_t),
      .rsp_t  (mzd_ldpc_axis_out_rsp_t),
      .NumDest(4)
  ) u_sink (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_i        (out_req),
      .rsp_o        (sink_rsp),
      .dcredit_req_o(sink_credit_req),
      .dcredit_rsp_i('0)
  );

  // long output stalls on top of the sink's random TREADY
  assign out_rsp.tready = sink_rsp.tready && !out_stall;

  mzd_axil_bfm #(
      .req_t(mzd_ldpc_axil_req_t),
      .rsp_t(mzd_ldpc_axil_rsp_t)
  ) u_axil (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (axil_req),
      .rsp_i (axil_rsp)
  );

  // ===========================================================================
  // Case files
  // ===========================================================================

  string                 case_dir;
  bit                    throughput;
  bit                    verbose;
  packet_t               packets           [$];
  logic                  in_lasts          [$];
  logic      [BeatW-1:0] in_data           [$];
  out_beat_t             expected          [$];
  int                    failures = 0;
  longint                cycle = 0;
  longint                last_activity = 0;

  function automatic void fail(string message);
    $display("FAIL %s", message);
    failures++;
  endfunction

  function automatic void read_case();
    int                      handle;
    packet_t                 p;
    int unsigned             packet;
    int unsigned             dest;
    int unsigned             last;
    logic        [BeatW-1:0] data;
    handle = $fopen({case_dir, "/packets.txt"}, "r");
    if (handle == 0) $fatal(1, "FAIL cannot open %s/packets.txt", case_dir);
    while ($fscanf(
        handle,
        "%s %d %d %d %d %d %d %d %d %d",
        p.kind,
        p.offset,
        p.cap,
        p.gap_pct,
        p.ready_pct,
        p.in_beats,
        p.out_beats,
        p.counted,
        p.failed,
        p.iterations
    ) == 10) begin
      packets.push_back(p);
    end
    $fclose(handle);
    if (packets.size() == 0) $fatal(1, "FAIL no packets in %s", case_dir);

    handle = $fopen({case_dir, "/in.txt"}, "r");
    if (handle == 0) $fatal(1, "FAIL cannot open %s/in.txt", case_dir);
    while ($fscanf(
        handle, "%d %h", last, data
    ) == 2) begin
      in_lasts.push_back(last[0]);
      in_data.push_back(data);
    end
    $fclose(handle);

    handle = $fopen({case_dir, "/out.txt"}, "r");
    if (handle == 0) $fatal(1, "FAIL cannot open %s/out.txt", case_dir);
    while ($fscanf(
        handle, "%d %d %d %h", packet, dest, last, data
    ) == 4) begin
      expected.push_back('{packet: packet, dest: DestW'(dest), last: last[0], data: data});
    end
    $fclose(handle);
  endfunction

  // ===========================================================================
  // Output monitor: every beat against the model
  // ===========================================================================

  int unsigned out_seen = 0;
  int unsigned disabled_holds = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if ((in_req.tvalid && in_rsp.tready) || (out_req.tvalid && out_rsp.tready)) begin
      last_activity <= cycle;
    end
    if (rst_n && out_req.tvalid && out_rsp.tready) begin
      if (expected.size() == 0) begin
        fail($sformatf(
             "output beat %0d past the expected ones: dest %0d last %0d %h",
             out_seen,
             out_req.tdest,
             out_req.tlast,
             out_req.tdata
             ));
      end else begin
        out_beat_t beat;
        beat = expected.pop_front();
        if (out_req.tdest != beat.dest || out_req.tlast != beat.last
            || out_req.tdata != beat.data) begin
          fail($sformatf(
               "packet %0d (%s) output beat %0d: expected dest %0d last %0d %h, seen dest %0d last %0d %h",
               beat.packet,
               packets[beat.packet].kind,
               out_seen,
               beat.dest,
               beat.last,
               beat.data,
               out_req.tdest,
               out_req.tlast,
               out_req.tdata
               ));
        end
      end
      out_seen++;
    end
  end

  // ===========================================================================
  // Input monitor: descriptor times for the throughput figure
  // ===========================================================================

  longint      first_beat_cycle[$];
  int unsigned in_packet = 0;
  int unsigned in_beat = 0;

  always @(posedge clk) begin
    if (rst_n && in_req.tvalid && in_rsp.tready && in_packet < packets.size()) begin
      if (in_beat == 0) begin
        first_beat_cycle.push_back(cycle);
        if (verbose) begin
          $display("cycle %0d: packet %0d (%s) descriptor %h", cycle, in_packet,
                   packets[in_packet].kind, in_req.tdata[159:0]);
        end
      end
      in_beat++;
      if (in_beat == packets[in_packet].in_beats) begin
        in_beat = 0;
        in_packet++;
      end
    end
  end

  always @(posedge clk) begin
    if (cycle - last_activity > IdleLimit) begin
      $fatal(1, "FAIL no transfer for %0d cycles: packets in %0d of %0d, output beats %0d",
             IdleLimit, in_packet, packets.size(), out_seen);
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  task automatic reg_write(logic [AxilAddrW-1:0] addr, logic [31:0] data);
    logic [1:0] resp;
    u_axil.write(addr, data, resp);
    if (resp != AxiRespOkay) fail($sformatf("write 0x%03h: response %0d", addr, resp));
  endtask

  task automatic reg_expect(logic [AxilAddrW-1:0] addr, logic [31:0] value, string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    u_axil.read(addr, data, resp);
    if (resp != AxiRespOkay || data != value) begin
      fail($sformatf("%s: read 0x%08h response %0d, expected 0x%08h", what, data, resp, value));
    end
  endtask

  // ===========================================================================
  // Input packets
  // ===========================================================================

  task automatic push_packet(int unsigned index, ref int unsigned beat);
    for (int i = 0; i < packets[index].in_beats; i++) begin
      u_src.push_beat(0, '0, in_lasts[beat], in_data[beat]);
      beat++;
    end
  endtask

  task automatic wait_input_drained();
    do @(posedge clk); while (u_src.backlog(0) != 0 || src_req.tvalid);
  endtask

  // Registers change only while no beat is queued, so each packet's
  // descriptor meets the values that the case file gives it.
  task automatic send_random();
    int unsigned beat = 0;
    int unsigned offset = OffsetReset;
    int unsigned cap = IterCapReset;
    foreach (packets[index]) begin
      wait_input_drained();
      if (packets[index].offset != offset) begin
        offset = packets[index].offset;
        reg_write(AxilAddrW'(RegOffset), offset);
      end
      if (packets[index].cap != cap) begin
        cap = packets[index].cap;
        reg_write(AxilAddrW'(RegIterCap), cap);
      end
      u_src.gap_pct = packets[index].gap_pct;
      u_sink.ready_pct = packets[index].ready_pct;

      // A lost packet's beats are not descriptors, so it is never held this way.
      if (packets[index].kind != "victim" && $urandom_range(99) < DisablePct) begin
        hold_disabled(index, beat);
      end else begin
        push_packet(index, beat);
      end
    end
    wait_input_drained();
  endtask

  // CTRL.ENABLE clear: the descriptor waits until the block is enabled again
  task automatic hold_disabled(int unsigned index, ref int unsigned beat);
    reg_write(AxilAddrW'(RegCtrl), 0);
    disabled_holds++;
    push_packet(index, beat);
    repeat (DisableCycles) begin
      @(posedge clk);
      if (in_req.tvalid && in_rsp.tready) begin
        fail($sformatf("packet %0d: a beat taken while CTRL.ENABLE is clear", index));
      end
    end
    reg_write(AxilAddrW'(RegCtrl), CtrlEnable);
  endtask

  // Each group of like blocks starts on an idle decoder, so its steady state
  // does not carry the banks of the previous group.
  task automatic send_back_to_back();
    int unsigned beat = 0;
    u_src.gap_pct = 0;
    u_sink.ready_pct = 100;
    foreach (packets[index]) begin
      if (index > 0 && packets[index].kind != packets[index-1].kind) begin
        wait_input_drained();
        while (expected.size() != 0 && expected[0].packet < index) @(posedge clk);
        repeat (SettleCycles) @(posedge clk);
      end
      push_packet(index, beat);
    end
    wait_input_drained();
  endtask

  // Output stalls of up to StallMax cycles while the input keeps sending
  task automatic stall_output();
    forever begin
      repeat ($urandom_range(StallGapMax, StallGapMax / 4)) @(posedge clk);
      out_stall <= 1'b1;
      repeat ($urandom_range(StallMax, 100)) @(posedge clk);
      out_stall <= 1'b0;
    end
  endtask

  // ===========================================================================
  // Throughput figure
  // ===========================================================================

  // Blocks of a group are alike, so the interval between the descriptors of
  // its later blocks is the steady state. The first ThroughputSkip blocks
  // fill the two banks and wait for the first decode, and are left out.
  task automatic report_throughput();
    int unsigned start = 0;
    while (start < packets.size()) begin
      int unsigned stop = start;
      real         interval;
      real         llrs;
      while (stop + 1 < packets.size() && packets[stop+1].kind == packets[start].kind) stop++;
      if (stop - start < ThroughputSkip + 1) begin
        fail($sformatf("throughput %s: %0d blocks", packets[start].kind, stop - start + 1));
      end else begin
        interval = real'(first_beat_cycle[stop] - first_beat_cycle[start+ThroughputSkip])
            / real'(stop - start - ThroughputSkip);
        llrs = channel_llrs(start);
        $display(
            "FIGURE ldpc_throughput_%s llrs_per_cycle %0.2f cycles_per_block %0.0f cycles_per_iteration %0.1f (blocks %0d to %0d of %0d, descriptors at cycles %0d and %0d)",
            packets[start].kind, llrs / interval, interval, interval / real'(ThroughputIterations),
            ThroughputSkip + 1, stop - start + 1, stop - start + 1,
            first_beat_cycle[start+ThroughputSkip], first_beat_cycle[stop]);
        if (llrs / interval < ThroughputTarget) begin
          fail($sformatf(
               "throughput %s: %0.2f input LLRs per cycle, below %0.1f",
               packets[start].kind,
               llrs / interval,
               ThroughputTarget
               ));
        end
      end
      start = stop + 1;
    end
  endtask

  function automatic real channel_llrs(int unsigned index);
    int unsigned beat = 0;
    for (int i = 0; i < int'(index); i++) beat += packets[i].in_beats;
    return real'(in_data[beat][DescELsb+:EW]);
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    automatic int unsigned blocks = 0;
    automatic int unsigned failed = 0;
    automatic int unsigned iterations = 0;
    automatic int unsigned discarded = 0;
    automatic int unsigned status = 0;
    logic [1:0] resp;
    rst_n = 1'b0;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "FAIL no +CASE_DIR");
    throughput = $test$plusargs("THROUGHPUT");
    verbose = $test$plusargs("VERBOSE");
    read_case();
    u_src.ignore_credits[0] = 1'b1;
    for (int dest = 0; dest < 4; dest++) u_sink.note_loaded(dest, 1 << 30);
    u_sink.ready_pct = 100;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    reg_expect(AxilAddrW'(RegBuild), ZMax, "BUILD");
    u_axil.write(AxilAddrW'(RegIterCap), 0, resp);
    if (resp != AxiRespSlverr) fail($sformatf("ITER_CAP write of 0: response %0d", resp));
    reg_expect(AxilAddrW'(RegIterCap), IterCapReset, "ITER_CAP after a write of 0");
    reg_write(AxilAddrW'(RegIrqEnable), StatusAll);
    reg_write(AxilAddrW'(RegCtrl), CtrlEnable);
    if (throughput) begin
      send_back_to_back();
    end else begin
      fork
        stall_output();
      join_none
      send_random();
    end

    while (expected.size() != 0 && cycle - last_activity < IdleLimit) @(posedge clk);
    u_sink.ready_pct = 100;
    disable fork;
    out_stall <= 1'b0;
    repeat (SettleCycles) @(posedge clk);
    if (expected.size() != 0) begin
      fail($sformatf(
           "%0d expected output beats missing, first of packet %0d (%s)",
           expected.size(),
           expected[0].packet,
           packets[expected[0].packet].kind
           ));
    end

    // counters and sticky status
    foreach (packets[index]) begin
      if (packets[index].counted == 1) begin
        blocks++;
        failed += packets[index].failed;
        iterations += packets[index].iterations;
        status |= 4;
      end else if (packets[index].counted == 2) begin
        discarded++;
        status |= 4;
        status |= (packets[index].kind == "desc") ? 1 : 2;
      end
    end
    reg_expect(AxilAddrW'(RegBlocks), blocks, "BLOCKS");
    reg_expect(AxilAddrW'(RegFailed), failed, "FAILED");
    reg_expect(AxilAddrW'(RegIterations), iterations, "ITERATIONS");
    reg_expect(AxilAddrW'(RegDiscarded), discarded, "DISCARDED");
    reg_expect(AxilAddrW'(RegStatus), status, "STATUS");
    @(negedge clk);
    if (!irq) fail("no interrupt with every STATUS bit enabled");
    reg_write(AxilAddrW'(RegStatus), status);
    reg_expect(AxilAddrW'(RegStatus), 0, "STATUS after clearing");
    @(negedge clk);
    if (irq) fail("interrupt after STATUS was cleared");
    if (u_sink.errors != 0 || u_src.errors != 0) fail("bus model errors");

    if (throughput) report_throughput();
    $display(
        "packets %0d, blocks %0d, failed %0d, discarded %0d, output beats %0d, cycles %0d, held disabled %0d",
        packets.size(), blocks, failed, discarded, out_seen, cycle, disabled_holds);
    if (failures == 0) $display("PASS %0d packets", packets.size());
    $finish;
  end

endmodule
