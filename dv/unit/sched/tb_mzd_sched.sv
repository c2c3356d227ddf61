// =============================================================================
// tb_mzd_sched.sv : mzd_sched testbench with ingress, prep, engine models
// =============================================================================

module tb_mzd_sched;
  import mzd_pkg::*;

  // ===========================================================================
  // Build and constants
  // ===========================================================================

  localparam mzd_cfg_t Cfg = MzdCfgDefault;
  localparam int NumCells = Cfg.num_cells;
  localparam int NumEngines = Cfg.num_engines;
  localparam int HdrLargest = 1 + (Cfg.nr_max * NtMax + 7) / 8;
  localparam int JobSlots = 2;
  localparam int WindowVectors = 8192;
  localparam int LatencyBound = 4096;
  localparam int Seed = 7;

  typedef struct {
    int nt_m1;
    int nr_m1;
    int count;
    int prior_beats;
    int tag;
    int seq;
    int hdr_beats;
    int vec_beats;
    int vec0_off;
  } tile_t;

  typedef struct {
    int cell_id;
    int tile_seq;
    int tag;
    int vectors;
    int engine;
    bit read_done;
    bit rec_done;
    bit released;
  } job_rec_t;

  typedef struct {
    int id;
    int beats;
  } expect_t;

  typedef struct {
    int id;
    int cell_id;
    int tag;
    int tile_seq;
    int vectors;
    int words;
    longint ctx_time;
    longint rd_time;
    bit read_done;
    int extra;
  } engine_job_t;

  typedef struct {
    int cell_id;
    int beats;
    longint time_ready;
  } drain_t;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                                             clk;
  logic                                             rst_n;

  mzd_cell_cfg_t   [   NumCells-1:0]                cell_cfg;
  logic            [   NumCells-1:0]                ctl_enable;
  logic            [   NumCells-1:0]                ctl_disable;
  logic            [   NumCells-1:0]                ctl_flush;
  mzd_cell_state_e [   NumCells-1:0]                cell_state;
  logic            [   NumCells-1:0]                cell_accept;
  logic            [   NumCells-1:0]                cell_enabled;
  logic            [   NumCells-1:0]                cell_init;
  logic            [   NumCells-1:0]                cell_clear;
  logic            [   NumCells-1:0]                ev_fault;
  logic            [   NumCells-1:0][VecCountW-1:0] vec_count;
  logic            [   NumCells-1:0]                in_stalled;
  logic                                             release_valid;
  logic            [      CellW-1:0]                release_cell;
  logic            [      InAddrW:0]                release_beats;
  logic            [ NumEngines-1:0]                rd_req_valid;
  mzd_rd_req_t     [ NumEngines-1:0]                rd_req;
  logic            [ NumEngines-1:0]                rd_req_ready;
  logic            [ NumEngines-1:0]                rd_done;
  logic            [   NumCells-1:0]                slot_free;
  logic                                             slot_take_valid;
  logic            [      CellW-1:0]                slot_take_cell;
  logic                                             slot_count_valid;
  logic            [      CellW-1:0]                slot_count_cell;
  logic            [   TileVecW-1:0]                slot_count;
  logic                                             ctx_wr_valid;
  logic            [      CellW-1:0]                ctx_wr_cell;
  logic            [CtxWordIdxW-1:0]                ctx_wr_word;
  logic            [   CtxWordW-1:0]                ctx_wr_data;
  logic                                             ctx_wr_ready;
  logic                                             ctx_done_valid;
  logic            [      CellW-1:0]                ctx_done_cell;
  mzd_tile_meta_t                                   ctx_done_meta;
  logic            [   NumCells-1:0]                prep_busy;
  logic            [   NumCells-1:0][PrepWantW-1:0] prep_want;
  logic            [ NumEngines-1:0]                job_valid;
  mzd_job_t        [ NumEngines-1:0]                job;
  logic            [ NumEngines-1:0]                job_ready;
  logic            [ NumEngines-1:0]                ctx_valid;
  mzd_ctx_word_t   [ NumEngines-1:0]                ctx;
  logic            [ NumEngines-1:0]                ctx_ready;
  logic            [ NumEngines-1:0]                job_done;
  logic                                             commit_valid;
  logic            [      CellW-1:0]                commit_cell;
  logic            [     OutAddrW:0]                commit_beats;
  logic                                             out_free_valid;
  logic            [      CellW-1:0]                out_free_cell;
  logic            [     OutAddrW:0]                out_free_beats;
  logic            [   NumCells-1:0]                drain_busy;
  logic            [   NumCells-1:0]                out_flush;

  mzd_sched #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cell_cfg_i       (cell_cfg),
      .ctl_enable_i     (ctl_enable),
      .ctl_disable_i    (ctl_disable),
      .ctl_flush_i      (ctl_flush),
      .cell_state_o     (cell_state),
      .cell_accept_o    (cell_accept),
      .cell_enabled_o   (cell_enabled),
      .cell_init_o      (cell_init),
      .cell_clear_o     (cell_clear),
      .ev_fault_i       (ev_fault),
      .vec_count_i      (vec_count),
      .in_stalled_i     (in_stalled),
      .release_valid_o  (release_valid),
      .release_cell_o   (release_cell),
      .release_beats_o  (release_beats),
      .rd_req_valid_o   (rd_req_valid),
      .rd_req_o         (rd_req),
      .rd_req_ready_i   (rd_req_ready),
      .rd_done_i        (rd_done),
      .slot_free_o      (slot_free),
      .slot_take_valid_i(slot_take_valid),
      .slot_take_cell_i (slot_take_cell),
      .slot_count_valid_i(slot_count_valid),
      .slot_count_cell_i(slot_count_cell),
      .slot_count_i     (slot_count),
      .ctx_wr_valid_i   (ctx_wr_valid),
      .ctx_wr_cell_i    (ctx_wr_cell),
      .ctx_wr_word_i    (ctx_wr_word),
      .ctx_wr_data_i    (ctx_wr_data),
      .ctx_wr_ready_o   (ctx_wr_ready),
      .ctx_done_valid_i (ctx_done_valid),
      .ctx_done_cell_i  (ctx_done_cell),
      .ctx_done_meta_i  (ctx_done_meta),
      .prep_busy_i      (prep_busy),
      .prep_want_o      (prep_want),
      .job_valid_o      (job_valid),
      .job_o            (job),
      .job_ready_i      (job_ready),
      .ctx_valid_o      (ctx_valid),
      .ctx_o            (ctx),
      .ctx_ready_i      (ctx_ready),
      .job_done_i       (job_done),
      .commit_valid_o   (commit_valid),
      .commit_cell_o    (commit_cell),
      .commit_beats_o   (commit_beats),
      .out_free_valid_i (out_free_valid),
      .out_free_cell_i  (out_free_cell),
      .out_free_beats_i (out_free_beats),
      .drain_busy_i     (drain_busy),
      .out_flush_o      (out_flush)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  longint cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Test bookkeeping
  // ===========================================================================

  string test_name;
  int    test_errors;
  string test_first;
  int    total_fails;

  function automatic void fail(input string msg);
    if (test_errors == 0) test_first = msg;
    test_errors++;
  endfunction

  task automatic test_begin(input string name);
    test_name   = name;
    test_errors = 0;
    test_first  = "";
  endtask

  task automatic test_end();
    if (test_errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %s (%0d errors)", test_name, test_first, test_errors);
      total_fails++;
    end
  endtask

  // ===========================================================================
  // Model knobs
  // ===========================================================================

  bit send_on[NumCells];
  int tiles_left[NumCells];  // -1 sends forever
  int tile_count[NumCells];
  int tile_nt_m1[NumCells];
  int tile_nr_m1[NumCells];
  int tile_prior[NumCells];
  int vec_limit[NumCells];  // vectors shown as complete
  int burst[NumCells];  // vectors completed per cycle
  bit prep_hold[NumCells];
  bit drain_stall[NumCells];
  bit drain_busy_force[NumCells];
  int drain_delay;
  int prep_delay;
  int engine_ii;
  int engine_extra_max[NumEngines];
  bit engine_hold[NumEngines];
  int rd_ready_pct;
  int ctx_ready_pct;
  int arrive_share[NumCells];  // eighths of a one-beat-a-cycle input, 0 sends in bursts
  int unsigned arrive_seed;

  // ===========================================================================
  // Model state
  // ===========================================================================

  tile_t tiles[NumCells][$];
  int tile_seq_next[NumCells];
  int in_free[NumCells];
  int in_wp[NumCells];
  int cur_left[NumCells];
  int part_sent[NumCells];
  int vec_sent[NumCells];
  int vec_disp[NumCells];
  int prep_index[NumCells];
  int disp_tile[NumCells];
  int disp_next[NumCells];
  int out_ptr[NumCells];
  int out_used[NumCells];
  longint cfg_changed[NumCells];
  expect_t release_exp[NumCells][$];
  expect_t commit_exp[NumCells][$];
  drain_t drain_q[$];
  job_rec_t jobs_db[int];
  int job_id_next;

  engine_job_t eng_jobs[NumEngines][$];
  int rd_exp_off[NumEngines][$];
  int rd_exp_beats[NumEngines][$];
  int rd_req_job[NumEngines][$];  // job ids awaiting rd_req
  longint eng_busy_until[NumEngines];

  // prep model
  typedef enum int {
    PrepIdle,
    PrepWait,
    PrepWrite,
    PrepDone
  } prep_state_e;
  prep_state_e prep_state;
  int          prep_cell;
  int          prep_rr;
  int          prep_left;
  // header count of a take, reported HeaderLag cycles later as by mzd_prep
  localparam int HeaderLag = 3;
  int          count_lag;
  int          count_cell;
  int          count_value;
  int          prep_count;
  int          prep_word;
  tile_t       prep_tile;

  // a front stage of prep_front cycles overlaps the back stage, 0 runs them in turn
  int          prep_front;
  bit          front_full;
  int          front_left;
  int          front_cell;
  tile_t       front_tile;
  int          prep_inflight     [NumCells];

  // statistics
  int          disp_log_cell     [       $];
  int          disp_log_vec      [       $];
  int          disp_log_mod      [       $];
  int          disp_log_first    [       $];
  longint      disp_log_time     [       $];
  int          ctx_words_checked;
  int          inversions;
  int          jobs_done_count;
  int          committed         [NumCells];
  int          dispatched_jobs   [NumCells];
  longint      last_dispatch     [NumCells];
  bit          count_empty;
  longint      engine_empty;

  function automatic int visible(input int c);
    return (vec_sent[c] < vec_limit[c]) ? vec_sent[c] : vec_limit[c];
  endfunction

  function automatic int rec_beats_of(input int nt_m1, input int mod_m1);
    return (8 + (nt_m1 + 1) * 2 * (mod_m1 + 1) + 15) / 16;
  endfunction

  function automatic logic [CtxWordW-1:0] ctx_pattern(input int cell_id, input int tag,
                                                      input int seq, input int word);
    logic [CtxWordW-1:0] data;
    data = '0;
    data[7:0] = 8'(cell_id);
    data[23:8] = 16'(tag);
    data[31:24] = 8'(word);
    data[63:32] = 32'(seq);
    data[255:224] = 32'hC0DE_0000 | 32'(cell_id);
    return data;
  endfunction

  task automatic clear_cell_model(input int c);
    tiles[c].delete();
    release_exp[c].delete();
    commit_exp[c].delete();
    in_free[c]    = int'(cell_cfg[c].in_size);
    in_wp[c]      = 0;
    cur_left[c]   = 0;
    part_sent[c]  = 0;
    vec_sent[c]   = 0;
    vec_disp[c]   = 0;
    prep_index[c] = 0;
    disp_tile[c]  = 0;
    disp_next[c]  = 0;
    out_ptr[c]    = 0;
    out_used[c]   = 0;
    for (int i = drain_q.size() - 1; i >= 0; i--) if (drain_q[i].cell_id == c) drain_q.delete(i);
  endtask

  // ===========================================================================
  // Model process
  // ===========================================================================

  // the cell that receives the input beat of this cycle in arrival mode
  function automatic int arrive_pick();
    int total;
    int draw;
    total = 0;
    for (int c = 0; c < NumCells; c++) total += arrive_share[c];
    if (total == 0) return -1;
    arrive_seed = arrive_seed * 32'd1664525 + 32'd1013904223;
    draw = int'(arrive_seed >> 8) % total;
    for (int c = 0; c < NumCells; c++) begin
      if (draw < arrive_share[c]) return c;
      draw -= arrive_share[c];
    end
    return -1;
  endfunction

  function automatic tile_t next_tile(input int c);
    tile_t t;
    t.nt_m1 = tile_nt_m1[c];
    t.nr_m1 = tile_nr_m1[c];
    t.count = tile_count[c];
    t.prior_beats = tile_prior[c];
    t.hdr_beats = 1 + ((t.nr_m1 + 1) * (t.nt_m1 + 1) + 7) / 8;
    t.vec_beats = (t.nr_m1 + 1 + 7) / 8 + t.prior_beats;
    t.seq = tile_seq_next[c];
    t.tag = (c << 12) ^ (t.seq & 32'hfff);
    t.vec0_off = 0;
    return t;
  endfunction

  task automatic model_sender();
    int arrive;
    arrive = arrive_pick();
    for (int c = 0; c < NumCells; c++) begin
      int beats;
      int packet;
      beats = (arrive_share[c] != 0) ? int'(arrive == c) : burst[c];
      for (int b = 0; b < beats; b++) begin
        if (!send_on[c] || cell_state[c] != CellActive) break;
        if (cur_left[c] == 0 && tiles_left[c] == 0) break;
        packet = (cur_left[c] == 0) ? next_tile(c).hdr_beats :
            tiles[c][tiles[c].size()-1].vec_beats;

        // arrival mode stores a packet beat by beat, burst mode whole
        if (arrive_share[c] != 0) begin
          if (in_free[c] < 1) break;
          in_free[c]--;
          in_wp[c] = (in_wp[c] + 1) % int'(cell_cfg[c].in_size);
          part_sent[c]++;
          if (part_sent[c] < packet) continue;
          part_sent[c] = 0;
        end else begin
          if (in_free[c] < packet) break;
          in_free[c] -= packet;
          in_wp[c] = (in_wp[c] + packet) % int'(cell_cfg[c].in_size);
        end

        if (cur_left[c] == 0) begin
          tile_t t;
          t = next_tile(c);
          t.vec0_off = in_wp[c];
          tiles[c].push_back(t);
          tile_seq_next[c]++;
          cur_left[c] = t.count;
          if (tiles_left[c] > 0) tiles_left[c]--;
        end else begin
          cur_left[c]--;
          vec_sent[c]++;
        end
      end

      vec_count[c] <= VecCountW'(visible(c));
      if (cur_left[c] > 0) begin
        packet = tiles[c][tiles[c].size()-1].vec_beats;
      end else begin
        packet = (part_sent[c] != 0) ? next_tile(c).hdr_beats : HdrLargest;
      end
      in_stalled[c] <= in_free[c] < packet - part_sent[c];
    end
  endtask

  task automatic model_prep();
    prep_state_e entry;
    bit back_idle;
    int pick;
    slot_take_valid <= 1'b0;
    slot_count_valid <= 1'b0;
    ctx_done_valid  <= 1'b0;
    entry = prep_state;
    back_idle = entry == PrepIdle;

    if (count_lag > 0) begin
      count_lag--;
      if (count_lag == 0) begin
        slot_count_valid <= 1'b1;
        slot_count_cell  <= CellW'(count_cell);
        slot_count       <= TileVecW'(count_value);
      end
    end

    // the cell choice of mzd_prep: a visit takes tiles until their vectors
    // cover what its cell wanted at the start, then the next cell with a
    // header, a free slot and wanted vectors, and it ends early when its cell
    // has no header or slot
    pick = -1;
    if (((prep_front == 0) ? back_idle : !front_full) && count_lag == 0) begin
      if (!(prep_index[prep_rr] < tiles[prep_rr].size() && slot_free[prep_rr]) || prep_want[prep_rr] == '0)
        prep_left = 0;
      if (prep_left > 0) begin
        pick = prep_rr;
      end else begin
        for (int i = 1; i <= NumCells && pick < 0; i++) begin
          int c;
          c = (prep_rr + i) % NumCells;
          if (prep_index[c] < tiles[c].size() && slot_free[c] && prep_want[c] != '0) begin
            pick      = c;
            prep_rr   = c;
            prep_left = int'(prep_want[c]);
          end
        end
      end
    end
    if (pick >= 0) begin
      prep_left = (prep_left > tiles[pick][prep_index[pick]].count) ?
          prep_left - tiles[pick][prep_index[pick]].count : 0;
      count_lag   = HeaderLag;
      count_cell  = pick;
      count_value = tiles[pick][prep_index[pick]].count;
      slot_take_valid <= 1'b1;
      slot_take_cell  <= CellW'(pick);
      prep_inflight[pick]++;
      front_full = 1;
      front_left = prep_front;
      front_cell = pick;
      front_tile = tiles[pick][prep_index[pick]];
      prep_index[pick]++;
    end else if (front_full && front_left > 0) begin
      front_left--;
    end

    // handoff to the back stage, which waits and then writes the context
    if (front_full && front_left == 0 && back_idle) begin
      front_full = 0;
      prep_cell  = front_cell;
      prep_tile  = front_tile;
      prep_count = prep_delay;
      prep_state = PrepWait;
    end

    unique case (entry)
      PrepIdle: ctx_wr_valid <= 1'b0;
      PrepWait: begin
        if (prep_count > 0) prep_count--;
        else if (!prep_hold[prep_cell]) begin
          prep_word  = 0;
          prep_state = PrepWrite;
          ctx_wr_valid <= 1'b1;
          ctx_wr_cell  <= CellW'(prep_cell);
          ctx_wr_word  <= '0;
          ctx_wr_data  <= ctx_pattern(prep_cell, prep_tile.tag, prep_tile.seq, 0);
        end
      end
      PrepWrite: begin
        if (ctx_wr_valid && ctx_wr_ready) begin
          prep_word++;
          if (prep_word == CtxStreamWords) begin
            mzd_tile_meta_t meta;
            ctx_wr_valid <= 1'b0;
            meta = '0;
            meta.hdr.nt_m1 = NtW'(prep_tile.nt_m1);
            meta.hdr.nr_m1 = NrW'(prep_tile.nr_m1);
            meta.hdr.count = TileVecW'(prep_tile.count);
            meta.hdr.priors = prep_tile.prior_beats != 0;
            meta.hdr.prior_beats = 2'(prep_tile.prior_beats);
            meta.hdr.tag = TagW'(prep_tile.tag);
            meta.vec_offset = InAddrW'(prep_tile.vec0_off);
            meta.hdr_beats = 4'(prep_tile.hdr_beats);
            meta.vec_beats = 3'(prep_tile.vec_beats);
            meta.inv_sigma = 32'h0001_0000;
            ctx_done_valid <= 1'b1;
            ctx_done_cell  <= CellW'(prep_cell);
            ctx_done_meta  <= meta;
            prep_state = PrepDone;
          end else begin
            ctx_wr_word <= CtxWordIdxW'(prep_word);
            ctx_wr_data <= ctx_pattern(prep_cell, prep_tile.tag, prep_tile.seq, prep_word);
          end
        end
      end
      PrepDone: begin
        prep_inflight[prep_cell]--;
        prep_state = PrepIdle;
      end
      default:  prep_state = PrepIdle;
    endcase
    for (int c = 0; c < NumCells; c++) prep_busy[c] <= prep_inflight[c] != 0;
  endtask

  // checks every accepted job against the model of its cell
  task automatic check_dispatch(input int e);
    mzd_job_t j;
    tile_t t;
    int c, rb, cap, left, id, rel;
    j = job[e];
    c = int'(j.cell_id);
    if (disp_tile[c] >= tiles[c].size()) begin
      fail($sformatf("cell %0d job with no tile", c));
      return;
    end
    t = tiles[c][disp_tile[c]];
    left = t.count - disp_next[c];
    rb = rec_beats_of(t.nt_m1, int'(j.bits_axis_m1));
    cap = int'(cell_cfg[c].out_size) / rb;
    if (cap > QuantumVectors) cap = QuantumVectors;

    if (int'(j.first_index) != disp_next[c])
      fail($sformatf("cell %0d first_index %0d, expected %0d", c, j.first_index, disp_next[c]));
    if (int'(j.tag) != t.tag) fail($sformatf("cell %0d tag %0h, expected %0h", c, j.tag, t.tag));
    if (int'(j.nt_m1) != t.nt_m1 || int'(j.nr_m1) != t.nr_m1 || int'(j.vec_beats) != t.vec_beats || int'(j.prior_beats) != t.prior_beats)
      fail($sformatf("cell %0d tile fields wrong", c));
    if (j.vectors == 0 || int'(j.vectors) > left || int'(j.vectors) > cap)
      fail($sformatf("cell %0d job of %0d vectors, left %0d cap %0d", c, j.vectors, left, cap));
    if (int'(j.vectors) > visible(c) - vec_disp[c])
      fail($sformatf(
           "cell %0d job of %0d vectors, only %0d present", c, j.vectors, visible(c) - vec_disp[c]
           ));
    if (cycle - cfg_changed[c] > 16) begin
      if (j.bits_axis_m1 != cell_cfg[c].bits_axis_m1 || j.k != cell_cfg[c].k || j.clip != cell_cfg[c].clip || j.order_complex != cell_cfg[c].order_complex)
        fail($sformatf("cell %0d job snapshot differs from config", c));
    end
    if (j.out_base != cell_cfg[c].out_base || j.out_size != cell_cfg[c].out_size)
      fail("out ring fields wrong");
    if (int'(j.out_offset) != out_ptr[c])
      fail($sformatf("cell %0d out_offset %0d, expected %0d", c, j.out_offset, out_ptr[c]));
    out_ptr[c] = (out_ptr[c] + int'(j.vectors) * rb) % int'(cell_cfg[c].out_size);
    out_used[c] += int'(j.vectors) * rb;
    if (out_used[c] > int'(cell_cfg[c].out_size))
      fail($sformatf("cell %0d output ring overbooked: %0d", c, out_used[c]));

    id = job_id_next++;
    jobs_db[id] = '{
        cell_id: c,
        tile_seq: t.seq,
        tag: t.tag,
        vectors: int'(j.vectors),
        engine: e,
        read_done: 0,
        rec_done: 0,
        released: 0
    };
    rd_exp_off[e].push_back((t.vec0_off + disp_next[c] * t.vec_beats) % int'(cell_cfg[c].in_size));
    rd_exp_beats[e].push_back(int'(j.vectors) * t.vec_beats);
    rd_req_job[e].push_back(id);
    rel = int'(j.vectors) * t.vec_beats + ((disp_next[c] == 0) ? t.hdr_beats : 0);
    release_exp[c].push_back('{id: id, beats: rel});
    commit_exp[c].push_back('{id: id, beats: int'(j.vectors) * rb});
    eng_jobs[e].push_back(
        '{id: id, cell_id: c, tag: t.tag, tile_seq: t.seq, vectors: int'(j.vectors), words: 0,
        ctx_time: 0, rd_time: -1, read_done: 0,
        extra: (engine_extra_max[e] > 0) ? $urandom_range(engine_extra_max[e]) : 0});

    disp_next[c] += int'(j.vectors);
    vec_disp[c] += int'(j.vectors);
    if (disp_next[c] == t.count) begin
      disp_tile[c]++;
      disp_next[c] = 0;
    end
    disp_log_cell.push_back(c);
    disp_log_vec.push_back(int'(j.vectors));
    disp_log_mod.push_back(int'(j.bits_axis_m1));
    disp_log_first.push_back(int'(j.first_index));
    disp_log_time.push_back(cycle);
    dispatched_jobs[c]++;
    last_dispatch[c] = cycle;
  endtask

  task automatic model_engines();
    for (int e = 0; e < NumEngines; e++) begin
      rd_done[e]  <= 1'b0;
      job_done[e] <= 1'b0;

      // job accepted
      if (job_valid[e] && job_ready[e]) check_dispatch(e);

      // read request accepted
      if (rd_req_valid[e] && rd_req_ready[e]) begin
        if (rd_req_job[e].size() == 0) begin
          fail("read request without a job");
        end else begin
          int id;
          id = rd_req_job[e].pop_front();
          if (int'(rd_req[e].cell_id) != jobs_db[id].cell_id || int'(rd_req[e].offset) != rd_exp_off[e][0] || int'(rd_req[e].beats) != rd_exp_beats[e][0])
            fail($sformatf(
                 "engine %0d read request cell %0d offset %0d beats %0d, expected %0d %0d %0d",
                 e,
                 rd_req[e].cell_id,
                 rd_req[e].offset,
                 rd_req[e].beats,
                 jobs_db[id].cell_id,
                 rd_exp_off[e][0],
                 rd_exp_beats[e][0]
                 ));
          void'(rd_exp_off[e].pop_front());
          void'(rd_exp_beats[e].pop_front());
          for (int i = 0; i < eng_jobs[e].size(); i++)
          if (eng_jobs[e][i].id == id) eng_jobs[e][i].rd_time = cycle;
        end
      end

      // context words, checked against the job they are meant for
      if (ctx_valid[e] && ctx_ready[e]) begin
        int k;
        k = -1;
        for (int i = 0; i < eng_jobs[e].size(); i++) begin
          if (eng_jobs[e][i].words < CtxStreamWords) begin
            k = i;
            break;
          end
        end
        if (k < 0) begin
          fail($sformatf("engine %0d context word with no job", e));
        end else begin
          logic [CtxWordW-1:0] want;
          want = ctx_pattern(
              eng_jobs[e][k].cell_id,
              eng_jobs[e][k].tag,
              eng_jobs[e][k].tile_seq,
              eng_jobs[e][k].words
          );
          if (int'(ctx[e].word) != eng_jobs[e][k].words || ctx[e].data != want)
            fail($sformatf(
                 "engine %0d context word %0d of cell %0d tile %0d wrong (got cell %0d tag %0h word %0d)",
                 e,
                 eng_jobs[e][k].words,
                 eng_jobs[e][k].cell_id,
                 eng_jobs[e][k].tile_seq,
                 ctx[e].data[7:0],
                 ctx[e].data[23:8],
                 ctx[e].word
                 ));
          eng_jobs[e][k].words++;
          ctx_words_checked++;
          if (eng_jobs[e][k].words == CtxStreamWords) eng_jobs[e][k].ctx_time = cycle;
        end
      end

      // the oldest job reads its vectors, then finishes
      if (eng_jobs[e].size() > 0 && !engine_hold[e]) begin
        engine_job_t h;
        h = eng_jobs[e][0];
        if (h.words == CtxStreamWords && h.rd_time >= 0) begin
          longint start;
          start = eng_busy_until[e];
          if (h.ctx_time > start) start = h.ctx_time;
          if (h.rd_time > start) start = h.rd_time;
          if (!h.read_done && cycle >= start + longint'(h.vectors * engine_ii * 3 / 4)) begin
            eng_jobs[e][0].read_done = 1;
            jobs_db[h.id].read_done  = 1;
            rd_done[e] <= 1'b1;
          end else if (h.read_done && cycle >= start + longint'(h.vectors * engine_ii) + longint'(h.extra)) begin
            jobs_db[h.id].rec_done = 1;
            for (int i = 0; i < h.id; i++) begin
              if (jobs_db.exists(
                      i
                  ) && jobs_db[i].cell_id == h.cell_id && !jobs_db[i].rec_done) begin
                inversions++;
                break;
              end
            end
            job_done[e] <= 1'b1;
            eng_busy_until[e] = cycle;
            void'(eng_jobs[e].pop_front());
            jobs_done_count++;
          end
        end
      end

      job_ready[e]    <= eng_jobs[e].size() < JobSlots && !engine_hold[e];
      rd_req_ready[e] <= $urandom_range(99) < rd_ready_pct;
      ctx_ready[e]    <= $urandom_range(99) < ctx_ready_pct;
    end
  endtask

  task automatic model_retire();
    // input release, oldest job first, only after its read
    if (release_valid) begin
      int c;
      c = int'(release_cell);
      if (release_exp[c].size() == 0) begin
        fail($sformatf("cell %0d release with no job", c));
      end else begin
        expect_t x;
        x = release_exp[c].pop_front();
        if (int'(release_beats) != x.beats)
          fail($sformatf("cell %0d release of %0d beats, expected %0d", c, release_beats, x.beats));
        if (!jobs_db[x.id].read_done)
          fail($sformatf("cell %0d job %0d released before its read", c, x.id));
        jobs_db[x.id].released = 1;
        in_free[c] += int'(release_beats);
      end
    end

    // commit after records and release, in dispatch order
    if (commit_valid) begin
      int c;
      c = int'(commit_cell);
      if (commit_exp[c].size() == 0) begin
        fail($sformatf("cell %0d commit with no job", c));
      end else begin
        expect_t x;
        x = commit_exp[c].pop_front();
        if (int'(commit_beats) != x.beats)
          fail($sformatf("cell %0d commit of %0d beats, expected %0d", c, commit_beats, x.beats));
        if (!jobs_db[x.id].rec_done || !jobs_db[x.id].released)
          fail($sformatf("cell %0d job %0d committed early", c, x.id));
        drain_q.push_back('{cell_id: c, beats: x.beats, time_ready: cycle + longint'(drain_delay)
                          });
        committed[c]++;
        jobs_db.delete(x.id);
      end
    end
  endtask

  task automatic model_drain();
    out_free_valid <= 1'b0;
    for (int i = 0; i < drain_q.size(); i++) begin
      if (drain_q[i].time_ready <= cycle && !drain_stall[drain_q[i].cell_id]) begin
        out_free_valid <= 1'b1;
        out_free_cell  <= CellW'(drain_q[i].cell_id);
        out_free_beats <= (OutAddrW + 1)'(drain_q[i].beats);
        out_used[drain_q[i].cell_id] -= drain_q[i].beats;
        drain_q.delete(i);
        break;
      end
    end
    for (int c = 0; c < NumCells; c++) drain_busy[c] <= drain_busy_force[c];
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_take_valid <= 1'b0;
      slot_count_valid <= 1'b0;
      ctx_wr_valid    <= 1'b0;
      ctx_done_valid  <= 1'b0;
      out_free_valid  <= 1'b0;
      prep_busy       <= '0;
      rd_done         <= '0;
      job_done        <= '0;
      job_ready       <= '0;
      rd_req_ready    <= '0;
      ctx_ready       <= '0;
      vec_count       <= '0;
      in_stalled      <= '0;
      drain_busy      <= '0;
    end else begin
      model_retire();
      model_engines();
      model_drain();
      model_prep();
      model_sender();
      if (count_empty) begin
        for (int e = 0; e < NumEngines; e++) engine_empty += longint'(eng_jobs[e].size() == 0);
      end
      for (int c = 0; c < NumCells; c++) begin
        if (cell_clear[c]) begin
          clear_cell_model(c);
          send_on[c] = 0;
        end
      end
    end
  end

  // ===========================================================================
  // Sequencing helpers
  // ===========================================================================

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    ctl_enable = '0;
    ctl_disable = '0;
    ctl_flush = '0;
    ev_fault = '0;
    for (int c = 0; c < NumCells; c++) begin
      cell_cfg[c] = '0;
      cell_cfg[c].bits_axis_m1 = 2'd0;
      cell_cfg[c].k = KW'(Cfg.k_max);
      cell_cfg[c].clip = 8'd12;
      cell_cfg[c].weight = 3'd1;
      cell_cfg[c].in_base = InAddrW'(c * 128);
      cell_cfg[c].in_size = RingSizeW'(128);
      cell_cfg[c].out_base = OutAddrW'(c * 128);
      cell_cfg[c].out_size = RingSizeW'(128);
      send_on[c] = 0;
      tiles_left[c] = -1;
      tile_count[c] = 32;
      tile_nt_m1[c] = 3;
      tile_nr_m1[c] = 7;
      tile_prior[c] = 1;
      vec_limit[c] = 32'h7fff_ffff;
      burst[c] = 1;
      arrive_share[c] = 0;
      prep_hold[c] = 0;
      drain_stall[c] = 0;
      drain_busy_force[c] = 0;
      tile_seq_next[c] = 0;
      cfg_changed[c] = 0;
      committed[c] = 0;
      dispatched_jobs[c] = 0;
      last_dispatch[c] = 0;
      clear_cell_model(c);
    end
    for (int e = 0; e < NumEngines; e++) begin
      eng_jobs[e].delete();
      rd_exp_off[e].delete();
      rd_exp_beats[e].delete();
      rd_req_job[e].delete();
      eng_busy_until[e] = 0;
      engine_extra_max[e] = 0;
      engine_hold[e] = 0;
    end
    drain_q.delete();
    jobs_db.delete();
    job_id_next = 0;
    disp_log_cell.delete();
    disp_log_vec.delete();
    disp_log_mod.delete();
    disp_log_first.delete();
    disp_log_time.delete();
    inversions = 0;
    jobs_done_count = 0;
    count_empty = 0;
    engine_empty = 0;
    drain_delay = 8;
    prep_delay = 16;
    engine_ii = 8;
    rd_ready_pct = 100;
    ctx_ready_pct = 100;
    prep_state = PrepIdle;
    prep_rr = NumCells - 1;
    prep_left = 0;
    count_lag = 0;
    prep_front = 0;
    front_full = 0;
    front_left = 0;
    for (int c = 0; c < NumCells; c++) prep_inflight[c] = 0;
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);
  endtask

  task automatic pulse_enable(input int c);
    ctl_enable[c] = 1'b1;
    wait_cycles(1);
    ctl_enable[c] = 1'b0;
  endtask

  task automatic pulse_flush(input int c);
    ctl_flush[c] = 1'b1;
    wait_cycles(1);
    ctl_flush[c] = 1'b0;
  endtask

  task automatic pulse_disable(input int c);
    ctl_disable[c] = 1'b1;
    wait_cycles(1);
    ctl_disable[c] = 1'b0;
  endtask

  task automatic pulse_fault(input int c);
    ev_fault[c] = 1'b1;
    wait_cycles(1);
    ev_fault[c] = 1'b0;
  endtask

  task automatic set_mod(input int c, input int mod_m1);
    cell_cfg[c].bits_axis_m1 = 2'(mod_m1);
    cfg_changed[c] = cycle;
  endtask

  // waits until the cell has no job in flight and nothing left to send
  task automatic wait_idle(input int c, input int limit, output bit ok);
    int n;
    ok = 0;
    for (n = 0; n < limit; n++) begin
      if (release_exp[c].size() == 0 && commit_exp[c].size() == 0 && drain_q.size() == 0) begin
        ok = 1;
        break;
      end
      wait_cycles(1);
    end
  endtask

  function automatic int job_sizes_of(input int c, input int first, ref int sizes[$]);
    sizes.delete();
    for (int i = 0; i < disp_log_cell.size(); i++) begin
      if (disp_log_cell[i] == c && i >= first) sizes.push_back(disp_log_vec[i]);
    end
    return sizes.size();
  endfunction

  function automatic string list_str(ref int values[$]);
    string s;
    s = "";
    foreach (values[i]) s = {s, $sformatf("%0d ", values[i])};
    return s;
  endfunction

  `include "tb_mzd_sched_tests.svh"

endmodule
