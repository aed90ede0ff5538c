module cmg_apb_master #(
    parameter type apb_req_t = cmg_pkg::cmg_apb_req_t,
    parameter type apb_rsp_t = cmg_pkg::cmg_apb_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    output apb_req_t apb_req_o,
    input  apb_rsp_t apb_rsp_i
);
  import cmg_pkg::*;

  apb_req_t req = '0;
  bit busy = 1'b0;
  int unsigned last_wait_states = 0;
  int unsigned max_wait_states = 0;
  longint unsigned accesses = 0;

  assign apb_req_o = req;

  // One access at a time, callers queue on the busy flag. The request is written whole in
  // each phase to keep the nonblocking assignments few, because Verilator inlines this task
  // at every call site and tests a flag per assignment in every cycle.
  task automatic access(input bit write, input logic [ApbAddrW-1:0] addr,
                        input logic [31:0] wdata, input logic [3:0] strb,
                        output logic [31:0] rdata, output logic slverr);
    apb_req_t request;
    while (busy) begin
      @(posedge clk_i);
    end
    busy = 1'b1;
    @(posedge clk_i);
    request = req;
    request.paddr = addr;
    request.pwrite = write;
    request.pwdata = write ? wdata : '0;
    request.pstrb = write ? strb : '0;
    request.pprot = '0;
    request.psel = 1'b1;
    request.penable = 1'b0;
    req <= request;
    @(posedge clk_i);
    request.penable = 1'b1;
    req <= request;
    last_wait_states = 0;
    do begin
      @(posedge clk_i);
      if (!apb_rsp_i.pready) begin
        last_wait_states++;
      end
    end while (!apb_rsp_i.pready);
    rdata = apb_rsp_i.prdata;
    slverr = apb_rsp_i.pslverr;
    request.psel = 1'b0;
    request.penable = 1'b0;
    req <= request;
    if (last_wait_states > max_wait_states) begin
      max_wait_states = last_wait_states;
    end
    accesses++;
    busy = 1'b0;
  endtask

  task automatic write(input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                       input logic [3:0] strb, output logic slverr);
    logic [31:0] unused;
    access(1'b1, addr, data, strb, unused, slverr);
  endtask

  task automatic read(input logic [ApbAddrW-1:0] addr, output logic [31:0] data,
                      output logic slverr);
    access(1'b0, addr, '0, '0, data, slverr);
  endtask

  // assertions
  `ifndef SYNTHESIS
  setup_then_access :
  assert property (@(posedge clk_i) req.psel && !req.penable |=> req.psel && req.penable);
  `endif

endmodule
