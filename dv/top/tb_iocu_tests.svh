`include "tb_iocu_tests_fabric.svh"
`include "tb_iocu_tests_ordering.svh"
`include "tb_iocu_tests_log.svh"
`include "tb_iocu_tests_timeouts.svh"

// TEST SETUP
// Test defaults are set before the plusargs are read, so a run line can still override them.
function automatic void configure_test();
  configure_fabric_test();
  configure_ordering_test();
  configure_log_test();
  configure_protocol_order_test();
  configure_log_order_test();
  configure_timeout_test();
  case (cfg.test)
    "rand": begin
      cfg.w_early_percent = 10;
      cfg.poison_percent  = 5;
    end
    "wr_throughput", "rd_throughput", "mixed_throughput": begin
      cfg.aw_valid_percent = 100;
      cfg.w_valid_percent  = 100;
      cfg.ar_valid_percent = 100;
      cfg.bready_percent   = 100;
      cfg.rready_percent   = 100;
      cfg.w_lag_max        = 0;
      cfg.relaxed_percent  = 0;
      cfg.nosnoop_percent  = 0;
      cfg.set_wr_latency(30, 60);
      cfg.set_rd_latency(60, 100);
      cfg.cpu_poll_percent = 0;
    end
    "reset_mid": begin
      cfg.set_wr_latency(80, 160);
      cfg.retry_permille = 50;
    end
    "first_cycle": begin
      cfg.aw_valid_percent = 100;
      cfg.w_valid_percent  = 100;
      cfg.ar_valid_percent = 100;
    end
    "regs_basic": begin
      cfg.set_wr_latency(150, 200);
      cfg.bready_percent = 100;
      cfg.w_lag_max      = 4;
    end
    "alloc_retire_race": begin
      cfg.aw_valid_percent = 100;
      cfg.w_valid_percent  = 100;
      cfg.ar_valid_percent = 100;
      cfg.bready_percent   = 100;
      cfg.rready_percent   = 100;
      cfg.w_lag_max        = 0;
      cfg.ack_delay_max    = 0;
      cfg.grant_delay_min  = 1;
      cfg.grant_delay_max  = 1;
      cfg.set_wr_latency(40, 40);
      cfg.set_rd_latency(40, 40);
    end
    "same_line": begin
      cfg.num_ids        = 4;
      cfg.poison_percent = 5;
      cfg.w_lag_max      = 16;
      cfg.set_wr_latency(10, 40);
      cfg.set_rd_latency(10, 40);
    end
    "late_b": begin
      cfg.bready_percent = 50;
    end
    "early_b": begin
      cfg.set_wr_latency(150, 200);
      cfg.bready_percent   = 100;
      cfg.w_lag_max        = 8;
      cfg.read_percent     = 10;
      cfg.write_line_limit = (NUM_WR_TRACKERS / 2 > 4) ? NUM_WR_TRACKERS / 2 : 4;
    end
    "rand_errors", "retry_older", "fail_after_completed", "timeout_race", "reenable_reads",
    "drain_reenable", "relaxed_fence", "wbuf_ded", "unsplit_at_failure",
    "split_abort_flag": configure_error_test();
    "rbuf_errors", "axi_bursts", "axi_limits", "regs_walk", "log_full", "int_clear_race",
    "w_ahead_of_aw", "untagged_read_lines", "b_held_long": configure_axi_test();
    default: ;
  endcase
endfunction

task automatic run_test();
  case (cfg.test)
    "rand":              test_rand();
    "wr_throughput":     test_wr_throughput();
    "rd_throughput":     test_rd_throughput();
    "mixed_throughput":  test_mixed_throughput();
    "reset_mid":         test_reset_mid();
    "first_cycle":       test_first_cycle();
    "regs_basic":        test_regs_basic();
    "alloc_retire_race": test_alloc_retire_race();
    "same_line":         test_same_line();
    "late_b":            test_late_b();
    "early_b":           test_early_b();
    "fence_read_tags":   test_fence_read_tags();
    "second_failure":    test_second_failure();
    "reset_ack_transit": test_reset_ack_transit();
    "timeout_behind_write": test_timeout_behind_write();
    "timeout_behind_read":  test_timeout_behind_read();
    "reenable_fence":    test_reenable_fence();
    "split_abort_flag":  test_split_abort_flag();
    "chain_contained":   test_chain_contained();
    "drop_w_lag":        test_drop_w_lag();
    "tag_reuse_ack":     test_tag_reuse_ack();
    "retry_timing":      test_retry_timing();
    "rand_errors":          test_rand_errors();
    "retry_older":          test_retry_older();
    "fail_after_completed": test_fail_after_completed();
    "timeout_race":         test_timeout_race();
    "reenable_reads":       test_reenable_reads();
    "drain_reenable":       test_drain_reenable();
    "relaxed_fence":        test_relaxed_fence();
    "wbuf_ded":             test_wbuf_ded();
    "unsplit_at_failure":   test_unsplit_at_failure();
    "log_balance":       test_log_balance(0);
    "log_events":        test_log_balance(1);
    "log_overflow_saturate": test_log_overflow_saturate();
    "fabric_error_burst": test_fabric_error_burst();
    "stream_idle":       test_stream_idle();
    "rbuf_errors":       test_rbuf_errors();
    "axi_bursts":        test_axi_bursts();
    "axi_limits":        test_axi_limits();
    "regs_walk":         test_regs_walk();
    "log_full":          test_log_full();
    "int_mask_reserved": test_int_mask_reserved();
    "int_clear_race":    test_int_clear_race();
    "b_held_long":       test_b_held_long();
    "fabric_status":        test_fabric_status();
    "fabric_credit_starve": test_fabric_credit_starve();
    "fabric_trackers_full": test_fabric_trackers_full();
    "fabric_retry":         test_fabric_retry();
    "fabric_timeouts":      test_fabric_timeouts();
    "fabric_stream_states": test_fabric_stream_states();
    "fabric_reset_busy":    test_fabric_reset_busy();
    "fabric_bad_grant":     test_fabric_bad_grant();
    "fabric_one_credit":    test_fabric_one_credit();
    "fabric_unexpected_write_tag": test_fabric_unexpected_write_tag();
    "read_leave_lookup":    test_read_leave_lookup();
    "w_ahead_of_aw":        test_w_ahead_of_aw();
    "untagged_read_lines":  test_untagged_read_lines();
    "count_saturation":     test_count_saturation();
    "protocol_order_pair":    test_protocol_order_pair();
    "protocol_order_pairs":   test_protocol_order_pairs();
    "protocol_order_triples": test_protocol_order_triples();
    "protocol_order_tracker": test_protocol_order_tracker();
    "log_order_completions":  test_log_order_completions();
    "log_order_read_flits":   test_log_order_read_flits();
    "log_order_timeouts":     test_log_order_timeouts();
    "log_order_stream_range": test_log_order_stream_range();
    "log_order_mixed":        test_log_order_mixed();
    "log_order_write_buffer": test_log_order_write_buffer();
    "log_order_read_buffer":  test_log_order_read_buffer();
    "log_order_dev_poison":   test_log_order_dev_poison();
    "timeout_first_send":     test_timeout_first_send();
    default: mkc_tb_error($sformatf("unknown test %s", cfg.test));
  endcase
