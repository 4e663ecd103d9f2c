`include "tb_home_tests_flows.svh"
`include "tb_home_tests_errors.svh"
`include "tb_home_tests_resets.svh"

// TEST SETUP
// Test defaults are set before the plusargs are read, so a run line can still override them.
function automatic void configure_test();
  configure_flow_test();
  configure_error_test();
  configure_reset_test();
  case (cfg.test)
    "rand": begin
      cfg.io_ops    = 600;
      cfg.agent_ops = 400;
    end
    "rand_errors": begin
      cfg.mem_rd_slverr_permille = 20;
      cfg.mem_rd_decerr_permille = 10;
      cfg.mem_wr_slverr_permille = 20;
      cfg.mem_wr_decerr_permille = 10;
      cfg.mem_poison_permille    = 30;
      cfg.io_poison_percent      = 10;
      cfg.agent_poison_percent   = 10;
    end
    "rand_backpressure": begin
      cfg.agent_credits          = '{1, 1, 1};
      cfg.agent_credit_delay_max = 12;
      cfg.mem_awready_percent    = 30;
      cfg.mem_wready_percent     = 30;
      cfg.mem_arready_percent    = 30;
      cfg.snoop_delay_max        = 20;
    end
    "rand_evict": begin
      // More lines than ways in every set the pool uses, so misses allocate into full sets.
      cfg.pool_sets   = 2;
      cfg.pool_lines  = 6 * cfg.sf_ways + 4;
      cfg.cache_lines = 6;
    end
    "rand_hot": begin
      cfg.pool_lines  = 3;
      cfg.pool_sets   = 1;
      cfg.cache_lines = 2;
    end
    default: ;
  endcase
endfunction

task automatic run_test();
  if (is_flow_test(cfg.test)) begin
    run_flow_test();
    return;
  end
  if (is_error_test(cfg.test)) begin
    run_error_test();
    return;
  end
  if (is_reset_test(cfg.test)) begin
    run_reset_test();
    return;
  end
  case (cfg.test)
    "rand", "rand_errors", "rand_backpressure", "rand_evict", "rand_hot": test_rand();
    default: mkc_hn_tb_error($sformatf("no test named %s", cfg.test));
  endcase
endtask

// RANDOM TRAFFIC
task automatic test_rand();
  wait_done();
  check_first_credits();
endtask

// Every port hands out its first credit within the specification's bound after reset.
function automatic void check_first_credits();
  int limit = cfg.first_credit_limit();
  if (bridge.first_credit_delay < 0 || bridge.first_credit_delay > limit) begin
    mkc_hn_tb_error($sformatf("first I/O credit %0d cycles after cycle 1, limit %0d",
                              bridge.first_credit_delay, limit));
  end
  foreach (agents[port]) begin
    if (agents[port].first_credit_delay < 0 || agents[port].first_credit_delay > limit) begin
      mkc_hn_tb_error($sformatf("first credit of CPU port %0d %0d cycles after cycle 1, limit %0d",
                                port, agents[port].first_credit_delay, limit));
    end
  end
endfunction
