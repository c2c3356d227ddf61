// =============================================================================
// mzd_order.sv : MMSE reliability ordering of each vector
// =============================================================================

module mzd_order #(
    parameter mzd_pkg::mzd_cfg_t Cfg = mzd_pkg::MzdCfgDefault
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // jobs
    input  logic                                          job_valid_i,
    input  mzd_pkg::mzd_job_t                             job_i,
    output logic                                          job_ready_o,
    // context stream
    input  logic                                          ctx_valid_i,
    input  mzd_pkg::mzd_ctx_word_t                        ctx_i,
    output logic                                          ctx_ready_o,
    // vector beats
    input  logic                                          beat_valid_i,
    input  logic                   [mzd_pkg::InBeatW-1:0] beat_data_i,
    output logic                                          beat_ready_o,
    // Cholesky job
    output logic                                          chol_job_valid_o,
    output mzd_pkg::mzd_chol_job_t                        chol_job_o,
    input  logic                                          chol_job_ready_i,
    // ordered vectors
    output logic                                          vec_valid_o,
    output mzd_pkg::mzd_ord_vec_t                         vec_o,
    input  logic                                          vec_ready_i
);

  import mzd_pkg::*;
  import mzd_order_pkg::*;

  localparam int unsigned NbitsW = 6;
  localparam int unsigned RecW = 2;
  localparam int unsigned RingCountW = $clog2(OutSlots + 1);
  localparam int unsigned MinInterval = StepsPerVec;

  // ===========================================================================
  // Job slots
  // ===========================================================================
  mzd_job_t              job_q          [2];
  logic     [   IiW-1:0] interval_q     [2];
  logic     [  RecW-1:0] rec_q          [2];
  logic     [NbitsW-1:0] nbits_q        [2];
  logic     [       1:0] slot_valid_q;
  logic     [       1:0] ctx_done_q;
  logic     [       1:0] chol_done_q;
  logic     [       1:0] filled_q;
  logic     [       1:0] issued_q;
  logic                  fill_ptr_q;
  logic                  issue_ptr_q;

  logic                  load_busy;
  logic                  load_done;
  logic                  load_done_slot;
  logic                  chol_sent;
  logic                  chol_sent_slot;
  logic                  slot_filled;
  logic                  slot_filled_id;
  logic                  job_fire;
  logic                  free_valid;
  logic                  free_slot;
  logic                  issue;
  logic                  issue_last;

  assign job_ready_o = !load_busy && !slot_valid_q[fill_ptr_q];
  assign job_fire = job_valid_i && job_ready_o;

  // interval, record beats and bit count of a job
  logic [IiW+4-1:0]  lane_cycles;
  logic [IiW-1:0]    job_interval;
  logic [NbitsW-1:0] job_nbits;
  logic [RecW-1:0]   job_rec;

  always_comb begin
    lane_cycles  = ((IiW + 4)'(job_i.k) << ({1'b0, job_i.bits_axis_m1} + 3'd1)) + (IiW + 4)'(15);
    job_interval = IiW'(lane_cycles >> 4);
    if (job_interval < IiW'(MinInterval)) begin
      job_interval = IiW'(MinInterval);
    end
    job_nbits = (NbitsW'(job_i.nt_m1) + 1'b1) * (NbitsW'(job_i.bits_axis_m1) + 1'b1) << 1;
    job_rec   = RecW'((7'(job_nbits) + 7'd8 + 7'd15) >> 4);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      ctx_done_q   <= '0;
      chol_done_q  <= '0;
      filled_q     <= '0;
      issued_q     <= '0;
      fill_ptr_q   <= 1'b0;
    end else begin
      if (job_fire) begin
        slot_valid_q[fill_ptr_q] <= 1'b1;
        fill_ptr_q               <= !fill_ptr_q;
      end
      if (load_done) begin
        ctx_done_q[load_done_slot] <= 1'b1;
      end
      if (chol_sent) begin
        chol_done_q[chol_sent_slot] <= 1'b1;
      end
      if (slot_filled) begin
        filled_q[slot_filled_id] <= 1'b1;
      end
      if (issue && issue_last) begin
        issued_q[issue_ptr_q] <= 1'b1;
      end
      if (free_valid) begin
        slot_valid_q[free_slot] <= 1'b0;
        ctx_done_q[free_slot]   <= 1'b0;
        chol_done_q[free_slot]  <= 1'b0;
        filled_q[free_slot]     <= 1'b0;
        issued_q[free_slot]     <= 1'b0;
      end
    end
  end

  // The job store is reset because a slot is read, and masked, before its
  // first job, and a power-up X can survive such a mask in the mapped netlist.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < 2; s++) begin
        job_q[s]      <= '0;
        interval_q[s] <= '0;
        rec_q[s]      <= '0;
        nbits_q[s]    <= '0;
      end
    end else if (job_fire) begin
      job_q[fill_ptr_q]      <= job_i;
      interval_q[fill_ptr_q] <= job_interval;
      rec_q[fill_ptr_q]      <= job_rec;
      nbits_q[fill_ptr_q]    <= job_nbits;
    end
  end

  // ===========================================================================
  // Context and beats
  // ===========================================================================
  logic                      h_slot;
  logic   [EntryW-1:0]       h_base;
  lanes_t                    h_lanes;
  logic                      a_slot;
  logic   [  DimW-1:0]       a_col;
  logic   [DimMax-1:0][31:0] a_column;

  mzd_order_ctx #(
      .Cfg(Cfg)
  ) u_ctx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .load_valid_i    (job_fire),
      .load_slot_i     (fill_ptr_q),
      .load_busy_o     (load_busy),
      .load_done_o     (load_done),
      .load_done_slot_o(load_done_slot),
      .ctx_valid_i     (ctx_valid_i),
      .ctx_i           (ctx_i),
      .ctx_ready_o     (ctx_ready_o),
      .chol_job_valid_o(chol_job_valid_o),
      .chol_job_o      (chol_job_o),
      .chol_job_ready_i(chol_job_ready_i),
      .chol_sent_o     (chol_sent),
      .chol_sent_slot_o(chol_sent_slot),
      .h_slot_i        (h_slot),
      .h_base_i        (h_base),
      .h_lanes_o       (h_lanes),
      .a_slot_i        (a_slot),
      .a_col_i         (a_col),
      .a_col_o         (a_column)
  );

  logic           [1:0]              slot_open;
  logic           [1:0][        2:0] slot_vec_beats;
  logic           [1:0][        1:0] slot_prior_beats;
  logic           [1:0][JobVecW-1:0] slot_vectors;
  logic                              pkt_valid;
  mzd_order_pkt_t                    pkt;
  logic                              pkt_pop;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      slot_open[s]        = slot_valid_q[s] && !filled_q[s];
      slot_vec_beats[s]   = job_q[s].vec_beats;
      slot_prior_beats[s] = job_q[s].prior_beats;
      slot_vectors[s]     = job_q[s].vectors;
    end
  end

  mzd_order_beats #(
      .Cfg(Cfg)
  ) u_beats (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .slot_open_i       (slot_open),
      .slot_vec_beats_i  (slot_vec_beats),
      .slot_prior_beats_i(slot_prior_beats),
      .slot_vectors_i    (slot_vectors),
      .slot_filled_o     (slot_filled),
      .slot_filled_id_o  (slot_filled_id),
      .beat_valid_i      (beat_valid_i),
      .beat_data_i       (beat_data_i),
      .beat_ready_o      (beat_ready_o),
      .pkt_valid_o       (pkt_valid),
      .pkt_o             (pkt),
      .pkt_pop_i         (pkt_pop)
  );

  // ===========================================================================
  // Issue
  // ===========================================================================
  // beat counts of the running job are read by the assembler
  // verilator lint_off UNUSEDSIGNAL
  mzd_job_t                  run_job;
  // verilator lint_on UNUSEDSIGNAL
  logic     [   JobVecW-1:0] vec_count_q;
  logic     [  OutAddrW-1:0] run_offset_q;
  logic     [       IiW-1:0] gap_q;
  logic     [RingCountW-1:0] ring_count_q;
  logic     [  OutSlotW-1:0] ring_write_q;
  logic                      job_runnable;

  assign run_job = job_q[issue_ptr_q];
  assign job_runnable = slot_valid_q[issue_ptr_q] && ctx_done_q[issue_ptr_q] &&
                        chol_done_q[issue_ptr_q] && !issued_q[issue_ptr_q];
  assign issue = job_runnable && pkt_valid && gap_q == '0 && ring_count_q < RingCountW'(OutSlots);
  assign issue_last = (vec_count_q == run_job.vectors - 1'b1);

  // ring offset of this record, wrapped by subtraction
  logic [OutAddrW-1:0] offset_now;
  logic [ RingSizeW:0] offset_next;

  always_comb begin
    offset_now  = (vec_count_q == '0) ? run_job.out_offset : run_offset_q;
    offset_next = (RingSizeW + 1)'(offset_now) + (RingSizeW + 1)'(rec_q[issue_ptr_q]);
    if (offset_next >= (RingSizeW + 1)'(run_job.out_size)) begin
      offset_next = offset_next - (RingSizeW + 1)'(run_job.out_size);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_ptr_q  <= 1'b0;
      vec_count_q  <= '0;
      run_offset_q <= '0;
      gap_q        <= '0;
    end else begin
      if (issue) begin
        gap_q        <= interval_q[issue_ptr_q] - 1'b1;
        run_offset_q <= OutAddrW'(offset_next);
        if (issue_last) begin
          vec_count_q <= '0;
          issue_ptr_q <= !issue_ptr_q;
        end else begin
          vec_count_q <= vec_count_q + 1'b1;
        end
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
    end
  end

  // saved permutation check
  logic [DimMax-1:0][DimW-1:0] saved;
  logic [    DimW:0]           dims;
  logic                        saved_ok;

  always_comb begin
    saved    = pkt.prior[PermW-1:0];
    dims     = ((DimW + 1)'(run_job.nt_m1) + 1'b1) << 1;
    saved_ok = 1'b1;
    for (int v = 0; v < DimMax; v++) begin
      logic hit;
      hit = 1'b0;
      for (int i = 0; i < DimMax; i++) begin
        if (i < 32'(dims) && saved[i] == DimW'(v)) begin
          hit = 1'b1;
        end
      end
      if (v < 32'(dims) && !hit) begin
        saved_ok = 1'b0;
      end
      if (v >= 32'(dims) && saved[v] != DimW'(v)) begin
        saved_ok = 1'b0;
      end
    end
  end

  mzd_order_ctl_t issue_ctl;
  mzd_vinfo_t     issue_info;
  mzd_priors_t    issue_prior;

  always_comb begin
    issue_ctl.slot          = issue_ptr_q;
    issue_ctl.entry         = ring_write_q;
    issue_ctl.last          = issue_last;
    issue_ctl.nt_m1         = run_job.nt_m1;
    issue_ctl.nr_m1         = run_job.nr_m1;
    issue_ctl.bits_axis_m1  = run_job.bits_axis_m1;
    issue_ctl.order_complex = run_job.order_complex;
    issue_ctl.reuse_order   = run_job.reuse_order;
    issue_ctl.saved_perm    = saved;
    issue_ctl.saved_ok      = saved_ok;

    issue_info.cell_id      = run_job.cell_id;
    issue_info.nt_m1        = run_job.nt_m1;
    issue_info.bits_axis_m1 = run_job.bits_axis_m1;
    issue_info.k            = run_job.k;
    issue_info.clip         = run_job.clip;
    issue_info.index        = run_job.first_index + IndexW'(vec_count_q);
    issue_info.tag          = run_job.tag;
    issue_info.out_base     = run_job.out_base;
    issue_info.out_size     = run_job.out_size;
    issue_info.out_offset   = offset_now;
    issue_info.last         = issue_last;

    for (int k = 0; k < BitsMax; k++) begin
      issue_prior[k] = '0;
      if (run_job.priors && k < 32'(nbits_q[issue_ptr_q])) begin
        issue_prior[k] = pkt.prior[8*(3+k)+:8];
      end
    end
  end

  // ===========================================================================
  // Datapath
  // ===========================================================================
  logic                                  layer_valid;
  logic           [   NtW-1:0]           layer;
  logic signed    [   MfW-1:0]           m_re;
  logic signed    [   MfW-1:0]           m_im;
  mzd_order_ctl_t                        layer_ctl;
  logic                                  mf_done;
  // only the ring entry is needed at these two points
  // verilator lint_off UNUSEDSIGNAL
  mzd_order_ctl_t                        mf_ctl;
  // verilator lint_on UNUSEDSIGNAL
  logic           [DimMax-1:0][ MfW-1:0] mf;
  logic                                  mmse_done;
  mzd_order_ctl_t                        mmse_ctl;
  logic           [DimMax-1:0][  RW-1:0] r;
  logic                                  slice_done;
  mzd_order_ctl_t                        slice_ctl;
  logic           [DimMax-1:0][RelW-1:0] rel;
  logic                                  rank_done;
  // only the ring entry is needed at these two points
  // verilator lint_off UNUSEDSIGNAL
  mzd_order_ctl_t                        rank_ctl;
  // verilator lint_on UNUSEDSIGNAL
  logic           [ PermW-1:0]           perm;
  logic                                  perm_bad;

  mzd_order_mf u_mf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (issue),
      .ctl_i        (issue_ctl),
      .y_i          (pkt.y),
      .y_done_o     (pkt_pop),
      .h_slot_o     (h_slot),
      .h_base_o     (h_base),
      .h_lanes_i    (h_lanes),
      .layer_valid_o(layer_valid),
      .layer_o      (layer),
      .m_re_o       (m_re),
      .m_im_o       (m_im),
      .layer_ctl_o  (layer_ctl),
      .done_o       (mf_done),
      .done_ctl_o   (mf_ctl),
      .mf_o         (mf)
  );

  mzd_order_mmse u_mmse (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .layer_valid_i(layer_valid),
      .layer_i      (layer),
      .m_re_i       (m_re),
      .m_im_i       (m_im),
      .layer_ctl_i  (layer_ctl),
      .a_slot_o     (a_slot),
      .a_col_o      (a_col),
      .a_col_i      (a_column),
      .done_o       (mmse_done),
      .done_ctl_o   (mmse_ctl),
      .r_o          (r)
  );

  mzd_order_slice u_slice (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (mmse_done),
      .ctl_i     (mmse_ctl),
      .r_i       (r),
      .done_o    (slice_done),
      .done_ctl_o(slice_ctl),
      .rel_o     (rel)
  );

  mzd_order_rank u_rank (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (slice_done),
      .ctl_i     (slice_ctl),
      .rel_i     (rel),
      .done_o    (rank_done),
      .done_ctl_o(rank_ctl),
      .perm_o    (perm),
      .perm_bad_o(perm_bad)
  );

  // The slot is released once the job's last vector has read its A columns.
  assign free_valid = mmse_done && mmse_ctl.last;
  assign free_slot  = mmse_ctl.slot;

  // ===========================================================================
  // Output ring
  // ===========================================================================
  // An entry is allocated at issue, so a full ring stops issue and the
  // pipeline itself never stalls.
  mzd_vinfo_t                          ring_info_q [OutSlots];
  mzd_priors_t                         ring_prior_q[OutSlots];
  logic        [  DimMax-1:0][MfW-1:0] ring_mf_q   [OutSlots];
  logic        [   PermW-1:0]          ring_perm_q [OutSlots];
  logic                                ring_bad_q  [OutSlots];
  logic        [OutSlots-1:0]          ring_done_q;
  logic        [OutSlotW-1:0]          ring_read_q;
  logic                                vec_fire;

  assign vec_fire = vec_valid_o && vec_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_done_q  <= '0;
      ring_read_q  <= '0;
      ring_write_q <= '0;
      ring_count_q <= '0;
    end else begin
      if (issue) begin
        ring_write_q <= (ring_write_q == OutSlotW'(OutSlots - 1)) ? '0 : ring_write_q + 1'b1;
      end
      if (vec_fire) begin
        ring_done_q[ring_read_q] <= 1'b0;
        ring_read_q <= (ring_read_q == OutSlotW'(OutSlots - 1)) ? '0 : ring_read_q + 1'b1;
      end
      if (rank_done) begin
        ring_done_q[rank_ctl.entry] <= 1'b1;
      end
      ring_count_q <= ring_count_q + RingCountW'(issue) - RingCountW'(vec_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      ring_info_q[ring_write_q]  <= issue_info;
      ring_prior_q[ring_write_q] <= issue_prior;
    end
    if (mf_done) begin
      ring_mf_q[mf_ctl.entry] <= mf;
    end
    if (rank_done) begin
      ring_perm_q[rank_ctl.entry] <= perm;
      ring_bad_q[rank_ctl.entry]  <= perm_bad;
    end
  end

  assign vec_valid_o       = ring_count_q != '0 && ring_done_q[ring_read_q];
  assign vec_o.info        = ring_info_q[ring_read_q];
  assign vec_o.flags.pivot = 1'b0;
  assign vec_o.flags.perm  = ring_bad_q[ring_read_q];
  assign vec_o.perm        = ring_perm_q[ring_read_q];
  assign vec_o.prior       = ring_prior_q[ring_read_q];
  assign vec_o.mf          = ring_mf_q[ring_read_q];

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i && !job_ready_o |=> job_valid_i && $stable(
      job_i
  ));

  a_vec_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vec_valid_o && !vec_ready_i |=> vec_valid_o && $stable(
      vec_o
  ));

  a_ring_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_count_q <= RingCountW'(OutSlots));

  a_packet_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> pkt.slot == issue_ptr_q);

  a_issue_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |=> !issue [* MinInterval - 1]);

  a_free_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid |-> slot_valid_q[free_slot] && issued_q[free_slot]);

  a_job_vectors :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_fire |-> job_i.vectors != '0);

  a_rank_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rank_done |-> !ring_done_q[rank_ctl.entry]);
`endif

endmodule
