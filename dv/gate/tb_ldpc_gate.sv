// =============================================================================
// tb_ldpc_gate.sv : gate-level testbench of the ZMAX 32 decoder
// =============================================================================

`timescale 1ns / 1ps

module tb_ldpc_gate;

  // ===========================================================================
  // Build and port layout
  // ===========================================================================

  // Icarus cannot read mzd_ldpc_pkg, so the packed port structs are laid out
  // here by hand, most significant field first.
  localparam int ZMax = 32;
  localparam int BeatW = 256;
  localparam int DestW = 2;
  localparam int AddrW = 12;
  localparam int DataW = 32;

  localparam int InReqW = 1 + BeatW + 1;
  localparam int OutReqW = 1 + BeatW + DestW + 1;
  localparam int AxilReqW = 1 + AddrW + 3 + 1 + DataW + 4 + 1 + 1 + AddrW + 3 + 1;
  localparam int AxilRspW = 1 + 1 + 1 + 2 + 1 + 1 + DataW + 2;

  localparam int MaxPackets = 64;
  localparam int MaxBeats = 4096;
  localparam int StatDescBit = 24;
  localparam int StatLengthBit = 25;
  localparam logic [1:0] AxiRespOkay = 2'b00;

  localparam int ResetCycles = 8;
  localparam int QuietEdges = 2;
  localparam int ProgressCycles = 20000;

  localparam realtime HalfPeriod = 1.5625;
  localparam realtime SampleDelay = 0.78;

  // register offsets and values from the C header
  `include "ldpc_regs.svh"

  // ===========================================================================
  // Clock, reset and netlist
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(HalfPeriod) clk = ~clk;

  // driven by the testbench
  logic in_valid = 1'b0;
  logic [BeatW-1:0] in_data = '0;
  logic in_last = 1'b0;
  logic out_ready = 1'b0;
  logic aw_valid = 1'b0;
  logic [AddrW-1:0] aw_addr = '0;
  logic w_valid = 1'b0;
  logic [DataW-1:0] w_data = '0;
  logic b_ready = 1'b0;
  logic ar_valid = 1'b0;
  logic [AddrW-1:0] ar_addr = '0;
  logic r_ready = 1'b0;

  wire [InReqW-1:0] in_req = {in_valid, in_data, in_last};
  wire in_ready;
  wire [OutReqW-1:0] out_req;
  wire [AxilReqW-1:0] axil_req = {
    aw_valid, aw_addr, 3'b000, w_valid, w_data, 4'hF, b_ready, ar_valid, ar_addr, 3'b000, r_ready
  };
  wire [AxilRspW-1:0] axil_rsp;
  wire irq;

  mzd_ldpc_build u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .axis_in_req_i (in_req),
      .axis_in_rsp_o (in_ready),
      .axis_out_req_o(out_req),
      .axis_out_rsp_i(out_ready),
      .axil_req_i    (axil_req),
      .axil_rsp_o    (axil_rsp),
      .irq_o         (irq)
  );

  // output fields
  wire               out_valid = out_req[OutReqW-1];
  wire   [BeatW-1:0] out_data = out_req[OutReqW-2-:BeatW];
  wire   [DestW-1:0] out_dest = out_req[DestW:1];
  wire               out_last = out_req[0];
  wire               aw_ready = axil_rsp[AxilRspW-1];
  wire               w_ready = axil_rsp[AxilRspW-2];
  wire               b_valid = axil_rsp[AxilRspW-3];
  wire   [      1:0] b_resp = axil_rsp[AxilRspW-4-:2];
  wire               ar_ready = axil_rsp[AxilRspW-6];
  wire               r_valid = axil_rsp[AxilRspW-7];
  wire   [DataW-1:0] r_data = axil_rsp[DataW+1:2];
  wire   [      1:0] r_resp = axil_rsp[1:0];

  // ===========================================================================
  // Failure reporting
  // ===========================================================================

  int                fail_count = 0;
  string             first_reason = "";
  int                cycle = 0;
  int                last_progress = 0;

  task automatic fail(input string reason);
    if (fail_count == 0) first_reason = reason;
    fail_count++;
    if (fail_count <= 20) begin
      $display("%t ERROR cycle %0d: %s", $realtime, cycle, reason);
      $fflush;
    end
  endtask

  task automatic finish_test();
    if (fail_count == 0) begin
      $display("PASS ldpc gate (%0d cycles)", cycle);
      $finish;
    end else begin
      $display("FAIL ldpc gate: %s (%0d errors)", first_reason, fail_count);
      $fatal(1, "FAIL ldpc gate");
    end
  endtask

  // Each cycle the testbench drives just after the falling edge and samples a
  // quarter period before the rising edge, because the netlist has no delays.
  task automatic wait_sample();
    @(negedge clk);
    #(SampleDelay);
  endtask

  // ===========================================================================
  // Register access
  // ===========================================================================

  task automatic reg_write(input logic [AddrW-1:0] addr, input logic [31:0] data);
    logic aw_done;
    logic w_done;
    logic b_done;
    @(negedge clk);
    aw_addr  = addr;
    aw_valid = 1'b1;
    w_data   = data;
    w_valid  = 1'b1;
    b_ready  = 1'b1;
    b_done   = 1'b0;
    while (!b_done) begin
      #(SampleDelay);
      aw_done = aw_valid && aw_ready === 1'b1;
      w_done  = w_valid && w_ready === 1'b1;
      b_done  = b_valid === 1'b1;
      if (b_done && b_resp !== AxiRespOkay) begin
        fail($sformatf("write 0x%03h got resp %b", addr, b_resp));
      end
      @(negedge clk);
      if (aw_done) aw_valid = 1'b0;
      if (w_done) w_valid = 1'b0;
    end
    b_ready = 1'b0;
  endtask

  task automatic reg_read(input logic [AddrW-1:0] addr, output logic [31:0] data);
    logic ar_done;
    logic r_done;
    @(negedge clk);
    ar_addr  = addr;
    ar_valid = 1'b1;
    r_ready  = 1'b1;
    r_done   = 1'b0;
    while (!r_done) begin
      #(SampleDelay);
      ar_done = ar_valid && ar_ready === 1'b1;
      r_done  = r_valid === 1'b1;
      if (r_done) begin
        data = r_data;
        if (r_resp !== AxiRespOkay) fail($sformatf("read 0x%03h got resp %b", addr, r_resp));
      end
      @(negedge clk);
      if (ar_done) ar_valid = 1'b0;
    end
    r_ready = 1'b0;
  endtask

  task automatic reg_expect(input logic [AddrW-1:0] addr, input logic [31:0] value,
                            input logic [31:0] mask, input string what);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (value & mask)) begin
      fail($sformatf("%s: read 0x%08h, expected 0x%08h", what, data & mask, value & mask));
    end
  endtask

  // ===========================================================================
  // Case files
  // ===========================================================================

  string             names            [MaxPackets];
  int                offsets          [MaxPackets];
  int                caps             [MaxPackets];
  int                in_beats         [MaxPackets];
  int                out_beats        [MaxPackets];
  int                counted          [MaxPackets];
  int                failed           [MaxPackets];
  int                iterations       [MaxPackets];
  int                packet_count = 0;

  logic  [BeatW-1:0] in_beat_data     [  MaxBeats];
  logic              in_beat_last     [  MaxBeats];
  int                in_total = 0;

  logic  [BeatW-1:0] exp_data         [  MaxBeats];
  logic  [DestW-1:0] exp_dest         [  MaxBeats];
  logic              exp_last         [  MaxBeats];
  int                exp_packet       [  MaxBeats];
  int                exp_total = 0;

  task automatic read_case(input string dir);
    int fd;
    int fields;
    int dest;
    int last;
    string name;
    string action;
    logic [BeatW-1:0] data;

    // packet list
    fd = $fopen({dir, "/packets.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", dir, "/packets.txt"});
      finish_test();
    end
    forever begin
      fields = $fscanf(
          fd,
          "%s %d %d %d %d %d %d %d %s\n",
          name,
          offsets[packet_count],
          caps[packet_count],
          in_beats[packet_count],
          out_beats[packet_count],
          counted[packet_count],
          failed[packet_count],
          iterations[packet_count],
          action
      );
      if (fields != 9) break;
      if (action != "-") fail($sformatf("%s: action %s is not replayed here", name, action));
      names[packet_count] = name;
      packet_count++;
    end
    $fclose(fd);
    if (packet_count == 0) fail("no packets in the case");

    // beats of every packet
    for (int p = 0; p < packet_count; p++) begin
      fd = $fopen($sformatf("%s/packet%0d_in.txt", dir, p), "r");
      for (int n = 0; n < in_beats[p]; n++) begin
        if (fd == 0 || $fscanf(fd, "%d %h\n", last, data) != 2) begin
          fail($sformatf("%s: input beat %0d missing", names[p], n));
          break;
        end
        in_beat_data[in_total] = data;
        in_beat_last[in_total] = last[0];
        in_total++;
      end
      if (fd != 0) $fclose(fd);

      fd = $fopen($sformatf("%s/packet%0d_out.txt", dir, p), "r");
      for (int n = 0; n < out_beats[p]; n++) begin
        if (fd == 0 || $fscanf(fd, "%d %d %h\n", dest, last, data) != 3) begin
          fail($sformatf("%s: output beat %0d missing", names[p], n));
          break;
        end
        exp_data[exp_total]   = data;
        exp_dest[exp_total]   = DestW'(dest);
        exp_last[exp_total]   = last[0];
        exp_packet[exp_total] = p;
        exp_total++;
      end
      if (fd != 0) $fclose(fd);
    end
  endtask

  // ===========================================================================
  // Input packets with random gaps
  // ===========================================================================

  int   in_next = 0;
  logic source_on = 1'b0;
  int   offset_now = OffsetReset;
  int   cap_now = IterCapReset;

  task automatic send_packets();
    for (int p = 0; p < packet_count; p++) begin
      // the descriptor takes the registers when it is accepted
      if (offsets[p] != offset_now) begin
        offset_now = offsets[p];
        reg_write(AddrW'(RegOffset), 32'(offset_now));
      end
      if (caps[p] != cap_now) begin
        cap_now = caps[p];
        reg_write(AddrW'(RegIterCap), 32'(cap_now));
      end

      for (int n = 0; n < in_beats[p]; n++) begin
        logic accepted;
        accepted = 1'b0;
        while (!accepted) begin
          @(negedge clk);
          in_valid = ($urandom_range(3) != 0);
          in_data  = in_beat_data[in_next];
          in_last  = in_beat_last[in_next];
          #(SampleDelay);
          accepted = in_valid && in_ready === 1'b1;
        end
        in_next++;
      end
      @(negedge clk);
      in_valid = 1'b0;
    end
  endtask

  // ===========================================================================
  // Output beats in order under random back-pressure
  // ===========================================================================

  int         received = 0;
  logic [2:0] kinds        [MaxPackets];

  // one cycle per pass: sample, then drive after the next falling edge
  always begin
    logic taken;
    #(SampleDelay);
    taken = out_valid === 1'b1 && out_ready;
    if (taken) begin
      last_progress = cycle;
      if (received >= exp_total) begin
        fail($sformatf("output beat past the %0d expected", exp_total));
      end else begin
        if (out_dest !== exp_dest[received] || out_last !== exp_last[received]
            || out_data !== exp_data[received]) begin
          fail($sformatf(
               "%s: output beat %0d expected dest %0d last %0d %h, seen dest %0d last %0d %h",
               names[exp_packet[received]],
               received,
               exp_dest[received],
               exp_last[received],
               exp_data[received],
               out_dest,
               out_last,
               out_data
               ));
        end
        if (received == 0 || exp_packet[received] != exp_packet[received-1]) begin
          kinds[exp_packet[received]] = {
            1'b1, exp_data[received][StatLengthBit], exp_data[received][StatDescBit]
          };
        end
        received++;
        if (received == exp_total || exp_packet[received-1] != exp_packet[received]) begin
          $display("%s: %0d output beats at cycle %0d", names[exp_packet[received-1]],
                   out_beats[exp_packet[received-1]], cycle);
          $fflush;
        end
      end
    end
    @(negedge clk);
    out_ready = source_on && ($urandom_range(99) >= 25);
  end

  // ===========================================================================
  // Control outputs known
  // ===========================================================================

  logic in_reset = 1'b0;
  int since_reset = 0;

  wire [7:0] controls = {in_ready, out_valid, aw_ready, w_ready, b_valid, ar_ready, r_valid, irq};
  wire [6:0] handshakes = controls[7:1];

  always begin
    wait_sample();
    cycle++;
    if (in_valid && in_ready === 1'b1) last_progress = cycle;
    if (source_on && cycle - last_progress > ProgressCycles) begin
      $display("input beats %0d of %0d, output beats %0d of %0d", in_next, in_total, received,
               exp_total);
      fail($sformatf("no stream progress for %0d cycles", ProgressCycles));
      finish_test();
    end
    if (in_reset || since_reset > 0) begin
      if ($isunknown(controls)) begin
        fail($sformatf(
             "control outputs unknown (%b), %0d cycles after reset release", controls, since_reset
             ));
      end
      if ((in_reset || since_reset < QuietEdges) && handshakes != '0) begin
        fail($sformatf("ready or valid high %0d cycles after reset release", since_reset));
      end
      if (out_valid === 1'b1 && $isunknown(out_req)) fail("output beat not known");
      if (r_valid === 1'b1 && (^{r_data, r_resp}) === 1'bx) fail("read response not known");
      if (b_valid === 1'b1 && (^b_resp) === 1'bx) fail("write response not known");
    end
    if (!in_reset && rst_n) since_reset++;
  end

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    string case_dir;
    int blocks;
    int fails;
    int iteration_sum;
    int discarded;
    logic [31:0] status;
    int seed;

    seed = 43;
    void'($urandom(seed));
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) begin
      $display("FAIL ldpc gate: no +CASE_DIR");
      $fatal(1, "no case");
    end
    read_case(case_dir);
    for (int p = 0; p < MaxPackets; p++) kinds[p] = '0;
    $display("case %s: %0d packets, %0d input beats, %0d output beats", case_dir, packet_count,
             in_total, exp_total);

    // reset from unknown flip-flops
    #(HalfPeriod / 2);
    in_reset = 1'b1;
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    repeat (4) @(negedge clk);

    // registers after reset, then enable
    reg_expect(AddrW'(RegId), IdValue, '1, "ID");
    reg_expect(AddrW'(RegBuild), 32'(ZMax), BuildZmaxMask, "BUILD");
    reg_expect(AddrW'(RegCtrl), 0, CtrlEnable, "CTRL after reset");
    reg_expect(AddrW'(RegStatus), 0, StatusAll, "STATUS after reset");
    reg_write(AddrW'(RegIrqEnable), StatusDesc | StatusLength);
    reg_write(AddrW'(RegCtrl), CtrlEnable);
    reg_expect(AddrW'(RegCtrl), CtrlEnable, CtrlEnable, "CTRL set");
    $display("enabled at cycle %0d", cycle);

    // traffic
    source_on = 1'b1;
    last_progress = cycle;
    send_packets();
    wait (received == exp_total);
    repeat (50) @(negedge clk);
    source_on = 1'b0;

    // counters and sticky status
    blocks = 0;
    fails = 0;
    iteration_sum = 0;
    discarded = 0;
    status = 0;
    for (int p = 0; p < packet_count; p++) begin
      if (counted[p] == 1) begin
        blocks++;
        fails += failed[p];
        iteration_sum += iterations[p];
      end else if (counted[p] == 2) begin
        discarded++;
      end
      if (kinds[p][2]) status |= StatusBlock;
      if (kinds[p][0]) status |= StatusDesc;
      if (kinds[p][1]) status |= StatusLength;
    end
    reg_expect(AddrW'(RegBlocks), 32'(blocks), '1, "BLOCKS");
    reg_expect(AddrW'(RegFailed), 32'(fails), '1, "FAILED");
    reg_expect(AddrW'(RegIterations), 32'(iteration_sum), '1, "ITERATIONS");
    reg_expect(AddrW'(RegDiscarded), 32'(discarded), '1, "DISCARDED");
    reg_expect(AddrW'(RegStatus), status, StatusAll, "STATUS");
    repeat (2) @(negedge clk);
    if (irq !== |(status & (StatusDesc | StatusLength))) fail($sformatf("interrupt %b", irq));
    reg_write(AddrW'(RegStatus), StatusAll);
    reg_expect(AddrW'(RegStatus), 0, StatusAll, "STATUS cleared");
    repeat (2) @(negedge clk);
    if (irq !== 1'b0) fail($sformatf("interrupt %b after the clear", irq));
    $display("blocks %0d, failed %0d, iterations %0d, discarded %0d, status 0x%0h", blocks, fails,
             iteration_sum, discarded, status);
    finish_test();
  end

endmodule
