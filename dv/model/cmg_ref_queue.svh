  // queue of every lock: acquires launched and not yet released, in launch order

  typedef struct {
    int unsigned     tile;
    int unsigned     window;
    logic            shared;
    longint unsigned launch_cycle;
    // earliest cycle at which the ACQ can reach the home
    longint unsigned earliest;
    longint unsigned pending_seen;
    bit              granted;
    longint unsigned grant_cycle;
    logic            poison;
    // no other request of the lock could meet this one at the home
    bit              alone;
    bit              before_clear;
  } acquire_t;

  acquire_t lock_queue[logic [LockAddrW-1:0]][$];
  bit lock_certain[logic [LockAddrW-1:0]];
  bit lock_reset_seen[logic [LockAddrW-1:0]];
  logic lock_last_shared[logic [LockAddrW-1:0]];

  // earliest arrival at the home of the latest REL of any release, of a writer's release and of
  // a reader's release since the last writer grant
  longint unsigned lock_rel_any[logic [LockAddrW-1:0]];
  longint unsigned lock_rel_writer[logic [LockAddrW-1:0]];
  longint unsigned lock_rel_reader[logic [LockAddrW-1:0]];

  // lock counters of each slice since its last COUNTER_CLEAR, as low and high bounds
  typedef struct {
    int unsigned     acq_low;
    int unsigned     acq_high;
    int unsigned     shared_low;
    int unsigned     shared_high;
    int unsigned     contended_low;
    int unsigned     contended_high;
    int unsigned     drain_low;
    int unsigned     drain_high;
    longint unsigned sum_low;
    longint unsigned sum_high;
    longint unsigned max_low;
    longint unsigned max_high;
    // an abandoned register reports a wait that the ports never see end
    bit              waits_open;
  } lock_counts_t;

  lock_counts_t lock_counts[NumSlices];
  longint unsigned last_clear[NumSlices];
  // an ACQ launched this soon after a COUNTER_CLEAR may still be counted before it
  localparam longint unsigned ClearSettle = 16;
  int unsigned drain_grants_seen = 0;
  int unsigned shared_grants_seen = 0;

  // cycles between the measuring points of a wait and the port cycles
  localparam longint unsigned QueueWaitSlack = 2;

  function automatic int unsigned home_hops(int unsigned t, logic [LockAddrW-1:0] lock);
    cmg_node_t node = Cfg.slice_node[lock_slice(lock)];
    int tx = t % Cfg.mesh_x;
    int ty = t / Cfg.mesh_x;
    return (tx > node.x ? tx - node.x : node.x - tx) + (ty > node.y ? ty - node.y : node.y - ty);
  endfunction

  function automatic longint unsigned later(longint unsigned a, longint unsigned b);
    return a > b ? a : b;
  endfunction

  function automatic longint unsigned lock_value(ref longint unsigned times[logic [LockAddrW-1:0]],
                                                 input logic [LockAddrW-1:0] lock);
    return times.exists(lock) ? times[lock] : 0;
  endfunction

  function automatic int queue_find(logic [LockAddrW-1:0] lock, int unsigned t, int unsigned w);
    if (!lock_queue.exists(lock)) return -1;
    foreach (lock_queue[lock][i]) begin
      if (lock_queue[lock][i].tile == t && lock_queue[lock][i].window == w) return i;
    end
    return -1;
  endfunction

  function automatic bit lock_held(logic [LockAddrW-1:0] lock);
    if (!lock_queue.exists(lock)) return 1'b0;
    foreach (lock_queue[lock][i]) if (lock_queue[lock][i].granted) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit lock_queued(logic [LockAddrW-1:0] lock);
    return lock_queue.exists(lock) && lock_queue[lock].size() != 0;
  endfunction

  // another request of the lock may reach the home while a waiter is there
  function automatic void queue_other_launch(logic [LockAddrW-1:0] lock);
    if (!lock_queue.exists(lock)) return;
    foreach (lock_queue[lock][i]) begin
      if (!lock_queue[lock][i].granted) lock_queue[lock][i].alone = 1'b0;
    end
  endfunction

  function automatic bit lock_looks_free(logic [LockAddrW-1:0] lock);
    if (lock_queued(lock) || lock_reset_seen.exists(lock)) return 1'b0;
    if (lock_busy_until.exists(lock) && cycle <= lock_busy_until[lock]) return 1'b0;
    for (int unsigned t = 0; t < NumTiles; t++) begin
      foreach (maybe_next[t][i]) if (maybe_next[t][i].lock == lock) return 1'b0;
      for (int unsigned w = 0; w < NumWindows; w++) begin
        if (win[t][w].state == WinLoose && win[t][w].lock == lock) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // an accepted launch of LOCK_ACQ
  function automatic void queue_join(int unsigned t, int unsigned w, longint unsigned launched);
    logic [LockAddrW-1:0] lock = win[t][w].lock;
    int unsigned s = lock_slice(lock);
    acquire_t entry;
    entry.tile = t;
    entry.window = w;
    entry.shared = win[t][w].shared;
    entry.launch_cycle = launched;
    entry.earliest = launched + 2 * home_hops(t, lock) + 4;
    entry.pending_seen = launched;
    entry.granted = 1'b0;
    entry.grant_cycle = 0;
    entry.poison = 1'b0;
    entry.alone = lock_looks_free(lock);
    entry.before_clear = last_clear[s] != 0 && launched < last_clear[s] + ClearSettle;
    queue_other_launch(lock);

    // a window whose launch was in doubt joins late, at the place of its launch
    for (int i = lock_queue[lock].size(); i >= 0; i--) begin
      if (i == 0 || lock_queue[lock][i-1].launch_cycle <= launched) begin
        lock_queue[lock].insert(i, entry);
        break;
      end
    end
    acq_sent[s]++;
    lock_counts[s].acq_high++;
    lock_counts[s].contended_high++;
    if (entry.shared) lock_counts[s].shared_high++;
  endfunction

  function automatic void queue_pending_seen(int unsigned t, int unsigned w,
                                             longint unsigned ar_cycle);
    int i = queue_find(win[t][w].lock, t, w);
    if (i < 0) return;
    if (ar_cycle > lock_queue[win[t][w].lock][i].pending_seen) begin
      lock_queue[win[t][w].lock][i].pending_seen = ar_cycle;
    end
  endfunction

  function automatic string window_name(int unsigned t, int unsigned w);
    return $sformatf("tile %0d window %0d", t, w);
  endfunction

  // a grant seen at the ports
  function automatic void observe_grant(int unsigned t, int unsigned w, logic poison);
    logic [LockAddrW-1:0] lock = win[t][w].lock;
    int unsigned s = lock_slice(lock);
    int i = queue_find(lock, t, w);
    acquire_t me;
    bit readers_hold = 1'b0;
    bit contended;
    bit counted;
    longint unsigned wait_low = 0;
    longint unsigned wait_high;

    if (i < 0) begin
      fail($sformatf("%s granted lock %s with no acquire in the queue", window_name(t, w),
                     hex(lock)));
      return;
    end
    me = lock_queue[lock][i];

    // holders and the queue ahead
    foreach (lock_queue[lock][k]) begin
      if (k != i && lock_queue[lock][k].granted && lock_queue[lock][k].shared) readers_hold = 1'b1;
    end
    foreach (lock_queue[lock][k]) begin
      acquire_t other = lock_queue[lock][k];
      if (k == i) continue;
      if (other.granted) begin
        if (!me.shared || !other.shared) begin
          fail($sformatf("lock %s granted %s to %s while %s holds it %s", hex(lock),
                         me.shared ? "shared" : "exclusive", window_name(t, w),
                         window_name(other.tile, other.window),
                         other.shared ? "shared" : "exclusive"));
        end else begin
          if (other.poison != poison) begin
            fail($sformatf("lock %s granted to reader %s with poison %0d beside reader %s with %0d",
                           hex(lock), window_name(t, w), poison,
                           window_name(other.tile, other.window), other.poison));
          end
        end
      end else if (lock_certain.exists(lock) && k < i && (!me.shared || !other.shared)) begin
        fail($sformatf("lock %s granted %s to %s while %s %s queued ahead of it has not %s",
                       hex(lock), me.shared ? "shared" : "exclusive", window_name(t, w),
                       other.shared ? "reader" : "writer", window_name(other.tile, other.window),
                       readers_hold ? "held (one group of readers at a time)" : "released"));
      end
    end

    // poison mark
    if (lock_poison.exists(lock) && lock_poison[lock] != PoisonUnknown &&
        lock_poison[lock] != {1'b0, poison}) begin
      fail($sformatf("lock %s granted to %s with poison %0d, expected %0d", hex(lock),
                     window_name(t, w), poison, lock_poison[lock]));
    end
    if (!lock_poison.exists(lock) && poison) begin
      fail($sformatf("lock %s granted poisoned to %s on first use", hex(lock), window_name(t, w)));
    end

    // A writer behind a reader group is granted by the home only after it has counted every
    // reader's REL, so a grant seen before the earliest arrival of one of them is too early.
    if (!me.shared && cycle < lock_value(lock_rel_reader, lock)) begin
      fail($sformatf("writer %s granted lock %s at %0d, before a reader's REL can reach the home at %0d",
                     window_name(t, w), hex(lock), cycle, lock_value(lock_rel_reader, lock)));
    end

    // contention as far as the ports decide it
    contended = cycle < (me.shared ? lock_value(lock_rel_writer, lock) : lock_value(lock_rel_any, lock));
    if (lock_certain.exists(lock)) begin
      contended |= me.earliest < (me.shared ? lock_value(lock_rel_writer, lock) :
                                  lock_value(lock_rel_any, lock));
    end
    counted = !me.alone || lock_reset_seen.exists(lock);
    if (!me.before_clear) begin
      lock_counts[s].acq_low++;
      if (me.shared) lock_counts[s].shared_low++;
      if (contended) lock_counts[s].contended_low++;
    end
    if (!counted) lock_counts[s].contended_high--;

    // reader-to-writer handoffs
    if (!me.shared) begin
      bit after_readers = lock_last_shared.exists(lock) && lock_last_shared[lock];
      if (after_readers || lock_reset_seen.exists(lock)) lock_counts[s].drain_high++;
      if (after_readers && lock_certain.exists(lock) && !me.before_clear &&
          me.earliest < lock_value(lock_rel_reader, lock)) begin
        lock_counts[s].drain_low++;
      end
      if (after_readers) drain_grants_seen++;
      lock_rel_reader[lock] = 0;
    end else begin
      shared_grants_seen++;
    end
    lock_last_shared[lock] = me.shared;

    // wait reported for every grant that the home did not make on acceptance
    wait_high = cycle - me.launch_cycle + QueueWaitSlack;
    if (lock_certain.exists(lock) && me.pending_seen > me.earliest + QueueWaitSlack) begin
      wait_low = me.pending_seen - me.earliest - QueueWaitSlack;
    end
    if (counted) begin
      lock_counts[s].sum_high += wait_high;
      lock_counts[s].max_high = later(lock_counts[s].max_high, wait_high);
    end
    if (contended && !me.before_clear) begin
      lock_counts[s].sum_low += wait_low;
      lock_counts[s].max_low = later(lock_counts[s].max_low, wait_low);
    end

    lock_queue[lock][i].granted = 1'b1;
    lock_queue[lock][i].grant_cycle = cycle;
    lock_queue[lock][i].poison = poison;
    grants_of_window[t][w]++;
    grant_index[t][w] = grant_log.size();
    grant_log.push_back('{lock: lock, tile: t, window: w, launch_cycle: me.launch_cycle,
                          grant_cycle: cycle, release_cycle: 0, poison: poison,
                          shared: me.shared});
    win[t][w].state = WinHold;
    win[t][w].poison = {1'b0, poison};
    win[t][w].code = StOk;
  endfunction

  // lock release, from LOCK_REL or from the tile reset sequence
  function automatic void release_lock(int unsigned t, int unsigned w, logic [1:0] poison,
                                       bit by_reset);
    logic [LockAddrW-1:0] lock = win[t][w].lock;
    int unsigned h = home_hops(t, lock);
    // a release by the recovery sequence leaves the tile later than a LOCK_REL would, and
    // its REL is taken as leaving at the reset
    longint unsigned rel = cycle + 2 * h + (by_reset ? 0 : 4);
    int i = queue_find(lock, t, w);
    if (i >= 0) lock_queue[lock].delete(i);
    if (grant_log.size() > grant_index[t][w] && grant_log[grant_index[t][w]].tile == t &&
        grant_log[grant_index[t][w]].window == w) begin
      grant_log[grant_index[t][w]].release_cycle = cycle;
    end

    lock_poison[lock] = lock_abandoned.exists(lock) ? PoisonUnknown : poison;
    lock_rel_any[lock] = later(lock_value(lock_rel_any, lock), rel);
    if (win[t][w].shared) begin
      lock_rel_reader[lock] = later(lock_value(lock_rel_reader, lock), rel);
      lock_idle_from[lock] = later(lock_value(lock_idle_from, lock), rel);
    end else begin
      lock_rel_writer[lock] = later(lock_value(lock_rel_writer, lock), rel);
      lock_idle_from[lock] = later(lock_value(lock_idle_from, lock), rel + 1);
    end

    maybe_next[t].push_back('{lock: lock, abandoned: 1'b0, cycle: cycle});
    lock_busy_until[lock] = cycle + ReleaseAllowance;
    lock_evict_scan(lock);
    lock_rescan_at(lock, lock_idle_from[lock]);
  endfunction

  // a waiting window of a reset tile leaves the queue, and its register stays there unseen
  function automatic void queue_abandon(int unsigned t, int unsigned w);
    logic [LockAddrW-1:0] lock = win[t][w].lock;
    int unsigned s = lock_slice(lock);
    int i = queue_find(lock, t, w);
    if (i >= 0) begin
      lock_queue[lock].delete(i);
    end else begin
      // a launch still in doubt may have reached the home
      lock_counts[s].acq_high++;
      lock_counts[s].contended_high++;
      if (win[t][w].shared) lock_counts[s].shared_high++;
    end
    if (!win[t][w].shared) lock_counts[s].drain_high++;
    lock_counts[s].waits_open = 1'b1;
    lock_reset_seen[lock] = 1'b1;
  endfunction

  function automatic void queue_tile_reset(int unsigned t);
    for (int unsigned w = 0; w < NumWindows; w++) begin
      if (win[t][w].op == OpAcq || (win[t][w].state == WinHold && win[t][w].op != OpRange)) begin
        lock_reset_seen[win[t][w].lock] = 1'b1;
      end
    end
    foreach (maybe_next[t][i]) lock_reset_seen[maybe_next[t][i].lock] = 1'b1;
  endfunction

  function automatic void queue_counter_clear(logic [31:0] slices);
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (!slices[s]) continue;
      lock_counts[s] = '{default: 0};
      last_clear[s] = cycle;
      foreach (lock_queue[lock]) begin
        if (lock_slice(lock) != s) continue;
        foreach (lock_queue[lock][i]) begin
          if (lock_queue[lock][i].granted) continue;
          lock_queue[lock][i].before_clear = 1'b1;
          lock_counts[s].acq_high++;
          lock_counts[s].contended_high++;
          if (lock_queue[lock][i].shared) lock_counts[s].shared_high++;
        end
      end
    end
  endfunction

  function automatic void queue_reset_all();
    lock_queue.delete();
    lock_certain.delete();
    lock_reset_seen.delete();
    lock_last_shared.delete();
    lock_rel_any.delete();
    lock_rel_writer.delete();
    lock_rel_reader.delete();
    lock_idle_from.delete();
    for (int unsigned s = 0; s < NumSlices; s++) begin
      lock_counts[s] = '{default: 0};
      last_clear[s] = 0;
    end
    drain_grants_seen = 0;
    shared_grants_seen = 0;
  endfunction

  // queries for tests

  // ACQs of the lock reach its home in launch order, as a directed test arranges at zero load
  function automatic void set_lock_certain(logic [LockAddrW-1:0] lock, bit certain = 1'b1);
    if (certain) lock_certain[lock] = 1'b1;
    else lock_certain.delete(lock);
  endfunction

  function automatic lock_counts_t lock_counter_bounds(int unsigned slice);
    return lock_counts[slice];
  endfunction

  // counters of one slice as read over APB, against the bounds since the last COUNTER_CLEAR.
  // The wait bounds hold only where queue locks are the slice's only waits.
  function automatic void check_lock_counters(int unsigned slice, logic [31:0] acq,
                                              logic [31:0] acq_shared, logic [31:0] contended,
                                              logic [31:0] drain, logic [63:0] wait_sum,
                                              logic [31:0] wait_max);
    lock_counts_t c = lock_counts[slice];
    if (acq < c.acq_low || acq > c.acq_high) begin
      fail($sformatf("slice %0d ACQ %0d, expected %0d to %0d", slice, acq, c.acq_low, c.acq_high));
    end
    if (acq_shared < c.shared_low || acq_shared > c.shared_high || acq_shared > acq) begin
      fail($sformatf("slice %0d ACQ_SHARED %0d, expected %0d to %0d and at most ACQ %0d", slice,
                     acq_shared, c.shared_low, c.shared_high, acq));
    end
    if (contended < c.contended_low || contended > c.contended_high || contended > acq) begin
      fail($sformatf("slice %0d ACQ_CONTENDED %0d, expected %0d to %0d and at most ACQ %0d",
                     slice, contended, c.contended_low, c.contended_high, acq));
    end
    if (drain < c.drain_low || drain > c.drain_high || drain > contended) begin
      fail($sformatf("slice %0d DRAIN_GRANT %0d, expected %0d to %0d and at most ACQ_CONTENDED %0d",
                     slice, drain, c.drain_low, c.drain_high, contended));
    end
    if (c.waits_open) begin
      c.sum_high = '1;
      c.max_high = '1;
    end
    if (wait_sum < c.sum_low || wait_sum > c.sum_high) begin
      fail($sformatf("slice %0d WAIT_SUM %0d, expected %0d to %0d", slice, wait_sum, c.sum_low,
                     c.sum_high));
    end
    if (wait_max < c.max_low || wait_max > c.max_high || wait_max > wait_sum) begin
      fail($sformatf("slice %0d WAIT_MAX %0d, expected %0d to %0d", slice, wait_max, c.max_low,
                     c.max_high));
    end
  endfunction
