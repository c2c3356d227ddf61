// =============================================================================
// mzd_axil_bfm.sv : AXI4-Lite manager with blocking access tasks
// =============================================================================

module mzd_axil_bfm #(
    parameter type req_t = mzd_pkg::mzd_axil_req_t,
    parameter type rsp_t = mzd_pkg::mzd_axil_rsp_t
) (
    input  logic clk_i,
    input  logic rst_ni,
    output req_t req_o,
    input  rsp_t rsp_i
);

  localparam int unsigned AddrW = mzd_pkg::AxilAddrW;
  localparam int unsigned DataW = mzd_pkg::AxilDataW;

  int unsigned max_delay = 3;
  // read data taken after random waits, as write responses are
  bit          random_r_ready = 1'b0;

  logic             aw_valid = 1'b0;
  logic [AddrW-1:0] aw_addr = '0;
  logic             w_valid = 1'b0;
  logic [DataW-1:0] w_data = '0;
  logic [3:0]       w_strb = '0;
  logic             b_ready = 1'b0;
  logic             ar_valid = 1'b0;
  logic [AddrW-1:0] ar_addr = '0;
  logic             r_ready = 1'b0;

  always_comb begin
    req_o = '0;
    req_o.aw_valid = aw_valid;
    req_o.aw_addr = aw_addr;
    req_o.w_valid = w_valid;
    req_o.w_data = w_data;
    req_o.w_strb = w_strb;
    req_o.b_ready = b_ready;
    req_o.ar_valid = ar_valid;
    req_o.ar_addr = ar_addr;
    req_o.r_ready = r_ready;
  end

  // ===========================================================================
  // Channel helpers
  // ===========================================================================

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk_i);
  endtask

  task automatic send_aw(input logic [AddrW-1:0] addr);
    idle($urandom_range(max_delay));
    aw_addr <= addr;
    aw_valid <= 1'b1;
    do @(posedge clk_i); while (!(aw_valid && rsp_i.aw_ready));
    aw_valid <= 1'b0;
  endtask

  task automatic send_w(input logic [DataW-1:0] data, input logic [3:0] strb);
    idle($urandom_range(max_delay));
    w_data <= data;
    w_strb <= strb;
    w_valid <= 1'b1;
    do @(posedge clk_i); while (!(w_valid && rsp_i.w_ready));
    w_valid <= 1'b0;
  endtask

  // ===========================================================================
  // Accesses
  // ===========================================================================

  task automatic write_strb(input logic [AddrW-1:0] addr, input logic [DataW-1:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    /* verilator no_inline_task */
    fork
      send_aw(addr);
      send_w(data, strb);
    join
    b_ready <= ($urandom_range(1) == 1);
    do begin
      @(posedge clk_i);
      if (!(rsp_i.b_valid && b_ready)) b_ready <= ($urandom_range(3) != 0);
    end while (!(rsp_i.b_valid && b_ready));
    resp = rsp_i.b_resp;
    b_ready <= 1'b0;
  endtask

  task automatic write(input logic [AddrW-1:0] addr, input logic [DataW-1:0] data,
                       output logic [1:0] resp);
    write_strb(addr, data, 4'hF, resp);
  endtask

  task automatic read(input logic [AddrW-1:0] addr, output logic [DataW-1:0] data,
                      output logic [1:0] resp);
    /* verilator no_inline_task */
    idle($urandom_range(max_delay));
    ar_addr <= addr;
    ar_valid <= 1'b1;
    do @(posedge clk_i); while (!(ar_valid && rsp_i.ar_ready));
    ar_valid <= 1'b0;
    r_ready <= !random_r_ready || ($urandom_range(1) == 1);
    do begin
      @(posedge clk_i);
      if (!(rsp_i.r_valid && r_ready)) r_ready <= !random_r_ready || ($urandom_range(3) != 0);
    end while (!(rsp_i.r_valid && r_ready));
    data = rsp_i.r_data;
    resp = rsp_i.r_resp;
    r_ready <= 1'b0;
  endtask

  // Holds AR valid from now on, so a read issued in reset is taken at the first legal edge.
  task automatic read_now(input logic [AddrW-1:0] addr, output logic [DataW-1:0] data,
                          output logic [1:0] resp);
    ar_addr = addr;
    ar_valid = 1'b1;
    do @(posedge clk_i); while (!(ar_valid && rsp_i.ar_ready));
    ar_valid <= 1'b0;
    r_ready <= 1'b1;
    do @(posedge clk_i); while (!(rsp_i.r_valid && r_ready));
    data = rsp_i.r_data;
    resp = rsp_i.r_resp;
    r_ready <= 1'b0;
  endtask

  // Holds AW and W valid from now on, so a write issued in reset is taken at the first legal edge.
  task automatic write_now(input logic [AddrW-1:0] addr, input logic [DataW-1:0] data,
                           output logic [1:0] resp);
    aw_addr = addr;
    aw_valid = 1'b1;
    w_data = data;
    w_strb = 4'hF;
    w_valid = 1'b1;
    fork
      begin
        do @(posedge clk_i); while (!(aw_valid && rsp_i.aw_ready));
        aw_valid <= 1'b0;
      end
      begin
        do @(posedge clk_i); while (!(w_valid && rsp_i.w_ready));
        w_valid <= 1'b0;
      end
    join
    b_ready <= 1'b1;
    do @(posedge clk_i); while (!(rsp_i.b_valid && b_ready));
    resp = rsp_i.b_resp;
    b_ready <= 1'b0;
  endtask

endmodule
