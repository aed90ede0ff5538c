`ifdef AGENT_TILE
`define CORE dut.u_core
`else
`define CORE dut
`endif

module tb_agent;
  import cmg_pkg::*;

  parameter bit LargeBuild = 1'b0;
  localparam cmg_cfg_t Cfg = LargeBuild ? CmgCfgLarge : CmgCfgSmall;
  localparam int NumTiles = Cfg.num_tiles;
  localparam int NumSlices = Cfg.num_slices;
  localparam longint MaxCycles = 400000;

  // ---------------------------------------------------------------------------
  // clock, reset and strap inputs

  logic   clk = 1'b0;
  logic   rst_n;
  longint cyc = 0;
  always #1 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  logic [TileIdW-1:0] tile_id;
  cmg_csr_cfg_t csr;
  logic clear;
  logic doorbell;
  logic err_irq;
  int unsigned seed;
  string test_name;

  // network side
  logic req_valid;
  logic req_ready;
  cmg_req_flit_t req_flit;
  logic rsp_out_valid;
  logic rsp_out_ready;
  cmg_rsp_flit_t rsp_out_flit;
  logic fwd_valid;
  logic fwd_ready;
  cmg_fwd_flit_t fwd_flit;
  logic rsp_in_valid;
  logic rsp_in_ready;
  cmg_rsp_flit_t rsp_in_flit;
  logic irq;
  logic err_valid;
  logic err_ready;
  cmg_err_rec_t err_rec;

`ifdef AGENT_TILE
  cmg_axi_req_t axi_req;
  cmg_axi_rsp_t axi_rsp;
  logic wait_req;
  logic wait_ack;
  logic wake;
  logic frozen;

  cmg_axi_master #(
      .axi_req_t(cmg_axi_req_t),
      .axi_rsp_t(cmg_axi_rsp_t)
  ) u_axi (
      .clk_i    (clk),
      .rst_ni   (rst_n && !clear),
      .frozen_i (frozen),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp)
  );

  cmg_clk_ctrl #(
      .axi_req_t(cmg_axi_req_t),
      .axi_rsp_t(cmg_axi_rsp_t)
  ) u_clk_ctrl (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .tile_rst_ni(!clear),
      .wait_req_i (wait_req),
      .wake_i     (wake),
      .wait_ack_o (wait_ack),
      .frozen_o   (frozen),
      .axi_req_i  (axi_req),
      .axi_rsp_i  (axi_rsp)
  );

  cmg_tile_agent #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tile_clear_i   (clear),
      .tile_id_i      (tile_id),
      .csr_cfg_i      (csr),
      .doorbell_i     (doorbell),
      .err_irq_i      (err_irq),
      .axi_req_i      (axi_req),
      .axi_rsp_o      (axi_rsp),
      .wait_req_o     (wait_req),
      .wait_ack_i     (wait_ack),
      .wake_o         (wake),
      .irq_o          (irq),
      .req_valid_o    (req_valid),
      .req_ready_i    (req_ready),
      .req_o          (req_flit),
      .rsp_out_valid_o(rsp_out_valid),
      .rsp_out_ready_i(rsp_out_ready),
      .rsp_out_o      (rsp_out_flit),
      .fwd_valid_i    (fwd_valid),
      .fwd_ready_o    (fwd_ready),
      .fwd_i          (fwd_flit),
      .rsp_in_valid_i (rsp_in_valid),
      .rsp_in_ready_o (rsp_in_ready),
      .rsp_in_i       (rsp_in_flit),
      .err_valid_o    (err_valid),
      .err_ready_i    (err_ready),
      .err_o          (err_rec)
  );
