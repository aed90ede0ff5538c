`timescale 1ns / 1ps

// the RTL run puts cmg_small_flat here
`ifndef CMG_GATE_DUT
`define CMG_GATE_DUT cmg_small
`endif

// the RTL run in Verilator has no X, so it checks function only
`ifdef VERILATOR
`define CMG_GATE_UNKNOWN(value) 1'b0
`else
`define CMG_GATE_UNKNOWN(value) ((^(value)) === 1'bx)
`endif

// Ports of the tile agent of TileB, the router of its node and the slice of
// LockSlice, whose traffic is counted. A netlist names the generate scopes in
// escaped identifiers, and a router port array is one flat vector there.
`ifdef VERILATOR
`define CMG_GATE_AGENT(signal) u_dut.u_small.u_top.gen_node[9].u_tile_agent.signal
`define CMG_GATE_SLICE(signal) u_dut.u_small.u_top.gen_node[5].gen_slice.u_slice.signal
`define CMG_GATE_ROUTER_IN(port) u_dut.u_small.u_top.gen_node[9].u_router.link_i[port]
`else
`define CMG_GATE_AGENT(signal) u_dut.u_top.\gen_node[9].u_tile_agent .signal
`define CMG_GATE_SLICE(signal) u_dut.u_top.\gen_node[5].gen_slice.u_slice .signal
`define CMG_GATE_ROUTER_IN(port) u_dut.u_top.\gen_node[9].u_router .link_i[(4-(port))*180+:180]
`endif

// The ports are flat vectors, as the synthesized cmg_small has them. Element t of
// an unpacked port array sits at bits [(N - 1 - t) * W +: W], element 0 highest as
// in a bit-stream cast, so the packed port arrays here count upwards. The struct
// fields follow the package's order, first field highest.
module tb_gate;

  localparam int NumTiles = 16;
  localparam int MaxCycles = 20000;
  localparam int ResetCycles = 16;
  localparam int Period = 10;

  // package structs, bit for bit
  typedef struct packed {
    logic [7:0]  id;
    logic [31:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic        lock;
    logic [3:0]  cache;
    logic [2:0]  prot;
    logic [3:0]  qos;
    logic [3:0]  region;
  } axi_ax_t;

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  strb;
    logic        last;
  } axi_w_t;

  typedef struct packed {
    logic [7:0] id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    logic [7:0]  id;
    logic [63:0] data;
    logic [1:0]  resp;
    logic        last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rsp_t;

  typedef struct packed {
    logic [11:0] paddr;
    logic [2:0]  pprot;
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
  } apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } apb_rsp_t;

  // command page
  localparam logic [11:0] WinArg0 = 12'h000;
  localparam logic [11:0] WinLockAcq = 12'h010;
  localparam logic [11:0] WinLockRel = 12'h018;
  localparam logic [11:0] WinAmo = 12'h020;
  localparam logic [11:0] WinWaitAddr = 12'h028;
  localparam logic [11:0] WinRangeAdd = 12'h030;
  localparam logic [11:0] WinRangeBegin = 12'h038;
  localparam logic [11:0] WinRangeEnd = 12'h040;
  localparam logic [11:0] WinBarrier = 12'h048;
  localparam logic [11:0] WinStatus = 12'h050;
  localparam logic [11:0] WinResult = 12'h058;
  localparam logic [11:0] WinWait = 12'h060;
  localparam logic [11:0] PageTileInfo = 12'h810;

  localparam logic [3:0] StIdle = 4'd0;
  localparam logic [3:0] StPending = 4'd1;
  localparam logic [3:0] StOk = 4'd2;
  localparam logic [63:0] StatusHold = 64'h20;

  localparam logic [3:0] AmoLoad = 4'd0;
  localparam logic [3:0] AmoAdd = 4'd2;

  localparam logic [1:0] WakeNone = 2'd0;
  localparam logic [1:0] WakeOne = 2'd1;

  localparam logic [1:0] RespOkay = 2'b00;

  // APB registers
  localparam logic [11:0] CsrId = 12'h000;
  localparam logic [11:0] CsrBuild = 12'h008;
  localparam logic [11:0] CsrInitStatus = 12'h00C;
  localparam logic [11:0] CsrSliceBase = 12'h100;
  localparam logic [11:0] CntAcq = 12'h00;
  localparam logic [11:0] CntRangeBlocked = 12'h08;
  localparam logic [11:0] CntAmo = 12'h0C;
  localparam logic [11:0] CntWait = 12'h10;
  localparam logic [11:0] CntBarrier = 12'h14;

  // Test objects, all homed at slice 0 on node 5 (x 1, y 1). TileB sits on node
  // 9 (x 1, y 2) and TileA on node 13 (x 1, y 3), so under XY routing every
  // flit between TileA and the slice crosses the router of TileB's node.
  localparam int TileA = 13;
  localparam int TileB = 9;
  localparam logic [39:0] LockAddr = 40'h1040;
  localparam int LockSlice = 0;
  localparam logic [16:0] SyncAddr = 17'h00010;
  localparam int SyncSlice = 0;
  localparam logic [8:0] BarrierId = 9'd6;
  localparam int BarrierSlice = 0;

  // TileB's group holds two items, and TileA's one item overlaps the second
  localparam logic [4:0] RangeDomain = 5'd1;
  localparam int RangeSlice = RangeDomain >> 2;
  localparam logic [39:0] RangeBaseFirst = 40'h2000;
  localparam logic [39:0] RangeBaseSecond = 40'h2100;
  localparam logic [63:0] RangeSizeB = 64'h40;
  localparam logic [39:0] RangeBaseA = 40'h2120;
  localparam logic [63:0] RangeSizeA = 64'h10;

  // message codes and router ports
  localparam logic [4:0] MsgAcq = 5'd0;
  localparam logic [4:0] MsgRel = 5'd1;
  localparam logic [4:0] MsgStat = 5'd2;
  localparam logic [4:0] MsgAmo = 5'd3;
  localparam logic [4:0] MsgWait = 5'd4;
  localparam logic [4:0] MsgRangeItem = 5'd6;
  localparam logic [4:0] MsgRangeBegin = 5'd7;
  localparam logic [4:0] MsgRangeEnd = 5'd8;
  localparam logic [4:0] MsgBarrier = 5'd9;
  localparam logic [4:0] MsgGrant = 5'd20;
  localparam logic [4:0] MsgRelDone = 5'd21;
  localparam logic [4:0] MsgAmoRsp = 5'd23;
  localparam logic [4:0] MsgWaitRsp = 5'd24;
  localparam logic [4:0] MsgRangeRsp = 5'd25;
  localparam logic [4:0] MsgBarrierRsp = 5'd26;
  localparam int NumMsgs = 32;
  localparam int PortSouth = 3;
  localparam logic [1:0] VcReq = 2'd0;

  logic clk;
  logic rst_n;
  logic [0:NumTiles-1] tile_rst_n;
  axi_req_t [0:NumTiles-1] axi_req;
  axi_rsp_t [0:NumTiles-1] axi_rsp;
  axi_ax_t aw[NumTiles];
  logic aw_valid[NumTiles];
  axi_w_t wbeat[NumTiles];
  logic w_valid[NumTiles];
  axi_ax_t ar[NumTiles];
  logic ar_valid[NumTiles];
  logic aw_ready[NumTiles];
  logic w_ready[NumTiles];
  logic b_valid[NumTiles];
  logic [7:0] b_id[NumTiles];
  logic [1:0] b_resp[NumTiles];
  logic ar_ready[NumTiles];
  logic r_valid[NumTiles];
  logic [7:0] r_id[NumTiles];
  logic [63:0] r_data[NumTiles];
  logic [1:0] r_resp[NumTiles];
  logic r_last[NumTiles];
  logic [0:NumTiles-1] wait_req;
  logic [0:NumTiles-1] wait_ack;
  logic [0:NumTiles-1] wake;
  logic [0:NumTiles-1] irq;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;

  integer cycle;
  integer errors;
  logic reset_done;

  `CMG_GATE_DUT u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .tile_rst_ni(tile_rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp),
      .wait_req_o(wait_req),
      .wait_ack_i(wait_ack),
      .wake_o(wake),
      .irq_o(irq),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = ~clk;
  end

  // watchdog
  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= MaxCycles) begin
      $display("FAIL: watchdog, no end after %0d cycles", MaxCycles);
      $fatal(1);
    end
  end

  // known control outputs

  task automatic check_controls(input integer stage, output integer unknown);
    integer t;
    begin
      unknown = 0;
      for (t = 0; t < NumTiles; t = t + 1) begin
        if (
            `CMG_GATE_UNKNOWN({
                              aw_ready[t],
                              w_ready[t],
                              b_valid[t],
                              ar_ready[t],
                              r_valid[t],
                              wait_req[t],
                              wake[t],
                              irq[t]
                              })
            ) begin
          $display(
              "ERROR [cycle %0d] tile %0d control output unknown %0s: awready %b wready %b bvalid %b arready %b rvalid %b wait_req %b wake %b irq %b",
              cycle, t, stage == 0 ? "in reset" : "after reset", aw_ready[t], w_ready[t],
              b_valid[t], ar_ready[t], r_valid[t], wait_req[t], wake[t], irq[t]);
          unknown = unknown + 1;
        end
        if (b_valid[t] === 1'b1 && `CMG_GATE_UNKNOWN({b_id[t], b_resp[t]})) begin
          $display("ERROR [cycle %0d] tile %0d B id or resp unknown", cycle, t);
          unknown = unknown + 1;
        end
        if (r_valid[t] === 1'b1 && `CMG_GATE_UNKNOWN({r_id[t], r_resp[t], r_last[t]})) begin
          $display("ERROR [cycle %0d] tile %0d R id, resp or last unknown", cycle, t);
          unknown = unknown + 1;
        end
      end
      if (`CMG_GATE_UNKNOWN({apb_rsp.pready, apb_rsp.pslverr})) begin
        $display("ERROR [cycle %0d] APB pready %b pslverr %b unknown", cycle, apb_rsp.pready,
                 apb_rsp.pslverr);
        unknown = unknown + 1;
      end
    end
  endtask

  // every output that the specification holds low while rst_ni is low
  task automatic check_low_in_reset;
    integer t;
    begin
      for (t = 0; t < NumTiles; t = t + 1) begin
        if ({aw_ready[t], w_ready[t], b_valid[t], ar_ready[t],
             r_valid[t], wait_req[t], wake[t], irq[t]} !== 8'b0) begin
          $display("ERROR [cycle %0d] tile %0d output not low in reset", cycle, t);
          errors = errors + 1;
        end
      end
      if (apb_rsp.pready !== 1'b0) begin
        $display("ERROR [cycle %0d] APB pready %b in reset", cycle, apb_rsp.pready);
        errors = errors + 1;
      end
    end
  endtask

  // Inputs change at the falling edge and outputs are looked at 2 ns later, so what
  // is seen there is what the next rising edge samples.
  integer unknown_total;
  integer unknown_now;
  always @(negedge clk) begin
    #2;
    if (reset_done === 1'b1) begin
      check_controls(1, unknown_now);
      if (unknown_now != 0) begin
        unknown_total = unknown_total + unknown_now;
        errors = errors + unknown_now;
      end
    end
  end

  // clock controllers

  localparam logic [1:0] CtrlRunning = 2'd0;
  localparam logic [1:0] CtrlAcked = 2'd1;
  localparam logic [1:0] CtrlStopped = 2'd2;
  localparam logic [1:0] CtrlRestarted = 2'd3;

  logic [1:0] ctrl_state[NumTiles];
  logic [NumTiles-1:0] frozen;
  integer gate_stops[NumTiles];
  integer wake_rises[NumTiles];

  genvar g;
  for (g = 0; g < NumTiles; g = g + 1) begin : g_ctrl
    logic wake_last;
    always @(negedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctrl_state[g] <= CtrlRunning;
        wait_ack[g] <= 1'b0;
        frozen[g] <= 1'b0;
        wake_last <= 1'b0;
        gate_stops[g] <= 0;
        wake_rises[g] <= 0;
      end else begin
        wake_last <= wake[g];
        if (wake[g] === 1'b1 && wake_last !== 1'b1) wake_rises[g] <= wake_rises[g] + 1;
        case (ctrl_state[g])
          CtrlRunning: begin
            if (wait_req[g] === 1'b1) begin
              wait_ack[g]   <= 1'b1;
              ctrl_state[g] <= CtrlAcked;
            end
          end
          CtrlAcked: begin
            if (wake[g] === 1'b1 || wait_req[g] !== 1'b1) begin
              ctrl_state[g] <= CtrlRestarted;
            end else begin
              frozen[g] <= 1'b1;
              gate_stops[g] <= gate_stops[g] + 1;
              ctrl_state[g] <= CtrlStopped;
            end
          end
          CtrlStopped: begin
            if (wake[g] === 1'b1 || wait_req[g] !== 1'b1) begin
              frozen[g] <= 1'b0;
              ctrl_state[g] <= CtrlRestarted;
            end
          end
          default: begin
            wait_ack[g]   <= 1'b0;
            ctrl_state[g] <= CtrlRunning;
          end
        endcase
      end
    end

    // a stopped core takes no response
    assign axi_req[g] = {
      aw[g], aw_valid[g], wbeat[g], w_valid[g], !frozen[g], ar[g], ar_valid[g], !frozen[g]
    };

    axi_rsp_t rsp;
    assign rsp = axi_rsp[g];
    assign aw_ready[g] = rsp.aw_ready;
    assign w_ready[g] = rsp.w_ready;
    assign b_valid[g] = rsp.b_valid;
    assign b_id[g] = rsp.b.id;
    assign b_resp[g] = rsp.b.resp;
    assign ar_ready[g] = rsp.ar_ready;
    assign r_valid[g] = rsp.r_valid;
    assign r_id[g] = rsp.r.id;
    assign r_data[g] = rsp.r.data;
    assign r_resp[g] = rsp.r.resp;
    assign r_last[g] = rsp.r.last;

    // no transfer while the core clock is stopped
    always @(negedge clk) begin
      #2;
      if (frozen[g] === 1'b1 && (aw_valid[g] && aw_ready[g] ||
                                 w_valid[g] && w_ready[g] ||
                                 ar_valid[g] && ar_ready[g] ||
                                 b_valid[g] || r_valid[g])) begin
        $display("ERROR [cycle %0d] tile %0d handshake offered while its clock is stopped", cycle,
                 g);
        errors = errors + 1;
      end
    end
  end

  // Traffic of TileB's port and agent, of the router on its node and of the slice,
  // looked at where the next rising edge samples it. Flit fields follow the
  // package: message code in the top 5 bits, source tile at header bits 13:8.

  logic agent_req_valid;
  logic agent_req_ready;
  logic [176:0] agent_req;
  logic agent_rsp_valid;
  logic agent_rsp_ready;
  logic [96:0] agent_rsp;
  logic slice_req_valid;
  logic slice_req_ready;
  logic [176:0] slice_req;
  logic slice_fwd_valid;
  logic slice_fwd_ready;
  logic [40:0] slice_fwd;
  logic slice_rsp_valid;
  logic slice_rsp_ready;
  logic [96:0] slice_rsp;
  logic [179:0] south_link;

  assign agent_req_valid = `CMG_GATE_AGENT(req_valid_o);
  assign agent_req_ready = `CMG_GATE_AGENT(req_ready_i);
  assign agent_req = `CMG_GATE_AGENT(req_o);
  assign agent_rsp_valid = `CMG_GATE_AGENT(rsp_in_valid_i);
  assign agent_rsp_ready = `CMG_GATE_AGENT(rsp_in_ready_o);
  assign agent_rsp = `CMG_GATE_AGENT(rsp_in_i);
  assign slice_req_valid = `CMG_GATE_SLICE(req_valid_i);
  assign slice_req_ready = `CMG_GATE_SLICE(req_ready_o);
  assign slice_req = `CMG_GATE_SLICE(req_i);
  assign slice_fwd_valid = `CMG_GATE_SLICE(fwd_valid_o);
  assign slice_fwd_ready = `CMG_GATE_SLICE(fwd_ready_i);
  assign slice_fwd = `CMG_GATE_SLICE(fwd_o);
  assign slice_rsp_valid = `CMG_GATE_SLICE(rsp_valid_o);
  assign slice_rsp_ready = `CMG_GATE_SLICE(rsp_ready_i);
  assign slice_rsp = `CMG_GATE_SLICE(rsp_o);
  assign south_link = `CMG_GATE_ROUTER_IN(PortSouth);

  integer tile_beats;
  integer slice_flits;
  integer handoffs_from_a;
  integer wake_ones_to_b;
  integer agent_sent[NumMsgs];
  integer agent_taken[NumMsgs];
  integer slice_taken[NumMsgs];
  integer slice_sent[NumMsgs];
  integer crossed_from_a[NumMsgs];

  initial begin
    tile_beats = 0;
    slice_flits = 0;
    handoffs_from_a = 0;
    wake_ones_to_b = 0;
    for (int m = 0; m < NumMsgs; m++) begin
      agent_sent[m] = 0;
      agent_taken[m] = 0;
      slice_taken[m] = 0;
      slice_sent[m] = 0;
      crossed_from_a[m] = 0;
    end
  end

  always @(negedge clk) begin
    #2;
    if (reset_done === 1'b1) begin
      if (aw_valid[TileB] && aw_ready[TileB] === 1'b1) tile_beats = tile_beats + 1;
      if (w_valid[TileB] && w_ready[TileB] === 1'b1) tile_beats = tile_beats + 1;
      if (ar_valid[TileB] && ar_ready[TileB] === 1'b1) tile_beats = tile_beats + 1;
      if (b_valid[TileB] === 1'b1 && !frozen[TileB]) tile_beats = tile_beats + 1;
      if (r_valid[TileB] === 1'b1 && !frozen[TileB]) tile_beats = tile_beats + 1;

      if (agent_req_valid === 1'b1 && agent_req_ready === 1'b1) begin
        agent_sent[agent_req[176:172]] = agent_sent[agent_req[176:172]] + 1;
      end
      if (agent_rsp_valid === 1'b1 && agent_rsp_ready === 1'b1) begin
        agent_taken[agent_rsp[96:92]] = agent_taken[agent_rsp[96:92]] + 1;
        if (agent_rsp[96:92] == MsgGrant && agent_rsp[66] === 1'b1 && agent_rsp[85:80] == TileA) begin
          handoffs_from_a = handoffs_from_a + 1;
        end
        if (agent_rsp[96:92] == MsgWaitRsp && agent_rsp[71:68] == StOk &&
            agent_rsp[65] === 1'b1) begin
          wake_ones_to_b = wake_ones_to_b + 1;
        end
      end
      if (slice_req_valid === 1'b1 && slice_req_ready === 1'b1) begin
        slice_flits = slice_flits + 1;
        slice_taken[slice_req[176:172]] = slice_taken[slice_req[176:172]] + 1;
      end
      if (slice_fwd_valid === 1'b1 && slice_fwd_ready === 1'b1) begin
        slice_sent[slice_fwd[40:36]] = slice_sent[slice_fwd[40:36]] + 1;
      end
      if (slice_rsp_valid === 1'b1 && slice_rsp_ready === 1'b1) begin
        slice_sent[slice_rsp[96:92]] = slice_sent[slice_rsp[96:92]] + 1;
      end
      if (south_link[179] === 1'b1 && south_link[178:177] == VcReq &&
          south_link[165:160] == TileA) begin
        crossed_from_a[south_link[176:172]] = crossed_from_a[south_link[176:172]] + 1;
      end
    end
  end

  function automatic [8*12-1:0] msg_name(input integer m);
    case (m)
      0: msg_name = "ACQ";
      1: msg_name = "REL";
      2: msg_name = "STAT";
      3: msg_name = "AMO";
      4: msg_name = "WAIT";
      5: msg_name = "WAKE_RETURN";
      6: msg_name = "RANGE_ITEM";
      7: msg_name = "RANGE_BEGIN";
      8: msg_name = "RANGE_END";
      9: msg_name = "BARRIER";
      10: msg_name = "PURGE";
      16: msg_name = "FWD";
      20: msg_name = "GRANT";
      21: msg_name = "REL_DONE";
      22: msg_name = "NACK";
      23: msg_name = "AMO_RSP";
      24: msg_name = "WAIT_RSP";
      25: msg_name = "RANGE_RSP";
      26: msg_name = "BARRIER_RSP";
      27: msg_name = "PURGE_DONE";
      28: msg_name = "ERR_RSP";
      default: msg_name = "unknown";
    endcase
  endfunction

  // each phase of the test must move beats at TileB's port and flits into the slice
  integer phase_beats;
  integer phase_flits;
  integer sent_before[NumMsgs];
  integer taken_before[NumMsgs];
  integer slice_taken_before[NumMsgs];
  integer slice_sent_before[NumMsgs];
  integer crossed_before[NumMsgs];

  task automatic phase_begin;
    begin
      phase_beats = tile_beats;
      phase_flits = slice_flits;
      for (int m = 0; m < NumMsgs; m++) begin
        sent_before[m] = agent_sent[m];
        taken_before[m] = agent_taken[m];
        slice_taken_before[m] = slice_taken[m];
        slice_sent_before[m] = slice_sent[m];
        crossed_before[m] = crossed_from_a[m];
      end
    end
  endtask

  task automatic phase_end(input [8*16-1:0] name);
    begin
      $display("[cycle %0d] %0s: %0d AXI beats at tile %0d, %0d request flits into slice %0d",
               cycle, name, tile_beats - phase_beats, TileB, slice_flits - phase_flits, LockSlice);
      if (tile_beats == phase_beats || slice_flits == phase_flits) begin
        $display("ERROR [cycle %0d] %0s did not pass tile %0d and slice %0d", cycle, name, TileB,
                 LockSlice);
        errors = errors + 1;
      end
      for (int m = 0; m < NumMsgs; m++) begin
        if (agent_sent[m] != sent_before[m] || agent_taken[m] != taken_before[m] ||
            slice_taken[m] != slice_taken_before[m] || slice_sent[m] != slice_sent_before[m] ||
            crossed_from_a[m] != crossed_before[m]) begin
          $display(
              "  %0s %0s: tile %0d sent %0d took %0d, slice %0d took %0d sent %0d, tile %0d through node %0d %0d",
              name, msg_name(m), TileB, agent_sent[m] - sent_before[m],
              agent_taken[m] - taken_before[m], LockSlice, slice_taken[m] - slice_taken_before[m],
              slice_sent[m] - slice_sent_before[m], TileA, TileB,
              crossed_from_a[m] - crossed_before[m]);
        end
      end
    end
  endtask

  // exact message counts of a phase, zero for every message not named
  integer want_sent[NumMsgs];
  integer want_taken[NumMsgs];
  integer want_slice_taken[NumMsgs];
  integer want_slice_sent[NumMsgs];
  integer want_crossed[NumMsgs];

  task automatic want_nothing;
    begin
      for (int m = 0; m < NumMsgs; m++) begin
        want_sent[m] = 0;
        want_taken[m] = 0;
        want_slice_taken[m] = 0;
        want_slice_sent[m] = 0;
        want_crossed[m] = 0;
      end
    end
  endtask

  task automatic count_match(input [8*16-1:0] name, input integer m, input [8*40-1:0] where,
                             input integer count, input integer expected);
    begin
      if (count != expected) begin
        $display("ERROR [cycle %0d] %0s: %0s %0s %0d, expected %0d", cycle, name, msg_name(m),
                 where, count, expected);
        errors = errors + 1;
      end
    end
  endtask

  task automatic phase_check(input [8*16-1:0] name);
    begin
      for (int m = 0; m < NumMsgs; m++) begin
        count_match(name, m, "sent by tile B", agent_sent[m] - sent_before[m], want_sent[m]);
        count_match(name, m, "taken by tile B", agent_taken[m] - taken_before[m], want_taken[m]);
        count_match(name, m, "taken by the slice", slice_taken[m] - slice_taken_before[m],
                    want_slice_taken[m]);
        count_match(name, m, "sent by the slice", slice_sent[m] - slice_sent_before[m],
                    want_slice_sent[m]);
        count_match(name, m, "of tile A through tile B's router",
                    crossed_from_a[m] - crossed_before[m], want_crossed[m]);
      end
    end
  endtask

  task automatic count_expect(input integer count, input integer low, input integer high,
                              input [8*48-1:0] what);
    begin
      $display("%0s: %0d", what, count);
      if (count < low || count > high) begin
        $display("ERROR %0s: %0d, expected %0d to %0d", what, count, low, high);
        errors = errors + 1;
      end
    end
  endtask

  // AXI tasks, one transfer of one 64-bit beat, ID = tile

  task automatic axi_write(input integer t, input logic [11:0] offset, input logic [63:0] data,
                           output logic [1:0] resp);
    axi_ax_t ax;
    axi_w_t beat;
    logic aw_done;
    logic w_done;
    logic aw_now;
    logic w_now;
    logic b_now;
    integer start;
    begin
      @(negedge clk);
      start = cycle;
      ax = '0;
      ax.id = t[7:0];
      ax.addr = {20'h0, offset};
      ax.size = 3'd3;
      ax.burst = 2'b01;
      aw[t] = ax;
      aw_valid[t] = 1'b1;
      beat.data = data;
      beat.strb = 8'hFF;
      beat.last = 1'b1;
      wbeat[t] = beat;
      w_valid[t] = 1'b1;
      aw_done = 1'b0;
      w_done = 1'b0;
      while (!(aw_done && w_done)) begin
        #2;
        aw_now = aw_valid[t] && aw_ready[t] === 1'b1;
        w_now  = w_valid[t] && w_ready[t] === 1'b1;
        @(negedge clk);
        if (aw_now) begin
          aw_valid[t] = 1'b0;
          aw_done = 1'b1;
        end
        if (w_now) begin
          w_valid[t] = 1'b0;
          w_done = 1'b1;
        end
      end
      b_now = 1'b0;
      while (!b_now) begin
        #2;
        b_now = b_valid[t] === 1'b1 && !frozen[t];
        if (b_now) begin
          resp = b_resp[t];
          if (b_id[t] !== t[7:0]) begin
            $display("ERROR [cycle %0d] tile %0d B id %h", cycle, t, b_id[t]);
            errors = errors + 1;
          end
        end
        @(negedge clk);
      end
      $display("[cycle %0d] tile %0d write %03h = %016h, resp %b after %0d cycles", cycle, t,
               offset, data, resp, cycle - start);
    end
  endtask

  task automatic axi_read(input integer t, input logic [11:0] offset, output logic [63:0] data,
                          output logic [1:0] resp);
    axi_ax_t ax;
    logic ar_now;
    logic r_now;
    integer start;
    begin
      @(negedge clk);
      start = cycle;
      ax = '0;
      ax.id = t[7:0];
      ax.addr = {20'h0, offset};
      ax.size = 3'd3;
      ax.burst = 2'b01;
      ar[t] = ax;
      ar_valid[t] = 1'b1;
      ar_now = 1'b0;
      while (!ar_now) begin
        #2;
        ar_now = ar_ready[t] === 1'b1;
        @(negedge clk);
      end
      ar_valid[t] = 1'b0;
      r_now = 1'b0;
      while (!r_now) begin
        #2;
        r_now = r_valid[t] === 1'b1 && !frozen[t];
        if (r_now) begin
          data = r_data[t];
          resp = r_resp[t];
          if (r_id[t] !== t[7:0] || r_last[t] !== 1'b1) begin
            $display("ERROR [cycle %0d] tile %0d R id %h last %b", cycle, t, r_id[t], r_last[t]);
            errors = errors + 1;
          end
        end
        @(negedge clk);
      end
      $display("[cycle %0d] tile %0d read %03h = %016h, resp %b after %0d cycles", cycle, t,
               offset, data, resp, cycle - start);
    end
  endtask

  task automatic write_ok(input integer t, input logic [11:0] offset, input logic [63:0] data);
    logic [1:0] resp;
    begin
      axi_write(t, offset, data, resp);
      if (resp !== RespOkay) begin
        $display("ERROR [cycle %0d] tile %0d write %03h answered %b", cycle, t, offset, resp);
        errors = errors + 1;
      end
    end
  endtask

  task automatic read_expect(input integer t, input logic [11:0] offset,
                             input logic [63:0] expected, input [8*40-1:0] what);
    logic [63:0] data;
    logic [ 1:0] resp;
    begin
      axi_read(t, offset, data, resp);
      if (resp !== RespOkay || data !== expected) begin
        $display("ERROR [cycle %0d] tile %0d %0s: read %016h resp %b, expected %016h OKAY", cycle,
                 t, what, data, resp, expected);
        errors = errors + 1;
      end
    end
  endtask

  // APB task, one transfer

  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic slverr);
    logic done;
    begin
      @(negedge clk);
      apb_req.paddr = addr;
      apb_req.pwrite = write;
      apb_req.pwdata = wdata;
      apb_req.pstrb = write ? 4'hF : 4'h0;
      apb_req.psel = 1'b1;
      apb_req.penable = 1'b0;
      @(negedge clk);
      apb_req.penable = 1'b1;
      done = 1'b0;
      while (!done) begin
        #2;
        done = apb_rsp.pready === 1'b1;
        if (done) begin
          rdata  = apb_rsp.prdata;
          slverr = apb_rsp.pslverr;
        end
        @(negedge clk);
      end
      apb_req.psel = 1'b0;
      apb_req.penable = 1'b0;
    end
  endtask

  task automatic apb_expect(input logic [11:0] addr, input logic [31:0] expected,
                            input [8*40-1:0] what);
    logic [31:0] data;
    logic slverr;
    begin
      apb_access(1'b0, addr, 32'h0, data, slverr);
      $display("[cycle %0d] APB read %03h = %08h, pslverr %b", cycle, addr, data, slverr);
      if (slverr !== 1'b0 || data !== expected) begin
        $display("ERROR [cycle %0d] %0s: APB %03h read %08h pslverr %b, expected %08h", cycle,
                 what, addr, data, slverr, expected);
        errors = errors + 1;
      end
    end
  endtask

  // expected values from the specification

  function automatic logic [11:0] window(input integer w, input logic [11:0] offset);
    window = w[3:0] * 12'h080 + offset;
  endfunction

  function automatic logic [63:0] status(input logic [3:0] code, input logic hold);
    status = {58'h0, hold, 1'b0, code};
  endfunction

  function automatic logic [63:0] amo_cmd(input logic [16:0] addr, input logic [3:0] op,
                                          input logic size64);
    amo_cmd = {23'h0, size64, 4'h0, op, 15'h0, addr};
  endfunction

  function automatic logic [63:0] amo_wake_cmd(input logic [16:0] addr, input logic [3:0] op,
                                               input logic size64, input logic [1:0] wake);
    amo_wake_cmd = amo_cmd(addr, op, size64) | {18'h0, wake, 44'h0};
  endfunction

  function automatic logic [63:0] wait_cmd(input logic [16:0] addr, input logic size64);
    wait_cmd = {23'h0, size64, 23'h0, addr};
  endfunction

  function automatic logic [63:0] range_cmd(input logic [39:0] base, input logic [4:0] domain);
    range_cmd = {11'h0, domain, 8'h0, base};
  endfunction

  // old and new word of an AMO on a 64-bit sync word, for the opcodes used here
  function automatic logic [63:0] amo_word(input logic [63:0] word, input logic [16:0] addr,
                                           input logic [3:0] op, input logic size64,
                                           input logic [63:0] arg0);
    logic [63:0] old;
    logic [63:0] value;
    begin
      old = size64 ? word : addr[2] ? {32'h0, word[63:32]} : {32'h0, word[31:0]};
      case (op)
        AmoAdd:  value = size64 ? old + arg0 : {32'h0, old[31:0] + arg0[31:0]};
        default: value = old;
      endcase
      amo_word = size64 ? value : addr[2] ? {value[31:0], word[31:0]} : {word[63:32], value[31:0]};
    end
  endfunction

  function automatic logic [63:0] amo_old(input logic [63:0] word, input logic [16:0] addr,
                                          input logic size64);
    amo_old = size64 ? word : addr[2] ? {32'h0, word[63:32]} : {32'h0, word[31:0]};
  endfunction

  // test

  logic [63:0] sync_word;
  logic [63:0] status_b;
  logic [1:0] resp_b;
  logic [63:0] status_a;
  logic [1:0] resp_a;
  integer stops_before;
  logic [31:0] init_status;
  logic slverr;
  integer unknown;
  integer t;

  task automatic amo_step(input integer tile, input integer w, input logic [3:0] op,
                          input logic [16:0] addr, input logic size64, input logic [63:0] arg0);
    amo_wake_step(tile, w, op, addr, size64, arg0, WakeNone);
  endtask

  task automatic amo_wake_step(input integer tile, input integer w, input logic [3:0] op,
                               input logic [16:0] addr, input logic size64,
                               input logic [63:0] arg0, input logic [1:0] wake);
    logic [63:0] expected_result;
    begin
      expected_result = amo_old(sync_word, addr, size64);
      write_ok(tile, window(w, WinArg0), arg0);
      write_ok(tile, window(w, WinAmo), amo_wake_cmd(addr, op, size64, wake));
      read_expect(tile, window(w, WinWait), status(StOk, 1'b0), "AMO status");
      read_expect(tile, window(w, WinResult), expected_result, "AMO old value");
      sync_word = amo_word(sync_word, addr, op, size64, arg0);
    end
  endtask

  initial begin
    errors = 0;
    unknown_total = 0;
    reset_done = 1'b0;
    sync_word = 64'h0;

    // inputs idle, rst_ni low from time zero; everything in the netlist starts X
    rst_n = 1'b0;
    tile_rst_n = {NumTiles{1'b1}};
    wait_ack = '0;
    frozen = '0;
    for (t = 0; t < NumTiles; t = t + 1) begin
      aw[t] = '0;
      aw_valid[t] = 1'b0;
      wbeat[t] = '0;
      w_valid[t] = 1'b0;
      ar[t] = '0;
      ar_valid[t] = 1'b0;
    end
    apb_req = '0;

    repeat (ResetCycles) @(negedge clk);
    #2;
    check_controls(0, unknown);
    errors = errors + unknown;
    check_low_in_reset();
    $display("[cycle %0d] releasing rst_ni after %0d cycles", cycle, ResetCycles);

    @(negedge clk);
    rst_n = 1'b1;
    reset_done = 1'b1;

    // the port answers once the synchronized reset has ended
    apb_expect(CsrId, 32'h434D4753, "ID");
    apb_expect(CsrBuild, 32'h00024410, "BUILD");
    init_status = 32'h0;
    while (init_status !== 32'h3) begin
      apb_access(1'b0, CsrInitStatus, 32'h0, init_status, slverr);
      if (slverr !== 1'b0 || (init_status & ~32'h3) !== 32'h0) begin
        $display("ERROR [cycle %0d] INIT_STATUS read %08h pslverr %b", cycle, init_status, slverr);
        errors = errors + 1;
        init_status = 32'h3;
      end
    end
    $display("[cycle %0d] INIT_STATUS %08h", cycle, init_status);
    read_expect(TileB, PageTileInfo, {40'h0, 4'd7, 4'd15, 8'(NumTiles), 2'b00, 6'(TileB)},
                "TILE_INFO");
    read_expect(TileA, window(0, WinStatus), status(StIdle, 1'b0), "STATUS after reset");

    // uncontended acquire by tile A
    phase_begin();
    write_ok(TileA, window(0, WinLockAcq), {24'h0, LockAddr});
    read_expect(TileA, window(0, WinWait), status(StOk, 1'b1), "A grant");

    // tile B queues behind A and blocks on WAIT until A releases
    write_ok(TileB, window(0, WinLockAcq), {24'h0, LockAddr});
    phase_end("acquire");
    phase_begin();
    stops_before = gate_stops[TileB];
    fork
      axi_read(TileB, window(0, WinWait), status_b, resp_b);
      begin
        wait (frozen[TileB] === 1'b1);
        $display("[cycle %0d] tile %0d clock stopped on its WAIT read", cycle, TileB);
        repeat (20) @(negedge clk);
        if (frozen[TileB] !== 1'b1) begin
          $display("ERROR [cycle %0d] tile %0d restarted while the lock is held", cycle, TileB);
          errors = errors + 1;
        end
        axi_write(TileA, window(0, WinLockRel), 64'h0, resp_a);
      end
    join
    if (gate_stops[TileB] == stops_before) begin
      $display("ERROR [cycle %0d] tile %0d was never gated", cycle, TileB);
      errors = errors + 1;
    end
    if (resp_a !== RespOkay) begin
      $display("ERROR [cycle %0d] LOCK_REL answered %b", cycle, resp_a);
      errors = errors + 1;
    end
    if (resp_b !== RespOkay || status_b !== status(StOk, 1'b1)) begin
      $display("ERROR [cycle %0d] B handoff WAIT read %016h resp %b, expected %016h", cycle,
               status_b, resp_b, status(StOk, 1'b1));
      errors = errors + 1;
    end
    read_expect(TileA, window(0, WinStatus), status(StOk, 1'b0), "A status after release");
    write_ok(TileB, window(0, WinLockRel), 64'h0);
    read_expect(TileB, window(0, WinStatus), status(StOk, 1'b0), "B status after release");
    phase_end("handoff");

    // far atomics on one sync word, zero after reset
    phase_begin();
    amo_step(TileA, 1, AmoAdd, SyncAddr, 1'b1, 64'h0000_0001_2345_6789);
    amo_step(TileB, 1, AmoAdd, SyncAddr + 17'd4, 1'b0, 64'h0000_0000_FFFF_FFFF);
    amo_step(TileA, 2, AmoLoad, SyncAddr, 1'b1, 64'h0);
    phase_end("AMOs");

    // barrier of two members
    phase_begin();
    write_ok(TileA, window(3, WinBarrier), {41'h0, 7'd2, 7'h0, BarrierId});
    fork
      axi_read(TileA, window(3, WinWait), status_a, resp_a);
      begin
        repeat (30) @(negedge clk);
        write_ok(TileB, window(3, WinBarrier), {41'h0, 7'd2, 7'h0, BarrierId});
        axi_read(TileB, window(3, WinWait), status_b, resp_b);
      end
    join
    if (resp_a !== RespOkay || status_a !== status(StOk, 1'b0)) begin
      $display("ERROR [cycle %0d] A barrier WAIT read %016h resp %b", cycle, status_a, resp_a);
      errors = errors + 1;
    end
    if (resp_b !== RespOkay || status_b !== status(StOk, 1'b0)) begin
      $display("ERROR [cycle %0d] B barrier WAIT read %016h resp %b", cycle, status_b, resp_b);
      errors = errors + 1;
    end
    phase_end("barrier");

    // slice counters: two ACQs at the lock's home, three AMOs and one barrier episode
    apb_expect(CsrSliceBase + LockSlice * 12'h40 + CntAcq, 32'd2, "ACQ counter");
    apb_expect(CsrSliceBase + SyncSlice * 12'h40 + CntAmo, 32'd3, "AMO counter");
    apb_expect(CsrSliceBase + BarrierSlice * 12'h40 + CntBarrier, 32'd1, "BARRIER counter");

    // Messages of TileB's agent, of the slice and of TileA through TileB's router.
    // The grant reaches TileB from TileA, because the home never grants on a
    // release. TileA's release sends REL only if it crossed the FWD naming TileB.
    repeat (4) @(negedge clk);
    count_expect(agent_sent[MsgAcq], 1, 1, "ACQ sent by tile B");
    count_expect(agent_sent[MsgStat], 1, 1, "STAT sent by tile B");
    count_expect(agent_sent[MsgRel], 1, 1, "REL sent by tile B");
    count_expect(agent_sent[MsgAmo], 1, 1, "AMO sent by tile B");
    count_expect(agent_sent[MsgBarrier], 1, 1, "BARRIER sent by tile B");
    count_expect(agent_taken[MsgGrant], 1, 1, "GRANT taken by tile B");
    count_expect(handoffs_from_a, 1, 1, "GRANT handed off from tile A to tile B");
    count_expect(agent_taken[MsgRelDone], 1, 1, "REL_DONE taken by tile B");
    count_expect(agent_taken[MsgAmoRsp], 1, 1, "AMO_RSP taken by tile B");
    count_expect(agent_taken[MsgBarrierRsp], 1, 1, "BARRIER_RSP taken by tile B");
    count_expect(slice_taken[MsgAcq], 2, 2, "ACQ taken by the slice");
    count_expect(slice_taken[MsgStat], 1, 1, "STAT taken by the slice");
    count_expect(slice_taken[MsgRel], 1, 2, "REL taken by the slice");
    count_expect(slice_taken[MsgAmo], 3, 3, "AMO taken by the slice");
    count_expect(slice_taken[MsgBarrier], 2, 2, "BARRIER taken by the slice");
    count_expect(crossed_from_a[MsgAcq], 1, 1, "ACQ of tile A through tile B's router");
    count_expect(crossed_from_a[MsgAmo], 2, 2, "AMO of tile A through tile B's router");
    count_expect(crossed_from_a[MsgBarrier], 1, 1, "BARRIER of tile A through tile B's router");

    // two-item range group of tile B, with tile A's overlapping group blocked behind it
    phase_begin();
    stops_before = gate_stops[TileA];
    write_ok(TileB, window(4, WinArg0), RangeSizeB);
    write_ok(TileB, window(4, WinRangeAdd), range_cmd(RangeBaseFirst, RangeDomain));
    write_ok(TileB, window(4, WinRangeAdd), range_cmd(RangeBaseSecond, RangeDomain));
    read_expect(TileB, window(4, WinStatus), status(StIdle, 1'b0), "B collecting");
    write_ok(TileB, window(4, WinRangeBegin), 64'h0);
    read_expect(TileB, window(4, WinWait), status(StOk, 1'b1), "B range grant");

    write_ok(TileA, window(4, WinArg0), RangeSizeA);
    write_ok(TileA, window(4, WinRangeAdd), range_cmd(RangeBaseA, RangeDomain));
    write_ok(TileA, window(4, WinRangeBegin), 64'h0);
    repeat (40) @(negedge clk);
    read_expect(TileA, window(4, WinStatus), status(StPending, 1'b0), "A range blocked");
    fork
      axi_read(TileA, window(4, WinWait), status_a, resp_a);
      begin
        wait (frozen[TileA] === 1'b1);
        $display("[cycle %0d] tile %0d clock stopped on its WAIT read", cycle, TileA);
        repeat (20) @(negedge clk);
        if (frozen[TileA] !== 1'b1) begin
          $display("ERROR [cycle %0d] tile %0d restarted while tile %0d holds the range", cycle,
                   TileA, TileB);
          errors = errors + 1;
        end
        axi_write(TileB, window(4, WinRangeEnd), 64'h0, resp_b);
      end
    join
    if (gate_stops[TileA] == stops_before) begin
      $display("ERROR [cycle %0d] tile %0d was never gated", cycle, TileA);
      errors = errors + 1;
    end
    if (resp_b !== RespOkay) begin
      $display("ERROR [cycle %0d] B RANGE_END answered %b", cycle, resp_b);
      errors = errors + 1;
    end
    if (resp_a !== RespOkay || status_a !== status(StOk, 1'b1)) begin
      $display("ERROR [cycle %0d] A range WAIT read %016h resp %b, expected %016h", cycle,
               status_a, resp_a, status(StOk, 1'b1));
      errors = errors + 1;
    end
    read_expect(TileB, window(4, WinStatus), status(StOk, 1'b0), "B status after RANGE_END");
    write_ok(TileA, window(4, WinRangeEnd), 64'h0);
    read_expect(TileA, window(4, WinStatus), status(StOk, 1'b0), "A status after RANGE_END");

    // RANGE_END has no answer, so its flit is given time to reach the home
    repeat (40) @(negedge clk);
    phase_end("range group");
    want_nothing();
    want_sent[MsgRangeItem] = 2;
    want_sent[MsgRangeBegin] = 1;
    want_sent[MsgRangeEnd] = 1;
    want_taken[MsgRangeRsp] = 1;
    want_slice_taken[MsgRangeItem] = 3;
    want_slice_taken[MsgRangeBegin] = 2;
    want_slice_taken[MsgRangeEnd] = 2;
    want_slice_sent[MsgRangeRsp] = 2;
    want_crossed[MsgRangeItem] = 1;
    want_crossed[MsgRangeBegin] = 1;
    want_crossed[MsgRangeEnd] = 1;
    phase_check("range group");

    // tile B waits on the sync word at its current value, and tile A's AMO wakes it
    phase_begin();
    stops_before = gate_stops[TileB];
    write_ok(TileB, window(5, WinArg0), sync_word);
    write_ok(TileB, window(5, WinWaitAddr), wait_cmd(SyncAddr, 1'b1));
    repeat (40) @(negedge clk);
    read_expect(TileB, window(5, WinStatus), status(StPending, 1'b0), "B waiter recorded");
    fork
      axi_read(TileB, window(5, WinWait), status_b, resp_b);
      begin
        wait (frozen[TileB] === 1'b1);
        $display("[cycle %0d] tile %0d clock stopped on its WAIT read", cycle, TileB);
        repeat (20) @(negedge clk);
        if (frozen[TileB] !== 1'b1) begin
          $display("ERROR [cycle %0d] tile %0d restarted before the sync word changed", cycle,
                   TileB);
          errors = errors + 1;
        end
        amo_wake_step(TileA, 5, AmoAdd, SyncAddr, 1'b1, 64'h0000_0010_0000_0003, WakeOne);
      end
    join
    if (gate_stops[TileB] == stops_before) begin
      $display("ERROR [cycle %0d] tile %0d was never gated", cycle, TileB);
      errors = errors + 1;
    end
    if (resp_b !== RespOkay || status_b !== status(StOk, 1'b0)) begin
      $display("ERROR [cycle %0d] B wait WAIT read %016h resp %b, expected %016h", cycle,
               status_b, resp_b, status(StOk, 1'b0));
      errors = errors + 1;
    end
    repeat (4) @(negedge clk);
    phase_end("wait on address");
    want_nothing();
    want_sent[MsgWait] = 1;
    want_taken[MsgWaitRsp] = 1;
    want_slice_taken[MsgWait] = 1;
    want_slice_taken[MsgAmo] = 1;
    want_slice_sent[MsgAmoRsp] = 1;
    want_slice_sent[MsgWaitRsp] = 1;
    want_crossed[MsgAmo] = 1;
    phase_check("wait on address");
    count_expect(wake_ones_to_b, 1, 1, "WAIT_RSP with wake_one taken by tile B");

    // slice counters: one blocked range group, one WAIT and a fourth AMO
    apb_expect(CsrSliceBase + RangeSlice * 12'h40 + CntRangeBlocked, 32'd1,
               "RANGE_BLOCKED counter");
    apb_expect(CsrSliceBase + SyncSlice * 12'h40 + CntWait, 32'd1, "WAIT counter");
    apb_expect(CsrSliceBase + SyncSlice * 12'h40 + CntAmo, 32'd4, "AMO counter after the wake");

    $display("tile %0d gated %0d times, wake rose %0d times; %0d unknown control outputs seen",
             TileB, gate_stops[TileB], wake_rises[TileB], unknown_total);
    if (errors != 0) begin
      $display("FAIL: %0d errors after %0d cycles", errors, cycle);
      $fatal(1);
    end
    $display("PASS after %0d cycles", cycle);
    $finish;
  end

endmodule
