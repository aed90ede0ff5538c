module tb_barrier #(
    parameter bit Large   = 1'b0,
    parameter bit Reduced = 1'b0
);

  import cmg_pkg::*;

  localparam cmg_cfg_t Cfg = Large ? CmgCfgLarge : Reduced ? CmgCfgReduced : CmgCfgSmall;
  localparam int unsigned NumTiles = Cfg.num_tiles;
  localparam int unsigned Barriers = Cfg.barriers;
  localparam int unsigned SliceId = 1;
  localparam cmg_node_t SliceNode = Cfg.slice_node[SliceId];
  localparam int unsigned FirstBarrier = SliceId * BarriersPerSlice;
  localparam int unsigned SingleLatency = 3;

  `include "cmg_unit_tb.svh"

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      fail("watchdog");
    end
  end

  // device under test
  logic             req_valid;
  logic             req_ready;
  cmg_req_flit_t    req_flit;
  logic             rsp_valid;
  logic             rsp_ready;
  cmg_rsp_flit_t    rsp_flit;
  logic             purge_done;
  cmg_slice_event_t unit_event;

  cmg_barrier #(
      .Cfg       (Cfg),
      .req_flit_t(cmg_req_flit_t),
      .rsp_flit_t(cmg_rsp_flit_t)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .slice_id_i  (SliceIdW'(SliceId)),
      .node_i      (SliceNode),
      .req_valid_i (req_valid),
      .req_ready_o (req_ready),
      .req_i       (req_flit),
      .rsp_valid_o (rsp_valid),
      .rsp_ready_i (rsp_ready),
      .rsp_o       (rsp_flit),
      .purge_done_o(purge_done),
      .event_o     (unit_event)
  );

  // reference model, applied in the order the unit accepts requests

  typedef struct {
    int              tile;
    int              index;
    logic [TagW-1:0] tag;
    cmg_status_e     status;
    bit              sense;
    longint          seq;
    longint          taken;
  } expect_t;

  int                 model_members      [Barriers];
  bit                 model_sense        [Barriers];
  int                 model_tiles        [Barriers] [$];
  logic    [TagW-1:0] model_tags         [Barriers] [$];
  expect_t            expected           [NumTiles] [$];
  int                 outstanding;
  longint             purge_seq          [       $];
  longint             accept_seq;
  longint             model_episodes;
  longint             seen_episodes;
  longint             seen_ok;
  longint             seen_misuse;
  longint             early_arrivals;
  longint             early_own_arrivals;

  function automatic void expect_answer(int tile, int index, logic [TagW-1:0] tag,
                                        cmg_status_e status);
    expect_t item;
    item.tile = tile;
    item.index = index;
    item.tag = tag;
    item.status = status;
    item.sense = model_sense[index];
    item.seq = accept_seq;
    item.taken = cycle;
    expected[tile].push_back(item);
    outstanding++;
  endfunction

  // an arrival taken while releases of the previous episode are still owed
  function automatic void note_early_arrival(int tile, int index);
    bit any;
    bit own;
    for (int t = 0; t < NumTiles; t++) begin
      foreach (expected[t][i]) begin
        if (expected[t][i].index == index && expected[t][i].status == StOk) begin
          any = 1'b1;
          own |= t == tile;
        end
      end
    end
    early_arrivals += any;
    early_own_arrivals += own;
  endfunction

  function automatic void model_clear();
    for (int index = 0; index < Barriers; index++) begin
      model_tiles[index].delete();
      model_tags[index].delete();
      model_sense[index] = 1'b0;
    end
    for (int t = 0; t < NumTiles; t++) begin
      expected[t].delete();
    end
    outstanding = 0;
    purge_seq.delete();
  endfunction

  function automatic void model_arrive(int tile, logic [TagW-1:0] tag, int barrier, int members);
    int index;
    bit misuse;
    // the id keeps its stride, and a build with fewer barriers ignores the bits above
    index  = barrier % Barriers;
    misuse = members == 0 || members > NumTiles || barrier / BarriersPerSlice != SliceId;
    if (!misuse && model_tiles[index].size() > 0) begin
      misuse = members != model_members[index];
      foreach (model_tiles[index][i]) begin
        if (model_tiles[index][i] == tile) begin
          misuse = 1'b1;
        end
      end
    end
    if (misuse) begin
      expect_answer(tile, index, tag, StMisuse);
      return;
    end
    note_early_arrival(tile, index);
    model_members[index] = members;
    model_tiles[index].push_back(tile);
    model_tags[index].push_back(tag);
    if (model_tiles[index].size() == members) begin
      foreach (model_tiles[index][i]) begin
        expect_answer(model_tiles[index][i], index, model_tags[index][i], StOk);
      end
      model_tiles[index].delete();
      model_tags[index].delete();
      model_sense[index] = !model_sense[index];
      model_episodes++;
    end
  endfunction

  function automatic void model_purge(int tile);
    for (int index = 0; index < Barriers; index++) begin
      for (int i = model_tiles[index].size() - 1; i >= 0; i--) begin
        if (model_tiles[index][i] == tile) begin
          model_tiles[index].delete(i);
          model_tags[index].delete(i);
        end
      end
    end
    purge_seq.push_back(accept_seq);
  endfunction

  // request driver
  cmg_req_flit_t send_queue    [$];
  int            gap_percent;
  int            ready_percent;
  longint        first_accept;
  longint        last_accept;
  longint        accepts;
  bit            req_taken;
  bit            present_now;
  bit            first_after_reset;
  int            release_run;
  int            longest_run;
  int            resets;
  longint        latency_min;
  longint        latency_max;

  function automatic cmg_req_flit_t make_req(cmg_msg_e mtype, int tile, int tag, int barrier,
                                             int members);
    cmg_barrier_req_t payload;
    payload = '0;
    if (mtype == MsgBarrier) begin
      payload.barrier = BarrierW'(barrier);
      payload.members = MemberW'(members);
    end
    return request_flit(mtype, tile, tag, payload);
  endfunction

  task automatic arrive(int tile, int tag, int barrier, int members);
    send_queue.push_back(make_req(MsgBarrier, tile, tag, barrier, members));
  endtask

  task automatic purge(int tile);
    send_queue.push_back(make_req(MsgPurge, tile, 0, 0, 0));
  endtask

  always @(posedge clk) begin
    cmg_barrier_req_t view;
    view = cmg_barrier_req_t'(req_flit.payload);
    if (first_after_reset) begin
      if (!(rst_n && req_valid && req_ready)) begin
        fail("no request taken in the first cycle after reset");
      end
      first_after_reset = 1'b0;
    end
    req_taken = rst_n && req_valid && req_ready;
    if (req_taken) begin
      accept_seq++;
      if (accepts == 0) begin
        first_accept = cycle;
      end
      last_accept = cycle;
      accepts++;
      if (req_flit.hdr.mtype == MsgPurge) begin
        model_purge(int'(req_flit.hdr.src));
      end else begin
        model_arrive(int'(req_flit.hdr.src), req_flit.hdr.tag, int'(view.barrier),
                     int'(view.members));
      end
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else if (!req_valid || req_taken) begin
      req_valid <= 1'b0;
      if (send_queue.size() > 0 && (present_now || $urandom_range(99) >= gap_percent)) begin
        req_flit  <= send_queue.pop_front();
        req_valid <= 1'b1;
      end
    end
    present_now = 1'b0;
    rsp_ready <= $urandom_range(99) < ready_percent;
  end

  // monitors
  always @(posedge clk) begin
    cmg_slice_event_t others;
    others = unit_event;
    others.barrier = 1'b0;
    if (rst_n && rsp_valid && rsp_ready) begin
      check_rsp(rsp_flit);
      release_run++;
      longest_run = release_run > longest_run ? release_run : longest_run;
    end else begin
      release_run = 0;
    end
    if (rst_n && purge_done) begin
      check_purge_done();
    end
    if (rst_n && unit_event.barrier) begin
      seen_episodes++;
    end
    if (rst_n && others != '0) begin
      fail("barrier unit drove another event field");
    end
  end

  task automatic check_rsp(cmg_rsp_flit_t flit);
    cmg_rsp_t payload;
    expect_t  item;
    int       tile;
    payload = cmg_rsp_t'(flit.payload);
    tile = tile_of(flit.hdr.dst);
    if (flit.hdr.mtype != MsgBarrierRsp || flit.hdr.src != TileIdW'(tile_of(SliceNode)) ||
        tile >= NumTiles) begin
      fail($sformatf("answer type %s source %0d to tile %0d", flit.hdr.mtype.name(), flit.hdr.src,
                     tile));
    end
    if (expected[tile].size() == 0) begin
      fail($sformatf("unexpected BARRIER_RSP %s to tile %0d tag %0h", payload.status.name(), tile,
                     flit.hdr.tag));
    end
    item = expected[tile].pop_front();
    outstanding--;
    latency_min = cycle - item.taken < latency_min ? cycle - item.taken : latency_min;
    latency_max = cycle - item.taken > latency_max ? cycle - item.taken : latency_max;
    if (flit.hdr.tag != item.tag || payload.status != item.status ||
        (item.status == StOk && payload.data != DataW'(item.sense))) begin
      fail($sformatf("BARRIER_RSP to tile %0d: %s tag %0h data %0h, expected %s tag %0h sense %0d",
                     tile, payload.status.name(), flit.hdr.tag, payload.data, item.status.name(),
                     item.tag, item.sense));
    end
    if (payload.status == StOk) begin
      seen_ok++;
    end else begin
      seen_misuse++;
    end
  endtask

  // every answer accepted before the PURGE must have left
  task automatic check_purge_done();
    longint limit;
    if (purge_seq.size() == 0) begin
      fail("purge_done without a PURGE");
    end
    limit = purge_seq.pop_front();
    for (int t = 0; t < NumTiles; t++) begin
      foreach (expected[t][i]) begin
        if (expected[t][i].seq < limit) begin
          fail($sformatf("purge_done before the answer to tile %0d tag %0h", t,
                         expected[t][i].tag));
        end
      end
    end
  endtask

  task automatic drain();
    int idle;
    idle = 0;
    while (idle < 50) begin
      @(posedge clk);
      if (send_queue.size() == 0 && !req_valid && outstanding == 0 && purge_seq.size() == 0) begin
        idle++;
      end else begin
        idle = 0;
      end
    end
  endtask

  // Reset lands just after a clock edge and ends just after one, so that a request presented at
  // the next falling edge is taken on the first edge after rst_ni rises.
  task automatic reset_mid_traffic(int cycles);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    if (model_episodes - seen_episodes > 2 || seen_episodes > model_episodes) begin
      fail($sformatf("%0d episode events before reset, model released %0d", seen_episodes,
                     model_episodes));
    end
    model_episodes = seen_episodes;
    model_clear();
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    present_now = 1'b1;
    first_after_reset = 1'b1;
    resets++;
  endtask

  function automatic int random_tag();
    return $urandom_range(255);
  endfunction

  // Random traffic keeps its own view of who has arrived, so that most arrivals count and
  // episodes complete. The view ignores MISUSE and resets, which only makes misuse likelier.
  bit [NumTiles-1:0] stimulus_arrived[8];
  int                stimulus_members[8];

  function automatic void stimulus_start();
    foreach (stimulus_members[b]) begin
      stimulus_members[b] = b == 0 ? NumTiles : $urandom_range(NumTiles, 1);
      stimulus_arrived[b] = '0;
    end
  endfunction

  task automatic random_step(int purge_percent, int misuse_percent);
    int b;
    int alias_offset;
    int tile;
    b = $urandom_range(7);
    tile = $urandom_range(NumTiles - 1);
    alias_offset = 0;
    if (Barriers < BarriersPerSlice) begin
      alias_offset = Barriers * $urandom_range(BarriersPerSlice / Barriers - 1);
    end
    if ($urandom_range(99) < purge_percent) begin
      purge(tile);
      foreach (stimulus_arrived[i]) begin
        stimulus_arrived[i][tile] = 1'b0;
      end
    end else if ($urandom_range(99) < misuse_percent) begin
      int members;
      members = $urandom_range(1) ? 0 : NumTiles + 1;
      if (stimulus_arrived[b] != '0 && $urandom_range(1)) begin
        members = stimulus_members[b] % NumTiles + 1;
        if ($urandom_range(1)) begin
          members = stimulus_members[b];
          while (!stimulus_arrived[b][tile]) begin
            tile = (tile + 1) % NumTiles;
          end
        end
      end
      arrive(tile, random_tag(), FirstBarrier + b + alias_offset, members);
    end else begin
      if ($urandom_range(99) < 90) begin
        while (stimulus_arrived[b][tile]) begin
          tile = (tile + 1) % NumTiles;
        end
      end
      arrive(tile, random_tag(), FirstBarrier + b + alias_offset, stimulus_members[b]);
      stimulus_arrived[b][tile] = 1'b1;
      if ($countones(stimulus_arrived[b]) >= stimulus_members[b]) begin
        stimulus_arrived[b] = '0;
      end
    end
  endtask

  // tests

  // every tile on one barrier, in a random order, on several barriers
  task automatic test_all();
    int order[$];
    for (int round = 0; round < 6; round++) begin
      for (int b = 0; b < 4; b++) begin
        order.delete();
        for (int t = 0; t < NumTiles; t++) begin
          order.push_back(t);
        end
        order.shuffle();
        foreach (order[i]) begin
          arrive(order[i], random_tag(), FirstBarrier + b * 17, NumTiles);
        end
      end
    end
    drain();
    $display("- longest run of releases on consecutive cycles: %0d", longest_run);
    if (longest_run < NumTiles) begin
      fail("release engine did not send one release per cycle");
    end
  endtask

  // one-member episodes complete at once, one request per cycle
  task automatic test_single();
    for (int i = 0; i < 400; i++) begin
      arrive($urandom_range(NumTiles - 1), random_tag(), FirstBarrier + $urandom_range(63), 1);
    end
    drain();
    $display("- %0d requests taken in %0d cycles, answered after %0d to %0d cycles", accepts,
             last_accept - first_accept + 1, latency_min, latency_max);
    if (last_accept - first_accept + 1 > accepts + 2) begin
      fail("one-member arrivals did not run at one per cycle");
    end
    if (latency_max != SingleLatency || latency_min != SingleLatency) begin
      fail($sformatf("one-member answers should take %0d cycles", SingleLatency));
    end
  endtask

  // The first arrival of every episode follows the last one of the episode before, while the
  // engine is still sending. Tile NumTiles-1 is released last, so its early arrivals always come
  // before its own release.
  task automatic test_back_to_back();
    int order[$];
    int place[$];
    int fast;
    ready_percent = 30;
    for (int episode = 0; episode < 20; episode++) begin
      order.delete();
      for (int t = 0; t < NumTiles; t++) begin
        order.push_back(t);
      end
      order.shuffle();
      if (episode % 3 != 2) begin
        fast = episode % 3 == 0 ? NumTiles - 1 : 0;
        place = order.find_first_index(x) with (x == fast);
        order.delete(place[0]);
        order.push_front(fast);
      end
      foreach (order[i]) begin
        arrive(order[i], (episode * 7 + order[i]) % 256, FirstBarrier + 5, NumTiles);
        if (i == NumTiles / 2) begin
          arrive(1, 100 + episode % 50, FirstBarrier + 6, 2);
          arrive(2, 150 + episode % 50, FirstBarrier + 6, 2);
        end
      end
    end
    drain();
    $display("- %0d arrivals taken while their barrier was releasing, %0d before their own release",
             early_arrivals, early_own_arrivals);
    if (early_arrivals == 0 || early_own_arrivals == 0) begin
      fail("no arrival met the release engine of its barrier");
    end
  endtask

  // wrong member counts, second arrivals, counts out of range and foreign barriers
  task automatic test_misuse();
    arrive(3, 1, FirstBarrier + 9, 4);
    arrive(4, 2, FirstBarrier + 9, 5);
    arrive(3, 3, FirstBarrier + 9, 4);
    arrive(5, 4, FirstBarrier + 9, 0);
    arrive(6, 5, FirstBarrier + 9, NumTiles + 1);
    arrive(7, 6, FirstBarrier - 1, 2);
    arrive(7, 7, FirstBarrier + BarriersPerSlice, 2);
    arrive(8, 8, FirstBarrier + 9, 4);
    arrive(9, 9, FirstBarrier + 9, 4);
    arrive(10, 10, FirstBarrier + 9, 4);
    arrive(11, 11, FirstBarrier + 9, 3);
    arrive(11, 12, FirstBarrier + 9, 3);
    arrive(12, 13, FirstBarrier + 9, 3);
    arrive(13, 14, FirstBarrier + 9, 3);
    drain();
    if (seen_misuse != 7) begin
      fail($sformatf("%0d MISUSE answers, expected 7", seen_misuse));
    end
  endtask

  // a purged member leaves the episode, which then waits for m distinct tiles
  task automatic test_purge();
    arrive(1, 1, FirstBarrier + 2, 3);
    arrive(2, 2, FirstBarrier + 2, 3);
    arrive(1, 3, FirstBarrier + 3, 2);
    purge(1);
    arrive(3, 4, FirstBarrier + 2, 3);
    arrive(4, 5, FirstBarrier + 3, 5);
    arrive(7, 9, FirstBarrier + 2, 4);
    arrive(1, 6, FirstBarrier + 2, 3);
    purge(4);
    arrive(5, 7, FirstBarrier + 3, 2);
    arrive(6, 8, FirstBarrier + 3, 2);
    ready_percent = 20;
    for (int t = 0; t < NumTiles; t++) begin
      arrive(t, t, FirstBarrier + 4, NumTiles);
    end
    purge(NumTiles - 1);
    purge(0);
    drain();
  endtask

  // random arrivals with a few member counts, purges and backpressure
  task automatic test_random();
    gap_percent   = 20;
    ready_percent = 60;
    stimulus_start();
    for (int i = 0; i < 3000; i++) begin
      random_step(2, 3);
    end
    drain();
  endtask

  // Episodes of one barrier pile up behind a stalled output, so that an arrival meets the tag row
  // of the episode two before it while that row still owes releases.
  task automatic test_tag_rows();
    int     tile;
    longint holds;
    holds = 0;
    for (int round = 0; round < 8; round++) begin
      ready_percent = 0;
      for (int episode = 0; episode < 4; episode++) begin
        for (int member = 0; member < 3; member++) begin
          tile = (episode * 3 + member + round * 5) % NumTiles;
          arrive(tile, random_tag(), FirstBarrier + 7, 3);
        end
      end
      arrive(round % NumTiles, random_tag(), FirstBarrier + 8, 1);
      repeat (40) begin
        @(posedge clk);
        holds += req_valid && !req_ready && u_dut.hold;
      end
      ready_percent = round % 2 == 0 ? 100 : 40;
      repeat (30) @(posedge clk);
    end
    ready_percent = 100;
    drain();
    $display("- %0d cycles with an arrival held for its tag row", holds);
    if (holds == 0) begin
      fail("no arrival waited for the tag row of an earlier episode");
    end
  endtask

  // random traffic with rst_ni asserted at random points, and a request right after each reset
  task automatic test_reset();
    gap_percent   = 10;
    ready_percent = 50;
    stimulus_start();
    for (int round = 0; round < 12; round++) begin
      for (int i = 0; i < 400; i++) begin
        random_step(2, 1);
      end
      if (round < 11) begin
        repeat ($urandom_range(400, 20)) @(posedge clk);
        if (send_queue.size() == 0) begin
          random_step(0, 0);
        end
        reset_mid_traffic($urandom_range(4, 1));
      end
    end
    drain();
    $display("- %0d resets in mid-traffic", resets);
  endtask

  initial begin
    read_test_args("barrier_all");
    watchdog_limit = 200000;
    gap_percent = 0;
    ready_percent = 100;
    req_valid = 1'b0;
    req_flit = '0;
    rsp_ready = 1'b1;
    cycle = 0;
    accept_seq = 0;
    accepts = 0;
    req_taken = 1'b0;
    present_now = 1'b0;
    first_after_reset = 1'b0;
    release_run = 0;
    longest_run = 0;
    resets = 0;
    latency_min = 1 << 30;
    latency_max = 0;
    model_episodes = 0;
    seen_episodes = 0;
    seen_ok = 0;
    seen_misuse = 0;
    early_arrivals = 0;
    early_own_arrivals = 0;
    model_clear();
    $display("- test %s seed %0d tiles %0d", test_name, seed, NumTiles);

    pulse_reset(3);
    case (test_name)
      "barrier_all": test_all();
      "barrier_single": test_single();
      "barrier_back_to_back": test_back_to_back();
      "barrier_misuse": test_misuse();
      "barrier_purge": test_purge();
      "barrier_random": test_random();
      "barrier_reset": test_reset();
      "barrier_tag_rows": test_tag_rows();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (seen_episodes != model_episodes) begin
      fail($sformatf("%0d episode events, model released %0d", seen_episodes, model_episodes));
    end
    $display("- %0d episodes, %0d releases, %0d MISUSE answers", model_episodes, seen_ok,
             seen_misuse);
    $display("TEST PASSED");
    $finish;
  end

endmodule