`else
  logic reg_wr_valid;
  logic reg_wr_ready;
  cmg_reg_wr_t reg_wr;
  logic reg_wr_done;
  logic reg_wr_err;
  logic reg_rd_valid;
  logic reg_rd_ready;
  cmg_reg_rd_t reg_rd;
  logic reg_rd_rsp_valid;
  logic reg_rd_rsp_ready;
  cmg_reg_rdata_t reg_rd_rsp;
  logic wait_held;
  logic enable;

  cmg_agent_core #(
      .Cfg(Cfg)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .clear_i           (clear),
      .tile_id_i         (tile_id),
      .csr_cfg_i         (csr),
      .doorbell_i        (doorbell),
      .err_irq_i         (err_irq),
      .reg_wr_valid_i    (reg_wr_valid),
      .reg_wr_ready_o    (reg_wr_ready),
      .reg_wr_i          (reg_wr),
      .reg_wr_done_o     (reg_wr_done),
      .reg_wr_err_o      (reg_wr_err),
      .reg_rd_valid_i    (reg_rd_valid),
      .reg_rd_ready_o    (reg_rd_ready),
      .reg_rd_i          (reg_rd),
      .reg_rd_rsp_valid_o(reg_rd_rsp_valid),
      .reg_rd_rsp_ready_i(reg_rd_rsp_ready),
      .reg_rd_rsp_o      (reg_rd_rsp),
      .wait_held_o       (wait_held),
      .irq_o             (irq),
      .enable_o          (enable),
      .req_valid_o       (req_valid),
      .req_ready_i       (req_ready),
      .req_o             (req_flit),
      .rsp_out_valid_o   (rsp_out_valid),
      .rsp_out_ready_i   (rsp_out_ready),
      .rsp_out_o         (rsp_out_flit),
      .fwd_valid_i       (fwd_valid),
      .fwd_ready_o       (fwd_ready),
      .fwd_i             (fwd_flit),
      .rsp_in_valid_i    (rsp_in_valid),
      .rsp_in_ready_o    (rsp_in_ready),
      .rsp_in_i          (rsp_in_flit),
      .err_valid_o       (err_valid),
      .err_ready_i       (err_ready),
      .err_o             (err_rec)
  );
`endif

  // ---------------------------------------------------------------------------
  // failure and coverage bookkeeping

  int cover_count[string];
  int errors = 0;

  function automatic void fail(string message);
    $display("TEST FAILED: %s (cycle %0d)", message, cyc);
    $fatal(1, "%s", message);
  endfunction

  function automatic void hit(string name);
    if (cover_count.exists(name)) begin
      cover_count[name]++;
    end else begin
      cover_count[name] = 1;
    end
  endfunction

  function automatic void hit_either(bit first, string first_name, string second_name);
    if (first) begin
      hit(first_name);
    end else begin
      hit(second_name);
    end
  endfunction

  function automatic int hits(string name);
    return cover_count.exists(name) ? cover_count[name] : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // message helpers

  // nodes and homes from the interface's numbering and hash, not from the package
  function automatic cmg_node_t tile_node(int tile);
    cmg_node_t node;
    node.x = CoordW'(tile % Cfg.mesh_x);
    node.y = CoordW'(tile / Cfg.mesh_x);
    return node;
  endfunction

  function automatic int node_tile(cmg_node_t node);
    return int'(node.y) * Cfg.mesh_x + int'(node.x);
  endfunction

  function automatic int slice_tile(int slice);
    return node_tile(Cfg.slice_node[slice]);
  endfunction

  function automatic int lock_slice(logic [LockAddrW-1:0] addr);
    logic [2:0] hash = '0;
    for (int i = 3; i <= 36; i += 3) begin
      hash ^= addr[i+:3];
    end
    hash ^= {2'b00, addr[39]};
    return int'(hash) & (Cfg.num_slices - 1);
  endfunction

  function automatic cmg_req_flit_t lock_msg(cmg_msg_e mtype, logic [LockAddrW-1:0] addr, int index,
                                             logic poison, logic [StatW-1:0] wait_cycles,
                                             logic shared = 1'b0, logic has_succ = 1'b0);
    cmg_req_flit_t flit;
    cmg_lock_req_t body;
    body = '0;
    body.lock_addr = addr;
    body.poison = poison;
    body.wait_cycles = wait_cycles;
    body.shared = shared;
    body.has_succ = has_succ;
    flit = '0;
    flit.hdr.mtype = mtype;
    flit.hdr.dst = Cfg.slice_node[lock_slice(addr)];
    flit.hdr.src = tile_id;
    flit.hdr.tag = TagW'(index);
    flit.payload = body;
    return flit;
  endfunction

  // ACTIVE(open) with size 0 and no drain writer, or ACTIVE(k, W)
  function automatic cmg_req_flit_t active_msg(logic [LockAddrW-1:0] addr, int index, logic poison,
                                               bit open, int size, int drain_tile, int drain_next);
    cmg_req_flit_t flit;
    cmg_lock_req_t body;
    body = '0;
    body.lock_addr = addr;
    body.poison = poison;
    body.open = open;
    if (!open) begin
      body.group_size = GroupSizeW'(size);
      body.drain_tile = TileIdW'(drain_tile);
      body.drain_next = NextW'(drain_next);
    end
    flit = '0;
    flit.hdr.mtype = MsgActive;
    flit.hdr.dst = Cfg.slice_node[lock_slice(addr)];
    flit.hdr.src = tile_id;
    flit.hdr.tag = TagW'(index);
    flit.payload = body;
    return flit;
  endfunction

  function automatic cmg_rsp_flit_t rsp_msg(cmg_msg_e mtype, int src, cmg_node_t dst, int tag,
                                            cmg_status_e status, logic poison, logic handoff,
                                            logic [DataW-1:0] data);
    cmg_rsp_flit_t flit;
    cmg_rsp_t body;
    body = '0;
    body.status = status;
    body.poison = poison;
    body.handoff = handoff;
    body.data = data;
    flit = '0;
    flit.hdr.mtype = mtype;
    flit.hdr.dst = dst;
    flit.hdr.src = TileIdW'(src);
    flit.hdr.tag = TagW'(tag);
    flit.payload = body;
    return flit;
  endfunction

  function automatic cmg_req_flit_t window_msg(cmg_msg_e mtype, cmg_node_t dst, int window,
                                               logic [ReqPayloadW-1:0] payload);
    cmg_req_flit_t flit;
    flit.hdr.mtype = mtype;
    flit.hdr.dst   = dst;
    flit.hdr.src   = tile_id;
    flit.hdr.tag   = {mgen, WindowW'(window)};
    flit.payload   = payload;
    return flit;
  endfunction

  // ---------------------------------------------------------------------------
  // network model: scheduled deliveries to the agent

  typedef struct {
    longint at;
    int order;
    bit forward;
    cmg_fwd_flit_t fwd;
    cmg_rsp_flit_t rsp;
  } delivery_t;

  delivery_t deliveries[$];
  int delivery_order = 0;
  longint source_last[string];

  function automatic void schedule_delivery(bit forward, cmg_fwd_flit_t fwd, cmg_rsp_flit_t rsp,
                                            int delay);
    delivery_t item;
    string key;
    item.at = cyc + longint'(delay);
    key = $sformatf("%0d/%0d", forward ? fwd.hdr.src : rsp.hdr.src, forward);
    // one source and class stays in order
    if (source_last.exists(key) && source_last[key] > item.at) begin
      item.at = source_last[key];
    end
    source_last[key] = item.at;
    item.order = delivery_order++;
    item.forward = forward;
    item.fwd = fwd;
    item.rsp = rsp;
    deliveries.push_back(item);
  endfunction

  function automatic void send_fwd(int index, int succ_tile, int succ_next, int delay,
                                   bit succ_shared = 0, bit link_only = 0);
    cmg_fwd_flit_t flit;
    cmg_fwd_t body;
    body = '0;
    body.succ_tile = TileIdW'(succ_tile);
    body.succ_next = NextW'(succ_next);
    body.succ_shared = succ_shared;
    body.link_only = link_only;
    flit = '0;
    flit.hdr.mtype = MsgFwd;
    flit.hdr.dst = tile_node(tile_id);
    flit.hdr.src = TileIdW'(slice_tile(lock_slice(mreg[index].addr)));
    flit.hdr.tag = TagW'(index);
    flit.payload = body;
    schedule_delivery(1'b1, flit, '0, delay);
  endfunction

  function automatic void send_count(int index, int size, int drain_tile, int drain_next,
                                     int delay);
    cmg_fwd_flit_t flit;
    cmg_fwd_t body;
    body = '0;
    body.succ_tile = TileIdW'(drain_tile);
    body.succ_next = NextW'(drain_next);
    body.group_size = GroupSizeW'(size);
    flit = '0;
    flit.hdr.mtype = MsgCount;
    flit.hdr.dst = tile_node(tile_id);
    flit.hdr.src = TileIdW'(slice_tile(lock_slice(mreg[index].addr)));
    flit.hdr.tag = TagW'(index);
    flit.payload = body;
    schedule_delivery(1'b1, flit, '0, delay);
  endfunction

  function automatic void send_rsp(cmg_rsp_flit_t flit, int delay);
    schedule_delivery(1'b0, '0, flit, delay);
  endfunction

  function automatic void send_grant(int index, logic poison, logic handoff, int delay);
    int src;
    src = handoff ? (int'(tile_id) + 1) % NumTiles : slice_tile(lock_slice(mreg[index].addr));
    send_rsp(rsp_msg(MsgGrant, src, tile_node(tile_id), index, StOk, poison, handoff, '0), delay);
  endfunction

  function automatic void send_lock_rsp(cmg_msg_e mtype, int index, int delay);
    send_rsp(rsp_msg(
             mtype,
             slice_tile(
                 lock_slice(mreg[index].addr)
             ),
             tile_node(
                 tile_id
             ),
             index,
             StOk,
             1'b0,
             1'b0,
             '0
             ), delay);
  endfunction

  function automatic int pick_due(bit forward);
    int best;
    best = -1;
    foreach (deliveries[i]) begin
      if (deliveries[i].forward == forward && deliveries[i].at <= cyc) begin
        if (best < 0 || deliveries[i].at < deliveries[best].at ||
            (deliveries[i].at == deliveries[best].at &&
             deliveries[i].order < deliveries[best].order)) begin
          best = i;
        end
      end
    end
    return best;
  endfunction

  int req_stall_percent = 0;
  int rsp_stall_percent = 0;
  int err_stall_percent = 0;
  bit req_block = 1'b0;

  always @(negedge clk) begin
    int index;
    fwd_valid <= 1'b0;
    rsp_in_valid <= 1'b0;
    if (rst_n) begin
      index = pick_due(1'b1);
      if (index >= 0) begin
        fwd_valid <= 1'b1;
        fwd_flit  <= deliveries[index].fwd;
        deliveries.delete(index);
      end
      index = pick_due(1'b0);
      if (index >= 0) begin
        rsp_in_valid <= 1'b1;
        rsp_in_flit  <= deliveries[index].rsp;
        deliveries.delete(index);
      end
    end
    req_ready <= !req_block && ($urandom_range(99, 0) >= req_stall_percent);
    rsp_out_ready <= $urandom_range(99, 0) >= rsp_stall_percent;
    err_ready <= $urandom_range(99, 0) >= err_stall_percent;
  end

  // ---------------------------------------------------------------------------
  // reference model of the agent

  typedef enum int {
    MFree,
    MWaiting,
    MBackoff,
    MHeld,
    MReleasing,
    MAbandoned,
    MActivating
  } mstate_e;

  typedef struct {
    mstate_e st;
    logic [LockAddrW-1:0] addr;
    bit shared;
    int window;
    bit succ_known;
    int succ_tile;
    int succ_next;
    bit succ_shared;
    bit succ_link;
    bit poison;
    bit passing;
    bit active_owed;
    bit count_parked;
    int count_size;
    int drain_tile;
    int drain_next;
    bit rel_out;
    bit rel_seen;
    longint first_inject;
    bit fwd_planned;
    bit fwd_delivered;
    bit count_planned;
  } mreg_t;

  typedef struct {
    logic [LockAddrW-1:0] addr;
    bit shared;
    int window;
    bit abandoned;
  } munres_t;

  typedef enum int {
    WIdle,
    WPending,
    WDone,
    WHoldLock,
    WHoldRange,
    WCollecting
  } mwin_e;

  typedef enum int {
    OLock,
    OAmo,
    OWait,
    ORangeBegin,
    ORangeAbort,
    OBarrier
  } mop_e;

  typedef struct {
    mwin_e st;
    mop_e op;
    cmg_status_e code;
    bit poison;
    bit shared;
    int next;
    int items;
    int domain;
    logic [DataW-1:0] arg0;
    logic [DataW-1:0] arg1;
    logic [DataW-1:0] result;
    bit result_known;
  } mwin_t;

  typedef enum int {
    XLaunch,
    XResend,
    XRel,
    XGrant,
    XStat,
    XPurge,
    XWake,
    XActive,
    XPass
  } xkind_e;

  typedef struct {
    bit response;
    cmg_req_flit_t req;
    cmg_rsp_flit_t rsp;
    bit tag_any;
    bit optional;
    bit ordered;
    bit recovery;
    bit succ_either;
    bit strict;
    int serial;
    int index;
    xkind_e kind;
    longint earliest;
    longint deadline;
  } expect_t;

  mreg_t mreg[NumNext];
  munres_t unresolved[$];
  mwin_t mwin[NumWindows];
  logic [GenW-1:0] mgen;
  logic [IrqW-1:0] mirq_status;
  logic [IrqW-1:0] mirq_enable;
  expect_t pool[$];

  // recovery bookkeeping
  bit rec_active;
  int rec_purges_left;
  int rec_done_left;
  longint rec_complete_at;
  longint rec_started_at;
  bit clear_q;

  // read and write expectations
  typedef struct {
    bit valid;
    bit held;
    int window;
    bit released;
    longint accepted;
    logic [DataW-1:0] data;
    bit err;
    bit unknown;
  } mread_t;

  mread_t mread;
  bit wr_pending;
  bit wr_pending_err;
  bit last_wr_err;
  bit wr_err_log[$];
  logic [DataW-1:0] last_rd_data;
  bit last_rd_err;
  int rd_done_count = 0;
  int wr_done_count = 0;
  longint held_complete_at = -1;

  // launch deadlines: the front end presents a beat by one cycle after its W handshake
  longint w_handshakes[$];
  bit budget_checks = 1'b1;

  // knobs of the automatic network
  bit auto_net = 1'b1;
  bit auto_window = 1'b1;
  bit auto_purge = 1'b1;
  int nack_percent = 15;
  int handoff_percent = 50;
  int fwd_before_percent = 25;
  int fwd_after_percent = 30;
  int late_fwd_percent = 25;
  int poison_percent = 10;
  int delay_max = 30;

  // reader successors, link-only FWDs and COUNTs, only when both modes run
  bit rw_net = 1'b0;
  int reader_succ_percent = 50;
  int count_percent = 40;

  function automatic logic [DataW-1:0] status_word(mwin_t window);
    logic [DataW-1:0] word;
    word = '0;
    word[StatusCodeLsb+:4] = window.code;
    word[StatusPoisonBit] = window.poison;
    word[StatusHoldBit] = window.st inside {WHoldLock, WHoldRange};
    word[StatusSharedBit] = window.st == WHoldLock && window.shared;
    return word;
  endfunction

  function automatic mreg_t empty_reg();
    mreg_t item;
    item.st = MFree;
    item.addr = '0;
    item.shared = 0;
    item.window = 0;
    item.succ_known = 0;
    item.succ_tile = 0;
    item.succ_next = 0;
    item.succ_shared = 0;
    item.succ_link = 0;
    item.poison = 0;
    item.passing = 0;
    item.active_owed = 0;
    item.count_parked = 0;
    item.count_size = 0;
    item.drain_tile = 0;
    item.drain_next = 0;
    item.rel_out = 0;
    item.rel_seen = 0;
    item.first_inject = 0;
    item.fwd_planned = 0;
    item.fwd_delivered = 0;
    item.count_planned = 0;
    return item;
  endfunction

  function automatic mwin_t empty_window();
    mwin_t item;
    item.st = WIdle;
    item.op = OLock;
    item.code = StIdle;
    item.poison = 0;
    item.shared = 0;
    item.next = 0;
    item.items = 0;
    item.domain = 0;
    item.arg0 = '0;
    item.arg1 = '0;
    item.result = '0;
    item.result_known = 0;
    return item;
  endfunction

  function automatic void model_reset();
    foreach (mreg[i]) begin
      mreg[i] = empty_reg();
    end
    unresolved.delete();
    foreach (mwin[i]) begin
      mwin[i] = empty_window();
      mwin[i].result_known = 1;
    end
    mgen = '0;
    mirq_status = '0;
    mirq_enable = '0;
    pool.delete();
    rec_active = 0;
    rec_purges_left = 0;
    rec_done_left = 0;
    mread = '{default: 0};
    wr_pending = 0;
    deliveries.delete();
    source_last.delete();
    w_handshakes.delete();
  endfunction

  int expect_serial = 0;

  function automatic void expect_msg(expect_t item);
    pool.push_back(item);
  endfunction

  function automatic expect_t new_expect(xkind_e kind, int index);
    expect_t item;
    item.response = 0;
    item.req = '0;
    item.rsp = '0;
    item.tag_any = 0;
    item.optional = 0;
    item.ordered = 0;
    item.recovery = 0;
    item.succ_either = 0;
    item.strict = 0;
    item.serial = expect_serial++;
    item.earliest = 0;
    item.kind = kind;
    item.index = index;
    item.deadline = -1;
    return item;
  endfunction

  // the budget holds when nothing else is owed on that class, and a single STAT does not count
  function automatic longint launch_deadline(longint accepted, bit response);
    int ahead;
    bit other;
    if (!budget_checks || req_stall_percent != 0 || rsp_stall_percent != 0 || req_block) begin
      return -1;
    end
    ahead = 0;
    other = 0;
    foreach (pool[i]) begin
      if (pool[i].response == response) begin
        ahead++;
        other = other || pool[i].kind != XStat;
      end
    end
    if (other || ahead > 1) begin
      return -1;
    end
`ifdef AGENT_TILE
    // W handshake in cycle c, injection by c + 2
    if (w_handshakes.size() != 0) begin
      return w_handshakes[0] + 2;
    end
`endif
    return accepted + 1;
  endfunction

  // handoff GRANT to the successor that a NEXT register has learned
  function automatic cmg_rsp_flit_t successor_grant(int index, logic poison);
    return rsp_msg(MsgGrant, tile_id, tile_node(mreg[index].succ_tile), mreg[index].succ_next,
                   StOk, poison, 1'b1, '0);
  endfunction

  // A reader passes its grant within six cycles of receiving it. The reader-to-reader bound of
  // 2h' + 10 from the granted reader's wake leaves no more once the mesh and the wake are counted.
  localparam int ReaderPassBudget = 6;

  function automatic bit owed_on(bit response);
    foreach (pool[i]) begin
      if (pool[i].response == response) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit reader_may_pass(int index);
    return mreg[index].succ_known && mreg[index].succ_shared && !mreg[index].succ_link;
  endfunction

  // ACTIVE after a writer's GRANT to a reader, open unless a COUNT is parked
  function automatic void expect_active(int index, bit recovery);
    expect_t item;
    bit open;
    bit quiet;
    open = !mreg[index].count_parked;
    quiet = budget_checks && req_stall_percent == 0 && rsp_stall_percent == 0 && !req_block;
    foreach (pool[i]) begin
      if (!(pool[i].kind == XGrant && pool[i].index == index)) begin
        quiet = 0;
      end
    end
    item = new_expect(XActive, index);
    item.req = active_msg(mreg[index].addr, index, mreg[index].poison, open, mreg[index].count_size,
                          mreg[index].drain_tile, mreg[index].drain_next);
    item.recovery = recovery;
    item.strict = quiet;
    expect_msg(item);
    mreg[index].active_owed = 1;
    if (open) begin
      mreg[index].st = MActivating;
      hit("writer_grants_readers_open");
    end else begin
      hit("writer_grants_readers_parked_count");
    end
  endfunction

  // a reader hands its grant to a reader successor, and a leaving register is free once it is sent
  function automatic void reader_pass(int index, bit leaving);
    expect_t item;
    item = new_expect(leaving ? XGrant : XPass, index);
    item.response = 1;
    item.rsp = successor_grant(index, mreg[index].poison);
    if (budget_checks && rsp_stall_percent == 0 && !owed_on(1)) begin
      item.deadline = cyc + ReaderPassBudget;
    end
    expect_msg(item);
    if (leaving) begin
      mreg[index].st = MReleasing;
      mreg[index].passing = 1;
    end
  endfunction

  // a held lock leaves its NEXT register, by LOCK_REL, by a tile reset or on an abandoned grant
  function automatic void release_reg(int index, logic poison, bit ordered, bit recovery,
                                      longint accepted);
    expect_t item;
    mreg[index].poison = poison;
    mreg[index].rel_seen = 0;

    // a reader always sends REL, and is free at once when it knows a successor
    if (mreg[index].shared) begin
      item = new_expect(XRel, mreg[index].succ_known ? -1 : index);
      item.req = lock_msg(MsgRel, mreg[index].addr, index, poison, '0, 1'b1,
                          mreg[index].succ_known);
      item.ordered = ordered;
      item.recovery = recovery;
      item.deadline = accepted >= 0 ? launch_deadline(accepted, 0) : -1;
      expect_msg(item);
      if (mreg[index].succ_known) begin
        mreg[index].st = MFree;
        mreg[index].succ_known = 0;
        hit("reader_release_with_successor");
      end else begin
        mreg[index].st = MReleasing;
        mreg[index].rel_out = 1;
        hit("reader_release_by_rel");
      end
      return;
    end

    mreg[index].st = MReleasing;
    if (mreg[index].succ_known) begin
      item = new_expect(XGrant, index);
      item.response = 1;
      item.rsp = successor_grant(index, poison);
      item.ordered = ordered;
      item.deadline = accepted >= 0 ? launch_deadline(accepted, 1) : -1;
      mreg[index].passing = 1;
      expect_msg(item);
      hit("release_to_successor");
      if (mreg[index].succ_shared) begin
        expect_active(index, recovery);
      end
    end else begin
      item = new_expect(XRel, index);
      item.req = lock_msg(MsgRel, mreg[index].addr, index, poison, '0);
      item.ordered = ordered;
      item.recovery = recovery;
      item.deadline = accepted >= 0 ? launch_deadline(accepted, 0) : -1;
      mreg[index].rel_out = 1;
      expect_msg(item);
      hit("release_by_rel");
    end
  endfunction

  function automatic bit lock_dup(logic [LockAddrW-1:0] addr);
    foreach (mreg[i]) begin
      if (mreg[i].addr == addr && mreg[i].st inside {MWaiting, MBackoff, MHeld, MAbandoned}) begin
        return 1;
      end
    end
    foreach (unresolved[i]) begin
      if (unresolved[i].addr == addr) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic int free_regs();
    int count;
    count = 0;
    foreach (mreg[i]) begin
      if (mreg[i].st == MFree) begin
        count++;
      end
    end
    return count - unresolved.size();
  endfunction

  // a register that turns FREE as soon as its owed GRANT or ACTIVE(k, W) is queued
  function automatic bit reg_leaving(int index);
    return mreg[index].st == MReleasing && (mreg[index].passing || mreg[index].active_owed);
  endfunction

  function automatic int passing_regs();
    int count;
    count = 0;
    foreach (mreg[i]) begin
      if (mreg[i].passing || reg_leaving(i)) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic bit launch_allowed(mwin_e st, logic [6:0] offset);
    unique case (st)
      WPending: return 0;
      WHoldLock: return offset == WinLockRel;
      WHoldRange: return offset == WinRangeEnd;
      WCollecting: return offset inside {WinRangeAdd, WinRangeBegin};
      default: return 1;
    endcase
  endfunction

  function automatic void window_done(int w, cmg_status_e code);
    mwin[w].st = WDone;
    mwin[w].code = code;
    mwin[w].poison = 0;
    mwin[w].shared = 0;
    hit($sformatf("status_%s", code.name()));
  endfunction

  function automatic void window_pending(int w, mop_e op);
    mwin[w].st = WPending;
    mwin[w].op = op;
    mwin[w].code = StPending;
    mwin[w].poison = 0;
    mwin[w].shared = 0;
  endfunction

  function automatic void expect_launch(cmg_req_flit_t flit, longint accepted);
    expect_t item;
    item = new_expect(XLaunch, -1);
    item.req = flit;
    item.ordered = 1;
    item.deadline = -1;
    expect_msg(item);
  endfunction

  // register write as the command page defines it; returns the error flag
  function automatic bit model_write(logic [RegWordW-1:0] word, logic [DataW-1:0] data,
                                     logic [7:0] strb, longint accepted);
    logic [DataW-1:0] mask;
    logic [DataW-1:0] value;
    logic [6:0] offset;
    int w;
    for (int b = 0; b < 8; b++) begin
      mask[b*8+:8] = {8{strb[b]}};
    end
    value = data & mask;
    offset = {word[3:0], 3'b000};
    w = int'(word[7:4]);

    if (word[RegWordW-1]) begin
      if (word == PageIrqStatus[PageAddrW-1:3]) begin
        mirq_status &= ~value[IrqW-1:0];
        return 0;
      end
      if (word == PageIrqEnable[PageAddrW-1:3]) begin
        if (strb[0]) begin
          mirq_enable = value[IrqW-1:0];
        end
        return 0;
      end
      hit("page_slverr");
      return 1;
    end

    if (offset == WinArg0 || offset == WinArg1) begin
      for (int b = 0; b < 8; b++) begin
        if (strb[b] && offset == WinArg0) begin
          mwin[w].arg0[b*8+:8] = data[b*8+:8];
        end
        if (strb[b] && offset == WinArg1) begin
          mwin[w].arg1[b*8+:8] = data[b*8+:8];
        end
      end
      return 0;
    end

    if (!(offset inside {WinLockAcq, WinLockRel, WinAmo, WinWaitAddr, WinRangeAdd, WinRangeBegin,
                         WinRangeEnd, WinBarrier})) begin
      hit("window_slverr");
      return 1;
    end
    if (strb == '0) begin
      hit("launch_without_strobe");
      return 0;
    end
    if (!launch_allowed(mwin[w].st, offset)) begin
      hit($sformatf("launch_refused_%s", mwin[w].st.name()));
      return 1;
    end

    unique case (offset)
      WinLockAcq: begin
        logic [LockAddrW-1:0] addr;
        bit shared;
        expect_t item;
        addr = value[LockAddrW-1:0];
        shared = value[CmdSharedBit];
        if (addr[2:0] != 0) begin
          window_done(w, StMisuse);
        end else if (lock_dup(addr)) begin
          window_done(w, StDupLock);
        end else if (free_regs() <= 0) begin
          if (passing_regs() != 0) begin
            fail("test bug: NO_NEXT is undecided while a NEXT register passes its lock on");
          end
          window_done(w, StNoNext);
        end else begin
          window_pending(w, OLock);
          mwin[w].next = -1;
          unresolved.push_back('{addr: addr, shared: shared, window: w, abandoned: 0});
          hit(shared ? "launch_acq_shared" : "launch_acq_exclusive");
          item = new_expect(XLaunch, -1);
          item.req = lock_msg(MsgAcq, addr, 0, 1'b0, '0, shared);
          item.tag_any = 1;
          item.ordered = 1;
          item.deadline = launch_deadline(accepted, 0);
          expect_msg(item);
        end
      end

      WinLockRel: begin
        if (mwin[w].st == WHoldLock) begin
          int index;
          index = mwin[w].next;
          if (mreg[index].st != MHeld) begin
            fail($sformatf("model: window %0d holds with NEXT %0d not HELD", w, index));
          end
          // the clear bit means nothing to a reader
          if (mreg[index].shared && value[CmdClearPoisonBit] && mreg[index].poison) begin
            hit("reader_clear_ignored");
          end
          release_reg(index, mreg[index].poison && (mreg[index].shared || !value[CmdClearPoisonBit]),
                      1, 0, accepted);
          window_done(w, StOk);
        end else begin
          window_done(w, StNotHeld);
        end
      end

      WinAmo, WinWaitAddr: begin
        logic [SyncAddrW-1:0] sync_addr;
        logic size64;
        cmg_amo_req_t body;
        bit misuse;
        sync_addr = value[SyncAddrW-1:0];
        size64 = value[CmdSizeBit];
        body = '0;
        body.sync_addr = sync_addr;
        body.size64 = size64;
        body.operand = mwin[w].arg0;
        misuse = (size64 ? sync_addr[2:0] != 0 : sync_addr[1:0] != 0) ||
            int'(sync_addr >> SliceSyncAddrW) >= NumSlices;
        if (offset == WinAmo) begin
          body.op = cmg_amo_op_e'(value[CmdAmoOpLsb+:4]);
          body.wake = cmg_wake_e'(value[CmdWakeLsb+:2]);
          body.compare = mwin[w].arg1;
          misuse = misuse || value[CmdAmoOpLsb+:4] > 4'(AmoCas) || value[CmdWakeLsb+:2] == 2'd3;
        end
        if (misuse) begin
          window_done(w, StMisuse);
        end else begin
          window_pending(w, offset == WinAmo ? OAmo : OWait);
          expect_launch(window_msg(
                        offset == WinAmo ? MsgAmo : MsgWait,
                        Cfg.slice_node[int'(sync_addr>>SliceSyncAddrW)],
                        w,
                        body
                        ), accepted);
        end
      end

      WinRangeAdd: begin
        logic [RangeAddrW-1:0] base;
        int domain;
        logic [DataW-1:0] size;
        bit misuse;
        cmg_range_req_t body;
        base = value[RangeAddrW-1:0];
        domain = int'(value[CmdDomainLsb+:DomainW]);
        size = mwin[w].arg0;
        misuse = size == 0 || size > 64'h1_0000_0000 ||
            ({24'b0, base} + size) > 64'h100_0000_0000 ||
            domain >= NumSlices * DomainsPerSlice ||
            (mwin[w].st == WCollecting && (domain != mwin[w].domain || mwin[w].items == 8));
        body = '0;
        if (!misuse) begin
          body.domain = DomainW'(domain);
          body.base   = base;
          body.size   = RangeSizeW'(size);
          body.count  = ItemCountW'(mwin[w].items + 1);
          expect_launch(window_msg(MsgRangeItem, Cfg.slice_node[domain/DomainsPerSlice], w, body),
                        accepted);
          mwin[w].st = WCollecting;
          mwin[w].code = StIdle;
          mwin[w].poison = 0;
          mwin[w].items++;
          mwin[w].domain = domain;
          hit("range_item");
        end else if (mwin[w].st == WCollecting) begin
          body.domain = DomainW'(mwin[w].domain);
          expect_launch(window_msg(
                        MsgRangeBegin, Cfg.slice_node[mwin[w].domain/DomainsPerSlice], w, body),
                        accepted);
          window_pending(w, ORangeAbort);
          mwin[w].items = 0;
          hit("range_abort");
        end else begin
          window_done(w, StMisuse);
        end
      end

      WinRangeBegin: begin
        cmg_range_req_t body;
        if (mwin[w].st == WCollecting) begin
          body = '0;
          body.domain = DomainW'(mwin[w].domain);
          body.count = ItemCountW'(mwin[w].items);
          expect_launch(window_msg(
                        MsgRangeBegin, Cfg.slice_node[mwin[w].domain/DomainsPerSlice], w, body),
                        accepted);
          window_pending(w, ORangeBegin);
          mwin[w].items = 0;
        end else begin
          window_done(w, StMisuse);
        end
      end

      WinRangeEnd: begin
        cmg_range_req_t body;
        if (mwin[w].st == WHoldRange) begin
          body = '0;
          body.domain = DomainW'(mwin[w].domain);
          expect_launch(window_msg(
                        MsgRangeEnd, Cfg.slice_node[mwin[w].domain/DomainsPerSlice], w, body),
                        accepted);
          window_done(w, StOk);
        end else begin
          window_done(w, StNotHeld);
        end
      end

      default: begin
        cmg_barrier_req_t body;
        int barrier;
        int members;
        barrier = int'(value[CmdBarrierLsb+:BarrierW]);
        members = int'(value[CmdMembersLsb+:MemberW]);
        if (members == 0 || members > NumTiles || barrier >= NumSlices * BarriersPerSlice) begin
          window_done(w, StMisuse);
        end else begin
          body = '0;
          body.barrier = BarrierW'(barrier);
          body.members = MemberW'(members);
          expect_launch(window_msg(MsgBarrier, Cfg.slice_node[barrier/BarriersPerSlice], w, body),
                        accepted);
          window_pending(w, OBarrier);
        end
      end
    endcase
    return 0;
  endfunction

  // register read; returns 1 when the read is held
  function automatic bit model_read(logic [RegWordW-1:0] word, output logic [DataW-1:0] data,
                                    output bit err);
    logic [6:0] offset;
    int w;
    offset = {word[3:0], 3'b000};
    w = int'(word[7:4]);
    data = '0;
    err = 0;
    if (word[RegWordW-1]) begin
      if (word == PageIrqStatus[PageAddrW-1:3]) begin
        data = DataW'(mirq_status);
      end else if (word == PageIrqEnable[PageAddrW-1:3]) begin
        data = DataW'(mirq_enable);
      end else if (word == PageTileInfo[PageAddrW-1:3]) begin
        data = DataW'(tile_id) | (DataW'(NumTiles) << 8) | (DataW'(NumWindows - 1) << 16) |
            (DataW'(NumNext - 1) << 20);
      end else begin
        err = 1;
      end
      return 0;
    end
    unique case (offset)
      WinArg0:   data = mwin[w].arg0;
      WinArg1:   data = mwin[w].arg1;
      WinStatus: data = status_word(mwin[w]);
      WinResult: data = mwin[w].result;
      WinWait: begin
        data = status_word(mwin[w]);
        return mwin[w].st == WPending;
      end
      default:   err = 1;
    endcase
    return 0;
  endfunction

  function automatic bit read_known(logic [RegWordW-1:0] word);
    logic [6:0] offset;
    int w;
    offset = {word[3:0], 3'b000};
    w = int'(word[7:4]);
    if (word[RegWordW-1]) begin
      return 1;
    end
    if (offset == WinResult) begin
      return mwin[w].result_known;
    end
    return 1;
  endfunction

  // automatic network plans
  function automatic int rand_delay(int low, int high);
    return $urandom_range(high, low);
  endfunction

  function automatic int other_tile();
    int tile;
    tile = $urandom_range(NumTiles - 1, 0);
    if (tile == int'(tile_id)) begin
      tile = (tile + 1) % NumTiles;
    end
    return tile;
  endfunction

  // the FWD that the home sends to this register, and for a writer leading readers maybe a COUNT
  function automatic void plan_fwd(int index, int base, int low, int high);
    int succ_tile;
    int succ_next;
    int delay;
    bit succ_shared;
    bit link_only;
    succ_tile = other_tile();
    succ_next = rw_net ? index : $urandom_range(NumNext - 1, 0);
    delay = base + rand_delay(low, high);
    succ_shared = 0;
    link_only = 0;
    if (rw_net) begin
      succ_shared = $urandom_range(99, 0) < reader_succ_percent;
      link_only = succ_shared && mreg[index].shared && $urandom_range(1, 0);
    end
    mreg[index].fwd_planned = 1;
    send_fwd(index, succ_tile, succ_next, delay, succ_shared, link_only);
    if (succ_shared && !mreg[index].shared && $urandom_range(99, 0) < count_percent) begin
      mreg[index].count_planned = 1;
      send_count(index, $urandom_range(NumTiles - 1, 0), other_tile(),
                 $urandom_range(NumNext - 1, 0), delay + rand_delay(0, 3 * delay_max));
    end
  endfunction

  // ACTIVATING ends on exactly one of ACTIVE_ACK or COUNT
  function automatic void plan_activating(int index);
    if (!auto_net || mreg[index].count_planned) begin
      return;
    end
    if ($urandom_range(1, 0) == 0) begin
      send_lock_rsp(MsgActiveAck, index, rand_delay(1, delay_max));
    end else begin
      mreg[index].count_planned = 1;
      send_count(index, $urandom_range(NumTiles - 1, 0), other_tile(),
                 $urandom_range(NumNext - 1, 0), rand_delay(1, delay_max));
    end
  endfunction

  function automatic void plan_acquire(int index);
    int grant_delay;
    bit handoff;
    mreg[index].fwd_planned   = 0;
    mreg[index].fwd_delivered = 0;
    mreg[index].count_planned = 0;
    if (!auto_net) begin
      return;
    end
    if ($urandom_range(99, 0) < nack_percent) begin
      send_lock_rsp(MsgNack, index, rand_delay(2, delay_max));
      return;
    end
    handoff = $urandom_range(99, 0) < handoff_percent;
    grant_delay = rand_delay(2, delay_max);
    send_grant(index, $urandom_range(99, 0) < poison_percent, handoff, grant_delay);
    if ($urandom_range(99, 0) < fwd_before_percent) begin
      plan_fwd(index, 0, 1, grant_delay);
    end else if ($urandom_range(99, 0) < fwd_after_percent) begin
      plan_fwd(index, grant_delay, 0, 4 * delay_max);
    end
  endfunction

  function automatic void plan_release(int index);
    if (!auto_net || (mreg[index].fwd_planned && !mreg[index].fwd_delivered)) begin
      return;
    end
    if ($urandom_range(99, 0) < late_fwd_percent) begin
      plan_fwd(index, 0, 1, delay_max);
    end else begin
      send_lock_rsp(MsgRelDone, index, rand_delay(1, delay_max));
    end
  endfunction

  function automatic void plan_window(cmg_req_flit_t flit);
    cmg_msg_e mtype;
    cmg_status_e status;
    int src;
    if (!auto_window) begin
      return;
    end
    src = node_tile(flit.hdr.dst);
    if ($urandom_range(99, 0) < 60) begin
      send_rsp(rsp_msg(
               MsgErrRsp, src, tile_node(tile_id), int'(flit.hdr.tag), StUnsupported, 1'b0, 1'b0, '0
               ), rand_delay(2, delay_max));
      return;
    end
    unique case (flit.hdr.mtype)
      MsgAmo: mtype = MsgAmoRsp;
      MsgWait: mtype = MsgWaitRsp;
      MsgRangeBegin: mtype = MsgRangeRsp;
      default: mtype = MsgBarrierRsp;
    endcase
    status = $urandom_range(99, 0) < 60 ? StOk : cmg_status_e'($urandom_range(5, 3));
    send_rsp(rsp_msg(
             mtype,
             src,
             tile_node(
                 tile_id
             ),
             int'(flit.hdr.tag),
             status,
             $urandom_range(
                 99, 0
             ) < 20,
             1'b0,
             {
               $urandom, $urandom
             }
             ), rand_delay(2, delay_max));
  endfunction

  // ---------------------------------------------------------------------------
  // outgoing messages against the expectations

  // An ACQ may take a register that passes its lock on, because the register turns FREE once
  // its GRANT is queued and no port shows that. The GRANT stays owed without a register.
  function automatic void detach_grant(int index);
    foreach (pool[i]) begin
      if (pool[i].kind inside {XGrant, XActive, XPass} && pool[i].index == index) begin
        pool[i].index = -1;
      end
    end
    hit("next_reused_with_grant_owed");
  endfunction

  // an optional REL of the register's last holder would have left ahead of its new ACQ
  function automatic void drop_optional_rel(int index);
    for (int i = pool.size() - 1; i >= 0; i--) begin
      if (pool[i].kind == XRel && pool[i].index == index && pool[i].optional) begin
        pool.delete(i);
        hit("optional_rel_dropped");
      end
    end
  endfunction

  function automatic bit req_matches(expect_t item, cmg_req_flit_t flit);
    cmg_req_flit_t want;
    cmg_req_flit_t got;
    want = item.req;
    got  = flit;
    if (item.tag_any) begin
      want.hdr.tag = '0;
      got.hdr.tag  = '0;
    end
    if (item.succ_either) begin
      cmg_lock_req_t body;
      body = cmg_lock_req_t'(want.payload);
      body.has_succ = 1'b0;
      want.payload = body;
      body = cmg_lock_req_t'(got.payload);
      body.has_succ = 1'b0;
      got.payload = body;
    end
    return want == got;
  endfunction

  bit verbose = 0;

  function automatic void seen_request(cmg_req_flit_t flit);
    int found;
    expect_t item;
    found = -1;
    if (verbose) begin
      $display("%0d: agent sends %s tag %0h dst %0o payload %0h", cyc, flit.hdr.mtype.name(),
               flit.hdr.tag, flit.hdr.dst, flit.payload);
    end
    foreach (pool[i]) begin
      if (!pool[i].response && req_matches(pool[i], flit)) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      foreach (pool[i]) begin
        $display("owed: %s %s tag %0h dst %0o payload %0h", pool[i].kind.name(),
                 pool[i].req.hdr.mtype.name(), pool[i].req.hdr.tag, pool[i].req.hdr.dst,
                 pool[i].req.payload);
      end
      fail($sformatf(
           "unexpected request %s tag %0h dst %0o payload %0h",
           flit.hdr.mtype.name(),
           flit.hdr.tag,
           flit.hdr.dst,
           flit.payload
           ));
    end
    item = pool[found];
    if (item.ordered) begin
      for (int i = found - 1; i >= 0; i--) begin
        if (pool[i].ordered && !pool[i].response && pool[i].optional) begin
          // an optional REL that a later launch passes was dropped, and can no longer come
          pool.delete(i);
          found--;
          hit("optional_rel_passed");
        end else if (pool[i].ordered && !pool[i].response) begin
          fail($sformatf(
               "request %s overtook an earlier launch (%s)",
               flit.hdr.mtype.name(),
               pool[i].req.hdr.mtype.name()
               ));
        end
      end
    end
    if (cyc < item.earliest) begin
      fail($sformatf("%s sent at %0d, before cycle %0d", flit.hdr.mtype.name(), cyc, item.earliest
           ));
    end
    pool.delete(found);

    unique case (flit.hdr.mtype)
      MsgAcq: begin
        int index;
        index = int'(flit.hdr.tag);
        // a new ACQ of a lock leaves behind every REL and ACTIVE of that lock owed before it
        foreach (pool[i]) begin
          cmg_lock_req_t owed;
          owed = cmg_lock_req_t'(pool[i].req.payload);
          if (pool[i].kind inside {XRel, XActive} && !pool[i].optional &&
              pool[i].serial < item.serial &&
              owed.lock_addr == flit.payload[ReqPayloadW-1-:LockAddrW]) begin
            fail($sformatf("ACQ of lock %0h sent ahead of the owed %s of that lock",
                           owed.lock_addr, pool[i].req.hdr.mtype.name()));
          end
        end
        if (item.kind == XLaunch) begin
          int u;
          u = -1;
          foreach (unresolved[i]) begin
            if (unresolved[i].addr == flit.payload[ReqPayloadW-1-:LockAddrW]) begin
              u = i;
              break;
            end
          end
          if (u < 0) begin
            fail("ACQ without a launch");
          end
          if (index >= NumNext || !(mreg[index].st == MFree || reg_leaving(index))) begin
            fail($sformatf("ACQ uses NEXT register %0d, which is not free", index));
          end
          if (reg_leaving(index)) begin
            detach_grant(index);
          end
          drop_optional_rel(index);
          mreg[index] = empty_reg();
          mreg[index].st = unresolved[u].abandoned ? MAbandoned : MWaiting;
          mreg[index].addr = unresolved[u].addr;
          mreg[index].shared = unresolved[u].shared;
          mreg[index].window = unresolved[u].window;
          mreg[index].first_inject = cyc;
          if (!unresolved[u].abandoned) begin
            mwin[unresolved[u].window].next = index;
          end
          unresolved.delete(u);
        end else if (item.optional && mreg[index].st == MFree) begin
          mreg[index].st = MAbandoned;
          hit("backoff_resend_crossed_reset");
        end else begin
          if (mreg[index].st != MBackoff) begin
            fail($sformatf("ACQ resend from NEXT %0d outside backoff", index));
          end
          mreg[index].st = MWaiting;
          hit("next_backoff_to_waiting");
        end
        plan_acquire(index);
      end
      MsgRel: begin
        int index;
        cmg_lock_req_t body;
        index = item.index;
        body  = cmg_lock_req_t'(flit.payload);
        if (index >= 0) begin
          mreg[index].rel_out = 0;
          mreg[index].rel_seen = 1;
          if (!item.optional) begin
            plan_release(index);
          end
        end
        hit(body.shared ? "rel_shared" : "rel_exclusive");
      end
      MsgActive: begin
        int index;
        cmg_lock_req_t body;
        index = item.index;
        body  = cmg_lock_req_t'(flit.payload);
        if (item.optional) begin
          hit("active_open_sent_before_count");
        end else if (index >= 0) begin
          foreach (pool[i]) begin
            if (item.strict && pool[i].kind == XGrant && pool[i].index == index) begin
              fail("ACTIVE sent ahead of the GRANT to the first reader");
            end
          end
          for (int i = pool.size() - 1; i >= 0; i--) begin
            if (pool[i].kind == XActive && pool[i].index == index && pool[i].optional) begin
              pool.delete(i);
              hit("active_open_dropped_for_count");
            end
          end
          mreg[index].active_owed = 0;
          if (item.strict && item.deadline >= 0) begin
            hit("active_next_cycle_checked");
          end
          if (body.open) begin
            hit("active_open");
            plan_activating(index);
          end else begin
            hit("active_count");
            if (!mreg[index].passing) begin
              mreg[index].st = MFree;
              mreg[index].succ_known = 0;
            end
          end
        end
      end
      MsgPurge: begin
        foreach (pool[i]) begin
          if (pool[i].kind inside {XRel, XActive} && pool[i].recovery && !pool[i].optional) begin
            fail($sformatf("PURGE sent before the %s of a lock held at the tile reset",
                           pool[i].req.hdr.mtype.name()));
          end
        end
        for (int k = pool.size() - 1; k >= 0; k--) begin
          if (pool[k].kind == XResend && pool[k].optional) begin
            pool.delete(k);
          end
        end
        rec_purges_left--;
        rec_done_left++;
        if (auto_purge) begin
          send_rsp(rsp_msg(
                   MsgPurgeDone,
                   node_tile(flit.hdr.dst),
                   tile_node(
                       tile_id
                   ),
                   0,
                   StOk,
                   1'b0,
                   1'b0,
                   '0
                   ), rand_delay(1, delay_max));
        end
        hit("purge");
      end
      MsgStat: hit("stat");
      MsgWakeReturn: hit("wake_return");
      MsgAmo, MsgWait, MsgRangeBegin, MsgBarrier: plan_window(flit);
      default: ;
    endcase
  endfunction

  function automatic void seen_response(cmg_rsp_flit_t flit);
    int found;
    expect_t item;
    found = -1;
    foreach (pool[i]) begin
      if (pool[i].response && pool[i].rsp == flit) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf(
           "unexpected response %s tag %0h dst %0o payload %0h",
           flit.hdr.mtype.name(),
           flit.hdr.tag,
           flit.hdr.dst,
           flit.payload
           ));
    end
    item = pool[found];
    if (item.ordered) begin
      for (int i = 0; i < found; i++) begin
        if (pool[i].ordered && pool[i].response) begin
          fail("handoff GRANT overtook an earlier one");
        end
      end
    end
    pool.delete(found);
    if (item.kind == XPass) begin
      hit("reader_pass_sent");
    end else if (item.index < 0) begin
      hit("grant_after_next_reused");
    end else begin
      mreg[item.index].passing = 0;
      if (!mreg[item.index].active_owed && mreg[item.index].st != MActivating) begin
        mreg[item.index].st = MFree;
        mreg[item.index].succ_known = 0;
        hit("next_releasing_to_free_by_grant");
      end
      // the ACTIVE follows in the next cycle
      foreach (pool[i]) begin
        if (pool[i].kind == XActive && pool[i].index == item.index && pool[i].strict) begin
          pool[i].earliest = cyc + 1;
          pool[i].deadline = cyc + 1;
        end
      end
      // A REL queued before the FWD arrived may still leave after the GRANT, because nothing
      // takes it back, and the home drops a REL from a register that is no longer TAIL.
      foreach (pool[i]) begin
        if (pool[i].kind == XRel && pool[i].index == item.index) begin
          if (!pool[i].optional) begin
            fail("GRANT to the successor sent ahead of a REL that was owed");
          end
          hit("optional_rel_owed_after_grant");
        end
      end
    end
    // a successor in this tile gets the GRANT back through the network
    if (node_tile(flit.hdr.dst) == int'(tile_id)) begin
      send_rsp(flit, rand_delay(2, 6));
      hit("self_handoff");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // incoming messages

  // a writer leading a reader group learns the group's size and drain writer
  function automatic void deliver_count(int index, cmg_fwd_t body);
    expect_t item;
    if (mreg[index].shared || !mreg[index].succ_known || !mreg[index].succ_shared ||
        mreg[index].count_parked) begin
      fail($sformatf("test bug: COUNT to NEXT %0d, which leads no reader group", index));
    end
    mreg[index].count_parked = 1;
    mreg[index].count_size = int'(body.group_size);
    mreg[index].drain_tile = int'(body.succ_tile);
    mreg[index].drain_next = int'(body.succ_next);
    unique case (mreg[index].st)
      MWaiting, MHeld, MAbandoned: hit($sformatf("count_parked_in_%s", mreg[index].st.name()));
      MActivating: begin
        // an ACTIVE(open) still queued may leave first or not at all
        foreach (pool[i]) begin
          if (pool[i].kind == XActive && pool[i].index == index) begin
            pool[i].optional = 1;
            pool[i].deadline = -1;
            hit("count_while_active_open_owed");
          end
        end
        item = new_expect(XActive, index);
        item.req = active_msg(mreg[index].addr, index, mreg[index].poison, 1'b0,
                              mreg[index].count_size, mreg[index].drain_tile,
                              mreg[index].drain_next);
        expect_msg(item);
        mreg[index].active_owed = 1;
        mreg[index].st = MReleasing;
        hit("count_ends_activating");
      end
      default: fail($sformatf("test bug: COUNT to NEXT %0d in %s", index, mreg[index].st.name()));
    endcase
  endfunction

  function automatic void deliver_fwd(cmg_fwd_flit_t flit);
    int index;
    cmg_fwd_t body;
    if (verbose) begin
      $display("%0d: deliver %s tag %0h payload %0h", cyc, flit.hdr.mtype.name(), flit.hdr.tag,
               flit.payload);
    end
    index = int'(flit.hdr.tag[NextW-1:0]);
    body = cmg_fwd_t'(flit.payload);
    if (flit.hdr.mtype == MsgCount) begin
      deliver_count(index, body);
      return;
    end
    mreg[index].fwd_delivered = 1;
    if (body.link_only && (!body.succ_shared || !mreg[index].shared)) begin
      fail("test bug: link-only FWD to a writer or naming a writer");
    end
    if (mreg[index].shared) begin
      hit(body.link_only ? "reader_fwd_link_only" :
          body.succ_shared ? "reader_fwd_reader" : "reader_fwd_writer");
    end else if (body.succ_shared) begin
      hit("writer_fwd_reader");
    end
    unique case (mreg[index].st)
      MWaiting, MHeld, MAbandoned: begin
        if (mreg[index].succ_known) begin
          fail("test bug: second FWD");
        end
        mreg[index].succ_known  = 1;
        mreg[index].succ_tile   = int'(body.succ_tile);
        mreg[index].succ_next   = int'(body.succ_next);
        mreg[index].succ_shared = body.succ_shared;
        mreg[index].succ_link   = body.link_only;
        hit($sformatf("fwd_in_%s", mreg[index].st.name()));
        if (mreg[index].shared && mreg[index].st == MHeld && reader_may_pass(index)) begin
          reader_pass(index, 0);
          hit("reader_pass_on_fwd_held");
        end
      end
      MReleasing: begin
        expect_t item;
        if (mreg[index].passing) begin
          fail("test bug: FWD while the GRANT is owed");
        end
        mreg[index].succ_known  = 1;
        mreg[index].succ_tile   = int'(body.succ_tile);
        mreg[index].succ_next   = int'(body.succ_next);
        mreg[index].succ_shared = body.succ_shared;
        mreg[index].succ_link   = body.link_only;
        if (mreg[index].shared) begin
          // A REL still queued stays owed, and either value of has_succ is accepted for it,
          // because the register may build it before or after taking the FWD.
          foreach (pool[i]) begin
            if (pool[i].kind == XRel && pool[i].index == index) begin
              pool[i].succ_either = 1;
              pool[i].index = -1;
            end
          end
          hit_either(mreg[index].rel_seen, "reader_fwd_after_rel_sent",
                     "reader_fwd_before_rel_sent");
          mreg[index].rel_out = 0;
          if (reader_may_pass(index)) begin
            reader_pass(index, 1);
            hit("reader_pass_on_fwd_releasing");
          end else begin
            mreg[index].st = MFree;
            mreg[index].succ_known = 0;
            hit("reader_freed_by_fwd");
          end
        end else begin
          foreach (pool[i]) begin
            if (pool[i].kind == XRel && pool[i].index == index) begin
              pool[i].optional = 1;
            end
          end
          hit_either(mreg[index].rel_seen, "fwd_after_rel_sent", "fwd_before_rel_sent");
          item = new_expect(XGrant, index);
          item.response = 1;
          item.rsp = successor_grant(index, mreg[index].poison);
          mreg[index].passing = 1;
          expect_msg(item);
          if (body.succ_shared) begin
            expect_active(index, 0);
          end
        end
      end
      default: fail($sformatf("test bug: FWD to NEXT %0d in %s", index, mreg[index].st.name()));
    endcase
  endfunction

  function automatic void deliver_rsp(cmg_rsp_flit_t flit);
    cmg_rsp_t body;
    if (verbose) begin
      $display("%0d: deliver %s tag %0h payload %0h (agent state %0d)", cyc, flit.hdr.mtype.name(),
               flit.hdr.tag, flit.payload, `CORE.u_next.regs_q[flit.hdr.tag[NextW-1:0]].state);
    end
    body = cmg_rsp_t'(flit.payload);
    if (flit.hdr.mtype inside {MsgGrant, MsgRelDone, MsgNack, MsgActiveAck}) begin
      int index;
      index = int'(flit.hdr.tag[NextW-1:0]);
      unique case (flit.hdr.mtype)
        MsgGrant: begin
          if (body.handoff) begin
            expect_t item;
            item = new_expect(XStat, index);
            item.req = lock_msg(MsgStat, mreg[index].addr, index, 1'b0,
                                StatW'(cyc - mreg[index].first_inject));
            expect_msg(item);
          end
          if (mreg[index].st == MWaiting) begin
            int w;
            w = mreg[index].window;
            mreg[index].st = MHeld;
            mreg[index].poison = body.poison;
            mwin[w].st = WHoldLock;
            mwin[w].code = StOk;
            mwin[w].poison = body.poison;
            mwin[w].shared = mreg[index].shared;
            hit("next_waiting_to_held");
            if (mreg[index].shared) begin
              hit("reader_granted");
              if (reader_may_pass(index)) begin
                reader_pass(index, 0);
                hit("reader_pass_on_grant");
              end
            end
            hit_either(mreg[index].succ_known, "grant_after_fwd", "grant_before_fwd");
            if (body.poison) begin
              hit("grant_poisoned");
            end
            if (mread.valid && mread.held && mread.window == w) begin
              held_complete_at = cyc;
            end
          end else if (mreg[index].st == MAbandoned && mreg[index].shared) begin
            mreg[index].poison = body.poison;
            if (reader_may_pass(index)) begin
              reader_pass(index, 0);
              hit("reader_pass_on_abandoned_grant");
            end
            release_reg(index, body.poison, 0, 0, -1);
            hit("reader_abandoned_released");
          end else if (mreg[index].st == MAbandoned) begin
            release_reg(index, body.poison || csr.poison_policy, 0, 0, -1);
            hit("next_abandoned_to_releasing");
          end else begin
            fail($sformatf("test bug: GRANT to NEXT %0d in %s", index, mreg[index].st.name()));
          end
        end
        MsgRelDone: begin
          if (mreg[index].st != MReleasing || !mreg[index].rel_seen || mreg[index].passing) begin
            fail("test bug: REL_DONE out of place");
          end
          mreg[index].st = MFree;
          mreg[index].succ_known = 0;
          hit("next_releasing_to_free_by_rel_done");
        end
        MsgActiveAck: begin
          if (mreg[index].st != MActivating || mreg[index].active_owed) begin
            fail("test bug: ACTIVE_ACK out of place");
          end
          if (mreg[index].passing) begin
            mreg[index].st = MReleasing;
          end else begin
            mreg[index].st = MFree;
            mreg[index].succ_known = 0;
          end
          hit("activating_to_free_by_ack");
        end
        default: begin
          if (mreg[index].st == MWaiting) begin
            expect_t item;
            mreg[index].st = MBackoff;
            item = new_expect(XResend, index);
            item.req = lock_msg(MsgAcq, mreg[index].addr, index, 1'b0, '0, mreg[index].shared);
            item.earliest = cyc + longint'(csr.nack_backoff);
            if (budget_checks && req_stall_percent == 0 && !req_block) begin
              item.deadline = cyc + longint'(csr.nack_backoff) + 4;
            end
            expect_msg(item);
            hit("next_waiting_to_backoff");
          end else if (mreg[index].st == MAbandoned) begin
            mreg[index].st = MFree;
            hit("next_abandoned_to_free_by_nack");
          end else begin
            fail("test bug: NACK out of place");
          end
        end
      endcase
      return;
    end

    if (flit.hdr.mtype == MsgPurgeDone) begin
      rec_done_left--;
      if (rec_done_left < 0) begin
        fail("test bug: PURGE_DONE without PURGE");
      end
      return;
    end

    // window responses
    begin
      int w;
      w = int'(flit.hdr.tag[WindowW-1:0]);
      if (flit.hdr.tag[TagW-1-:GenW] != mgen || rec_active) begin
        hit_either(rec_active, "answer_dropped_in_recovery", "old_generation_dropped");
        if (flit.hdr.mtype == MsgWaitRsp && body.wake_one) begin
          expect_t item;
          cmg_wake_info_t info;
          cmg_amo_req_t view;
          info = cmg_wake_info_t'(body.data[$bits(cmg_wake_info_t)-1:0]);
          view = '0;
          view.sync_addr = info.sync_addr;
          view.size64 = info.size64;
          view.op = AmoLoad;
          view.wake = WakeOne;
          item = new_expect(XWake, -1);
          item.req = '0;
          item.req.hdr.mtype = MsgWakeReturn;
          item.req.hdr.dst = Cfg.slice_node[int'(info.sync_addr >> SliceSyncAddrW)];
          item.req.hdr.src = tile_id;
          item.req.hdr.tag = flit.hdr.tag;
          item.req.payload = view;
          item.ordered = 1;
          expect_msg(item);
          hit("wake_one_returned");
        end
        return;
      end
      if (mwin[w].st != WPending) begin
        fail("test bug: response to a window that is not pending");
      end
      mwin[w].st = WDone;
      mwin[w].code = body.status;
      mwin[w].poison = body.poison;
      mwin[w].result = body.data;
      mwin[w].result_known = 1;
      if (mwin[w].op == ORangeAbort) begin
        mwin[w].code = StMisuse;
      end else if (mwin[w].op == ORangeBegin && flit.hdr.mtype == MsgRangeRsp &&
                   body.status == StOk) begin
        mwin[w].st = WHoldRange;
        hit("range_held");
      end
      hit($sformatf("window_rsp_%s", flit.hdr.mtype.name()));
      if (mread.valid && mread.held && mread.window == w) begin
        held_complete_at = cyc;
      end
    end
  endfunction

  // tile reset
  function automatic void model_clear();
    if (verbose) begin
      $display("%0d: tile reset", cyc);
    end
    mgen++;
    foreach (mwin[w]) begin
      mwin[w].st = WIdle;
      mwin[w].code = StIdle;
      mwin[w].poison = 0;
      mwin[w].items = 0;
      mwin[w].arg0 = '0;
      mwin[w].arg1 = '0;
    end
    mirq_status = '0;
    mirq_enable = '0;
    mread = '{default: 0};

    foreach (mreg[i]) begin
      hit($sformatf("reset_in_%s", mreg[i].st.name()));
      if (mreg[i].st != MFree) begin
        hit($sformatf("reset_in_%s_%s", mreg[i].st.name(), mreg[i].shared ? "reader" : "writer"));
      end
      if (mreg[i].passing) begin
        hit("reset_while_passing");
      end
      unique case (mreg[i].st)
        MHeld: begin
          hit_either(csr.poison_policy, "reset_held_poison_policy", "reset_held_release_policy");
          if (mreg[i].shared) begin
            release_reg(i, mreg[i].poison, 0, 1, -1);
          end else begin
            release_reg(i, mreg[i].poison || csr.poison_policy, 0, 1, -1);
          end
          hit("next_held_to_releasing_by_reset");
        end
        MWaiting: begin
          mreg[i].st = MAbandoned;
          hit("next_waiting_to_abandoned");
        end
        MBackoff: begin
          // the resend may already be on its way, which leaves the register
          // ABANDONED instead; it can only leave ahead of the PURGE
          mreg[i].st = MFree;
          for (int k = pool.size() - 1; k >= 0; k--) begin
            if (pool[k].kind == XResend && pool[k].index == i) begin
              pool[k].optional = 1;
              pool[k].deadline = -1;
            end
          end
          hit("next_backoff_to_free");
        end
        default: ;
      endcase
    end
    foreach (unresolved[u]) begin
      unresolved[u].abandoned = 1;
    end
    // a reset while the port is still closed extends the running sequence
    if (rec_active && !`CORE.enable_o) begin
      hit("reset_during_recovery");
      return;
    end

    // ACTIVEs queued before the reset leave ahead of its PURGEs
    foreach (pool[i]) begin
      if (pool[i].kind == XActive && !pool[i].optional && !pool[i].recovery) begin
        pool[i].recovery = 1;
        hit("reset_with_active_owed");
      end
    end
    rec_active = 1;
    rec_started_at = cyc;
    rec_purges_left += NumSlices;
    for (int s = 0; s < NumSlices; s++) begin
      expect_t item;
      cmg_req_flit_t flit;
      flit = '0;
      flit.hdr.mtype = MsgPurge;
      flit.hdr.dst = Cfg.slice_node[s];
      flit.hdr.src = tile_id;
      item = new_expect(XPurge, -1);
      item.req = flit;
      item.kind = XPurge;
      expect_msg(item);
    end
  endfunction

  function automatic bit wake_owed();
    foreach (pool[i]) begin
      if (pool[i].kind == XWake) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit recovery_open();
    return rec_active && (rec_purges_left != 0 || rec_done_left != 0 || clear);
  endfunction

  // ---------------------------------------------------------------------------
  // per-cycle model step, at every clock edge

  // internal register bus, watched in both builds
  wire m_wr_fire = `CORE.reg_wr_valid_i && `CORE.reg_wr_ready_o;
  wire m_rd_fire = `CORE.reg_rd_valid_i && `CORE.reg_rd_ready_o;
  wire m_rd_rsp_fire = `CORE.reg_rd_rsp_valid_o && `CORE.reg_rd_rsp_ready_i;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_q <= clear;
    end else begin
      clear_q <= clear;

      // read responses
      if (mread.valid && mread.held && !mread.released && (mwin[mread.window].st != WPending ||
                                                           (mirq_status & mirq_enable) != 0)) begin
        mread.released = 1;
        mread.data = status_word(mwin[mread.window]);
        mread.err = 0;
        hit_either(mwin[mread.window].st == WPending, "wait_read_irq_release",
                   "wait_read_complete");
        if (!`CORE.reg_rd_rsp_valid_o) begin
          fail("held WAIT read not released in the cycle after its window completed");
        end
      end
`ifndef AGENT_TILE
      if (`CORE.wait_held_o != (mread.valid && mread.held && !mread.released)) begin
        fail("wait_held differs from the held WAIT read");
      end
`endif
      if (mread.valid && !mread.held && cyc == mread.accepted + 1 && !`CORE.reg_rd_rsp_valid_o)
      begin
        fail("read response not presented the cycle after the read");
      end
      if (m_rd_rsp_fire) begin
        if (!mread.valid || (mread.held && !mread.released)) begin
          fail("read response without a read that is due");
        end
        if ((!mread.unknown && mread.data !== `CORE.reg_rd_rsp_o.data) ||
            mread.err !== `CORE.reg_rd_rsp_o.err) begin
          fail($sformatf(
               "read data %0h err %0d, expected %0h err %0d",
               `CORE.reg_rd_rsp_o.data,
               `CORE.reg_rd_rsp_o.err,
               mread.data,
               mread.err
               ));
        end
        last_rd_data = `CORE.reg_rd_rsp_o.data;
        last_rd_err  = mread.err;
        rd_done_count++;
        mread.valid = 0;
      end

      // write responses
      if (`CORE.reg_wr_done_o != wr_pending) begin
        fail("write done pulse missing or extra");
      end
      if (wr_pending && `CORE.reg_wr_err_o != wr_pending_err) begin
        fail($sformatf("write error %0d, expected %0d", `CORE.reg_wr_err_o, wr_pending_err));
      end
      if (wr_pending) begin
        wr_err_log.push_back(wr_pending_err);
        last_wr_err = wr_pending_err;
        wr_done_count++;
      end
      wr_pending = 0;

      // messages from the agent
      if (req_valid && req_ready) begin
        seen_request(req_flit);
      end
      if (rsp_out_valid && rsp_out_ready) begin
        seen_response(rsp_out_flit);
      end

`ifdef AGENT_TILE
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        w_handshakes.push_back(cyc);
      end
`endif

      // register accesses, a read in the cycle of a write sees the state before it
      if (m_rd_fire) begin
        logic [DataW-1:0] data;
        bit err;
        bit held;
        held = model_read(`CORE.reg_rd_i.word, data, err);
        if (verbose) begin
          $display("%0d: read %0h expects %0h err %0d held %0d", cyc,
                   PageAddrW'(`CORE.reg_rd_i.word) << 3, data, err, held);
        end
        mread = '{default: 0};
        mread.valid = 1;
        mread.held = held;
        mread.window = int'(`CORE.reg_rd_i.word[7:4]);
        mread.accepted = cyc;
        mread.data = data;
        mread.err = err;
        if (!read_known(`CORE.reg_rd_i.word)) begin
          mread.unknown = 1;
          hit("read_of_unknown_data");
        end
        if (held) begin
          hit("wait_read_held");
        end
      end

      if (m_wr_fire) begin
        if (verbose) begin
          $display("%0d: write %0h data %0h strb %0h", cyc, PageAddrW'(`CORE.reg_wr_i.word) << 3,
                   `CORE.reg_wr_i.data, `CORE.reg_wr_i.strb);
        end
        wr_pending = 1;
        wr_pending_err =
            model_write(`CORE.reg_wr_i.word, `CORE.reg_wr_i.data, `CORE.reg_wr_i.strb, cyc);
`ifdef AGENT_TILE
        void'(w_handshakes.pop_front());
`endif
      end
      // interrupt status
      mirq_status[IrqDoorbell] |= doorbell;
      mirq_status[IrqError] |= err_irq;

      // deliveries
      if (fwd_valid) begin
        if (!fwd_ready) begin
          fail("forward input not ready");
        end
        deliver_fwd(fwd_flit);
      end
      if (rsp_in_valid) begin
        if (!rsp_in_ready) begin
          fail("response input not ready");
        end
        deliver_rsp(rsp_in_flit);
      end

      // tile reset
      if (clear && !clear_q) begin
        model_clear();
      end
      if (clear) begin
        mirq_status = '0;
        mirq_enable = '0;
        if (`CORE.reg_wr_ready_o || `CORE.reg_rd_ready_o) begin
          fail("register bus ready during the tile reset");
        end
      end

      // port enable follows the recovery sequence
      if (recovery_open() && cyc > rec_started_at && `CORE.enable_o) begin
        fail("port enabled before recovery ended");
      end
      if (rec_active && !recovery_open()) begin
        if (rec_complete_at < 0) begin
          rec_complete_at = cyc;
        end
        // the port also waits until every WAKE_RETURN has left the agent
        if (wake_owed()) begin
          rec_complete_at = cyc;
        end
        if (`CORE.enable_o) begin
          rec_active = 0;
          hit("recovery_done");
        end else if (cyc > rec_complete_at + 3) begin
          fail("port not enabled after recovery ended");
        end
      end else begin
        rec_complete_at = -1;
      end

      // deadlines
      foreach (pool[i]) begin
        if (pool[i].deadline >= 0 && cyc > pool[i].deadline) begin
          fail($sformatf(
               "%s (%s) missed its cycle budget (deadline %0d)",
               pool[i].response ? pool[i].rsp.hdr.mtype.name() : pool[i].req.hdr.mtype.name(),
               pool[i].kind.name(),
               pool[i].deadline
               ));
        end
      end

`ifdef AGENT_TILE
      // GRANT ejection in cycle g: RVALID or wake by g + 2
      if (held_complete_at >= 0 && cyc == held_complete_at + 2) begin
        if (!(axi_rsp.r_valid || wake)) begin
          fail("held WAIT read: neither RVALID nor wake two cycles after completion");
        end
        hit("held_read_budget_checked");
        held_complete_at = -1;
      end
`endif
    end
  end

`ifdef AGENT_TILE
  always @(posedge clk) begin
    if (verbose) begin
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        $display("%0d: AR addr %0h len %0d", cyc, axi_req.ar.addr, axi_req.ar.len);
      end
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        $display("%0d: R data %0h resp %0d", cyc, axi_rsp.r.data, axi_rsp.r.resp);
      end
    end
  end
`endif

  // lease records and rises of the interrupt line
  cmg_err_rec_t lease_records[$];
  longint lease_record_at[$];
  longint irq_rises[$];
  logic irq_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= irq;
      if (irq && !irq_q) begin
        irq_rises.push_back(cyc);
      end
      if (err_valid && err_ready) begin
        lease_records.push_back(err_rec);
        lease_record_at.push_back(cyc);
        if (verbose) begin
          $display("%0d: lease record %0h", cyc, err_rec);
        end
      end
    end
  end

  // NEXT register transitions seen inside the agent
  int next_state_q[NumNext];
  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < NumNext; i++) begin
        int now;
        now = int'(`CORE.u_next.regs_q[i].state);
        if (now != next_state_q[i]) begin
          hit($sformatf("rtl_next_%0d_to_%0d", next_state_q[i], now));
        end
        next_state_q[i] = now;
      end
    end
  end

  `include "agent_bus.svh"
  `include "agent_tests.svh"

  // ---------------------------------------------------------------------------
  // run

  initial begin
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "smoke";
    end
    if (!$value$plusargs("tile=%d", tile_id)) begin
      tile_id = LargeBuild ? TileIdW'(45) : TileIdW'(5);
    end
    csr = '0;
    csr.nack_backoff = NackBackoffReset;
    clear = 1'b0;
    doorbell = 1'b0;
    err_irq = 1'b0;
    bus_init();
    model_reset();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    foreach (next_state_q[i]) begin
      next_state_q[i] = 0;
    end
    $display("test %s seed %0d tile %0d large build %0d", test_name, seed, tile_id, LargeBuild);
    run_test(test_name);
    settle(2000);
    report_cover();
`ifdef AGENT_TILE
    if (u_axi.protocol_errors != 0) begin
      fail($sformatf("%0d AXI protocol errors seen by the driver", u_axi.protocol_errors));
    end
`endif
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    wait (cyc > MaxCycles);
    fail("watchdog");
  end

endmodule
