  function automatic bit range_known(string name);
    return 1'b0;
  endfunction

  task automatic range_test(string name);
    abort("unknown test");
  endtask
