// cmg_small with the flat ports of its netlist, so that tb_gate can run on the RTL
module cmg_small_flat
  import cmg_pkg::*;
#(
    localparam int unsigned NumTiles = CmgCfgSmall.num_tiles,
    localparam int unsigned ReqW = $bits(cmg_axi_req_t),
    localparam int unsigned RspW = $bits(cmg_axi_rsp_t)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic         [     NumTiles-1:0] tile_rst_ni,
    input  logic         [NumTiles*ReqW-1:0] axi_req_i,
    output logic         [NumTiles*RspW-1:0] axi_rsp_o,
    output logic         [     NumTiles-1:0] wait_req_o,
    input  logic         [     NumTiles-1:0] wait_ack_i,
    output logic         [     NumTiles-1:0] wake_o,
    output logic         [     NumTiles-1:0] irq_o,
    input  cmg_apb_req_t                     apb_req_i,
    output cmg_apb_rsp_t                     apb_rsp_o
);

  logic         tile_rst_n[NumTiles];
  cmg_axi_req_t axi_req   [NumTiles];
  cmg_axi_rsp_t axi_rsp   [NumTiles];
  logic         wait_req  [NumTiles];
  logic         wait_ack  [NumTiles];
  logic         wake      [NumTiles];
  logic         irq       [NumTiles];

  // element 0 in the highest bits, as the netlist flattens an unpacked array
  for (genvar t = 0; t < NumTiles; t++) begin : gen_tile
    localparam int unsigned Slot = NumTiles - 1 - t;

    assign tile_rst_n[t] = tile_rst_ni[Slot];
    assign axi_req[t] = axi_req_i[Slot*ReqW+:ReqW];
    assign axi_rsp_o[Slot*RspW+:RspW] = axi_rsp[t];
    assign wait_req_o[Slot] = wait_req[t];
    assign wait_ack[t] = wait_ack_i[Slot];
    assign wake_o[Slot] = wake[t];
    assign irq_o[Slot] = irq[t];
  end

  cmg_small u_small (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tile_rst_ni(tile_rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp),
      .wait_req_o(wait_req),
      .wait_ack_i(wait_ack),
      .wake_o(wake),
      .irq_o(irq),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o)
  );

endmodule
