function automatic void configure_reset_test();
  case (cfg.test)
    "reset_main_mid", "reset_link_mid": begin
      cfg.io_ops    = 1200;
      cfg.agent_ops = 800;
      cfg.mem_latency_min = 30;
      cfg.mem_latency_max = 90;
    end
    "reset_link_idle", "h3_link_phases": directed_only();
    "link_reset_sweep": begin
      // Every stale message of the sweep is reported, so the run is not cut short.
      directed_only();
      mkc_hn_tb_error_limit = 2000;
    end
    "link_reset_data": begin
      // Bridge writes at full rate and CPU reads spread over many sets, so write data and
      // memory R beats meet at the data buffer.
      cfg.io_ops              = 6000;
      cfg.io_req_percent      = 80;
      cfg.io_read_percent     = 10;
      cfg.io_data_delay_max   = 1;
      cfg.io_abort_permille   = 100;
      cfg.agent_ops           = 2000;
      cfg.agent_req_percent   = 60;
      cfg.agent_unique_percent = 20;
      cfg.agent_store_percent = 10;
      cfg.agent_evict_percent = 50;
      cfg.pool_lines          = 256;
      cfg.pool_sets           = 0;
      cfg.mem_latency_min     = 4;
      cfg.mem_latency_max     = 20;
    end
    default: ;
  endcase
endfunction

function automatic bit is_reset_test(string name);
  return name inside {"reset_main_mid", "reset_link_mid", "reset_link_idle", "h3_link_phases",
                      "link_reset_sweep", "link_reset_data"};
endfunction

task automatic run_reset_test();
  case (cfg.test)
    "reset_main_mid":  test_reset_main_mid();
    "reset_link_mid":  test_reset_link_mid();
    "reset_link_idle": test_reset_link_idle();
    "h3_link_phases":  test_h3_link_phases();
    "link_reset_sweep": test_link_reset_sweep();
    "link_reset_data": test_link_reset_data();
    default: ;
  endcase
  wait_idle();
  drain_log();
  check_counters();
endtask

// MAIN RESET
// rst_n alone in the middle of traffic. The register read of cycle 1 is driven by the engine,
// and every model sends again as soon as its first credit arrives.
task automatic test_reset_main_mid();
  for (int round = 0; round < 2; round++) begin
    wait_cycles(mkc_hn_range(300, 900));
    expect_true(!models_done(), "the main reset came after the traffic had ended");
    first_read_armed = 1;
    main_reset(mkc_hn_range(2, 6));
    wait_cycles(4);
    expect_true(first_read_done, "no register read in cycle 1 after the main reset");
    first_read_done = 0;
    wait_cycles(cfg.first_credit_limit() + 8);
    check_first_credits();
  end
  wait_done();
endtask

// LINK RESET
// io_link_rst_n alone in the middle of traffic, with the CPU ports and the memory running on.
// A CPU request goes out in cycle 1 after the link reset, and the bridge sends as soon as its
// first credit arrives.
task automatic test_reset_link_mid();
  for (int round = 0; round < 3; round++) begin
    int               port = round % NUM_CPU_PORTS;
    mkc_hn_tb_chi_txn txn;
    wait_cycles(mkc_hn_range(200, 700));
    expect_true(!bridge.idle(), "the link reset came with no bridge traffic open");
    agents[port].traffic_on = 0;
    link_reset(mkc_hn_range(1, 8));
    txn = agents[port].request(known_line(34, round), CHI_READ_SHARED, link_release_cycle_one);
    wait_chi(port, txn);
    agents[port].traffic_on = 1;
    expect_true(txn.request_cycle == link_release_cycle_one, $sformatf(
                "CPU request in cycle %0d, cycle 1 after the link reset is %0d",
                txn.request_cycle,
                link_release_cycle_one
                ));
    expect_true(txn.request_cycle >= 0, "no CPU request after the link reset");
  end
  wait_done();
endtask

