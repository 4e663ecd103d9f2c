function automatic void configure_flow_test();
endfunction

function automatic bit is_flow_test(string name);
  return 0;
endfunction

task automatic run_flow_test();
endtask
