function automatic void configure_flow_test();
  case (cfg.test)
    "flows_caching", "flows_bridge", "eviction", "crossings", "h1_victim_blocked",
    "blocked_line_wait": begin
      directed_only();
    end
    "h2_min_pools": begin
      cfg.io_streams         = 1;
      cfg.io_relaxed_percent = 0;
      cfg.io_read_percent    = 20;
      cfg.io_req_percent     = 100;
      cfg.io_abort_permille  = 0;
      cfg.io_ops             = 800;
      cfg.agent_req_percent  = 80;
      cfg.agent_ops          = 300;
      cfg.mem_latency_min    = 30;
      cfg.mem_latency_max    = 80;
    end
    "h5_alloc_rate": begin
      directed_only();
      cfg.agent_tags      = 64;
      cfg.mem_latency_min = 10;
      cfg.mem_latency_max = 20;
      cfg.mem_arready_percent = 100;
      cfg.mem_awready_percent = 100;
      cfg.mem_wready_percent  = 100;
      cfg.agent_credit_delay_max = 0;
    end
    "victim_waiter": begin
      // Fixed latencies, so the acknowledge of a read lands the same number of cycles after
      // its request in every round.
      directed_only();
      cfg.mem_latency_min        = 20;
      cfg.mem_latency_max        = 20;
      cfg.mem_arready_percent    = 100;
      cfg.mem_awready_percent    = 100;
      cfg.mem_wready_percent     = 100;
      cfg.agent_credit_delay_max = 0;
      cfg.snoop_delay_max        = 0;
      cfg.io_credit_late_percent = 0;
    end
    "evict_every_miss": begin
      // With one way per set every miss of a held set evicts.
      cfg.pool_sets   = 4;
      cfg.pool_lines  = 24;
      cfg.cache_lines = 4;
      cfg.agent_req_percent = 40;
    end
    default: ;
  endcase
endfunction

function automatic bit is_flow_test(string name);
  return name inside {"flows_caching", "flows_bridge", "eviction", "crossings",
                      "h1_victim_blocked", "blocked_line_wait", "h2_min_pools", "h5_alloc_rate",
                      "evict_every_miss", "victim_waiter"};
endfunction

task automatic run_flow_test();
  case (cfg.test)
    "flows_caching":     test_flows_caching();
    "flows_bridge":      test_flows_bridge();
    "eviction":          test_eviction();
    "crossings":         test_crossings();
    "h1_victim_blocked": test_h1_victim_blocked();
    "blocked_line_wait": test_blocked_line_wait();
    "h2_min_pools":      test_h2_min_pools();
    "h5_alloc_rate":     test_h5_alloc_rate();
    "evict_every_miss":  test_evict_every_miss();
    "victim_waiter":     test_victim_waiter();
    default: ;
  endcase
  wait_idle();
  drain_log();
  check_counters();
endtask

