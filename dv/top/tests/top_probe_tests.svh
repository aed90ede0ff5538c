  `include "tests/top_probe_nack_pass.svh"
  `include "tests/top_probe_launch_order.svh"
  `include "tests/top_probe_poison_race.svh"
  `include "tests/top_probe_doorbell_clear.svh"

`ifdef TOP_QLOCK
  function automatic int unsigned probe_number(string name);
    case (name)
      "top_probe_nack_pass": return 1;
      "top_probe_launch_order": return 2;
      "top_probe_poison_race": return 3;
      "top_probe_doorbell_clear": return 4;
      default: return 0;
    endcase
  endfunction

  function automatic bit probe_known(string name);
    return probe_number(name) != 0;
  endfunction

  // one process per test, as for the far-atomics tests
  int unsigned probe_selected = 0;
  bit probe_finished = 1'b0;

  initial begin
    wait (probe_selected == 1);
    test_probe_nack_pass();
    probe_finished = 1'b1;
  end

  initial begin
    wait (probe_selected == 2);
    test_probe_launch_order();
    probe_finished = 1'b1;
  end

  initial begin
    wait (probe_selected == 3);
    test_probe_poison_race();
    probe_finished = 1'b1;
  end

  initial begin
    wait (probe_selected == 4);
    test_probe_doorbell_clear();
    probe_finished = 1'b1;
  end

  task automatic probe_test(string name);
    probe_selected = probe_number(name);
    wait (probe_finished);
  endtask
`endif
