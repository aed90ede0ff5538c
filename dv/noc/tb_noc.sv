module tb_noc;
  import cmg_pkg::*;
  import cmg_noc_tb_pkg::*;

  parameter bit Large = 1'b0;

  localparam cmg_cfg_t Cfg = Large ? CmgCfgLarge : CmgCfgSmall;
  localparam int unsigned MeshX = Cfg.mesh_x;
  localparam int unsigned MeshY = Cfg.mesh_y;
  localparam int unsigned NumNodes = MeshX * MeshY;
  localparam int unsigned NumSlices = Cfg.num_slices;

  // stated arbitration wait bound per output (local, north, east, south, west)
  localparam int WaitBound[NumPorts] = '{14, 13, 11, 13, 11};

  localparam int unsigned WatchdogCycles = 400000;

  logic        clk;
  logic        rst_n;
  logic        mesh_idle;
  logic        src_valid       [NumSources][NumNodes];
  logic        src_ready       [NumSources][NumNodes];
  cmg_flit_t   src_flit        [NumSources][NumNodes];
  logic        sink_valid      [  NumSinks][NumNodes];
  logic        sink_ready      [  NumSinks][NumNodes];
  cmg_flit_t   sink_flit       [  NumSinks][NumNodes];
  cmg_link_t   router_in       [  NumNodes][NumPorts];
  cmg_link_t   router_out      [  NumNodes][NumPorts];
  cmg_credit_t router_credit_in[  NumNodes][NumPorts];

  tb_noc_mesh #(
      .Cfg(Cfg)
  ) u_mesh (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .src_valid_i       (src_valid),
      .src_ready_o       (src_ready),
      .src_flit_i        (src_flit),
      .sink_valid_o      (sink_valid),
      .sink_ready_i      (sink_ready),
      .sink_flit_o       (sink_flit),
      .router_in_o       (router_in),
      .router_out_o      (router_out),
      .router_credit_in_o(router_credit_in),
      .idle_o            (mesh_idle)
  );

  // clock and cycle count
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // reference helpers

  function automatic int node_x(int node);
    return node % MeshX;
  endfunction

  function automatic int node_y(int node);
    return node / MeshX;
  endfunction

  function automatic int hops(int from, int to);
    int dx;
    int dy;
    dx = node_x(from) - node_x(to);
    dy = node_y(from) - node_y(to);
    return (dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy);
  endfunction

  function automatic int xy_port(int node, cmg_node_t dst);
    if (int'(dst.x) > node_x(node)) return PortEast;
    if (int'(dst.x) < node_x(node)) return PortWest;
    if (int'(dst.y) > node_y(node)) return PortSouth;
    if (int'(dst.y) < node_y(node)) return PortNorth;
    return PortLocal;
  endfunction

  int slice_at[NumSlices];
  bit is_slice[ NumNodes];

  initial begin
    for (int node = 0; node < NumNodes; node++) begin
      is_slice[node] = 1'b0;
    end
    for (int slice = 0; slice < NumSlices; slice++) begin
      slice_at[slice] = int'(Cfg.slice_node[slice].y) * MeshX + int'(Cfg.slice_node[slice].x);
      is_slice[slice_at[slice]] = 1'b1;
    end
  end

  function automatic cmg_class_e source_class(int kind);
    case (kind)
      SrcAgentReq: return ClassReq;
      SrcSliceFwd: return ClassFwd;
      default: return ClassRsp;
    endcase
  endfunction

  // endpoint id: agent 2n, slice 2n+1
  function automatic int endpoint(int node, bit slice);
    return 2 * node + int'(slice);
  endfunction

  function automatic int flow_key(cmg_class_e vc, int src_endpoint, int dst_endpoint);
    return (int'(vc) * 256 + src_endpoint) * 256 + dst_endpoint;
  endfunction

  function automatic int source_key(int kind, int src, int dst);
    return flow_key(source_class(kind), endpoint(src, kind >= SrcSliceFwd),
                    endpoint(dst, kind == SrcAgentReq));
  endfunction

  function automatic cmg_flit_t make_flit(int kind, int src, int dst);
    cmg_flit_t flit;
    for (int word = 0; word < (ReqPayloadW + 31) / 32; word++) begin
      flit.payload[word*32+:32] = $urandom;
    end
    flit.hdr.dst.x = CoordW'(node_x(dst));
    flit.hdr.dst.y = CoordW'(node_y(dst));
    flit.hdr.src = TileIdW'(src);
    flit.hdr.tag = TagW'($urandom);
    flit.hdr.tag[TagW-1] = (kind == SrcSliceFwd || kind == SrcSliceRsp);
    case (source_class(
        kind
    ))
      ClassReq: begin
        flit.hdr.mtype = cmg_msg_e'($urandom_range(int'(MsgPurge), int'(MsgAcq)));
      end
      ClassFwd: begin
        flit.hdr.mtype = MsgFwd;
        flit.payload[ReqPayloadW-1:FwdPayloadW] = '0;
      end
      default: begin
        flit.hdr.mtype = cmg_msg_e'($urandom_range(int'(MsgErrRsp), int'(MsgGrant)));
        flit.payload[ReqPayloadW-1:RspPayloadW] = '0;
      end
    endcase
    return flit;
  endfunction

  // endpoint models

  cmg_flit_t   send_q           [NumSources] [NumNodes] [$];
  cmg_flit_t   expect_q         [int]        [       $];
  int unsigned expect_cycle     [int]        [       $];
  int          inject_rate;
  int          slice_ready_rate;
  int unsigned sent;
  int unsigned received;
  int unsigned sent_class       [NumClasses];
  int unsigned received_class   [NumClasses];
  int unsigned errors;
  int unsigned last_latency;
  int unsigned latency_sum;
  int unsigned latency_max;
  int unsigned inject_log       [         $];
  int unsigned eject_log        [         $];
  int          log_kind;
  int          log_node;
  bit          record_latency;
  int unsigned latency_of       [int];

  task automatic fail(string reason);
    errors++;
    $display("TEST FAILED: %s", reason);
    $fatal(1, "TEST FAILED: %s", reason);
  endtask

  // sources: hold the head until taken, random gaps between flits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int kind = 0; kind < NumSources; kind++) begin
        for (int node = 0; node < NumNodes; node++) begin
          src_valid[kind][node] <= 1'b0;
          src_flit[kind][node]  <= '0;
        end
      end
    end else begin
      for (int kind = 0; kind < NumSources; kind++) begin
        for (int node = 0; node < NumNodes; node++) begin
          bit take;
          take = src_valid[kind][node] && src_ready[kind][node];
          if (take) begin
            cmg_flit_t flit;
            int key;
            flit = send_q[kind][node].pop_front();
            if (flit != src_flit[kind][node]) begin
              fail("source model out of step");
            end
            key = source_key(kind, node, int'(flit.hdr.dst.y) * MeshX + int'(flit.hdr.dst.x));
            expect_q[key].push_back(flit);
            expect_cycle[key].push_back(cycle);
            sent++;
            sent_class[source_class(kind)]++;
            if (kind == log_kind && node == log_node) begin
              inject_log.push_back(cycle);
            end
          end
          if (!src_valid[kind][node] || take) begin
            if (send_q[kind][node].size() != 0 && $urandom_range(99) < inject_rate) begin
              src_valid[kind][node] <= 1'b1;
              src_flit[kind][node]  <= send_q[kind][node][0];
            end else begin
              src_valid[kind][node] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // sinks: agents always ready, slices with random backpressure
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int kind = 0; kind < NumSinks; kind++) begin
        for (int node = 0; node < NumNodes; node++) begin
          sink_ready[kind][node] <= (kind != SinkSliceReq);
        end
      end
    end else begin
      for (int node = 0; node < NumNodes; node++) begin
        sink_ready[SinkSliceReq][node] <= is_slice[node] && ($urandom_range(99) < slice_ready_rate);
      end
      for (int kind = 0; kind < NumSinks; kind++) begin
        for (int node = 0; node < NumNodes; node++) begin
          if (sink_valid[kind][node] && sink_ready[kind][node]) begin
            cmg_flit_t flit;
            cmg_flit_t expected;
            cmg_class_e vc;
            int src_node;
            int key;
            flit = sink_flit[kind][node];
            vc = (kind == SinkSliceReq) ? ClassReq : (kind == SinkAgentFwd) ? ClassFwd : ClassRsp;
            src_node = int'(flit.hdr.src);
            key = flow_key(vc, endpoint(src_node, flit.hdr.tag[TagW-1]),
                           endpoint(node, kind == SinkSliceReq));
            if (int'(flit.hdr.dst.y) * MeshX + int'(flit.hdr.dst.x) != node) begin
              fail($sformatf(
                   "flit for node %0d ejected at node %0d",
                   int'(flit.hdr.dst.y) * MeshX + int'(flit.hdr.dst.x),
                   node
                   ));
            end
            if (!expect_q.exists(key) || expect_q[key].size() == 0) begin
              fail($sformatf("unexpected or duplicate flit at node %0d class %0d", node, vc));
            end
            expected = expect_q[key].pop_front();
            if (flit != expected) begin
              fail($sformatf(
                   "flit corrupted or out of order at node %0d class %0d: %h expected %h",
                   node,
                   vc,
                   flit,
                   expected
                   ));
            end
            last_latency = cycle - expect_cycle[key].pop_front();
            latency_sum += last_latency;
            if (last_latency > latency_max) begin
              latency_max = last_latency;
            end
            if (record_latency) begin
              if (latency_of.exists(key)) begin
                fail($sformatf("second flit of flow %0h in one latency run", key));
              end
              latency_of[key] = last_latency;
            end
            received++;
            received_class[vc]++;
            if (node == log_node && kind == log_kind) begin
              eject_log.push_back(cycle);
            end
          end
        end
      end
    end
  end

  // arbitration wait monitor, an independent model of every input buffer and credit count

  cmg_flit_t model_q     [NumNodes] [NumPorts][NumClasses] [$];
  int        model_credit[NumNodes] [NumPorts][NumClasses];
  bit        credit_prev [NumNodes] [NumPorts][NumClasses];
  bit        eligible    [NumNodes] [NumPorts][NumClasses];
  int        head_port   [NumNodes] [NumPorts][NumClasses];
  int        wait_count  [NumNodes] [NumPorts][NumClasses];
  int        worst_wait  [NumPorts];
  bit        monitor_on;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int node = 0; node < NumNodes; node++) begin
        for (int port = 0; port < NumPorts; port++) begin
          for (int vc = 0; vc < NumClasses; vc++) begin
            model_q[node][port][vc].delete();
            model_credit[node][port][vc] = int'(Cfg.vc_depth);
            credit_prev[node][port][vc]  = 1'b0;
            eligible[node][port][vc]     = 1'b0;
            wait_count[node][port][vc]   = 0;
          end
        end
      end
    end else if (monitor_on) begin
      for (int node = 0; node < NumNodes; node++) begin
        // grants of the previous cycle, now in the output registers
        for (int out = 0; out < NumPorts; out++) begin
          if (router_out[node][out].valid) begin
            int vc;
            int from;
            vc   = int'(router_out[node][out].vc);
            from = -1;
            for (int port = 0; port < NumPorts; port++) begin
              if (model_q[node][port][vc].size() != 0
                  && model_q[node][port][vc][0] == router_out[node][out].flit) begin
                from = port;
              end
            end
            if (from < 0) begin
              fail($sformatf(
                   "node %0d output %0d sent a flit that is not at the head of its class", node, out
                   ));
            end
            if (head_port[node][from][vc] != out) begin
              fail($sformatf(
                   "node %0d sent a flit out of port %0d, XY routing gives %0d",
                   node,
                   out,
                   head_port[node][from][vc]
                   ));
            end
            if (!eligible[node][from][vc]) begin
              fail($sformatf("node %0d output %0d sent without a credit", node, out));
            end
            for (int port = 0; port < NumPorts; port++) begin
              for (int other = 0; other < NumClasses; other++) begin
                if (eligible[node][port][other] && head_port[node][port][other] == out
                    && !(port == from && other == vc)) begin
                  wait_count[node][port][other]++;
                end
              end
            end
            if (wait_count[node][from][vc] > worst_wait[out]) begin
              worst_wait[out] = wait_count[node][from][vc];
            end
            wait_count[node][from][vc] = 0;
            void'(model_q[node][from][vc].pop_front());
            model_credit[node][out][vc]--;
          end
        end

        // credits returned in the previous cycle
        for (int out = 0; out < NumPorts; out++) begin
          for (int vc = 0; vc < NumClasses; vc++) begin
            model_credit[node][out][vc] += int'(credit_prev[node][out][vc]);
            credit_prev[node][out][vc] = router_credit_in[node][out][vc];
          end
        end

        // heads with a credit in this cycle
        for (int port = 0; port < NumPorts; port++) begin
          for (int vc = 0; vc < NumClasses; vc++) begin
            bit now;
            now = 1'b0;
            if (model_q[node][port][vc].size() != 0) begin
              head_port[node][port][vc] = xy_port(node, model_q[node][port][vc][0].hdr.dst);
              now = model_credit[node][head_port[node][port][vc]][vc] > 0;
            end
            if (!now) begin
              if (wait_count[node][port][vc] > worst_wait[head_port[node][port][vc]]) begin
                worst_wait[head_port[node][port][vc]] = wait_count[node][port][vc];
              end
              wait_count[node][port][vc] = 0;
            end
            eligible[node][port][vc] = now;
          end
        end

        // flits written into the input buffers at this edge
        for (int port = 0; port < NumPorts; port++) begin
          if (router_in[node][port].valid) begin
            model_q[node][port][int'(router_in[node][port].vc)].push_back(
                router_in[node][port].flit);
          end
        end
      end
    end
  end

  // test sequences

  task automatic reset_mesh();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
  endtask

  task automatic queue_flit(int kind, int src, int dst);
    send_q[kind][src].push_back(make_flit(kind, src, dst));
  endtask

  task automatic drain(int limit);
    int idle;
    idle = 0;
    while (received != sent || pending_sources() != 0) begin
      @(posedge clk);
      idle++;
      if (idle > limit) begin
        fail($sformatf("network did not drain: %0d sent, %0d received", sent, received));
      end
    end
  endtask

  function automatic int pending_sources();
    int count;
    count = 0;
    for (int kind = 0; kind < NumSources; kind++) begin
      for (int node = 0; node < NumNodes; node++) begin
        count += send_q[kind][node].size();
      end
    end
    return count;
  endfunction

  task automatic check_all_delivered();
    foreach (expect_q[key]) begin
      if (expect_q[key].size() != 0) begin
        fail($sformatf("%0d flits of flow %0h never arrived", expect_q[key].size(), key));
      end
    end
  endtask

  function automatic int random_agent();
    return $urandom_range(NumNodes - 1);
  endfunction

  function automatic int random_slice();
    return slice_at[$urandom_range(NumSlices-1)];
  endfunction

  // one round of flits from every source
  task automatic queue_round(int slice_pairs);
    for (int node = 0; node < NumNodes; node++) begin
      queue_flit(SrcAgentReq, node, random_slice());
      queue_flit(SrcAgentRsp, node, random_agent());
    end
    for (int slice = 0; slice < NumSlices; slice++) begin
      repeat (slice_pairs) begin
        queue_flit(SrcSliceFwd, slice_at[slice], random_agent());
        queue_flit(SrcSliceRsp, slice_at[slice], random_agent());
      end
    end
  endtask

  // random traffic of all classes, backpressure on request ejection
  task automatic test_random(int flits_per_source);
    inject_rate = 40;
    slice_ready_rate = 50;
    repeat (flits_per_source) begin
      queue_round(2);
    end
    drain(200000);
    check_all_delivered();
    $display("random: %0d flits delivered, mean latency %0d.%02d, worst %0d cycles", received,
             latency_sum / received, (latency_sum * 100 / received) % 100, latency_max);
  endtask

  // zero-load latency, in rounds of flits whose XY paths share no router port or link
  localparam int unsigned NumResources = NumNodes * NumPorts * 2;
  localparam int unsigned MaxHops = MeshX + MeshY - 2;
  localparam int unsigned RoundLimit = 100;
  localparam int unsigned IdleLimit = 20;

  typedef struct packed {
    int kind;
    int src;
    int dst;
  } pair_t;

  typedef int resource_q_t[$];

  int lat_min  [int];
  int lat_max  [int];
  int lat_count[int];
  int measured;

  function automatic pair_t make_pair(int kind, int src, int dst);
    pair_t pair;
    pair.kind = kind;
    pair.src  = src;
    pair.dst  = dst;
    return pair;
  endfunction

  // an input or output port of a router; a link is named by both of its ends
  function automatic int resource(int node, int port, bit is_output);
    return (node * NumPorts + port) * 2 + int'(is_output);
  endfunction

  function automatic string resource_name(int index);
    return $sformatf(
        "%s port %0d of node %0d",
        index % 2 != 0 ? "output" : "input",
        (index / 2) % NumPorts,
        index / (2 * NumPorts)
    );
  endfunction

  function automatic int neighbour(int node, int port);
    case (port)
      PortNorth: return node - MeshX;
      PortEast:  return node + 1;
      PortSouth: return node + MeshX;
      default:   return node - 1;
    endcase
  endfunction

  function automatic int facing_port(int port);
    return (port + 1) % 4 + 1;
  endfunction

  // every port the flit uses under XY routing, from injection to ejection
  function automatic resource_q_t xy_path(int src, int dst);
    resource_q_t path;
    cmg_node_t target;
    int node;
    int out;
    target   = '0;
    target.x = CoordW'(node_x(dst));
    target.y = CoordW'(node_y(dst));
    node     = src;
    path.push_back(resource(node, PortLocal, 1'b0));
    out = xy_port(node, target);
    while (out != PortLocal && path.size() <= 2 * MaxHops) begin
      path.push_back(resource(node, out, 1'b1));
      node = neighbour(node, out);
      path.push_back(resource(node, facing_port(out), 1'b0));
      out = xy_port(node, target);
    end
    path.push_back(resource(node, PortLocal, 1'b1));
    return path;
  endfunction

  // every port of a round has one owner, counted afresh apart from the pack
  task automatic check_round(pair_t round[$]);
    int owner[int];
    foreach (round[index]) begin
      resource_q_t path;
      path = xy_path(round[index].src, round[index].dst);
      if (path.size() != 2 * (hops(round[index].src, round[index].dst) + 1)) begin
        fail($sformatf(
             "XY path from node %0d to %0d has %0d ports",
             round[index].src,
             round[index].dst,
             path.size()
             ));
      end
      foreach (path[step]) begin
        if (owner.exists(path[step])) begin
          fail($sformatf(
               "flits %0d to %0d and %0d to %0d of one round share the %s",
               round[owner[path[step]]].src,
               round[owner[path[step]]].dst,
               round[index].src,
               round[index].dst,
               resource_name(
                   path[step]
               )
               ));
        end
        owner[path[step]] = index;
      end
    end
  endtask

  task automatic check_latency(pair_t pair);
    int key;
    int h;
    int expected;
    int unsigned latency;
    key = source_key(pair.kind, pair.src, pair.dst);
    if (!latency_of.exists(key)) begin
      fail($sformatf(
           "no latency measured from node %0d to %0d, source %0d", pair.src, pair.dst, pair.kind));
    end
    latency = latency_of[key];
    latency_of.delete(key);
    h = hops(pair.src, pair.dst);
    expected = 2 * (h + 1);
    if (!lat_count.exists(h)) begin
      lat_min[h]   = latency;
      lat_max[h]   = latency;
      lat_count[h] = 0;
    end
    if (latency < lat_min[h]) lat_min[h] = latency;
    if (latency > lat_max[h]) lat_max[h] = latency;
    lat_count[h]++;
    measured++;
    if (latency != expected) begin
      fail($sformatf(
           "zero-load latency %0d from node %0d to %0d, expected %0d",
           latency,
           pair.src,
           pair.dst,
           expected
           ));
    end
  endtask

  // start from an idle mesh, send the round at once, and wait for every flit
  task automatic latency_round(pair_t round[$]);
    int waited;
    int unsigned target;
    check_round(round);
    waited = 0;
    while (!mesh_idle || pending_sources() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > IdleLimit) begin
        fail("mesh not idle before a latency round");
      end
    end
    target = received + round.size();
    foreach (round[index]) begin
      queue_flit(round[index].kind, round[index].src, round[index].dst);
    end
    waited = 0;
    while (received != target) begin
      @(posedge clk);
      waited++;
      if (waited > RoundLimit) begin
        fail($sformatf(
             "latency round delivered %0d of %0d flits in %0d cycles",
             received + round.size() - target,
             round.size(),
             RoundLimit
             ));
      end
    end
    foreach (round[index]) begin
      check_latency(round[index]);
    end
  endtask

  task automatic test_latency();
    pair_t pairs[$];
    pair_t pending[$];
    pair_t round[$];
    pair_t rest[$];
    bit claimed[NumResources];
    int rounds;
    int unsigned first_cycle;
    // flits of a round never meet, so the monitor only costs run time here
    monitor_on = 1'b0;
    inject_rate = 100;
    slice_ready_rate = 100;
    record_latency = 1'b1;
    measured = 0;

    // agent to agent in both directions and to itself, agent to slice, slice to agent
    for (int src = 0; src < NumNodes; src++) begin
      for (int dst = 0; dst < NumNodes; dst++) begin
        pairs.push_back(make_pair(SrcAgentRsp, src, dst));
      end
      for (int slice = 0; slice < NumSlices; slice++) begin
        pairs.push_back(make_pair(SrcAgentReq, src, slice_at[slice]));
        pairs.push_back(make_pair(SrcSliceFwd, slice_at[slice], src));
        pairs.push_back(make_pair(SrcSliceRsp, slice_at[slice], src));
      end
    end

    // longest paths first, which packs the rounds tighter
    for (int h = MaxHops; h >= 0; h--) begin
      foreach (pairs[index]) begin
        if (hops(pairs[index].src, pairs[index].dst) == h) begin
          pending.push_back(pairs[index]);
        end
      end
    end

    // greedy pack, each pass takes every pending flit whose ports are still free
    first_cycle = cycle;
    rounds = 0;
    while (pending.size() != 0) begin
      round.delete();
      rest.delete();
      for (int index = 0; index < NumResources; index++) begin
        claimed[index] = 1'b0;
      end
      foreach (pending[index]) begin
        resource_q_t path;
        bit free;
        path = xy_path(pending[index].src, pending[index].dst);
        free = 1'b1;
        foreach (path[step]) begin
          if (claimed[path[step]]) free = 1'b0;
        end
        if (free) begin
          foreach (path[step]) begin
            claimed[path[step]] = 1'b1;
          end
          round.push_back(pending[index]);
        end else begin
          rest.push_back(pending[index]);
        end
      end
      pending = rest;
      latency_round(round);
      rounds++;
    end
    record_latency = 1'b0;

    if (measured != pairs.size() || latency_of.size() != 0) begin
      fail($sformatf(
           "%0d latencies checked of %0d pairs, %0d left over",
           measured,
           pairs.size(),
           latency_of.size()
           ));
    end
    $display("zero-load latency of %0d pairs in %0d rounds, %0d cycles", pairs.size(), rounds,
             cycle - first_cycle);
    $display("injection handshake to ejection valid");
    $display("  hops  flits  expected  min  max");
    foreach (lat_count[h]) begin
      $display("  %4d  %5d  %8d  %3d  %3d", h, lat_count[h], 2 * (h + 1), lat_min[h], lat_max[h]);
    end
  endtask

  // one class alone from one source to a far destination, back to back
  task automatic one_stream(int kind, int src, int dst, int count);
    int unsigned first;
    log_kind = (kind == SrcAgentReq) ? SinkSliceReq : (kind == SrcSliceFwd) ? SinkAgentFwd
                                                                            : SinkAgentRsp;
    log_node = dst;
    inject_log.delete();
    eject_log.delete();
    for (int index = 0; index < count; index++) begin
      queue_flit(kind, src, dst);
    end
    drain(20000);
    if (eject_log.size() != count) begin
      fail($sformatf("stream delivered %0d of %0d flits", eject_log.size(), count));
    end
    first = eject_log[0];
    for (int index = 1; index < count; index++) begin
      if (eject_log[index] != first + index) begin
        fail($sformatf(
             "stream of class %0d from node %0d to %0d: flit %0d ejected in cycle %0d, expected %0d",
             source_class(
                 kind
             ),
             src,
             dst,
             index,
             eject_log[index],
             first + index
             ));
      end
    end
    $display("stream class %0d node %0d -> node %0d, %0d hops: %0d flits in %0d cycles",
             source_class(kind), src, dst, hops(src, dst), count,
             eject_log[count-1] - eject_log[0] + 1);
    log_node = -1;
  endtask

  task automatic test_stream();
    int far_slice;
    int far_node;
    inject_rate = 100;
    slice_ready_rate = 100;
    one_stream(SrcAgentRsp, 0, NumNodes - 1, 200);
    one_stream(SrcAgentRsp, NumNodes - 1, 0, 200);
    one_stream(SrcAgentRsp, MeshX - 1, NumNodes - MeshX, 200);
    far_slice = slice_at[0];
    far_node  = 0;
    for (int slice = 0; slice < NumSlices; slice++) begin
      for (int node = 0; node < NumNodes; node++) begin
        if (hops(node, slice_at[slice]) > hops(far_node, far_slice)) begin
          far_node  = node;
          far_slice = slice_at[slice];
        end
      end
    end
    one_stream(SrcAgentReq, far_node, far_slice, 200);
    one_stream(SrcSliceFwd, far_slice, far_node, 200);
    one_stream(SrcSliceRsp, far_slice, far_node, 200);
  endtask

  // saturation, the worst wait of a head with a credit at each output
  task automatic test_arbitration(int rounds);
    string names[NumPorts] = '{"local", "north", "east", "south", "west"};
    int hot;
    inject_rate = 100;
    slice_ready_rate = 100;
    hot = NumNodes / 2 + MeshX / 2;
    for (int round = 0; round < rounds; round++) begin
      for (int node = 0; node < NumNodes; node++) begin
        queue_flit(SrcAgentReq, node, random_slice());
        queue_flit(SrcAgentRsp, node, ($urandom_range(3) == 0) ? hot : random_agent());
        queue_flit(SrcAgentRsp, node, random_agent());
      end
      for (int slice = 0; slice < NumSlices; slice++) begin
        for (int index = 0; index < 3; index++) begin
          queue_flit(SrcSliceFwd, slice_at[slice], ($urandom_range(3) == 0) ? hot : random_agent());
          queue_flit(SrcSliceRsp, slice_at[slice], random_agent());
        end
      end
    end
    drain(400000);
    check_all_delivered();
    $display("worst wait in grants of the output, saturation, %0d flits", received);
    $display("  output  measured  bound");
    for (int out = 0; out < NumPorts; out++) begin
      $display("  %-6s  %8d  %5d", names[out], worst_wait[out], WaitBound[out]);
    end
    for (int out = 0; out < NumPorts; out++) begin
      if (worst_wait[out] > WaitBound[out]) begin
        fail($sformatf(
             "wait of %0d grants at the %s output exceeds the bound %0d",
             worst_wait[out],
             names[out],
             WaitBound[out]
             ));
      end
    end
    if (worst_wait[PortLocal] == 0) begin
      fail("saturation produced no contention at the local output");
    end
  endtask

  // requests held at every slice must not block forwards and responses
  task automatic test_isolation(int rounds);
    int waited;
    inject_rate = 100;
    slice_ready_rate = 0;
    repeat (rounds) begin
      queue_round(1);
    end
    waited = 0;
    while (received_class[ClassFwd] != rounds * NumSlices
           || received_class[ClassRsp] != rounds * (NumNodes + NumSlices)) begin
      @(posedge clk);
      waited++;
      if (waited > 50000) begin
        fail($sformatf(
             "forwards or responses blocked behind requests: %0d of %0d, %0d of %0d",
             received_class[ClassFwd],
             rounds * NumSlices,
             received_class[ClassRsp],
             rounds * (NumNodes + NumSlices)
             ));
      end
    end
    if (received_class[ClassReq] != 0) begin
      fail("a request was taken by a slice that was not ready");
    end
    $display("isolation: %0d forwards and %0d responses delivered while %0d requests wait",
             received_class[ClassFwd], received_class[ClassRsp], sent_class[ClassReq]);
    slice_ready_rate = 100;
    drain(100000);
    check_all_delivered();
  endtask

  // watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    fail("watchdog expired");
  end

  initial begin
    string test;
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test)) begin
      test = "random";
    end
    log_node = -1;
    log_kind = -1;
    record_latency = 1'b0;
    monitor_on = 1'b1;
    inject_rate = 100;
    slice_ready_rate = 100;
    for (int out = 0; out < NumPorts; out++) begin
      worst_wait[out] = 0;
    end
    for (int vc = 0; vc < NumClasses; vc++) begin
      sent_class[vc] = 0;
      received_class[vc] = 0;
    end
    $display("noc test %s, %0dx%0d mesh, seed %0d", test, MeshX, MeshY, seed);
    reset_mesh();
    case (test)
      "random": test_random(Large ? 20 : 60);
      "latency": test_latency();
      "stream": test_stream();
      "arbitration": test_arbitration(Large ? 10 : 40);
      "isolation": test_isolation(Large ? 10 : 20);
      default: fail($sformatf("unknown test %s", test));
    endcase
    repeat (10) @(posedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end
  end

endmodule
