// =============================================================================
// tb_ldpc_decode.sv : the decode path against the bit-true model, end to end
// =============================================================================

`ifndef LDPC_ZMAX
`define LDPC_ZMAX 384
`endif

module tb_ldpc_decode;
  import mzd_ldpc_pkg::*;

  localparam int unsigned ZMax = `LDPC_ZMAX;
  localparam mzd_ldpc_cfg_t Cfg = '{zmax: ZMax};
  localparam int unsigned MaxBeats = 16384;
  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned Groups = 5;
  localparam real MinRate = 6.0;

  typedef struct {
    string       name;
    int unsigned bg2;
    int unsigned z;
    int unsigned set;
    int unsigned layers;
    int unsigned fillers;
    int unsigned ncb;
    int unsigned rv;
    int unsigned e;
    int unsigned iterations;
    int unsigned early;
    int unsigned crc;
    int unsigned harq_in;
    int unsigned harq_out;
    int unsigned soft_out;
    int unsigned offset;
    int unsigned tag;
    int unsigned in_beats;
    int unsigned out_beats;
    int unsigned measured;
  } block_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Decode path
  // ===========================================================================
  logic                               desc_valid;
  mzd_ldpc_desc_t                     desc;
  logic                               desc_ready;
  logic                               beat_valid;
  logic                   [BeatW-1:0] beat_data;
  logic                               beat_ready;
  mzd_ldpc_axis_out_req_t             axis_req;
  mzd_ldpc_axis_out_rsp_t             axis_rsp;

  mzd_ldpc_decode #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .job_valid_i        (desc_valid),
      .job_desc_i         (desc),
      .job_desc_error_i   (1'b0),
      .job_ready_o        (desc_ready),
      .beat_valid_i       (beat_valid),
      .beat_data_i        (beat_data),
      .beat_ready_o       (beat_ready),
      .length_error_i     (1'b0),
      .axis_req_o         (axis_req),
      .axis_rsp_i         (axis_rsp),
      // verilator lint_off PINCONNECTEMPTY
      .status_valid_o     (),
      .status_error_o     (),
      .status_failed_o    (),
      .status_iterations_o()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ===========================================================================
  // Cases
  // ===========================================================================
  string  case_dir;
  block_t blocks       [$];
  int     failures = 0;
  longint cycle = 0;
  longint desc_cycle   [$];
  logic   desc_taken;
  logic   beat_taken;

  always @(posedge clk) cycle <= cycle + 1;
  always @(posedge clk) desc_taken <= desc_valid && desc_ready;
  always @(posedge clk) beat_taken <= beat_valid && beat_ready;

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
        "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        b.name,
        b.bg2,
        b.z,
        b.set,
        b.layers,
        b.fillers,
        b.ncb,
        b.rv,
        b.e,
        b.iterations,
        b.early,
        b.crc,
        b.harq_in,
        b.harq_out,
        b.soft_out,
        b.offset,
        b.tag,
        b.in_beats,
        b.out_beats,
        b.measured
    ) == 20) begin
      blocks.push_back(b);
    end
    $fclose(handle);
    if (blocks.size() == 0) $fatal(1, "FAIL no blocks in %s", case_dir);
  endfunction

  // ===========================================================================
  // Input: a descriptor, then the block's beats, gaps only outside the
  // measured blocks; driven at the falling edge
  // ===========================================================================
  task automatic send_block(int unsigned index);
    block_t                  b;
    logic        [BeatW-1:0] beats    [MaxBeats];
    int unsigned             beat = 0;
    b = blocks[index];
    $readmemh($sformatf("%s/block%0d_in.hex", case_dir, index), beats);
    desc            = '0;
    desc.tag        = TagW'(b.tag);
    desc.bg2        = b.bg2[0];
    desc.z          = ZW'(b.z);
    desc.set        = SetW'(b.set);
    desc.layers     = LayerW'(b.layers);
    desc.fillers    = FillerW'(b.fillers);
    desc.ncb        = NcbW'(b.ncb);
    desc.rv         = 2'(b.rv);
    desc.e          = EW'(b.e);
    desc.iterations = IterW'(b.iterations);
    desc.harq_in    = b.harq_in[0];
    desc.harq_out   = b.harq_out[0];
    desc.soft_out   = b.soft_out[0];
    desc.early_term = b.early[0];
    desc.crc        = mzd_ldpc_crc_e'(b.crc);
    desc.offset     = OffsetW'(b.offset);
    if (b.measured == 0) repeat ($urandom_range(3)) @(negedge clk);
    desc_valid = 1'b1;
    do @(negedge clk); while (!desc_taken);
    desc_cycle.push_back(cycle);
    desc_valid = 1'b0;
    while (beat < b.in_beats) begin
      beat_valid = (b.measured != 0) || ($urandom_range(3) != 0);
      beat_data  = beats[beat];
      @(negedge clk);
      if (beat_taken) beat++;
    end
    beat_valid = 1'b0;
  endtask

  // ===========================================================================
  // Output: every beat in order against the model, back-pressure outside the
  // measured blocks
  // ===========================================================================
  task automatic collect_block(int unsigned index);
    block_t              b;
    int                  handle;
    int unsigned         dest;
    int unsigned         last;
    logic        [255:0] data;
    longint              limit;
    b      = blocks[index];
    handle = $fopen($sformatf("%s/block%0d_out.txt", case_dir, index), "r");
    limit  = cycle + WatchdogCycles;
    for (int beat = 0; beat < b.out_beats; beat++) begin
      void'($fscanf(handle, "%d %d %h", dest, last, data));
      forever begin
        axis_rsp.tready = (b.measured != 0) || ($urandom_range(99) >= 30);
        @(posedge clk);
        if (cycle > limit) $fatal(1, "FAIL %s: watchdog at output beat %0d", b.name, beat);
        if (axis_req.tvalid && axis_rsp.tready) break;
        @(negedge clk);
      end
      if (axis_req.tdest != DestW'(dest) || axis_req.tlast != last[0] || axis_req.tdata != data) begin
        fail($sformatf(
             "%s: output beat %0d expected dest %0d last %0d %h, seen dest %0d last %0d %h",
             b.name,
             beat,
             dest,
             last,
             data,
             axis_req.tdest,
             axis_req.tlast,
             axis_req.tdata
             ));
      end
      @(negedge clk);
    end
    $fclose(handle);
  endtask

  // ===========================================================================
  // Sequence and throughput of the measured groups
  // ===========================================================================
  initial begin
    desc_valid = 1'b0;
    desc       = '0;
    beat_valid = 1'b0;
    beat_data  = '0;
    axis_rsp   = '0;
    void'($urandom(41));
    if (!$value$plusargs("CASE_DIR=%s", case_dir)) $fatal(1, "FAIL no +CASE_DIR");
    read_blocks();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    fork
      foreach (blocks[index]) send_block(index);
      foreach (blocks[index]) collect_block(index);
    join
    for (int group = 1; group < Groups; group++) begin
      int     first;
      int     last;
      longint llrs;
      real    rate;
      first = -1;
      last  = -1;
      llrs  = 0;
      foreach (blocks[index]) begin
        // the first two blocks of a group fill the pipeline
        if (blocks[index].measured == group) begin
          if (first < 0) first = index;
          else if (index > first + 1) llrs += blocks[index].e;
          last = index;
        end
      end
      if (first >= 0 && last > first + 1) begin
        rate = real'(llrs) / real'(desc_cycle[last] - desc_cycle[first+1]);
        $display("FIGURE %s to %s: %0.2f input LLRs per cycle, %0d cycles per block",
                 blocks[first+1].name, blocks[last].name, rate,
                 (desc_cycle[last] - desc_cycle[first+1]) / (last - first - 1));
        // the target holds at Z 384, the largest lifting size
        if (blocks[first].z == ZLimit && rate < MinRate) begin
          fail($sformatf(
               "%s: %0.2f input LLRs per cycle, below %0.1f", blocks[first].name, rate, MinRate));
        end
      end
    end
    if (failures == 0) $display("PASS %0d blocks", blocks.size());
    $finish;
  end

endmodule