// CACHING FLOWS
// Each row of the caching flow table in turn, with the states the specification grants.
task automatic test_flows_caching();
  int     other = (NUM_CPU_PORTS > 1) ? 1 : 0;
  int     third = (NUM_CPU_PORTS > 2) ? 2 : other;
  longint line_a = known_line(1, 0);
  longint line_b = known_line(2, 0);
  longint line_c = known_line(3, 0);
  longint line_d = known_line(1, 1);
  mkc_hn_tb_chi_txn first;
  mkc_hn_tb_chi_txn second;

  // ReadShared with no other holder, then a store
  read_line_at(0, line_a, CHI_READ_SHARED);
  expect_state(0, line_a, CACHE_UC, "ReadShared, no entry");
  agents[0].store(cycle, line_a);
  if (NUM_CPU_PORTS < 3) return;

  // ReadShared of a line another agent holds dirty: SnpShared, both end in S
  read_line_at(other, line_a, CHI_READ_SHARED);
  expect_state(other, line_a, CACHE_S, "ReadShared, another agent unique");
  expect_state(0, line_a, CACHE_S, "SnpShared to the owner");

  // ReadShared of a shared line
  read_line_at(third, line_a, CHI_READ_SHARED);
  expect_state(third, line_a, CACHE_S, "ReadShared, shared");

  // ReadUnique: every other holder snooped out
  read_line_at(0, line_a, CHI_READ_UNIQUE);
  expect_state(0, line_a, CACHE_UC, "ReadUnique");
  expect_state(other, line_a, CACHE_I, "SnpUnique by ReadUnique");
  expect_state(third, line_a, CACHE_I, "SnpUnique by ReadUnique");
  agents[0].store(cycle, line_a);

  // Two ReadUnique of different agents in one cycle: the second gets the dirty data as UD
  first  = agents[other].request(line_a, CHI_READ_UNIQUE, cycle + 4);
  second = agents[third].request(line_a, CHI_READ_UNIQUE, cycle + 4);
  wait_chi(other, first);
  wait_chi(third, second);

  // CleanUnique from a holder
  read_line_at(0, line_b, CHI_READ_SHARED);
  read_line_at(other, line_b, CHI_READ_SHARED);
  read_line_at(other, line_b, CHI_CLEAN_UNIQUE);
  expect_state(other, line_b, CACHE_UC, "CleanUnique from a holder");
  expect_state(0, line_b, CACHE_I, "SnpUnique by CleanUnique");

  // CleanUnique from a non-holder, answered with data as ReadUnique
  read_line_at(third, line_b, CHI_CLEAN_UNIQUE);
  expect_state(third, line_b, CACHE_UC, "CleanUnique from a non-holder");
  expect_state(other, line_b, CACHE_I, "SnpUnique by CleanUnique");

  // WriteBack from a holder, then Evict from a holder
  agents[third].store(cycle, line_b);
  read_line_at(third, line_b, CHI_WRITE_BACK);
  expect_state(third, line_b, CACHE_I, "WriteBack from a holder");
  read_line_at(0, line_c, CHI_READ_SHARED);
  read_line_at(0, line_c, CHI_EVICT);
  expect_state(0, line_c, CACHE_I, "Evict from a holder");

  // WriteBack and Evict from a non-holder: the snoop of another agent's ReadUnique takes
  // the line first, so these come from agents the entry no longer lists
  read_line_at(0, line_d, CHI_READ_UNIQUE);
  agents[0].store(cycle, line_d);
  first  = agents[other].request(line_d, CHI_READ_UNIQUE, cycle + 4);
  second = agents[0].request(line_d, CHI_WRITE_BACK, cycle + 8);
  wait_chi(other, first);
  wait_chi(0, second);
  expect_state(0, line_d, CACHE_I, "WriteBack after a crossing snoop");

  // The Evict goes out on a clean line, because the line above is now dirty at the agent.
  read_line_at(other, line_c, CHI_READ_UNIQUE);
  expect_state(other, line_c, CACHE_UC, "ReadUnique, no holder");
  first  = agents[third].request(line_c, CHI_READ_UNIQUE, cycle + 4);
  second = agents[other].request(line_c, CHI_EVICT, cycle + 8);
  wait_chi(third, first);
  wait_chi(other, second);
endtask

