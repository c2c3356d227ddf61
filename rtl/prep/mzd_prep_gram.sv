// =============================================================================
// mzd_prep_gram.sv : complex Gram matrix C = H^H H, two complex MACs
// =============================================================================

module mzd_prep_gram
  import mzd_pkg::*;
  import mzd_prep_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       start_i,
    input  logic        [        NtW-1:0]              nt_m1_i,
    input  logic        [        NrW-1:0]              nr_m1_i,
    input  logic        [HdrBeatsMax-2:0][InBeatW-1:0] chan_i,
    output logic                                       busy_o,
    output logic                                       done_o,
    output logic signed [   GramAccW-1:0]              gram_o [NumGramAcc]
);

  // ---------------------------------------------------------------------------
  // Widths and slots
  // ---------------------------------------------------------------------------
  // Each row of H takes 4 slots on two complex MACs. Slot 0 forms the four
  // squared norms, slots 1..3 the six products conj(h_i) h_j with i < j.
  localparam int unsigned LaneW = 2 * SampleW;
  localparam int unsigned EntryW = 7;
  localparam int unsigned MulW = 2 * SampleW;
  localparam int unsigned SumW = MulW + 1;
  localparam int unsigned NumMacs = 2;
  localparam int unsigned NumProds = 4;
  localparam int unsigned SlotW = 2;

  typedef logic signed [SampleW-1:0] sample_t;

  typedef struct packed {
    sample_t im;
    sample_t re;
  } cplx_t;

  logic running_q;
  logic [NrW-1:0] row_q;
  logic [SlotW-1:0] slot_q;
  logic [NtMax-1:0][EntryW-1:0] next_entry_q;
  logic [NtMax-1:0][EntryW-1:0] base_entry;
  cplx_t [NtMax-1:0] row_data_q;
  logic last_issue;
  logic fetch;

  logic prod_valid_q;
  logic prod_last_q;
  logic [SlotW-1:0] prod_slot_q;
  logic prod_diag_q;
  logic signed [MulW-1:0] prod_q[NumMacs][NumProds];

  logic sum_valid_q;
  logic sum_last_q;
  logic [SlotW-1:0] sum_slot_q;
  logic signed [SumW-1:0] sum_x_q[NumMacs];
  logic signed [SumW-1:0] sum_y_q[NumMacs];

  logic signed [GramAccW-1:0] acc_q[NumGramAcc];

  // ---------------------------------------------------------------------------
  // Row fetch
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [EntryW-1:0] rows;
    rows = EntryW'(nr_m1_i) + 1'b1;
    base_entry[0] = '0;
    base_entry[1] = rows;
    base_entry[2] = rows << 1;
    base_entry[3] = (rows << 1) + rows;
  end

  function automatic cplx_t lane(input logic [HdrBeatsMax-2:0][InBeatW-1:0] chan,
                                 input logic [5:0] index);
    logic [InBeatW-1:0] beat;
    beat = chan[index[5:3]];
    return beat[LaneW*index[2:0]+:LaneW];
  endfunction

  assign last_issue = running_q && (slot_q == SlotW'(NumProds - 1)) && (row_q == nr_m1_i);
  assign fetch = running_q && (slot_q == SlotW'(NumProds - 1)) && !last_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      row_q     <= '0;
      slot_q    <= '0;
    end else if (start_i) begin
      running_q <= 1'b1;
      row_q     <= '0;
      slot_q    <= '0;
    end else if (running_q) begin
      slot_q <= slot_q + 1'b1;
      if (slot_q == SlotW'(NumProds - 1)) begin
        row_q <= row_q + 1'b1;
      end
      if (last_issue) begin
        running_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < NtMax; t++) begin
      if (start_i) begin
        row_data_q[t]   <= (t <= int'(nt_m1_i)) ? lane(chan_i, base_entry[t][5:0]) : '0;
        next_entry_q[t] <= base_entry[t] + 1'b1;
      end else if (fetch) begin
        row_data_q[t]   <= (t <= int'(nt_m1_i)) ? lane(chan_i, next_entry_q[t][5:0]) : '0;
        next_entry_q[t] <= next_entry_q[t] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Multiply
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    cplx_t a[NumMacs];
    cplx_t b[NumMacs];
    unique case (slot_q)
      2'd0: begin
        a = '{row_data_q[0], row_data_q[2]};
        b = '{row_data_q[1], row_data_q[3]};
      end
      2'd1: begin
        a = '{row_data_q[0], row_data_q[0]};
        b = '{row_data_q[1], row_data_q[2]};
      end
      2'd2: begin
        a = '{row_data_q[0], row_data_q[1]};
        b = '{row_data_q[3], row_data_q[2]};
      end
      default: begin
        a = '{row_data_q[1], row_data_q[2]};
        b = '{row_data_q[3], row_data_q[3]};
      end
    endcase
    for (int m = 0; m < NumMacs; m++) begin
      if (slot_q == 2'd0) begin
        prod_q[m][0] <= a[m].re * a[m].re;
        prod_q[m][1] <= a[m].im * a[m].im;
        prod_q[m][2] <= b[m].re * b[m].re;
        prod_q[m][3] <= b[m].im * b[m].im;
      end else begin
        prod_q[m][0] <= a[m].re * b[m].re;
        prod_q[m][1] <= a[m].im * b[m].im;
        prod_q[m][2] <= a[m].re * b[m].im;
        prod_q[m][3] <= a[m].im * b[m].re;
      end
    end
    prod_slot_q <= slot_q;
    prod_diag_q <= (slot_q == 2'd0);
  end

  // ---------------------------------------------------------------------------
  // Pair sums
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    for (int m = 0; m < NumMacs; m++) begin
      sum_x_q[m] <= SumW'(prod_q[m][0]) + SumW'(prod_q[m][1]);
      sum_y_q[m] <= prod_diag_q ? SumW'(prod_q[m][2]) + SumW'(prod_q[m][3])
                                : SumW'(prod_q[m][2]) - SumW'(prod_q[m][3]);
    end
    sum_slot_q <= prod_slot_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
      prod_last_q  <= 1'b0;
      sum_valid_q  <= 1'b0;
      sum_last_q   <= 1'b0;
    end else begin
      prod_valid_q <= running_q;
      prod_last_q  <= last_issue;
      sum_valid_q  <= prod_valid_q;
      sum_last_q   <= prod_last_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulate
  // ---------------------------------------------------------------------------
  // Slot s of MAC m feeds accumulators 4s+2m (x) and 4s+2m+1 (y)
  always_ff @(posedge clk_i) begin
    for (int index = 0; index < int'(NumGramAcc); index++) begin
      if (start_i) begin
        acc_q[index] <= '0;
      end else if (sum_valid_q && (int'(sum_slot_q) == index / 4)) begin
        if (index % 2 == 0) begin
          acc_q[index] <= acc_q[index] + GramAccW'(sum_x_q[(index/2)%2]);
        end else begin
          acc_q[index] <= acc_q[index] + GramAccW'(sum_y_q[(index/2)%2]);
        end
      end
    end
  end

  assign gram_o = acc_q;
  assign busy_o = running_q || prod_valid_q || sum_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
    end else begin
      done_o <= sum_last_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);

  a_entry_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch |-> next_entry_q[nt_m1_i] < EntryW'(8 * (HdrBeatsMax - 1)));
`endif

endmodule
