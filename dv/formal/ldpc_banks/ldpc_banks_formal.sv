// =============================================================================
// ldpc_banks_formal.sv : proof harness for mzd_ldpc_banks
// =============================================================================

module ldpc_banks_formal
  import mzd_ldpc_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               fill_start_i,
    input logic               fill_done_i,
    input logic [ChWords-1:0] fill_written_i,
    input logic               decode_start_i,
    input logic               decode_done_i,
    input logic               drain_start_i,
    input logic               drain_done_i
);

  localparam mzd_ldpc_cfg_t Cfg = '{zmax: 4};
  localparam int unsigned TagW = 3;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic               fill_ready;
  logic               decode_ready;
  logic               drain_ready;
  logic [ChWords-1:0] drain_written;
  logic               fill_bank;
  logic               decode_bank;
  logic               drain_bank;

  // memory ports are left free, they do not steer the bank states
  mzd_ldpc_banks #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .fill_start_i       (fill_start_i),
      .fill_ready_o       (fill_ready),
      .fill_done_i        (fill_done_i),
      .fill_written_i     (fill_written_i),
      .fill_ch_req_i      (),
      .fill_ch_we_i       (),
      .fill_ch_addr_i     (),
      .fill_ch_wdata_i    (),
      .fill_ch_rdata_o    (),
      .fill_app_wr_en_i   (),
      .fill_app_wr_addr_i (),
      .fill_app_wr_data_i (),
      .decode_ready_o     (decode_ready),
      .decode_start_i     (decode_start_i),
      .decode_done_i      (decode_done_i),
      .core_rd_en_i       (),
      .core_rd_addr_i     (),
      .core_rd_data_o     (),
      .core_wr_en_i       (),
      .core_wr_addr_i     (),
      .core_wr_data_i     (),
      .drain_ready_o      (drain_ready),
      .drain_start_i      (drain_start_i),
      .drain_done_i       (drain_done_i),
      .drain_written_o    (drain_written),
      .drain_app_rd_en_i  (),
      .drain_app_rd_addr_i(),
      .drain_app_rd_data_o(),
      .drain_ch_req_i     (),
      .drain_ch_addr_i    (),
      .drain_ch_rdata_o   (),
      .fill_bank_o        (fill_bank),
      .decode_bank_o      (decode_bank),
      .drain_bank_o       (drain_bank)
  );

  // ===========================================================================
  // Reset and free constants
  // ===========================================================================

  logic live;

  formal_live u_live (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .live_o(live)
  );

  // no reset, so the solver picks the tracked bit of the written mask
  logic [ChAddrW-1:0] tracked_word_q;

  always_ff @(posedge clk_i) begin
    tracked_word_q <= tracked_word_q;
  end

  // ===========================================================================
  // Stage models and block tags
  // ===========================================================================

  logic            fill_busy_q;
  logic            decode_busy_q;
  logic            drain_busy_q;
  logic [TagW-1:0] filled_q;
  logic [TagW-1:0] decoded_q;
  logic [TagW-1:0] drained_q;
  logic [TagW-1:0] fill_count_q;
  logic [TagW-1:0] decode_count_q;
  logic [TagW-1:0] drain_count_q;
  logic [TagW-1:0] tag_q          [2];
  logic [     1:0] held_q;
  logic [     1:0] written_bit_q;
  logic            fill_bank_q;
  logic            decode_bank_q;
  logic            drain_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_busy_q    <= 1'b0;
      decode_busy_q  <= 1'b0;
      drain_busy_q   <= 1'b0;
      filled_q       <= '0;
      decoded_q      <= '0;
      drained_q      <= '0;
      fill_count_q   <= '0;
      decode_count_q <= '0;
      drain_count_q  <= '0;
      tag_q[0]       <= '0;
      tag_q[1]       <= '0;
      held_q         <= '0;
      written_bit_q  <= '0;
      fill_bank_q    <= 1'b0;
      decode_bank_q  <= 1'b0;
      drain_bank_q   <= 1'b0;
    end else begin
      if (fill_start_i) begin
        fill_busy_q       <= 1'b1;
        fill_bank_q       <= fill_bank;
        tag_q[fill_bank]  <= fill_count_q;
        fill_count_q      <= fill_count_q + 1'b1;
        held_q[fill_bank] <= 1'b1;
      end
      if (fill_done_i) begin
        fill_busy_q <= 1'b0;
        filled_q    <= filled_q + 1'b1;
        written_bit_q[fill_bank] <= fill_written_i[tracked_word_q];
      end
      if (decode_start_i) begin
        decode_busy_q  <= 1'b1;
        decode_bank_q  <= decode_bank;
        decode_count_q <= decode_count_q + 1'b1;
      end
      if (decode_done_i) begin
        decode_busy_q <= 1'b0;
        decoded_q     <= decoded_q + 1'b1;
      end
      if (drain_start_i) begin
        drain_busy_q  <= 1'b1;
        drain_bank_q  <= drain_bank;
        drain_count_q <= drain_count_q + 1'b1;
      end
      if (drain_done_i) begin
        drain_busy_q       <= 1'b0;
        drained_q          <= drained_q + 1'b1;
        held_q[drain_bank] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Input assumptions
  // ===========================================================================

  // each stage starts only on its ready and ends only what it started
  always_comb begin
    assume (tracked_word_q < ChAddrW'(ChWords));
    if (live) begin
      if (fill_start_i) assume (fill_ready);
      if (decode_start_i) assume (decode_ready);
      if (drain_start_i) assume (drain_ready);
      if (fill_done_i) assume (fill_busy_q);
      if (decode_done_i) assume (decode_busy_q);
      if (drain_done_i) assume (drain_busy_q);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [TagW-1:0] held_blocks;

  assign held_blocks = fill_count_q - drained_q;

  always_comb begin
    if (live) begin
      // each stage is ready exactly when its next block is waiting
      assert (fill_ready == (!fill_busy_q && held_blocks < TagW'(2)));
      assert (decode_ready == (!decode_busy_q && filled_q != decode_count_q));
      assert (drain_ready == (!drain_busy_q && decoded_q != drain_count_q));

      // a bank is filled only once its last block has drained
      if (fill_start_i) assert (!held_q[fill_bank]);

      // blocks are decoded and drained in the order they were filled
      if (decode_start_i) assert (held_q[decode_bank] && tag_q[decode_bank] == decode_count_q);
      if (drain_start_i) assert (held_q[drain_bank] && tag_q[drain_bank] == drain_count_q);

      // every stage keeps its bank to its end, and no two stages share one
      if (fill_busy_q) assert (fill_bank == fill_bank_q);
      if (decode_busy_q) assert (decode_bank == decode_bank_q);
      if (drain_busy_q) assert (drain_bank == drain_bank_q);
      if (fill_busy_q && decode_busy_q) assert (fill_bank_q != decode_bank_q);
      if (fill_busy_q && drain_busy_q) assert (fill_bank_q != drain_bank_q);
      if (decode_busy_q && drain_busy_q) assert (decode_bank_q != drain_bank_q);
      assert (!(fill_busy_q && decode_busy_q && drain_busy_q));

      // the drain sees the written mask of its own block
      if (drain_busy_q) assert (drain_written[tracked_word_q] == written_bit_q[drain_bank_q]);
    end
  end

  // ===========================================================================
  // Cover
  // ===========================================================================

  always_comb begin
    if (live) begin
      cover (drained_q == TagW'(3));
      cover (fill_busy_q && drain_busy_q);
      cover (fill_busy_q && decode_busy_q && fill_bank_q);
    end
  end

endmodule
