// =============================================================================
// formal_tracked_job.sv : one freely chosen job of the tracked cell
// =============================================================================

// The counts ahead hold how many jobs of the cell, or of the engine, leave
// before the tracked one. Each event decrements its count until it reaches
// zero, and the next such event belongs to the tracked job.
module formal_tracked_job
  import mzd_pkg::*;
#(
    parameter  int unsigned NumEngines = 2,
    parameter  int unsigned EngineIdxW = 1,
    localparam int unsigned CountW     = 4
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              restart_i,
    input  logic                              start_i,
    input  logic                              pick_i,
    input  logic [EngineIdxW-1:0]             start_engine_i,
    input  logic [     InAddrW:0]             start_release_i,
    input  logic [    OutAddrW:0]             start_records_i,
    input  logic                              release_i,
    input  logic                              commit_i,
    input  logic [NumEngines-1:0]             read_done_i,
    input  logic [NumEngines-1:0]             job_done_i,
    input  logic [NumEngines-1:0][CountW-1:0] reads_open_i,
    input  logic [NumEngines-1:0][CountW-1:0] records_open_i,
    output logic                              picked_o,
    output logic [    CountW-1:0]             unreleased_o,
    output logic [    CountW-1:0]             uncommitted_o,
    output logic                              tracking_o,
    output logic                              released_o,
    output logic                              read_seen_o,
    output logic                              records_seen_o,
    output logic [    CountW-1:0]             release_ahead_o,
    output logic [    CountW-1:0]             commit_ahead_o,
    output logic [    CountW-1:0]             read_ahead_o,
    output logic [    CountW-1:0]             records_ahead_o,
    output logic [EngineIdxW-1:0]             engine_o,
    output logic [     InAddrW:0]             expect_release_o,
    output logic [    OutAddrW:0]             expect_records_o
);

  logic [    CountW-1:0] unreleased_q;
  logic [    CountW-1:0] uncommitted_q;
  logic                  tracking_q;
  logic                  released_q;
  logic                  read_seen_q;
  logic                  records_seen_q;
  logic [    CountW-1:0] release_ahead_q;
  logic [    CountW-1:0] commit_ahead_q;
  logic [    CountW-1:0] read_ahead_q;
  logic [    CountW-1:0] records_ahead_q;
  logic [EngineIdxW-1:0] engine_q;
  logic [     InAddrW:0] expect_release_q;
  logic [    OutAddrW:0] expect_records_q;

  assign picked_o = !restart_i && !tracking_q && start_i && pick_i;

  // ===========================================================================
  // Jobs of the cell and the tracked job
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unreleased_q     <= '0;
      uncommitted_q    <= '0;
      tracking_q       <= 1'b0;
      released_q       <= 1'b0;
      read_seen_q      <= 1'b0;
      records_seen_q   <= 1'b0;
      release_ahead_q  <= '0;
      commit_ahead_q   <= '0;
      read_ahead_q     <= '0;
      records_ahead_q  <= '0;
      engine_q         <= '0;
      expect_release_q <= '0;
      expect_records_q <= '0;
    end else if (restart_i) begin
      unreleased_q  <= '0;
      uncommitted_q <= '0;
      tracking_q    <= 1'b0;
    end else begin
      unreleased_q  <= unreleased_q + CountW'(start_i) - CountW'(release_i);
      uncommitted_q <= uncommitted_q + CountW'(start_i) - CountW'(commit_i);

      if (tracking_q) begin
        if (release_i) begin
          if (release_ahead_q == '0) begin
            released_q <= 1'b1;
          end else begin
            release_ahead_q <= release_ahead_q - 1'b1;
          end
        end
        if (commit_i) begin
          if (commit_ahead_q == '0) begin
            tracking_q <= 1'b0;
          end else begin
            commit_ahead_q <= commit_ahead_q - 1'b1;
          end
        end
        if (read_done_i[engine_q]) begin
          if (read_ahead_q == '0) begin
            read_seen_q <= 1'b1;
          end else begin
            read_ahead_q <= read_ahead_q - 1'b1;
          end
        end
        if (job_done_i[engine_q]) begin
          if (records_ahead_q == '0) begin
            records_seen_q <= 1'b1;
          end else begin
            records_ahead_q <= records_ahead_q - 1'b1;
          end
        end
      end else if (start_i && pick_i) begin
        tracking_q       <= 1'b1;
        released_q       <= 1'b0;
        read_seen_q      <= 1'b0;
        records_seen_q   <= 1'b0;
        release_ahead_q  <= unreleased_q - CountW'(release_i);
        commit_ahead_q   <= uncommitted_q - CountW'(commit_i);
        read_ahead_q     <= reads_open_i[start_engine_i] - CountW'(read_done_i[start_engine_i]);
        records_ahead_q  <= records_open_i[start_engine_i] - CountW'(job_done_i[start_engine_i]);
        engine_q         <= start_engine_i;
        expect_release_q <= start_release_i;
        expect_records_q <= start_records_i;
      end
    end
  end

  assign unreleased_o     = unreleased_q;
  assign uncommitted_o    = uncommitted_q;
  assign tracking_o       = tracking_q;
  assign released_o       = released_q;
  assign read_seen_o      = read_seen_q;
  assign records_seen_o   = records_seen_q;
  assign release_ahead_o  = release_ahead_q;
  assign commit_ahead_o   = commit_ahead_q;
  assign read_ahead_o     = read_ahead_q;
  assign records_ahead_o  = records_ahead_q;
  assign engine_o         = engine_q;
  assign expect_release_o = expect_release_q;
  assign expect_records_o = expect_records_q;

endmodule
