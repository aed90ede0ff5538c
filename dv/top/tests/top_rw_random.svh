`ifdef TOP_QLOCK

  function automatic bit rw_random_known(string name);
    return 1'b0;
  endfunction

  task automatic rw_random_test(string name);
    abort("unknown test");
  endtask

`endif