// With nothing to abandon, the first I/O credit comes within the specification's bound.
task automatic test_reset_link_idle();
  longint          line = known_line(32, 0);
  mkc_hn_tb_io_txn txn;
  for (int round = 0; round < 3; round++) begin
    link_reset(1 + round * 3);
    txn = bridge.write_line(line, FAB_WR_FULL, mkc_hn_random_line(), '1);
    wait_cycles(cfg.link_reset_credit_max + 2);
    expect_true(
        bridge.first_credit_delay >= 0 && bridge.first_credit_delay <= cfg.link_reset_credit_max,
        $sformatf(
        "first I/O credit %0d cycles after cycle 1 of an idle link reset", bridge.first_credit_delay
        ));
    wait_io(txn);
  end
endtask

// H3. The link reset in each phase of a snooping write over a dirty line. Afterwards the
// line holds the committed data or its previous contents, and the dirty data a snoop moved
// into the write's old line is never lost.
task automatic test_h3_link_phases();
  int              owner = (NUM_CPU_PORTS > 1) ? 1 : 0;
  mkc_hn_tb_io_txn txn;
  mkc_hn_tb_io_txn check;
  for (int phase = 0; phase < 5; phase++) begin
    longint line = known_line(33, phase);
    int     snoops_before;
    read_line_at(owner, line, CHI_READ_UNIQUE);
    agents[owner].store(cycle, line);
    snoops_before = agents[owner].snoops_seen[CHI_SNP_UNIQUE];
    txn = bridge.write_line(line, FAB_WR_PARTIAL, mkc_hn_random_line(), mkc_hn_random_mask());
    case (phase)
      0: begin
        // request sent, no grant yet
        while (txn.request_cycle < 0) @(posedge clk);
      end
      1: begin
        // granted, data held back
        bridge.data_held = 1;
        while (!txn.granted) @(posedge clk);
        wait_cycles(2);
      end
      2: begin
        // data in, the owner's snoop response held back
        agents[owner].snoops_held = 1;
        while (agents[owner].snoops_seen[CHI_SNP_UNIQUE] == snoops_before) @(posedge clk);
        wait_cycles(4);
      end
      3: begin
        // completion in, acknowledge held back
        bridge.acks_held = 1;
        while (!txn.completed) @(posedge clk);
        wait_cycles(2);
      end
      default: begin
        // acknowledge on the wire
        txn.force_commit = 1;
        while (!txn.ack_sent) @(posedge clk);
      end
    endcase
    link_reset(3);
    bridge.data_held          = 0;
    bridge.acks_held          = 0;
    agents[owner].snoops_held = 0;
    wait_idle();
    check = bridge.read_line(line, FAB_RD_SNAPSHOT);
    wait_io(check);
    // With one CPU port the reader is the owner, which keeps the line when no snoop came.
    if (agents[0].state_of(line) != CACHE_I) give_up(line);
    read_line_at(0, line, CHI_READ_SHARED);
    give_up(line);
  end
endtask

// LINK RESET SWEEP
// One bridge request, then io_link_rst_n low for one cycle d cycles after the request is at
// the port. Each request has a tag of its own, so the bridge model tells a message of the
// abandoned transaction from one of a later request. The line is read back afterwards, by
// the bridge and by an agent, against the reference model.
localparam int SWEEP_DELAYS = 13;
localparam int SWEEP_WINDOW = 40;  // quiet cycles after each link reset

task automatic wait_lane_credit(bit is_write);
  int waited = 0;
  while (!bridge.lane_credit[is_write].available() && !test_done) begin
    @(posedge clk);
    if (++waited == WAIT_LIMIT) begin
      mkc_hn_tb_error($sformatf("no I/O lane credit in %0d cycles", WAIT_LIMIT));
      break;
    end
  end
endtask

task automatic test_link_reset_sweep();
  int    owner = NUM_CPU_PORTS - 1;
  int    writes = 0;
  int    reads = 0;
  string kinds[4] = '{"write-full, commit", "read-snapshot", "write-partial, abort",
                      "write-full over a dirty line"};
  for (int delay = 0; delay < SWEEP_DELAYS; delay++) begin
    for (int kind = 0; kind < 4; kind++) begin
      longint          line = known_line((40 + kind) % cfg.sf_sets, delay);
      bit              is_write = (kind != 1);
      int              stale_before = bridge.stale_messages;
      longint          at;
      mkc_hn_tb_io_txn txn;
      mkc_hn_tb_io_txn check;
      if (kind == 3) begin
        read_line_at(owner, line, CHI_READ_UNIQUE);
        agents[owner].store(cycle, line);
      end

      // request in cycle at, link reset in cycle at + delay
      wait_lane_credit(is_write);
      @(posedge clk);
      at = edge_count + 2;
      case (kind)
        0: txn = bridge.write_line(line, FAB_WR_FULL, mkc_hn_random_line(), '1, 0, 0, writes);
        1: txn = bridge.read_line(line, FAB_RD_SNAPSHOT, cfg.io_write_tags + reads);
        2:
        txn = bridge.write_line(line, FAB_WR_PARTIAL, mkc_hn_random_line(), mkc_hn_random_mask(),
                                0, 0, writes);
        default:
        txn = bridge.write_line(line, FAB_WR_FULL, mkc_hn_random_line(), '1, 0, 0, writes);
      endcase
      txn.at_cycle = at;
      if (is_write) begin
        txn.force_commit = (kind != 2);
        writes = (writes + 1) % cfg.io_write_tags;
      end else begin
        reads = (reads + 1) % cfg.io_read_tags;
      end
      if (cfg.verbose > 0) begin
        mkc_hn_tb_note($sformatf(
                       "%s, tag %0d line 0x%0h in cycle %0d, link reset in cycle %0d",
                       kinds[kind],
                       txn.tag,
                       line,
                       at,
                       at + delay
                       ));
      end
      bridge.reset_end = at + delay;
      wait_until_cycle(at + delay - 1);
      io_link_rst_n <= 1'b0;
      @(posedge clk);
      io_link_rst_n <= 1'b1;
      expect_true(txn.request_cycle == at, $sformatf(
                  "%s at the port in cycle %0d, planned for %0d", txn.describe(), txn.request_cycle,
                  at));
      wait_cycles(SWEEP_WINDOW);

      // line read back
      check = bridge.read_line(line, FAB_RD_SNAPSHOT, cfg.io_write_tags + reads);
      reads = (reads + 1) % cfg.io_read_tags;
      wait_io(check);
      give_up(line);
      read_line_at(0, line, CHI_READ_SHARED);
      give_up(line);
      if (bridge.stale_messages != stale_before) begin
        mkc_hn_tb_note($sformatf(
                       "link reset %0d cycles after a %s: %0d stale messages",
                       delay,
                       kinds[kind],
                       bridge.stale_messages - stale_before
                       ));
      end
    end
  end
  mkc_hn_tb_note($sformatf(
                 "link reset sweep: %0d link resets, %0d stale messages", bridge.link_resets,
                 bridge.stale_messages));
endtask

// LINK RESET AND DATA BUFFER
// One-cycle link resets at random offsets in heavy traffic, so some of them withdraw a bridge
// write data flit that waits at the data buffer behind memory R beats.
localparam int DATA_LINK_RESETS = 150;

task automatic test_link_reset_data();
  int during_traffic = 0;
  for (int round = 0; round < DATA_LINK_RESETS; round++) begin
    wait_cycles(mkc_hn_range(30, 200));
    if (!bridge.idle()) during_traffic++;
    link_reset(1);
  end
  expect_true(during_traffic >= DATA_LINK_RESETS / 2, $sformatf(
              "only %0d of %0d link resets came with bridge traffic open", during_traffic,
              DATA_LINK_RESETS));
  wait_done();
endtask
