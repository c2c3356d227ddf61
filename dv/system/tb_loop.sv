// =============================================================================
// tb_loop.sv : detector and LDPC decoder in a closed loop
// =============================================================================

`ifndef LDPC_ZMAX
`define LDPC_ZMAX 384
`endif

module tb_loop;

  import mzd_pkg::*;

  localparam mzd_cfg_t Cfg = MzdCfgDefault;
  localparam mzd_ldpc_pkg::mzd_ldpc_cfg_t LdpcCfg = '{zmax: `LDPC_ZMAX};
  localparam int unsigned NumDest = 1 << DestW;
  localparam int unsigned RecW = OutBeatW * RecBeatsMax;
  localparam int unsigned BeatW = 256;
  localparam int unsigned BeatLlrs = BeatW / 8;
  localparam int unsigned VectorBits = 24;
  localparam int unsigned Qm = 6;
  localparam realtime HalfPeriod = 1.5625ns;

  // ===========================================================================
  // Registers and cells
  // ===========================================================================

  localparam logic [11:0] CellCtrl = 12'h00;
  localparam logic [11:0] CellState = 12'h04;
  localparam logic [11:0] CellMod = 12'h08;
  localparam logic [11:0] CellK = 12'h0C;
  localparam logic [11:0] CellClip = 12'h14;
  localparam logic [11:0] CellInRing = 12'h1C;
  localparam logic [11:0] CellOutRing = 12'h20;
  localparam logic [11:0] CellStatus = 12'h28;
  localparam logic [11:0] CellServed = 12'h2C;

  localparam logic [11:0] LdpcCtrl = 12'h008;
  localparam logic [11:0] LdpcStatus = 12'h014;
  localparam logic [11:0] LdpcBlocks = 12'h020;
  localparam logic [11:0] LdpcDiscarded = 12'h02C;

  // pass 1 runs on cell 0 and pass 2 on cell 1, each with half of both memories
  localparam int unsigned RingBeats = 512;
  localparam int unsigned Pass2Tag = 32'h8000;

  function automatic logic [11:0] cell_reg(input int unsigned cell_id, input logic [11:0] offset);
    return 12'h100 + 12'(cell_id * 'h40) + offset;
  endfunction

  // ===========================================================================
  // Clock, reset and units
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(HalfPeriod) clk = ~clk;

  mzd_axis_in_req_t                     in_req;
  mzd_axis_in_rsp_t                     in_rsp;
  mzd_credit_req_t                      credit_req;
  mzd_credit_rsp_t                      credit_rsp;
  mzd_axis_out_req_t                    out_req;
  mzd_axis_out_rsp_t                    out_rsp;
  mzd_dcredit_req_t                     dcredit_req;
  mzd_dcredit_rsp_t                     dcredit_rsp;
  mzd_axil_req_t                        axil_req;
  mzd_axil_rsp_t                        axil_rsp;
  logic                                 irq;

  mzd_ldpc_pkg::mzd_ldpc_axis_in_req_t  dec_in_req;
  mzd_ldpc_pkg::mzd_ldpc_axis_in_rsp_t  dec_in_rsp;
  mzd_ldpc_pkg::mzd_ldpc_axis_out_req_t dec_out_req;
  mzd_ldpc_pkg::mzd_ldpc_axis_out_rsp_t dec_out_rsp;
  mzd_ldpc_pkg::mzd_ldpc_axil_req_t     dec_axil_req;
  mzd_ldpc_pkg::mzd_ldpc_axil_rsp_t     dec_axil_rsp;
  logic                                 dec_irq;

  mzd_top #(
      .Cfg(Cfg)
  ) u_detector (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .in_req_i     (in_req),
      .in_rsp_o     (in_rsp),
      .credit_req_o (credit_req),
      .credit_rsp_i (credit_rsp),
      .out_req_o    (out_req),
      .out_rsp_i    (out_rsp),
      .dcredit_req_i(dcredit_req),
      .dcredit_rsp_o(dcredit_rsp),
      .axil_req_i   (axil_req),
      .axil_rsp_o   (axil_rsp),
      .irq_o        (irq)
  );

  mzd_ldpc_top #(
      .Cfg(LdpcCfg)
  ) u_decoder (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .axis_in_req_i (dec_in_req),
      .axis_in_rsp_o (dec_in_rsp),
      .axis_out_req_o(dec_out_req),
      .axis_out_rsp_i(dec_out_rsp),
      .axil_req_i    (dec_axil_req),
      .axil_rsp_o    (dec_axil_rsp),
      .irq_o         (dec_irq)
  );

  mzd_axis_src_bfm #(
      .NumDest(NumDest)
  ) u_src (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_o       (in_req),
      .rsp_i       (in_rsp),
      .credit_req_i(credit_req),
      .credit_rsp_o(credit_rsp)
  );

  mzd_axis_sink_bfm #(
      .NumDest(NumDest)
  ) u_sink (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_i        (out_req),
      .rsp_o        (out_rsp),
      .dcredit_req_o(dcredit_req),
      .dcredit_rsp_i(dcredit_rsp)
  );

  mzd_axil_bfm u_axil (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (axil_req),
      .rsp_i (axil_rsp)
  );

  mzd_axil_bfm #(
      .req_t(mzd_ldpc_pkg::mzd_ldpc_axil_req_t),
      .rsp_t(mzd_ldpc_pkg::mzd_ldpc_axil_rsp_t)
  ) u_dec_axil (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (dec_axil_req),
      .rsp_i (dec_axil_rsp)
  );

  // ===========================================================================
  // Failure reporting and watchdog
  // ===========================================================================

  string           case_dir;
  int              fail_count = 0;
  int unsigned     blocks_done = 0;
  int unsigned     num_blocks = 0;
  longint unsigned cycle = 0;
  longint unsigned timeout = 4_000_000;

  function automatic void fail(input string reason);
    fail_count++;
    if (fail_count <= 20) $display("ERROR %s", reason);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > timeout) begin
      $display("FAIL loop: watchdog after %0d cycles, %0d of %0d blocks decoded", cycle,
               blocks_done, 2 * num_blocks);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Register access
  // ===========================================================================

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    /* verilator no_inline_task */
    logic [1:0] resp;
    u_axil.write(addr, data, resp);
    if (resp != AxiRespOkay) fail($sformatf("detector write 0x%03h got resp %0d", addr, resp));
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] value, input string what);
    /* verilator no_inline_task */
    logic [31:0] data;
    logic [ 1:0] resp;
    u_axil.read(addr, data, resp);
    if (resp != AxiRespOkay || data != value) begin
      fail($sformatf("%s: read 0x%08h resp %0d, expected 0x%08h", what, data, resp, value));
    end
  endtask

  task automatic dec_write(input logic [11:0] addr, input logic [31:0] data);
    /* verilator no_inline_task */
    logic [1:0] resp;
    u_dec_axil.write(addr, data, resp);
    if (resp != AxiRespOkay) fail($sformatf("decoder write 0x%03h got resp %0d", addr, resp));
  endtask

  task automatic dec_expect(input logic [11:0] addr, input logic [31:0] value, input string what);
    /* verilator no_inline_task */
    logic [31:0] data;
    logic [ 1:0] resp;
    u_dec_axil.read(addr, data, resp);
    if (resp != AxiRespOkay || data != value) begin
      fail($sformatf("%s: read 0x%08h resp %0d, expected 0x%08h", what, data, resp, value));
    end
  endtask

  // ===========================================================================
  // Case
  // ===========================================================================

  int unsigned             block_vectors;
  int unsigned             tile_vectors;
  int unsigned             e_bits;
  int unsigned             k_info;
  int unsigned             clip;
  int unsigned             list_size;
  logic        [BeatW-1:0] descriptor;

  // pass 2 input of every block, with a marker beat where a prior record goes
  logic        [BeatW-1:0] pass2_beat    [$];
  bit                      pass2_last    [$];
  bit                      pass2_prior   [$];
  int unsigned             pass2_first   [$];

  task automatic read_case();
    int fd;
    int unsigned block;
    int unsigned kind;
    int unsigned last;
    logic [BeatW-1:0] data;

    fd = $fopen({case_dir, "/loop_cfg.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL loop: missing %s/loop_cfg.txt", case_dir);
    if ($fscanf(
            fd,
            "%d %d %d %d %d %d %d %h",
            num_blocks,
            block_vectors,
            tile_vectors,
            e_bits,
            k_info,
            clip,
            list_size,
            descriptor
        ) != 8) begin
      $fatal(1, "FAIL loop: loop_cfg.txt unreadable");
    end
    $fclose(fd);
    if (block_vectors * VectorBits != e_bits) fail("E is not the bits of the block's vectors");

    fd = $fopen({case_dir, "/det_pass1.hex"}, "r");
    if (fd == 0) $fatal(1, "FAIL loop: missing det_pass1.hex");
    while ($fscanf(fd, "%d %h\n", last, data) == 2) u_src.push_beat(0, 4'd0, last[0], data);
    $fclose(fd);

    fd = $fopen({case_dir, "/det_pass2.hex"}, "r");
    if (fd == 0) $fatal(1, "FAIL loop: missing det_pass2.hex");
    while ($fscanf(
        fd, "%d %d %d %h\n", block, kind, last, data
    ) == 4) begin
      if (block == pass2_first.size()) pass2_first.push_back(pass2_beat.size());
      pass2_beat.push_back(data);
      pass2_last.push_back(last[0]);
      pass2_prior.push_back(kind[0]);
    end
    $fclose(fd);
    pass2_first.push_back(pass2_beat.size());
    if (pass2_first.size() != num_blocks + 1) fail("det_pass2.hex does not hold every block");
  endtask

  // ===========================================================================
  // Glue: detector LLRs to channel LLRs and decoder LLRs to priors
  // ===========================================================================

  // detector bit of e_k: f_n with n = i + j Qm for k = i E/Qm + j
  function automatic int unsigned f_of_e(input int unsigned k);
    return (k / (e_bits / Qm)) + Qm * (k % (e_bits / Qm));
  endfunction

  function automatic int unsigned e_of_f(input int unsigned n);
    return (n % Qm) * (e_bits / Qm) + n / Qm;
  endfunction

  byte              det_llr   [2] [$];
  logic [     23:0] saved_perm[$];
  byte              soft_llr  [$];

  // ===========================================================================
  // Decoder input stream
  // ===========================================================================

  logic [BeatW-1:0] dec_beat_q[$];
  bit               dec_last_q[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_in_req <= '0;
    end else if (!dec_in_req.tvalid || dec_in_rsp.tready) begin
      mzd_ldpc_pkg::mzd_ldpc_axis_in_req_t next;
      next = '0;
      if (dec_beat_q.size() != 0) begin
        next.tvalid = 1'b1;
        next.tdata  = dec_beat_q.pop_front();
        next.tlast  = dec_last_q.pop_front();
      end
      dec_in_req <= next;
    end
  end

  int dec_in_fd;

  task automatic send_block(input int unsigned pass, input int unsigned block);
    /* verilator no_inline_task */
    logic [BeatW-1:0] beat;
    int unsigned base;
    int unsigned beats;
    base = block * e_bits;
    beats = (e_bits + BeatLlrs - 1) / BeatLlrs;
    beat = descriptor;
    beat[15:0] = 16'(block | (pass == 2 ? Pass2Tag : 0));
    dec_beat_q.push_back(beat);
    dec_last_q.push_back(1'b0);
    $fdisplay(dec_in_fd, "%0d %0d %064h", pass, block, beat);
    for (int unsigned index = 0; index < beats; index++) begin
      beat = '0;
      for (int unsigned lane = 0; lane < BeatLlrs; lane++) begin
        int unsigned k;
        k = index * BeatLlrs + lane;
        if (k < e_bits) beat[8*lane+:8] = det_llr[pass-1][base+f_of_e(k)];
      end
      dec_beat_q.push_back(beat);
      dec_last_q.push_back(index == beats - 1);
      $fdisplay(dec_in_fd, "%0d %0d %064h", pass, block, beat);
    end
  endtask

  // ===========================================================================
  // Detector records, one cell per pass
  // ===========================================================================

  int rec_fd;
  longint unsigned pass_end[2];

  task automatic collect_records(input int unsigned pass);
    /* verilator no_inline_task */
    int unsigned cell_id;
    logic [RecW-1:0] rec;
    int beats;
    cell_id = pass - 1;
    for (int unsigned vector = 0; vector < num_blocks * block_vectors; vector++) begin
      int unsigned tile;
      logic [15:0] tag;
      wait (u_sink.rec_q[cell_id].size() != 0);
      rec   = u_sink.rec_q[cell_id].pop_front();
      beats = u_sink.rec_beats_q[cell_id].pop_front();
      tile  = vector / tile_vectors;
      tag   = 16'(tile | (pass == 2 ? Pass2Tag : 0));
      $fdisplay(rec_fd, "%0d %0d %064h", pass, vector, rec[255:0]);
      if (beats != 2 || rec[47:32] != {8'h0e, 8'(vector % tile_vectors)} || rec[63:48] != tag) begin
        fail($sformatf(
             "pass %0d vector %0d: record header %h in %0d beats", pass, vector, rec[63:0], beats));
      end
      if (pass == 1) saved_perm.push_back(rec[23:0]);
      for (int unsigned bit_index = 0; bit_index < VectorBits; bit_index++) begin
        det_llr[pass-1].push_back(byte'(rec[64+8*bit_index+:8]));
      end
      if ((vector + 1) % block_vectors == 0) send_block(pass, vector / block_vectors);
    end
  endtask

  // ===========================================================================
  // Decoder output; a pass 1 result releases the block's pass 2 input
  // ===========================================================================

  int out_fd;
  int prior_fd;

  always @(posedge clk) begin
    if (rst_n && dec_out_req.tvalid && dec_out_rsp.tready) begin
      $fdisplay(out_fd, "%0d %0d %064h", dec_out_req.tdest, dec_out_req.tlast, dec_out_req.tdata);
    end
  end

  task automatic take_beat(output logic [1:0] dest, output logic last,
                           output logic [BeatW-1:0] data);
    /* verilator no_inline_task */
    do @(posedge clk); while (!(dec_out_req.tvalid && dec_out_rsp.tready));
    dest = dec_out_req.tdest;
    last = dec_out_req.tlast;
    data = dec_out_req.tdata;
  endtask

  task automatic release_pass2(input int unsigned block);
    /* verilator no_inline_task */
    int unsigned vector;
    vector = block * block_vectors;
    for (int unsigned index = pass2_first[block]; index < pass2_first[block+1]; index++) begin
      logic [BeatW-1:0] beat;
      beat = pass2_beat[index];
      if (pass2_prior[index]) begin
        int unsigned first;
        first = (vector % block_vectors) * VectorBits;
        beat = '0;
        beat[23:0] = saved_perm[vector];
        for (int unsigned n = 0; n < VectorBits; n++) begin
          beat[24+8*n+:8] = soft_llr[block*e_bits+e_of_f(first+n)];
        end
        $fdisplay(prior_fd, "%0d %064h", vector, beat);
        vector++;
      end
      u_src.push_beat(1, 4'd1, pass2_last[index], beat);
    end
    if (vector != (block + 1) * block_vectors) fail($sformatf("block %0d: prior records", block));
  endtask

  task automatic collect_decoder();
    /* verilator no_inline_task */
    logic [1:0] dest;
    logic last;
    logic [BeatW-1:0] data;
    int unsigned pass1_next = 0;
    int unsigned pass2_next = 0;
    while (blocks_done < 2 * num_blocks) begin
      int unsigned block;
      int unsigned pass;
      int unsigned hard_beats;
      take_beat(dest, last, data);
      block = 32'(data[14:0]);
      pass  = data[15] ? 2 : 1;
      if (dest != 0 || last || data[25:24] != 0 || 32'(data[45:32]) != k_info) begin
        fail($sformatf("decoder status beat %h dest %0d last %0d", data[63:0], dest, last));
      end
      if (block != (pass == 1 ? pass1_next : pass2_next)) begin
        fail($sformatf("pass %0d block %0d out of order", pass, block));
      end
      if (pass == 1) pass1_next++;
      else pass2_next++;
      hard_beats = (k_info + BeatW - 1) / BeatW;
      for (int unsigned index = 0; index < hard_beats; index++) begin
        take_beat(dest, last, data);
        if (dest != 0 || last != (index == hard_beats - 1)) fail("decoder hard-bit framing");
      end
      for (int unsigned index = 0; index < (e_bits + BeatLlrs - 1) / BeatLlrs; index++) begin
        take_beat(dest, last, data);
        if (dest != 1 || last != (index == (e_bits + BeatLlrs - 1) / BeatLlrs - 1)) begin
          fail("decoder soft framing");
        end
        if (pass == 1) begin
          for (int unsigned lane = 0; lane < BeatLlrs; lane++) begin
            if (index * BeatLlrs + lane < e_bits) soft_llr.push_back(byte'(data[8*lane+:8]));
          end
        end
      end
      blocks_done++;
      if (pass == 1) begin
        if (soft_llr.size() != (block + 1) * e_bits) fail("soft LLRs out of step");
        else release_pass2(block);
      end
      if (pass1_next == num_blocks && pass == 1) pass_end[0] = cycle;
      if (pass2_next == num_blocks && pass == 2) pass_end[1] = cycle;
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic configure_cell(input int unsigned cell_id);
    reg_write(cell_reg(cell_id, CellInRing), 32'(cell_id * RingBeats) | (32'(RingBeats) << 16));
    reg_write(cell_reg(cell_id, CellOutRing), 32'(cell_id * RingBeats) | (32'(RingBeats) << 16));
    reg_write(cell_reg(cell_id, CellMod), 32'd2);
    reg_write(cell_reg(cell_id, CellK), 32'(list_size));
    reg_write(cell_reg(cell_id, CellClip), 32'(clip));
    reg_write(cell_reg(cell_id, CellCtrl), 32'h1);
    reg_expect(cell_reg(cell_id, CellState), 32'(CellActive), "STATE after enable");
    u_sink.auto_return[cell_id] = 1'b1;
    u_sink.grant(cell_id, RingBeats);
  endtask

  initial begin
    longint unsigned start;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "FAIL loop: no +CASE_DIR");
    void'($value$plusargs("TIMEOUT=%d", timeout));
    read_case();
    rec_fd    = $fopen({case_dir, "/rtl_records.txt"}, "w");
    dec_in_fd = $fopen({case_dir, "/rtl_decoder_in.txt"}, "w");
    out_fd    = $fopen({case_dir, "/rtl_decoder_out.txt"}, "w");
    prior_fd  = $fopen({case_dir, "/rtl_priors.txt"}, "w");
    u_sink.ready_pct = 100;
    u_sink.grant_gap_pct = 0;
    dec_out_rsp.tready = 1'b1;

    // Reset is asserted after time 0 so that the asynchronous resets see an edge.
    #(HalfPeriod / 2);
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    configure_cell(0);
    configure_cell(1);
    dec_write(LdpcCtrl, 32'h1);
    $display("loop: %0d blocks of %0d vectors, tiles of %0d, E %0d, K' %0d, ZMAX %0d", num_blocks,
             block_vectors, tile_vectors, e_bits, k_info, `LDPC_ZMAX);

    start = cycle;
    fork
      collect_records(1);
      collect_records(2);
      collect_decoder();
    join

    // counters
    u_axil.idle(50);
    reg_expect(cell_reg(0, CellServed), 32'(num_blocks * block_vectors), "SERVED of pass 1");
    reg_expect(cell_reg(1, CellServed), 32'(num_blocks * block_vectors), "SERVED of pass 2");
    reg_expect(cell_reg(0, CellStatus), 32'h0, "STATUS of pass 1");
    reg_expect(cell_reg(1, CellStatus), 32'h0, "STATUS of pass 2");
    dec_expect(LdpcBlocks, 32'(2 * num_blocks), "decoder BLOCKS");
    dec_expect(LdpcDiscarded, 32'h0, "decoder DISCARDED");
    if (u_src.backlog(0) != 0 || u_src.backlog(1) != 0) fail("detector input left unsent");
    if (dec_beat_q.size() != 0) fail("decoder input left unsent");
    fail_count += u_src.errors + u_sink.errors;

    $fclose(rec_fd);
    $fclose(dec_in_fd);
    $fclose(out_fd);
    $fclose(prior_fd);
    $display("loop: pass 1 done at cycle %0d, pass 2 at cycle %0d, %0d cycles in all",
             pass_end[0] - start, pass_end[1] - start, cycle - start);
    if (fail_count == 0) $display("SIM-DONE loop");
    else $display("FAIL loop: %0d errors in simulation", fail_count);
    $finish;
  end

endmodule
