// =============================================================================
// mzd_ldpc_ratedm.sv : rate recovery, soft combining and APP initialization
// =============================================================================

module mzd_ldpc_ratedm
  import mzd_ldpc_pkg::*;
#(
    parameter  mzd_ldpc_cfg_t Cfg      = LdpcCfgDefault,
    localparam int unsigned   ZMax     = Cfg.zmax,
    localparam int unsigned   ChWordW  = ZMax * LlrW,
    localparam int unsigned   AppWordW = ZMax * AppW
) (
    input logic clk_i,
    input logic rst_ni,

    // block
    input  logic                         start_i,
    input  mzd_ldpc_desc_t               desc_i,
    output logic                         busy_o,
    output logic                         done_o,
    // CH words written by the block, the others read as zero
    output logic           [ChWords-1:0] ch_written_o,

    // LLR beats: the stored buffer with HARQ_IN, then the channel LLRs
    input  logic             beat_valid_i,
    input  logic [BeatW-1:0] beat_data_i,
    output logic             beat_ready_o,

    // CH words of the bank, one port
    output logic               ch_req_o,
    output logic               ch_we_o,
    output logic [ChAddrW-1:0] ch_addr_o,
    output logic [ChWordW-1:0] ch_wdata_o,
    input  logic [ChWordW-1:0] ch_rdata_i,

    // APP words of the bank, write port
    output logic                app_wr_en_o,
    output logic [    ColW-1:0] app_wr_addr_o,
    output logic [AppWordW-1:0] app_wr_data_o
);

  localparam int unsigned PosW = NcbW;
  localparam int unsigned LaneShiftW = $clog2(ZMax + 1);
  localparam int unsigned BaseW = PosW + 2;

  typedef enum logic [2:0] {
    StIdle,
    StSetup,
    StHarq,
    StChannel,
    StDrain,
    StApp,
    StDone
  } state_e;

  typedef logic [ZMax-1:0][LlrW-1:0] ch_word_t;
  typedef logic [BeatLlrs-1:0][LlrW-1:0] beat_t;

  state_e                                 state_q;
  // verilator lint_off UNUSEDSIGNAL
  // the decoding and output fields are not used here
  mzd_ldpc_desc_t                         desc_q;
  // verilator lint_on UNUSEDSIGNAL
  logic           [     KW-1:0]           k_q;
  logic           [   PosW-1:0]           filler_start_q;
  logic           [   PosW-1:0]           filler_end_q;
  logic           [ChAddrW-1:0]           filler_word_q;

  // k0
  logic                                   k0_done;
  logic                                   setup_done;
  logic           [   PosW-1:0]           start_pos;
  logic           [ChAddrW-1:0]           start_word;

  // walk
  logic                                   walking;
  logic                                   walk_load;
  logic           [   PosW-1:0]           load_pos;
  logic           [ChAddrW-1:0]           load_word;
  logic           [     EW-1:0]           load_count;
  logic           [ChAddrW-1:0]           word_q;
  logic           [     ZW-1:0]           lane_q;
  logic           [   SrcW-1:0]           src_q;
  logic           [   CntW-1:0]           count;
  logic                                   beat_done;
  logic                                   section_done;
  logic                                   new_pass;
  logic                                   segment;

  // placement of a segment into a CH word
  beat_t                                  beat;
  beat_t                                  from_src;
  ch_word_t                               placed;
  logic           [   ZMax-1:0]           placed_mask;

  // assembly and read-modify-write
  logic                                   asm_valid_q;
  logic           [ChAddrW-1:0]           asm_word_q;
  logic           [   ZMax-1:0]           asm_mask_q;
  ch_word_t                               asm_data_q;
  logic                                   merge;
  logic                                   flush;
  logic                                   fl_read_q;
  logic                                   fl_write_q;
  logic           [ChAddrW-1:0]           fl_word_q;
  logic           [   ZMax-1:0]           fl_mask_q;
  ch_word_t                               fl_data_q;
  ch_word_t                               fl_sum;
  logic           [ChWords-1:0]           ch_init_q;
  ch_word_t                               ch_base;

  // APP initialization
  logic           [   ColW-1:0]           col_q;
  logic           [  BaseW-1:0]           col_base_q;
  logic                                   app_issue;
  logic                                   app_valid_q;
  logic           [   ColW-1:0]           app_col_q;
  logic           [  BaseW-1:0]           app_base_q;
  logic                                   app_from_ch_q;
  logic           [   ZMax-1:0][AppW-1:0] app_word;

  // ===========================================================================
  // Block set-up
  // ===========================================================================
  assign setup_done = (state_q == StSetup) && k0_done;

  mzd_ldpc_k0 u_k0 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (state_q == StIdle && start_i),
      .bg2_i       (desc_i.bg2),
      .rv_i        (desc_i.rv),
      .ncb_i       (desc_i.ncb),
      .z_i         (desc_i.z),
      .fillers_i   (desc_i.fillers),
      .done_o      (k0_done),
      .gap_start_o (filler_start_q),
      .gap_end_o   (filler_end_q),
      .gap_word_o  (filler_word_q),
      .start_o     (start_pos),
      .start_word_o(start_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else begin
      unique case (state_q)
        StIdle:    if (start_i) state_q <= StSetup;
        StSetup:   if (setup_done) state_q <= desc_q.harq_in ? StHarq : StChannel;
        StHarq:    if (segment && section_done) state_q <= StChannel;
        StChannel: if (segment && section_done) state_q <= StDrain;
        StDrain:   if (!asm_valid_q && !fl_read_q && !fl_write_q) state_q <= StApp;
        StApp:     if (app_valid_q && app_col_q == ColW'(Bg1Cols - 1)) state_q <= StDone;
        StDone:    state_q <= StIdle;
        default:   state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && start_i) begin
      desc_q <= desc_i;
      k_q    <= k_of(desc_i.bg2, desc_i.z);
    end
  end

  // ===========================================================================
  // Walk: the stored buffer from position 0, then the channel LLRs from k0
  // ===========================================================================
  assign walking   = (state_q == StHarq || state_q == StChannel) && beat_valid_i;
  assign walk_load = setup_done || (segment && section_done && state_q == StHarq);

  always_comb begin
    load_pos   = start_pos;
    load_word  = start_word;
    load_count = desc_q.e;
    if (setup_done && desc_q.harq_in) begin
      load_pos   = '0;
      load_word  = '0;
      load_count = EW'(desc_q.ncb - PosW'(desc_q.fillers));
    end
  end

  mzd_ldpc_walk u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .z_i           (desc_q.z),
      .ncb_i         (desc_q.ncb),
      .gap_start_i   (filler_start_q),
      .gap_end_i     (filler_end_q),
      .gap_end_word_i(filler_word_q),
      .load_i        (walk_load),
      .load_pos_i    (load_pos),
      .load_word_i   (load_word),
      .load_count_i  (load_count),
      .step_i        (segment),
      .word_o        (word_q),
      .lane_o        (lane_q),
      .offset_o      (src_q),
      .count_o       (count),
      .beat_done_o   (beat_done),
      .section_done_o(section_done),
      .new_pass_o    (new_pass)
  );

  // A segment joins the assembly of its word within one pass of the buffer.
  // Any other segment closes the assembly, which waits for a free port.
  assign merge = asm_valid_q && (asm_word_q == word_q) && !new_pass;
  assign segment = walking && (!asm_valid_q || merge || !fl_read_q);
  assign flush = (segment && asm_valid_q && !merge)
                 || (state_q == StDrain && asm_valid_q && !fl_read_q);
  assign beat_ready_o = segment && beat_done;

  // ===========================================================================
  // Placement: LLRs src to src + count - 1 of the beat into lanes lane and up
  // ===========================================================================
  assign beat = beat_data_i;

  mzd_ldpc_shift #(
      .InLanes(BeatLlrs),
      .LaneW  (LlrW),
      .ShiftW (SrcW),
      .Up     (1'b0)
  ) u_from_src (
      .shift_i(src_q),
      .data_i (beat),
      .data_o (from_src)
  );

  mzd_ldpc_shift #(
      .InLanes (BeatLlrs),
      .OutLanes(ZMax),
      .LaneW   (LlrW),
      .ShiftW  (LaneShiftW),
      .Up      (1'b1)
  ) u_to_lane (
      .shift_i(LaneShiftW'(lane_q)),
      .data_i (from_src),
      .data_o (placed)
  );

  for (genvar lane = 0; lane < ZMax; lane++) begin : g_place
    assign placed_mask[lane] = (ZW'(lane) >= lane_q) && (ZW'(lane) < lane_q + ZW'(count));
  end

  // ===========================================================================
  // Assembly and read-modify-write of CH
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_valid_q <= 1'b0;
      fl_read_q   <= 1'b0;
      fl_write_q  <= 1'b0;
      ch_init_q   <= '0;
    end else begin
      fl_read_q  <= flush;
      fl_write_q <= fl_read_q;
      if (state_q == StIdle && start_i) begin
        ch_init_q <= '0;
      end else if (fl_write_q) begin
        ch_init_q[fl_word_q] <= 1'b1;
      end
      if (segment) begin
        asm_valid_q <= 1'b1;
      end else if (flush) begin
        asm_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (flush) begin
      fl_word_q <= asm_word_q;
      fl_mask_q <= asm_mask_q;
      fl_data_q <= asm_data_q;
    end
    if (segment) begin
      asm_word_q <= word_q;
      for (int lane = 0; lane < ZMax; lane++) begin
        if (placed_mask[lane]) begin
          asm_data_q[lane] <= placed[lane];
        end else if (!merge) begin
          asm_data_q[lane] <= '0;
        end
      end
      asm_mask_q <= merge ? (asm_mask_q | placed_mask) : placed_mask;
    end
  end

  // a word never written reads as zero
  assign ch_base = ch_init_q[fl_word_q] ? ch_rdata_i : '0;

  for (genvar lane = 0; lane < ZMax; lane++) begin : g_sum
    logic signed [LlrW:0] sum;
    assign sum = LlrW'(signed'(ch_base[lane])) + (LlrW + 1)'(signed'(fl_data_q[lane]));
    always_comb begin
      if (!fl_mask_q[lane]) begin
        fl_sum[lane] = ch_base[lane];
      end else if (sum > (LlrW + 1)'(LlrMax)) begin
        fl_sum[lane] = LlrW'(LlrMax);
      end else if (sum < -(LlrW + 1)'(LlrMax)) begin
        fl_sum[lane] = LlrW'(-LlrMax);
      end else begin
        fl_sum[lane] = sum[LlrW-1:0];
      end
    end
  end

  // ===========================================================================
  // APP initialization: punctured columns at 0, fillers at the largest value
  // ===========================================================================
  assign app_issue = (state_q == StApp) && (col_q < ColW'(Bg1Cols));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      app_valid_q <= 1'b0;
    end else begin
      app_valid_q <= app_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StDrain) begin
      col_q      <= '0;
      col_base_q <= '0;
    end else if (app_issue) begin
      col_q      <= col_q + 1'b1;
      col_base_q <= col_base_q + BaseW'(desc_q.z);
    end
    if (app_issue) begin
      app_col_q     <= col_q;
      app_base_q    <= col_base_q;
      app_from_ch_q <= (col_q >= ColW'(2)) && ch_init_q[ChAddrW'(col_q-ColW'(2))];
    end
  end

  for (genvar lane = 0; lane < ZMax; lane++) begin : g_app
    logic [BaseW-1:0] bit_index;
    assign bit_index = app_base_q + BaseW'(lane);
    always_comb begin
      if (ZW'(lane) >= desc_q.z || app_col_q < ColW'(2)) begin
        app_word[lane] = '0;
      end else if (bit_index >= BaseW'(k_q) - BaseW'(desc_q.fillers) && bit_index < BaseW'(k_q)) begin
        app_word[lane] = AppW'(AppMax);
      end else if (app_from_ch_q) begin
        app_word[lane] = AppW'(signed'(ch_rdata_i[lane*LlrW+:LlrW]));
      end else begin
        app_word[lane] = '0;
      end
    end
  end

  // ===========================================================================
  // Ports
  // ===========================================================================
  always_comb begin
    ch_req_o   = 1'b0;
    ch_we_o    = 1'b0;
    ch_addr_o  = fl_word_q;
    ch_wdata_o = fl_sum;
    if (fl_read_q) begin
      ch_req_o = 1'b1;
    end else if (fl_write_q) begin
      ch_req_o = 1'b1;
      ch_we_o  = 1'b1;
    end else if (app_issue && col_q >= ColW'(2)) begin
      ch_req_o  = 1'b1;
      ch_addr_o = ChAddrW'(col_q - ColW'(2));
    end
  end

  assign app_wr_en_o   = app_valid_q;
  assign app_wr_addr_o = app_col_q;
  assign app_wr_data_o = app_word;
  assign busy_o        = (state_q != StIdle);
  assign ch_written_o  = ch_init_q;
  assign done_o        = (state_q == StDone);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // each lane of an assembly is written once
  a_lane_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      segment && merge |-> (asm_mask_q & placed_mask) == '0);

  a_port_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fl_read_q && fl_write_q));

  a_no_flush_in_app :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StApp |-> !fl_read_q && !fl_write_q && !asm_valid_q);
`endif

endmodule
