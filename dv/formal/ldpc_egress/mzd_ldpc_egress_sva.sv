// =============================================================================
// mzd_ldpc_egress_sva.sv : bound checker for the output stream handshake
// =============================================================================

module mzd_ldpc_egress_sva
  import mzd_ldpc_pkg::*;
#(
    parameter type axis_out_req_t = mzd_ldpc_axis_out_req_t,
    parameter type axis_out_rsp_t = mzd_ldpc_axis_out_rsp_t
) (
    input logic          clk_i,
    input logic          rst_ni,
    input axis_out_req_t axis_req_o,
    input axis_out_rsp_t axis_rsp_i,
    input logic          out_push,
    input logic          out_room
);

  a_tvalid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axis_req_o.tvalid && !axis_rsp_i.tready |=> axis_req_o.tvalid);

  a_tdata_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axis_req_o.tvalid && !axis_rsp_i.tready |=> $stable(
      axis_req_o.tdata
  ));

  a_tdest_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axis_req_o.tvalid && !axis_rsp_i.tready |=> $stable(
      axis_req_o.tdest
  ));

  a_tlast_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axis_req_o.tvalid && !axis_rsp_i.tready |=> $stable(
      axis_req_o.tlast
  ));

  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_room);

endmodule

bind mzd_ldpc_egress mzd_ldpc_egress_sva #(
    .axis_out_req_t(axis_out_req_t),
    .axis_out_rsp_t(axis_out_rsp_t)
) u_egress_sva (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .axis_req_o(axis_req_o),
    .axis_rsp_i(axis_rsp_i),
    .out_push  (out_push),
    .out_room  (out_room)
);
