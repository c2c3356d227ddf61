// =============================================================================
// tb_ldpc_egress.sv : mzd_ldpc_egress against the model's output packets
// =============================================================================

`ifndef LDPC_ZMAX
`define LDPC_ZMAX 384
`endif

module tb_ldpc_egress;
  import mzd_ldpc_pkg::*;

  localparam int unsigned ZMax = `LDPC_ZMAX;
  localparam mzd_ldpc_cfg_t Cfg = '{zmax: ZMax};
  localparam int unsigned ChWordW = ZMax * LlrW;
  localparam int unsigned AppWordW = ZMax * AppW;
  localparam int unsigned WatchdogCycles = 100_000;

  typedef struct {
    string       name;
    int unsigned bg2;
    int unsigned z;
    int unsigned ncb;
    int unsigned fillers;
    int unsigned rv;
    int unsigned e;
    int unsigned crc;
    int unsigned soft_out;
    int unsigned harq_out;
    int unsigned tag;
    int unsigned iterations;
    int unsigned parity;
    int unsigned desc_error;
    int unsigned length_error;
    int unsigned beats;
  } block_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Unit and the bank memories
  // ===========================================================================
  logic                                  start;
  mzd_ldpc_desc_t                        desc;
  logic                   [   IterW-1:0] iterations;
  logic                                  parity;
  logic                                  desc_error;
  logic                                  length_error;
  logic                   [ ChWords-1:0] written;
  logic                                  busy;
  logic                                  done;
  logic                                  app_rd_en;
  logic                   [    ColW-1:0] app_rd_addr;
  logic                   [AppWordW-1:0] app_rd_data;
  logic                                  ch_req;
  logic                   [ ChAddrW-1:0] ch_addr;
  logic                   [ ChWordW-1:0] ch_rdata;
  mzd_ldpc_axis_out_req_t                axis_req;
  mzd_ldpc_axis_out_rsp_t                axis_rsp;
  logic                                  tb_app_wr;
  logic                   [    ColW-1:0] tb_app_addr;
  logic                   [AppWordW-1:0] tb_app_data;
  logic                                  tb_ch_req;
  logic                   [ ChAddrW-1:0] tb_ch_addr;
  logic                   [ ChWordW-1:0] tb_ch_data;

  mzd_ldpc_egress #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .start_i            (start),
      .desc_i             (desc),
      .iterations_i       (iterations),
      .parity_i           (parity),
      .desc_error_i       (desc_error),
      .length_error_i     (length_error),
      .ch_written_i       (written),
      .busy_o             (busy),
      .done_o             (done),
      .status_valid_o     (),
      .status_error_o     (),
      .status_failed_o    (),
      .status_iterations_o(),
      .app_rd_en_o        (app_rd_en),
      .app_rd_addr_o      (app_rd_addr),
      .app_rd_data_i      (app_rd_data),
      .ch_req_o           (ch_req),
      .ch_addr_o          (ch_addr),
      .ch_rdata_i         (ch_rdata),
      .axis_req_o         (axis_req),
      .axis_rsp_i         (axis_rsp)
  );

  mzd_ram_1r1w #(
      .Depth(Bg1Cols),
      .Width(AppWordW)
  ) u_app (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .rd_en_i  (app_rd_en),
      .rd_addr_i(app_rd_addr),
      .rd_data_o(app_rd_data),
      .wr_en_i  (tb_app_wr),
      .wr_addr_i(tb_app_addr),
      .wr_data_i(tb_app_data)
  );

  mzd_ram_sp #(
      .Depth(ChWords),
      .Width(ChWordW)
  ) u_ch (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .req_i  (tb_ch_req || ch_req),
      .we_i   (tb_ch_req),
      .addr_i (tb_ch_req ? tb_ch_addr : ch_addr),
      .wdata_i(tb_ch_data),
      .rdata_o(ch_rdata)
  );

  // ===========================================================================
  // Cases
  // ===========================================================================
  string  case_dir;
  block_t blocks             [$];
  int     failures = 0;
  longint cycle = 0;
  int     stall_percent = 30;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    $display("FAIL %s", message);
    failures++;
  endfunction

  function automatic void read_blocks();
    int     handle;
    block_t b;
    handle = $fopen({case_dir, "/blocks.txt"}, "r");
    if (handle == 0) $fatal(1, "FAIL cannot open %s/blocks.txt", case_dir);
    while ($fscanf(
        handle,
        "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        b.name,
        b.bg2,
        b.z,
        b.ncb,
        b.fillers,
        b.rv,
        b.e,
        b.crc,
        b.soft_out,
        b.harq_out,
        b.tag,
        b.iterations,
        b.parity,
        b.desc_error,
        b.length_error,
        b.beats
    ) == 16) begin
      blocks.push_back(b);
    end
    $fclose(handle);
    if (blocks.size() == 0) $fatal(1, "FAIL no blocks in %s", case_dir);
  endfunction

  task automatic load_bank(int unsigned index);
    logic [AppWordW-1:0] app_words[Bg1Cols];
    logic [ ChWordW-1:0] ch_words [ChWords];
    logic                flags    [ChWords];
    $readmemh($sformatf("%s/block%0d_app.hex", case_dir, index), app_words);
    $readmemh($sformatf("%s/block%0d_ch.hex", case_dir, index), ch_words);
    $readmemh($sformatf("%s/block%0d_written.hex", case_dir, index), flags);
    for (int word = 0; word < Bg1Cols; word++) begin
      @(negedge clk);
      tb_app_wr   = 1'b1;
      tb_app_addr = ColW'(word);
      tb_app_data = app_words[word];
      tb_ch_req   = (word < ChWords);
      tb_ch_addr  = ChAddrW'(word);
      tb_ch_data  = (word < ChWords) ? ch_words[word] : '0;
      if (word < ChWords) written[word] = flags[word];
    end
    @(negedge clk);
    tb_app_wr = 1'b0;
    tb_ch_req = 1'b0;
  endtask

  // output beats against the expected list, under random back-pressure
  task automatic collect(int unsigned index);
    int                  handle;
    int unsigned         dest;
    int unsigned         last;
    logic        [255:0] data;
    longint              limit;
    handle = $fopen($sformatf("%s/block%0d_out.txt", case_dir, index), "r");
    limit  = cycle + WatchdogCycles;
    for (int beat = 0; beat < blocks[index].beats; beat++) begin
      void'($fscanf(handle, "%d %d %h", dest, last, data));
      forever begin
        @(negedge clk);
        axis_rsp.tready = ($urandom_range(99) >= stall_percent);
        if (cycle > limit) $fatal(1, "FAIL %s: watchdog at beat %0d", blocks[index].name, beat);
        @(posedge clk);
        if (axis_req.tvalid && axis_rsp.tready) break;
      end
      if (axis_req.tdest != DestW'(dest) || axis_req.tlast != last[0] || axis_req.tdata != data) begin
        fail($sformatf(
             "%s: beat %0d expected dest %0d last %0d %h, seen dest %0d last %0d %h",
             blocks[index].name,
             beat,
             dest,
             last,
             data,
             axis_req.tdest,
             axis_req.tlast,
             axis_req.tdata
             ));
      end
    end
    $fclose(handle);
    @(negedge clk);
    axis_rsp.tready = 1'b1;
    repeat (20) begin
      @(posedge clk);
      if (axis_req.tvalid) begin
        fail($sformatf("%s: beat past the expected %0d", blocks[index].name, blocks[index].beats));
        break;
      end
    end
  endtask

  task automatic run_block(int unsigned index);
    block_t b;
    b = blocks[index];
    load_bank(index);
    desc          = '0;
    desc.tag      = TagW'(b.tag);
    desc.bg2      = b.bg2[0];
    desc.z        = ZW'(b.z);
    desc.ncb      = NcbW'(b.ncb);
    desc.fillers  = FillerW'(b.fillers);
    desc.rv       = 2'(b.rv);
    desc.e        = EW'(b.e);
    desc.crc      = mzd_ldpc_crc_e'(b.crc);
    desc.soft_out = b.soft_out[0];
    desc.harq_out = b.harq_out[0];
    iterations    = IterW'(b.iterations);
    parity        = b.parity[0];
    desc_error    = b.desc_error[0];
    length_error  = b.length_error[0];
    start         = 1'b1;
    @(negedge clk);
    start = 1'b0;
    collect(index);
    if (busy) fail($sformatf("%s: busy after its last beat", b.name));
  endtask

  initial begin
    start        = 1'b0;
    desc         = '0;
    iterations   = '0;
    parity       = 1'b0;
    desc_error   = 1'b0;
    length_error = 1'b0;
    written      = '0;
    axis_rsp     = '0;
    tb_app_wr    = 1'b0;
    tb_app_addr  = '0;
    tb_app_data  = '0;
    tb_ch_req    = 1'b0;
    tb_ch_addr   = '0;
    tb_ch_data   = '0;
    void'($urandom(31));
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "FAIL no +CASE_DIR");
    read_blocks();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    foreach (blocks[index]) run_block(index);
    if (failures == 0) $display("PASS %0d blocks", blocks.size());
    $finish;
  end

endmodule
