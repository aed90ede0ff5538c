module cmg_slice_dispatch #(
    parameter type req_flit_t = cmg_pkg::cmg_req_flit_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      req_valid_i,
    output logic      req_ready_o,
    input  req_flit_t req_i,
    output logic      qlock_valid_o,
    input  logic      qlock_ready_i,
    output req_flit_t qlock_req_o,
    output logic      range_valid_o,
    input  logic      range_ready_i,
    output req_flit_t range_req_o,
    output logic      amo_valid_o,
    input  logic      amo_ready_i,
    output req_flit_t amo_req_o,
    output logic      barrier_valid_o,
    input  logic      barrier_ready_i,
    output req_flit_t barrier_req_o,
    output logic      local_valid_o,
    input  logic      local_ready_i,
    output req_flit_t local_req_o
);

  import cmg_pkg::*;

  // unit input queues
  localparam int unsigned QueueQlock = 0;
  localparam int unsigned QueueRange = 1;
  localparam int unsigned QueueAmo = 2;
  localparam int unsigned QueueBarrier = 3;
  localparam int unsigned QueueLocal = 4;
  localparam int unsigned NumQueues = 5;
  localparam int unsigned QlockDepth = 4;
  localparam int unsigned UnitDepth = 2;

  logic      [NumQueues-1:0] target;
  logic      [NumQueues-1:0] queue_ready;
  logic      [NumQueues-1:0] queue_push;
  logic      [NumQueues-1:0] unit_valid;
  logic      [NumQueues-1:0] unit_ready;
  req_flit_t                 unit_req    [NumQueues];

  // unit by message type
  always_comb begin
    target = '0;
    unique case (req_i.hdr.mtype)
      MsgAcq, MsgRel, MsgStat, MsgActive: begin
        target[QueueQlock] = 1'b1;
      end
      MsgRangeItem, MsgRangeBegin, MsgRangeEnd: begin
        target[QueueRange] = 1'b1;
      end
      MsgAmo, MsgWait, MsgWakeReturn: begin
        target[QueueAmo] = 1'b1;
      end
      MsgBarrier: begin
        target[QueueBarrier] = 1'b1;
      end
      MsgPurge: begin
        target = '1;
      end
      default: begin
        target[QueueLocal] = 1'b1;
      end
    endcase
  end

  // a PURGE enters every queue in the same cycle
  assign req_ready_o = &(~target | queue_ready);
  assign queue_push  = req_valid_i && req_ready_o ? target : '0;

  for (genvar queue = 0; queue < NumQueues; queue++) begin : gen_queue
    cmg_fifo #(
        .Depth (queue == QueueQlock ? QlockDepth : UnitDepth),
        .data_t(req_flit_t)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (queue_push[queue]),
        .in_ready_o (queue_ready[queue]),
        .in_data_i  (req_i),
        .out_valid_o(unit_valid[queue]),
        .out_ready_i(unit_ready[queue]),
        .out_data_o (unit_req[queue]),
        .count_o    ()
    );
  end

  // unit sides
  assign qlock_valid_o            = unit_valid[QueueQlock];
  assign qlock_req_o              = unit_req[QueueQlock];
  assign unit_ready[QueueQlock]   = qlock_ready_i;
  assign range_valid_o            = unit_valid[QueueRange];
  assign range_req_o              = unit_req[QueueRange];
  assign unit_ready[QueueRange]   = range_ready_i;
  assign amo_valid_o              = unit_valid[QueueAmo];
  assign amo_req_o                = unit_req[QueueAmo];
  assign unit_ready[QueueAmo]     = amo_ready_i;
  assign barrier_valid_o          = unit_valid[QueueBarrier];
  assign barrier_req_o            = unit_req[QueueBarrier];
  assign unit_ready[QueueBarrier] = barrier_ready_i;
  assign local_valid_o            = unit_valid[QueueLocal];
  assign local_req_o              = unit_req[QueueLocal];
  assign unit_ready[QueueLocal]   = local_ready_i;

  // assertions
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ))
  else $error("request withdrawn or changed while waiting");

  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> target != '0)
  else $error("request has no unit queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(queue_push) || queue_push == '1)
  else $error("request pushed into some but not all queues");
`endif

endmodule
