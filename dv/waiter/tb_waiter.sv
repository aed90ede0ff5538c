module tb_waiter #(
    parameter bit Reduced = 1'b0
);

  import cmg_pkg::*;

  localparam cmg_cfg_t Cfg = Reduced ? CmgCfgReduced : CmgCfgLarge;
  localparam cmg_node_t SliceNode = 6'o11;
  localparam int unsigned SliceId = 0;
  localparam int unsigned Entries = Cfg.waiter_entries;
  localparam int unsigned Words = Cfg.sync_words;
  localparam int unsigned RateCount = Entries < 64 ? Entries : 64;
  localparam int unsigned Slack = 8;
  // cycles between an operation at the port and its table update when nothing
  // waits ahead of it, used to bound the wait samples
  localparam int unsigned QueueMargin = 64;

  `include "cmg_unit_tb.svh"

  // device under test
  logic             op_valid;
  cmg_wait_op_t     op;
  logic             room;
  logic             rsp_valid;
  logic             rsp_ready;
  cmg_rsp_flit_t    rsp_flit;
  logic             purge_done;
  cmg_slice_event_t slice_event;
  logic             err_valid;
  cmg_err_rec_t     err_rec;

  cmg_waiter #(
      .Cfg       (Cfg),
      .rsp_flit_t(cmg_rsp_flit_t)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .slice_id_i     (SliceIdW'(SliceId)),
      .node_i         (SliceNode),
      .wait_op_valid_i(op_valid),
      .wait_op_i      (op),
      .wait_room_o    (room),
      .rsp_valid_o    (rsp_valid),
      .rsp_ready_i    (rsp_ready),
      .rsp_o          (rsp_flit),
      .purge_done_o   (purge_done),
      .event_o        (slice_event),
      .err_valid_o    (err_valid),
      .err_o          (err_rec)
  );

  // reference model
  typedef struct {
    int     tile;
    int     tag;
    int     word;
    int     lanes;
    longint arrive;
    longint purge_mark;
  } waiter_t;

  typedef struct {
    cmg_status_e status;
    logic        wake_one;
    logic [63:0] data;
    longint      record_arrive;
    longint      wake_arrive;
    longint      purge_mark;
    int          seq;
    bit          cut;
  } answer_t;

  typedef struct {
    int tile;
    int seq;
  } purge_t;

  typedef struct {
    int          tile;
    logic [16:0] addr;
  } drop_t;

  waiter_t      waiting           [$];
  answer_t      expected          [int];
  purge_t       purges            [$];
  drop_t        drops             [$];
  cmg_wait_op_t returns           [$];
  int unsigned  samples           [$];
  longint       taken_cycles      [$];
  int           op_seq;
  int           owed;
  longint       model_woken;
  longint       model_full;
  longint       model_returns;
  int           purges_seen;
  bit           room_up;
  longint       room_low_cycles;
  longint       purge_open_cycles;
  longint       shortest_wake = -1;

  function automatic int key_of(int tile, int tag);
    return tile * 256 + tag;
  endfunction

  function automatic int lanes_of(logic size64, logic [16:0] addr);
    if (size64) begin
      return 3;
    end
    return addr[2] ? 2 : 1;
  endfunction

  function automatic logic [16:0] addr_of(int word, int half);
    return 17'((SliceId << 14) | (word << 3) | (half << 2));
  endfunction

  function automatic void expect_answer(int tile, int tag, cmg_status_e status, logic wake_one,
                                        logic [63:0] data, longint record_arrive,
                                        longint wake_arrive, longint purge_mark);
    answer_t answer;
    int key;
    key = key_of(tile, tag);
    if (expected.exists(key)) begin
      $fatal(1, "testbench reused tile %0d tag %0d while an answer is owed", tile, tag);
    end
    answer.status = status;
    answer.wake_one = wake_one;
    answer.data = data;
    answer.record_arrive = record_arrive;
    answer.wake_arrive = wake_arrive;
    answer.purge_mark = purge_mark;
    answer.seq = op_seq;
    answer.cut = 1'b0;
    expected[key] = answer;
    if (status == StOk) begin
      owed++;
      model_woken++;
    end else begin
      model_full++;
    end
  endfunction

  function automatic bit key_busy(int tile, int tag);
    if (expected.exists(key_of(tile, tag))) begin
      return 1'b1;
    end
    foreach (waiting[i]) begin
      if (waiting[i].tile == tile && waiting[i].tag == tag) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // a record is decided exactly only when the outcome does not hang on
  // answers still on their way out, whose entries the unit may have freed
  function automatic bit record_decided();
    return waiting.size() >= Entries || waiting.size() + owed < Entries;
  endfunction

  function automatic void model_op(cmg_wait_op_t item, longint arrive);
    int lanes;
    int word;
    cmg_wake_info_t info;
    op_seq++;
    lanes = lanes_of(item.size64, item.sync_addr);
    // word index bits above the implemented words are ignored
    word  = int'(item.sync_addr[13:3]) % Words;
    unique case (item.kind)
      WaitOpRecord: begin
        waiter_t entry;
        if (!record_decided()) begin
          $fatal(1, "testbench sent a record whose outcome is not decided");
        end
        if (waiting.size() >= Entries) begin
          expect_answer(int'(item.tile), int'(item.tag), StFull, 1'b0, '0, arrive, arrive,
                        purge_open_cycles);
        end else begin
          entry.tile = int'(item.tile);
          entry.tag = int'(item.tag);
          entry.word = word;
          entry.lanes = lanes;
          entry.arrive = arrive;
          entry.purge_mark = purge_open_cycles;
          waiting.push_back(entry);
        end
      end
      WaitOpWake: begin
        bit found;
        found = 1'b0;
        info = '0;
        info.size64 = item.size64;
        info.sync_addr = addr_of(word, int'(item.sync_addr[2]));
        for (int i = 0; i < waiting.size(); i++) begin
          if (waiting[i].word == word && (waiting[i].lanes & lanes) != 0) begin
            found = 1'b1;
            if (item.wake == WakeOne) begin
              expect_answer(waiting[i].tile, waiting[i].tag, StOk, 1'b1, 64'(info),
                            waiting[i].arrive, arrive, waiting[i].purge_mark);
            end else begin
              expect_answer(waiting[i].tile, waiting[i].tag, StOk, 1'b0, '0, waiting[i].arrive,
                            arrive, waiting[i].purge_mark);
            end
            waiting.delete(i);
            i--;
            if (item.wake == WakeOne) begin
              break;
            end
          end
        end
        if (!found && item.returned) begin
          drop_t drop;
          drop.tile = int'(item.tile);
          drop.addr = item.sync_addr;
          drops.push_back(drop);
        end
      end
      WaitOpPurge: begin
        purge_t request;
        for (int i = 0; i < waiting.size(); i++) begin
          if (waiting[i].tile == int'(item.tile)) begin
            waiting.delete(i);
            i--;
          end
        end
        // woken answers still leave, and the tile returns a wake-one that finds its window gone
        foreach (expected[key]) begin
          if (key / 256 == int'(item.tile) && expected[key].status == StOk) begin
            expected[key].cut = 1'b1;
          end
        end
        request.tile = int'(item.tile);
        request.seq  = op_seq;
        purges.push_back(request);
      end
      default: $fatal(1, "testbench sent an unknown operation");
    endcase
  endfunction

  // driver, an AMO pipeline of fixed depth between accept and the port
  typedef struct {
    cmg_wait_op_t item;
    longint       arrive;
  } flight_t;

  flight_t flight        [$];
  int      pipe_depth;
  int      gap_percent;
  int      ready_percent;

  // accepted only while room is shown, then delivered pipe_depth cycles later
  task automatic issue(cmg_wait_op_t item);
    flight_t entry;
    do begin
      @(negedge clk);
    end while (!room || $urandom_range(
        99
    ) < gap_percent);
    entry.item   = item;
    entry.arrive = cycle + pipe_depth;
    model_op(item, entry.arrive);
    flight.push_back(entry);
  endtask

  always @(negedge clk) begin
    #1;
    if (flight.size() > 0 && flight[0].arrive == cycle) begin
      op_valid = 1'b1;
      op = flight[0].item;
      void'(flight.pop_front());
    end else begin
      op_valid = 1'b0;
      op = cmg_wait_op_t'(37'({$urandom, $urandom}));
    end
    if (flight.size() > 0 && flight[0].arrive <= cycle) begin
      fail("operation missed its delivery cycle");
    end
    rsp_ready = $urandom_range(99) < ready_percent;
  end

  function automatic cmg_wait_op_t make_op(cmg_wait_kind_e kind, int tile, int tag, int word,
                                           int lanes, cmg_wake_e wake = WakeNone,
                                           logic returned = 1'b0);
    cmg_wait_op_t item;
    item = '0;
    item.kind = kind;
    item.tile = TileIdW'(tile);
    item.tag = TagW'(tag);
    item.wake = wake;
    item.returned = returned;
    item.size64 = lanes == 3;
    item.sync_addr = addr_of(word, lanes == 2 ? 1 : 0);
    return item;
  endfunction

  task automatic record(int tile, int tag, int word, int lanes);
    issue(make_op(WaitOpRecord, tile, tag, word, lanes));
  endtask

  task automatic wake(int word, int lanes, cmg_wake_e mode, int tile = 0, logic returned = 1'b0);
    issue(make_op(WaitOpWake, tile, 0, word, lanes, mode, returned));
  endtask

  task automatic purge(int tile);
    issue(make_op(WaitOpPurge, tile, 0, 0, 1));
  endtask

  // monitor
  logic          rsp_waiting;
  cmg_rsp_flit_t rsp_held;

  task automatic check_rsp(cmg_rsp_flit_t flit);
    cmg_rsp_t payload;
    answer_t  answer;
    int       key;
    int       tile;
    payload = cmg_rsp_t'(flit.payload);
    tile = tile_of(flit.hdr.dst);
    key = key_of(tile, int'(flit.hdr.tag));
    if (flit.hdr.mtype != MsgWaitRsp || flit.hdr.src != TileIdW'(tile_of(SliceNode))) begin
      fail($sformatf("answer with type %0d source %0d", flit.hdr.mtype, flit.hdr.src));
    end
    if (!expected.exists(key)) begin
      fail($sformatf("unexpected answer to tile %0d tag %0d", tile, flit.hdr.tag));
    end
    answer = expected[key];
    expected.delete(key);
    taken_cycles.push_back(cycle);
    if (payload.status != answer.status || payload.wake_one != answer.wake_one ||
        payload.data != answer.data || payload.poison || payload.handoff) begin
      fail($sformatf(
           "answer to tile %0d tag %0d: status %0d wake_one %0d data %h, expected %0d %0d %h",
           tile,
           flit.hdr.tag,
           payload.status,
           payload.wake_one,
           payload.data,
           answer.status,
           answer.wake_one,
           answer.data
           ));
    end
    if (answer.status == StOk) begin
      int unsigned sample;
      longint      margin;
      owed--;
      if (answer.cut && answer.wake_one) begin
        cmg_wake_info_t info;
        cmg_wait_op_t   back;
        info = cmg_wake_info_t'(payload.data[$bits(cmg_wake_info_t)-1:0]);
        back = '0;
        back.kind = WaitOpWake;
        back.wake = WakeOne;
        back.returned = 1'b1;
        back.tile = TileIdW'(tile);
        back.sync_addr = info.sync_addr;
        back.size64 = info.size64;
        returns.push_back(back);
        model_returns++;
      end
      if (samples.size() == 0) begin
        fail("wake answer without a wait sample");
      end
      sample = samples.pop_front();
      if (shortest_wake < 0 || cycle - answer.wake_arrive < shortest_wake) begin
        shortest_wake = cycle - answer.wake_arrive;
      end
      // a record can sit behind the unlinking of a purge in the input queue
      margin = QueueMargin + purge_open_cycles - answer.purge_mark;
      if (longint'(sample) > cycle - answer.record_arrive ||
          longint'(sample) + margin < answer.wake_arrive - answer.record_arrive) begin
        fail($sformatf(
             "wait sample %0d outside [%0d, %0d]",
             sample,
             answer.wake_arrive - answer.record_arrive - margin,
             cycle - answer.record_arrive
             ));
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      rsp_waiting = 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (cycle > watchdog_limit) begin
        fail("watchdog expired");
      end

      // room is low for a cycle after reset
      if (room) begin
        room_up = 1'b1;
      end else if (room_up) begin
        room_low_cycles++;
      end
      if (purges.size() > 0) begin
        purge_open_cycles++;
      end

      if (slice_event.wait_valid[WaitSrcAddr]) begin
        samples.push_back(slice_event.wait_cycles[WaitSrcAddr]);
      end
      if (slice_event.acq || slice_event.acq_contended || slice_event.range_blocked ||
          slice_event.amo || slice_event.wait_op || slice_event.barrier ||
          slice_event.wait_valid[WaitSrcQlock] || slice_event.wait_valid[WaitSrcRange] ||
          slice_event.wait_cycles[WaitSrcQlock] != '0 ||
          slice_event.wait_cycles[WaitSrcRange] != '0) begin
        fail("event field of another unit driven");
      end

      if (rsp_waiting && (!rsp_valid || rsp_flit != rsp_held)) begin
        fail("answer withdrawn or changed while not taken");
      end
      rsp_waiting = rsp_valid && !rsp_ready;
      rsp_held = rsp_flit;
      if (rsp_valid && rsp_ready) begin
        check_rsp(rsp_flit);
      end

      if (err_valid) begin
        if (drops.size() == 0) begin
          fail("unexpected error record");
        end
        if (err_rec.code != ErrWakeDropped || err_rec.tile != TileIdW'(drops[0].tile) ||
            err_rec.slice != SliceIdW'(SliceId) || err_rec.addr != LockAddrW'(drops[0].addr)) begin
          fail($sformatf(
               "error record code %0d tile %0d slice %0d addr %h",
               err_rec.code,
               err_rec.tile,
               err_rec.slice,
               err_rec.addr
               ));
        end
        void'(drops.pop_front());
      end

      if (purge_done) begin
        if (purges.size() == 0) begin
          fail("PURGE_DONE without a purge");
        end
        // every answer owed before the purge has left, the purged tile's included
        foreach (expected[key]) begin
          if (expected[key].seq < purges[0].seq) begin
            fail($sformatf("purge done before the answer to tile %0d tag %0d", key / 256, key % 256
                 ));
          end
        end
        void'(purges.pop_front());
        purges_seen++;
      end
    end
  end

  // test helpers

  // wake-ones that reached a purged tile go back as the tile would send them
  task automatic send_returns();
    while (returns.size() > 0) begin
      issue(returns.pop_front());
    end
  endtask

  task automatic drain(int margin = 40);
    while (flight.size() > 0 || owed > 0 || purges.size() > 0 || drops.size() > 0 ||
           expected.size() > 0 || returns.size() > 0) begin
      if (returns.size() > 0) begin
        send_returns();
      end else begin
        @(posedge clk);
      end
    end
    repeat (margin) @(posedge clk);
  endtask

  task automatic final_checks();
    drain();
    if (expected.size() != 0) begin
      fail($sformatf("%0d answers never sent", expected.size()));
    end
    if (samples.size() != 0) begin
      fail($sformatf("%0d wait samples without an answer", samples.size()));
    end
    if (!room) begin
      fail("room low while idle");
    end
    $display("- %0d operations, %0d wakes answered, %0d FULL, %0d purges, %0d wake-ones returned, %0d waiting at the end",
             op_seq, model_woken, model_full, purges_seen, model_returns, waiting.size());
    $display("- room low in %0d of %0d cycles", room_low_cycles, cycle);
    if (shortest_wake >= 0) begin
      $display("- wake operation at the port in cycle w, its answer taken in cycle w+%0d at best",
               shortest_wake);
    end
  endtask

  // a record whose outcome is decided, waiting for answers to leave if needed
  task automatic record_when_decided(int tile, int tag, int word, int lanes);
    while (!record_decided()) begin
      @(negedge clk);
    end
    record(tile, tag, word, lanes);
  endtask

  // tests
  // a wake of one half never wakes an older waiter of the other half
  task automatic test_half();
    record(1, 1, 10, 1);
    record(2, 2, 10, 2);
    wake(10, 2, WakeOne);
    drain();
    if (waiting.size() != 1 || waiting[0].tile != 1) begin
      fail("model kept the wrong waiter");
    end
    wake(10, 1, WakeOne);
    record(3, 3, 10, 1);
    record(4, 4, 10, 2);
    wake(10, 1, WakeOne);
    wake(10, 2, WakeOne);
  endtask

  task automatic test_fifo();
    for (int i = 0; i < 12; i++) begin
      record(i, i, 20, 3);
    end
    for (int i = 0; i < 6; i++) begin
      wake(20, 3, WakeOne);
    end
    drain();
    for (int i = 0; i < 6; i++) begin
      record(i, 16 + i, 20, 3);
      wake(20, 3, WakeOne);
    end
    for (int i = 0; i < 8; i++) begin
      wake(20, 3, WakeOne);
    end
  endtask

  task automatic test_wake_all();
    for (int i = 0; i < 10; i++) begin
      record(i, i, 30, 1 + i % 3);
      record(i, 32 + i, 31, 1 + i % 3);
    end
    wake(30, 1, WakeAll);
    wake(31, 3, WakeAll);
    wake(30, 2, WakeAll);
    wake(30, 3, WakeAll);
  endtask

  // waiters of all three sizes on one word, woken one at a time
  task automatic test_mixed();
    int lanes[12] = '{1, 3, 2, 2, 1, 3, 3, 1, 2, 1, 3, 2};
    for (int i = 0; i < 12; i++) begin
      record(i, i, 40, lanes[i]);
    end
    wake(40, 2, WakeOne);
    wake(40, 1, WakeOne);
    wake(40, 3, WakeOne);
    wake(40, 1, WakeOne);
    record(13, 13, 40, 2);
    wake(40, 2, WakeOne);
    wake(40, 3, WakeOne);
    wake(40, 2, WakeOne);
    record(14, 14, 40, 1);
    record(15, 15, 40, 3);
    for (int i = 0; i < 10; i++) begin
      wake(40, 1 + $urandom_range(2), WakeOne);
    end
    wake(40, 3, WakeAll);
  endtask

  // waiters fill the table, then every further record answers FULL
  task automatic test_full();
    for (int i = 0; i < Entries; i++) begin
      record(i % 16, i / 16, 100 + i % 5, 1 + i % 3);
    end
    for (int i = 0; i < 20; i++) begin
      record(i % 16, 16 + i / 16, 200, 3);
    end
    drain();
    wake(101, 1, WakeOne);
    wake(102, 3, WakeAll);
    drain();
    for (int i = 0; i < 20; i++) begin
      record_when_decided(i % 16, 32 + i, 300, 1);
    end
    for (int word = 100; word < 105; word++) begin
      wake(word, 3, WakeAll);
    end
    wake(300, 1, WakeAll);
  endtask

  // tile 5 sits at the head, in the middle and at the tail of several lists
  task automatic test_purge();
    int tag;
    tag = 0;
    for (int round = 0; round < 4; round++) begin
      for (int tile = 3; tile < 8; tile++) begin
        record(tile, tag, 50 + round % 2, 1 + (tile + round) % 3);
        tag++;
      end
    end
    record(5, 100, 52, 1);
    record(5, 101, 52, 1);
    record(6, 102, 52, 1);
    record(5, 103, 52, 1);
    wake(50, 1, WakeOne);
    purge(5);
    for (int i = 0; i < 4; i++) begin
      wake(50, 1 + i % 3, WakeOne);
      wake(51, 3, WakeOne);
    end
    wake(52, 1, WakeOne);
    record(5, 104, 52, 1);
    wake(52, 1, WakeOne);
    purge(6);
    purge(6);
    wake(50, 3, WakeAll);
    wake(51, 3, WakeAll);
  endtask

  // a returned wake wakes the next waiter, or is logged when none is left
  task automatic test_return();
    record(1, 1, 60, 1);
    record(2, 2, 60, 3);
    record(3, 3, 60, 2);
    wake(60, 1, WakeOne);
    wake(60, 1, WakeOne, 1, 1'b1);
    wake(60, 1, WakeOne, 2, 1'b1);
    wake(60, 2, WakeOne, 7, 1'b1);
    wake(61, 3, WakeOne, 9, 1'b1);
    wake(61, 3, WakeOne);
    record(4, 4, 62, 2);
    wake(62, 3, WakeOne, 4, 1'b1);
  endtask

  // many tiles on a few words, with purges and long queues
  task automatic test_random(int count, int words, int record_percent, int all_percent);
    int tile;
    int tag;
    for (int n = 0; n < count; n++) begin
      int choice;
      send_returns();
      choice = $urandom_range(99);
      if (choice < record_percent) begin
        do begin
          tile = $urandom_range(Cfg.num_tiles - 1);
          tag  = $urandom_range(15);
        end while (key_busy(
            tile, tag
        ));
        record_when_decided(tile, tag, $urandom_range(words - 1), 1 + $urandom_range(2));
      end else if (choice < 97 - all_percent) begin
        wake($urandom_range(words - 1), 1 + $urandom_range(2), WakeOne, $urandom_range(
             Cfg.num_tiles - 1), $urandom_range(9) == 0);
      end else if (choice < 97) begin
        wake($urandom_range(words - 1), 1 + $urandom_range(2), WakeAll);
      end else begin
        purge($urandom_range(Cfg.num_tiles - 1));
      end
    end
    for (int word = 0; word < words; word++) begin
      wake(word, 3, WakeAll);
    end
  endtask

  // Room falls twice, once on a stalled output with the FULL queue filling
  // and once on an input queue that backs up behind a long purge.
  task automatic test_room();
    longint low_before;
    ready_percent = 0;
    fork
      begin
        wait (room_low_cycles > 0);
        repeat (50) @(posedge clk);
        ready_percent = 60;
      end
    join_none
    for (int i = 0; i < Entries + 40; i++) begin
      record(i % 16, i / 16, 70 + i % 3, 1 + i % 3);
    end
    drain();
    if (room_low_cycles == 0) begin
      fail("room never fell on a full answer queue");
    end
    for (int word = 70; word < 73; word++) begin
      wake(word, 3, WakeAll);
    end
    drain();

    low_before = room_low_cycles;
    ready_percent = 100;
    for (int i = 0; i < 150; i++) begin
      record(3, i, 80 + i % 4, 1 + i % 3);
      if (i % 3 == 0) begin
        record(4, i, 80 + i % 4, 1 + i % 3);
      end
    end
    purge(3);
    for (int i = 0; i < 60; i++) begin
      wake(90 + i % 8, 1 + i % 3, WakeOne);
    end
    drain();
    if (room_low_cycles == low_before) begin
      fail("room never fell behind a purge");
    end
    for (int word = 80; word < 84; word++) begin
      wake(word, 3, WakeAll);
    end
  endtask

  // with the output always ready, the last count answers left within limit cycles
  task automatic check_burst(int count, int limit, string what);
    longint span;
    drain();
    if (taken_cycles.size() < count) begin
      fail($sformatf("%s: %0d answers, expected %0d", what, taken_cycles.size(), count));
    end
    span = taken_cycles[taken_cycles.size()-1] - taken_cycles[taken_cycles.size()-count] + 1;
    $display("- %s: %0d answers taken in %0d cycles", what, count, span);
    if (span > limit) begin
      fail($sformatf("%s: more than %0d cycles", what, limit));
    end
  endtask

  task automatic test_rate();
    ready_percent = 100;
    gap_percent = 0;
    for (int i = 0; i < RateCount; i++) begin
      record(i % 16, i / 16, 90, 1 + i % 3);
    end
    drain();
    wake(90, 3, WakeAll);
    check_burst(RateCount, RateCount, "wake-all");

    for (int i = 0; i < 32; i++) begin
      record(i % 16, 8 + i / 16, 100 + i, 1 + i % 3);
    end
    drain();
    for (int i = 0; i < 32; i++) begin
      wake(100 + i, 3, WakeOne);
    end
    check_burst(32, 32, "wake-one on distinct words");

    for (int i = 0; i < 16; i++) begin
      record(i, 12, 140, 3);
    end
    drain();
    for (int i = 0; i < 16; i++) begin
      wake(140, 3, WakeOne);
    end
    check_burst(16, 31, "wake-one on one word");
  endtask

  // A wake-one still owed to a tile when its purge arrives is sent, comes
  // back as a WAKE_RETURN and wakes the next waiter. The wake-all ahead
  // fills the stalled output, so the wake-ones are still in the table.
  task automatic test_purge_return();
    ready_percent = 0;
    for (int tile = 8; tile < 16; tile++) begin
      record(tile, tile, 56, 3);
    end
    wake(56, 3, WakeAll);
    record(1, 1, 55, 1);
    record(6, 6, 55, 2);
    for (int tile = 2; tile <= 5; tile++) begin
      record(tile, tile, 55, tile == 3 ? 3 : 1);
    end
    wake(55, 1, WakeOne);
    wake(55, 2, WakeOne);
    purge(1);
    purge(6);
    repeat (40) @(posedge clk);
    if (purges_seen != 0) begin
      fail("PURGE_DONE ahead of the purged tile's owed answers");
    end
    ready_percent = 70;
    drain();
    if (model_returns != 2 || waiting.size() != 2 || waiting[0].tile != 4) begin
      fail("returned wake-ones did not move on to the next waiters");
    end
    wake(55, 3, WakeOne, 7, 1'b1);
    wake(55, 3, WakeAll);
    wake(55, 1, WakeOne, 8, 1'b1);
  endtask

  // Word indices that differ only above the implemented words name one word,
  // so waiters recorded under one address are woken through its aliases.
  task automatic test_alias();
    if (Words * 2 > 2048) begin
      fail("the alias test needs a preset with fewer sync words");
    end
    for (int i = 0; i < 6; i++) begin
      record(i, i, 7 + (i % 3) * Words, 1 + i % 3);
    end
    record(6, 6, 8 + Words, 3);
    wake(7 + Words, 1, WakeOne);
    wake(7 + 2 * Words, 2, WakeOne);
    wake(7, 3, WakeOne);
    wake(8, 3, WakeOne);
    drain();
    if (waiting.size() != 3) begin
      fail($sformatf("%0d waiters left after the aliased wakes, expected 3", waiting.size()));
    end
    wake(7 + 3 * Words, 3, WakeAll);
  endtask

  // main

  initial begin
    read_test_args("waiter_half");
    watchdog_limit = 400000;
    gap_percent = 20;
    ready_percent = 70;
    pipe_depth = $urandom_range(Slack - 1);
    // full rate through the deepest pipeline puts the most operations in flight when room falls
    if (test_name == "waiter_room") begin
      gap_percent = 0;
      pipe_depth  = Slack - 1;
    end
    op_valid = 1'b0;
    op = '0;
    rsp_ready = 1'b0;
    cycle = 0;
    op_seq = 0;
    owed = 0;
    $display("- test %s seed %0d pipeline depth %0d", test_name, seed, pipe_depth);

    pulse_reset(5);
    repeat (2) @(posedge clk);

    case (test_name)
      "waiter_half": test_half();
      "waiter_fifo": test_fifo();
      "waiter_wake_all": test_wake_all();
      "waiter_mixed": test_mixed();
      "waiter_full": test_full();
      "waiter_purge": test_purge();
      "waiter_return": test_return();
      "waiter_room": test_room();
      "waiter_rate": test_rate();
      "waiter_purge_return": test_purge_return();
      "waiter_alias": test_alias();
      "waiter_random": test_random(4000, 6, 50, 12);
      "waiter_random_wide": begin
        gap_percent = 0;
        test_random(6000, 40, 50, 12);
      end
      "waiter_random_full": test_random(6000, 8, 70, 0);
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    final_checks();
    $display("TEST PASSED");
    $finish;
  end

endmodule
