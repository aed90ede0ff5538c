module cmg_range_answers #(
    parameter cmg_pkg::cmg_cfg_t Cfg = cmg_pkg::CmgCfgSmall,
    parameter type rsp_flit_t = cmg_pkg::cmg_rsp_flit_t,
    parameter int unsigned Depth = 4
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  cmg_pkg::cmg_node_t                          node_i,
    input  logic                                        answer_valid_i,
    input  cmg_pkg::cmg_status_e                        answer_status_i,
    input  logic                 [cmg_pkg::TileIdW-1:0] answer_tile_i,
    input  logic                 [   cmg_pkg::TagW-1:0] answer_tag_i,
    input  logic                                        marker_valid_i,
    output logic                 [ $clog2(Depth+1)-1:0] count_o,
    output logic                                        rsp_valid_o,
    input  logic                                        rsp_ready_i,
    output rsp_flit_t                                   rsp_o,
    output logic                                        purge_done_o
);

  import cmg_pkg::*;

  typedef struct packed {
    logic      marker;
    rsp_flit_t flit;
  } out_entry_t;

  logic [TileIdW-1:0] home_tile;

  assign home_tile = cmg_node_tile(Cfg, node_i);

  // answer flit
  cmg_rsp_t   answer_payload;
  rsp_flit_t  answer_flit;
  out_entry_t out_entry;
  out_entry_t out_head;
  logic       out_ready;
  logic       out_valid;
  logic       out_pop;

  always_comb begin
    answer_payload = '0;
    answer_payload.status = answer_status_i;
    answer_flit = '0;
    answer_flit.hdr.mtype = MsgRangeRsp;
    answer_flit.hdr.dst = cmg_tile_node(Cfg, answer_tile_i);
    answer_flit.hdr.src = home_tile;
    answer_flit.hdr.tag = answer_tag_i;
    answer_flit.payload = answer_payload;
    out_entry.marker = marker_valid_i;
    out_entry.flit = answer_flit;
  end

  cmg_fifo #(
      .Depth (Depth),
      .data_t(out_entry_t)
  ) u_out_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (answer_valid_i || marker_valid_i),
      .in_ready_o (out_ready),
      .in_data_i  (out_entry),
      .out_valid_o(out_valid),
      .out_ready_i(out_pop),
      .out_data_o (out_head),
      .count_o    (count_o)
  );

  // purge markers leave without being sent
  assign rsp_valid_o = out_valid && !out_head.marker;
  assign rsp_o = out_head.flit;
  assign out_pop = out_head.marker || rsp_ready_i;

  logic purge_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      purge_done_q <= 1'b0;
    end else begin
      purge_done_q <= out_valid && out_head.marker;
    end
  end

  assign purge_done_o = purge_done_q;

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer_valid_i || marker_valid_i |-> out_ready)
  else $error("answer queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(answer_valid_i && marker_valid_i))
  else $error("answer and purge marker in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ))
  else $error("answer changed while waiting");

  logic [3:0] purges_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      purges_open_q <= '0;
    end else begin
      purges_open_q <= purges_open_q + 4'(marker_valid_i) - 4'(purge_done_o);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) purge_done_o |-> purges_open_q != '0)
  else $error("purge done without a purge");

  assert property (@(posedge clk_i) disable iff (!rst_ni) purge_done_o |-> $past(
      out_valid && out_head.marker
  ))
  else $error("purge done before its marker left the answer queue");
`endif

endmodule
