// TESTS
function automatic void configure_test();
  case (cfg.test)
    "wr_throughput_nocopy", "wr_throughput_snoop", "rd_throughput": begin
      cfg.aw_valid_percent = 100;
      cfg.w_valid_percent  = 100;
      cfg.ar_valid_percent = 100;
      cfg.bready_percent   = 100;
      cfg.rready_percent   = 100;
      cfg.w_lag_max        = 0;
      cfg.relaxed_percent  = 0;
      cfg.nosnoop_percent  = 0;
      cfg.num_bursts       = 500;
      sys_cfg.agent_outstanding = 64;
    end
    "producer_consumer", "errors": begin
      cfg.num_bursts         = 800;
      cfg.nosnoop_percent    = 0;
      cfg.poison_percent     = 0;
      sys_cfg.agent_percent    = 30;
      sys_cfg.observer_percent = 20;
      sys_cfg.mem_ready_percent = 90;
    end
    default: ;
  endcase
endfunction

task automatic run_test();
  case (cfg.test)
    "wr_throughput_nocopy": test_wr_throughput(0);
    "wr_throughput_snoop":  test_wr_throughput(1);
    "rd_throughput":        test_rd_throughput();
    "producer_consumer":    test_producer_consumer(0);
    "errors":               test_producer_consumer(1);
    default: mkc_tb_error($sformatf("unknown test %s", cfg.test));
  endcase
endtask

// Strict full-line writes of one stream. With copies, agent 0 first reads every line the
// stream will write, so each write snoops it.
task automatic test_wr_throughput(bit with_copies);
  int lines = 2048;
  rate_name = with_copies ? "system_wr_throughput_snoop" : "system_wr_throughput_nocopy";
  start_up();
  traffic.use_streams(1);
  traffic.stream_lines    = lines;
  traffic.max_burst_lines = 4;
  traffic.write_rate      = 1.0;
  if (with_copies) begin
    for (int line = 0; line < lines; line++)
    agents[0].preload.push_back(traffic.data_line(0) + line);
    agents[0].active = 1;
    while (!agents[0].idle() && !test_done) wait_cycles(1);
    mkc_tb_note($sformatf("agent 0 holds %0d lines", agents[0].held()));
    if (agents[0].held() != lines)
      mkc_tb_error($sformatf("agent 0 holds %0d of %0d lines", agents[0].held(), lines));
  end
  traffic.pattern      = TRAFFIC_WRITE_STREAM;
  traffic.write_target = cfg.num_bursts;
  wait_quiet();
  if (with_copies) begin
    mkc_tb_note($sformatf("agent 0 answered %0d snoops", agents[0].snoops));
    if (agents[0].snoops < board.lines_committed)
      mkc_tb_error($sformatf(
                   "only %0d snoops for %0d writes", agents[0].snoops, board.lines_committed));
    report_rate("system_wr_throughput_snoop", board.commit_cycles, 0.9);
  end else begin
    report_rate("system_wr_throughput_nocopy", board.commit_cycles, 0.9);
  end
endtask

task automatic test_rd_throughput();
  rate_name     = "system_rd_throughput";
  rate_on_reads = 1;
  start_up();
  traffic.use_streams(1);
  traffic.use_ids(16);
  traffic.pattern        = TRAFFIC_READ_STREAM;
  traffic.read_rate      = 1.0;
  traffic.max_read_lines = 8;
  traffic.read_target    = cfg.num_bursts;
  wait_quiet();
  report_rate("system_rd_throughput", read_line_cycles, 0.9);
endtask

