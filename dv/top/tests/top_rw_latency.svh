`ifdef TOP_QLOCK

  function automatic bit rw_latency_known(string name);
    return 1'b0;
  endfunction

  task automatic rw_latency_test(string name);
    abort("unknown test");
  endtask

`endif
