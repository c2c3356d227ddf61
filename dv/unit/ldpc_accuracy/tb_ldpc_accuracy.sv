// =============================================================================
// tb_ldpc_accuracy.sv : block errors of mzd_ldpc_top on noisy blocks
// =============================================================================

`ifndef LDPC_ZMAX
`define LDPC_ZMAX 32
`endif

module tb_ldpc_accuracy;
  import mzd_ldpc_pkg::*;

  localparam int unsigned ZMax = `LDPC_ZMAX;
  localparam mzd_ldpc_cfg_t Cfg = '{zmax: ZMax};
  localparam int unsigned StallCycles = 100_000;
  localparam int unsigned NumCodes = 4;

  // register offsets and values from the C header
  `include "ldpc_regs.svh"

  typedef struct {
    string       name;
    real         snr;
    int unsigned blocks;
    int unsigned in_beats;
    int unsigned out_beats;
    int unsigned float_errors;
    int unsigned fixed_errors;
    int unsigned failed;
    int unsigned iterations;
    int unsigned offset;
  } code_t;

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

  mzd_axil_bfm #(
      .req_t(mzd_ldpc_axil_req_t),
      .rsp_t(mzd_ldpc_axil_rsp_t)
  ) u_axil (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (axil_req),
      .rsp_i (axil_rsp)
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

  string  case_dir;
  code_t  codes         [$];
  int     failures = 0;
  longint cycle = 0;
  longint last_beat = 0;
  logic   in_taken;

  // a watchdog on progress rather than on the whole run, which is long
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (out_req.tvalid && out_rsp.tready) last_beat <= cycle;
    if (rst_n && cycle - last_beat > StallCycles) begin
      $fatal(1, "FAIL no output beat for %0d cycles", StallCycles);
    end
  end
  always @(posedge clk) in_taken <= in_req.tvalid && in_rsp.tready;

  function automatic void fail(string message);
    $display("FAIL %s", message);
    failures++;
  endfunction

  function automatic void read_codes();
    int    handle;
    code_t code;
    handle = $fopen({case_dir, "/codes.txt"}, "r");
    if (handle == 0) $fatal(1, "FAIL cannot open %s/codes.txt", case_dir);
    while ($fscanf(
        handle,
        "%s %f %d %d %d %d %d %d %d %d",
        code.name,
        code.snr,
        code.blocks,
        code.in_beats,
        code.out_beats,
        code.float_errors,
        code.fixed_errors,
        code.failed,
        code.iterations,
        code.offset
    ) == 10) begin
      codes.push_back(code);
    end
    $fclose(handle);
    if (codes.size() != NumCodes) $fatal(1, "FAIL %0d codes in %s", codes.size(), case_dir);
    foreach (codes[index]) begin
      if (codes[index].offset != codes[0].offset) $fatal(1, "FAIL codes of different offsets");
    end
  endfunction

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
  // Input blocks of every code, back to back
  // ===========================================================================
  task automatic send_blocks();
    foreach (codes[index]) begin
      int handle;
      handle = $fopen({case_dir, "/", codes[index].name, "_in.txt"}, "r");
      if (handle == 0) $fatal(1, "FAIL cannot open the input of %s", codes[index].name);
      for (int beat = 0; beat < codes[index].blocks * codes[index].in_beats; beat++) begin
        int unsigned last;
        logic [255:0] data;
        void'($fscanf(handle, "%d %h", last, data));
        in_req.tvalid = 1'b1;
        in_req.tdata  = data;
        in_req.tlast  = last[0];
        do @(negedge clk); while (!in_taken);
      end
      $fclose(handle);
    end
    in_req.tvalid = 1'b0;
  endtask

  // ===========================================================================
  // Output blocks: equal to the bit-true model, errors against the info bits
  // ===========================================================================
  task automatic collect_blocks();
    foreach (codes[index]) begin
      int          expected_handle;
      int          info_handle;
      int unsigned rtl_errors = 0;
      expected_handle = $fopen({case_dir, "/", codes[index].name, "_out.txt"}, "r");
      info_handle = $fopen({case_dir, "/", codes[index].name, "_info.txt"}, "r");
      if (expected_handle == 0 || info_handle == 0) begin
        $fatal(1, "FAIL cannot open the output of %s", codes[index].name);
      end
      for (int block = 0; block < codes[index].blocks; block++) begin
        logic block_wrong = 1'b0;
        logic block_error = 1'b0;
        for (int beat = 0; beat < codes[index].out_beats; beat++) begin
          int unsigned dest;
          int unsigned last;
          logic [255:0] data;
          logic [255:0] info;
          void'($fscanf(expected_handle, "%d %d %h", dest, last, data));
          if (beat > 0) void'($fscanf(info_handle, "%h", info));
          do @(posedge clk); while (!(out_req.tvalid && out_rsp.tready));
          if (out_req.tdest != DestW'(dest) || out_req.tlast != last[0]
              || out_req.tdata != data) begin
            block_wrong = 1'b1;
          end
          if (beat > 0 && out_req.tdata != info) block_error = 1'b1;
        end
        if (block_wrong) begin
          fail($sformatf("%s block %0d differs from the bit-true model", codes[index].name, block));
        end
        rtl_errors += block_error;
      end
      $fclose(expected_handle);
      $fclose(info_handle);
      $display(
          "FIGURE ldpc_accuracy rtl %s Es/N0 %0.1f dB, blocks 0 to %0d: block errors float %0d, bit-true %0d, RTL %0d",
          codes[index].name, codes[index].snr, codes[index].blocks - 1, codes[index].float_errors,
          codes[index].fixed_errors, rtl_errors);
      if (rtl_errors != codes[index].fixed_errors) begin
        fail($sformatf(
             "%s: RTL block errors %0d, bit-true %0d",
             codes[index].name,
             rtl_errors,
             codes[index].fixed_errors
             ));
      end
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    int unsigned blocks = 0;
    int unsigned failed = 0;
    int unsigned iterations = 0;
    longint      start;
    rst_n   = 1'b0;
    in_req  = '0;
    out_rsp = '0;
    void'($urandom(71));
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "FAIL no +CASE_DIR");
    read_codes();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    reg_write(AxilAddrW'(RegOffset), codes[0].offset);
    reg_write(AxilAddrW'(RegCtrl), CtrlEnable);
    out_rsp.tready = 1'b1;
    start = cycle;
    fork
      send_blocks();
      collect_blocks();
    join

    foreach (codes[index]) begin
      blocks += codes[index].blocks;
      failed += codes[index].failed;
      iterations += codes[index].iterations;
    end
    reg_expect(AxilAddrW'(RegBlocks), blocks, "BLOCKS");
    reg_expect(AxilAddrW'(RegFailed), failed, "FAILED");
    reg_expect(AxilAddrW'(RegIterations), iterations, "ITERATIONS");
    $display("%0d blocks in %0d cycles", blocks, cycle - start);
    if (failures == 0) $display("PASS %0d blocks of %0d codes", blocks, codes.size());
    $finish;
  end

endmodule
