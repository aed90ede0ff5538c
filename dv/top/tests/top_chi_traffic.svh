// CHI traffic tests

function automatic bit chi_traffic_known(string name);
  return 1'b0;
endfunction

task automatic chi_traffic_test(string name);
endtask
