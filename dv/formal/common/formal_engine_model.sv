// =============================================================================
// formal_engine_model.sv : open reads, jobs and streams per engine
// =============================================================================

// Each count rises on its first event and falls on its second, with no check
// of its own. The harness assumes what the engines guarantee from the counts.
module formal_engine_model #(
    parameter  int unsigned NumEngines = 2,
    localparam int unsigned CountW     = 4
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic [NumEngines-1:0]             read_start_i,
    input  logic [NumEngines-1:0]             read_done_i,
    input  logic [NumEngines-1:0]             job_start_i,
    input  logic [NumEngines-1:0]             stream_read_i,
    input  logic [NumEngines-1:0]             stream_taken_i,
    input  logic [NumEngines-1:0]             job_done_i,
    output logic [NumEngines-1:0][CountW-1:0] reads_open_o,
    output logic [NumEngines-1:0][CountW-1:0] records_open_o,
    output logic [NumEngines-1:0][CountW-1:0] reads_done_open_o,
    output logic [NumEngines-1:0][CountW-1:0] jobs_open_o,
    output logic [NumEngines-1:0][CountW-1:0] streams_taken_open_o,
    output logic [NumEngines-1:0][CountW-1:0] streams_read_open_o
);

  logic [NumEngines-1:0][CountW-1:0] reads_open_q;
  logic [NumEngines-1:0][CountW-1:0] records_open_q;
  logic [NumEngines-1:0][CountW-1:0] reads_done_open_q;
  logic [NumEngines-1:0][CountW-1:0] jobs_open_q;
  logic [NumEngines-1:0][CountW-1:0] streams_taken_open_q;
  logic [NumEngines-1:0][CountW-1:0] streams_read_open_q;

  // ===========================================================================
  // Counts per engine
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_open_q         <= '0;
      records_open_q       <= '0;
      reads_done_open_q    <= '0;
      jobs_open_q          <= '0;
      streams_taken_open_q <= '0;
      streams_read_open_q  <= '0;
    end else begin
      for (int e = 0; e < NumEngines; e++) begin
        reads_open_q[e] <= reads_open_q[e] + CountW'(read_start_i[e]) - CountW'(read_done_i[e]);
        records_open_q[e] <= records_open_q[e] + CountW'(read_start_i[e]) - CountW'(job_done_i[e]);
        reads_done_open_q[e] <= reads_done_open_q[e] + CountW'(read_done_i[e])
            - CountW'(job_done_i[e]);
        jobs_open_q[e] <= jobs_open_q[e] + CountW'(job_start_i[e]) - CountW'(job_done_i[e]);
        streams_taken_open_q[e] <= streams_taken_open_q[e] + CountW'(stream_taken_i[e])
            - CountW'(job_done_i[e]);
        streams_read_open_q[e] <= streams_read_open_q[e] + CountW'(stream_read_i[e])
            - CountW'(stream_taken_i[e]);
      end
    end
  end

  assign reads_open_o         = reads_open_q;
  assign records_open_o       = records_open_q;
  assign reads_done_open_o    = reads_done_open_q;
  assign jobs_open_o          = jobs_open_q;
  assign streams_taken_open_o = streams_taken_open_q;
  assign streams_read_open_o  = streams_read_open_q;

endmodule
