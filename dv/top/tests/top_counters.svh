  typedef struct {
    logic [31:0] value[9];
  } cnt_read_t;

  // bounds of one slice's wait statistics, from port-visible cycles
  longint unsigned wait_sum_low[NumSlices];
  longint unsigned wait_sum_high[NumSlices];
  longint unsigned wait_max_low[NumSlices];
  longint unsigned wait_max_high[NumSlices];
  int unsigned contended[NumSlices];

  // rounding between the port cycles and the points where the design measures
  localparam int unsigned WaitSlack = 2;

  function automatic void model_counts(ref cnt_model_t counts[NumSlices]);
    for (int unsigned s = 0; s < NumSlices; s++) begin
      counts[s].acq = u_model.expected_acq(s);
      counts[s].range_blocked = u_model.expected_range_blocked(s);
      counts[s].barrier = u_model.expected_barrier_releases(s);
      u_model.amo_counts(s, counts[s].amo_low, counts[s].amo_high, counts[s].wait_low,
                         counts[s].wait_high);
      counts[s].begins = mixed_begins[s];
    end
  endfunction

  function automatic void clear_wait_bounds();
    for (int unsigned s = 0; s < NumSlices; s++) begin
      wait_sum_low[s] = 0;
      wait_sum_high[s] = 0;
      wait_max_low[s] = 0;
      wait_max_high[s] = 0;
      contended[s] = 0;
    end
  endfunction

  function automatic void add_wait(int unsigned s, longint signed low, longint signed high);
    longint unsigned lo = low > WaitSlack ? low - WaitSlack : 0;
    longint unsigned hi = high + WaitSlack;
    wait_sum_low[s] += lo;
    wait_sum_high[s] += hi;
    if (lo > wait_max_low[s]) wait_max_low[s] = lo;
    if (hi > wait_max_high[s]) wait_max_high[s] = hi;
    $display("slice %0d wait of %0d to %0d cycles", s, lo, hi);
  endfunction

  task automatic read_slice(int unsigned s, output cnt_read_t counts);
    for (int unsigned i = 0; i < 9; i++) read_counter(s, 6'(4 * i), counts.value[i]);
  endtask

  // the counters of every slice since base; exact where the interface makes them certain
  task automatic check_counters_after(cnt_model_t base[NumSlices], string what, bit acq_exact,
                                      bit waits_known = 1'b0);
    cnt_model_t now[NumSlices];
    model_counts(now);
    for (int unsigned s = 0; s < NumSlices; s++) begin
      cnt_read_t c;
      int unsigned acq = now[s].acq - base[s].acq;
      longint unsigned sum;
      read_slice(s, c);
      sum = {c.value[7], c.value[6]};
      if (acq_exact ? c.value[0] != acq : c.value[0] > acq) begin
        error($sformatf("%s: slice %0d ACQ %0d, model %0d", what, s, c.value[0], acq));
      end
      if (c.value[1] > c.value[0] || (waits_known && c.value[1] != contended[s])) begin
        error($sformatf("%s: slice %0d ACQ_CONTENDED %0d, ACQ %0d, expected contended %0d", what,
                        s, c.value[1], c.value[0], contended[s]));
      end
      if (waits_known ? c.value[2] != now[s].range_blocked - base[s].range_blocked :
          c.value[2] > now[s].begins - base[s].begins + now[s].range_blocked - base[s].range_blocked) begin
        error($sformatf("%s: slice %0d RANGE_BLOCKED %0d, model %0d, begins %0d", what, s,
                        c.value[2], now[s].range_blocked - base[s].range_blocked,
                        now[s].begins - base[s].begins));
      end
      if (c.value[3] < now[s].amo_low - base[s].amo_high || c.value[3] > now[s].amo_high - base[s].amo_low) begin
        error($sformatf("%s: slice %0d AMO %0d, model %0d to %0d", what, s, c.value[3],
                        now[s].amo_low - base[s].amo_high, now[s].amo_high - base[s].amo_low));
      end
      if (c.value[4] < now[s].wait_low - base[s].wait_high || c.value[4] > now[s].wait_high - base[s].wait_low) begin
        error($sformatf("%s: slice %0d WAIT %0d, model %0d to %0d", what, s, c.value[4],
                        now[s].wait_low - base[s].wait_high, now[s].wait_high - base[s].wait_low));
      end
      if (c.value[5] != now[s].barrier - base[s].barrier) begin
        error($sformatf("%s: slice %0d BARRIER %0d, model %0d", what, s, c.value[5],
                        now[s].barrier - base[s].barrier));
      end
      if (waits_known) begin
        if (sum < wait_sum_low[s] || sum > wait_sum_high[s]) begin
          error($sformatf("%s: slice %0d WAIT_SUM %0d, expected %0d to %0d", what, s, sum,
                          wait_sum_low[s], wait_sum_high[s]));
        end
        if (c.value[8] < wait_max_low[s] || c.value[8] > wait_max_high[s]) begin
          error($sformatf("%s: slice %0d WAIT_MAX %0d, expected %0d to %0d", what, s, c.value[8],
                          wait_max_low[s], wait_max_high[s]));
        end
      end else if (c.value[8] > sum || sum > cycle * NumTiles * NumWindows) begin
        error($sformatf("%s: slice %0d WAIT_MAX %0d and WAIT_SUM %0d out of bounds", what, s,
                        c.value[8], sum));
      end
      $display("%s: slice %0d ACQ %0d contended %0d range blocked %0d AMO %0d WAIT %0d BARRIER %0d sum %0d max %0d",
               what, s, c.value[0], c.value[1], c.value[2], c.value[3], c.value[4], c.value[5],
               sum, c.value[8]);
    end
  endtask

  // poll one counter until it passes a value; returns the cycle of the read that saw it
  task automatic counter_rises(int unsigned s, logic [5:0] offset, logic [31:0] from,
                               output longint unsigned seen);
    logic [31:0] value;
    int unsigned tries = 0;
    do begin
      read_counter(s, offset, value);
      tries++;
      if (tries > 500) begin
        error($sformatf("slice %0d counter %0h stays at %0d", s, offset, value));
        break;
      end
    end while (value == from);
    seen = cycle;
  endtask

  // waiter b queues behind holder a; the wait runs from the ACQ leaving b to the grant
  task automatic counted_lock_wait(int unsigned s, int unsigned n, int unsigned a, int unsigned b);
    logic [LockAddrW-1:0] lock = find_lock(s, -1, n, 40'ha0_0000);
    logic [5:0] status;
    logic [31:0] previous;
    axi_result_t acq;
    axi_result_t rel;
    axi_result_t granted;
    longint unsigned seen;
    acquire(a, 0, lock, status);
    read_counter(s, CntAcq, previous);
    timed_launch(b, 1, WinLockAcq, AxiDataW'(lock), acq);
    counter_rises(s, CntAcq, previous, seen);
    wait_cycles(100);
    timed_launch(a, 0, WinLockRel, '0, rel);
    timed_settle(b, 1, status, granted);
    if (status != {1'b1, 1'b0, StOk}) error($sformatf("counted lock wait ended %0h", status));
    contended[s]++;
    add_wait(s, longint'(rel.w_last_cycle) - longint'(seen),
             longint'(granted.r_first_valid_cycle) - longint'(acq.w_last_cycle));
    lock_release(b, 1);
  endtask

  // group of b waits behind a's group; the wait runs between the two decisions at the home
  task automatic counted_range_wait(int unsigned s, int unsigned a, int unsigned b);
    int unsigned d = DomainsPerSlice * s + 3;
    logic [5:0] status;
    logic [31:0] previous;
    axi_result_t started;
    axi_result_t ended;
    axi_result_t granted;
    longint unsigned seen;
    u_model.set_range_exact(d, 1'b1);
    range_group(a, 2, d, '{span('h500, 'h20)});
    expect_settle(a, 2, RangeHeld, "counted range holder");
    read_counter(s, CntRangeBlocked, previous);
    range_add(b, 3, d, 'h510, 'h4);
    timed_launch(b, 3, WinRangeBegin, '0, started);
    counter_rises(s, CntRangeBlocked, previous, seen);
    wait_cycles(60);
    timed_launch(a, 2, WinRangeEnd, '0, ended);
    timed_settle(b, 3, status, granted);
    if (status != RangeHeld) error($sformatf("counted range wait ended %0h", status));
    add_wait(s, longint'(ended.w_last_cycle) - longint'(seen),
             longint'(granted.r_first_valid_cycle) - longint'(started.w_last_cycle));
    range_release(b, 3);
  endtask

  // b waits on a fresh word until a's value-changing AMO
  task automatic counted_address_wait(int unsigned s, int unsigned a, int unsigned b);
    logic [SyncAddrW-1:0] word = sync_addr(s, 1500 + a);
    logic [5:0] status;
    logic [31:0] previous;
    logic [63:0] old;
    logic [1:0] resp;
    axi_result_t started;
    axi_result_t changed;
    axi_result_t woken;
    longint unsigned seen;
    read_counter(s, CntWait, previous);
    axi_write(b, reg_addr(4, WinArg0), '0, resp);
    timed_launch(b, 4, WinWaitAddr, wait_command(word, 1'b1), started);
    counter_rises(s, CntWait, previous, seen);
    wait_cycles(60);
    axi_write(a, reg_addr(5, WinArg0), 64'h1, resp);
    timed_launch(a, 5, WinAmo, amo_command(word, AmoAdd, 1'b1, WakeAll), changed);
    timed_settle(b, 4, status, woken);
    if (status != {2'b00, StOk}) error($sformatf("counted address wait ended %0h", status));
    finish_window(a, 5, status);
    add_wait(s, longint'(changed.w_last_cycle) - longint'(seen),
             longint'(woken.r_first_valid_cycle) - longint'(started.w_last_cycle));
  endtask

  task automatic counted_slice(int unsigned s);
    int unsigned a = (3 * s + 1) % NumTiles;
    int unsigned b = (3 * s + 2) % NumTiles;
    logic [5:0] status;
    logic [63:0] old;

    // uncontended acquires and AMOs, then one wait of each counted kind
    for (int unsigned n = 0; n < 3; n++) begin
      acquire(a, 0, find_lock(s, -1, 10 + n, 40'ha0_0000), status);
      lock_release(a, 0);
    end
    for (int unsigned n = 0; n < 4; n++) begin
      amo_ok(a, 6, sync_addr(s, 1600 + n), AmoAdd, 1'b0, WakeNone, 64'(n + 1), old);
    end
    counted_lock_wait(s, 0, a, b);
    counted_lock_wait(s, 1, b, a);
    counted_range_wait(s, a, b);
    counted_address_wait(s, a, b);

    // a barrier of two
    u_model.set_barrier_exact(BarriersPerSlice * s + 5, 1'b1);
    barrier_arrive(a, 7, BarriersPerSlice * s + 5, 2);
    barrier_arrive(b, 7, BarriersPerSlice * s + 5, 2);
    expect_settle(a, 7, RangeDone, "counted barrier");
    expect_settle(b, 7, RangeDone, "counted barrier");
  endtask

  task automatic expect_counters(int unsigned s, cnt_read_t expected, string what);
    cnt_read_t now;
    read_slice(s, now);
    for (int unsigned i = 0; i < 9; i++) begin
      if (now.value[i] != expected.value[i]) begin
        error($sformatf("%s: slice %0d counter at +%0h reads %0d, expected %0d", what, s, 4 * i,
                        now.value[i], expected.value[i]));
      end
    end
  endtask

  task automatic test_counters_all();
    cnt_model_t base[NumSlices];
    cnt_read_t previous[NumSlices];
    cnt_read_t zero = '{value: '{default: '0}};
    int unsigned tiles[$];
    logic [31:0] value;
    logic slverr;
    wait_init();
    mixed_prepare();
    clear_wait_bounds();
    model_counts(base);

    // exact counts and wait bounds, one slice at a time
    for (int unsigned s = 0; s < NumSlices; s++) counted_slice(s);
    wait_cycles(200);
    check_counters_after(base, "directed", 1'b1, 1'b1);

    // offsets past CHI_ERR and slices beyond the build answer PSLVERR
    u_apb.read(CsrSliceBase + 12'h34, value, slverr);
    if (!slverr) error("slice counter offset 0x34 answered OKAY");
    u_apb.read(CsrSliceBase + 12'h3c, value, slverr);
    if (!slverr) error("slice counter offset 0x3c answered OKAY");
    if (NumSlices < MaxSlices) begin
      u_apb.read(CsrSliceBase + NumSlices * CsrSliceStride, value, slverr);
      if (!slverr) error("counter of a slice beyond the build answered OKAY");
    end

    // COUNTER_CLEAR of slice 0 alone, then of all
    for (int unsigned s = 0; s < NumSlices; s++) read_slice(s, previous[s]);
    csr_write(CsrCounterClear, 32'h1);
    expect_counters(0, zero, "slice 0 cleared");
    for (int unsigned s = 1; s < NumSlices; s++) expect_counters(s, previous[s], "other slice kept");
    csr_write(CsrCounterClear, 32'((1 << NumSlices) - 1));
    for (int unsigned s = 0; s < NumSlices; s++) expect_counters(s, zero, "all cleared");

    // mixed traffic after the clear: exact where certain, bounds elsewhere
    model_counts(base);
    all_tiles(tiles);
    mixed_knobs(tiles);
    mixed_round(tiles, 30);
    wait_cycles(200);
    u_model.check_drained();
    check_counters_after(base, "mixed after clear", 1'b1);
  endtask

  // WAIT_SUM_LO then WAIT_SUM_HI under traffic: the stored half holds until the next LO read
  task automatic wait_sum_reader(ref bit done, output int unsigned reads);
    longint unsigned last[NumSlices];
    reads = 0;
    for (int unsigned s = 0; s < NumSlices; s++) last[s] = 0;
    while (!done) begin
      int unsigned s = $urandom_range(NumSlices - 1, 0);
      int unsigned other = $urandom_range(NumSlices - 1, 0);
      logic [31:0] low;
      logic [31:0] high;
      logic [31:0] again;
      logic [31:0] other_low;
      logic [31:0] max;
      longint unsigned sum;
      read_counter(s, CntWaitMax, max);
      read_counter(s, CntWaitSumLo, low);
      wait_cycles($urandom_range(40, 0));
      if (other != s) read_counter(other, CntWaitSumLo, other_low);
      read_counter(s, CntWaitSumHi, high);
      wait_cycles($urandom_range(40, 0));
      read_counter(s, CntWaitSumHi, again);
      sum = {high, low};
      if (again != high) error($sformatf("slice %0d WAIT_SUM_HI %0h, then %0h", s, high, again));
      if (sum < last[s]) error($sformatf("slice %0d WAIT_SUM went back from %0d to %0d", s, last[s], sum));
      if (max > sum) error($sformatf("slice %0d WAIT_MAX %0d above WAIT_SUM %0d", s, max, sum));
      last[s] = sum;
      reads++;
    end
  endtask

  task automatic test_counters_wait_sum();
    int unsigned tiles[$];
    int unsigned reads;
    bit done = 1'b0;
    logic [31:0] high;
    wait_init();
    mixed_prepare();
    all_tiles(tiles);
    mixed_knobs(tiles);
    fork
      begin
        mixed_round(tiles, 40);
        done = 1'b1;
      end
      wait_sum_reader(done, reads);
    join
    $display("%0d WAIT_SUM reads under traffic", reads);

    // the stored half reads zero after COUNTER_CLEAR and after rst_ni
    for (int unsigned s = 0; s < NumSlices; s++) begin
      logic [31:0] low;
      read_counter(s, CntWaitSumLo, low);
      if (low == 0) error($sformatf("slice %0d counted no wait under traffic", s));
    end
    csr_write(CsrCounterClear, 32'h1);
    read_counter(0, CntWaitSumHi, high);
    if (high != 0) error($sformatf("WAIT_SUM_HI %0h after COUNTER_CLEAR", high));
    system_reset();
    wait_init();
    for (int unsigned s = 0; s < NumSlices; s++) begin
      read_counter(s, CntWaitSumHi, high);
      if (high != 0) error($sformatf("slice %0d WAIT_SUM_HI %0h after rst_ni", s, high));
    end
    u_model.check_drained();
  endtask
