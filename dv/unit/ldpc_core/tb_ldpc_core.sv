// =============================================================================
// tb_ldpc_core.sv : mzd_ldpc_core against the bit-true model
// =============================================================================

`ifndef LDPC_ZMAX
`define LDPC_ZMAX 384
`endif

module tb_ldpc_core;
  import mzd_ldpc_pkg::*;

  localparam int unsigned ZMax = `LDPC_ZMAX;
  localparam mzd_ldpc_cfg_t Cfg = '{zmax: ZMax};
  localparam int unsigned WordW = ZMax * AppW;
  localparam int unsigned Words = Bg1Cols;
  localparam int unsigned MaxBlocks = 64;
  localparam int unsigned WatchdogCycles = 200_000;

  typedef logic [WordW-1:0] word_t;

  typedef struct {
    string       name;
    int unsigned bg2;
    int unsigned z;
    int unsigned set;
    int unsigned layers;
    int unsigned iterations;
    int unsigned early;
    int unsigned offset;
    int unsigned expect_iterations;
    int unsigned expect_parity;
    int unsigned degree0;
    int unsigned measured;
  } block_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Core and two APP banks
  // ===========================================================================
  logic                       start;
  mzd_ldpc_desc_t             desc;
  logic                       busy;
  logic                       done;
  logic           [IterW-1:0] iterations_run;
  logic                       parity;
  logic                       core_rd_en;
  logic           [ ColW-1:0] core_rd_addr;
  word_t                      core_rd_data;
  logic                       core_wr_en;
  logic           [ ColW-1:0] core_wr_addr;
  word_t                      core_wr_data;

  int unsigned                core_bank;
  logic                       tb_rd_en;
  logic           [ ColW-1:0] tb_rd_addr;
  logic                       tb_wr_en;
  logic           [ ColW-1:0] tb_wr_addr;
  word_t                      tb_wr_data;
  word_t                      bank_rd_data   [2];

  mzd_ldpc_core #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .start_i      (start),
      .desc_i       (desc),
      .busy_o       (busy),
      .done_o       (done),
      .iterations_o (iterations_run),
      .parity_o     (parity),
      .app_rd_en_o  (core_rd_en),
      .app_rd_addr_o(core_rd_addr),
      .app_rd_data_i(core_rd_data),
      .app_wr_en_o  (core_wr_en),
      .app_wr_addr_o(core_wr_addr),
      .app_wr_data_o(core_wr_data)
  );

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic core_owns;
    assign core_owns = (core_bank == bank);

    mzd_ram_1r1w #(
        .Depth(Words),
        .Width(WordW)
    ) u_app (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .rd_en_i  (core_owns ? core_rd_en : tb_rd_en),
        .rd_addr_i(core_owns ? core_rd_addr : tb_rd_addr),
        .rd_data_o(bank_rd_data[bank]),
        .wr_en_i  (core_owns ? core_wr_en : tb_wr_en),
        .wr_addr_i(core_owns ? core_wr_addr : tb_wr_addr),
        .wr_data_i(core_owns ? core_wr_data : tb_wr_data)
    );
  end

  assign core_rd_data = bank_rd_data[core_bank];

  // ===========================================================================
  // Cases
  // ===========================================================================
  string  case_dir;
  block_t blocks       [$];
  int     failures = 0;
  longint cycle = 0;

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
        "%s %d %d %d %d %d %d %d %d %d %d %d",
        block.name,
        block.bg2,
        block.z,
        block.set,
        block.layers,
        block.iterations,
        block.early,
        block.offset,
        block.expect_iterations,
        block.expect_parity,
        block.degree0,
        block.measured
    ) == 12) begin
      blocks.push_back(block);
    end
    $fclose(handle);
    if (blocks.size() == 0) $fatal(1, "FAIL no blocks in %s", case_dir);
  endfunction

  // ===========================================================================
  // Bank access from the testbench side
  // ===========================================================================
  task automatic load_bank(int unsigned index);
    word_t words[Words];
    $readmemh($sformatf("%s/block%0d_in.hex", case_dir, index), words);
    for (int word = 0; word < Words; word++) begin
      tb_wr_en   <= 1'b1;
      tb_wr_addr <= ColW'(word);
      tb_wr_data <= words[word];
      @(posedge clk);
    end
    tb_wr_en <= 1'b0;
    // the bank may change hands only away from the edge of the last write
    @(negedge clk);
  endtask

  task automatic check_bank(int unsigned index, int unsigned bank);
    word_t expected[Words];
    int    mismatches = 0;
    $readmemh($sformatf("%s/block%0d_out.hex", case_dir, index), expected);
    for (int word = 0; word < Words; word++) begin
      tb_rd_en   <= 1'b1;
      tb_rd_addr <= ColW'(word);
      @(posedge clk);
      tb_rd_en <= 1'b0;
      @(negedge clk);
      if (bank_rd_data[bank] !== expected[word]) begin
        if (mismatches == 0) begin
          for (int lane = 0; lane < ZMax; lane++) begin
            if (bank_rd_data[bank][lane*AppW+:AppW] !== expected[word][lane*AppW+:AppW]) begin
              fail($sformatf(
                   "%s: APP column %0d lane %0d expected %0d, seen %0d",
                   blocks[index].name,
                   word,
                   lane,
                   signed'(expected[word][lane*AppW+:AppW]),
                   signed'(bank_rd_data[bank][lane*AppW+:AppW])
                   ));
              break;
            end
          end
        end
        mismatches++;
      end
    end
    if (mismatches != 0)
      fail($sformatf("%s: %0d APP words differ", blocks[index].name, mismatches));
  endtask

  // ===========================================================================
  // Decoding
  // ===========================================================================
  longint start_cycle  [MaxBlocks];
  longint done_cycle   [MaxBlocks];
  longint first_write  [MaxBlocks];
  longint layer0_read  [MaxBlocks];
  int     reads_seen;
  int     current = -1;

  // latency L: read of layer 0's last edge to the first write of the block
  always @(posedge clk) begin
    if (rst_n && current >= 0) begin
      if (core_rd_en) begin
        reads_seen++;
        if (reads_seen == blocks[current].degree0) layer0_read[current] = cycle;
      end
      if (core_wr_en && first_write[current] < 0) first_write[current] = cycle;
    end
  end

  task automatic start_block(int unsigned index);
    block_t block;
    block              = blocks[index];
    desc               = '0;
    desc.bg2           = block.bg2[0];
    desc.z             = ZW'(block.z);
    desc.set           = SetW'(block.set);
    desc.layers        = LayerW'(block.layers);
    desc.iterations    = IterW'(block.iterations);
    desc.early_term    = block.early[0];
    desc.offset        = OffsetW'(block.offset);
    core_bank          = index % 2;
    current            = int'(index);
    reads_seen         = 0;
    first_write[index] = -1;
    start_cycle[index] = cycle;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
  endtask

  task automatic wait_done(int unsigned index);
    longint limit;
    limit = cycle + WatchdogCycles;
    while (!done) begin
      @(posedge clk);
      if (cycle > limit)
        $fatal(1, "FAIL %s: watchdog, no done in %0d cycles", blocks[index].name, WatchdogCycles);
    end
    done_cycle[index] = cycle;
    if (int'(iterations_run) != blocks[index].expect_iterations) begin
      fail($sformatf(
           "%s: iterations expected %0d, seen %0d",
           blocks[index].name,
           blocks[index].expect_iterations,
           iterations_run
           ));
    end
    if (parity != blocks[index].expect_parity[0]) begin
      fail($sformatf(
           "%s: parity expected %0d, seen %0d",
           blocks[index].name,
           blocks[index].expect_parity,
           parity
           ));
    end
    @(posedge clk);
  endtask

  // ===========================================================================
  // Sequence: the next block starts as the last one ends, while the
  // testbench checks and reloads the other bank
  // ===========================================================================
  initial begin
    start      = 1'b0;
    desc       = '0;
    tb_rd_en   = 1'b0;
    tb_wr_en   = 1'b0;
    tb_rd_addr = '0;
    tb_wr_addr = '0;
    tb_wr_data = '0;
    core_bank  = 0;
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "FAIL no +CASE_DIR");
    read_blocks();
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    core_bank = 1;
    load_bank(0);
    if (blocks.size() > 1) begin
      core_bank = 0;
      load_bank(1);
    end
    for (int index = 0; index < blocks.size(); index++) begin
      start_block(index);
      fork
        wait_done(index);
        if (index > 0) begin
          check_bank(index - 1, (index - 1) % 2);
          if (index + 1 < blocks.size()) load_bank(index + 1);
        end
      join
    end
    core_bank = blocks.size() % 2;
    check_bank(blocks.size() - 1, (blocks.size() - 1) % 2);

    foreach (blocks[index]) begin
      if (blocks[index].measured != 0) begin
        $display("FIGURE %s: %0d cycles, %0.1f cycles per iteration, L %0d", blocks[index].name,
                 done_cycle[index] - start_cycle[index],
                 real'(done_cycle[index] - start_cycle[index]) / blocks[index].iterations,
                 first_write[index] - layer0_read[index]);
      end
    end
    if (failures == 0) $display("PASS %0d blocks", blocks.size());
    $finish;
  end

endmodule
