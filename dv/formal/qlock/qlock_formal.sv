module qlock_formal
  import cmg_pkg::*;
  import cmg_qlock_pkg::*;
#(
    localparam cmg_cfg_t Cfg = CmgCfgReduced
) (
    input logic             clk_i,
    input logic             req_valid_i,
    input logic             req_agent_i,
    input logic [      1:0] agent_pick_i,
    input logic [      1:0] free_op_i,
    input logic [      1:0] free_word_i,
    input logic [      3:0] free_src_i,
    input logic [NextW-1:0] free_next_i,
    input logic             free_poison_i,
    input logic [      2:0] event_i,
    input logic [      1:0] event_agent_i,
    input logic             event_shared_i,
    input logic             event_poison_i
);

  localparam int unsigned Ways = Cfg.lock_ways;
  localparam int unsigned Words = 4;
  localparam int unsigned Agents = 4;
  localparam int unsigned Groups = 4;
  localparam int unsigned OutboxDepth = 3;
  localparam cmg_node_t Node = '{x: 3'd1, y: 3'd1};

  // agent register states
  localparam logic [2:0] AgentFree = 3'd0;
  localparam logic [2:0] AgentWaiting = 3'd1;
  localparam logic [2:0] AgentHeld = 3'd2;
  localparam logic [2:0] AgentReleasing = 3'd3;
  localparam logic [2:0] AgentActivating = 3'd4;

  // environment events
  localparam logic [2:0] EventNone = 3'd0;
  localparam logic [2:0] EventForward = 3'd1;
  localparam logic [2:0] EventResponse = 3'd2;
  localparam logic [2:0] EventAcquire = 3'd3;
  localparam logic [2:0] EventRelease = 3'd4;
  localparam logic [2:0] EventTileGrant = 3'd5;

  // group kinds
  localparam logic [1:0] GroupWaiting = 2'd0;
  localparam logic [1:0] GroupClosed = 2'd1;
  localparam logic [1:0] GroupActive = 2'd2;

  // messages from an agent to the home
  localparam logic [1:0] SendAcq = 2'd0;
  localparam logic [1:0] SendRel = 2'd1;
  localparam logic [1:0] SendActive = 2'd2;

  typedef struct packed {
    logic [1:0] kind;
    logic       shared;
    logic       poison;
    logic       has_succ;
    logic       open;
    logic [1:0] size;
    logic [1:0] drain;
  } send_t;

  cmg_req_flit_t    req;
  cmg_lock_req_t    req_payload;
  logic             req_ready;
  logic             fwd_valid;
  cmg_fwd_flit_t    fwd;
  logic             rsp_valid;
  cmg_rsp_flit_t    rsp;
  logic             purge_done;
  cmg_slice_event_t slice_event;
  logic             init_done;
  logic             err_valid;
  cmg_err_rec_t     err;
  logic             fwd_ready;
  logic             rsp_ready;

  assign fwd_ready = event_i == EventForward;
  assign rsp_ready = event_i == EventResponse;

  cmg_qlock_home #(
      .Cfg(Cfg)
  ) u_home (
      .clk_i       (clk_i),
      .rst_ni      (1'b1),
      .slice_id_i  ('0),
      .node_i      (Node),
      .req_valid_i (req_valid_i),
      .req_ready_o (req_ready),
      .req_i       (req),
      .fwd_valid_o (fwd_valid),
      .fwd_ready_i (fwd_ready),
      .fwd_o       (fwd),
      .rsp_valid_o (rsp_valid),
      .rsp_ready_i (rsp_ready),
      .rsp_o       (rsp),
      .purge_done_o(purge_done),
      .event_o     (slice_event),
      .init_done_o (init_done),
      .err_valid_o (err_valid),
      .err_o       (err)
  );

  // start where the clearing sweep ends, because the sweep alone outlasts the bound
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!u_home.sweep_active_q);
      assume (!u_home.s1_valid_q);
      assume (!u_home.s2_valid_q);
      assume (!u_home.w1_valid_q);
      assume (!u_home.s2_from_w1_q);
      assume (!u_home.s2_from_w2_q);
      assume (u_home.u_fwd_queue.count_q == '0);
      assume (u_home.u_fwd_queue.read_ptr_q == '0);
      assume (u_home.u_fwd_queue.write_ptr_q == '0);
      assume (u_home.u_rsp_queue.count_q == '0);
      assume (u_home.u_rsp_queue.read_ptr_q == '0);
      assume (u_home.u_rsp_queue.write_ptr_q == '0);
      assume (u_home.fwd_marks_q == '0);
      assume (!u_home.fwd_defer_q);
      assume (u_home.rsp_marks_q == '0);
      assume (u_home.fwd_room_one_q && u_home.fwd_room_two_q);
      assume (u_home.rsp_room_one_q && u_home.rsp_room_two_q);
      assume (!req_valid_i);
      assume (event_i == EventNone);
    end
  end

  // agents: tiles 0 to 3 on lock word 0 with NEXT register 0, both modes
  logic  [2:0] agent_state_q    [Agents];
  logic        agent_shared_q   [Agents];
  logic        agent_poison_q   [Agents];
  logic        succ_valid_q     [Agents];
  logic  [1:0] succ_tile_q      [Agents];
  logic        succ_shared_q    [Agents];
  logic        succ_link_q      [Agents];
  logic        passed_q         [Agents];
  logic        parked_q         [Agents];
  logic  [1:0] parked_size_q    [Agents];
  logic  [1:0] parked_drain_q   [Agents];
  logic        tile_grant_q     [Agents];
  logic        tile_poison_q    [Agents];
  logic  [1:0] outbox_count_q   [Agents];
  send_t       outbox_q         [Agents] [OutboxDepth];

  logic  [2:0] agent_state_d    [Agents];
  logic        agent_shared_d   [Agents];
  logic        agent_poison_d   [Agents];
  logic        succ_valid_d     [Agents];
  logic  [1:0] succ_tile_d      [Agents];
  logic        succ_shared_d    [Agents];
  logic        succ_link_d      [Agents];
  logic        passed_d         [Agents];
  logic        parked_d         [Agents];
  logic  [1:0] parked_size_d    [Agents];
  logic  [1:0] parked_drain_d   [Agents];
  logic        tile_grant_d     [Agents];
  logic        tile_poison_d    [Agents];
  logic  [1:0] outbox_count_d   [Agents];
  send_t       outbox_d         [Agents] [OutboxDepth];

  // requests: an agent's oldest message, or free exclusive traffic on words 1 to 3
  // from tiles 4 to 15
  send_t       head;
  logic        from_agent;
  logic        taken_from_agent;

  assign head = outbox_q[agent_pick_i][0];
  assign from_agent = req_agent_i && outbox_count_q[agent_pick_i] != '0;
  assign taken_from_agent = req_valid_i && req_ready && from_agent;

  always_comb begin
    req_payload = '0;
    req = '0;
    if (from_agent) begin
      req_payload.poison = head.poison;
      req_payload.shared = head.shared;
      req_payload.has_succ = head.has_succ;
      req_payload.open = head.open;
      req_payload.group_size = GroupSizeW'(head.size);
      req_payload.drain_tile = TileIdW'(head.drain);
      req.hdr.mtype = head.kind == SendAcq ? MsgAcq : head.kind == SendRel ? MsgRel : MsgActive;
      req.hdr.src = TileIdW'(agent_pick_i);
    end else begin
      req_payload.lock_addr = LockAddrW'({free_word_i, 3'b000});
      req_payload.poison = free_poison_i;
      req.hdr.mtype = free_op_i == 2'd0 ? MsgAcq : free_op_i == 2'd1 ? MsgRel
          : free_op_i == 2'd2 ? MsgStat : MsgPurge;
      req.hdr.src = TileIdW'(free_src_i);
      req.hdr.tag = TagW'(free_next_i);
    end
    req.payload = req_payload;
  end

  always_comb begin
    if (!from_agent) begin
      assume (free_src_i >= 4'd4);
      assume (free_word_i != 2'd0);
    end
  end

  // messages that reach an agent
  logic     [1:0] fwd_tile;
  logic     [1:0] rsp_tile;
  logic           fwd_to_agent;
  logic           rsp_to_agent;
  cmg_fwd_t       fwd_payload;
  cmg_rsp_t       rsp_payload;

  assign fwd_tile = 2'(cmg_node_tile(Cfg, fwd.hdr.dst));
  assign rsp_tile = 2'(cmg_node_tile(Cfg, rsp.hdr.dst));
  assign fwd_to_agent = fwd_valid && fwd_ready && cmg_node_tile(Cfg, fwd.hdr.dst) < 4;
  assign rsp_to_agent = rsp_valid && rsp_ready && cmg_node_tile(Cfg, rsp.hdr.dst) < 4;
  assign fwd_payload = cmg_fwd_t'(fwd.payload);
  assign rsp_payload = cmg_rsp_t'(rsp.payload);

  // one environment event per cycle: the agent that acts, and a message it sends
  logic  [1:0] actor;
  logic        send;
  send_t       sent;
  logic        give;
  logic  [1:0] give_to;
  logic        give_poison;
  logic        env_error;

  function automatic send_t activate(logic parked, logic [1:0] size, logic [1:0] drain,
                                     logic poison);
    send_t message;
    message = '0;
    message.kind = SendActive;
    message.poison = poison;
    message.open = !parked;
    message.size = parked ? size : 2'd0;
    message.drain = parked ? drain : 2'd0;
    return message;
  endfunction

  always_comb begin
    for (int a = 0; a < Agents; a++) begin
      agent_state_d[a] = agent_state_q[a];
      agent_shared_d[a] = agent_shared_q[a];
      agent_poison_d[a] = agent_poison_q[a];
      succ_valid_d[a] = succ_valid_q[a];
      succ_tile_d[a] = succ_tile_q[a];
      succ_shared_d[a] = succ_shared_q[a];
      succ_link_d[a] = succ_link_q[a];
      passed_d[a] = passed_q[a];
      parked_d[a] = parked_q[a];
      parked_size_d[a] = parked_size_q[a];
      parked_drain_d[a] = parked_drain_q[a];
      tile_grant_d[a] = tile_grant_q[a];
      tile_poison_d[a] = tile_poison_q[a];
    end
    actor = event_agent_i;
    send = 1'b0;
    sent = '0;
    give = 1'b0;
    give_to = '0;
    give_poison = 1'b0;
    env_error = 1'b0;

    unique case (event_i)
      EventForward: begin
        actor = fwd_tile;
        if (fwd_to_agent && fwd.hdr.mtype == MsgFwd) begin
          if (!(agent_state_q[actor] inside {AgentWaiting, AgentHeld, AgentReleasing}) ||
              succ_valid_q[actor] || (fwd_payload.link_only && !agent_shared_q[actor]) ||
              fwd_payload.succ_tile >= 4 || fwd_payload.succ_next != '0) begin
            env_error = 1'b1;
          end
          succ_valid_d[actor]  = 1'b1;
          succ_tile_d[actor]   = 2'(fwd_payload.succ_tile);
          succ_shared_d[actor] = fwd_payload.succ_shared;
          succ_link_d[actor]   = fwd_payload.link_only;
          if (agent_shared_q[actor]) begin
            // a reader passes its grant to a reader named without link-only
            if (fwd_payload.succ_shared && !fwd_payload.link_only &&
                (agent_state_q[actor] == AgentReleasing ||
                 (agent_state_q[actor] == AgentHeld && !passed_q[actor]))) begin
              give = 1'b1;
              give_to = 2'(fwd_payload.succ_tile);
              give_poison = agent_poison_q[actor];
              passed_d[actor] = 1'b1;
            end
            if (agent_state_q[actor] == AgentReleasing) begin
              agent_state_d[actor] = AgentFree;
            end
          end else if (agent_state_q[actor] == AgentReleasing) begin
            give = 1'b1;
            give_to = 2'(fwd_payload.succ_tile);
            give_poison = agent_poison_q[actor];
            agent_state_d[actor] = AgentFree;
            if (fwd_payload.succ_shared) begin
              send = 1'b1;
              sent = activate(parked_q[actor], parked_size_q[actor], parked_drain_q[actor],
                              agent_poison_q[actor]);
              agent_state_d[actor] = parked_q[actor] ? AgentFree : AgentActivating;
            end
          end
        end else if (fwd_to_agent && fwd.hdr.mtype == MsgCount) begin
          if (agent_shared_q[actor] ||
              !(agent_state_q[actor] inside {AgentWaiting, AgentHeld, AgentActivating}) ||
              parked_q[actor] || fwd_payload.succ_tile >= 4 || fwd_payload.succ_next != '0 ||
              fwd_payload.group_size > 3) begin
            env_error = 1'b1;
          end
          if (agent_state_q[actor] == AgentActivating) begin
            send = 1'b1;
            sent = activate(1'b1, 2'(fwd_payload.group_size), 2'(fwd_payload.succ_tile),
                            agent_poison_q[actor]);
            agent_state_d[actor] = AgentFree;
          end else begin
            parked_d[actor] = 1'b1;
            parked_size_d[actor] = 2'(fwd_payload.group_size);
            parked_drain_d[actor] = 2'(fwd_payload.succ_tile);
          end
        end else if (fwd_to_agent) begin
          env_error = 1'b1;
        end
      end
      EventResponse: begin
        actor = rsp_tile;
        if (rsp_to_agent) begin
          if (rsp.hdr.tag != '0) begin
            env_error = 1'b1;
          end
          unique case (rsp.hdr.mtype)
            MsgGrant: begin
              if (agent_state_q[actor] != AgentWaiting || tile_grant_q[actor] ||
                  (rsp_payload.handoff && agent_shared_q[actor])) begin
                env_error = 1'b1;
              end
              agent_state_d[actor]  = AgentHeld;
              agent_poison_d[actor] = rsp_payload.poison;
              if (agent_shared_q[actor] && succ_valid_q[actor] && succ_shared_q[actor] &&
                  !succ_link_q[actor]) begin
                give = 1'b1;
                give_to = succ_tile_q[actor];
                give_poison = rsp_payload.poison;
                passed_d[actor] = 1'b1;
              end
            end
            MsgRelDone: begin
              if (agent_state_q[actor] != AgentReleasing) begin
                env_error = 1'b1;
              end
              agent_state_d[actor] = AgentFree;
            end
            MsgNack: begin
              if (agent_state_q[actor] != AgentWaiting) begin
                env_error = 1'b1;
              end
              send = 1'b1;
              sent = '0;
              sent.kind = SendAcq;
              sent.shared = agent_shared_q[actor];
            end
            MsgActiveAck: begin
              if (agent_state_q[actor] != AgentActivating) begin
                env_error = 1'b1;
              end
              agent_state_d[actor] = AgentFree;
            end
            default: begin
              env_error = 1'b1;
            end
          endcase
        end
      end
      EventAcquire: begin
        if (agent_state_q[actor] == AgentFree && outbox_count_q[actor] == '0 &&
            !tile_grant_q[actor]) begin
          send = 1'b1;
          sent = '0;
          sent.kind = SendAcq;
          sent.shared = event_shared_i;
          agent_state_d[actor] = AgentWaiting;
          agent_shared_d[actor] = event_shared_i;
          succ_valid_d[actor] = 1'b0;
          passed_d[actor] = 1'b0;
          parked_d[actor] = 1'b0;
        end
      end
      EventRelease: begin
        if (agent_state_q[actor] == AgentHeld) begin
          send = 1'b1;
          sent = '0;
          sent.kind = SendRel;
          sent.shared = agent_shared_q[actor];
          sent.has_succ = succ_valid_q[actor];
          sent.poison = agent_shared_q[actor] ? agent_poison_q[actor] : event_poison_i;
          if (agent_shared_q[actor]) begin
            agent_state_d[actor] = succ_valid_q[actor] ? AgentFree : AgentReleasing;
          end else if (succ_valid_q[actor]) begin
            // a writer hands the lock on itself
            give = 1'b1;
            give_to = succ_tile_q[actor];
            give_poison = event_poison_i;
            send = succ_shared_q[actor];
            sent = activate(parked_q[actor], parked_size_q[actor], parked_drain_q[actor],
                            event_poison_i);
            agent_state_d[actor] = succ_shared_q[actor] && !parked_q[actor] ? AgentActivating
                : AgentFree;
            agent_poison_d[actor] = event_poison_i;
          end else begin
            agent_state_d[actor]  = AgentReleasing;
            agent_poison_d[actor] = event_poison_i;
          end
        end
      end
      EventTileGrant: begin
        if (tile_grant_q[actor]) begin
          if (agent_state_q[actor] != AgentWaiting) begin
            env_error = 1'b1;
          end
          tile_grant_d[actor]   = 1'b0;
          agent_state_d[actor]  = AgentHeld;
          agent_poison_d[actor] = tile_poison_q[actor];
          if (agent_shared_q[actor] && succ_valid_q[actor] && succ_shared_q[actor] &&
              !succ_link_q[actor]) begin
            give = 1'b1;
            give_to = succ_tile_q[actor];
            give_poison = tile_poison_q[actor];
            passed_d[actor] = 1'b1;
          end
        end
      end
      default: begin
      end
    endcase

    if (give) begin
      if (tile_grant_q[give_to] || agent_state_q[give_to] != AgentWaiting) begin
        env_error = 1'b1;
      end
      tile_grant_d[give_to]  = 1'b1;
      tile_poison_d[give_to] = give_poison;
    end
  end

  // outboxes: the home takes the head, the event appends
  logic outbox_error;

  always_comb begin
    outbox_error = 1'b0;
    for (int a = 0; a < Agents; a++) begin
      for (int slot = 0; slot < OutboxDepth; slot++) begin
        outbox_d[a][slot] = outbox_q[a][slot];
      end
      outbox_count_d[a] = outbox_count_q[a];
      if (taken_from_agent && agent_pick_i == 2'(a)) begin
        outbox_d[a][0] = outbox_q[a][1];
        outbox_d[a][1] = outbox_q[a][2];
        outbox_count_d[a] = outbox_count_q[a] - 1'b1;
      end
      if (send && actor == 2'(a)) begin
        if (outbox_count_d[a] == 2'(OutboxDepth)) begin
          outbox_error = 1'b1;
        end
        outbox_d[a][outbox_count_d[a]] = sent;
        outbox_count_d[a] = outbox_count_d[a] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int a = 0; a < Agents; a++) begin
      if (first_q) begin
        agent_state_q[a] <= AgentFree;
        succ_valid_q[a] <= 1'b0;
        passed_q[a] <= 1'b0;
        parked_q[a] <= 1'b0;
        tile_grant_q[a] <= 1'b0;
        outbox_count_q[a] <= '0;
      end else begin
        agent_state_q[a] <= agent_state_d[a];
        succ_valid_q[a] <= succ_valid_d[a];
        passed_q[a] <= passed_d[a];
        parked_q[a] <= parked_d[a];
        tile_grant_q[a] <= tile_grant_d[a];
        outbox_count_q[a] <= outbox_count_d[a];
      end
      agent_shared_q[a] <= agent_shared_d[a];
      agent_poison_q[a] <= agent_poison_d[a];
      succ_tile_q[a] <= succ_tile_d[a];
      succ_shared_q[a] <= succ_shared_d[a];
      succ_link_q[a] <= succ_link_d[a];
      parked_size_q[a] <= parked_size_d[a];
      parked_drain_q[a] <= parked_drain_d[a];
      tile_poison_q[a] <= tile_poison_d[a];
      for (int slot = 0; slot < OutboxDepth; slot++) begin
        outbox_q[a][slot] <= outbox_d[a][slot];
      end
    end
  end

  // shadow of the queue on word 0, kept at the decide stage in the home's order
  cmg_qlock_op_t       op;
  logic                decide_lock;
  logic          [1:0] src;

  assign op = u_home.s2_q;
  assign decide_lock = u_home.s2_valid_q && cmg_qlock_table_op(op.op) && op.word == '0;
  assign src = 2'(op.src);

  logic       tail_valid_q;
  logic [1:0] tail_agent_q;
  logic       tail_shared_q;
  logic       open_valid_q;
  logic [1:0] open_group_q;
  logic [1:0] next_group_q;
  logic       group_live_q   [Groups];
  logic [1:0] group_kind_q   [Groups];
  logic [2:0] group_left_q   [Groups];
  logic [1:0] group_k_q      [Groups];
  logic [1:0] group_leader_q [Groups];
  logic [1:0] member_q       [Agents];
  logic [1:0] closed_count_q;
  logic [1:0] closed_first_q;

  logic       tail_valid_d;
  logic [1:0] tail_agent_d;
  logic       tail_shared_d;
  logic       open_valid_d;
  logic [1:0] open_group_d;
  logic [1:0] next_group_d;
  logic       group_live_d   [Groups];
  logic [1:0] group_kind_d   [Groups];
  logic [2:0] group_left_d   [Groups];
  logic [1:0] group_k_d      [Groups];
  logic [1:0] group_leader_d [Groups];
  logic [1:0] member_d       [Agents];
  logic [1:0] closed_count_d;
  logic [1:0] closed_first_d;
  logic [1:0] group;
  logic       shadow_error;

  always_comb begin
    tail_valid_d   = tail_valid_q;
    tail_agent_d   = tail_agent_q;
    tail_shared_d  = tail_shared_q;
    open_valid_d   = open_valid_q;
    open_group_d   = open_group_q;
    next_group_d   = next_group_q;
    closed_count_d = closed_count_q;
    closed_first_d = closed_first_q;
    for (int g = 0; g < Groups; g++) begin
      group_live_d[g] = group_live_q[g];
      group_kind_d[g] = group_kind_q[g];
      group_left_d[g] = group_left_q[g];
      group_k_d[g] = group_k_q[g];
      group_leader_d[g] = group_leader_q[g];
    end
    for (int a = 0; a < Agents; a++) begin
      member_d[a] = member_q[a];
    end
    group = member_q[src];
    shadow_error = 1'b0;

    if (decide_lock) begin
      unique case (op.op)
        OpAcq: begin
          if (u_home.count_acq) begin
            if (op.shared) begin
              if (open_valid_q) begin
                member_d[src] = open_group_q;
                group_left_d[open_group_q] = group_left_q[open_group_q] + 1'b1;
              end else begin
                if (group_live_q[next_group_q]) begin
                  shadow_error = 1'b1;
                end
                member_d[src] = next_group_q;
                group_live_d[next_group_q] = 1'b1;
                group_left_d[next_group_q] = 3'd1;
                group_kind_d[next_group_q] = tail_valid_q && !tail_shared_q ? GroupWaiting
                    : GroupActive;
                group_leader_d[next_group_q] = tail_agent_q;
                open_valid_d = 1'b1;
                open_group_d = next_group_q;
                next_group_d = next_group_q + 1'b1;
              end
            end else if (open_valid_q) begin
              open_valid_d = 1'b0;
              if (group_kind_q[open_group_q] == GroupWaiting) begin
                group_kind_d[open_group_q] = GroupClosed;
                group_k_d[open_group_q] = 2'(group_left_q[open_group_q]);
                if (closed_count_q == '0) begin
                  closed_first_d = open_group_q;
                end
                closed_count_d = closed_count_q + 1'b1;
              end
            end
            tail_valid_d  = 1'b1;
            tail_agent_d  = src;
            tail_shared_d = op.shared;
          end
        end
        OpRel: begin
          if (tail_valid_q && tail_agent_q == src) begin
            tail_valid_d = 1'b0;
          end
          if (op.shared) begin
            group_left_d[group] = group_left_q[group] - 1'b1;
            if (group_kind_q[group] == GroupActive && group_left_q[group] == 3'd1) begin
              group_live_d[group] = 1'b0;
              if (open_valid_q && open_group_q == group) begin
                open_valid_d = 1'b0;
              end
            end
          end
        end
        OpActive: begin
          if (!op.open) begin
            if (closed_count_q == '0 || 2'(op.group_size) != group_k_q[closed_first_q]) begin
              shadow_error = 1'b1;
            end
            group_kind_d[closed_first_q] = GroupActive;
            if (group_left_q[closed_first_q] == '0) begin
              group_live_d[closed_first_q] = 1'b0;
            end
            closed_count_d = closed_count_q - 1'b1;
            closed_first_d = closed_first_q + 1'b1;
          end else if (open_valid_q && group_kind_q[open_group_q] == GroupWaiting &&
                       group_leader_q[open_group_q] == src) begin
            group_kind_d[open_group_q] = GroupActive;
            if (group_left_q[open_group_q] == '0) begin
              group_live_d[open_group_q] = 1'b0;
              open_valid_d = 1'b0;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_q) begin
      tail_valid_q   <= 1'b0;
      open_valid_q   <= 1'b0;
      next_group_q   <= '0;
      closed_count_q <= '0;
      closed_first_q <= '0;
      for (int g = 0; g < Groups; g++) begin
        group_live_q[g] <= 1'b0;
      end
    end else begin
      tail_valid_q   <= tail_valid_d;
      open_valid_q   <= open_valid_d;
      next_group_q   <= next_group_d;
      closed_count_q <= closed_count_d;
      closed_first_q <= closed_first_d;
      for (int g = 0; g < Groups; g++) begin
        group_live_q[g] <= group_live_d[g];
      end
    end
    tail_agent_q  <= tail_agent_d;
    tail_shared_q <= tail_shared_d;
    open_group_q  <= open_group_d;
    for (int g = 0; g < Groups; g++) begin
      group_kind_q[g]   <= group_kind_d[g];
      group_left_q[g]   <= group_left_d[g];
      group_k_q[g]      <= group_k_d[g];
      group_leader_q[g] <= group_leader_d[g];
    end
    for (int a = 0; a < Agents; a++) begin
      member_q[a] <= member_d[a];
    end
  end

  // shadow counts after the decision
  logic [2:0] shadow_count;
  logic [2:0] shadow_waiting;
  logic [1:0] shadow_closures;
  logic [1:0] shadow_oldest_k;

  always_comb begin
    shadow_count   = '0;
    shadow_waiting = '0;
    for (int g = 0; g < Groups; g++) begin
      if (group_live_d[g] && group_kind_d[g] == GroupActive) begin
        shadow_count = group_left_d[g];
      end
      if (group_live_d[g] && group_kind_d[g] == GroupWaiting) begin
        shadow_waiting = group_left_d[g];
      end
    end
    shadow_closures = closed_count_d;
    shadow_oldest_k = closed_count_d == '0 ? '0 : group_k_d[closed_first_d];
  end

  // last ACQ taken per lock word, seen at the decide stage
  logic               decide_acq;
  logic               decide_table;
  logic               taken;
  logic [        1:0] word;
  logic               last_valid_q [Words];
  logic [TileIdW-1:0] last_tile_q  [Words];
  logic [  NextW-1:0] last_next_q  [Words];

  assign decide_table = u_home.s2_valid_q && cmg_qlock_table_op(op.op);
  assign decide_acq = u_home.s2_valid_q && op.op == OpAcq;
  assign taken = decide_acq && u_home.count_acq;
  assign word = op.word[1:0];

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < Words; w++) begin
      if (first_q) begin
        last_valid_q[w] <= 1'b0;
      end else if (taken && word == 2'(w)) begin
        last_valid_q[w] <= 1'b1;
        last_tile_q[w]  <= op.src;
        last_next_q[w]  <= op.tag[NextW-1:0];
      end
    end
  end

  logic [TileIdW-1:0] expect_tile;
  logic [  NextW-1:0] expect_next;
  logic               expect_valid;

  always_comb begin
    expect_valid = 1'b0;
    expect_tile  = '0;
    expect_next  = '0;
    for (int w = 0; w < Words; w++) begin
      if (word == 2'(w)) begin
        expect_valid = last_valid_q[w];
        expect_tile  = last_tile_q[w];
        expect_next  = last_next_q[w];
      end
    end
  end

  // the decided entry before and after, as the plan names them
  cmg_qlock_entry_t [Ways-1:0] row;
  cmg_qlock_entry_t            entry_before;
  cmg_qlock_entry_t            entry_after;
  cmg_qlock_entry_t            victim;
  logic                        home_grant;
  logic                        grant_shared;
  logic                        grant_poison;
  cmg_rsp_t                    grant_payload;
  logic                        rel_shared;
  logic                        evict;
  logic                        tail_ok;

  assign row = u_home.u_table.row0_q;
  assign entry_before = |u_home.u_decide.hit ? u_home.u_decide.entry : '0;
  assign entry_after = |u_home.u_decide.hit ? u_home.next_set[u_home.u_decide.hit_way]
      : u_home.next_set[u_home.u_decide.alloc_way];
  assign victim = u_home.current[u_home.u_decide.evict_way];
  assign home_grant = decide_acq && u_home.rsp_push[0] && u_home.rsp_flit[0].hdr.mtype == MsgGrant;
  assign grant_shared = op.shared;
  assign grant_payload = cmg_rsp_t'(u_home.rsp_flit[0].payload);
  assign grant_poison = grant_payload.poison;
  assign rel_shared = u_home.s2_valid_q && op.op == OpRel && op.shared;
  assign evict = u_home.evict;

  // every TAIL in the table is the last ACQ taken for its word
  always_comb begin
    tail_ok = 1'b1;
    for (int way = 0; way < Ways; way++) begin
      for (int w = 0; w < Words; w++) begin
        if (row[way].valid && row[way].word == LockWordW'(w) && row[way].tail_valid) begin
          if (!last_valid_q[w] || row[way].tail_tile != last_tile_q[w] ||
              row[way].tail_next != last_next_q[w]) begin
            tail_ok = 1'b0;
          end
        end
      end
    end
  end

  // holders of word 0
  logic writer_holds;
  logic others_hold;
  logic groups_differ;

  always_comb begin
    writer_holds  = 1'b0;
    others_hold   = 1'b0;
    groups_differ = 1'b0;
    for (int a = 0; a < Agents; a++) begin
      for (int b = 0; b < Agents; b++) begin
        if (a != b && agent_state_q[a] == AgentHeld && agent_state_q[b] == AgentHeld) begin
          if (!agent_shared_q[a]) begin
            writer_holds = 1'b1;
            others_hold  = 1'b1;
          end else if (agent_shared_q[b] && member_q[a] != member_q[b]) begin
            groups_differ = 1'b1;
          end
        end
      end
    end
  end

  // properties
  always_comb begin
    if (!first_q) begin
      // at most one entry, so one TAIL, per lock word
      for (int first = 0; first < Ways; first++) begin
        for (int second = first + 1; second < Ways; second++) begin
          assert (!(row[first].valid && row[second].valid && row[first].word == row[second].word));
        end
      end

      // a writer's REL never grants and never forwards; a reader's REL or an ACTIVE
      // grants at most the recorded drain writer
      assert (!(u_home.s2_valid_q && op.op == OpRel && !op.shared &&
                (u_home.fwd_push != '0 || u_home.rsp_push[1] ||
                 (u_home.rsp_push[0] && u_home.rsp_flit[0].hdr.mtype == MsgGrant))));
      assert (!(u_home.s2_valid_q && (rel_shared || op.op == OpActive) &&
                (u_home.fwd_push != '0 ||
                 (u_home.rsp_push[0] && u_home.rsp_flit[0].hdr.mtype == MsgGrant))));

      // a FWD names the ACQ taken before it for that lock
      if (decide_acq && u_home.fwd_push[1]) begin
        assert (expect_valid);
        assert (u_home.fwd_flit[1].hdr.dst == cmg_tile_node(Cfg, expect_tile));
        assert (u_home.fwd_flit[1].hdr.tag == TagW'(expect_next));
      end

      // a writer alone
      assert (!(home_grant && !grant_shared) ||
              (entry_after.count == '0 && !entry_after.known_active));

      // readers of one group only
      assert (!(home_grant && grant_shared) ||
              (!entry_before.drain_valid &&
               !(entry_before.tail_valid && !entry_before.tail_shared)));
      assert (!(home_grant && grant_shared && |u_home.u_decide.hit) ||
              grant_poison == entry_before.poisoned);
      for (int way = 0; way < Ways; way++) begin
        assert (!(row[way].valid && row[way].known_active && !row[way].drain_valid &&
                  row[way].leader_valid));
      end

      // count and eviction
      if (decide_lock && (|u_home.u_decide.hit || u_home.count_acq)) begin
        assert (!entry_after.known_active || entry_after.count == ReaderCountW'(shadow_count));
        assert (entry_after.closures == ClosureW'(shadow_closures));
        assert (!entry_after.leader_valid ||
                entry_after.group_size == EntryGroupW'(shadow_waiting));
        assert (!(entry_after.leader_valid && !entry_after.known_active &&
                  entry_after.closures == '0) || entry_after.count == '0);
        assert ($signed(entry_after.count) >= -$signed({1'b0, shadow_oldest_k}));
        assert (!(rel_shared && !entry_before.known_active && entry_before.closures == '0 &&
                  entry_before.leader_valid) ||
                (entry_after.group_size == entry_before.group_size - 1'b1 &&
                 entry_after.count == entry_before.count));
      end
      assert (!evict || (!victim.tail_valid && victim.count == '0 && !victim.known_active &&
                         !victim.drain_valid && !victim.leader_valid && victim.closures == '0));

      // the agents see only the messages their state takes, and hold by the rules
      assert (!env_error);
      assert (!outbox_error);
      assert (!shadow_error);
      assert (!writer_holds || !others_hold);
      assert (!groups_differ);

      // supporting invariants for the induction step: the decide stage sees the
      // table as the operations ahead left it, and the table's words lie in set 0
      assert (tail_ok);
      assert (!decide_table || u_home.current == row);
      for (int way = 0; way < Ways; way++) begin
        assert (!row[way].valid || row[way].word[LockWordW-1:2] == '0);
      end
      assert (!u_home.sweep_active_q);
    end
  end

`ifdef QLOCK_COVER
  // The cover runs drive lock word 0 alone and without poison to shorten the search.
  // Fewer inputs can hide a case but never fake one.
  always_comb begin
    assume (!req_valid_i || req_agent_i);
    assume (!event_poison_i);
    assume (event_i <= EventTileGrant);
  end

  // reader-writer cases
  always_comb begin
    if (!first_q && decide_lock) begin
`ifndef QLOCK_COVER_DEEP
      cover (u_home.rsp_push[0] && u_home.fwd_push[1] && u_home.u_decide.link_only &&
             op.op == OpAcq && op.shared);
      cover (u_home.fwd_push == 2'b11);
      cover (u_home.rsp_push[1]);
      cover ($signed(entry_after.count) < 0);
      cover (rel_shared && u_home.u_decide.lower_size);
      cover (rel_shared && !u_home.u_decide.lower_size && entry_before.closures != '0 &&
             entry_before.leader_valid);
`else
      cover (op.op == OpActive && op.open && u_home.u_decide.from_leader &&
             entry_before.group_size == '0);
      cover (entry_after.closures >= 2);
`endif
    end
  end
`endif

endmodule
