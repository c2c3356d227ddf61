// =============================================================================
// tb_cover.sv : functional cover points of the top-level tests
// =============================================================================

module tb_cover
  import mzd_pkg::*;
#(
    parameter mzd_cfg_t Cfg = MzdCfgDefault
) (
    input logic              clk_i,
    input logic              rst_ni,
    input mzd_axis_in_req_t  in_req_i,
    input mzd_axis_out_req_t out_req_i,
    input mzd_axis_out_rsp_t out_rsp_i,
    input mzd_axil_req_t     axil_req_i,
    input mzd_axil_rsp_t     axil_rsp_i
);

  localparam int unsigned NumCells = Cfg.num_cells;
  localparam int unsigned NumEngines = Cfg.num_engines;
  localparam int unsigned KMax = Cfg.k_max;

  // edges after the release of reset at which every ready is still low
  localparam int unsigned ResetQuietEdges = 3;

  // a reset this close to a stream transfer counts as mid-traffic
  localparam int unsigned TrafficWindow = 16;

  typedef enum int {
    EvPivot,
    EvPerm,
    EvClip,
    EvPriorFullNeg,
    EvPriorFullPos,
    EvCreditLast,
    EvCreditBeyond,
    EvDcreditExhausted,
    EvConfigChange,
    EvResetMidTraffic,
    EvFirstCycleAccess
  } event_e;

  typedef enum int {
    ErrOverrun,
    ErrDropDisabled,
    ErrDropFaulted,
    ErrDropFlushing,
    ErrDestRange,
    ErrHeaderField,
    ErrTlastEarly,
    ErrTlastMissing
  } error_e;

  // ===========================================================================
  // Covergroups
  // ===========================================================================

  logic [BitsAxisW-1:0] job_mod;
  logic [NtW-1:0] job_nt_m1;
  logic [KW-1:0] job_k;
  int job_order;
  logic job_priors;

  covergroup cg_job;
    cp_mod: coverpoint job_mod {
      bins qpsk = {0};
      bins qam16 = {1};
      bins qam64 = {2};
      bins qam256 = {3};
    }
    cp_nt: coverpoint job_nt_m1 {
      bins nt1 = {0};
      bins nt2 = {1};
      bins nt3 = {2};
      bins nt4 = {3};
    }
    x_mod_nt: cross cp_mod, cp_nt;
    cp_k: coverpoint job_k {
      bins one = {1};
      bins middle = {[2 : KMax - 1]};
      bins k_max = {KMax};
    }
    cp_order: coverpoint job_order {
      bins mmse_real = {0};
      bins mmse_complex = {1};
      bins reuse = {2};
    }
    cp_priors: coverpoint job_priors {
      bins absent = {0};
      bins present = {1};
    }
  endgroup

  error_e error_kind;

  covergroup cg_ingress_error;
    cp_kind: coverpoint error_kind {
      bins overrun = {ErrOverrun};
      bins drop_disabled = {ErrDropDisabled};
      bins drop_faulted = {ErrDropFaulted};
      bins drop_flushing = {ErrDropFlushing};
      bins dest_range = {ErrDestRange};
      bins header_field = {ErrHeaderField};
      bins tlast_early = {ErrTlastEarly};
      bins tlast_missing = {ErrTlastMissing};
    }
  endgroup

  mzd_cell_state_e flush_state;

  covergroup cg_flush_request;
    cp_state: coverpoint flush_state {
      bins disabled = {CellDisabled};
      bins active = {CellActive};
      bins faulted = {CellFaulted};
      bins flushing = {CellFlushing};
    }
  endgroup

  event_e event_kind;

  covergroup cg_event;
    cp_kind: coverpoint event_kind {
      bins pivot = {EvPivot};
      bins perm = {EvPerm};
      bins clip = {EvClip};
      bins prior_full_neg = {EvPriorFullNeg};
      bins prior_full_pos = {EvPriorFullPos};
      bins credit_last = {EvCreditLast};
      bins credit_beyond = {EvCreditBeyond};
      bins dcredit_exhausted = {EvDcreditExhausted};
      bins config_change = {EvConfigChange};
      bins reset_mid_traffic = {EvResetMidTraffic};
      bins first_cycle_access = {EvFirstCycleAccess};
    }
  endgroup

  cg_job           job_cg = new;
  cg_ingress_error error_cg = new;
  cg_flush_request flush_cg = new;
  cg_event         event_cg = new;

  function automatic void note_event(input event_e kind);
    event_kind = kind;
    event_cg.sample();
  endfunction

  function automatic void note_error(input error_e kind);
    error_kind = kind;
    error_cg.sample();
  endfunction

  // ===========================================================================
  // Per-cell probes
  // ===========================================================================

  mzd_cell_state_e [NumCells-1:0] cell_state;
  logic [NumCells-1:0] beat_valid;
  logic [NumCells-1:0] overrun;
  logic [NumCells-1:0] header_field;
  logic [NumCells-1:0] tlast_early;
  logic [NumCells-1:0] tlast_missing;
  logic [NumCells-1:0] credit_last;
  logic [NumCells-1:0] dcredit_short;

  assign cell_state = tb_top.u_dut.cell_state;

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    logic       granted;
    logic [1:0] parse_state;
    logic       beat_last;
    logic       packet_end;

    assign beat_valid[c] = in_req_i.tvalid && (in_req_i.tdest == DestW'(c));

    // parser states: 0 header, 1 channel, 2 vector
    assign granted = tb_top.u_dut.u_ingress.g_cell[c].u_cell.granted;
    assign parse_state = tb_top.u_dut.u_ingress.g_cell[c].u_cell.state_q;
    assign beat_last = tb_top.u_dut.u_ingress.g_cell[c].u_cell.beat_last_i;
    assign packet_end = tb_top.u_dut.u_ingress.g_cell[c].u_cell.packet_end;

    assign overrun[c] = tb_top.u_dut.u_ingress.g_cell[c].u_cell.overrun;
    assign header_field[c] = granted && parse_state == 2'd0 &&
        !tb_top.u_dut.u_ingress.g_cell[c].u_cell.hdr_legal_i;
    assign tlast_early[c] = granted && beat_last &&
        ((parse_state == 2'd0 && tb_top.u_dut.u_ingress.g_cell[c].u_cell.hdr_legal_i) ||
         ((parse_state == 2'd1 || parse_state == 2'd2) && !packet_end));
    assign tlast_missing[c] = granted && !beat_last && packet_end &&
        (parse_state == 2'd1 || parse_state == 2'd2);
    assign credit_last[c] = granted && tb_top.u_dut.u_ingress.g_cell[c].u_cell.credit_q == 1;

    // a record waits at the head of the cell for downstream credits
    assign dcredit_short[c] = tb_top.u_dut.u_llr.u_drain.committed_q[c] != '0 &&
        tb_top.u_dut.u_llr.u_drain.known_now[c] &&
        tb_top.u_dut.u_llr.u_drain.credit_q[c] < DcreditW'(tb_top.u_dut.u_llr.u_drain.len_now[c]);
  end

  // ===========================================================================
  // Per-engine probes
  // ===========================================================================

  logic [NumEngines-1:0] clip_used;
  logic [NumEngines-1:0] prior_full_neg;
  logic [NumEngines-1:0] prior_full_pos;

  for (genvar e = 0; e < NumEngines; e++) begin : g_engine
    logic          [BitsMax-1:0] used_bits;
    mzd_tree_vec_t               tree_vec;

    // a kept bit of the record that found no counter-hypothesis takes the clip
    always_comb begin
      int unsigned nbits;
      nbits = (int'(tb_top.u_dut.u_llr.g_engine[e].u_calc.meta_q.vec.info.nt_m1) + 1) * 2 *
          (int'(tb_top.u_dut.u_llr.g_engine[e].u_calc.meta_q.vec.info.bits_axis_m1) + 1);
      for (int unsigned k = 0; k < BitsMax; k++) used_bits[k] = (k < nbits);
    end

    assign clip_used[e] = tb_top.u_dut.u_llr.g_engine[e].u_calc.c1_go_q &&
        !tb_top.u_dut.u_llr.g_engine[e].u_calc.zero_all &&
        ((~tb_top.u_dut.u_llr.g_engine[e].u_calc.out_keep & used_bits) != '0);

    assign tree_vec = tb_top.u_dut.tree_vec[e];

    always_comb begin
      prior_full_neg[e] = 1'b0;
      prior_full_pos[e] = 1'b0;
      for (int k = 0; k < BitsMax; k++) begin
        if (tree_vec.prior[k] == 8'h80) prior_full_neg[e] = 1'b1;
        if (tree_vec.prior[k] == 8'h7F) prior_full_pos[e] = 1'b1;
      end
      prior_full_neg[e] &= tb_top.u_dut.tree_valid[e] && tb_top.u_dut.tree_ready[e];
      prior_full_pos[e] &= tb_top.u_dut.tree_valid[e] && tb_top.u_dut.tree_ready[e];
    end
  end

  // ===========================================================================
  // Sampling
  // ===========================================================================

  typedef struct packed {
    logic [BitsAxisW-1:0] bits_axis_m1;
    logic [KW-1:0]        k;
    logic                 order_complex;
    logic [LlrW-1:0]      clip;
  } job_cfg_t;

  job_cfg_t    last_cfg      [NumCells];
  logic        have_last     [NumCells];
  int unsigned since_release;
  int unsigned since_traffic;
  logic        rst_seen;

  always @(posedge clk_i) begin
    mzd_job_t job;

    // dispatched jobs
    for (int e = 0; e < NumEngines; e++) begin
      if (tb_top.u_dut.job_valid[e] && tb_top.u_dut.job_ready[e]) begin
        job_cfg_t cfg;
        job = tb_top.u_dut.job[e];
        job_mod = job.bits_axis_m1;
        job_nt_m1 = job.nt_m1;
        job_k = job.k;
        job_order = job.reuse_order ? 2 : int'(job.order_complex);
        job_priors = job.priors;
        job_cg.sample();

        cfg = '{job.bits_axis_m1, job.k, job.order_complex, job.clip};
        if (have_last[job.cell_id] && last_cfg[job.cell_id] != cfg) note_event(EvConfigChange);
        last_cfg[job.cell_id]  = cfg;
        have_last[job.cell_id] = 1'b1;
      end
    end

    // per-cell errors and credits
    for (int c = 0; c < NumCells; c++) begin
      if (cell_state[c] == CellDisabled) have_last[c] = 1'b0;
      if (overrun[c]) note_error(ErrOverrun);
      if (beat_valid[c] && rst_ni) begin
        unique case (cell_state[c])
          CellDisabled: note_error(ErrDropDisabled);
          CellFaulted: note_error(ErrDropFaulted);
          CellFlushing: note_error(ErrDropFlushing);
          default: ;
        endcase
      end
      if (header_field[c]) note_error(ErrHeaderField);
      if (tlast_early[c]) note_error(ErrTlastEarly);
      if (tlast_missing[c]) note_error(ErrTlastMissing);
      if (credit_last[c]) note_event(EvCreditLast);
      if (overrun[c]) note_event(EvCreditBeyond);
      if (dcredit_short[c]) note_event(EvDcreditExhausted);
    end
    if (in_req_i.tvalid && rst_ni && in_req_i.tdest >= DestW'(NumCells)) note_error(ErrDestRange);

    // datapath flags, clip and full-scale priors
    if (tb_top.u_dut.ev_pivot != '0) note_event(EvPivot);
    if (tb_top.u_dut.ev_perm != '0) note_event(EvPerm);
    if (clip_used != '0) note_event(EvClip);
    if (prior_full_neg != '0) note_event(EvPriorFullNeg);
    if (prior_full_pos != '0) note_event(EvPriorFullPos);

    // flush requests, as ENABLE 0 or FLUSH 1 in an accepted CTRL write
    if (tb_top.u_dut.u_csr.cell_write && tb_top.u_dut.u_csr.write_offset == '0 &&
        (!tb_top.u_dut.u_csr.write_value[0] || tb_top.u_dut.u_csr.write_value[1])) begin
      flush_state = tb_top.u_dut.u_csr.write_state;
      flush_cg.sample();
    end

    // reset during stream traffic
    if (!rst_ni && !rst_seen && since_traffic < TrafficWindow) note_event(EvResetMidTraffic);
    rst_seen = !rst_ni;
    if (rst_ni && (in_req_i.tvalid || (out_req_i.tvalid && out_rsp_i.tready))) since_traffic = 0;
    else if (since_traffic < TrafficWindow) since_traffic++;

    // register access at the first edge that can accept it
    if (rst_ni && since_release == ResetQuietEdges &&
        ((axil_req_i.ar_valid && axil_rsp_i.ar_ready) ||
         (axil_req_i.aw_valid && axil_rsp_i.aw_ready))) begin
      note_event(EvFirstCycleAccess);
    end
    if (!rst_ni) since_release = 0;
    else if (since_release <= ResetQuietEdges) since_release++;
  end

  initial begin
    since_release = ResetQuietEdges + 1;
    since_traffic = TrafficWindow;
    rst_seen = 1'b0;
    for (int c = 0; c < NumCells; c++) have_last[c] = 1'b0;
  end

endmodule
