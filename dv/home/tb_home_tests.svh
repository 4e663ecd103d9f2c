// REGISTERS
localparam int REG_ID = 'h000;
localparam int REG_PARAM0 = 'h004;
localparam int REG_PARAM1 = 'h008;
localparam int REG_PARAM2 = 'h00C;
localparam int REG_INT_STATUS = 'h010;
localparam int REG_INT_MASK = 'h014;
localparam int REG_INT_CLEAR = 'h018;
localparam int REG_LOG_STATUS = 'h020;
localparam int REG_LOG_HEAD0 = 'h024;
localparam int REG_LOG_HEAD1 = 'h028;
localparam int REG_LOG_HEAD2 = 'h02C;
localparam int REG_LOG_HEAD3 = 'h030;
localparam int REG_LOG_POP = 'h034;
localparam int REG_LOG_OVERFLOW = 'h038;
localparam int REG_COUNTER = 'h040;
localparam int REG_SNOOP_TIMEOUT = 'h080;
localparam int REG_MEM_TIMEOUT = 'h084;
localparam int REG_REQ_TIMEOUT = 'h088;
localparam int EVENT_TYPES = 12;
localparam int IRQ_LIMIT = 16;  // failing memory response to irq
localparam int WAIT_LIMIT = 20000;

`include "tb_home_tests_flows.svh"
`include "tb_home_tests_errors.svh"
`include "tb_home_tests_resets.svh"
`include "tb_home_tests_victims.svh"
`include "tb_home_tests_err_queued.svh"
`include "tb_home_tests_err_runs.svh"
`include "tb_home_tests_queues.svh"

// TEST SETUP
// Test defaults are set before the plusargs are read, so a run line can still override them.
function automatic void configure_test();
  configure_flow_test();
  configure_error_test();
  configure_reset_test();
  configure_victim_test();
  configure_err_queued_test();
  configure_err_runs_test();
  configure_queue_test();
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
      cfg.io_credit_late_percent = 100;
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
    "rand_tag_reuse": begin
      cfg.io_max_writes         = 2;
      cfg.io_same_cycle_percent = 100;
      cfg.io_ack_delay_max      = 0;
      cfg.pool_lines            = 8;
    end
    "rand_strict": begin
      // One stream of strict writes at full rate, the pattern the bridge's commit order makes.
      cfg.io_streams         = 1;
      cfg.io_relaxed_percent = 0;
      cfg.io_read_percent    = 0;
      cfg.io_req_percent     = 100;
      cfg.io_abort_permille  = 0;
      cfg.agent_req_percent  = 60;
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
  if (is_victim_test(cfg.test)) begin
    run_victim_test();
    return;
  end
  if (is_err_queued_test(cfg.test)) begin
    run_err_queued_test();
    return;
  end
  if (is_err_runs_test(cfg.test)) begin
    run_err_runs_test();
    return;
  end
  if (is_queue_test(cfg.test)) begin
    run_queue_test();
    return;
  end
  case (cfg.test)
    "rand", "rand_errors", "rand_backpressure", "rand_evict", "rand_hot", "rand_tag_reuse",
    "rand_strict": test_rand();
    default: mkc_hn_tb_error($sformatf("no test named %s", cfg.test));
  endcase
endtask

// RANDOM TRAFFIC
task automatic test_rand();
  wait_done();
  check_first_credits();
  drain_log();
  check_counters();
endtask

// Every port hands out its first credit within the specification's bound after reset.
function automatic void check_first_credits();
  int limit = cfg.first_credit_limit();
  if (bridge.first_credit_delay < 0 || bridge.first_credit_delay > limit) begin
    mkc_hn_tb_error(
        $sformatf(
        "first I/O credit %0d cycles after cycle 1, limit %0d", bridge.first_credit_delay, limit));
  end
  foreach (agents[port]) begin
    if (agents[port].first_credit_delay < 0 || agents[port].first_credit_delay > limit) begin
      mkc_hn_tb_error($sformatf(
                      "first credit of CPU port %0d %0d cycles after cycle 1, limit %0d",
                      port,
                      agents[port].first_credit_delay,
                      limit
                      ));
    end
  end
endfunction

// DIRECTED TEST HELPERS
function automatic void directed_only();
  cfg.io_ops              = 0;
  cfg.agent_ops           = 0;
  cfg.agent_store_percent = 0;
endfunction

// A line of a chosen set that the reference model starts from known contents.
function automatic longint known_line(int set, int index);
  longint line = pool.line_in_set(set, index);
  monitor.preload(line, memory.read_line(line), '0);
  return line;
endfunction

task automatic wait_io(mkc_hn_tb_io_txn txn);
  int waited = 0;
  while (!(txn.is_write ? txn.ack_sent : txn.done_cycle >= 0) && !test_done) begin
    @(posedge clk);
    if (++waited == WAIT_LIMIT) begin
      mkc_hn_tb_error($sformatf("%s did not finish in %0d cycles", txn.describe(), WAIT_LIMIT));
      break;
    end
  end
endtask

task automatic wait_io_completed(mkc_hn_tb_io_txn txn);
  int waited = 0;
  while (!txn.completed && !test_done) begin
    @(posedge clk);
    if (++waited == WAIT_LIMIT) begin
      mkc_hn_tb_error($sformatf("%s got no completion in %0d cycles", txn.describe(), WAIT_LIMIT));
      break;
    end
  end
endtask

task automatic wait_chi(int port, mkc_hn_tb_chi_txn txn);
  int waited = 0;
  while (!txn.finished && !test_done) begin
    @(posedge clk);
    if (++waited == WAIT_LIMIT) begin
      mkc_hn_tb_error($sformatf("%s did not finish in %0d cycles", txn.describe(port), WAIT_LIMIT));
      break;
    end
  end
endtask

task automatic read_line_at(int port, longint line, mkc_chi_op_e opcode);
  mkc_hn_tb_chi_txn txn = agents[port].request(line, opcode);
  wait_chi(port, txn);
endtask

function automatic void expect_state(int port, longint line, mkc_hn_cache_state_e state,
                                     string step);
  mkc_hn_cache_state_e seen = agents[port].state_of(line);
  if (seen != state) begin
    mkc_hn_tb_error($sformatf(
                    "%s: agent %0d holds line 0x%0h in %s, expected %s",
                    step,
                    port,
                    line,
                    mkc_hn_state_name(
                        seen
                    ),
                    mkc_hn_state_name(
                        state
                    )
                    ));
  end
endfunction

function automatic void expect_true(bit condition, string what);
  if (!condition) mkc_hn_tb_error(what);
endfunction

// ERROR LOG AND COUNTERS
// Every record popped goes to the reference model, which matches it to the events it
// predicted. A counter read back must lie within the events predicted.
task automatic drain_log();
  logic [31:0] status;
  logic [31:0] head[4];
  bit          slverr;
  apb_polling = 1;
  for (int record_index = 0; record_index < 64; record_index++) begin
    mkc_hn_ref_record record = new();
    apb_read(REG_LOG_STATUS, status, slverr);
    if (!status[0]) break;
    for (int word = 0; word < 4; word++) apb_read(REG_LOG_HEAD0 + 4 * word, head[word], slverr);
    record.kind       = int'(head[0][3:0]);
    record.port       = int'(head[0][11:8]);
    record.tag_valid  = head[0][16];
    record.tag        = int'(head[0][31:24]);
    record.line_valid = head[0][18];
    record.line       = longint'({head[2][9:0], head[1]});
    monitor.ref_model.log_record(record);
    apb_write(REG_LOG_POP, 32'h0);
  end
  apb_polling = 0;
endtask

task automatic check_counters();
  logic [31:0] value;
  bit          slverr;
  apb_polling = 1;
  for (int kind = 0; kind < EVENT_TYPES; kind++) begin
    apb_read(REG_COUNTER + 4 * kind, value, slverr);
    monitor.ref_model.check_counter(mkc_hn_ref_event_e'(kind), longint'(value));
  end
  apb_polling = 0;
endtask

task automatic set_timeouts(int snoop_ticks, int mem_ticks, int req_ticks);
  apb_write(REG_SNOOP_TIMEOUT, 32'(snoop_ticks));
  apb_write(REG_MEM_TIMEOUT, 32'(mem_ticks));
  apb_write(REG_REQ_TIMEOUT, 32'(req_ticks));
endtask

// A phase still open in cycle t0 + 256*(T+2) + N has timed out.
function automatic int timeout_bound(int ticks);
  return 256 * (ticks + 2) + HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS;
endfunction
