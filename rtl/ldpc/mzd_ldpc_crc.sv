// =============================================================================
// mzd_ldpc_crc.sv : CRC of 256 hard bits per cycle
// =============================================================================

module mzd_ldpc_crc
  import mzd_ldpc_pkg::*;
#(
    localparam int unsigned CrcW = 24
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                      clear_i,
    input  logic                      valid_i,
    input  mzd_ldpc_crc_e             crc_i,
    input  logic          [BeatW-1:0] chunk_i,
    output logic          [ CrcW-1:0] crc_o
);

  localparam int unsigned InW = BeatW + CrcW;
  localparam logic [CrcW-1:0] Poly24a = 24'h864CFB;
  localparam logic [CrcW-1:0] Poly24b = 24'h800063;
  localparam logic [CrcW-1:0] Poly16 = 24'h001021;

  typedef logic [CrcW-1:0][InW-1:0] matrix_t;

  // ===========================================================================
  // Update matrices
  // ===========================================================================
  // Row j lists the bits of {crc, chunk} whose XOR is bit j of the next CRC,
  // chunk bit 0 entering first. Each row becomes one balanced XOR tree, so
  // that the depth stays near log2 of its inputs instead of the 256 steps of
  // the serial register, which synthesis does not rebalance.
  function automatic matrix_t update_matrix(logic [CrcW-1:0] poly, int unsigned width);
    matrix_t           rows;
    logic    [InW-1:0] feedback;
    rows = '0;
    for (int bit_index = 0; bit_index < int'(width); bit_index++) begin
      rows[bit_index][BeatW+bit_index] = 1'b1;
    end
    for (int position = 0; position < BeatW; position++) begin
      feedback = rows[width-1];
      feedback[position] = !feedback[position];
      for (int bit_index = CrcW - 1; bit_index > 0; bit_index--) begin
        rows[bit_index] = rows[bit_index-1] ^ (poly[bit_index] ? feedback : '0);
      end
      rows[0] = poly[0] ? feedback : '0;
      for (int bit_index = width; bit_index < CrcW; bit_index++) begin
        rows[bit_index] = '0;
      end
    end
    return rows;
  endfunction

  localparam matrix_t Matrix24a = update_matrix(Poly24a, 24);
  localparam matrix_t Matrix24b = update_matrix(Poly24b, 24);
  localparam matrix_t Matrix16 = update_matrix(Poly16, 16);

  // ===========================================================================
  // Remainder
  // ===========================================================================
  logic [ InW-1:0] state;
  logic [CrcW-1:0] next_24a;
  logic [CrcW-1:0] next_24b;
  logic [CrcW-1:0] next_16;
  logic [CrcW-1:0] crc_q;

  assign state = {crc_q, chunk_i};

  for (genvar bit_index = 0; bit_index < CrcW; bit_index++) begin : g_row
    assign next_24a[bit_index] = ^(state & Matrix24a[bit_index]);
    assign next_24b[bit_index] = ^(state & Matrix24b[bit_index]);
    assign next_16[bit_index]  = ^(state & Matrix16[bit_index]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= '0;
    end else if (clear_i) begin
      crc_q <= '0;
    end else if (valid_i) begin
      unique case (crc_i)
        Crc24a:  crc_q <= next_24a;
        Crc24b:  crc_q <= next_24b;
        default: crc_q <= next_16;
      endcase
    end
  end

  assign crc_o = crc_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_crc_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(crc_i));

  a_crc16_upper_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && crc_i == Crc16 |=> crc_o[CrcW-1:16] == '0);
`endif

endmodule
