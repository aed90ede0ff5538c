  // lock-table occupancy of every home set: a lock takes a way while it is held or has
  // waiters and until its RELs and last ACTIVE are in, and a poisoned lock released with no
  // waiter keeps its way until a full set evicts it

  localparam int unsigned LockWays = Cfg.lock_ways;

  // locks ever acquired, per home set slice * lock_sets + set
  logic [LockAddrW-1:0] set_locks[int unsigned][$];
  bit lock_evict_possible[logic [LockAddrW-1:0]];
  int unsigned nack_seen = 0;
  // NACKs to a tile whose every open acquire is shared
  int unsigned nack_shared_seen = 0;
  logic [31:0] errlog_low = '0;
  bit errlog_head_seen = 1'b0;
  int unsigned evictions_seen = 0;

  typedef struct {
    longint unsigned      cycle;
    logic [LockAddrW-1:0] lock;
  } rescan_t;

  rescan_t rescans[$];

  function automatic int unsigned home_set(logic [LockAddrW-1:0] a);
    return lock_slice(a) * Cfg.lock_sets + lock_set(a);
  endfunction

  function automatic void lock_note(logic [LockAddrW-1:0] a);
    int unsigned s = home_set(a);
    foreach (set_locks[s][i]) if (set_locks[s][i] == a) return;
    set_locks[s].push_back(a);
  endfunction

  // the lock may be held or waited for at its home
  function automatic bit lock_maybe_busy(logic [LockAddrW-1:0] a);
    if (lock_queued(a)) return 1'b1;
    if (lock_busy_until.exists(a) && cycle <= lock_busy_until[a]) return 1'b1;
    for (int unsigned t = 0; t < NumTiles; t++) begin
      foreach (maybe_next[t][i]) if (maybe_next[t][i].lock == a) return 1'b1;
      for (int unsigned w = 0; w < NumWindows; w++) begin
        if (win[t][w].state == WinLoose && win[t][w].lock == a) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // No window holds the lock, and its RELs and last ACTIVE can all be in. A waiting window
  // does not keep the entry, because its ACQ may not have reached the home yet.
  function automatic bit lock_maybe_poisoned_free(logic [LockAddrW-1:0] a);
    if (!lock_poison.exists(a) || lock_poison[a] == PoisonClear || lock_held(a)) return 1'b0;
    return !lock_idle_from.exists(a) || cycle >= lock_idle_from[a];
  endfunction

  // ways of the set that may be taken by locks other than a, busy only or busy and poisoned
  function automatic int unsigned set_taken(logic [LockAddrW-1:0] a, bit with_poisoned);
    int unsigned s = home_set(a);
    int unsigned n = 0;
    foreach (set_locks[s][i]) begin
      logic [LockAddrW-1:0] other = set_locks[s][i];
      if (other == a) continue;
      if (lock_maybe_busy(other) || (with_poisoned && lock_maybe_poisoned_free(other))) n++;
    end
    return n;
  endfunction

  // a lock of the set that may need a way can evict any poisoned free entry once the set may
  // be full, so the mark of each such lock becomes unknown
  function automatic void lock_evict_scan(logic [LockAddrW-1:0] a);
    int unsigned s = home_set(a);
    foreach (set_locks[s][i]) begin
      logic [LockAddrW-1:0] needer = set_locks[s][i];
      if (lock_held(needer) || !lock_has_acquirer(needer)) continue;
      if (set_taken(needer, 1'b1) < LockWays) continue;
      foreach (set_locks[s][k]) begin
        logic [LockAddrW-1:0] victim = set_locks[s][k];
        if (victim == needer || !lock_maybe_poisoned_free(victim)) continue;
        lock_poison[victim] = PoisonUnknown;
        lock_evict_possible[victim] = 1'b1;
        errlog_possible = 1;
      end
    end
  endfunction

  function automatic bit lock_has_acquirer(logic [LockAddrW-1:0] a);
    if (lock_queued(a)) return 1'b1;
    for (int unsigned t = 0; t < NumTiles; t++) begin
      for (int unsigned w = 0; w < NumWindows; w++) begin
        if (win[t][w].state == WinLoose && win[t][w].lock == a) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // a NACK to tile t: one of its acquires must be of a lock whose set may be full of busy ways
  function automatic void lock_nack(int unsigned t);
    bit legal = 1'b0;
    bit any = 1'b0;
    bit window_open = 1'b0;
    bit some_exclusive = 1'b0;
    nack_seen++;
    for (int unsigned w = 0; w < NumWindows; w++) begin
      if (!((win[t][w].state == WinPending || win[t][w].state == WinLoose) && win[t][w].op == OpAcq))
        continue;
      any = 1'b1;
      window_open = 1'b1;
      some_exclusive |= !win[t][w].shared;
      if (!lock_held(win[t][w].lock) && set_taken(win[t][w].lock, 1'b0) >= LockWays)
        legal = 1'b1;
    end
    foreach (maybe_next[t][i]) begin
      any = 1'b1;
      some_exclusive |= maybe_next[t][i].abandoned;
      if (set_taken(maybe_next[t][i].lock, 1'b0) >= LockWays) legal = 1'b1;
    end
    if (window_open && !some_exclusive) nack_shared_seen++;
    if (!any) fail($sformatf("NACK to tile %0d, which has no acquire open", t));
    else if (!legal) fail($sformatf("NACK to tile %0d while no set of its acquires can be full", t));
  endfunction

  // an error record of an evicted poisoned lock
  function automatic void lock_evicted(logic [LockAddrW-1:0] a);
    evictions_seen++;
    if (!lock_evict_possible.exists(a)) begin
      fail($sformatf("poisoned lock %s evicted although its set was never full with a lock waiting for a way",
                     hex(a)));
    end
  endfunction

  // a kept entry can become evictable by time alone, once the last REL can have arrived
  function automatic void lock_rescan_at(logic [LockAddrW-1:0] a, longint unsigned at);
    if (at > cycle) rescans.push_back('{cycle: at, lock: a});
  endfunction

  function automatic void locks_tick();
    rescan_t due[$];
    rescan_t keep[$];
    if (rescans.size() == 0) return;
    foreach (rescans[i]) begin
      if (rescans[i].cycle <= cycle) due.push_back(rescans[i]);
      else keep.push_back(rescans[i]);
    end
    rescans = keep;
    foreach (due[i]) lock_evict_scan(due[i].lock);
  endfunction

  function automatic void locks_reset_all();
    rescans.delete();
    set_locks.delete();
    lock_busy_until.delete();
    lock_evict_possible.delete();
  endfunction
