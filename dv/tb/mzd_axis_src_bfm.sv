// =============================================================================
// mzd_axis_src_bfm.sv : input stream source honouring cell credits
// =============================================================================

module mzd_axis_src_bfm #(
    parameter type req_t = mzd_pkg::mzd_axis_in_req_t,
    parameter type rsp_t = mzd_pkg::mzd_axis_in_rsp_t,
    parameter type credit_req_t = mzd_pkg::mzd_credit_req_t,
    parameter type credit_rsp_t = mzd_pkg::mzd_credit_rsp_t,
    parameter int unsigned NumDest = 16
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output req_t        req_o,
    input  rsp_t        rsp_i,
    input  credit_req_t credit_req_i,
    output credit_rsp_t credit_rsp_o
);

  localparam int unsigned BeatW = mzd_pkg::InBeatW;
  localparam int unsigned DestW = mzd_pkg::DestW;

  typedef struct packed {
    logic [DestW-1:0] dest;
    logic             last;
    logic [BeatW-1:0] data;
  } beat_t;

  // ===========================================================================
  // Test controls
  // ===========================================================================

  beat_t       pending_q     [NumDest][$];
  int          credits       [NumDest];
  int          init_count    [NumDest];
  int          credit_msgs   [NumDest];
  int          sent          [NumDest];
  bit          ignore_credits[NumDest];
  bit          paused        [NumDest];
  bit          wait_init     [NumDest];
  int unsigned gap_pct = 0;
  int unsigned credit_stall_pct = 0;
  int          errors = 0;

  task automatic load_file(input int unsigned cell_id, input string path, output int beats);
    int    fd;
    int    dest;
    int    last;
    logic [BeatW-1:0] data;
    beats = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("src_bfm: cannot open %s", path);
      errors++;
      return;
    end
    while ($fscanf(fd, "%h %h %h\n", dest, last, data) == 3) begin
      pending_q[cell_id].push_back('{dest: DestW'(dest), last: last[0], data: data});
      beats++;
    end
    $fclose(fd);
  endtask

  task automatic push_beat(input int unsigned cell_id, input logic [DestW-1:0] dest,
                           input logic last, input logic [BeatW-1:0] data);
    pending_q[cell_id].push_back('{dest: dest, last: last, data: data});
  endtask

  function automatic int unsigned backlog(input int unsigned cell_id);
    return pending_q[cell_id].size();
  endfunction

  // Drops the rest of a cell's traffic, as a sender does before a flush or reset.
  task automatic stop_cell(input int unsigned cell_id);
    pending_q[cell_id].delete();
  endtask

  // Sender rule: after a flush or reset the cell waits for its next init message.
  task automatic hold_for_init(input int unsigned cell_id);
    pending_q[cell_id].delete();
    credits[cell_id] = 0;
    wait_init[cell_id] = 1'b1;
  endtask

  // ===========================================================================
  // Credit port
  // ===========================================================================

  logic credit_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_ready_q <= 1'b0;
    end else begin
      credit_ready_q <= ($urandom_range(99) >= credit_stall_pct);
    end
  end

  assign credit_rsp_o.ready = credit_ready_q;

  // ===========================================================================
  // Beat driver
  // ===========================================================================

  req_t        req_q;
  int unsigned next_cell;

  assign req_o = req_q;

  function automatic bit can_send(input int unsigned cell_id);
    if (paused[cell_id] || pending_q[cell_id].size() == 0) return 1'b0;
    if (wait_init[cell_id] && !ignore_credits[cell_id]) return 1'b0;
    return ignore_credits[cell_id] || credits[cell_id] > 0;
  endfunction

  initial begin
    for (int c = 0; c < NumDest; c++) begin
      credits[c] = 0;
      init_count[c] = 0;
      credit_msgs[c] = 0;
      sent[c] = 0;
      ignore_credits[c] = 1'b0;
      paused[c] = 1'b0;
      wait_init[c] = 1'b0;
    end
    next_cell = 0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
      for (int c = 0; c < NumDest; c++) credits[c] = 0;
    end else begin
      // credit messages
      if (credit_req_i.valid && credit_rsp_o.ready) begin
        int cell_id;
        cell_id = int'(credit_req_i.cell_id);
        credit_msgs[cell_id]++;
        if (credit_req_i.init) begin
          credits[cell_id] = int'(credit_req_i.beats);
          init_count[cell_id]++;
          wait_init[cell_id] = 1'b0;
        end else begin
          credits[cell_id] += int'(credit_req_i.beats);
        end
      end

      // next beat once the current one is taken
      if (!req_q.tvalid || rsp_i.tready) begin
        req_t next;
        next = '0;
        if ($urandom_range(99) >= gap_pct) begin
          for (int i = 0; i < NumDest; i++) begin
            int unsigned cell_id;
            cell_id = (next_cell + i) % NumDest;
            if (can_send(cell_id)) begin
              beat_t beat;
              beat = pending_q[cell_id].pop_front();
              next.tvalid = 1'b1;
              next.tdata = beat.data;
              next.tdest = beat.dest;
              next.tlast = beat.last;
              if (!ignore_credits[cell_id]) credits[cell_id]--;
              sent[cell_id]++;
              next_cell = (cell_id + 1) % NumDest;
              break;
            end
          end
        end
        req_q <= next;
      end
    end
  end

endmodule
