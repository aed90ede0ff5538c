  // first cycle from now at which wake_o of tile t is high
  task automatic watch_wake(int unsigned t, output longint unsigned at);
    at = 0;
    while (!wake[t]) @(posedge clk);
    at = cycle;
  endtask

  // A tile reset removes a waiting group, and the younger group that waited only behind it is
  // granted by the PURGE's wake pass while the older holder keeps its range. With held_elsewhere
  // the reset tile also holds a group in the next domain of the slice, which the same PURGE
  // releases to a fourth tile.
  task automatic test_range_purge_unblock(bit held_elsewhere);
    int unsigned d = 0;
    int unsigned other = 1;
    int unsigned slice = d / DomainsPerSlice;
    int unsigned holder = 0;
    int unsigned victim = NumTiles - 1;
    int unsigned third = NumTiles - Cfg.mesh_x;
    int unsigned fourth = Cfg.mesh_x - 1;
    longint unsigned woken[2] = '{0, 0};
    longint unsigned fall;
    longint unsigned reopen;
    int unsigned bound;
    axi_result_t first;
    wait_init();
    u_model.set_range_exact(d, 1'b1);
    u_model.set_range_exact(other, 1'b1);
    u_model.set_range_prompt(1'b1);

    range_group(holder, 0, d, '{span('h100, 4)});
    expect_settle(holder, 0, RangeHeld, "holder");
    if (held_elsewhere) begin
      range_group(victim, 1, other, '{span('h200, 4)});
      expect_settle(victim, 1, RangeHeld, "reset tile in the other domain");
      range_group(fourth, 0, other, '{span('h200, 8)});
      block_on(fourth, 0);
    end
    range_group(victim, 0, d, '{span('h100, 8)});
    wait_cycles(Step);
    expect_status(victim, 0, RangePending, "reset tile waits behind the holder");
    range_group(third, 0, d, '{span('h104, 4)});
    block_on(third, 0);
    wait_cycles(Step);
    expect_blocked(third, "third tile waits behind the older group");
    if (held_elsewhere) expect_blocked(fourth, "fourth tile waits behind the reset tile");

    // the reset, then an access queued at once shows when the port reopens
    fork
      watch_wake(third, woken[0]);
      if (held_elsewhere) watch_wake(fourth, woken[1]);
    join_none
    @(negedge clk);
    tile_rst_n[victim] = 1'b0;
    fall = cycle;
    wait_cycles(4);
    @(negedge clk);
    tile_rst_n[victim] = 1'b1;
    wait_result(post_read(victim, PageTileInfo), first);
    reopen = first.addr_cycle;
    expect_unblocked(third, RangeHeld, "third tile after the PURGE");
    if (held_elsewhere) expect_unblocked(fourth, RangeHeld, "fourth tile after the PURGE");
    expect_status(holder, 0, RangeHeld, "holder after the PURGE");
    expect_status(victim, 0, RangeIdle, "reset tile");

    // the bound runs from the PURGE's injection, which lies between the reset and the reopening
    bound = 2 * (hops(victim, slice) + hops(third, slice)) + 15 + 1;
    $display("third tile woken %0d cycles after tile_rst_ni fell and %0d after the port reopened at cycle %0d, bound %0d",
             woken[0] - fall, woken[0] > reopen ? woken[0] - reopen : 0, reopen, bound);
    if (woken[0] == 0 || woken[0] > reopen + bound) begin
      error($sformatf("third tile woken at cycle %0d, after the reopening at %0d plus %0d", woken[0],
                      reopen, bound));
    end
    if (held_elsewhere) begin
      // the pass of the lower domain runs first and visits the third tile's item
      bound = 2 * (hops(victim, slice) + hops(fourth, slice)) + 15 + 1 + 5 + 1;
      $display("fourth tile woken %0d cycles after tile_rst_ni fell, bound %0d after the reopening",
               woken[1] - fall, bound);
      if (woken[1] == 0 || woken[1] > reopen + bound) begin
        error($sformatf("fourth tile woken at cycle %0d, after the reopening at %0d plus %0d",
                        woken[1], reopen, bound));
      end
    end

    range_release(third, 0);
    range_release(holder, 0);
    if (held_elsewhere) range_release(fourth, 0);
    wait_cycles(Step);
    check_range_counters();
    u_model.check_drained();
  endtask