endtask

// REACH COUNTS
// A directed test aimed at one corner reads the hit count that the bound checkers keep for it
// and fails when the corner was never hit. The checkers bind to RTL names, so the count can only
// be read in a build that defines MKC_TB_RTL_NAMES.
task automatic expect_reached(string corner);
`ifdef MKC_TB_RTL_NAMES
  int unsigned hits;
  case (corner)
    "lookup_at_read_tail_leave":
      hits = u_dut.u_order_engine.u_checker.reach_lookup_at_read_tail_leave;
    "wline_at_alloc": hits = u_dut.u_wr_tracker.u_wr_tracker_checker.reach_wline_at_alloc;
    "protocol_error_write_tag":
      hits = u_dut.u_containment.u_checker.reach_protocol_error_write_tag;
    "untagged_ops_accumulate":
      hits = u_dut.u_rd_tracker.u_burst_table.u_checker.reach_untagged_ops_accumulate;
    default: begin
      mkc_tb_error($sformatf("no reach count for %s", corner));
      return;
    end
  endcase
  $display("RESULT reach %s=%0d", corner, hits);
  if (hits == 0) mkc_tb_error($sformatf("the test never reached %s", corner));
`else
  mkc_tb_error($sformatf("%s cannot be counted in a build without MKC_TB_RTL_NAMES", corner));
