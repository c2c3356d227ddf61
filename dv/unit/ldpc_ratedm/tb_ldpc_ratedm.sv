// =============================================================================
// tb_ldpc_ratedm.sv : mzd_ldpc_ratedm against the model's CH and APP words
// =============================================================================

`ifndef LDPC_ZMAX
`define LDPC_ZMAX 384
`endif

module tb_ldpc_ratedm;
  import mzd_ldpc_pkg::*;

  localparam int unsigned ZMax = `LDPC_ZMAX;
  localparam mzd_ldpc_cfg_t Cfg = '{zmax: ZMax};
  localparam int unsigned ChWordW = ZMax * LlrW;
  localparam int unsigned AppWordW = ZMax * AppW;
  localparam int unsigned MaxBeats = 8192;
  localparam int unsigned WatchdogCycles = 100_000;

  typedef struct {
    string       name;
    int unsigned bg2;
    int unsigned z;
    int unsigned ncb;
    int unsigned fillers;
    int unsigned rv;
    int unsigned e;
    int unsigned harq_in;
    int unsigned beats;
  } block_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Unit and the bank memories
  // ===========================================================================
  logic                          start;
  mzd_ldpc_desc_t                desc;
  logic                          busy;
  logic                          done;
  logic                          beat_valid;
  logic           [   BeatW-1:0] beat_data;
  logic                          beat_ready;
  logic                          ch_req;
  logic                          ch_we;
  logic           [ ChAddrW-1:0] ch_addr;
  logic           [ ChWordW-1:0] ch_wdata;
  logic           [ ChWordW-1:0] ch_rdata;
  logic                          app_wr_en;
  logic           [    ColW-1:0] app_wr_addr;
  logic           [AppWordW-1:0] app_wr_data;
  logic                          tb_owns;
  logic                          tb_ch_req;
  logic           [ ChAddrW-1:0] tb_ch_addr;
  logic                          tb_app_rd;
  logic           [    ColW-1:0] tb_app_addr;
  logic           [AppWordW-1:0] app_rd_data;

  mzd_ldpc_ratedm #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_i      (start),
      .desc_i       (desc),
      .busy_o       (busy),
      .done_o       (done),
      .ch_written_o (),
      .beat_valid_i (beat_valid),
      .beat_data_i  (beat_data),
      .beat_ready_o (beat_ready),
      .ch_req_o     (ch_req),
      .ch_we_o      (ch_we),
      .ch_addr_o    (ch_addr),
      .ch_wdata_o   (ch_wdata),
      .ch_rdata_i   (ch_rdata),
      .app_wr_en_o  (app_wr_en),
      .app_wr_addr_o(app_wr_addr),
      .app_wr_data_o(app_wr_data)
  );

  mzd_ram_sp #(
      .Depth(ChWords),
      .Width(ChWordW)
  ) u_ch (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (tb_owns ? tb_ch_req : ch_req),
      .we_i   (tb_owns ? 1'b0 : ch_we),
      .addr_i (tb_owns ? tb_ch_addr : ch_addr),
      .wdata_i(ch_wdata),
      .rdata_o(ch_rdata)
  );

  mzd_ram_1r1w #(
      .Depth(Bg1Cols),
      .Width(AppWordW)
  ) u_app (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .rd_en_i  (tb_app_rd),
      .rd_addr_i(tb_app_addr),
      .rd_data_o(app_rd_data),
      .wr_en_i  (app_wr_en),
      .wr_addr_i(app_wr_addr),
      .wr_data_i(app_wr_data)
  );

  // ===========================================================================
  // Cases
  // ===========================================================================
  string  case_dir;
  block_t blocks          [$];
  int     failures = 0;
  longint cycle = 0;
  longint busy_cycles = 0;
  longint llrs_total = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    $display("FAIL %s", message);
    failures++;
  endfunction

  function automatic void read_blocks();
    int     handle;
    block_t block;
    handle = $fopen({case_dir, "/blocks.txt"}, "r");
    if (handle == 0) $fatal(1, "FAIL cannot open %s/blocks.txt", case_dir);
    while ($fscanf(
        handle,
        "%s %d %d %d %d %d %d %d %d",
        block.name,
        block.bg2,
        block.z,
        block.ncb,
        block.fillers,
        block.rv,
        block.e,
        block.harq_in,
        block.beats
    ) == 9) begin
      blocks.push_back(block);
    end
    $fclose(handle);
    if (blocks.size() == 0) $fatal(1, "FAIL no blocks in %s", case_dir);
  endfunction

  // a beat is taken at the rising edge where valid and ready are both high
  logic taken;
  always @(posedge clk) taken <= beat_valid && beat_ready;

  // beats with random gaps, each held until taken, driven at the falling edge
  task automatic send_beats(int unsigned index);
    logic        [BeatW-1:0] beats    [MaxBeats];
    int unsigned             beat = 0;
    $readmemh($sformatf("%s/block%0d_beats.hex", case_dir, index), beats);
    @(negedge clk);
    while (beat < blocks[index].beats) begin
      beat_valid = ($urandom_range(3) != 0);
      beat_data  = beats[beat];
      @(negedge clk);
      if (taken) beat++;
    end
    beat_valid = 1'b0;
  endtask

  function automatic int value_of(logic [AppW-1:0] bits, int width);
    return (bits[width-1] === 1'b1) ? int'(bits) - (1 << width) : int'(bits);
  endfunction

  task automatic check_words(int unsigned index);
    logic [ ChWordW-1:0] ch_expected [ChWords];
    logic [AppWordW-1:0] app_expected[Bg1Cols];
    logic                written     [ChWords];
    int                  ch_bad = 0;
    int                  app_bad = 0;
    $readmemh($sformatf("%s/block%0d_ch.hex", case_dir, index), ch_expected);
    $readmemh($sformatf("%s/block%0d_app.hex", case_dir, index), app_expected);
    $readmemh($sformatf("%s/block%0d_written.hex", case_dir, index), written);
    @(negedge clk);
    tb_owns = 1'b1;
    // words that the walk does not touch are never written, and read as zero
    // inside the unit, which the APP words show
    for (int word = 0; word < ChWords; word++) begin
      if (!written[word]) continue;
      tb_ch_req  = 1'b1;
      tb_ch_addr = ChAddrW'(word);
      @(negedge clk);
      if (ch_rdata !== ch_expected[word]) begin
        for (int lane = 0; lane < ZMax && ch_bad == 0; lane++) begin
          if (ch_rdata[lane*LlrW+:LlrW] !== ch_expected[word][lane*LlrW+:LlrW]) begin
            fail($sformatf(
                 "%s: CH word %0d lane %0d expected %0d, seen %0d",
                 blocks[index].name,
                 word,
                 lane,
                 signed'(ch_expected[word][lane*LlrW+:LlrW]),
                 signed'(ch_rdata[lane*LlrW+:LlrW])
                 ));
          end
        end
        ch_bad++;
      end
    end
    tb_ch_req = 1'b0;
    for (int word = 0; word < Bg1Cols; word++) begin
      tb_app_rd   = 1'b1;
      tb_app_addr = ColW'(word);
      @(negedge clk);
      if (app_rd_data !== app_expected[word]) begin
        for (int lane = 0; lane < ZMax && app_bad == 0; lane++) begin
          if (app_rd_data[lane*AppW+:AppW] !== app_expected[word][lane*AppW+:AppW]) begin
            fail($sformatf(
                 "%s: APP word %0d lane %0d expected %0d, seen %0d",
                 blocks[index].name,
                 word,
                 lane,
                 signed'(app_expected[word][lane*AppW+:AppW]),
                 signed'(app_rd_data[lane*AppW+:AppW])
                 ));
          end
        end
        app_bad++;
      end
    end
    tb_app_rd = 1'b0;
    tb_owns   = 1'b0;
    if (ch_bad + app_bad != 0) begin
      fail($sformatf("%s: %0d CH and %0d APP words differ", blocks[index].name, ch_bad, app_bad));
    end
  endtask

  task automatic run_block(int unsigned index);
    block_t block;
    longint start_cycle;
    longint limit;
    block        = blocks[index];
    desc         = '0;
    desc.bg2     = block.bg2[0];
    desc.z       = ZW'(block.z);
    desc.ncb     = NcbW'(block.ncb);
    desc.fillers = FillerW'(block.fillers);
    desc.rv      = 2'(block.rv);
    desc.e       = EW'(block.e);
    desc.harq_in = block.harq_in[0];
    start_cycle  = cycle;
    limit        = cycle + WatchdogCycles;
    if (busy) fail($sformatf("%s: busy before the start", block.name));
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    @(negedge clk);
    if (!busy) fail($sformatf("%s: not busy after the start", block.name));
    fork
      send_beats(index);
      begin
        while (!done) begin
          @(posedge clk);
          if (cycle > limit)
            $fatal(1, "FAIL %s: watchdog, no done in %0d cycles", block.name, WatchdogCycles);
        end
      end
    join
    busy_cycles += cycle - start_cycle;
    @(negedge clk);
    if (busy) fail($sformatf("%s: busy after done", block.name));
    llrs_total += block.e + (block.harq_in ? block.ncb - block.fillers : 0);
    check_words(index);
  endtask

  initial begin
    start       = 1'b0;
    desc        = '0;
    beat_valid  = 1'b0;
    beat_data   = '0;
    tb_owns     = 1'b0;
    tb_ch_req   = 1'b0;
    tb_ch_addr  = '0;
    tb_app_rd   = 1'b0;
    tb_app_addr = '0;
    void'($urandom(23));
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "FAIL no +CASE_DIR");
    read_blocks();
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    foreach (blocks[index]) run_block(index);
    $display("FIGURE ratedm: %0d LLRs in %0d cycles with input gaps, %0.2f LLRs per cycle",
             llrs_total, busy_cycles, real'(llrs_total) / busy_cycles);
    if (failures == 0) $display("PASS %0d blocks", blocks.size());
    $finish;
  end

endmodule
