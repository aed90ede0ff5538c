module cmg_slice_local #(
    parameter cmg_pkg::cmg_cfg_t Cfg = cmg_pkg::CmgCfgSmall,
    parameter type req_flit_t = cmg_pkg::cmg_req_flit_t,
    parameter type rsp_flit_t = cmg_pkg::cmg_rsp_flit_t,
    parameter int unsigned NumUnits = 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  cmg_pkg::cmg_node_t node_i,
    input  logic               req_valid_i,
    output logic               req_ready_o,
    input  req_flit_t          req_i,
    input  logic               purge_done_i[NumUnits],
    output logic               rsp_valid_o,
    input  logic               rsp_ready_i,
    output rsp_flit_t          rsp_o
);

  import cmg_pkg::*;

  localparam int unsigned OutDepth = 2;

  // every request type but PURGE has a unit, so anything else is dropped
  logic purge;

  assign purge = req_i.hdr.mtype == MsgPurge;

  // purge completions per unit, matched in order
  logic [PurgeCountW-1:0] passed_q     [NumUnits];
  logic                   all_passed;
  logic                   purge_finish;

  always_comb begin
    all_passed = 1'b1;
    for (int unsigned unit = 0; unit < NumUnits; unit++) begin
      if (passed_q[unit] == '0) begin
        all_passed = 1'b0;
      end
    end
  end

  for (genvar unit = 0; unit < NumUnits; unit++) begin : gen_passed
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q[unit] <= '0;
      end else begin
        passed_q[unit] <= passed_q[unit] + PurgeCountW'(purge_done_i[unit]) -
            PurgeCountW'(purge_finish);
      end
    end
  end

  // answers
  logic      out_ready;
  logic      push;
  rsp_flit_t answer;
  cmg_rsp_t  payload;

  assign req_ready_o  = !purge || (out_ready && all_passed);
  assign push         = req_valid_i && req_ready_o && purge;
  assign purge_finish = push;

  always_comb begin
    payload = '0;
    payload.status = StOk;
    answer = '0;
    answer.hdr.mtype = MsgPurgeDone;
    answer.hdr.dst = cmg_tile_node(Cfg, req_i.hdr.src);
    answer.hdr.src = cmg_node_tile(Cfg, node_i);
    answer.hdr.tag = req_i.hdr.tag;
    answer.payload = payload;
  end

  cmg_fifo #(
      .Depth (OutDepth),
      .data_t(rsp_flit_t)
  ) u_out_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (out_ready),
      .in_data_i  (answer),
      .out_valid_o(rsp_valid_o),
      .out_ready_i(rsp_ready_i),
      .out_data_o (rsp_o),
      .count_o    ()
  );

  // assertions
`ifndef SYNTHESIS
  for (genvar unit = 0; unit < NumUnits; unit++) begin : gen_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) passed_q[unit] != '1)
    else $error("purge completion count overflow");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(req_valid_i && cmg_msg_class(
      req_i.hdr.mtype
  ) != ClassReq))
  else $error("slice received a message that is not a request");
`endif

endmodule