`endif
endtask

task automatic start_up();
  wait_cycles(mkc_tb_range(3, 10));
  release_request = 1;
  while (!rst_n) @(posedge clk);
  wait_cycles(4);
endtask

function automatic void start_random(int bursts);
  traffic.pattern = TRAFFIC_RANDOM;
  traffic.write_target += bursts - bursts * cfg.read_percent / 100;
  traffic.read_target += bursts * cfg.read_percent / 100;
endfunction

// DIRECTED TEST HELPERS
function automatic mkc_tb_home_plan plan_home_line(longint line, int kind, int status,
                                                   int latency, bit hold, bit drop);
  mkc_tb_home_plan plan = new();
  plan.kind    = kind;
  plan.status  = status;
  plan.latency = latency;
  plan.hold    = hold;
  plan.drop    = drop;
  home.plan_line(line, plan);
  return plan;
endfunction

// The first line at or after start that hashes to the slice.
function automatic longint line_on_slice(longint start, int slice);
  longint line = start;
  while (mkc_tb_slice(line, NUM_SLICES) != slice) line++;
  return line;
endfunction

// Same data with random sparse strobes.
function automatic mkc_tb_burst make_sparse_write(int stream, longint line, int id);
  mkc_tb_burst burst = traffic.make_full_write(stream, line, 1, id, 0);
  foreach (burst.wstrb[beat]) begin
    beat_strb_t sparse;
    for (int word = 0; word < LINE_BYTES / 32; word++) sparse[word*32+:32] = $urandom();
    burst.wstrb[beat] = burst.wstrb[beat] & sparse;
  end
  burst.split(cfg.row_bytes, traffic.next_op_uid);
  burst.merge_write_data(cfg.row_bytes);
  return burst;
endfunction

// A stimulus step that does not come in time fails the test rather than hanging it.
task automatic wait_accepted(mkc_tb_burst burst, string what);
  int waited = 0;
  while (burst.addr_cycle < 0) begin
    if (waited++ > 4000) begin
      mkc_tb_error($sformatf("%s not accepted after %0d cycles", what, waited));
      return;
    end
    wait_cycles(1);
  end
endtask

task automatic wait_w_done(mkc_tb_burst burst, string what);
  int waited = 0;
  while (burst.wlast_cycle < 0) begin
    if (waited++ > 4000) begin
      mkc_tb_error($sformatf("%s: W data not taken after %0d cycles", what, waited));
      return;
    end
    wait_cycles(1);
  end
endtask

task automatic wait_request(mkc_tb_line_op op, string what);
  int waited = 0;
  while (op.req_cycle < 0) begin
    if (waited++ > 4000) begin
      mkc_tb_error($sformatf("%s: no fabric request after %0d cycles", what, waited));
      return;
    end
    wait_cycles(1);
  end
endtask

task automatic wait_ack(mkc_tb_line_op op, string what);
  int waited = 0;
  while (op.ack_cycle < 0) begin
    if (waited++ > 4000) begin
      mkc_tb_error($sformatf("%s: no acknowledge after %0d cycles", what, waited));
      return;
    end
    wait_cycles(1);
  end
endtask

task automatic wait_data_in(longint line, string what);
  int waited = 0;
  while (!home.data_in(
      line
  )) begin
    if (waited++ > 4000) begin
      mkc_tb_error($sformatf("%s: write data not at the home after %0d cycles", what, waited));
      return;
    end
    wait_cycles(1);
  end
endtask

task automatic release_held_line(longint line, int status, longint due, string what);
  if (!home.release_line(line, status, due)) begin
    mkc_tb_error($sformatf("%s: the home holds nothing on line 0x%0h", what, line));
  end
endtask

function automatic void make_flag(mkc_tb_burst flag, mkc_tb_burst data);
  flag.is_flag = 1;
  foreach (data.ops[position]) flag.flag_deps.push_back(data.ops[position]);
  observer.add_flag_line(flag.ops[0].line_addr);
endfunction

// RANDOM TRAFFIC
task automatic test_rand();
  start_up();
  traffic.use_streams(8);
  start_random(cfg.num_bursts);
  wait_quiet();
endtask

task automatic test_same_line();
  start_up();
  traffic.use_streams(4);
  traffic.shared_percent = 85;
  traffic.flag_percent   = 15;
  start_random(cfg.num_bursts * 2 / 3);
  wait_quiet();
endtask

task automatic test_late_b();
  start_up();
  for (int stream = 0; stream < NUM_STREAMS; stream++) write_late_mode(stream, 1);
  traffic.use_streams(8);
  start_random(cfg.num_bursts);
  wait_quiet();
endtask

task automatic test_early_b();
  start_up();
  ref_model.expect_early_before_completion = 1;
  traffic.use_streams(8);
  start_random(cfg.num_bursts / 2);
  wait_quiet();
endtask

// THROUGHPUT
// Rates are taken between the 10th and 90th percentile of the finished lines, away from the
// ramp at both ends.
function automatic real steady_rate(ref longint cycles[$]);
  int first = cycles.size() / 10;
  int last  = cycles.size() * 9 / 10;
  if (last <= first || cycles[last] == cycles[first]) return 0.0;
  return real'(last - first) / real'(cycles[last] - cycles[first]);
endfunction

function automatic real average(longint sum, longint count);
  return (count == 0) ? 0.0 : real'(sum) / real'(count);
endfunction

function automatic void report_write_rate(string name, real target);
  real rate     = steady_rate(ref_model.commit_cycles);
  real fabric   = average(ref_model.write_fabric_time_sum, ref_model.write_lifetime_count);
  real overhead = average(ref_model.write_overhead_sum, ref_model.write_lifetime_count);
  $display(
      "RESULT %s lines_per_cycle=%0.3f tracker_lifetime=%0.1f fabric_cycles=%0.1f overhead_cycles=%0.1f",
      name, rate, fabric + overhead, fabric, overhead);
  if (rate < target)
    mkc_tb_error($sformatf(
                 "%s reached %0.3f write lines per cycle, target %0.2f", name, rate, target));
endfunction

function automatic void report_read_rate(string name, real target);
  real rate     = steady_rate(ref_model.read_line_cycles);
  real fabric   = average(ref_model.read_fabric_time_sum, ref_model.read_lifetime_count);
  real overhead = average(ref_model.read_overhead_sum, ref_model.read_lifetime_count);
  $display("RESULT %s lines_per_cycle=%0.3f slot_lifetime=%0.1f ar_to_request=%0.1f", name, rate,
           fabric, overhead);
  if (rate < target)
    mkc_tb_error($sformatf("%s reached %0.3f read lines per cycle, target %0.2f", name, rate, target
                 ));
endfunction

task automatic test_wr_throughput();
  start_up();
  traffic.use_streams(1);
  traffic.pattern         = TRAFFIC_WRITE_STREAM;
  traffic.write_rate      = 1.0;
  traffic.max_burst_lines = 4;
  traffic.write_target    = cfg.num_bursts * 3;
  wait_quiet();
  if (cfg.retry_permille > 0) report_write_rate("wr_throughput_retry", 0.75);
  else report_write_rate("wr_throughput", 0.9);
endtask

task automatic test_rd_throughput();
  start_up();
  traffic.use_streams(1);
  traffic.use_ids(16);
  traffic.pattern        = TRAFFIC_READ_STREAM;
  traffic.read_rate      = 1.0;
  traffic.max_read_lines = 8;
  traffic.read_target    = cfg.num_bursts * 2;
  wait_quiet();
  report_read_rate("rd_throughput", 0.9);
endtask

// Reads and writes of one stream are offered at 0.70 lines per cycle each, a little above the
// 14 GB/s (0.66 lines per cycle) the root port moves each way.
task automatic test_mixed_throughput();
  start_up();
  traffic.use_streams(1);
  traffic.use_ids(16);
  traffic.pattern         = TRAFFIC_MIXED;
  traffic.write_rate      = 0.70;
  traffic.read_rate       = 0.70;
  traffic.max_burst_lines = 4;
  traffic.max_read_lines  = 8;
  traffic.write_target    = cfg.num_bursts * 2;
  traffic.read_target     = cfg.num_bursts;
  wait_quiet();
  report_write_rate("mixed_throughput_writes", 0.66);
  report_read_rate("mixed_throughput_reads", 0.66);
endtask

// RESET IN MID-TRAFFIC
// Reset lands while the home blocks lines and holds credits and retries, then traffic goes on
// to the same lines.
task automatic test_reset_mid();
  start_up();
  traffic.use_streams(4);
  traffic.shared_percent = 30;
  for (int round = 0; round < 3; round++) begin
    int blocked;
    int reserved;
    int waited = 0;
    start_random(cfg.num_bursts / 4);
    do begin
      wait_cycles(1);
      waited++;
      blocked = 0;
      foreach (memory.lines[line]) if (memory.lines[line].blocked) blocked++;
      reserved = home.refused.size();
    end while ((blocked < 3 || reserved == 0 || waited < 200) && waited < 5000);
    if (blocked < 3)
      mkc_tb_error($sformatf("round %0d: only %0d lines blocked before reset", round, blocked));
    if (reserved == 0)
      mkc_tb_error($sformatf("round %0d: no refused request waits for its resend at reset", round));
    mkc_tb_note($sformatf(
                "reset with %0d lines blocked, %0d resends owed, %0d credit grants unused and %0d home transactions",
                blocked,
                reserved,
                home.reserved_grants.sum(),
                home.txns.size()
                ));
    assert_reset(mkc_tb_range(2, 20));
    foreach (memory.lines[line]) begin
      if (memory.lines[line].blocked)
        mkc_tb_error($sformatf("line 0x%0h still blocked after reset", line));
    end
    wait_cycles(mkc_tb_range(0, 3));
  end
  start_random(cfg.num_bursts / 4);
  wait_quiet();
endtask

// FIRST CYCLE AFTER RESET
// An AW with its first W beat, an AR and an APB setup phase are all presented in cycle 1.
task automatic test_first_cycle();
  mkc_tb_burst write_burst;
  mkc_tb_burst read_burst;
  longint      line;
  start_up();
  for (int round = 0; round < 6; round++) begin
    logic [31:0] rdata;
    bit          slverr;
    bit          with_write = (round % 3) != 2;
    bit          with_read  = (round % 3) != 1;
    #0.7 rst_n = 1'b0;
    wait_cycles(mkc_tb_range(2, 6));
    wait (reset_handled);
    line = traffic.data_line(0) + round * 5;
    write_burst = null;
    read_burst  = null;
    if (with_write) begin
      write_burst = traffic.make_full_write(0, line, 1, 5, 0);
      write_burst.w_early = 1;
      traffic.aw_queue.push_back(write_burst);
    end
    if (with_read) begin
      read_burst = traffic.make_full_read(0, line + (round % 2), 1, 6, 0);
      traffic.ar_queue.push_back(read_burst);
    end
    release_request = 1;
    @(posedge clk);
    fork
      apb_read(int'(REG_ID), rdata, slverr);
      begin
        @(posedge clk);
        @(posedge clk);
        if (!apb_pready) mkc_tb_error("PREADY low in cycle 1 after reset");
        if (!axi_awready || !axi_arready)
          mkc_tb_error("AWREADY or ARREADY low in cycle 1 after reset");
      end
    join
    if (rdata !== MKC_ID_VALUE || slverr) begin
      mkc_tb_error($sformatf("ID read from cycle 1 returned 0x%08h PSLVERR %0d", rdata, slverr));
    end
    if (write_burst != null && write_burst.addr_cycle != reset_release_cycle) begin
      mkc_tb_error($sformatf(
                   "AW presented in cycle 1 (cycle %0d) accepted in cycle %0d",
                   reset_release_cycle,
                   write_burst.addr_cycle
                   ));
    end
    if (read_burst != null && read_burst.addr_cycle != reset_release_cycle) begin
      mkc_tb_error($sformatf(
                   "AR presented in cycle 1 (cycle %0d) accepted in cycle %0d",
                   reset_release_cycle,
                   read_burst.addr_cycle
                   ));
    end
    wait_quiet();
  end
  start_random(40);
  wait_quiet();
endtask

// REGISTERS
task automatic test_regs_basic();
  logic [31:0] value;
  bit          slverr;
  longint      access_cycle;
  logic [31:0] param0;
  logic [31:0] param1;
  int          timeouts[MAX_STREAMS];
  start_up();
  param0 = {8'(NUM_SLICES), 8'(NUM_STREAMS), 8'(NUM_RD_TRACKERS), 8'(NUM_WR_TRACKERS)};
  param1 = {8'd10, 8'd48, 16'(DATA_WIDTH)};

  // reset values
  expect_read(int'(REG_ID), MKC_ID_VALUE, 0, "ID");
  expect_read(int'(REG_PARAM0), param0, 0, "PARAM0");
  expect_read(int'(REG_PARAM1), param1, 0, "PARAM1");
  expect_read(int'(REG_INT_STATUS), 32'h0, 0, "INT_STATUS");
  expect_read(int'(REG_INT_MASK), 32'h1C00, 0, "INT_MASK");
  expect_read(int'(REG_INT_CLEAR), 32'h0, 0, "INT_CLEAR");
  expect_read(int'(REG_LOG_STATUS), 32'h0, 0, "LOG_STATUS");
  expect_read(int'(REG_LOG_HEAD0), 32'h0, 0, "LOG_HEAD0");
  expect_read(int'(REG_LOG_HEAD1), 32'h0, 0, "LOG_HEAD1");
  expect_read(int'(REG_LOG_HEAD2), 32'h0, 0, "LOG_HEAD2");
  expect_read(int'(REG_LOG_POP), 32'h0, 0, "LOG_POP");
  expect_read(int'(REG_LOG_OVERFLOW), 32'h0, 0, "LOG_OVERFLOW");
  for (int kind = 0; kind < NUM_ERR_TYPES; kind++) begin
    expect_read(int'(REG_COUNTER_BASE) + 4 * kind, 32'h0, 0, $sformatf("COUNTER[%0d]", kind));
  end
  for (int stream = 0; stream < NUM_STREAMS; stream++) begin
    int block = int'(REG_STREAM_BASE) + stream * STREAM_STRIDE;
    expect_read(block + int'(SREG_CTRL), 32'h0, 0, $sformatf("S_CTRL[%0d]", stream));
    expect_read(block + int'(SREG_TIMEOUT), 32'd64, 0, $sformatf("S_TIMEOUT[%0d]", stream));
    expect_read(block + int'(SREG_STATUS), 32'h10, 0, $sformatf("S_STATUS[%0d]", stream));
    expect_read(block + int'(SREG_ERR_COUNT), 32'h0, 0, $sformatf("S_ERR_COUNT[%0d]", stream));
    expect_read(block + int'(SREG_CMD), 32'h0, 0, $sformatf("S_CMD[%0d]", stream));
    expect_read(block + 32'h14, 32'h0, 1, $sformatf("stream %0d offset 0x14", stream));
    expect_read(block + 32'h1C, 32'h0, 1, $sformatf("stream %0d offset 0x1C", stream));
  end

  // undefined addresses and access rules
  expect_read(32'h00C, 32'h0, 1, "undefined 0x00C");
  expect_read(32'h038, 32'h0, 1, "undefined 0x038");
  expect_read(32'h074, 32'h0, 1, "undefined 0x074");
  expect_read(32'h0FC, 32'h0, 1, "undefined 0x0FC");
  expect_read(32'h002, 32'h0, 1, "unaligned 0x002");
  expect_read(int'(REG_INT_MASK) + 1, 32'h0, 1, "unaligned INT_MASK");
  if (NUM_STREAMS < MAX_STREAMS) begin
    expect_read(int'(REG_STREAM_BASE) + NUM_STREAMS * STREAM_STRIDE, 32'h0, 1,
                "S_CTRL past the streams");
  end
  apb_write(int'(REG_ID), 32'h1234_5678, 4'hF, slverr, access_cycle);
  if (!slverr) mkc_tb_error("write to ID did not get PSLVERR");
  expect_read(int'(REG_ID), MKC_ID_VALUE, 0, "ID after a write");
  apb_write(int'(REG_PARAM0), 32'h0, 4'hF, slverr, access_cycle);
  if (!slverr) mkc_tb_error("write to PARAM0 did not get PSLVERR");
  apb_write(32'h0F0, 32'hFFFF_FFFF, 4'hF, slverr, access_cycle);
  if (!slverr) mkc_tb_error("write to undefined 0x0F0 did not get PSLVERR");

  // mask with byte strobes
  apb_write(int'(REG_INT_MASK), 32'hFFFF_A5A5, 4'h1, slverr, access_cycle);
  if (slverr) mkc_tb_error("write to INT_MASK got PSLVERR");
  expect_read(int'(REG_INT_MASK), 32'h0000_1CA5, 0, "INT_MASK after a byte write");
  apb_write(int'(REG_INT_MASK), 32'h0000_FFFF, 4'h3, slverr, access_cycle);
  expect_read(int'(REG_INT_MASK), 32'h0000_9FFF, 0, "INT_MASK all set");
  apb_write(int'(REG_INT_MASK), 32'h0000_1C00, 4'hF, slverr, access_cycle);
  expect_read(int'(REG_INT_MASK), 32'h0000_1C00, 0, "INT_MASK back to reset");

  // per-stream modes and timeouts
  for (int stream = 0; stream < NUM_STREAMS; stream++) begin
    int block = int'(REG_STREAM_BASE) + stream * STREAM_STRIDE;
    timeouts[stream] = $urandom_range(16'hFFFF);
    if (timeouts[stream] < 8) timeouts[stream] += 8;
    apb_write(block + int'(SREG_TIMEOUT), {16'($urandom_range(16'hFFFF)), 16'(timeouts[stream])},
              4'hF, slverr, access_cycle);
    if (slverr) mkc_tb_error($sformatf("write to S_TIMEOUT[%0d] got PSLVERR", stream));
    ref_model.note_timeout(stream, timeouts[stream], access_cycle);
    write_late_mode(stream, stream % 2);
  end
  for (int stream = 0; stream < NUM_STREAMS; stream++) begin
    int block = int'(REG_STREAM_BASE) + stream * STREAM_STRIDE;
    expect_read(block + int'(SREG_TIMEOUT), 32'(timeouts[stream]), 0, $sformatf(
                "S_TIMEOUT[%0d]", stream));
    expect_read(block + int'(SREG_CTRL), 32'(stream % 2), 0, $sformatf("S_CTRL[%0d]", stream));
  end
  begin
    int block = int'(REG_STREAM_BASE);
    apb_write(block + int'(SREG_TIMEOUT), 32'h0000_AB00, 4'h2, slverr, access_cycle);
    timeouts[0] = (timeouts[0] & 16'h00FF) | 16'hAB00;
    ref_model.note_timeout(0, timeouts[0], access_cycle);
    expect_read(block + int'(SREG_TIMEOUT), 32'(timeouts[0]), 0, "S_TIMEOUT[0] after a byte write");
    apb_write(block + int'(SREG_STATUS), 32'h3, 4'hF, slverr, access_cycle);
    if (!slverr) mkc_tb_error("write to S_STATUS[0] did not get PSLVERR");
  end

  // B mode changes while writes are in flight; each burst keeps the mode of its AW cycle.
  ref_model.expect_early_before_completion = 0;
  traffic.use_streams(NUM_STREAMS < 4 ? NUM_STREAMS : 4);
  cfg.read_percent       = 20;
  cfg.write_line_limit   = (NUM_WR_TRACKERS / 2 > 4) ? NUM_WR_TRACKERS / 2 : 4;
  start_random(cfg.num_bursts / 3);
  while (!traffic.done()) begin
    wait_cycles(mkc_tb_range(5, 60));
    write_late_mode($urandom_range(traffic.streams.size() - 1), $urandom_range(1));
  end
  wait_quiet();

  // idle once everything has drained
  wait_cycles(8);
  for (int stream = 0; stream < NUM_STREAMS; stream++) begin
    int block = int'(REG_STREAM_BASE) + stream * STREAM_STRIDE;
    expect_read(block + int'(SREG_STATUS), 32'h10, 0, $sformatf(
                "S_STATUS[%0d] after traffic", stream));
  end
  expect_read(int'(REG_INT_STATUS), 32'h0, 0, "INT_STATUS after traffic");
  if (irq) mkc_tb_error("irq high after error-free traffic");
endtask

// ALLOCATION IN THE RETIRE CYCLE
// A write of stream 0 is placed so that its allocation falls on every cycle around the
// acknowledge of the write before it, on the same or another line and with the same or another
// ID. A strict read is swept around the completion the same way. Then a tracker-bound stream
// makes every allocation land on a retirement.
task automatic test_alloc_retire_race();
  mkc_tb_burst first;
  mkc_tb_burst second;
  mkc_tb_burst reader;
  longint      to_ack = -1;
  longint      to_completion = -1;
  longint      line = traffic.data_line(0);
  start_up();
  for (int round = 0; round < 4 * 16; round++) begin
    int  delta     = (round % 16) - 12;
    bit  same_line = (round / 16) % 2;
    bit  same_id   = (round / 32) % 2;
    longint start;
    first = traffic.make_full_write(0, line, 1, 1, 0);
    traffic.aw_queue.push_back(first);
    while (first.addr_cycle < 0) wait_cycles(1);
    start = first.addr_cycle;
    if (to_ack < 0) begin
      while (first.ops[0].ack_cycle < 0) wait_cycles(1);
      to_ack        = first.ops[0].ack_cycle - start;
      to_completion = first.ops[0].cmp_cycle - start;
      mkc_tb_note($sformatf(
                  "write acknowledged %0d cycles and completed %0d cycles after its AW",
                  to_ack,
                  to_completion
                  ));
      continue;
    end
    second = traffic.make_full_write(0, same_line ? line : line + 1, 1, same_id ? 1 : 2, 0);
    reader = traffic.make_full_read(0, line + 2, 1, 3, 0);
    fork
      begin
        while (edge_count < start + to_ack + delta - 1) wait_cycles(1);
        traffic.aw_queue.push_back(second);
      end
      begin
        while (edge_count < start + to_completion + delta - 1) wait_cycles(1);
        traffic.ar_queue.push_back(reader);
      end
    join
    wait_quiet();
    line += 4;
  end

  // tracker-bound stream
  cfg.set_wr_latency(90, 110);
  traffic.use_streams(1);
  traffic.pattern         = TRAFFIC_WRITE_STREAM;
  traffic.write_rate      = 1.0;
  traffic.max_burst_lines = 1;
  traffic.write_target    = cfg.num_bursts;
  cfg.read_percent        = 0;
  while (traffic.writes_made < traffic.write_target || traffic.aw_queue.size() > 0) begin
    wait_cycles(mkc_tb_range(10, 40));
    traffic.ar_queue.push_back(traffic.make_full_read(
                               0, traffic.data_line(0) + traffic.write_cursor - 1, 1, 7, 0));
  end
  wait_quiet();
endtask

`include "tb_iocu_tests_errors.svh"
`include "tb_iocu_tests_axi.svh"

// PROTOCOL RECORD ORDER
// Unexpected fabric messages close together must leave their ERR_PROTOCOL records in the log in
// the order of the messages at the port, those of one cycle in either order. A record the log
// does not take counts in LOG_OVERFLOW and sets INT_STATUS bit 15, and every message counts in
// COUNTER[8]. Each pattern starts with an empty log and every RX credit back, and the log is
// read out ORDER_SETTLE cycles after its last message.
localparam int ORDER_SETTLE = 80;
localparam int ORDER_HIGH_TAG = 250;
localparam int ORDER_WRITE_TAG = 7;

typedef struct {
  int channel;  // 0 request, 1 response, 2 data
  bit idle;     // names an idle tracker, otherwise a tag above every tracker
  int tag;      // -1 for a random one of its kind
  int offset;   // cycles after the first message of the pattern
} mkc_tb_order_step_t;

typedef enum int {
  ORDER_WRITE_COMPLETION_BEFORE_GRANT,
  ORDER_WRITE_SECOND_GRANT,
  ORDER_WRITE_READ_FLIT,
  ORDER_READ_GRANT,
  ORDER_READ_COMPLETION,
  ORDER_PHASES
} mkc_tb_order_phase_e;

int order_patterns;
int order_failed;
int order_lost;

function automatic void configure_protocol_order_test();
  if (cfg.test.len() < 15 || cfg.test.substr(0, 14) != "protocol_order_") return;
  home.check_rx_credits = 1;
  cfg.cpu_poll_percent  = 0;
  cfg.max_cycles        = 400000;
  // Every pattern runs to the end, so the report can give how many of them fail.
  mkc_tb_error_limit    = 400;
  if (cfg.test == "protocol_order_tracker") begin
    cfg.aw_valid_percent = 100;
    cfg.w_valid_percent  = 100;
    cfg.ar_valid_percent = 100;
    cfg.bready_percent   = 100;
    cfg.rready_percent   = 100;
    cfg.w_lag_max        = 0;
    cfg.set_wr_latency(20, 40);
    cfg.set_rd_latency(20, 40);
  end
endfunction

function automatic string channel_name(int channel);
  string names[3] = '{"request", "response", "data"};
  return names[channel];
endfunction

function automatic mkc_tb_home_kind_e channel_message(int channel);
  mkc_tb_home_kind_e kinds[3] = '{HOME_GRANT, HOME_COMPLETION, HOME_READ_DATA};
  return kinds[channel];
endfunction

// Grants and completions carry write tags and read flits read tags. An idle tracker is not
// named twice in one pattern, so the records of a pattern differ where they can.
function automatic int order_tag(int channel, bit idle, ref int taken[$]);
  int  tag;
  bit  repeated;
  int  trackers = NUM_WR_TRACKERS + NUM_RD_TRACKERS;
  if (!idle) return mkc_tb_percent(30) ? trackers : mkc_tb_range(trackers, 255);
  do begin
    tag = (channel == 2) ? mkc_tb_range(NUM_WR_TRACKERS, trackers - 1) :
          mkc_tb_range(0, NUM_WR_TRACKERS - 1);
    repeated = 0;
    foreach (taken[index]) if (taken[index] == tag) repeated = 1;
  end while (repeated);
  taken.push_back(tag);
  return tag;
endfunction

// The stream and line address of an idle tracker's record are not specified.
function automatic mkc_tb_home_msg order_stray(int channel, bit idle, int tag, longint due);
  mkc_tb_home_msg message;
  message = home.inject_stray(channel_message(channel), mkc_tb_range(0, NUM_SLICES - 1), tag, FAB_OK,
                              due);
  if (idle) ref_model.expect_record(ERR_PROTOCOL, 0, 1, tag, 0, due, 1, 1, 1);
  else ref_model.expect_record(ERR_PROTOCOL, 0, 0, 0, 0, due, 1);
  return message;
endfunction

task automatic order_start(string what, output mkc_tb_error_counts_t earlier);
  read_error_counts(earlier);
  if (earlier.in_log != 0 || earlier.int_status != 0 || irq) begin
    mkc_tb_error($sformatf("%s: %0d records in the log, INT_STATUS 0x%08h, irq %0d before the first message",
                           what, earlier.in_log, earlier.int_status, irq));
  end
endtask

// Stream 0 counts every message above the trackers, and the count of an idle tracker's event
// goes to the stream it carries, which may be stream 0 too.
task automatic order_check(mkc_tb_home_msg messages[$], mkc_tb_error_counts_t earlier,
                           int stream_low, int stream_high, string what);
  mkc_tb_error_counts_t later;
  int                   popped = log_popped;
  int                   sent = messages.size();
  int                   errors = mkc_tb_errors;
  longint               last_due = 0;
  longint               lost;
  logic [31:0]          status_expected;
  foreach (messages[index]) if (messages[index].due > last_due) last_due = messages[index].due;
  while (edge_count < last_due + ORDER_SETTLE) wait_cycles(1);
  foreach (messages[index]) begin
    if (messages[index].port_cycle != messages[index].due) begin
      mkc_tb_error($sformatf("%s: the home sent message %0d in cycle %0d, planned %0d", what, index,
                             messages[index].port_cycle, messages[index].due));
    end
  end

  read_error_counts(later);
  drain_log();
  void'(ref_model.close_records(ERR_PROTOCOL));
  popped = log_popped - popped;
  lost   = later.overflow - earlier.overflow;
  status_expected = (32'(1) << ERR_PROTOCOL) | ((lost > 0) ? 32'h8000 : 32'h0);
  if (later.counter - earlier.counter != sent) begin
    mkc_tb_error($sformatf("%s: COUNTER[8] grew by %0d, expected %0d", what,
                           later.counter - earlier.counter, sent));
  end
  if (popped != later.in_log || longint'(popped) + lost != sent) begin
    mkc_tb_error($sformatf("%s: LOG_STATUS gave %0d records, %0d were popped and %0d lost, expected %0d in all",
                           what, later.in_log, popped, lost, sent));
  end
  if (later.stream_count - earlier.stream_count < stream_low ||
      later.stream_count - earlier.stream_count > stream_high ||
      later.status_count - earlier.status_count != later.stream_count - earlier.stream_count) begin
    mkc_tb_error($sformatf("%s: S_ERR_COUNT[0] grew by %0d and the count in S_STATUS[0] by %0d, expected %0d to %0d",
                           what, later.stream_count - earlier.stream_count,
                           later.status_count - earlier.status_count, stream_low, stream_high));
  end
  if (later.int_status != status_expected) begin
    mkc_tb_error($sformatf("%s: INT_STATUS 0x%08h with %0d records lost, expected 0x%08h", what,
                           later.int_status, lost, status_expected));
  end
  clear_interrupts();

  order_patterns++;
  order_lost += int'(lost);
  if (lost > 0) mkc_tb_note($sformatf("%0d records lost: %s", lost, what));
  if (mkc_tb_errors != errors) begin
    order_failed++;
    mkc_tb_note($sformatf("pattern failed: %s", what));
  end
endtask

function automatic string describe_steps(mkc_tb_order_step_t steps[$]);
  string text = "";
  foreach (steps[index]) begin
    string tag_kind = "high";
    if (steps[index].idle) tag_kind = "idle";
    if (index > 0) text = {text, ", "};
    text = {text, $sformatf("%s %s +%0d", channel_name(steps[index].channel), tag_kind,
                            steps[index].offset)};
  end
  return text;
endfunction

// The first message is at the port 4 cycles from now, or in cycle first_due when given.
task automatic order_pattern(mkc_tb_order_step_t steps[$], longint first_due = -1,
                             bit counts_known = 0);
  mkc_tb_error_counts_t earlier;
  mkc_tb_home_msg       messages[$];
  int                   taken[$];
  int                   high_tags = 0;
  int                   idle_tags = 0;
  string                what = describe_steps(steps);
  if (counts_known) earlier = '{0, 0, 0, 0, 0, 32'h0};
  else order_start(what, earlier);
  if (first_due < 0) first_due = edge_count + 4;
  foreach (steps[index]) begin
    int tag = steps[index].tag;
    if (tag < 0) tag = order_tag(steps[index].channel, steps[index].idle, taken);
    messages.push_back(order_stray(steps[index].channel, steps[index].idle, tag,
                                   first_due + steps[index].offset));
    if (steps[index].idle) idle_tags++;
    else high_tags++;
    what = {what, (index == 0) ? ":" : ",", $sformatf(" tag %0d", tag)};
  end
  irq_pending.push_back(first_due);
  order_check(messages, earlier, high_tags, high_tags + idle_tags, what);
endtask

function automatic mkc_tb_order_step_t order_step(int channel, bit idle, int offset, int tag = -1);
  mkc_tb_order_step_t step;
  step.channel = channel;
  step.idle    = idle;
  step.tag     = tag;
  step.offset  = offset;
  return step;
endfunction

function automatic void order_report(string name);
  $display("RESULT protocol_order %s patterns=%0d failed=%0d records_lost=%0d", name, order_patterns,
           order_failed, order_lost);
endfunction

function automatic bit order_tags_fit();
  if (NUM_WR_TRACKERS + NUM_RD_TRACKERS <= ORDER_HIGH_TAG && NUM_WR_TRACKERS > ORDER_WRITE_TAG)
    return 1;
  mkc_tb_error("the configuration leaves no tag above every tracker, or has no write tag 7");
  return 0;
endfunction

// The reported case: a data-buffer grant for tag 250 in cycle 3 after reset and an OK
// completion for the idle write tag 7 in cycle 4, read out 80 cycles later. It runs from three
// resets, and then four times after rounds of other unexpected messages whose records were
// popped.
task automatic test_protocol_order_pair();
  mkc_tb_order_step_t pair[$];
  pair.push_back(order_step(0, 0, 0, ORDER_HIGH_TAG));
  pair.push_back(order_step(1, 1, 1, ORDER_WRITE_TAG));
  if (!order_tags_fit()) return;
  for (int round = 0; round < 3; round++) begin
    if (round == 0) begin
      wait_cycles(mkc_tb_range(3, 10));
      release_request = 1;
      while (!rst_n) @(posedge clk);
    end else begin
      assert_reset(mkc_tb_range(2, 8));
      log_popped = 0;
    end
    order_pattern(pair, reset_release_cycle + 2, 1);
  end
  for (int round = 0; round < 4; round++) begin
    for (int earlier = 0; earlier < 2 + 2 * round; earlier++) begin
      mkc_tb_order_step_t steps[$];
      int                 channels[$] = '{0, 1, 2};
      int                 count = mkc_tb_range(1, 3);
      channels.shuffle();
      for (int index = 0; index < count; index++) begin
        steps.push_back(order_step(channels[index], mkc_tb_percent(50), mkc_tb_range(0, 4)));
      end
      order_pattern(steps);
    end
    order_pattern(pair);
  end
  check_counters();
  order_report("pair");
endtask

// Every ordered pair of receive channels, the same one included, 1 to 4 cycles apart and in one
// cycle where the channels differ, with each message naming an idle tracker or a tag above
// every tracker.
task automatic test_protocol_order_pairs();
  start_up();
  if (!order_tags_fit()) return;
  wait_cycles(20);
  for (int first = 0; first < 3; first++) begin
    for (int second = 0; second < 3; second++) begin
      for (int gap = (first == second) ? 1 : 0; gap <= 4; gap++) begin
        for (int kinds = 0; kinds < 4; kinds++) begin
          mkc_tb_order_step_t steps[$];
          steps.push_back(order_step(first, kinds[0], 0));
          steps.push_back(order_step(second, kinds[1], gap));
          order_pattern(steps);
        end
      end
    end
  end
  check_counters();
  order_report("pairs");
endtask

// One message on each receive channel, in every order of the channels and with 0 to 3 cycles
// between neighbours.
task automatic test_protocol_order_triples();
  int orders[6][3] = '{'{0, 1, 2}, '{0, 2, 1}, '{1, 0, 2}, '{1, 2, 0}, '{2, 0, 1}, '{2, 1, 0}};
  start_up();
  if (!order_tags_fit()) return;
  wait_cycles(20);
  foreach (orders[order]) begin
    for (int gaps = 0; gaps < 16; gaps++) begin
      for (int kinds = 0; kinds < 8; kinds++) begin
        mkc_tb_order_step_t steps[$];
        steps.push_back(order_step(orders[order][0], kinds[0], 0));
        steps.push_back(order_step(orders[order][1], kinds[1], gaps % 4));
        steps.push_back(order_step(orders[order][2], kinds[2], gaps % 4 + gaps / 4));
        order_pattern(steps);
      end
    end
  end
  check_counters();
  order_report("triples");
endtask

// A busy tracker gets a message it cannot expect in its phase, whose record carries the
// tracker's stream, tag and line, and a message for a tag above every tracker comes 0 to 3
// cycles after it or before it. The tracker then finishes as if nothing had come.
task automatic order_tracker_case(int round, mkc_tb_order_phase_e phase, int other_channel,
                                  int gap, bit other_first);
  int                   stream = round % NUM_STREAMS;
  bit                   is_write = phase < ORDER_READ_GRANT;
  longint               line = fresh_line();
  mkc_tb_home_plan      plan = fabric_plan(line, is_write);
  int                   channels[ORDER_PHASES] = '{1, 0, 2, 0, 1};
  int                   channel = channels[phase];
  mkc_tb_burst          burst;
  mkc_tb_home_txn       txn = null;
  mkc_tb_home_msg       messages[$];
  mkc_tb_error_counts_t earlier;
  longint               first_due;
  longint               tracker_due;
  int                   waited = 0;
  string                what = $sformatf("round %0d, %s of stream %0d, high tag on the %s channel %0d cycles ",
                                         round, phase.name(), stream, channel_name(other_channel),
                                         gap);

  if (other_first) what = {what, "before"};
  else what = {what, "after"};

  // the tracker in its phase
  if (phase == ORDER_WRITE_COMPLETION_BEFORE_GRANT) plan.grant_hold = 1;
  else plan.hold = 1;
  burst = is_write ? traffic.make_full_write(stream, line, 1, 2, 0) :
          traffic.make_full_read(stream, line, 1, 2, 0);
  if (is_write) traffic.aw_queue.push_back(burst);
  else traffic.ar_queue.push_back(burst);
  while (txn == null && waited++ < 4000) begin
    wait_cycles(1);
    txn = home.txn_on_line(line, is_write);
  end
  if (txn == null) begin
    mkc_tb_error($sformatf("%s: no request reached the home", what));
    return;
  end
  if (is_write && phase != ORDER_WRITE_COMPLETION_BEFORE_GRANT) wait_data_in(line, what);
  wait_cycles(mkc_tb_range(2, 8));

  // the two messages
  order_start(what, earlier);
  first_due   = edge_count + 4;
  tracker_due = first_due + (other_first ? gap : 0);
  messages.push_back(home.inject_stray(channel_message(channel), txn.slice, txn.tag, FAB_OK,
                                       tracker_due));
  ref_model.expect_record(ERR_PROTOCOL, stream, 1, txn.tag, line, tracker_due, 1);
  messages.push_back(order_stray(other_channel, 0, ORDER_HIGH_TAG,
                                 first_due + (other_first ? 0 : gap)));
  irq_pending.push_back(first_due);
  order_check(messages, earlier, (stream == 0) ? 2 : 1, (stream == 0) ? 2 : 1, what);

  // the tracker goes on
  if (phase == ORDER_WRITE_COMPLETION_BEFORE_GRANT) begin
    if (!home.release_grant(line, edge_count + 2))
      mkc_tb_error($sformatf("%s: no grant held for line 0x%0h", what, line));
  end else begin
    release_held_line(line, FAB_OK, edge_count + 2, what);
  end
  wait_quiet();
  if (is_write && !burst.ops[0].committed)
    mkc_tb_error($sformatf("%s: the write did not commit", what));
  if (!is_write && burst.ops[0].rerror)
    mkc_tb_error($sformatf("%s: the read was answered SLVERR", what));
endtask

task automatic test_protocol_order_tracker();
  int round = 0;
  start_up();
  if (!order_tags_fit()) return;
  for (int phase = 0; phase < ORDER_PHASES; phase++) begin
    for (int other_channel = 0; other_channel < 3; other_channel++) begin
      for (int gap = 0; gap <= 3; gap++) begin
        int channels[ORDER_PHASES] = '{1, 0, 2, 0, 1};
        if (gap == 0 && other_channel == channels[phase]) continue;
        for (int other_first = 0; other_first < 2; other_first++) begin
          if (gap == 0 && other_first) continue;
          order_tracker_case(round++, mkc_tb_order_phase_e'(phase), other_channel, gap,
                             other_first);
        end
      end
    end
  end
  check_counters();
  order_report("tracker");
endtask
