  typedef struct {
    logic [RangeAddrW-1:0] base;
    logic [AxiDataW-1:0]   size;
  } range_item_t;

  localparam logic [5:0] RangeHeld = {1'b1, 1'b0, StOk};
  localparam logic [5:0] RangeDone = 6'(StOk);
  localparam logic [5:0] RangeFull = 6'(StFull);
  localparam logic [5:0] RangeMisuse = 6'(StMisuse);
  localparam logic [5:0] RangePending = 6'(StPending);
  localparam logic [5:0] RangeIdle = 6'(StIdle);

  // gap between directed steps, far above the zero-load round trip
  localparam int unsigned Step = 150;

  bit range_stop = 1'b0;
  bit range_halt = 1'b0;
  bit blocked[NumTiles];
  longint unsigned gate_at[NumTiles];
  longint unsigned done_at[NumTiles];
  logic [5:0] done_status[NumTiles];

  function automatic range_item_t span(logic [RangeAddrW-1:0] base, logic [AxiDataW-1:0] size);
    return '{base: base, size: size};
  endfunction

  function automatic logic [AxiDataW-1:0] range_cmd(int unsigned domain,
                                                    logic [RangeAddrW-1:0] base);
    return (AxiDataW'(domain) << CmdDomainLsb) | AxiDataW'(base);
  endfunction

  function automatic logic [AxiDataW-1:0] barrier_cmd(int unsigned barrier, int unsigned members);
    return (AxiDataW'(members) << CmdMembersLsb) | AxiDataW'(barrier);
  endfunction

  task automatic range_add(int unsigned t, int unsigned w, int unsigned domain,
                           logic [RangeAddrW-1:0] base, logic [AxiDataW-1:0] size,
                           input int expected = AxiRespOkay);
    logic [1:0] resp;
    if (range_halt) return;
    axi_write(t, reg_addr(w, WinArg0), size, resp);
    if (range_halt) return;
    launch(t, w, WinRangeAdd, range_cmd(domain, base), expected);
  endtask

  task automatic range_group(int unsigned t, int unsigned w, int unsigned domain,
                             range_item_t items[$], input int expected = AxiRespOkay);
    foreach (items[i]) range_add(t, w, domain, items[i].base, items[i].size, expected);
    if (!range_halt) launch(t, w, WinRangeBegin, '0, expected);
  endtask

  // n items of size bytes, spaced apart, none overlapping another
  function automatic void add_spread(ref range_item_t items[$], input logic [RangeAddrW-1:0] base,
                                     int unsigned n, logic [AxiDataW-1:0] size = 16);
    for (int unsigned i = 0; i < n; i++) items.push_back(span(base + i * 'h100, size));
  endfunction

  task automatic range_release(int unsigned t, int unsigned w, input int expected = AxiRespOkay);
    if (!range_halt) launch(t, w, WinRangeEnd, '0, expected);
  endtask

  task automatic barrier_arrive(int unsigned t, int unsigned w, int unsigned barrier,
                                int unsigned members, input int expected = AxiRespOkay);
    if (!range_halt) launch(t, w, WinBarrier, barrier_cmd(barrier, members), expected);
  endtask

  // a read cut by a reset is flagged as code 15 with both flags set, which no window shows,
  // because an 'x placeholder becomes random bits in the simulator
  localparam logic [5:0] RangeCut = 6'h3f;

  task automatic range_read(int unsigned t, int unsigned w, logic [6:0] offset,
                            output logic [5:0] status);
    axi_result_t result;
    wait_result(post_read(t, reg_addr(w, offset)), result);
    if (result.aborted || result.data.size() == 0) status = RangeCut;
    else status = result.data[0][5:0];
  endtask

  // STATUS of a window whose tile is not blocked on a WAIT read
  task automatic expect_status(int unsigned t, int unsigned w, logic [5:0] expected, string step);
    logic [5:0] status;
    range_read(t, w, WinStatus, status);
    if (status !== expected) begin
      error($sformatf("%s: tile %0d window %0d STATUS %0h, expected %0h", step, t, w, status,
                      expected));
    end
  endtask

  // WAIT reads until the window completes
  task automatic settle(int unsigned t, int unsigned w, output logic [5:0] status);
    do begin
      range_read(t, w, WinWait, status);
      if (range_halt) return;
    end while (status[3:0] == StPending);
  endtask

  task automatic expect_settle(int unsigned t, int unsigned w, logic [5:0] expected, string step);
    logic [5:0] status;
    settle(t, w, status);
    if (status !== expected) begin
      error($sformatf("%s: tile %0d window %0d ended %0h, expected %0h", step, t, w, status,
                      expected));
    end
  endtask

  // STATUS polls without blocking the core, up to limit cycles
  task automatic poll(int unsigned t, int unsigned w, int unsigned limit,
                      output logic [5:0] status);
    longint unsigned start = cycle;
    do begin
      range_read(t, w, WinStatus, status);
      if (status[3:0] != StPending || range_halt) return;
      wait_cycles($urandom_range(20, 4));
    end while (cycle < start + limit);
  endtask

  // block the core on a WAIT read and wait until its clock stops
  task automatic block_on(int unsigned t, int unsigned w);
    blocked[t] = 1'b1;
    done_status[t] = RangeCut;
    fork
      automatic int unsigned tile = t;
      automatic int unsigned window = w;
      begin
        logic [5:0] status;
        settle(tile, window, status);
        done_status[tile] = status;
        done_at[tile] = cycle;
        blocked[tile] = 1'b0;
      end
    join_none
    wait_frozen(t);
    gate_at[t] = cycle;
  endtask

  task automatic expect_blocked(int unsigned t, string step);
    if (!blocked[t] || !frozen[t]) begin
      error($sformatf("%s: tile %0d not waiting gated (blocked %0d frozen %0d status %0h)", step,
                      t, blocked[t], frozen[t], done_status[t]));
    end
  endtask

  // a blocked tile must be released with the given status within limit cycles
  task automatic expect_unblocked(int unsigned t, logic [5:0] expected, string step,
                                  int unsigned limit = 2000);
    for (int unsigned i = 0; i < limit && blocked[t]; i++) @(posedge clk);
    if (blocked[t]) error($sformatf("%s: tile %0d still waiting after %0d cycles", step, t, limit));
    else if (done_status[t] !== expected) begin
      error($sformatf("%s: tile %0d ended %0h, expected %0h", step, t, done_status[t], expected));
    end
  endtask

  // slice counters against the model, for tests whose every range and barrier is predicted
  task automatic check_range_counters();
    logic [31:0] value;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      read_counter(s, CntRangeBlocked, value);
      if (value != u_model.expected_range_blocked(s)) begin
        error($sformatf("slice %0d RANGE_BLOCKED %0d, model %0d", s, value,
                        u_model.expected_range_blocked(s)));
      end
      read_counter(s, CntBarrier, value);
      if (value != u_model.expected_barrier_releases(s)) begin
        error($sformatf("slice %0d BARRIER %0d, model %0d", s, value,
                        u_model.expected_barrier_releases(s)));
      end
    end
  endtask

  task automatic range_backpressure(int unsigned first, int unsigned last);
    for (int unsigned t = first; t <= last; t++) set_traffic(t, $urandom_range(2, 0), $urandom_range(30, 0));
  endtask

  `include "tests/top_range_directed.svh"
  `include "tests/top_range_capacity.svh"
  `include "tests/top_range_random.svh"
  `include "tests/top_range_barrier.svh"
  `include "tests/top_range_purge.svh"
  `include "tests/top_window_misuse.svh"

`ifdef TOP_RANGE
  function automatic bit range_known(string name);
    case (name)
      "top_range_c_lock", "top_range_byte_in_word", "top_range_nesting",
          "top_range_launch_checks", "top_range_end_race", "top_range_fill_mid_group",
          "top_range_misuse_discarded", "top_range_cap_starve", "top_range_full_holder",
          "top_range_block_between_passes",
          "top_range_random_overlap", "top_range_tile_reset", "top_range_rst_mid_traffic",
          "top_barrier_all", "top_barrier_all_large", "top_barrier_episodes",
          "top_barrier_misuse", "top_barrier_next_during_release",
          "top_barrier_next_during_release_large", "top_range_purge_unblock",
          "top_range_purge_two_domains", "top_window_misuse":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic range_test(string name);
    case (name)
      "top_range_c_lock": test_range_c_lock();
      "top_range_byte_in_word": test_range_byte_in_word();
      "top_range_nesting": test_range_nesting();
      "top_range_launch_checks": test_range_launch_checks();
      "top_range_end_race": test_range_end_race();
      "top_range_fill_mid_group": test_range_fill_mid_group();
      "top_range_misuse_discarded": test_range_misuse_discarded();
      "top_range_cap_starve": test_range_cap_starve();
      "top_range_full_holder": test_range_full_holder();
      "top_range_block_between_passes": test_range_block_between_passes();
      "top_range_random_overlap": test_range_random_overlap();
      "top_range_tile_reset": test_range_tile_reset();
      "top_range_rst_mid_traffic": test_range_rst_mid_traffic();
      "top_barrier_all", "top_barrier_all_large": test_barrier_all();
      "top_barrier_episodes": test_barrier_episodes();
      "top_barrier_misuse": test_barrier_misuse();
      "top_barrier_next_during_release", "top_barrier_next_during_release_large":
      test_barrier_next_during_release();
      "top_range_purge_unblock": test_range_purge_unblock(1'b0);
      "top_range_purge_two_domains": test_range_purge_unblock(1'b1);
      "top_window_misuse": test_window_misuse();
      default: abort("unknown test");
    endcase
  endtask
`endif