// BRIDGE FLOWS
// Reads with and without an owner, and every commit and abort case of the bridge write table.
task automatic test_flows_bridge();
  int              other = (NUM_CPU_PORTS > 1) ? 1 : 0;
  longint          line_a = known_line(4, 0);
  longint          line_b = known_line(5, 0);
  longint          line_c = known_line(6, 0);
  longint          line_d = known_line(7, 0);
  longint          line_e = known_line(8, 0);
  longint          lines[$];
  mkc_hn_tb_io_txn txn;

  // read-snapshot of a line an agent holds dirty: SnpOnce, the agent keeps it dirty
  read_line_at(0, line_a, CHI_READ_UNIQUE);
  agents[0].store(cycle, line_a);
  txn = bridge.read_line(line_a, FAB_RD_SNAPSHOT);
  wait_io(txn);
  expect_state(0, line_a, CACHE_UD, "read-snapshot of a dirty line");

  // read-snapshot with no owner, and read-no-snoop
  txn = bridge.read_line(line_b, FAB_RD_SNAPSHOT);
  wait_io(txn);
  txn = bridge.read_line(line_b, FAB_RD_NOSNOOP);
  wait_io(txn);

  // write-full over two sharers, committed
  read_line_at(0, line_b, CHI_READ_SHARED);
  read_line_at(other, line_b, CHI_READ_SHARED);
  txn = bridge.write_line(line_b, FAB_WR_FULL, mkc_hn_random_line(), '1);
  txn.force_commit = 1;
  wait_io(txn);
  expect_state(0, line_b, CACHE_I, "write-full snoops every holder");
  expect_state(other, line_b, CACHE_I, "write-full snoops every holder");

  // write-partial over a dirty owner, committed: the merged line is written
  read_line_at(0, line_c, CHI_READ_UNIQUE);
  agents[0].store(cycle, line_c);
  txn = bridge.write_line(line_c, FAB_WR_PARTIAL, mkc_hn_random_line(), mkc_hn_random_mask());
  txn.force_commit = 1;
  wait_io(txn);
  expect_state(0, line_c, CACHE_I, "write-partial snoops the owner");

  // write-partial over a dirty owner, aborted: the old line is written back
  read_line_at(other, line_d, CHI_READ_UNIQUE);
  agents[other].store(cycle, line_d);
  txn = bridge.write_line(line_d, FAB_WR_PARTIAL, mkc_hn_random_line(), mkc_hn_random_mask());
  txn.force_commit = 0;
  wait_io(txn);

  // write-partial with no holder, aborted: nothing is written
  txn = bridge.write_line(line_e, FAB_WR_PARTIAL, mkc_hn_random_line(), mkc_hn_random_mask());
  txn.force_commit = 0;
  wait_io(txn);

  // write-partial with an empty mask, committed: a write still goes to memory
  txn = bridge.write_line(line_e, FAB_WR_PARTIAL, mkc_hn_random_line(), '0);
  txn.force_commit = 1;
  wait_io(txn);

  // write-no-snoop, committed and aborted
  txn = bridge.write_line(line_e, FAB_WR_NOSNOOP, mkc_hn_random_line(), mkc_hn_random_mask());
  txn.force_commit = 1;
  wait_io(txn);
  txn = bridge.write_line(line_e, FAB_WR_NOSNOOP, mkc_hn_random_line(), '1);
  txn.force_commit = 0;
  wait_io(txn);

  // Every line read back through the bridge
  lines = '{line_a, line_b, line_c, line_d, line_e};
  foreach (lines[index]) begin
    txn = bridge.read_line(lines[index], FAB_RD_SNAPSHOT);
    wait_io(txn);
  end
endtask

// EVICTION
// SF_WAYS lines of one set fill it, and one more line evicts a line with no transaction.
task automatic test_eviction();
  longint held[$];
  longint extra = known_line(9, SF_WAYS);
  int     lost = 0;
  for (int way = 0; way < int'(SF_WAYS); way++) begin
    held.push_back(known_line(9, way));
    read_line_at(0, held[way], (way % 2 == 0) ? CHI_READ_SHARED : CHI_READ_UNIQUE);
    if (way % 2 == 1) agents[0].store(cycle, held[way]);
  end
  read_line_at((NUM_CPU_PORTS > 1) ? 1 : 0, extra, CHI_READ_SHARED);
  foreach (held[index]) if (agents[0].state_of(held[index]) == CACHE_I) lost++;
  expect_true(lost == 1, $sformatf("eviction into a full set took %0d lines from the agent", lost));
  foreach (held[index]) begin
    mkc_hn_tb_io_txn txn = bridge.read_line(held[index], FAB_RD_SNAPSHOT);
    wait_io(txn);
  end
endtask

// One way per set: random traffic over more lines than sets makes every miss evict.
task automatic test_evict_every_miss();
  expect_true(SF_WAYS == 1, "evict_every_miss needs a one-way snoop filter");
  wait_done();
endtask

// CROSSINGS
// Requests meeting on one line in the same cycle, each served in an order the home picks.
task automatic test_crossings();
  int               other = (NUM_CPU_PORTS > 1) ? 1 : 0;
  longint           line_a = known_line(10, 0);
  longint           line_b = known_line(11, 0);
  longint           line_c = known_line(12, 0);
  longint           line_d = known_line(13, 0);
  mkc_hn_tb_chi_txn first;
  mkc_hn_tb_chi_txn second;
  mkc_hn_tb_io_txn  txn;
  if (NUM_CPU_PORTS < 2) return;

  for (int round = 0; round < 4; round++) begin
    // a snoop crossing a WriteBack
    read_line_at(0, line_a, CHI_READ_UNIQUE);
    agents[0].store(cycle, line_a);
    first  = agents[other].request(line_a, CHI_READ_UNIQUE, cycle + 4 + round);
    second = agents[0].request(line_a, CHI_WRITE_BACK, cycle + 4);
    wait_chi(other, first);
    wait_chi(0, second);
    give_up(line_a);

    // a snoop crossing an Evict
    read_line_at(0, line_b, CHI_READ_SHARED);
    first  = agents[other].request(line_b, CHI_READ_UNIQUE, cycle + 4);
    second = agents[0].request(line_b, CHI_EVICT, cycle + 4 + round);
    wait_chi(other, first);
    wait_chi(0, second);

    // a SnpOnce crossing a WriteBack
    read_line_at(0, line_c, CHI_READ_UNIQUE);
    agents[0].store(cycle, line_c);
    txn    = bridge.read_line(line_c, FAB_RD_SNAPSHOT);
    txn.at_cycle = cycle + 4;
    second = agents[0].request(line_c, CHI_WRITE_BACK, cycle + 4 + round);
    wait_io(txn);
    wait_chi(0, second);

    // a CleanUnique racing a SnpUnique
    read_line_at(0, line_d, CHI_READ_SHARED);
    read_line_at(other, line_d, CHI_READ_SHARED);
    first  = agents[0].request(line_d, CHI_CLEAN_UNIQUE, cycle + 4);
    second = agents[other].request(line_d, CHI_CLEAN_UNIQUE, cycle + 4 + round);
    wait_chi(0, first);
    wait_chi(other, second);
    give_up(line_d);

    // a bridge write and a CPU request on one line
    give_up(line_b);
    first = agents[other].request(line_b, CHI_READ_UNIQUE, cycle + 4);
    txn   = bridge.write_line(line_b, FAB_WR_PARTIAL, mkc_hn_random_line(), mkc_hn_random_mask());
    txn.at_cycle = cycle + 4 + round;
    wait_chi(other, first);
    wait_io(txn);
    give_up(line_b);
  end
endtask

// Every agent gives the line up as the specification asks: WriteBack when dirty, else Evict.
task automatic give_up(longint line);
  foreach (agents[port]) begin
    mkc_hn_cache_state_e state = agents[port].state_of(line);
    if (state != CACHE_I) read_line_at(port, line, state == CACHE_UD ? CHI_WRITE_BACK : CHI_EVICT);
  end
endtask

// A CPU request behind a line the bridge holds blocked waits for the acknowledge and then
// sees the committed line, or the previous contents after an abort.
task automatic test_blocked_line_wait();
  longint           line = known_line(14, 0);
  mkc_hn_tb_io_txn  txn;
  mkc_hn_tb_chi_txn read;
  for (int round = 0; round < 2; round++) begin
    txn = bridge.write_line(line, FAB_WR_FULL, mkc_hn_random_line(), '1);
    txn.ack_held     = 1;
    txn.force_commit = (round == 0);
    wait_io_completed(txn);
    read = agents[0].request(line, CHI_READ_SHARED);
    wait_cycles(200);
    expect_true(!read.answered, "a ReadShared was answered while the bridge held its line blocked");
    txn.ack_held = 0;
    wait_io(txn);
    wait_chi(0, read);
    read_line_at(0, line, CHI_EVICT);
  end
endtask

// H1. Every way of a set holds a line the bridge keeps blocked until an acknowledge that
// waits on a later write to a line of the same set. A ReadShared of that line, ahead of the
// write, must not wait on any of the blocked lines.
task automatic test_h1_victim_blocked();
  int              other = (NUM_CPU_PORTS > 1) ? 1 : 0;
  longint          ways[$];
  longint          line_y = known_line(15, SF_WAYS);
  mkc_hn_tb_io_txn blockers[$];
  mkc_hn_tb_io_txn write_y;
  mkc_hn_tb_chi_txn read_y;
  for (int way = 0; way < int'(SF_WAYS); way++) begin
    ways.push_back(known_line(15, way));
    read_line_at(0, ways[way], CHI_READ_SHARED);
  end
  foreach (ways[way]) begin
    mkc_hn_tb_io_txn txn = bridge.write_line(
        ways[way], FAB_WR_NOSNOOP, mkc_hn_random_line(), '1, 0, 0
    );
    txn.ack_held     = 1;
    txn.force_commit = 1;
    blockers.push_back(txn);
  end
  foreach (blockers[way]) wait_io_completed(blockers[way]);

  read_y  = agents[other].request(line_y, CHI_READ_SHARED);
  write_y = bridge.write_line(line_y, FAB_WR_FULL, mkc_hn_random_line(), '1, 1, 1);
  write_y.at_cycle = cycle + 3;
  wait_io_completed(write_y);
  foreach (blockers[way]) blockers[way].ack_held = 0;
  wait_io(write_y);
  wait_chi(other, read_y);
  foreach (blockers[way]) wait_io(blockers[way]);
endtask

// H2. The smallest pools and every bridge write on this slice, strict, in one stream.
task automatic test_h2_min_pools();
  wait_done();
  expect_true(bridge.retries_seen > 0, "no bridge request was refused, so the pools never filled");
  $display("RESULT bridge_retries=%0d agent_retries=%0d", bridge.retries_seen,
           agents[0].retries_seen);
endtask

// H5. Allocating misses over random sets, one new line per request, with request credits
// counted at the ports over a window of steady traffic.
task automatic test_h5_alloc_rate();
  localparam int WINDOW = 2000;
  int  returned = 0;
  real rate;
  foreach (agents[port]) begin
    agents[port].stores_on = 0;
    for (int index = 0; index < 2000; index++) begin
      longint line = pool.make_line(
          int'($urandom_range(SF_SETS - 1)), longint'(port * 4096 + index + 1)
      );
      void'(agents[port].request(line, CHI_READ_SHARED));
    end
  end
  wait_cycles(600);
  for (int step = 0; step < WINDOW; step++) begin
    @(posedge clk);
    returned += $countones(cpu_rxreq_credit);
  end
  rate = real'(returned) / real'(WINDOW);
  $display("RESULT alloc_requests_per_cycle=%0.3f", rate);
  expect_true(rate >= 0.95, $sformatf("allocating misses enter at %0.3f per cycle, not one", rate));
  foreach (agents[port]) agents[port].directed.delete();
endtask

// H1 WITH A WAITER
// Agent 0 reads line X into a full set, evicting a line agent 2 holds, and agent 1 reads X
// behind it. Requests of agents 2 and 3 to new lines of the set arrive around agent 0's
// acknowledge, while the bridge keeps the pipeline busy. Bridge writes keep every other way's
// line blocked, so X is the only way that may become a victim, and only once agent 1's read
// is done. The rounds move the new requests one cycle at a time and the waiter over the
// first read.
localparam int VICTIM_OFFSET_FIRST = -6;  // new requests against the acknowledge, in cycles
localparam int VICTIM_OFFSET_LAST = 10;
localparam int VICTIM_NOISE = 16;  // bridge requests per lane around the acknowledge

task automatic test_victim_waiter();
  int span = -1;
  int round = 0;
  int waits[] = '{4, 12, 20, -8, -3};  // waiter after the first read, or before its acknowledge
  if (NUM_CPU_PORTS < 4) return;
  victim_waiter_round(round++, 1, 4, 0, span);
  expect_true(span > 0, "the calibration round measured no acknowledge");
  foreach (waits[index]) begin
    for (int offset = VICTIM_OFFSET_FIRST; offset <= VICTIM_OFFSET_LAST && !test_done; offset++) begin
      victim_waiter_round(round++, 0, waits[index] < 0 ? span + waits[index] : waits[index], offset,
                          span);
    end
  end
endtask

task automatic victim_waiter_round(int round, bit calibrate, int wait_delay, int offset,
                                   inout int span);
  int               set = (SF_SETS > 64) ? 64 + round : round % SF_SETS;
  int               base = round * 64;
  int               far = (set + SF_SETS / 2) % SF_SETS;
  longint           line_x = known_line(set, base);
  longint           lines[$];
  longint           fillers[$];
  longint           start;
  mkc_hn_tb_io_txn  blockers[$];
  mkc_hn_tb_chi_txn reads[$];
  mkc_hn_tb_chi_txn first;
  mkc_hn_tb_chi_txn waiter;
  mkc_hn_tb_chi_txn late[$];
  mkc_hn_tb_io_txn  noise[$];

  // every way filled, and all but the first held by a blocked bridge write
  for (int way = 0; way < int'(SF_WAYS); way++) begin
    fillers.push_back(known_line(set, base + 1 + way));
    reads.push_back(agents[2].request(fillers[way], CHI_READ_SHARED));
  end
  foreach (reads[index]) wait_chi(2, reads[index]);
  for (int index = 1; index < fillers.size(); index++) begin
    mkc_hn_tb_io_txn txn = bridge.write_line(
        fillers[index], FAB_WR_NOSNOOP, mkc_hn_random_line(), '1, 0, 0
    );
    txn.ack_held     = 1;
    txn.force_commit = 1;
    blockers.push_back(txn);
  end
  foreach (blockers[index]) wait_io_completed(blockers[index]);

  // the read, its waiter and the requests that need a victim
  foreach (agents[port]) begin
    agents[port].note_snoops = 1;
    agents[port].snoop_notes.delete();
  end
  start  = cycle + 8;
  first  = agents[0].request(line_x, CHI_READ_SHARED, start);
  waiter = agents[1].request(line_x, CHI_READ_SHARED, start + wait_delay);
  if (!calibrate) begin
    lines = '{known_line(set, base + 10), known_line(set, base + 11)};
    late.push_back(agents[3].request(lines[0], CHI_READ_SHARED, start + span + offset));
    late.push_back(agents[2].request(lines[1], CHI_READ_SHARED, start + span + offset));

    // Bridge requests that read no filter keep the pipeline busy around the acknowledge.
    for (int step = 0; step < VICTIM_NOISE; step++) begin
      mkc_hn_tb_io_txn txn = bridge.read_line(known_line(far, base + 32 + step), FAB_RD_NOSNOOP);
      txn.at_cycle = start + span - VICTIM_NOISE / 2 + step;
      noise.push_back(txn);
      txn = bridge.write_line(known_line(far, base + 48 + step), FAB_WR_NOSNOOP,
                              mkc_hn_random_line(), '1, 1, 1);
      txn.at_cycle = start + span - VICTIM_NOISE / 2 + step;
      noise.push_back(txn);
    end
  end
  wait_chi(0, first);
  wait_chi(1, waiter);
  foreach (late[index]) wait_chi(index == 0 ? 3 : 2, late[index]);
  foreach (noise[index]) wait_io(noise[index]);
  if (calibrate) begin
    span = int'(first.ack_cycle - first.request_cycle);
    $display("NOTE: acknowledge %0d cycles after the request", span);
  end else begin
    $display("NOTE: round %0d: line 0x%0h, waiter %0d and requests %0d cycles from the acknowledge",
             round, line_x, waiter.request_cycle - first.ack_cycle,
             late[0].request_cycle - first.ack_cycle);
  end
  if (check_no_eviction(line_x, first, waiter) == 0 && !calibrate) begin
    mkc_hn_tb_error($sformatf("line 0x%0h was never evicted, so no request needed a victim", line_x));
  end
  foreach (agents[port]) agents[port].note_snoops = 0;

  // every line given up, so the set is empty for a later round
  foreach (blockers[index]) blockers[index].ack_held = 0;
  foreach (blockers[index]) wait_io(blockers[index]);
  lines.push_back(line_x);
  foreach (fillers[index]) lines.push_back(fillers[index]);
  foreach (lines[index]) give_up(lines[index]);
endtask

// No eviction snoop of the line while the first read holds it, or after the first read's
// acknowledge while the waiter, in the chain by then, is still open. A request counts as in
// the pipeline VICTIM_ENTRY cycles after it is at the port. Returns the eviction snoops of
// the line.
localparam int VICTIM_ENTRY = 8;

function automatic int check_no_eviction(longint line, mkc_hn_tb_chi_txn first,
                                         mkc_hn_tb_chi_txn waiter);
  int evictions = 0;
  foreach (agents[port]) begin
    foreach (agents[port].snoop_notes[index]) begin
      mkc_hn_tb_snoop_note note = agents[port].snoop_notes[index];
      string               open = "";
      if (note.message.kind != CHI_SNP_UNIQUE || longint'(note.message.line_addr) != line) continue;
      if ((int'(note.message.id) >> 7) != 2) continue;
      evictions++;
      if (first.retries == 0 && note.cycle >= first.request_cycle + VICTIM_ENTRY
          && note.cycle <= first.ack_cycle) begin
        open = first.describe(0);
      end else if (waiter.retries == 0 && waiter.request_cycle + VICTIM_ENTRY <= first.ack_cycle
                   && note.cycle > first.ack_cycle && note.cycle <= waiter.ack_cycle) begin
        open = waiter.describe(1);
      end
      if (open != "") begin
        mkc_hn_tb_error($sformatf(
                        "eviction tracker %0d sent SnpUnique to agent %0d in cycle %0d while %s was open (reads in cycles %0d and %0d, acknowledges %0d and %0d)",
                        int'(note.message.id) & 'h7F,
                        port,
                        note.cycle,
                        open,
                        first.request_cycle,
                        waiter.request_cycle,
                        first.ack_cycle,
                        waiter.ack_cycle
                        ));
      end
    end
  end
  return evictions;
endfunction