// Random producer-consumer traffic over four streams while the CPU caches work on the same
// lines and the observer follows the flags. The error run adds bridge reads of memory lines
// that answer SLVERR or poison.
task automatic test_producer_consumer(bit with_errors);
  int streams = (NUM_STREAMS < 4) ? NUM_STREAMS : 4;
  start_up();
  traffic.use_streams(streams);
  for (int port = 0; port < NUM_CPU_PORTS; port++) begin
    mkc_sys_agent agent = agents[port];
    agent.active = 1;
    if (agent.observer) begin
      for (int stream = 0; stream < streams; stream++)
      agent.flag_lines.push_back(traffic.flag_line(stream));
      continue;
    end
    for (int stream = 0; stream < streams; stream++) begin
      agent.readable.push_back(traffic.flag_line(stream));
      for (int line = 0; line < traffic.region_lines; line += 3)
      agent.readable.push_back(traffic.data_line(stream) + line);
    end
    foreach (traffic.shared_lines[position])
    agent.readable.push_back(traffic.shared_lines[position]);
    for (int line = 0; line < 24; line++)
    agent.add_writable(traffic.base_line + 24'h300000 + port * 24'h001000 + line);
    for (int line = 0; line < 8; line++) agent.add_writable(traffic.base_line + 24'h380000 + line);
  end
  traffic.write_target = cfg.num_bursts - cfg.num_bursts * cfg.read_percent / 100;
  traffic.read_target  = cfg.num_bursts * cfg.read_percent / 100;
  traffic.pattern      = TRAFFIC_RANDOM;
  if (with_errors) begin
    error_region_base  = traffic.base_line + 24'h200000;
    error_region_lines = 64;
    for (int count = 0; count < 40; count++) begin
      mkc_tb_burst burst = traffic.make_full_read(
          traffic.streams[$urandom_range(
              streams-1
          )],
          error_region_base + $urandom_range(
              error_region_lines - 2
          ),
          mkc_tb_range(
              1, 2
          ),
          traffic.random_id(),
          mkc_tb_percent(
              50)
      );
      traffic.ar_queue.push_back(burst);
    end
  end
  wait_bridge_done();

  // random agents stop; the observer finishes the data checks it has started
  for (int port = 0; port < NUM_CPU_PORTS - 1; port++) agents[port].active = 0;
  sys_cfg.observer_percent       = 0;
  sys_cfg.observer_evict_percent = 0;
  wait_quiet();
  if (agents[NUM_CPU_PORTS-1].flags_seen == 0) mkc_tb_error("the observer never saw a flag set");
  if (with_errors && r_error_beats == 0) mkc_tb_error("no read met a failing memory line");
endtask

initial begin
  if (DATA_WIDTH != 512) $fatal(1, "the system testbench models 512-bit data only");
  cfg = new();
  cfg.set_build(DATA_WIDTH, NUM_WR_TRACKERS, NUM_RD_TRACKERS, NUM_STREAMS, NUM_SLICES);
  cfg.watchdog_cycles = 5000;
  cfg.max_cycles      = 400000;
  sys_cfg = new();
  sys_cfg.num_slices      = NUM_SLICES;
  sys_cfg.num_cpu_ports   = NUM_CPU_PORTS;
  sys_cfg.num_wr_trackers = NUM_WR_TRACKERS;
  sys_cfg.num_rd_trackers = NUM_RD_TRACKERS;
  void'($value$plusargs("test=%s", cfg.test));
  void'($value$plusargs("seed=%d", cfg.seed));
  configure_test();
  cfg.read_plusargs();
  sys_cfg.read_plusargs();
  bridge_memory = new();
  flag_list     = new(cfg, bridge_memory);
  traffic       = new(cfg, flag_list);
  board         = new(sys_cfg);
  fabric        = new(sys_cfg);
  fabric.reset();
  for (int slice = 0; slice < NUM_SLICES; slice++) memory[slice] = new(sys_cfg, slice);
  for (int port = 0; port < NUM_CPU_PORTS; port++)
  agents[port] = new(sys_cfg, board, port, port == NUM_CPU_PORTS - 1);
  $display("NOTE: test %s seed %0d slices %0d CPU ports %0d home trackers %0d SF %0dx%0d",
           cfg.test, cfg.seed, NUM_SLICES, NUM_CPU_PORTS, HOME_TRACKERS, SF_SETS, SF_WAYS);
  engine_on = 1;
  run_test();
  final_checks();
  finish_test();
end
