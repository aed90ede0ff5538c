module cmg_agent_next
  import cmg_pkg::*;
#(
    parameter cmg_cfg_t Cfg = CmgCfgSmall,
    parameter type req_flit_t = cmg_req_flit_t,
    parameter type fwd_flit_t = cmg_fwd_flit_t,
    parameter type rsp_flit_t = cmg_rsp_flit_t
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic         [TileIdW-1:0] tile_id_i,
    input cmg_csr_cfg_t               csr_cfg_i,

    // acquire launch
    input  logic [LockAddrW-1:0] acq_addr_i,
    input  logic                 acq_shared_i,
    input  logic [  WindowW-1:0] acq_window_i,
    input  logic                 acq_beat_i,
    input  logic                 acq_fire_i,
    output logic                 acq_has_free_o,
    output logic                 acq_can_alloc_o,
    output logic [    NextW-1:0] acq_index_o,

    // release launch
    input logic [NextW-1:0] rel_index_i,
    input logic             rel_clear_i,
    input logic             rel_fire_i,

    // register summaries for the launch checks
    output logic [NumNext-1:0] live_o,
    output logic [NumNext-1:0] succ_o,

    // launch messages, written straight into the class queues
    output logic      launch_req_valid_o,
    output req_flit_t launch_req_o,
    output logic      launch_rsp_valid_o,
    output rsp_flit_t launch_rsp_o,

    // deferred messages
    output logic      defer_req_valid_o,
    output req_flit_t defer_req_o,
    input  logic      defer_req_taken_i,
    output logic      stat_valid_o,
    output req_flit_t stat_o,
    input  logic      stat_taken_i,
    output logic      defer_rsp_valid_o,
    output rsp_flit_t defer_rsp_o,
    input  logic      defer_rsp_taken_i,

    // injection of an ACQ, starts the wait count
    input logic             acq_sent_i,
    input logic [NextW-1:0] acq_sent_index_i,

    // received messages
    input logic      fwd_valid_i,
    input fwd_flit_t fwd_i,
    input logic      rsp_valid_i,
    input rsp_flit_t rsp_i,

    // window completion on GRANT
    output logic               grant_valid_o,
    output logic [WindowW-1:0] grant_window_o,
    output logic               grant_poison_o,
    output logic               grant_shared_o,

    // tile reset
    input  logic release_all_i,
    output logic busy_o,

    // leases
    output logic [NumNext-1:0]                held_o,
    output logic [NumNext-1:0][LockAddrW-4:0] word_o,
    input  logic [NumNext-1:0]                report_i
);

  localparam int unsigned LockWordW = LockAddrW - 3;
  localparam int unsigned BackoffW = $bits(csr_cfg_i.nack_backoff);

  typedef enum logic [2:0] {
    NextFree,
    NextWaiting,
    NextBackoff,
    NextHeld,
    NextReleasing,
    NextAbandoned,
    NextActivating
  } next_state_e;

  typedef struct packed {
    next_state_e           state;
    logic                  shared;
    logic [LockWordW-1:0]  word;
    logic [WindowW-1:0]    window;
    logic                  succ_valid;
    logic [TileIdW-1:0]    succ_tile;
    logic [NextW-1:0]      succ_next;
    logic                  succ_shared;
    logic                  succ_link;
    logic                  poison;
    logic                  count_valid;
    logic [GroupSizeW-1:0] count_size;
    logic [TileIdW-1:0]    count_tile;
    logic [NextW-1:0]      count_next;
    logic                  send_acq;
    logic                  send_rel;
    logic                  send_grant;
    logic                  send_active;
    logic                  send_stat;
    logic                  counting;
    logic [StatW-1:0]      wait_cycles;
    logic [BackoffW-1:0]   backoff;
  } next_reg_t;

  next_reg_t               regs_q          [NumNext];
  next_reg_t               regs_d          [NumNext];

  logic      [NumNext-1:0] free_vec;
  logic      [NumNext-1:0] alloc_vec;
  logic      [NumNext-1:0] defer_req_vec;
  logic      [NumNext-1:0] defer_rsp_vec;
  logic      [NumNext-1:0] stat_vec;
  logic      [  NextW-1:0] defer_req_index;
  logic      [  NextW-1:0] defer_rsp_index;
  logic      [  NextW-1:0] stat_index;
  logic      [  NextW-1:0] fwd_index;
  logic      [  NextW-1:0] rsp_index;
  cmg_fwd_t                fwd_payload;
  cmg_rsp_t                rsp_payload;
  logic                    fwd_unexpected;
  logic                    rsp_unexpected;
  logic                    order_hold;

  assign fwd_index   = fwd_i.hdr.tag[NextW-1:0];
  assign rsp_index   = rsp_i.hdr.tag[NextW-1:0];
  assign fwd_payload = cmg_fwd_t'(fwd_i.payload);
  assign rsp_payload = cmg_rsp_t'(rsp_i.payload);

  // register summaries
  always_comb begin
    order_hold = 1'b0;
    for (int unsigned i = 0; i < NumNext; i++) begin
      live_o[i] = regs_q[i].state inside {NextWaiting, NextBackoff, NextHeld, NextAbandoned};
      succ_o[i] = regs_q[i].succ_valid && !regs_q[i].shared;
      free_vec[i] = regs_q[i].state == NextFree;
      alloc_vec[i] = free_vec[i] && !regs_q[i].send_stat && !report_i[i] &&
          !regs_q[i].send_rel && !regs_q[i].send_grant && !regs_q[i].send_active;
      held_o[i] = regs_q[i].state == NextHeld;
      word_o[i] = regs_q[i].word;
      defer_req_vec[i] = regs_q[i].send_acq || regs_q[i].send_rel ||
          (regs_q[i].send_active && !regs_q[i].send_grant);
      defer_rsp_vec[i] = regs_q[i].send_grant;
      stat_vec[i] = regs_q[i].send_stat;
      order_hold = order_hold || regs_q[i].send_active || (regs_q[i].send_rel && regs_q[i].shared);
    end
  end

  // lowest index first
  always_comb begin
    acq_index_o = '0;
    defer_req_index = '0;
    defer_rsp_index = '0;
    stat_index = '0;
    for (int i = NumNext - 1; i >= 0; i--) begin
      if (alloc_vec[i]) begin
        acq_index_o = NextW'(i);
      end
      if (defer_req_vec[i]) begin
        defer_req_index = NextW'(i);
      end
      if (defer_rsp_vec[i]) begin
        defer_rsp_index = NextW'(i);
      end
      if (stat_vec[i]) begin
        stat_index = NextW'(i);
      end
    end
  end

  // A LOCK_ACQ waits while a reader's REL or an ACTIVE is still owed, so that the tile's
  // next ACQ of that lock cannot reach the home ahead of it.
  assign acq_has_free_o = |free_vec;
  assign acq_can_alloc_o = |alloc_vec && !order_hold;
  assign busy_o = |{defer_rsp_vec, defer_req_vec};

  // home and successor nodes of every register, ahead of the release select
  // The release index arrives late from the window decode, so the lock hash, the
  // slice table and the successor's node are found per register and only the
  // results are selected.
  cmg_node_t home_node[NumNext];
  cmg_node_t succ_node[NumNext];

  always_comb begin
    for (int unsigned i = 0; i < NumNext; i++) begin
      home_node[i] = Cfg.slice_node[cmg_lock_slice(Cfg, {regs_q[i].word, 3'b000})];
      succ_node[i] = cmg_tile_node(Cfg, regs_q[i].succ_tile);
    end
  end

  // launch messages
  always_comb begin
    next_reg_t held;
    logic      poison;
    held = regs_q[rel_index_i];
    poison = held.shared ? held.poison : held.poison && !rel_clear_i;
    launch_req_valid_o = acq_fire_i || (rel_fire_i && (held.shared || !held.succ_valid));
    launch_rsp_valid_o = rel_fire_i && !held.shared && held.succ_valid;
    if (acq_fire_i) begin
      launch_req_o =
          lock_req(MsgAcq, acquire_body(acq_addr_i[LockAddrW-1:3], acq_shared_i), acq_index_o);
    end else begin
      launch_req_o = lock_req(MsgRel, release_body(held.word, poison, held.shared, held.succ_valid),
                              rel_index_i);
      launch_req_o.hdr.dst = home_node[rel_index_i];
    end
    launch_rsp_o = handoff_grant(held.succ_tile, held.succ_next, poison);
    launch_rsp_o.hdr.dst = succ_node[rel_index_i];
  end

  // grant to the window
  // The grant is decoded from the stored state, which keeps the update loop off the window's
  // path. A register that is launching, sending its ACQ or backing off cannot meet a GRANT.
  assign grant_valid_o = rsp_valid_i && rsp_i.hdr.mtype == MsgGrant &&
      regs_q[rsp_index].state == NextWaiting && !release_all_i;
  assign grant_window_o = regs_q[rsp_index].window;
  assign grant_poison_o = rsp_payload.poison;
  assign grant_shared_o = regs_q[rsp_index].shared;

  // register updates, in the order sends, release launch, recovery, forwards, responses and
  // acquire launch
  always_comb begin
    fwd_unexpected = 1'b0;
    rsp_unexpected = 1'b0;

    for (int unsigned i = 0; i < NumNext; i++) begin
      next_reg_t r;
      r = regs_q[i];

      // sends leaving this cycle
      if (defer_req_taken_i && defer_req_index == NextW'(i)) begin
        if (r.send_acq) begin
          r.send_acq = 1'b0;
          r.state = NextWaiting;
        end else if (r.send_rel) begin
          r.send_rel = 1'b0;
        end else begin
          r.send_active = 1'b0;
          if (r.count_valid) begin
            r.count_valid = 1'b0;
            r.state = NextFree;
          end
        end
      end
      if (defer_rsp_taken_i && defer_rsp_index == NextW'(i)) begin
        r.send_grant = 1'b0;
        if (r.state == NextReleasing) begin
          r.succ_valid = 1'b0;
          r.state = NextFree;
        end
      end
      if (stat_taken_i && stat_index == NextW'(i)) begin
        r.send_stat = 1'b0;
      end

      // wait count, from the first ACQ injection up to and including the GRANT cycle
      if (acq_sent_i && acq_sent_index_i == NextW'(i) && !r.counting) begin
        r.counting = 1'b1;
        r.wait_cycles = '0;
      end else if (r.counting && r.state inside {NextWaiting, NextBackoff, NextAbandoned} &&
                   r.wait_cycles != '1) begin
        r.wait_cycles = r.wait_cycles + 1'b1;
      end

      // nack backoff
      if (r.state == NextBackoff && !r.send_acq) begin
        if (r.backoff == '0) begin
          r.send_acq = 1'b1;
        end else begin
          r.backoff = r.backoff - 1'b1;
        end
      end

      // release launch
      if (rel_fire_i && rel_index_i == NextW'(i)) begin
        if (r.shared) begin
          r.state = r.succ_valid ? NextFree : NextReleasing;
        end else begin
          r.poison = r.poison && !rel_clear_i;
          if (r.succ_valid) begin
            if (r.succ_shared) begin
              r.send_active = 1'b1;
              r.state = r.count_valid ? NextFree : NextActivating;
            end else begin
              r.succ_valid = 1'b0;
              r.state = NextFree;
            end
          end else begin
            r.state = NextReleasing;
          end
        end
      end

      // tile reset
      if (release_all_i) begin
        unique case (r.state)
          NextHeld: begin
            if (r.shared) begin
              r = reader_release(r);
            end else begin
              r.poison = r.poison || csr_cfg_i.poison_policy;
              r = writer_release(r);
            end
          end
          NextWaiting: r.state = NextAbandoned;
          NextBackoff: begin
            r.send_acq = 1'b0;
            r.state = NextFree;
          end
          default: ;
        endcase
      end

      // forwards: FWD names the successor, COUNT closes the reader group behind a writer
      if (fwd_valid_i && fwd_index == NextW'(i)) begin
        if (fwd_i.hdr.mtype == MsgCount) begin
          fwd_unexpected = r.shared || r.count_valid || !(r.succ_valid && r.succ_shared) ||
              !(r.state inside {NextWaiting, NextHeld, NextAbandoned, NextActivating});
          r.count_valid = 1'b1;
          r.count_size = fwd_payload.group_size;
          r.count_tile = fwd_payload.succ_tile;
          r.count_next = fwd_payload.succ_next;
          if (r.state == NextActivating) begin
            r.send_active = 1'b1;
          end
        end else begin
          unique case (r.state)
            NextWaiting, NextHeld, NextAbandoned: begin
              fwd_unexpected = r.succ_valid || (!r.shared && fwd_payload.link_only);
              r.succ_valid = 1'b1;
              r.succ_tile = fwd_payload.succ_tile;
              r.succ_next = fwd_payload.succ_next;
              r.succ_shared = fwd_payload.succ_shared;
              r.succ_link = fwd_payload.link_only;
              if (r.state == NextHeld && reader_can_pass(
                      r.shared, r.succ_valid, r.succ_shared, r.succ_link
                  )) begin
                r.send_grant = 1'b1;
              end
            end
            NextReleasing: begin
              fwd_unexpected = r.send_grant || (!r.shared && fwd_payload.link_only);
              r.succ_valid = 1'b1;
              r.succ_tile = fwd_payload.succ_tile;
              r.succ_next = fwd_payload.succ_next;
              r.succ_shared = fwd_payload.succ_shared;
              r.succ_link = fwd_payload.link_only;
              if (r.shared) begin
                // the home counts every reader's REL, so one still owed is sent all the same
                r.send_grant = reader_can_pass(r.shared, r.succ_valid, r.succ_shared, r.succ_link);
                if (!r.send_grant) begin
                  r.state = NextFree;
                end
              end else begin
                r.send_rel = 1'b0;
                r = writer_release(r);
              end
            end
            default: fwd_unexpected = 1'b1;
          endcase
        end
      end

      // responses
      if (rsp_valid_i && rsp_index == NextW'(i)) begin
        unique case (rsp_i.hdr.mtype)
          MsgGrant: begin
            r.send_stat = r.send_stat || rsp_payload.handoff;
            if (r.state == NextWaiting) begin
              r.state = NextHeld;
              r.poison = rsp_payload.poison;
              r.send_grant = reader_can_pass(r.shared, r.succ_valid, r.succ_shared, r.succ_link);
            end else if (r.state == NextAbandoned) begin
              if (r.shared) begin
                r.poison = rsp_payload.poison;
                r.send_grant = reader_can_pass(r.shared, r.succ_valid, r.succ_shared, r.succ_link);
                r = reader_release(r);
              end else begin
                r.poison = rsp_payload.poison || csr_cfg_i.poison_policy;
                r = writer_release(r);
              end
            end else begin
              rsp_unexpected = 1'b1;
            end
          end
          MsgRelDone: begin
            rsp_unexpected = r.state != NextReleasing || r.send_rel || r.send_grant;
            r.state = NextFree;
          end
          MsgNack: begin
            rsp_unexpected = !(r.state inside {NextWaiting, NextAbandoned});
            if (r.state == NextWaiting) begin
              r.state   = NextBackoff;
              r.backoff = csr_cfg_i.nack_backoff;
            end else begin
              r.state = NextFree;
            end
          end
          MsgActiveAck: begin
            rsp_unexpected = r.state != NextActivating || r.send_grant || r.send_active ||
                r.count_valid;
            r.succ_valid = 1'b0;
            r.state = NextFree;
          end
          default: rsp_unexpected = 1'b1;
        endcase
      end

      // An acquire takes a FREE register that owes nothing, which no send, forward or response
      // can touch in the same cycle, so it comes last and its late checks stay off the other
      // updates. A FREE register's lock word carries no meaning, so it is written on every
      // LOCK_ACQ beat and only the state waits for the checks.
      if (acq_beat_i && acq_can_alloc_o && acq_index_o == NextW'(i)) begin
        r.word = acq_addr_i[LockAddrW-1:3];
        r.window = acq_window_i;
        r.wait_cycles = '0;
      end
      if (acq_fire_i && acq_index_o == NextW'(i)) begin
        r.state = NextWaiting;
        r.shared = acq_shared_i;
        r.succ_valid = 1'b0;
        r.count_valid = 1'b0;
        r.poison = 1'b0;
        r.counting = 1'b0;
      end

      regs_d[i] = r;
    end
  end

  // the lock address and wait count carry no control meaning while FREE, so
  // only the state and send flags are reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumNext; i++) begin
        regs_q[i] <= '0;
        regs_q[i].state <= NextFree;
      end
    end else begin
      for (int unsigned i = 0; i < NumNext; i++) begin
        regs_q[i] <= regs_d[i];
      end
    end
  end

  // deferred messages
  always_comb begin
    next_reg_t     sender;
    cmg_lock_req_t body;
    sender = regs_q[defer_req_index];
    defer_req_valid_o = |defer_req_vec;
    if (sender.send_acq) begin
      defer_req_o = lock_req(MsgAcq, acquire_body(sender.word, sender.shared), defer_req_index);
    end else if (sender.send_rel) begin
      defer_req_o = lock_req(
        MsgRel,
        release_body(
          sender.word, sender.poison, sender.shared, sender.succ_valid
        ),
        defer_req_index
      );
    end else begin
      body = '0;
      body.lock_addr = {sender.word, 3'b000};
      body.poison = sender.poison;
      body.open = !sender.count_valid;
      if (sender.count_valid) begin
        body.group_size = sender.count_size;
        body.drain_tile = sender.count_tile;
        body.drain_next = sender.count_next;
      end
      defer_req_o = lock_req(MsgActive, body, defer_req_index);
    end

    sender = regs_q[defer_rsp_index];
    defer_rsp_valid_o = |defer_rsp_vec;
    defer_rsp_o = handoff_grant(sender.succ_tile, sender.succ_next, sender.poison);

    sender = regs_q[stat_index];
    stat_valid_o = |stat_vec;
    body = '0;
    body.lock_addr = {sender.word, 3'b000};
    body.wait_cycles = sender.wait_cycles;
    stat_o = lock_req(MsgStat, body, stat_index);
  end

  // message builders
  function automatic req_flit_t lock_req(cmg_msg_e mtype, cmg_lock_req_t body,
                                         logic [NextW-1:0] index);
    req_flit_t flit;
    flit = '0;
    flit.hdr.mtype = mtype;
    flit.hdr.dst = Cfg.slice_node[cmg_lock_slice(Cfg, body.lock_addr)];
    flit.hdr.src = tile_id_i;
    flit.hdr.tag = TagW'(index);
    flit.payload = body;
    return flit;
  endfunction

  function automatic cmg_lock_req_t acquire_body(logic [LockWordW-1:0] word, logic shared);
    cmg_lock_req_t body;
    body = '0;
    body.lock_addr = {word, 3'b000};
    body.shared = shared;
    return body;
  endfunction

  function automatic cmg_lock_req_t release_body(logic [LockWordW-1:0] word, logic poison,
                                                 logic shared, logic has_succ);
    cmg_lock_req_t body;
    body = '0;
    body.lock_addr = {word, 3'b000};
    body.poison = poison;
    body.shared = shared;
    body.has_succ = shared && has_succ;
    return body;
  endfunction

  function automatic rsp_flit_t handoff_grant(logic [TileIdW-1:0] succ_tile,
                                              logic [NextW-1:0] succ_next, logic poison);
    rsp_flit_t flit;
    cmg_rsp_t  body;
    body = '0;
    body.status = StOk;
    body.poison = poison;
    body.handoff = 1'b1;
    flit = '0;
    flit.hdr.mtype = MsgGrant;
    flit.hdr.dst = cmg_tile_node(Cfg, succ_tile);
    flit.hdr.src = tile_id_i;
    flit.hdr.tag = TagW'(succ_next);
    flit.payload = body;
    return flit;
  endfunction

  // passing the lock on
  // A reader passes its grant only to a reader named by a FWD that is not link-only.
  function automatic logic reader_can_pass(logic shared, logic succ_valid, logic succ_shared,
                                           logic succ_link);
    return shared && succ_valid && succ_shared && !succ_link;
  endfunction

  function automatic next_reg_t reader_release(next_reg_t r);
    r.send_rel = 1'b1;
    r.state = r.succ_valid ? NextFree : NextReleasing;
    return r;
  endfunction

  function automatic next_reg_t writer_release(next_reg_t r);
    if (!r.succ_valid) begin
      r.send_rel = 1'b1;
      r.state = NextReleasing;
    end else if (!r.succ_shared) begin
      r.send_grant = 1'b1;
      r.state = NextReleasing;
    end else begin
      r.send_grant = 1'b1;
      r.send_active = 1'b1;
      r.state = r.count_valid ? NextFree : NextActivating;
    end
    return r;
  endfunction

  // assertions
`ifndef SYNTHESIS
  logic [NumNext-1:0] dup_match;
  logic [NumNext-1:0] answered_q;
  logic [NumNext-1:0] answer_now;
  logic               fwd_count;
  logic               fwd_link;

  assign fwd_count = fwd_valid_i && fwd_i.hdr.mtype == MsgCount;
  assign fwd_link  = fwd_valid_i && fwd_i.hdr.mtype == MsgFwd && fwd_payload.link_only;

  always_comb begin
    for (int unsigned i = 0; i < NumNext; i++) begin
      dup_match[i] = live_o[i] && regs_q[i].word == acq_addr_i[LockAddrW-1:3];
      answer_now[i] = (regs_q[i].state == NextActivating || regs_d[i].state == NextActivating) &&
          ((fwd_count && fwd_index == NextW'(i)) ||
           (rsp_valid_i && rsp_i.hdr.mtype == MsgActiveAck && rsp_index == NextW'(i)));
    end
  end

  // one answer of ACTIVE_ACK or COUNT per stay in ACTIVATING
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answered_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumNext; i++) begin
        if (regs_d[i].state != NextActivating) begin
          answered_q[i] <= 1'b0;
        end else if (answer_now[i]) begin
          answered_q[i] <= 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_valid_i |-> !fwd_unexpected)
  else
    $error(
        "%s for NEXT register %0d in a state that expects none", fwd_i.hdr.mtype.name(), fwd_index
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> !rsp_unexpected)
  else
    $error(
        "%s for NEXT register %0d in a state that expects none", rsp_i.hdr.mtype.name(), rsp_index
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_count |-> !regs_q[fwd_index].shared)
  else $error("COUNT for reader NEXT register %0d", fwd_index);

  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_link |-> regs_q[fwd_index].shared)
  else $error("link-only FWD for writer NEXT register %0d", fwd_index);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      launch_rsp_valid_o |-> !regs_q[rel_index_i].shared)
  else $error("reader NEXT register %0d grants on its release", rel_index_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      defer_rsp_valid_o && regs_q[defer_rsp_index].shared |->
      regs_q[defer_rsp_index].succ_shared && !regs_q[defer_rsp_index].succ_link)
  else $error("reader NEXT register %0d grants a writer", defer_rsp_index);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acq_fire_i |-> acq_beat_i && acq_can_alloc_o && dup_match == '0 && !rel_fire_i &&
                     !release_all_i)
  else $error("acquire launched without a free NEXT register");

  // the acquired register is touched by nothing else in its launch cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acq_fire_i |-> !(defer_req_taken_i && defer_req_index == acq_index_o) &&
                     !(defer_rsp_taken_i && defer_rsp_index == acq_index_o) &&
                     !(stat_taken_i && stat_index == acq_index_o) &&
                     !(fwd_valid_i && fwd_index == acq_index_o) &&
                     !(rsp_valid_i && rsp_index == acq_index_o))
  else $error("NEXT register %0d launched while another update meets it", acq_index_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rel_fire_i |-> regs_q[rel_index_i].state == NextHeld && !release_all_i)
  else $error("release launched on a NEXT register that does not hold");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acq_sent_i |-> regs_q[acq_sent_index_i].state inside {NextWaiting, NextAbandoned})
  else $error("ACQ injected for a NEXT register that does not wait");

  for (genvar i = 0; i < NumNext; i++) begin : gen_reg_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        regs_q[i].send_acq |-> regs_q[i].state == NextBackoff)
    else $error("NEXT register %0d resends ACQ outside backoff", i);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        regs_q[i].send_rel |-> regs_q[i].state == NextReleasing ||
                               (regs_q[i].shared && regs_q[i].state == NextFree))
    else $error("NEXT register %0d sends REL in a state that has not released", i);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        regs_q[i].send_grant |-> regs_q[i].state inside {NextReleasing, NextActivating} ||
                                 (regs_q[i].shared && regs_q[i].state inside {NextHeld, NextFree}) ||
                                 (regs_q[i].send_active && regs_q[i].state == NextFree))
    else $error("NEXT register %0d passes a lock in a state that cannot", i);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(regs_q[i].send_rel && regs_q[i].send_grant && !regs_q[i].shared))
    else $error("NEXT register %0d sends both REL and GRANT", i);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        regs_q[i].send_active |-> !regs_q[i].shared &&
                                  (regs_q[i].state == NextActivating ||
                                   (regs_q[i].state == NextFree && regs_q[i].count_valid)))
    else $error("NEXT register %0d sends ACTIVE in a state that has not granted readers", i);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        regs_q[i].count_valid |-> !regs_q[i].shared)
    else $error("reader NEXT register %0d holds a COUNT", i);

    // exactly one of ACTIVE_ACK and COUNT ends ACTIVATING
    assert property (@(posedge clk_i) disable iff (!rst_ni) answer_now[i] |-> !answered_q[i])
    else $error("NEXT register %0d takes a second answer in ACTIVATING", i);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        regs_q[i].state == NextActivating && regs_d[i].state != NextActivating |->
        regs_d[i].state == NextFree && (answered_q[i] || answer_now[i]))
    else $error("NEXT register %0d leaves ACTIVATING without ACTIVE_ACK or COUNT", i);
  end
`endif

endmodule
