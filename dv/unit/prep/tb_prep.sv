// =============================================================================
// tb_prep.sv : prep unit testbench against NumPy expected values
// =============================================================================

module tb_prep;
  import mzd_pkg::*;

  // ===========================================================================
  // Parameters and stimulus storage
  // ===========================================================================
  localparam int unsigned NumCells = 8;
  localparam int unsigned MaxTiles = 400;
  localparam int unsigned NumPhases = 3;
  localparam int unsigned Entries = DimMax * DimMax;
  localparam real MmseScale = 1048576.0;  // 2^20
  localparam real RecipScale = 65536.0;  // 2^16
  localparam real TolMmseRel = 2.0 ** -16;  // of max |A|
  localparam real TolMmseCond = 2.0 ** -18;  // of max |A| per unit of condition number
  localparam real TolRecipRel = 2.0 ** -20;
  localparam real RateLimit = 128.0;
  localparam int unsigned Timeout = 400000;

  string vec_path;
  int num_tiles;
  int tile_phase[MaxTiles];
  int tile_cell[MaxTiles];
  int tile_arrival[MaxTiles];
  int tile_nt[MaxTiles];
  int tile_nr[MaxTiles];
  int tile_beats[MaxTiles];
  real tile_cond[MaxTiles];
  logic [InBeatW-1:0] tile_data[MaxTiles][HdrBeatsMax];
  longint gram_exp[MaxTiles][Entries];
  real mmse_exp[MaxTiles][Entries];
  real inv_sigma2_exp[MaxTiles];
  real inv_sigma_exp[MaxTiles];
  logic [InAddrW-1:0] tile_offset[MaxTiles];

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic clk;
  logic rst_n;
  logic [NumCells-1:0] hdr_avail;
  logic [NumCells-1:0] slot_free;
  logic [NumCells-1:0][PrepWantW-1:0] want;
  logic slot_take_valid;
  logic [CellW-1:0] slot_take_cell;
  logic slot_count_valid;
  logic [CellW-1:0] slot_count_cell;
  logic [TileVecW-1:0] slot_count;
  logic hdr_req_valid;
  logic [CellW-1:0] hdr_req_cell;
  logic hdr_req_ready;
  logic hdr_beat_valid;
  logic [InBeatW-1:0] hdr_beat_data;
  logic hdr_beat_last;
  logic [InAddrW-1:0] hdr_vec_offset;
  logic hdr_beat_ready;
  logic ctx_wr_valid;
  logic [CellW-1:0] ctx_wr_cell;
  logic [CtxWordIdxW-1:0] ctx_wr_word;
  logic [CtxWordW-1:0] ctx_wr_data;
  logic ctx_wr_ready;
  logic ctx_done_valid;
  logic [CellW-1:0] ctx_done_cell;
  mzd_tile_meta_t ctx_done_meta;
  logic [NumCells-1:0] busy;

  mzd_prep #(
      .Cfg(MzdCfgDefault)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .hdr_avail_i       (hdr_avail),
      .slot_free_i       (slot_free),
      .want_i            (want),
      .slot_take_valid_o (slot_take_valid),
      .slot_take_cell_o  (slot_take_cell),
      .slot_count_valid_o(slot_count_valid),
      .slot_count_cell_o (slot_count_cell),
      .slot_count_o      (slot_count),
      .hdr_req_valid_o   (hdr_req_valid),
      .hdr_req_cell_o    (hdr_req_cell),
      .hdr_req_ready_i   (hdr_req_ready),
      .hdr_beat_valid_i  (hdr_beat_valid),
      .hdr_beat_data_i   (hdr_beat_data),
      .hdr_beat_last_i   (hdr_beat_last),
      .hdr_vec_offset_i  (hdr_vec_offset),
      .hdr_beat_ready_o  (hdr_beat_ready),
      .ctx_wr_valid_o    (ctx_wr_valid),
      .ctx_wr_cell_o     (ctx_wr_cell),
      .ctx_wr_word_o     (ctx_wr_word),
      .ctx_wr_data_o     (ctx_wr_data),
      .ctx_wr_ready_i    (ctx_wr_ready),
      .ctx_done_valid_o  (ctx_done_valid),
      .ctx_done_cell_o   (ctx_done_cell),
      .ctx_done_meta_o   (ctx_done_meta),
      .busy_o            (busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Stimulus file
  // ===========================================================================
  task automatic load_vectors();
    int fd;
    int code;
    string word;
    fd = $fopen(vec_path, "r");
    if (fd == 0) begin
      $fatal(1, "FAIL prep_load: cannot open %s", vec_path);
    end
    code = $fscanf(fd, "%d", num_tiles);
    for (int t = 0; t < num_tiles; t++) begin
      code = $fscanf(
          fd,
          "%s %d %d %d %d %d %d %e",
          word,
          tile_phase[t],
          tile_cell[t],
          tile_arrival[t],
          tile_nt[t],
          tile_nr[t],
          tile_beats[t],
          tile_cond[t]
      );
      if (code != 8 || word != "tile") begin
        $fatal(1, "FAIL prep_load: bad record %0d", t);
      end
      for (int b = 0; b < tile_beats[t]; b++) begin
        code = $fscanf(fd, "%h", tile_data[t][b]);
      end
      for (int e = 0; e < int'(Entries); e++) begin
        code = $fscanf(fd, "%d", gram_exp[t][e]);
      end
      for (int e = 0; e < int'(Entries); e++) begin
        code = $fscanf(fd, "%e", mmse_exp[t][e]);
      end
      code = $fscanf(fd, "%e %e", inv_sigma2_exp[t], inv_sigma_exp[t]);
      tile_offset[t] = InAddrW'($urandom);
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // Scheduler and ingress models
  // ===========================================================================
  int cycle;
  int phase;
  int pending[NumCells][$];
  int free_slots[NumCells];
  int slot_at[NumCells];
  int release_at[NumCells][$];
  int take_tile[$];
  int take_time[$];
  int take_cell[$];
  int held_until[NumCells];
  int held_cell;
  int visit_cell;
  int visit_left;
  logic [NumCells-1:0] eligible_prev;
  logic [NumCells-1:0][PrepWantW-1:0] want_prev;
  int choices;
  int repeats;
  int count_owed;
  int count_cell;
  int counts_seen;
  int visits_cut;
  int stream_tile;
  int stream_beat;
  int stream_gap;
  int req_gap;
  int phase_done;
  int phase_tiles;
  int phase_start;
  int done_time[$];
  int errors[NumPhases];
  real worst_mmse[NumPhases];
  real worst_recip[NumPhases];
  real worst_rel_good;
  real worst_rel_cond;
  int check_tile;
  int check_word;
  int ready_pct;
  int gap_pct;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic logic cell_avail(int c);
    if (pending[c].size() == 0) begin
      return 1'b0;
    end
    return (cycle - phase_start) >= tile_arrival[pending[c][0]];
  endfunction

  always_comb begin
    for (int c = 0; c < int'(NumCells); c++) begin
      hdr_avail[c] = rst_n && cell_avail(c);
      slot_free[c] = rst_n && (free_slots[c] > 0) && ((cycle - phase_start) >= slot_at[c]);
    end
  end

  // vector count in the header of a tile
  function automatic int header_count(int t);
    return int'(tile_data[t][0][31:16]);
  endfunction

  // Vectors wanted by a cell: none, one, exactly its next tile or its next
  // two tiles, or counts that end inside a tile. A large want is followed by
  // none, so that visits end on a want of zero.
  function automatic int wanted(int c, int step);
    int first;
    int second;
    first  = (pending[c].size() > 0) ? header_count(pending[c][0]) : 1;
    second = (pending[c].size() > 1) ? header_count(pending[c][1]) : 1;
    unique case (step)
      1: return (1 << PrepWantW) - 1;
      3: return first + second;
      4: return 257;
      6: return first;
      7: return 1;
      default: return 0;
    endcase
  endfunction

  // The choice is registered, so a take follows the headers, slots and wanted
  // vectors of the cycle before. A taken cell is held until two cycles after
  // its last header beat. The visited cell is taken again while its visit has
  // vectors left and it still wants vectors, otherwise the next eligible cell
  // in cell order that wants vectors starts a visit of that many vectors. The
  // header count of each tile of the visited cell is taken off the visit as
  // its first header beat is read. A visit ends when its cell is not eligible
  // while prep is free.
  always @(posedge clk) begin
    logic [NumCells-1:0] eligible_now;
    if (!rst_n) begin
      eligible_prev <= '0;
      want_prev     <= '0;
      want          <= '0;
      held_until    <= '{default: -1};
      held_cell     <= 0;
      visit_cell    <= NumCells - 1;
      visit_left    <= 0;
    end else begin
      for (int c = 0; c < int'(NumCells); c++) begin
        eligible_now[c] = hdr_avail[c] && slot_free[c] && cycle > held_until[c]
            && !(slot_take_valid && int'(slot_take_cell) == c);
        want[c] <= PrepWantW'(wanted(c, (c + cycle / 73) % 8));
      end
      if (slot_take_valid) begin
        int c;
        int want_cell;
        bit continued;
        c = int'(slot_take_cell);
        want_cell = -1;
        continued = eligible_prev[visit_cell] && visit_left > 0 && want_prev[visit_cell] != '0;
        if (continued) begin
          want_cell = visit_cell;
        end else begin
          for (int i = 1; i <= int'(NumCells) && want_cell < 0; i++) begin
            int n;
            n = (visit_cell + i) % NumCells;
            if (eligible_prev[n] && want_prev[n] != '0) want_cell = n;
          end
        end
        if (c != want_cell) begin
          $display("ERROR take of cell %0d, want cell %0d (visit of cell %0d, %0d vectors left)",
                   c, want_cell, visit_cell, visit_left);
          errors[phase]++;
        end
        if ($countones(eligible_prev) > 1) choices++;
        if (continued) repeats++;
        if (!continued && visit_left > 0 && eligible_prev[visit_cell] && want_prev[visit_cell] == '0)
          visits_cut++;
        visit_left <= continued ? visit_left : int'(want_prev[c]);
        visit_cell <= c;
        held_until[c] <= 1 << 30;
        held_cell <= c;
      end else if (u_dut.front_q == 0 && !eligible_now[visit_cell]) begin
        visit_left <= 0;
      end else if (hdr_beat_valid && hdr_beat_ready && stream_beat == 0 && held_cell == visit_cell)
      begin
        visit_left <= (visit_left > header_count(stream_tile)) ?
            visit_left - header_count(stream_tile) : 0;
      end
      if (hdr_beat_valid && hdr_beat_ready && hdr_beat_last) begin
        held_until[held_cell] <= cycle + 2;
      end
      eligible_prev <= eligible_now;
      want_prev     <= want;
    end
  end

  // header stream, one packet at a time
  always @(posedge clk) begin
    if (!rst_n) begin
      stream_tile    <= -1;
      hdr_req_ready  <= 1'b0;
      hdr_beat_valid <= 1'b0;
    end else begin
      hdr_req_ready <= ($urandom_range(99) >= gap_pct) && stream_tile < 0;
      if (hdr_req_valid && hdr_req_ready) begin
        int t;
        t = pending[hdr_req_cell].pop_front();
        take_tile.push_back(t);
        take_time.push_back(cycle);
        take_cell.push_back(hdr_req_cell);
        stream_tile   <= t;
        stream_beat   <= 0;
        hdr_req_ready <= 1'b0;
        if (tile_cell[t] != int'(hdr_req_cell)) begin
          $display("ERROR request for cell %0d, tile %0d belongs to %0d", hdr_req_cell, t,
                   tile_cell[t]);
          errors[phase]++;
        end
      end
      if (hdr_beat_valid && hdr_beat_ready) begin
        hdr_beat_valid <= 1'b0;
        if (hdr_beat_last) begin
          stream_tile <= -1;
        end else begin
          stream_beat <= stream_beat + 1;
        end
      end else if (stream_tile >= 0 && !hdr_beat_valid && $urandom_range(99) >= gap_pct) begin
        hdr_beat_valid <= 1'b1;
      end
    end
  end

  // One count per take, in the cycle of the tile's first header beat, for
  // the taken cell and with the header's vector count.
  always @(posedge clk) begin
    if (!rst_n) begin
      count_owed <= 0;
      count_cell <= 0;
    end else begin
      logic first_beat;
      first_beat = hdr_beat_valid && hdr_beat_ready && stream_beat == 0;
      if (slot_count_valid != first_beat) begin
        $display("ERROR count report %0d in a cycle with first header beat %0d", slot_count_valid,
                 first_beat);
        errors[phase]++;
      end
      if (slot_count_valid) begin
        if (count_owed != 1 || int'(slot_count_cell) != count_cell
            || int'(slot_count) != header_count(
                stream_tile
            )) begin
          $display("ERROR count %0d of cell %0d, want %0d of cell %0d (%0d counts owed)",
                   slot_count, slot_count_cell, header_count(stream_tile), count_cell, count_owed);
          errors[phase]++;
        end
        counts_seen <= counts_seen + 1;
      end
      if (slot_take_valid) begin
        if (count_owed - int'(slot_count_valid) != 0) begin
          $display("ERROR take of cell %0d before the count of the take before", slot_take_cell);
          errors[phase]++;
        end
        count_cell <= int'(slot_take_cell);
      end
      count_owed <= count_owed + int'(slot_take_valid) - int'(slot_count_valid);
    end
  end

  // beat of the packet being streamed
  always_comb begin
    hdr_beat_data  = '0;
    hdr_beat_last  = 1'b0;
    hdr_vec_offset = '0;
    if (stream_tile >= 0) begin
      hdr_beat_data  = tile_data[stream_tile][stream_beat];
      hdr_beat_last  = (stream_beat == tile_beats[stream_tile] - 1);
      hdr_vec_offset = tile_offset[stream_tile];
    end
  end

  // slots come back some time after ctx_done
  always @(posedge clk) begin
    if (rst_n) begin
      ctx_wr_ready <= $urandom_range(99) < ready_pct;
      for (int c = 0; c < int'(NumCells); c++) begin
        if (release_at[c].size() != 0 && release_at[c][0] <= cycle) begin
          void'(release_at[c].pop_front());
          free_slots[c] <= free_slots[c] + 1 - int'(slot_take_valid && slot_take_cell == CellW'(c));
        end else if (slot_take_valid && slot_take_cell == CellW'(c)) begin
          free_slots[c] <= free_slots[c] - 1;
        end
      end
    end else begin
      ctx_wr_ready <= 1'b0;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  function automatic real max_abs(int t);
    real m;
    m = 0.0;
    for (int e = 0; e < int'(Entries); e++) begin
      if (mmse_exp[t][e] > m) m = mmse_exp[t][e];
      if (-mmse_exp[t][e] > m) m = -mmse_exp[t][e];
    end
    return m;
  endfunction

  function automatic real recip_error(logic [RecipW-1:0] got, real expect_value);
    real want;
    want = expect_value * RecipScale;
    if (want >= 4294967295.0) begin
      return (got == '1) ? 0.0 : 1.0;
    end
    return ((real'(got) > want) ? real'(got) - want : want - real'(got)) /
        ((want * TolRecipRel > 1.0) ? want * TolRecipRel : 1.0);
  endfunction

  function automatic mzd_tile_meta_t expected_meta(int t);
    mzd_tile_meta_t meta;
    logic [InBeatW-1:0] h;
    h = tile_data[t][0];
    meta = '0;
    meta.hdr.nt_m1 = NtW'(h[7:0] - 1);
    meta.hdr.nr_m1 = NrW'(h[15:8] - 1);
    meta.hdr.count = TileVecW'(h[31:16]);
    meta.hdr.priors = h[32];
    meta.hdr.reuse_order = h[33];
    meta.hdr.prior_beats = h[41:40];
    meta.hdr.tag = h[63:48];
    meta.hdr.sigma2 = h[95:64];
    meta.vec_offset = tile_offset[t];
    meta.hdr_beats = 4'(tile_beats[t]);
    meta.vec_beats = 3'((tile_nr[t] + 7) / 8 + int'(h[41:40]));
    return meta;
  endfunction

  task automatic check_word_data(int t, int w, logic [CtxWordW-1:0] data);
    mzd_tile_meta_t got;
    mzd_tile_meta_t want;
    real scale;
    real tol;
    real err;
    if (w == 0) begin
      got  = mzd_tile_meta_t'(data[$bits(mzd_tile_meta_t)-1:0]);
      want = expected_meta(t);
      if (data[CtxWordW-1:$bits(
              mzd_tile_meta_t
          )] != '0 || got[$bits(
              mzd_tile_meta_t
          )-1:2*RecipW] != want[$bits(
              mzd_tile_meta_t
          )-1:2*RecipW]) begin
        $display("ERROR tile %0d meta %h want %h", t, got, want);
        errors[phase]++;
      end
      err = recip_error(got.inv_sigma2, inv_sigma2_exp[t]);
      if (recip_error(got.inv_sigma, inv_sigma_exp[t]) > err) begin
        err = recip_error(got.inv_sigma, inv_sigma_exp[t]);
      end
      if (err > worst_recip[phase]) worst_recip[phase] = err;
      if (err > 1.0) begin
        $display("ERROR tile %0d reciprocals %0d %0d want %f %f", t, got.inv_sigma2, got.inv_sigma,
                 inv_sigma2_exp[t] * RecipScale, inv_sigma_exp[t] * RecipScale);
        errors[phase]++;
      end
    end else if (w < int'(CtxGramWord)) begin
      logic [InBeatW-1:0] want_beat;
      want_beat = (w < tile_beats[t]) ? tile_data[t][w] : '0;
      if (data != want_beat) begin
        $display("ERROR tile %0d H word %0d", t, w);
        errors[phase]++;
      end
    end else if (w < int'(CtxMmseWord)) begin
      for (int j = 0; j < int'(DimMax); j++) begin
        int i;
        i = w - int'(CtxGramWord);
        if (longint'($signed(data[32*j+:32])) != gram_exp[t][8*i+j]) begin
          $display("ERROR tile %0d G[%0d][%0d] = %0d want %0d", t, i, j, $signed(data[32*j+:32]),
                   gram_exp[t][8*i+j]);
          errors[phase]++;
        end
      end
    end else begin
      scale = max_abs(t);
      tol   = scale * (TolMmseRel + TolMmseCond * tile_cond[t]) + 1.0 / MmseScale;
      for (int j = 0; j < int'(DimMax); j++) begin
        int  i;
        real value;
        i = w - int'(CtxMmseWord);
        value = real'($signed(data[32*j+:32])) / MmseScale;
        err = value - mmse_exp[t][8*i+j];
        if (err < 0.0) err = -err;
        if (err / tol > worst_mmse[phase]) worst_mmse[phase] = err / tol;
        if (tile_cond[t] < 100.0 && err / scale > worst_rel_good) worst_rel_good = err / scale;
        if (err / scale / tile_cond[t] > worst_rel_cond)
          worst_rel_cond = err / scale / tile_cond[t];
        if (err > tol) begin
          $display("ERROR tile %0d A[%0d][%0d] = %g want %g (cond %g)", t, i, j, value,
                   mmse_exp[t][8*i+j], tile_cond[t]);
          errors[phase]++;
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && ctx_wr_valid && ctx_wr_ready) begin
      if (check_tile >= take_tile.size()) begin
        $display("ERROR context write before any header request");
        errors[phase]++;
      end else begin
        int t;
        t = take_tile[check_tile];
        if (int'(ctx_wr_cell) != tile_cell[t] || int'(ctx_wr_word) != check_word) begin
          $display("ERROR write cell %0d word %0d, want cell %0d word %0d", ctx_wr_cell,
                   ctx_wr_word, tile_cell[t], check_word);
          errors[phase]++;
        end
        check_word_data(t, check_word, ctx_wr_data);
        check_word <= (check_word == int'(CtxStreamWords) - 1) ? 0 : check_word + 1;
      end
    end
    if (rst_n && ctx_done_valid) begin
      int t;
      t = take_tile[check_tile];
      if (check_word != 0 || int'(ctx_done_cell) != tile_cell[t] || ctx_done_meta[$bits(
              mzd_tile_meta_t
          )-1:2*RecipW] != expected_meta(
              t
          ) [$bits(
              mzd_tile_meta_t
          )-1:2*RecipW]) begin
        $display("ERROR ctx_done for tile %0d", t);
        errors[phase]++;
      end
      if (!busy[ctx_done_cell]) begin
        $display("ERROR busy low before ctx_done of cell %0d", ctx_done_cell);
        errors[phase]++;
      end
      done_time.push_back(cycle);
      release_at[ctx_done_cell].push_back(cycle + ((phase == 2) ? 0 : $urandom_range(200)));
      check_tile <= check_tile + 1;
      phase_done <= phase_done + 1;
    end
  end

  // ===========================================================================
  // Phases
  // ===========================================================================
  task automatic run_phase(int p, int slots, int ready, int gaps);
    phase = p;
    phase_tiles = 0;
    for (int c = 0; c < int'(NumCells); c++) begin
      free_slots[c] = slots;
      slot_at[c] = 0;
    end
    if (p == 0) begin
      slot_at[1] = 400;
      slot_at[5] = 30;
      free_slots = '{default: 1};
    end
    ready_pct = ready;
    gap_pct = gaps;
    phase_start = cycle;
    for (int t = 0; t < num_tiles; t++) begin
      if (tile_phase[t] == p) begin
        pending[tile_cell[t]].push_back(t);
        phase_tiles++;
      end
    end
    phase_done = 0;
    fork
      begin
        wait (phase_done == phase_tiles);
      end
      begin
        repeat (Timeout) @(posedge clk);
        $display("ERROR phase %0d timed out after %0d of %0d tiles", p, phase_done, phase_tiles);
        errors[p]++;
      end
    join_any
    disable fork;
    repeat (4) @(posedge clk);
  endtask

  initial begin
    int  rate_first;
    int  rate_last;
    real rate;
    int  lat_min;
    int  lat_max;
    if (!$value$plusargs("vectors=%s", vec_path)) begin
      vec_path = "prep_vectors.txt";
    end
    void'($urandom(11));
    load_vectors();
    cycle = 0;
    check_tile = 0;
    check_word = 0;
    rst_n = 1'b0;
    ready_pct = 0;
    gap_pct = 0;
    free_slots = '{default: 0};
    slot_at = '{default: 0};
    errors = '{default: 0};
    worst_mmse = '{default: 0.0};
    worst_recip = '{default: 0.0};
    worst_rel_good = 0.0;
    worst_rel_cond = 0.0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    choices = 0;
    repeats = 0;
    visits_cut = 0;
    counts_seen = 0;
    run_phase(0, 1, 60, 40);
    if (errors[0] == 0) $display("PASS prep_order");
    else $display("FAIL prep_order: %0d errors", errors[0]);

    run_phase(1, 2, 70, 30);
    $display("prep_random: worst A error %.3f of tolerance, worst reciprocal error %.3f",
             worst_mmse[1], worst_recip[1]);
    $display("prep_random: max |dA|/max|A| %.2e at cond < 100, max |dA|/(max|A| cond) %.2e",
             worst_rel_good, worst_rel_cond);
    if (errors[1] == 0) $display("PASS prep_random");
    else $display("FAIL prep_random: %0d errors", errors[1]);

    rate_first = done_time.size();
    run_phase(2, 4, 100, 0);
    rate_last = done_time.size() - 1;
    rate = real'(done_time[rate_last] - done_time[rate_first + 4]) /
        real'(rate_last - rate_first - 4);
    lat_min = 1 << 30;
    lat_max = 0;
    for (int k = take_time.size() - 24; k < take_time.size(); k++) begin
      int lat;
      lat = done_time[k] - take_time[k];
      if (lat < lat_min) lat_min = lat;
      if (lat > lat_max) lat_max = lat;
    end
    $display("prep_rate: %.1f cycles per tile at Nr 16 Nt 4, request to ctx_done %0d..%0d cycles",
             rate, lat_min, lat_max);
    if (rate > RateLimit) begin
      $display("ERROR rate %.1f cycles per tile exceeds %.0f", rate, RateLimit);
      errors[2]++;
    end
    if (errors[2] == 0) $display("PASS prep_rate");
    else $display("FAIL prep_rate: %0d errors", errors[2]);

    // every take of the three phases is checked against the cell order
    $display("prep_visits: %0d takes with a choice of cells, %0d more tiles of the visited cell",
             choices, repeats);
    $display("prep_visits: %0d visits ended by a want of zero, %0d counts for %0d takes",
             visits_cut, counts_seen, take_tile.size());
    if (counts_seen != take_tile.size()) begin
      $display("FAIL prep_visits: %0d counts reported for %0d takes", counts_seen,
               take_tile.size());
      errors[0]++;
    end else if (choices < 20 || repeats < 20 || visits_cut < 20) begin
      $display("FAIL prep_visits: too few takes with a choice to check the cell order");
      errors[0]++;
    end else begin
      $display("PASS prep_visits");
    end

    if (errors[0] + errors[1] + errors[2] != 0) begin
      $fatal(1, "prep unit test failed");
    end
    $finish;
  end

endmodule
