// =============================================================================
// elab_slice.v : cut wide buffers and multiplexers into slices
// =============================================================================

// check copies the whole port for every bit edge of a cell, so a cell of
// 90,000 bits costs hours. Slices of at most 64 bits keep every driver and
// every bit edge as they were.

(* techmap_celltype = "$buf" *)
module _elab_slice_buf (
    A,
    Y
);
  parameter WIDTH = 0;
  localparam SLICE = 64;

  input [WIDTH-1:0] A;
  output [WIDTH-1:0] Y;

  wire _TECHMAP_FAIL_ = WIDTH <= SLICE;

  genvar base;
  generate
    for (base = 0; base < WIDTH; base = base + SLICE) begin : g_slice
      localparam SIZE = WIDTH - base < SLICE ? WIDTH - base : SLICE;
      \$buf #(
          .WIDTH(SIZE)
      ) u_slice (
          .A(A[base+:SIZE]),
          .Y(Y[base+:SIZE])
      );
    end
  endgenerate
endmodule

(* techmap_celltype = "$mux" *)
module _elab_slice_mux (
    A,
    B,
    S,
    Y
);
  parameter WIDTH = 0;
  localparam SLICE = 64;

  input [WIDTH-1:0] A;
  input [WIDTH-1:0] B;
  input S;
  output [WIDTH-1:0] Y;

  wire _TECHMAP_FAIL_ = WIDTH <= SLICE;

  genvar base;
  generate
    for (base = 0; base < WIDTH; base = base + SLICE) begin : g_slice
      localparam SIZE = WIDTH - base < SLICE ? WIDTH - base : SLICE;
      \$mux #(
          .WIDTH(SIZE)
      ) u_slice (
          .A(A[base+:SIZE]),
          .B(B[base+:SIZE]),
          .S(S),
          .Y(Y[base+:SIZE])
      );
    end
  endgenerate
endmodule
