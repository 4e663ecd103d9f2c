function automatic void configure_error_test();
endfunction

function automatic bit is_error_test(string name);
  return 0;
endfunction

task automatic run_error_test();
endtask
