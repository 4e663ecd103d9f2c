function automatic void configure_reset_test();
  case (cfg.test)
    "reset_main_mid", "reset_link_mid": begin
      cfg.io_ops    = 1200;
      cfg.agent_ops = 800;
      cfg.mem_latency_min = 30;
      cfg.mem_latency_max = 90;
    end
    "reset_link_idle", "h3_link_phases": directed_only();
    default: ;
  endcase
endfunction

function automatic bit is_reset_test(string name);
  return name inside {"reset_main_mid", "reset_link_mid", "reset_link_idle", "h3_link_phases"};
endfunction

task automatic run_reset_test();
  case (cfg.test)
    "reset_main_mid":  test_reset_main_mid();
    "reset_link_mid":  test_reset_link_mid();
    "reset_link_idle": test_reset_link_idle();
    "h3_link_phases":  test_h3_link_phases();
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
    read_line_at(0, line, CHI_READ_SHARED);
    give_up(line);
  end
endtask
