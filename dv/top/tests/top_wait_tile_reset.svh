  // tile 3 waits ahead of tile 4 on one word; tile 5 changes it with wake-one
  int unsigned reset_waiter = 3;
  int unsigned next_waiter = 4;
  int unsigned waker = 5;

  task automatic wake_one_now(logic [SyncAddrW-1:0] word, output int unsigned number);
    logic [1:0] resp;
    axi_write(waker, reg_addr(0, WinArg0), 64'h1, resp);
    number = post_write(waker, reg_addr(0, WinAmo), amo_command(word, AmoAdd, 1'b1, WakeOne));
  endtask

  task automatic collect_waker(int unsigned number, output longint unsigned accepted);
    axi_result_t result;
    logic [5:0] status;
    logic [63:0] old;
    logic [1:0] resp;
    wait_result(number, result);
    accepted = result.w_last_cycle;
    finish_window(waker, 0, status);
    if (status != {2'b00, StOk}) error($sformatf("wake-one AMO ended %0h", status));
    axi_read(waker, reg_addr(0, WinResult), old, resp);
  endtask

  task automatic test_wait_tile_reset();
    logic [SyncAddrW-1:0] word = sync_addr(0, 500);
    logic [63:0] value = 0;
    logic [63:0] old;
    logic [5:0] status;
    axi_result_t first;
    axi_result_t held;
    int unsigned number;
    int unsigned read;
    longint unsigned accepted;
    longint unsigned latency;
    int unsigned must_pass = 0;
    int unsigned took = 0;
    int unsigned either = 0;
    errlog_rec_t records[$];
    int unsigned dropped;
    wait_init();

    // a gated waiter is reset while other tiles run AMO traffic; its entry is purged, so the
    // wake-one goes to the next waiter
    amo_pool = '{sync_addr(0, 510), sync_addr(0, 510, 1), sync_addr(NumSlices - 1, 511)};
    for (int unsigned t = 10; t < NumTiles; t++) begin
      set_traffic(t, $urandom_range(3, 0), $urandom_range(40, 0));
      fork
        automatic int unsigned tile = t;
        amo_random_thread(tile, 6, 40, 1'b0);
      join_none
    end
    wait_launch(reset_waiter, 0, word, 1'b1, value);
    wait_launch(next_waiter, 0, word, 1'b1, value);
    read = post_read(reset_waiter, reg_addr(0, WinWait));
    wait_frozen(reset_waiter);
    tile_reset_pulse(reset_waiter, 10, first);
    wait_result(read, held);
    if (!held.aborted) error("held WAIT read of the reset tile was answered");
    wake_one_now(word, number);
    collect_waker(number, accepted);
    value++;
    expect_woken(next_waiter, 0, "next waiter after the reset tile's entry was purged");
    wait_launch(reset_waiter, 0, word, 1'b1, value);
    wait_cycles(100);
    expect_asleep(reset_waiter, 0, "reset tile waiting again");
    wake_one_now(word, number);
    collect_waker(number, accepted);
    value++;
    expect_woken(reset_waiter, 0, "reset tile waiting again");
    wait fork;

    // latency from the wake-one launch to the answer of an ungated waiter
    set_gate(reset_waiter, 1'b0, 0, 0, 1, 1);
    wait_launch(reset_waiter, 0, word, 1'b1, value);
    wait_cycles(100);
    read = post_read(reset_waiter, reg_addr(0, WinWait));
    wait_cycles(20);
    wake_one_now(word, number);
    collect_waker(number, accepted);
    value++;
    wait_result(read, held);
    latency = held.done_cycle - accepted;
    $display("wake-one launch to waiter answer: %0d cycles", latency);

    // a tile reset at every point of the wake-one's flight; the wake must reach exactly one of
    // the reset tile and the next waiter
    for (int unsigned offset = 0; offset < latency + 6; offset++) begin
      longint unsigned fall;
      bit answered;
      bit passed;
      wait_launch(reset_waiter, 0, word, 1'b1, value);
      wait_launch(next_waiter, 0, word, 1'b1, value);
      wait_cycles(100);
      read = post_read(reset_waiter, reg_addr(0, WinWait));
      wait_cycles(10);
      wake_one_now(word, number);
      wait_cycles(offset);
      @(negedge clk);
      tile_rst_n[reset_waiter] = 1'b0;
      fall = cycle;
      wait_cycles(6);
      @(negedge clk);
      tile_rst_n[reset_waiter] = 1'b1;
      collect_waker(number, accepted);
      value++;
      wait_result(read, held);
      answered = !held.aborted;
      if (answered && held.data[0][5:0] != {2'b00, StOk}) error($sformatf("offset %0d: held read answered %0h", offset, held.data[0]));
      wait_cycles(150);
      read_status(next_waiter, 0, status);
      passed = status[3:0] == StOk;
      if (answered && passed) begin
        error($sformatf("offset %0d: one wake-one woke both waiters", offset));
      end else if (!answered && !passed && fall + 2 + 4 < accepted + latency) begin
        error($sformatf("offset %0d: wake-one lost, reset effective %0d cycles after the launch, answer expected after %0d",
                        offset, fall + 2 - accepted, latency));
      end
      if (!answered && !passed) either++;
      else if (passed) must_pass++;
      else took++;
      if (!passed) begin
        wake_one_now(word, number);
        collect_waker(number, accepted);
        value++;
        expect_woken(next_waiter, 0, "cleanup wake-one");
      end
    end
    $display("wake-one in flight: %0d passed on, %0d taken by the reset tile before its reset, %0d taken with the answer dropped",
             must_pass, took, either);
    errlog_drain(records, dropped);
    foreach (records[i]) begin
      error($sformatf("error record code %0d addr %0h with a waiter left", records[i].code, records[i].addr));
    end

    // with no other waiter the returned wake is logged as dropped
    for (int unsigned offset = 0; offset < latency; offset += 4) begin
      wait_launch(reset_waiter, 0, word, 1'b1, value);
      wait_cycles(100);
      read = post_read(reset_waiter, reg_addr(0, WinWait));
      wait_cycles(10);
      wake_one_now(word, number);
      wait_cycles(offset);
      @(negedge clk);
      tile_rst_n[reset_waiter] = 1'b0;
      wait_cycles(6);
      @(negedge clk);
      tile_rst_n[reset_waiter] = 1'b1;
      collect_waker(number, accepted);
      value++;
      wait_result(read, held);
      wait_cycles(150);
    end
    errlog_drain(records, dropped);
    foreach (records[i]) begin
      if (records[i].code != ErrWakeDropped || records[i].addr != 40'(word) ||
          records[i].slice != 0) begin
        error($sformatf("record code %0d addr %0h slice %0d, expected WakeDropped at %0h", records[i].code,
                        records[i].addr, records[i].slice, word));
      end
    end
    $display("wake-one returned with no waiter left: %0d WakeDropped record(s)", records.size());
    u_model.check_drained();
  endtask
