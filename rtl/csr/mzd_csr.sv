// =============================================================================
// mzd_csr.sv : AXI4-Lite registers, cell control and counters
// =============================================================================

module mzd_csr
  import mzd_pkg::*;
#(
    parameter mzd_cfg_t Cfg = MzdCfgDefault,
    parameter type axil_req_t = mzd_axil_req_t,
    parameter type axil_rsp_t = mzd_axil_rsp_t,
    localparam int unsigned NumCells = Cfg.num_cells
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  axil_req_t                                    axil_req_i,
    output axil_rsp_t                                    axil_rsp_o,
    output mzd_cell_cfg_t   [NumCells-1:0]               cell_cfg_o,
    output logic            [        31:0]               pivot_floor_o,
    output logic            [NumCells-1:0]               ctl_enable_o,
    output logic            [NumCells-1:0]               ctl_disable_o,
    output logic            [NumCells-1:0]               ctl_flush_o,
    input  mzd_cell_state_e [NumCells-1:0]               cell_state_i,
    output logic                                         dcredit_load_valid_o,
    output logic            [   CellW-1:0]               dcredit_load_cell_o,
    output logic            [DcreditW-1:0]               dcredit_load_value_o,
    input  logic            [NumCells-1:0][DcreditW-1:0] dcredit_count_i,
    input  logic            [NumCells-1:0]               ev_overrun_i,
    input  logic            [NumCells-1:0]               ev_drop_i,
    input  logic            [NumCells-1:0]               ev_format_i,
    input  logic            [NumCells-1:0]               ev_pivot_i,
    input  logic            [NumCells-1:0]               ev_perm_i,
    input  logic            [NumCells-1:0]               ev_dcredit_ovf_i,
    input  logic            [NumCells-1:0]               ev_served_i,
    input  logic                                         ev_global_drop_i,
    output logic                                         irq_o
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [15:0] IdMark = 16'h4D5A;
  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [7:0] VersionMinor = 8'd0;
  localparam logic [31:0] IdValue = {IdMark, VersionMajor, VersionMinor};

  localparam int unsigned CellBase = 'h100;
  localparam int unsigned CellStride = 'h40;
  localparam int unsigned CellOffsetW = 6;

  // address bits [1:0] are ignored
  localparam logic [AxilAddrW-1:0] WordAlign = ~AxilAddrW'(3);

  localparam logic [AxilAddrW-1:0] AddrId = 12'h000;
  localparam logic [AxilAddrW-1:0] AddrBuild = 12'h004;
  localparam logic [AxilAddrW-1:0] AddrPivotFloor = 12'h008;
  localparam logic [AxilAddrW-1:0] AddrIrqEnable = 12'h00C;
  localparam logic [AxilAddrW-1:0] AddrIrqStatus = 12'h010;
  localparam logic [AxilAddrW-1:0] AddrGlobalStatus = 12'h014;

  localparam logic [CellOffsetW-1:0] OffCtrl = 6'h00;
  localparam logic [CellOffsetW-1:0] OffState = 6'h04;
  localparam logic [CellOffsetW-1:0] OffMod = 6'h08;
  localparam logic [CellOffsetW-1:0] OffK = 6'h0C;
  localparam logic [CellOffsetW-1:0] OffOrder = 6'h10;
  localparam logic [CellOffsetW-1:0] OffClip = 6'h14;
  localparam logic [CellOffsetW-1:0] OffWeight = 6'h18;
  localparam logic [CellOffsetW-1:0] OffInRing = 6'h1C;
  localparam logic [CellOffsetW-1:0] OffOutRing = 6'h20;
  localparam logic [CellOffsetW-1:0] OffDcredit = 6'h24;
  localparam logic [CellOffsetW-1:0] OffStatus = 6'h28;
  localparam logic [CellOffsetW-1:0] OffServed = 6'h2C;
  localparam logic [CellOffsetW-1:0] OffErrors = 6'h30;

  // reset values
  localparam logic [31:0] PivotFloorReset = 32'h0000_0100;
  localparam logic [LlrW-2:0] ClipReset = 7'd12;
  localparam int unsigned WeightW = 3;
  localparam logic [WeightW-1:0] WeightReset = WeightW'(1);
  localparam int unsigned WeightMax = 4;

  // smallest rings an enabled cell may own
  localparam int unsigned InRingMin = 1 + (Cfg.nr_max * NtMax + 7) / 8 + (Cfg.nr_max + 7) / 8
                                      + PriorBeatsMax;
  localparam int unsigned OutRingMin = RecBeatsMax;

  // STATUS bits, low to high: OVERRUN, DROP, FORMAT, PIVOT, PERM, DCREDIT_OVF
  localparam int unsigned StatusW = 6;

  localparam int unsigned IrqW = CellsLimit + 1;
  localparam int unsigned CellIdxW = mzd_pkg::mzd_cell_idx_w(Cfg.num_cells);
  localparam int unsigned CounterW = 32;
  localparam int unsigned EventsW = 3;

  typedef struct packed {
    logic [InAddrW-1:0]   base;
    logic [RingSizeW-1:0] size;
  } ring_t;

  // ===========================================================================
  // State
  // ===========================================================================

  logic alive_q;

  logic aw_full_q;
  logic [AxilAddrW-1:0] aw_addr_q;
  logic w_full_q;
  logic [AxilDataW-1:0] w_data_q;
  logic [AxilDataW/8-1:0] w_strb_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;

  logic ar_full_q;
  logic [AxilAddrW-1:0] ar_addr_q;
  logic r_valid_q;
  logic [AxilDataW-1:0] r_data_q;
  logic [1:0] r_resp_q;

  logic [BitsAxisW-1:0] mod_q[NumCells];
  logic [KW-1:0] k_q[NumCells];
  logic order_q[NumCells];
  logic [LlrW-2:0] clip_q[NumCells];
  logic [WeightW-1:0] weight_q[NumCells];
  ring_t in_ring_q[NumCells];
  ring_t out_ring_q[NumCells];
  logic [StatusW-1:0] status_q[NumCells];
  logic [CounterW-1:0] served_q[NumCells];
  logic [CounterW-1:0] errors_q[NumCells];

  logic [31:0] pivot_floor_q;
  logic [IrqW-1:0] irq_enable_q;
  logic global_drop_q;
  logic irq_q;

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  logic write_fire;
  logic read_fire;
  logic [AxilDataW-1:0] read_data;
  logic read_error;
  logic [IrqW-1:0] irq_status;

  assign write_fire = alive_q && aw_full_q && w_full_q;
  // a read waits one cycle behind a write to the same registers, so a write is applied first
  assign read_fire  = alive_q && ar_full_q && !write_fire;

  // A channel takes no address while its response is valid. The readies come
  // from registers alone, because AXI allows no path from an input to an
  // output (AMBA AXI specification, section A3.1.1).
  always_comb begin
    axil_rsp_o = '0;
    axil_rsp_o.aw_ready = alive_q && !aw_full_q && !b_valid_q;
    axil_rsp_o.w_ready = alive_q && !w_full_q && !b_valid_q;
    axil_rsp_o.b_valid = b_valid_q;
    axil_rsp_o.b_resp = b_resp_q;
    axil_rsp_o.ar_ready = alive_q && !ar_full_q && !r_valid_q;
    axil_rsp_o.r_valid = r_valid_q;
    axil_rsp_o.r_data = r_data_q;
    axil_rsp_o.r_resp = r_resp_q;
  end

  // ===========================================================================
  // Write decode
  // ===========================================================================

  logic write_global;
  logic write_cell_hit;
  logic [CellW-1:0] write_cell;
  logic [CellOffsetW-1:0] write_offset;
  logic [AxilDataW-1:0] write_mask;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < AxilDataW / 8; byte_index++) begin
      write_mask[8*byte_index+:8] = {8{w_strb_q[byte_index]}};
    end
  end

  // protection bits carry no meaning here, and the cell index drops the top address bits
  // verilator lint_off UNUSEDSIGNAL
  logic unused_prot;
  assign unused_prot = ^{axil_req_i.aw_prot, axil_req_i.ar_prot};

  always_comb begin
    logic [AxilAddrW-1:0] relative;
    // verilator lint_on UNUSEDSIGNAL
    relative = aw_addr_q - AxilAddrW'(CellBase);
    write_global = (aw_addr_q < AxilAddrW'(CellBase));
    write_cell = relative[CellOffsetW+:CellW];
    write_offset = relative[CellOffsetW-1:0];
    write_cell_hit = !write_global && (aw_addr_q < AxilAddrW'(CellBase + CellStride * NumCells));
  end

  // merge the strobed bytes into the old value
  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  function automatic logic overlaps(input ring_t first, input ring_t second);
    logic [RingSizeW:0] first_end;
    logic [RingSizeW:0] second_end;
    first_end  = (RingSizeW + 1)'(first.base) + (RingSizeW + 1)'(first.size);
    second_end = (RingSizeW + 1)'(second.base) + (RingSizeW + 1)'(second.size);
    return ((RingSizeW + 1)'(first.base) < second_end)
        && ((RingSizeW + 1)'(second.base) < first_end);
  endfunction

  function automatic logic ring_fits(input ring_t ring);
    return ((RingSizeW + 1)'(ring.base) + (RingSizeW + 1)'(ring.size)) <= (RingSizeW + 1)'(InDepth);
  endfunction

  // partitions of the addressed cell against every cell that is not DISABLED
  logic enable_allowed;

  always_comb begin
    enable_allowed = ring_fits(in_ring_q[CellIdxW'(write_cell)]) &&
        ring_fits(out_ring_q[CellIdxW'(write_cell)]) &&
        (in_ring_q[CellIdxW'(write_cell)].size >= RingSizeW'(InRingMin)) &&
        (out_ring_q[CellIdxW'(write_cell)].size >= RingSizeW'(OutRingMin));
    for (int unsigned other = 0; other < NumCells; other++) begin
      if (CellW'(other) != write_cell && cell_state_i[other] != CellDisabled) begin
        if (overlaps(
                in_ring_q[CellIdxW'(write_cell)], in_ring_q[other]
            ) || overlaps(
                out_ring_q[CellIdxW'(write_cell)], out_ring_q[other]
            )) begin
          enable_allowed = 1'b0;
        end
      end
    end
  end

  // outcome of the pending write
  logic write_error;
  // bits above the widest field are ignored on write
  // verilator lint_off UNUSEDSIGNAL
  logic [31:0] write_value;
  // verilator lint_on UNUSEDSIGNAL
  ring_t write_ring;
  mzd_cell_state_e write_state;

  always_comb begin
    write_state = cell_state_i[CellIdxW'(write_cell)];
    write_value = '0;
    write_ring  = '0;
    write_error = 1'b0;
    if (write_global) begin
      unique case (aw_addr_q)
        AddrPivotFloor, AddrIrqEnable, AddrGlobalStatus: write_error = 1'b0;
        default: write_error = 1'b1;
      endcase
    end else if (!write_cell_hit) begin
      write_error = 1'b1;
    end else begin
      unique case (write_offset)
        OffCtrl: begin
          write_value = merge(32'(write_state == CellActive || write_state == CellFaulted),
                              w_data_q, write_mask);
          if (write_value[0] && write_state == CellFlushing) begin
            write_error = 1'b1;
          end else if (write_value[0] && write_state == CellDisabled && !enable_allowed) begin
            write_error = 1'b1;
          end
        end
        OffMod, OffClip, OffStatus: write_error = 1'b0;
        OffOrder: write_value = merge(32'(order_q[CellIdxW'(write_cell)]), w_data_q, write_mask);
        OffK: begin
          write_value = merge(32'(k_q[CellIdxW'(write_cell)]), w_data_q, write_mask);
          write_error = (write_value[KW-1:0] == '0) || (write_value[KW-1:0] > KW'(Cfg.k_max));
        end
        OffWeight: begin
          write_value = merge(32'(weight_q[CellIdxW'(write_cell)]), w_data_q, write_mask);
          write_error = (write_value[WeightW-1:0] == '0)
              || (write_value[WeightW-1:0] > WeightW'(WeightMax));
        end
        OffInRing, OffOutRing: begin
          if (write_offset == OffInRing) begin
            write_value = merge(
              {
                5'd0,
                in_ring_q[CellIdxW'(write_cell)].size,
                6'd0,
                in_ring_q[CellIdxW'(write_cell)].base
              },
              w_data_q,
              write_mask
            );
          end else begin
            write_value = merge(
              {
                5'd0,
                out_ring_q[CellIdxW'(write_cell)].size,
                6'd0,
                out_ring_q[CellIdxW'(write_cell)].base
              },
              w_data_q,
              write_mask
            );
          end
          write_ring.base = write_value[InAddrW-1:0];
          write_ring.size = write_value[16+:RingSizeW];
          write_error = (write_state != CellDisabled) || !ring_fits(write_ring);
        end
        OffDcredit: begin
          write_value = merge(32'(dcredit_count_i[CellIdxW'(write_cell)]), w_data_q, write_mask);
          write_error = (write_state != CellDisabled);
        end
        default: write_error = 1'b1;
      endcase
    end
  end

  // ===========================================================================
  // AXI4-Lite channels
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q   <= 1'b0;
      aw_full_q <= 1'b0;
      aw_addr_q <= '0;
      w_full_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      b_valid_q <= 1'b0;
      b_resp_q  <= AxiRespOkay;
      ar_full_q <= 1'b0;
      ar_addr_q <= '0;
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_resp_q  <= AxiRespOkay;
    end else begin
      alive_q <= 1'b1;

      if (axil_req_i.aw_valid && axil_rsp_o.aw_ready) begin
        aw_full_q <= 1'b1;
        aw_addr_q <= axil_req_i.aw_addr & WordAlign;
      end else if (write_fire) begin
        aw_full_q <= 1'b0;
      end

      if (axil_req_i.w_valid && axil_rsp_o.w_ready) begin
        w_full_q <= 1'b1;
        w_data_q <= axil_req_i.w_data;
        w_strb_q <= axil_req_i.w_strb;
      end else if (write_fire) begin
        w_full_q <= 1'b0;
      end

      if (write_fire) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= write_error ? AxiRespSlverr : AxiRespOkay;
      end else if (axil_req_i.b_ready) begin
        b_valid_q <= 1'b0;
      end

      if (axil_req_i.ar_valid && axil_rsp_o.ar_ready) begin
        ar_full_q <= 1'b1;
        ar_addr_q <= axil_req_i.ar_addr & WordAlign;
      end else if (read_fire) begin
        ar_full_q <= 1'b0;
      end

      if (read_fire) begin
        r_valid_q <= 1'b1;
        r_data_q  <= read_data;
        r_resp_q  <= read_error ? AxiRespSlverr : AxiRespOkay;
      end else if (axil_req_i.r_ready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Global registers
  // ===========================================================================

  logic global_write;

  assign global_write = write_fire && !write_error && write_global;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pivot_floor_q <= PivotFloorReset;
      irq_enable_q  <= '0;
      global_drop_q <= 1'b0;
      irq_q         <= 1'b0;
    end else begin
      if (global_write && aw_addr_q == AddrPivotFloor) begin
        pivot_floor_q <= merge(pivot_floor_q, w_data_q, write_mask);
      end
      if (global_write && aw_addr_q == AddrIrqEnable) begin
        irq_enable_q <= IrqW'(merge(32'(irq_enable_q), w_data_q, write_mask));
      end

      // sticky status, an event wins over a clear
      if (ev_global_drop_i) begin
        global_drop_q <= 1'b1;
      end else if (global_write && aw_addr_q == AddrGlobalStatus && write_mask[0] && w_data_q[0])
      begin
        global_drop_q <= 1'b0;
      end

      irq_q <= |(irq_status & irq_enable_q);
    end
  end

  always_comb begin
    irq_status = '0;
    for (int unsigned c = 0; c < NumCells; c++) begin
      irq_status[c] = |status_q[c];
    end
    irq_status[CellsLimit] = global_drop_q;
  end

  assign irq_o = irq_q;
  assign pivot_floor_o = pivot_floor_q;

  // ===========================================================================
  // Per-cell registers
  // ===========================================================================

  logic cell_write;

  assign cell_write = write_fire && !write_error && write_cell_hit;

  for (genvar c = 0; c < NumCells; c++) begin : g_cell
    logic selected;
    logic [StatusW-1:0] status_events;
    logic [EventsW-1:0] error_events;

    assign selected = cell_write && (write_cell == CellW'(c));

    assign status_events = {
      ev_dcredit_ovf_i[c],
      ev_perm_i[c],
      ev_pivot_i[c],
      ev_format_i[c],
      ev_drop_i[c],
      ev_overrun_i[c]
    };

    // an overrun drops the beat and faults the cell, so it counts twice
    assign error_events = EventsW'(2 * ev_overrun_i[c]) + EventsW'(ev_drop_i[c])
        + EventsW'(ev_format_i[c]) + EventsW'(ev_pivot_i[c]) + EventsW'(ev_perm_i[c]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mod_q[c]      <= '0;
        k_q[c]        <= KW'(Cfg.k_max);
        order_q[c]    <= 1'b0;
        clip_q[c]     <= ClipReset;
        weight_q[c]   <= WeightReset;
        in_ring_q[c]  <= '0;
        out_ring_q[c] <= '0;
        status_q[c]   <= '0;
        served_q[c]   <= '0;
        errors_q[c]   <= '0;
      end else begin
        if (selected) begin
          unique case (write_offset)
            OffMod: mod_q[c] <= BitsAxisW'(merge(32'(mod_q[c]), w_data_q, write_mask));
            OffK: k_q[c] <= write_value[KW-1:0];
            OffOrder: order_q[c] <= write_value[0];
            OffClip: clip_q[c] <= (LlrW - 1)'(merge(32'(clip_q[c]), w_data_q, write_mask));
            OffWeight: weight_q[c] <= write_value[WeightW-1:0];
            OffInRing: in_ring_q[c] <= write_ring;
            OffOutRing: out_ring_q[c] <= write_ring;
            default: ;
          endcase
        end

        status_q[c] <= status_events | (status_q[c] & ~(
            (selected && write_offset == OffStatus) ? StatusW'(w_data_q & write_mask) : '0));

        served_q[c] <= served_q[c] + CounterW'(ev_served_i[c]);

        if (errors_q[c] > ~CounterW'(error_events)) begin
          errors_q[c] <= '1;
        end else begin
          errors_q[c] <= errors_q[c] + CounterW'(error_events);
        end
      end
    end

    // control pulses
    always_comb begin
      ctl_enable_o[c]  = 1'b0;
      ctl_disable_o[c] = 1'b0;
      ctl_flush_o[c]   = 1'b0;
      if (selected && write_offset == OffCtrl) begin
        if (write_value[0] && cell_state_i[c] == CellDisabled) begin
          ctl_enable_o[c] = 1'b1;
        end
        if (!write_value[0] && (cell_state_i[c] == CellActive
                                || cell_state_i[c] == CellFaulted)) begin
          ctl_disable_o[c] = 1'b1;
        end
        if (write_value[1] && (cell_state_i[c] == CellActive
                               || cell_state_i[c] == CellFaulted)) begin
          ctl_flush_o[c] = 1'b1;
        end
      end
    end

    always_comb begin
      cell_cfg_o[c] = '0;
      cell_cfg_o[c].bits_axis_m1 = mod_q[c];
      cell_cfg_o[c].k = k_q[c];
      cell_cfg_o[c].order_complex = order_q[c];
      cell_cfg_o[c].clip = {1'b0, clip_q[c]};
      cell_cfg_o[c].weight = weight_q[c];
      cell_cfg_o[c].in_base = in_ring_q[c].base;
      cell_cfg_o[c].in_size = in_ring_q[c].size;
      cell_cfg_o[c].out_base = out_ring_q[c].base;
      cell_cfg_o[c].out_size = out_ring_q[c].size;
    end
  end

  // downstream credit load
  assign dcredit_load_valid_o = cell_write && write_offset == OffDcredit;
  assign dcredit_load_cell_o  = write_cell;
  assign dcredit_load_value_o = write_value[DcreditW-1:0];

  // ===========================================================================
  // Read decode
  // ===========================================================================

  always_comb begin
    // small builds index their cells with fewer bits than an address carries
    // verilator lint_off UNUSEDSIGNAL
    logic [AxilAddrW-1:0] relative;
    logic [CellW-1:0] read_cell;
    // verilator lint_on UNUSEDSIGNAL
    logic [CellOffsetW-1:0] offset;
    relative = ar_addr_q - AxilAddrW'(CellBase);
    read_cell = relative[CellOffsetW+:CellW];
    offset = relative[CellOffsetW-1:0];
    read_data = '0;
    read_error = 1'b0;
    if (ar_addr_q < AxilAddrW'(CellBase)) begin
      unique case (ar_addr_q)
        AddrId: read_data = IdValue;
        AddrBuild: begin
          read_data = {8'(Cfg.num_engines), 8'(Cfg.k_max), 8'(Cfg.nr_max), 8'(Cfg.num_cells)};
        end
        AddrPivotFloor: read_data = pivot_floor_q;
        AddrIrqEnable: read_data = 32'(irq_enable_q);
        AddrIrqStatus: read_data = 32'(irq_status);
        AddrGlobalStatus: read_data = 32'(global_drop_q);
        default: read_error = 1'b1;
      endcase
    end else if (ar_addr_q >= AxilAddrW'(CellBase + CellStride * NumCells)) begin
      read_error = 1'b1;
    end else begin
      unique case (offset)
        OffCtrl: begin
          read_data[0] = (cell_state_i[CellIdxW'(read_cell)] == CellActive) || (cell_state_i[CellIdxW'(read_cell)] == CellFaulted);
          read_data[1] = (cell_state_i[CellIdxW'(read_cell)] == CellFlushing);
        end
        OffState: read_data = 32'(cell_state_i[CellIdxW'(read_cell)]);
        OffMod: read_data = 32'(mod_q[CellIdxW'(read_cell)]);
        OffK: read_data = 32'(k_q[CellIdxW'(read_cell)]);
        OffOrder: read_data = 32'(order_q[CellIdxW'(read_cell)]);
        OffClip: read_data = 32'(clip_q[CellIdxW'(read_cell)]);
        OffWeight: read_data = 32'(weight_q[CellIdxW'(read_cell)]);
        OffInRing:
        read_data = {
          5'd0, in_ring_q[CellIdxW'(read_cell)].size, 6'd0, in_ring_q[CellIdxW'(read_cell)].base
        };
        OffOutRing:
        read_data = {
          5'd0, out_ring_q[CellIdxW'(read_cell)].size, 6'd0, out_ring_q[CellIdxW'(read_cell)].base
        };
        OffDcredit: read_data = 32'(dcredit_count_i[CellIdxW'(read_cell)]);
        OffStatus: read_data = 32'(status_q[CellIdxW'(read_cell)]);
        OffServed: read_data = served_q[CellIdxW'(read_cell)];
        OffErrors: read_data = errors_q[CellIdxW'(read_cell)];
        default: read_error = 1'b1;
      endcase
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_q && !axil_req_i.b_ready |=> b_valid_q && $stable(
      b_resp_q
  ));

  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid_q && !axil_req_i.r_ready |=> r_valid_q && $stable(
      r_data_q
  ));

  a_one_control_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ctl_enable_o | ctl_disable_o));

  a_write_without_pending_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_full_q && w_full_q |-> !b_valid_q);

  a_read_without_pending_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_full_q |-> !r_valid_q);

  a_no_write_ready_with_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_q |-> !axil_rsp_o.aw_ready && !axil_rsp_o.w_ready);

  a_no_read_ready_with_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> !axil_rsp_o.ar_ready);

  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !alive_q |-> !axil_rsp_o.aw_ready && !axil_rsp_o.w_ready
      && !axil_rsp_o.ar_ready);

  for (genvar c = 0; c < NumCells; c++) begin : g_assert_cell
    a_weight_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        weight_q[c] >= 3'd1 && weight_q[c] <= 3'(WeightMax));

    a_k_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        k_q[c] >= KW'(1) && k_q[c] <= KW'(Cfg.k_max));
  end
`endif

endmodule
