// =============================================================================
// mzd_axis_sink_bfm.sv : output stream sink granting downstream credits
// =============================================================================

module mzd_axis_sink_bfm #(
    parameter type req_t = mzd_pkg::mzd_axis_out_req_t,
    parameter type rsp_t = mzd_pkg::mzd_axis_out_rsp_t,
    parameter type dcredit_req_t = mzd_pkg::mzd_dcredit_req_t,
    parameter type dcredit_rsp_t = mzd_pkg::mzd_dcredit_rsp_t,
    parameter int unsigned NumDest = 16
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  req_t         req_i,
    output rsp_t         rsp_o,
    output dcredit_req_t dcredit_req_o,
    input  dcredit_rsp_t dcredit_rsp_i
);

  localparam int unsigned BeatW = mzd_pkg::OutBeatW;
  localparam int unsigned RecW = BeatW * mzd_pkg::RecBeatsMax;
  localparam int unsigned GrantMax = (1 << mzd_pkg::CreditW) - 1;

  // ===========================================================================
  // Test controls and collected records
  // ===========================================================================

  logic [RecW-1:0] rec_q       [NumDest][$];
  int              rec_beats_q [NumDest][$];
  int              received    [NumDest];
  int              granted     [NumDest];
  int              to_grant    [NumDest];
  bit              auto_return [NumDest];
  int unsigned     ready_pct = 100;
  int unsigned     grant_gap_pct = 50;
  int              errors = 0;

  logic [RecW-1:0] partial     [NumDest];
  int              partial_len [NumDest];

  task automatic grant(input int unsigned cell_id, input int beats);
    to_grant[cell_id] += beats;
  endtask

  // Credits loaded through the DCREDIT register count as granted.
  task automatic note_loaded(input int unsigned cell_id, input int beats);
    granted[cell_id] += beats;
  endtask

  task automatic forget(input int unsigned cell_id);
    rec_q[cell_id].delete();
    rec_beats_q[cell_id].delete();
    partial_len[cell_id] = 0;
  endtask

  // A block reset clears the count, so the sink starts its accounting again.
  task automatic clear_counts(input int unsigned cell_id);
    forget(cell_id);
    partial[cell_id] = '0;
    received[cell_id] = 0;
    granted[cell_id] = 0;
    to_grant[cell_id] = 0;
  endtask

  // A DCREDIT load replaces the count.
  task automatic note_replaced(input int unsigned cell_id, input int beats);
    granted[cell_id] = received[cell_id] + beats;
  endtask

  initial begin
    for (int c = 0; c < NumDest; c++) begin
      received[c] = 0;
      granted[c] = 0;
      to_grant[c] = 0;
      auto_return[c] = 1'b0;
      partial[c] = '0;
      partial_len[c] = 0;
    end
  end

  // ===========================================================================
  // Backpressure and record collection
  // ===========================================================================

  logic ready_q;

  assign rsp_o.tready = ready_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ($urandom_range(99) < ready_pct);
      if (req_i.tvalid && rsp_o.tready) begin
        int cell_id;
        cell_id = int'(req_i.tdest);
        if (cell_id >= NumDest) begin
          $display("sink_bfm: TDEST %0d out of range", cell_id);
          errors++;
        end else begin
          received[cell_id]++;
          if (received[cell_id] > granted[cell_id]) begin
            $display("sink_bfm: cell %0d sent beat %0d with %0d credits granted", cell_id,
                     received[cell_id], granted[cell_id]);
            errors++;
          end
          if (partial_len[cell_id] < mzd_pkg::RecBeatsMax) begin
            partial[cell_id][BeatW*partial_len[cell_id]+:BeatW] = req_i.tdata;
          end
          partial_len[cell_id]++;
          if (req_i.tlast) begin
            rec_q[cell_id].push_back(partial[cell_id]);
            rec_beats_q[cell_id].push_back(partial_len[cell_id]);
            partial[cell_id] = '0;
            partial_len[cell_id] = 0;
          end
          if (auto_return[cell_id]) to_grant[cell_id]++;
        end
      end
    end
  end

  // ===========================================================================
  // Downstream credit messages
  // ===========================================================================

  dcredit_req_t msg_q;
  int unsigned  grant_cell;

  assign dcredit_req_o = msg_q;

  initial grant_cell = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_q <= '0;
    end else begin
      if (msg_q.valid && dcredit_rsp_i.ready) begin
        granted[int'(msg_q.cell_id)] += int'(msg_q.beats);
      end
      if (!msg_q.valid || dcredit_rsp_i.ready) begin
        dcredit_req_t next;
        next = '0;
        if ($urandom_range(99) >= grant_gap_pct) begin
          for (int i = 0; i < NumDest; i++) begin
            int unsigned cell_id;
            cell_id = (grant_cell + i) % NumDest;
            if (to_grant[cell_id] > 0) begin
              int beats;
              beats = $urandom_range((to_grant[cell_id] < 8) ? to_grant[cell_id] : 8, 1);
              if (beats > GrantMax) beats = GrantMax;
              to_grant[cell_id] -= beats;
              next.valid = 1'b1;
              next.cell_id = cell_id[mzd_pkg::DestW-1:0];
              next.beats = beats[mzd_pkg::CreditW-1:0];
              grant_cell = (cell_id + 1) % NumDest;
              break;
            end
          end
        end
        msg_q <= next;
      end
    end
  end

endmodule
