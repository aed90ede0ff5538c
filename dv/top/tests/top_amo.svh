  function automatic bit amo_known(string name);
    return 1'b0;
  endfunction

  task automatic amo_test(string name);
    abort("unknown test");
  endtask
