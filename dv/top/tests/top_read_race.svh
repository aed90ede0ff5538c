  // reads presented beside an AMO launch on a window that an earlier AMO left OK

  // the near tile sits on the node of slice 0, and the far one in the opposite corner
  int unsigned race_far;
  int unsigned race_near;
  int unsigned race_trials = 0;
  int unsigned race_before_b = 0;
  int unsigned race_old_ok = 0;
  int unsigned race_overtaken = 0;

  // One trial: the far tile launches a SWAP and reads STATUS or WAIT in the same cycle, and the
  // near tile launches a SWAP on the same word once that read has returned. The near SWAP can
  // reach the home first, which a read taken as the far SWAP's outcome would forbid.
  task automatic read_race_trial(int unsigned w, logic [SyncAddrW-1:0] addr, bit wait_read,
                                 int unsigned gap);
    logic [63:0] start;
    logic [63:0] far_value = {$urandom, $urandom};
    logic [63:0] near_value = {$urandom, $urandom};
    logic [63:0] far_old;
    logic [63:0] near_old;
    logic [5:0] far_status;
    logic [5:0] near_status;
    logic [5:0] raced_status;
    logic [1:0] resp;
    axi_result_t launched;
    axi_result_t raced;
    int unsigned launch_number;
    int unsigned read_number;

    // earlier AMO
    amo_ok(race_far, w, addr, AmoAdd, 1'b1, WakeNone, 64'h1, start);
    start += 1;
    axi_write(race_far, reg_addr(w, WinArg0), far_value, resp);
    axi_write(race_near, reg_addr(w, WinArg0), near_value, resp);

    // launch and read in one cycle
    launch_number = post_write(race_far, reg_addr(w, WinAmo),
                               amo_command(addr, AmoSwap, 1'b1, WakeNone));
    read_number = post_read(race_far, reg_addr(w, wait_read ? WinWait : WinStatus));
    wait_result(read_number, raced);
    wait_cycles(gap);
    launch(race_near, w, WinAmo, amo_command(addr, AmoSwap, 1'b1, WakeNone));
    wait_result(launch_number, launched);
    if (launched.resp != AxiRespOkay) begin
      error($sformatf("tile %0d window %0d AMO launch answered %0d", race_far, w,
                      launched.resp));
    end

    raced_status = raced.data.size() != 0 ? raced.data[0][5:0] : 'x;
    race_trials++;
    if (raced.addr_cycle <= launched.done_cycle) race_before_b++;
    if (raced.addr_cycle <= launched.done_cycle && raced_status == {2'b00, StOk}) race_old_ok++;
    if (raced.resp != AxiRespOkay ||
        (raced_status != {2'b00, StOk} && raced_status != {2'b00, StPending})) begin
      error($sformatf("tile %0d window %0d %s beside the launch answered %0d with %0h",
                      race_far, w, wait_read ? "WAIT" : "STATUS", raced.resp, raced_status));
    end

    // outcomes, read after the B
    finish_window(race_far, w, far_status);
    finish_window(race_near, w, near_status);
    axi_read(race_far, reg_addr(w, WinResult), far_old, resp);
    axi_read(race_near, reg_addr(w, WinResult), near_old, resp);
    if (far_status != {2'b00, StOk} || near_status != {2'b00, StOk}) begin
      error($sformatf("window %0d SWAPs ended %0h and %0h", w, far_status, near_status));
    end else if (near_old == start && far_old == near_value) begin
      race_overtaken++;
    end else if (far_old != start || near_old != far_value) begin
      error($sformatf("window %0d SWAPs of %0h and %0h on %0h returned %0h and %0h", w,
                      far_value, near_value, start, far_old, near_old));
    end
  endtask

  task automatic test_read_race();
    race_near = Cfg.slice_node[0].y * Cfg.mesh_x + Cfg.slice_node[0].x;
    race_far = NumTiles - 1;
    wait_init();
    set_gate(race_far, 1'b0, 0, 0, 1, 1);
    for (int unsigned pass = 0; pass < 4; pass++) begin
      for (int unsigned w = 0; w < NumWindows; w++) begin
        read_race_trial(w, sync_addr(0, 200 + w % 4), pass[0], pass[1] ? w % 4 : 0);
      end
    end
    $display("read race: %0d trials, %0d reads accepted before the B, %0d of them showing OK, near SWAP first in %0d",
             race_trials, race_before_b, race_old_ok, race_overtaken);
    if (race_old_ok == 0) error("no read accepted before the B showed OK, race not made");
  endtask
