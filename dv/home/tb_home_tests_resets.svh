function automatic void configure_reset_test();
endfunction

function automatic bit is_reset_test(string name);
  return 0;
endfunction

task automatic run_reset_test();
endtask
