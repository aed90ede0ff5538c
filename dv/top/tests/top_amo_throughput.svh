  // tiles 0 to 4 and 6 to 8 drive slice 0, whose node (1,1) holds tile 5, so no driving tile
  // shares the home's router ejection port
  int unsigned amo_drivers[8] = '{0, 1, 2, 3, 4, 6, 7, 8};
  int unsigned amo_active;

  task automatic amo_drive(int unsigned t, int unsigned w, int unsigned count, bit one_word);
    logic [SyncAddrW-1:0] addr = one_word ? sync_addr(0, 40) : sync_addr(0, 100 + t * NumWindows + w);
    logic [3:0] opcodes[4] = '{AmoAdd, AmoXor, AmoSwap, AmoUmax};
    for (int unsigned n = 0; n < count; n++) begin
      logic [63:0] old;
      logic [3:0] opcode = one_word ? AmoAdd : opcodes[$urandom_range(3, 0)];
      amo_ok(t, w, addr, opcode, 1'b1, WakeNone, {$urandom, $urandom}, old);
    end
    amo_active--;
  endtask

  // AMO counter of slice 0 sampled twice while every driver is still busy
  task automatic amo_measure(bit one_word, int unsigned count, output int unsigned counted,
                             output int unsigned cycles);
    logic [31:0] first;
    logic [31:0] last;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    longint unsigned start = cycle;
    longint unsigned finish_cycle;
    int unsigned total = 0;
    amo_active = 0;
    for (int unsigned i = 0; i < 8; i++) begin
      for (int unsigned w = 0; w < NumWindows; w++) begin
        amo_active++;
        total += count;
        fork
          automatic int unsigned tile = amo_drivers[i];
          automatic int unsigned window = w;
          amo_drive(tile, window, count, one_word);
        join_none
      end
    end
    wait_cycles(400);
    read_counter(0, CntAmo, first);
    first_cycle = cycle;
    wait_cycles(1000);
    read_counter(0, CntAmo, last);
    last_cycle = cycle;
    if (amo_active != 8 * NumWindows) begin
      error($sformatf("%0d of %0d drivers finished before the measurement ended, rate not measured",
                      8 * NumWindows - amo_active, 8 * NumWindows));
    end
    wait fork;
    finish_cycle = cycle;
    counted = last - first;
    cycles = last_cycle - first_cycle;
    if (last <= first) error("AMO counter did not advance, rate not measured");
    $display("%s: %0d AMOs counted in %0d cycles, %0d AMOs in %0d cycles overall (%.3f per cycle)",
             one_word ? "one word" : "distinct words", last - first, last_cycle - first_cycle,
             total, finish_cycle - start, real'(total) / real'(finish_cycle - start));
  endtask

  // the two counter reads are a cycle or two apart from the window edges, so two operations of
  // slack are allowed before a target counts as missed
  function automatic string target_verdict(int unsigned counted, int unsigned cycles,
                                           int unsigned per);
    return (counted + 2) * per >= cycles ? "met" : "MISSED";
  endfunction

  task automatic test_amo_throughput();
    int unsigned distinct;
    int unsigned distinct_cycles;
    int unsigned single;
    int unsigned single_cycles;
    wait_init();
    foreach (amo_drivers[i]) begin
      set_traffic(amo_drivers[i], 0, 0);
      set_gate(amo_drivers[i], 1'b0, 0, 0, 1, 1);
    end
    amo_measure(1'b0, 24, distinct, distinct_cycles);
    amo_measure(1'b1, 12, single, single_cycles);
    $display("AMO throughput at slice 0, tiles 0-4 and 6-8 driving, 16 windows each");
    $display("  distinct words: %.3f per cycle, target 1 per cycle: %s",
             real'(distinct) / real'(distinct_cycles), target_verdict(distinct, distinct_cycles, 1));
    $display("  one word:       %.3f per cycle, target 1 per 2 cycles: %s",
             real'(single) / real'(single_cycles), target_verdict(single, single_cycles, 2));
    u_model.check_drained();
  endtask
