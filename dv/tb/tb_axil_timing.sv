// =============================================================================
// tb_axil_timing.sv : AXI4-Lite register port timing and order checks
// =============================================================================

module tb_axil_timing #(
    parameter type req_t = mzd_pkg::mzd_axil_req_t,
    parameter type rsp_t = mzd_pkg::mzd_axil_rsp_t,
    // a read accepted with a write returns the written value
    parameter bit WriteFirst = 1'b1,
    // AW and W are accepted together
    parameter bit JointWrite = 1'b0,
    // AWPROT and ARPROT are ignored by the port
    parameter bit ProtIgnored = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  req_t bfm_req_i,
    output req_t req_o,
    input  rsp_t rsp_i
);

  localparam int unsigned AddrW = mzd_pkg::AxilAddrW;
  localparam int unsigned DataW = mzd_pkg::AxilDataW;
  localparam int unsigned StrbW = DataW / 8;
  localparam logic [1:0] RespOkay = mzd_pkg::AxiRespOkay;
  localparam logic [1:0] RespSlverr = mzd_pkg::AxiRespSlverr;
  // cycles that a directed step waits for an acceptance or a response
  localparam int unsigned Patience = 64;
  // cycles that a random access may stay offered
  localparam int unsigned StallLimit = 256;
  localparam int unsigned ShownErrors = 20;
  localparam int unsigned ShownMoves = 12;

  // ===========================================================================
  // Register model
  // ===========================================================================

  typedef struct {
    logic [AddrW-1:0] addr;
    bit               writable;
    logic [DataW-1:0] value;
    logic [DataW-1:0] field;
    logic [DataW-1:0] low;
    logic [DataW-1:0] high;
    logic [DataW-1:0] compared;
  } reg_entry_t;

  reg_entry_t             regs    [$];
  logic       [AddrW-1:0] unmapped[$];

  function automatic void add_rw(input logic [AddrW-1:0] addr, input logic [DataW-1:0] field,
                                 input logic [DataW-1:0] value, input logic [DataW-1:0] low = '0,
                                 input logic [DataW-1:0] high = '1,
                                 input logic [DataW-1:0] compared = '1);
    reg_entry_t entry;
    entry.addr = addr;
    entry.writable = 1'b1;
    entry.value = value;
    entry.field = field;
    entry.low = low;
    entry.high = high;
    entry.compared = compared;
    regs.push_back(entry);
  endfunction

  function automatic void add_ro(input logic [AddrW-1:0] addr, input logic [DataW-1:0] value,
                                 input logic [DataW-1:0] compared = '1);
    reg_entry_t entry;
    entry.addr = addr;
    entry.writable = 1'b0;
    entry.value = value;
    entry.field = '0;
    entry.low = '0;
    entry.high = '1;
    entry.compared = compared;
    regs.push_back(entry);
  endfunction

  function automatic void add_unmapped(input logic [AddrW-1:0] addr);
    unmapped.push_back(addr);
  endfunction

  function automatic int find(input logic [AddrW-1:0] addr);
    foreach (regs[index]) begin
      if (regs[index].addr[AddrW-1:2] == addr[AddrW-1:2]) return index;
    end
    return -1;
  endfunction

  function automatic logic [DataW-1:0] value_of(input logic [AddrW-1:0] addr);
    int index = find(addr);
    return (index < 0) ? '0 : regs[index].value;
  endfunction

  // Strobed bytes merge into the value, and the field of the merged value is
  // checked against its range.
  function automatic logic [1:0] model_write(
      input logic [AddrW-1:0] addr, input logic [DataW-1:0] data, input logic [StrbW-1:0] strb);
    int index = find(addr);
    logic [DataW-1:0] bytes;
    logic [DataW-1:0] merged;
    if (index < 0 || !regs[index].writable) return RespSlverr;
    for (int lane = 0; lane < StrbW; lane++) bytes[8*lane+:8] = {8{strb[lane]}};
    merged = ((regs[index].value & ~bytes) | (data & bytes)) & regs[index].field;
    if (merged < regs[index].low || merged > regs[index].high) return RespSlverr;
    regs[index].value = merged;
    return RespOkay;
  endfunction

  // ===========================================================================
  // Port ownership
  // ===========================================================================

  bit   own = 1'b0;
  req_t drive = '0;

  always_comb req_o = own ? drive : bfm_req_i;

  // ===========================================================================
  // Results
  // ===========================================================================

  int     errors = 0;
  int     moved_cycles = 0;
  longint checked = 0;
  longint edge_number = 0;
  int     probes = 0;
  int     probes_moved = 0;
  string  probing = "";
  int     move_count           [string];
  string  move_first           [string];

  // coverage of the access rules
  int     writes_taken = 0;
  int     reads_taken = 0;
  int     b_count = 0;
  int     r_count = 0;
  int     refused = 0;
  int     joint_same_word = 0;
  int     read_after_write = 0;
  int     aw_first = 0;
  int     w_first = 0;
  int     read_under_b = 0;
  int     write_under_r = 0;
  longint held_b_cycles = 0;
  longint held_r_cycles = 0;

  function automatic void error(input string text);
    errors++;
    if (errors <= ShownErrors)
      $display("%t regs: ERROR at edge %0d: %s", $realtime, edge_number, text);
  endfunction

  // ===========================================================================
  // Outputs that move between edges
  // ===========================================================================

  function automatic string bit_change(input string name, input logic prior, input logic latest);
    string text;
    text = "";
    if (prior != latest) text = $sformatf(" %s %0d->%0d", name, prior, latest);
    return text;
  endfunction

  function automatic string field_change(input string name, input logic [DataW-1:0] prior,
                                         input logic [DataW-1:0] latest);
    string text;
    text = "";
    if (prior != latest) text = $sformatf(" %s %0h->%0h", name, prior, latest);
    return text;
  endfunction

  function automatic string name_change(input string name, input bit changed);
    string text;
    text = "";
    if (changed) text = {" ", name};
    return text;
  endfunction

  // Names a case of the tally by the one valid or ready that moved, so that
  // the cycles in which several moved together stay apart.
  function automatic string handshake_changes(input req_t prior, input req_t latest);
    string text;
    int    count;
    count = int'(prior.aw_valid != latest.aw_valid) + int'(prior.w_valid != latest.w_valid)
        + int'(prior.b_ready != latest.b_ready) + int'(prior.ar_valid != latest.ar_valid)
        + int'(prior.r_ready != latest.r_ready);
    text = {
      bit_change("AWVALID", prior.aw_valid, latest.aw_valid),
      bit_change("WVALID", prior.w_valid, latest.w_valid),
      bit_change("BREADY", prior.b_ready, latest.b_ready),
      bit_change("ARVALID", prior.ar_valid, latest.ar_valid),
      bit_change("RREADY", prior.r_ready, latest.r_ready)
    };
    if (count == 0) text = " payload only";
    if (count > 1) text = " several valids and readies";
    return text;
  endfunction

  function automatic string input_changes(input req_t prior, input req_t latest);
    string text;
    text = {
      bit_change("AWVALID", prior.aw_valid, latest.aw_valid),
      name_change("AWADDR", prior.aw_addr != latest.aw_addr),
      name_change("AWPROT", prior.aw_prot != latest.aw_prot),
      bit_change("WVALID", prior.w_valid, latest.w_valid),
      name_change("WDATA", prior.w_data != latest.w_data),
      name_change("WSTRB", prior.w_strb != latest.w_strb),
      bit_change("BREADY", prior.b_ready, latest.b_ready),
      bit_change("ARVALID", prior.ar_valid, latest.ar_valid),
      name_change("ARADDR", prior.ar_addr != latest.ar_addr),
      name_change("ARPROT", prior.ar_prot != latest.ar_prot),
      bit_change("RREADY", prior.r_ready, latest.r_ready)
    };
    if (text == "") text = " none";
    return text;
  endfunction

  function automatic string output_changes(input rsp_t prior, input rsp_t latest);
    return {
      bit_change("AWREADY", prior.aw_ready, latest.aw_ready),
      bit_change("WREADY", prior.w_ready, latest.w_ready),
      bit_change("BVALID", prior.b_valid, latest.b_valid),
      field_change("BRESP", DataW'(prior.b_resp), DataW'(latest.b_resp)),
      bit_change("ARREADY", prior.ar_ready, latest.ar_ready),
      bit_change("RVALID", prior.r_valid, latest.r_valid),
      field_change("RDATA", prior.r_data, latest.r_data),
      field_change("RRESP", DataW'(prior.r_resp), DataW'(latest.r_resp))
    };
  endfunction

  function automatic void moved(input req_t prior, input req_t latest, input rsp_t settled,
                                input rsp_t seen, input realtime moved_at);
    string inputs;
    string outputs;
    string key;
    string where;
    inputs = input_changes(prior, latest);
    outputs = output_changes(settled, seen);
    key = {"inputs", handshake_changes(prior, latest), " / outputs", outputs};
    moved_cycles++;
    if (move_count.exists(key)) begin
      move_count[key]++;
    end else begin
      move_count[key] = 1;
      move_first[key] =
          $sformatf("first at edge %0d (inputs moved at %0t)", edge_number + 1, moved_at);
    end
    where = "";
    if (probing != "") where = {" in probe ", probing};
    if (probing != "" || moved_cycles <= ShownMoves) begin
      $display("%t regs: outputs moved between edges%s: inputs%s at %0t, outputs%s", $realtime,
               where, inputs, moved_at, outputs);
    end
  endfunction

  // ===========================================================================
  // Edge bookkeeping
  // ===========================================================================

  bit                 took_aw = 1'b0;
  bit                 took_w = 1'b0;
  bit                 took_ar = 1'b0;
  int                 aw_open = 0;
  int                 w_open = 0;
  int                 ar_open = 0;
  bit                 have_addr = 1'b0;
  bit                 have_data = 1'b0;
  logic   [AddrW-1:0] write_addr;
  logic   [DataW-1:0] write_data;
  logic   [StrbW-1:0] write_strb;
  logic   [      1:0] b_expect              [$];
  logic   [AddrW-1:0] b_addr                [$];
  logic   [DataW-1:0] r_expect              [$];
  logic   [DataW-1:0] r_compared            [$];
  logic   [      1:0] r_resp_expect         [$];
  logic   [AddrW-1:0] r_addr                [$];
  bit                 b_held = 1'b0;
  bit                 r_held = 1'b0;
  rsp_t               held;
  longint             last_write_edge = -10;
  logic   [AddrW-1:0] last_write_addr;

  function automatic void apply_write();
    logic [1:0] resp;
    resp = model_write(write_addr, write_data, write_strb);
    refused += (resp != RespOkay);
    b_expect.push_back(resp);
    b_addr.push_back(write_addr);
    writes_taken++;
    last_write_edge = edge_number;
    last_write_addr = write_addr;
    have_addr = 1'b0;
    have_data = 1'b0;
  endfunction

  function automatic void take_read(input logic [AddrW-1:0] addr);
    int index = find(addr);
    r_addr.push_back(addr);
    if (index < 0) begin
      r_expect.push_back('0);
      r_compared.push_back('1);
      r_resp_expect.push_back(RespSlverr);
      refused++;
    end else begin
      r_expect.push_back(regs[index].value);
      r_compared.push_back(regs[index].compared);
      r_resp_expect.push_back(RespOkay);
    end
    reads_taken++;
  endfunction

  // Values at the rising edge, before the design's registers update
  function automatic void at_edge();
    bit aw;
    bit w;
    bit b;
    bit ar;
    bit r;
    bit write_now;
    bit b_waits;
    bit r_waits;
    edge_number++;
    aw = drive.aw_valid && rsp_i.aw_ready;
    w = drive.w_valid && rsp_i.w_ready;
    b = rsp_i.b_valid && drive.b_ready;
    ar = drive.ar_valid && rsp_i.ar_ready;
    r = rsp_i.r_valid && drive.r_ready;
    b_waits = rsp_i.b_valid && !drive.b_ready;
    r_waits = rsp_i.r_valid && !drive.r_ready;

    // a response keeps its valid and payload until it transfers
    if (b_held && (!rsp_i.b_valid || rsp_i.b_resp != held.b_resp)) begin
      error("BVALID or BRESP changed before the write response transferred");
    end
    if (r_held && (!rsp_i.r_valid || rsp_i.r_data != held.r_data || rsp_i.r_resp != held.r_resp))
    begin
      error("RVALID, RDATA or RRESP changed before the read response transferred");
    end
    if (rsp_i.b_valid && b_expect.size() == 0) error("BVALID with no write accepted");
    if (rsp_i.r_valid && r_expect.size() == 0) error("RVALID with no read accepted");

    // one access of each kind, none accepted while its response is held
    if ((aw || w) && b_waits) error("AW or W accepted while the write response is held");
    if (ar && r_waits) error("AR accepted while the read response is held");
    if (aw && aw_open > int'(b)) error("AW accepted with a write outstanding");
    if (w && w_open > int'(b)) error("W accepted with a write outstanding");
    if (ar && ar_open > int'(r)) error("AR accepted with a read outstanding");
    if (JointWrite && aw != w) error("AW and W accepted at different edges");
    held_b_cycles += b_waits;
    held_r_cycles += r_waits;

    // responses
    if (b) begin
      b_count++;
      if (b_expect.size() != 0) begin
        logic [1:0] want;
        logic [AddrW-1:0] addr;
        want = b_expect.pop_front();
        addr = b_addr.pop_front();
        if (rsp_i.b_resp != want) begin
          error($sformatf("write of 0x%03h: BRESP %0d, expected %0d", addr, rsp_i.b_resp, want));
        end
      end
      if (aw_open > 0) aw_open--;
      if (w_open > 0) w_open--;
    end
    if (r) begin
      r_count++;
      if (r_expect.size() != 0) begin
        logic [DataW-1:0] want;
        logic [DataW-1:0] compared;
        logic [1:0] want_resp;
        logic [AddrW-1:0] addr;
        want = r_expect.pop_front();
        compared = r_compared.pop_front();
        want_resp = r_resp_expect.pop_front();
        addr = r_addr.pop_front();
        if (rsp_i.r_resp != want_resp || (rsp_i.r_data & compared) != (want & compared)) begin
          error($sformatf(
                "read of 0x%03h: RDATA 0x%08h RRESP %0d, expected 0x%08h RRESP %0d",
                addr,
                rsp_i.r_data & compared,
                rsp_i.r_resp,
                want & compared,
                want_resp
                ));
        end
      end
      if (ar_open > 0) ar_open--;
    end

    // acceptances, with the read placed before or after a write of the same edge
    if (aw) begin
      if (!w && !have_data) aw_first++;
      aw_open++;
      write_addr = drive.aw_addr;
      have_addr  = 1'b1;
    end
    if (w) begin
      if (!aw && !have_addr) w_first++;
      w_open++;
      write_data = drive.w_data;
      write_strb = drive.w_strb;
      have_data  = 1'b1;
    end
    if (ar) ar_open++;
    write_now = have_addr && have_data;
    if (ar && write_now && drive.ar_addr[AddrW-1:2] == write_addr[AddrW-1:2]) joint_same_word++;
    if (ar && last_write_edge == edge_number - 1
        && drive.ar_addr[AddrW-1:2] == last_write_addr[AddrW-1:2]) begin
      read_after_write++;
    end
    if (ar && b_waits) read_under_b++;
    if ((aw || w) && r_waits) write_under_r++;
    if (WriteFirst) begin
      if (write_now) apply_write();
      if (ar) take_read(drive.ar_addr);
    end else begin
      if (ar) take_read(drive.ar_addr);
      if (write_now) apply_write();
    end

    b_held = b_waits;
    r_held = r_waits;
    held = rsp_i;
    took_aw = aw;
    took_w = w;
    took_ar = ar;
  endfunction

  // ===========================================================================
  // One cycle
  // ===========================================================================

  // Called at a falling edge. The inputs change now, half a cycle after the
  // rising edge, and the outputs seen then must still stand at the next
  // rising edge. A valid accepted at the last edge falls with this change.
  task automatic step(input req_t stim);
    rsp_t    settled;
    req_t    prior;
    realtime moved_at;
    if (took_aw) stim.aw_valid = 1'b0;
    if (took_w) stim.w_valid = 1'b0;
    if (took_ar) stim.ar_valid = 1'b0;
    settled = rsp_i;
    prior = drive;
    drive = stim;
    moved_at = $realtime;
    @(posedge clk_i);
    checked++;
    if (rsp_i != settled) moved(prior, drive, settled, rsp_i, moved_at);
    at_edge();
    @(negedge clk_i);
  endtask

  task automatic probe(input string what, input req_t stim);
    int prior;
    prior   = moved_cycles;
    probing = what;
    step(stim);
    probing = "";
    probes++;
    if (moved_cycles != prior) begin
      probes_moved++;
    end else begin
      $display("%t regs: probe %s: outputs held until the next edge", $realtime, what);
    end
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) step(drive);
  endtask

  task automatic wait_writes(input int target, input string what);
    int unsigned waited = 0;
    while (writes_taken < target) begin
      if (waited++ == Patience) begin
        error($sformatf("%s: write not accepted within %0d cycles", what, Patience));
        return;
      end
      step(drive);
    end
  endtask

  task automatic wait_reads(input int target, input string what);
    int unsigned waited = 0;
    while (reads_taken < target) begin
      if (waited++ == Patience) begin
        error($sformatf("%s: read not accepted within %0d cycles", what, Patience));
        return;
      end
      step(drive);
    end
  endtask

  task automatic wait_response(input bit read, input string what);
    int unsigned waited = 0;
    while (read ? !rsp_i.r_valid : !rsp_i.b_valid) begin
      if (waited++ == Patience) begin
        error($sformatf(
              "%s: no %s response within %0d cycles", what, read ? "read" : "write", Patience));
        return;
      end
      step(drive);
    end
  endtask

  // ===========================================================================
  // Start and end
  // ===========================================================================

  // Takes the port from the bus model at a falling edge, with no access open.
  task automatic start();
    @(negedge clk_i);
    drive = bfm_req_i;
    own = 1'b1;
    took_aw = 1'b0;
    took_w = 1'b0;
    took_ar = 1'b0;
    b_held = 1'b0;
    r_held = 1'b0;
    if (rsp_i.b_valid || rsp_i.r_valid || drive.aw_valid || drive.w_valid || drive.ar_valid) begin
      error("the port was taken over with an access open");
    end
  endtask

  // Returns the port to the bus model once every response has transferred.
  task automatic stop();
    req_t stim;
    int unsigned waited = 0;
    stim = drive;
    stim.b_ready = 1'b1;
    stim.r_ready = 1'b1;
    step(stim);
    while (drive.aw_valid || drive.w_valid || drive.ar_valid || b_expect.size() != 0
           || r_expect.size() != 0) begin
      if (waited++ == StallLimit) begin
        error("accesses still open at the end");
        break;
      end
      step(drive);
    end
    stim = '0;
    step(stim);
    idle(2);
    if (rsp_i.b_valid || rsp_i.r_valid) error("a response is offered with no access open");
    own = 1'b0;
  endtask

  // ===========================================================================
  // Directed probes
  // ===========================================================================

  function automatic void expect_state(input bit holds, input string what);
    if (!holds) error({"before the probe, expected ", what});
  endfunction

  // Every input moves once between two edges, first with nothing held, then
  // with both responses held, and each change is followed to the next edge.
  task automatic directed(input logic [AddrW-1:0] scratch, input logic [DataW-1:0] pattern);
    req_t stim;
    int   writes;
    int   reads;

    // payload and readies with no access open
    stim = drive;
    stim.aw_addr = scratch ^ AddrW'('h5A4);
    probe("AWADDR moves, AWVALID low", stim);
    stim = drive;
    stim.aw_prot = 3'b101;
    probe("AWPROT moves, AWVALID low", stim);
    stim = drive;
    stim.w_data = ~drive.w_data;
    probe("WDATA moves, WVALID low", stim);
    stim = drive;
    stim.w_strb = ~drive.w_strb;
    probe("WSTRB moves, WVALID low", stim);
    stim = drive;
    stim.ar_addr = scratch ^ AddrW'('h3B8);
    probe("ARADDR moves, ARVALID low", stim);
    stim = drive;
    stim.ar_prot = 3'b011;
    probe("ARPROT moves, ARVALID low", stim);
    stim = drive;
    stim.b_ready = 1'b1;
    probe("BREADY rises, no response", stim);
    stim = drive;
    stim.b_ready = 1'b0;
    probe("BREADY falls, no response", stim);
    stim = drive;
    stim.r_ready = 1'b1;
    probe("RREADY rises, no response", stim);
    stim = drive;
    stim.r_ready = 1'b0;
    probe("RREADY falls, no response", stim);

    // a write with AW and W together, its response held
    stim = drive;
    stim.aw_valid = 1'b1;
    stim.aw_addr = scratch;
    stim.aw_prot = '0;
    stim.w_valid = 1'b1;
    stim.w_data = pattern;
    stim.w_strb = '1;
    writes = writes_taken + 1;
    probe("AWVALID and WVALID rise together, no response held", stim);
    wait_writes(writes, "AW and W together");
    wait_response(1'b0, "AW and W together");
    idle(2);
    expect_state(rsp_i.b_valid && !rsp_i.aw_ready && !drive.aw_valid && !drive.w_valid,
                 "BVALID high, AWREADY low and no write offered");
    stim = drive;
    stim.b_ready = 1'b1;
    probe("BREADY rises while BVALID is held, no write offered", stim);
    stim = drive;
    stim.b_ready = 1'b0;
    step(stim);

    // a read, its response held
    stim = drive;
    stim.ar_valid = 1'b1;
    stim.ar_addr = scratch;
    stim.ar_prot = '0;
    reads = reads_taken + 1;
    probe("ARVALID rises, no response held", stim);
    wait_reads(reads, "read");
    wait_response(1'b1, "read");
    idle(2);
    expect_state(rsp_i.r_valid && !rsp_i.ar_ready && !drive.ar_valid,
                 "RVALID high, ARREADY low and no read offered");
    stim = drive;
    stim.r_ready = 1'b1;
    probe("RREADY rises while RVALID is held, no read offered", stim);
    stim = drive;
    stim.r_ready = 1'b0;
    step(stim);

    // AW before W, then W before AW
    stim = drive;
    stim.aw_valid = 1'b1;
    stim.aw_addr = scratch;
    stim.w_data = ~pattern;
    stim.w_strb = '1;
    writes = writes_taken + 1;
    probe("AWVALID rises alone, no response held", stim);
    stim = drive;
    stim.w_valid = 1'b1;
    probe("WVALID rises after AWVALID, no response held", stim);
    wait_writes(writes, "AW before W");
    wait_response(1'b0, "AW before W");
    stim = drive;
    stim.b_ready = 1'b1;
    probe("BREADY rises while BVALID is held, no write offered", stim);
    stim = drive;
    stim.b_ready = 1'b0;
    step(stim);

    stim = drive;
    stim.w_valid = 1'b1;
    stim.w_data = pattern ^ 32'h00FF_00FF;
    stim.aw_addr = scratch;
    writes = writes_taken + 1;
    probe("WVALID rises alone, no response held", stim);
    stim = drive;
    stim.aw_valid = 1'b1;
    probe("AWVALID rises after WVALID, no response held", stim);
    wait_writes(writes, "W before AW");
    wait_response(1'b0, "W before AW");
    stim = drive;
    stim.b_ready = 1'b1;
    probe("BREADY rises while BVALID is held, no write offered", stim);
    stim = drive;
    stim.b_ready = 1'b0;
    step(stim);

    // both responses held; a read is accepted while the write response waits
    stim = drive;
    stim.aw_valid = 1'b1;
    stim.aw_addr = scratch;
    stim.w_valid = 1'b1;
    stim.w_data = pattern ^ 32'h0F0F_0F0F;
    writes = writes_taken + 1;
    step(stim);
    wait_writes(writes, "write before the held pair");
    wait_response(1'b0, "write before the held pair");
    stim = drive;
    stim.ar_valid = 1'b1;
    stim.ar_addr = scratch;
    reads = reads_taken + 1;
    probe("ARVALID rises while BVALID is held", stim);
    wait_reads(reads, "read while the write response is held");
    wait_response(1'b1, "read while the write response is held");
    idle(1);
    stim = drive;
    stim.aw_addr = scratch ^ AddrW'('h010);
    probe("AWADDR moves while both responses are held", stim);
    stim = drive;
    stim.w_data = ~drive.w_data;
    probe("WDATA moves while both responses are held", stim);
    stim = drive;
    stim.ar_addr = scratch ^ AddrW'('h020);
    probe("ARADDR moves while both responses are held", stim);
    stim = drive;
    stim.aw_valid = 1'b1;
    stim.aw_addr = scratch;
    probe("AWVALID rises while BVALID is held", stim);
    stim = drive;
    stim.w_valid = 1'b1;
    stim.w_data = pattern ^ 32'h3C3C_3C3C;
    stim.w_strb = '1;
    writes = writes_taken + 1;
    probe("WVALID rises while BVALID is held", stim);
    stim = drive;
    stim.ar_valid = 1'b1;
    stim.ar_addr = scratch;
    reads = reads_taken + 1;
    probe("ARVALID rises while RVALID is held", stim);
    idle(4);
    expect_state(
        rsp_i.b_valid && rsp_i.r_valid && !rsp_i.aw_ready && !rsp_i.w_ready && !rsp_i.ar_ready,
        "both responses held and every ready low");
    stim = drive;
    stim.b_ready = 1'b1;
    probe("BREADY rises while BVALID is held and a write is offered", stim);
    stim = drive;
    stim.b_ready = 1'b0;
    step(stim);
    wait_writes(writes, "write offered while the write response was held");
    wait_response(1'b0, "write offered while the write response was held");
    stim = drive;
    stim.r_ready = 1'b1;
    probe("RREADY rises while RVALID is held and a read is offered", stim);
    stim = drive;
    stim.r_ready = 1'b0;
    step(stim);
    wait_reads(reads, "read offered while the read response was held");
    wait_response(1'b1, "read offered while the read response was held");
    idle(1);
    stim = drive;
    stim.b_ready = 1'b1;
    stim.r_ready = 1'b1;
    probe("BREADY and RREADY rise together while both responses are held", stim);
    stim = drive;
    stim.b_ready = 1'b0;
    stim.r_ready = 1'b0;
    step(stim);

    // a read and a write of one register offered together
    stim = drive;
    stim.aw_valid = 1'b1;
    stim.aw_addr = scratch;
    stim.w_valid = 1'b1;
    stim.w_data = ~pattern;
    stim.ar_valid = 1'b1;
    stim.ar_addr = scratch;
    stim.b_ready = 1'b1;
    stim.r_ready = 1'b1;
    writes = writes_taken + 1;
    reads = reads_taken + 1;
    probe("AWVALID, WVALID and ARVALID rise together, no response held", stim);
    wait_writes(writes, "write beside a read");
    wait_reads(reads, "read beside a write");

    // a read offered as the write is accepted
    idle(2);
    stim = drive;
    stim.aw_valid = 1'b1;
    stim.aw_addr = scratch;
    stim.w_valid = 1'b1;
    stim.w_data = pattern ^ 32'h5555_AAAA;
    writes = writes_taken + 1;
    step(stim);
    wait_writes(writes, "write before a read");
    stim = drive;
    stim.ar_valid = 1'b1;
    stim.ar_addr = scratch;
    reads = reads_taken + 1;
    step(stim);
    wait_reads(reads, "read after a write");
    idle(4);
    stim = drive;
    stim.b_ready = 1'b0;
    stim.r_ready = 1'b0;
    step(stim);
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================

  function automatic logic [AddrW-1:0] pick_addr();
    logic [AddrW-1:0] addr;
    int unsigned choice;
    choice = $urandom_range(9);
    if (choice < 3 || regs.size() == 0) addr = (regs.size() == 0) ? '0 : regs[0].addr;
    else if (choice < 8 || unmapped.size() == 0) addr = regs[$urandom_range(regs.size()-1)].addr;
    else addr = unmapped[$urandom_range(unmapped.size()-1)];
    return {addr[AddrW-1:2], 2'($urandom_range(3))};
  endfunction

  function automatic logic [DataW-1:0] pick_data(input logic [AddrW-1:0] addr);
    int index = find(addr);
    case ($urandom_range(
        3
    ))
      0, 1: return $urandom;
      2: return $urandom & ((index < 0) ? '1 : regs[index].field);
      default: return DataW'($urandom_range(40));
    endcase
  endfunction

  function automatic logic [2:0] pick_prot();
    return ProtIgnored ? 3'($urandom_range(7)) : 3'b000;
  endfunction

  // Accesses start at random, AW and W with their own delays, and each
  // response is held for a random time. Every input may move at the falling
  // edge within the rules of the protocol.
  task automatic random_traffic(input int unsigned cycles);
    req_t                    stim;
    int                      aw_delay = -1;
    int                      w_delay = -1;
    int                      ar_delay = -1;
    int unsigned             b_hold = 0;
    int unsigned             r_hold = 0;
    int unsigned             aw_stall = 0;
    int unsigned             w_stall = 0;
    int unsigned             ar_stall = 0;
    logic        [AddrW-1:0] plan_addr;
    logic        [DataW-1:0] plan_data;
    logic        [StrbW-1:0] plan_strb;
    logic        [AddrW-1:0] plan_read;
    bit                      ending = 1'b0;
    int unsigned             cycle = 0;

    while (1) begin
      stim = drive;
      if (took_aw) stim.aw_valid = 1'b0;
      if (took_w) stim.w_valid = 1'b0;
      if (took_ar) stim.ar_valid = 1'b0;
      ending = cycle >= cycles;
      if (ending && !stim.aw_valid && !stim.w_valid && !stim.ar_valid && aw_delay < 0
          && w_delay < 0 && ar_delay < 0 && b_expect.size() == 0 && r_expect.size() == 0) begin
        break;
      end

      // a new write once both parts of the last one are in
      if (!ending && !stim.aw_valid && !stim.w_valid && aw_delay < 0 && w_delay < 0
          && !took_aw && !took_w && $urandom_range(
              2
          ) == 0) begin
        plan_addr = pick_addr();
        plan_data = pick_data(plan_addr);
        plan_strb = ($urandom_range(1) == 0) ? '1 : StrbW'($urandom_range(15));
        aw_delay  = $urandom_range(3);
        w_delay   = $urandom_range(3);
      end
      if (aw_delay > 0) begin
        aw_delay--;
      end else if (aw_delay == 0) begin
        stim.aw_valid = 1'b1;
        stim.aw_addr = plan_addr;
        stim.aw_prot = pick_prot();
        aw_delay = -1;
      end
      if (w_delay > 0) begin
        w_delay--;
      end else if (w_delay == 0) begin
        stim.w_valid = 1'b1;
        stim.w_data = plan_data;
        stim.w_strb = plan_strb;
        w_delay = -1;
      end

      // a new read
      if (!ending && !stim.ar_valid && ar_delay < 0 && !took_ar && $urandom_range(2) == 0) begin
        plan_read = pick_addr();
        ar_delay  = $urandom_range(3);
      end
      if (ar_delay > 0) begin
        ar_delay--;
      end else if (ar_delay == 0) begin
        stim.ar_valid = 1'b1;
        stim.ar_addr = plan_read;
        stim.ar_prot = pick_prot();
        ar_delay = -1;
      end

      // idle payload moves
      if (!stim.aw_valid && $urandom_range(1) == 0) begin
        stim.aw_addr = AddrW'($urandom);
        stim.aw_prot = 3'($urandom);
      end
      if (!stim.w_valid && $urandom_range(1) == 0) begin
        stim.w_data = $urandom;
        stim.w_strb = StrbW'($urandom);
      end
      if (!stim.ar_valid && $urandom_range(1) == 0) begin
        stim.ar_addr = AddrW'($urandom);
        stim.ar_prot = 3'($urandom);
      end

      // readies, each response held for up to 12 cycles at a time
      if (b_hold > 0) begin
        stim.b_ready = 1'b0;
        b_hold--;
      end else if (!ending && $urandom_range(3) == 0) begin
        stim.b_ready = 1'b0;
        b_hold = $urandom_range(12, 1);
      end else begin
        stim.b_ready = ending || ($urandom_range(3) != 0);
      end
      if (r_hold > 0) begin
        stim.r_ready = 1'b0;
        r_hold--;
      end else if (!ending && $urandom_range(3) == 0) begin
        stim.r_ready = 1'b0;
        r_hold = $urandom_range(12, 1);
      end else begin
        stim.r_ready = ending || ($urandom_range(3) != 0);
      end

      step(stim);
      cycle++;

      // an access left waiting ends the run
      aw_stall = (drive.aw_valid && !took_aw) ? aw_stall + 1 : 0;
      w_stall  = (drive.w_valid && !took_w) ? w_stall + 1 : 0;
      ar_stall = (drive.ar_valid && !took_ar) ? ar_stall + 1 : 0;
      if (aw_stall > StallLimit || w_stall > StallLimit || ar_stall > StallLimit
          || cycle > cycles + StallLimit) begin
        error($sformatf(
              "an access waited for %0d cycles (AW %0d, W %0d, AR %0d)",
              StallLimit,
              aw_stall,
              w_stall,
              ar_stall
              ));
        break;
      end
    end
  endtask

  // ===========================================================================
  // Summary
  // ===========================================================================

  function automatic void need(input int count, input string what);
    if (count == 0) error({"not reached: ", what});
  endfunction

  function automatic void summary();
    need(joint_same_word, "a read and a write of one register accepted at one edge");
    need(read_after_write, "a read accepted at the edge after a write of its register");
    need(read_under_b, "a read accepted while the write response is held");
    need(write_under_r, "a write accepted while the read response is held");
    need(refused, "a refused access");
    if (!JointWrite) begin
      need(aw_first, "AW accepted before W");
      need(w_first, "W accepted before AW");
    end
    $display("regs: %0d cycles checked, %0d writes and %0d reads accepted, %0d refused", checked,
             writes_taken, reads_taken, refused);
    $display("regs: write response held in %0d cycles, read response in %0d", held_b_cycles,
             held_r_cycles);
    $display(
        "regs: read and write of one register at one edge %0d, read one edge after a write %0d",
        joint_same_word, read_after_write);
    $display("regs: AW before W %0d, W before AW %0d", aw_first, w_first);
    $display("regs: read under a held write response %0d, write under a held read response %0d",
             read_under_b, write_under_r);
    $display("regs: %0d of %0d probes and %0d cycles in all with outputs moving between edges",
             probes_moved, probes, moved_cycles);
    foreach (move_count[key]) begin
      $display("regs:   %6d cycles, %s: %s", move_count[key], move_first[key], key);
    end
    $display("regs: %0d other errors", errors);
  endfunction

endmodule
