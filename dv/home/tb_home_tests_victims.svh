localparam int ENTRY_LIMIT = 16;  // port to hazard check in these tests, which send few requests at once
localparam int ACK_OFFSET_FIRST = -10;  // the new request against the first read's acknowledge
localparam int ACK_OFFSET_LAST = 24;
localparam int ARRIVAL_MARGIN = 4;  // the request for the victim line, around the eviction snoop
localparam int GIVE_UP_FIRST = -2;  // the bridge request against the request that gives up
localparam int GIVE_UP_LAST = 8;
localparam int LATE_FIRST = -4;  // the later request against the end of the bridge request
localparam int LATE_LAST = 12;
localparam int HOLD_CYCLES = 30;  // the bridge request keeps the line this long after its completion

function automatic void configure_victim_test();
  case (cfg.test)
    "victim_ack", "victim_arrival", "victim_give_up", "victim_give_up_link": begin
      // Fixed latencies, so every round lands its requests at the same offsets.
      directed_only();
      cfg.mem_latency_min        = 20;
      cfg.mem_latency_max        = 20;
      cfg.mem_arready_percent    = 100;
      cfg.mem_awready_percent    = 100;
      cfg.mem_wready_percent     = 100;
      cfg.agent_credit_delay_max = 0;
      cfg.snoop_delay_min        = 0;
      cfg.snoop_delay_max        = 0;
      cfg.io_credit_late_percent = 0;
      cfg.io_ack_delay_max       = 0;
      cfg.io_data_delay_max      = 0;
    end
    "victim_rand": begin
      // Light traffic of every requester on two full sets, so nearly every miss needs a victim.
      cfg.pool_sets         = 2;
      cfg.pool_lines        = 6 * cfg.sf_ways + 4;
      cfg.cache_lines       = 6;
      cfg.agent_req_percent = 6;
      cfg.io_req_percent    = 6;
      cfg.agent_ops         = 400;
      cfg.io_ops            = 400;
    end
    default: ;
  endcase
endfunction

function automatic bit is_victim_test(string name);
  return name inside {"victim_ack", "victim_arrival", "victim_give_up", "victim_give_up_link",
                      "victim_rand"};
endfunction

task automatic run_victim_test();
  // Random traffic gives no bound on the cycles a request waits at its port.
  if (cfg.test != "victim_rand") monitor.ref_model.settings.entry_limit = ENTRY_LIMIT;
  case (cfg.test)
    "victim_ack":          test_victim_ack();
    "victim_arrival":      test_victim_arrival();
    "victim_give_up":      test_victim_give_up();
    "victim_give_up_link": test_victim_give_up_link();
    "victim_rand":         wait_done();
    default: ;
  endcase
  wait_idle();
  drain_log();
  check_counters();
endtask

// HELPERS
// Every way of the set but the last few holds a line that a bridge write keeps blocked, so
// only the ways left free can be allocated or become victims.
task automatic block_ways(int set, int base, int free_ways, ref longint fillers[$],
                          ref mkc_hn_tb_io_txn blockers[$]);
  mkc_hn_tb_chi_txn reads[$];
  for (int way = 0; way < int'(SF_WAYS) - free_ways; way++) begin
    fillers.push_back(known_line(set, base + way));
    reads.push_back(agents[0].request(fillers[way], CHI_READ_SHARED));
  end
  foreach (reads[index]) wait_chi(0, reads[index]);
  foreach (fillers[index]) begin
    mkc_hn_tb_io_txn txn = bridge.write_line(
        fillers[index], FAB_WR_NOSNOOP, mkc_hn_random_line(), '1, 0, 0
    );
    txn.ack_held     = 1;
    txn.force_commit = 1;
    blockers.push_back(txn);
  end
  foreach (blockers[index]) wait_io_completed(blockers[index]);
endtask

task automatic unblock_ways(ref longint fillers[$], ref mkc_hn_tb_io_txn blockers[$]);
  foreach (blockers[index]) blockers[index].ack_held = 0;
  foreach (blockers[index]) wait_io(blockers[index]);
  foreach (fillers[index]) give_up(fillers[index]);
endtask

function automatic void note_snoops(bit on);
  foreach (agents[port]) begin
    agents[port].note_snoops = on;
    if (on) agents[port].snoop_notes.delete();
  end
endfunction

// Cycle of the first SnpUnique of an eviction tracker for the line, or -1.
function automatic longint eviction_cycle(longint line);
  longint first = -1;
  foreach (agents[port]) begin
    foreach (agents[port].snoop_notes[index]) begin
      mkc_hn_tb_snoop_note note = agents[port].snoop_notes[index];
      if (note.message.kind != CHI_SNP_UNIQUE || longint'(note.message.line_addr) != line) continue;
      if ((int'(note.message.id) >> 7) != 2) continue;
      if (first < 0 || note.cycle < first) first = note.cycle;
    end
  end
  return first;
endfunction

// VICTIM AFTER AN ACKNOWLEDGE
// Agent 0 reads line L into the one free way of a set, and a waiter (an agent's ReadShared,
// a bridge read-snapshot or a bridge write-full) joins L's chain behind it. A ReadShared of
// another line of the set arrives in single-cycle steps around agent 0's acknowledge, in a
// quiet home and with other requests filling the pipeline around the acknowledge. L must not
// be evicted while the waiter is open. The reference model checks every eviction against
// the requests on its line.
localparam int NOISE_CYCLES = 16;  // requests per lane and spare agent around the acknowledge

task automatic test_victim_ack();
  int span = -1;
  int round = 0;
  int kind_first = 0;
  int kind_last = 2;
  int noise_first = 0;
  int noise_last = 3;
  int offset_first = ACK_OFFSET_FIRST;
  int offset_last = ACK_OFFSET_LAST;
  void'($value$plusargs("victim_kind_first=%d", kind_first));
  void'($value$plusargs("victim_kind_last=%d", kind_last));
  void'($value$plusargs("victim_noise_first=%d", noise_first));
  void'($value$plusargs("victim_noise_last=%d", noise_last));
  void'($value$plusargs("victim_offset_first=%d", offset_first));
  void'($value$plusargs("victim_offset_last=%d", offset_last));
  victim_ack_round(round++, 1, 1, 0, 0, span);
  expect_true(span > 0, "the calibration round measured no acknowledge");
  for (int noise = noise_first; noise <= noise_last; noise++) begin
    for (int kind = kind_first; kind <= kind_last; kind++) begin
      if (kind == 0 && NUM_CPU_PORTS < 2) continue;
      for (int offset = offset_first; offset <= offset_last && !test_done; offset++) begin
        victim_ack_round(round++, 0, kind, noise, offset, span);
      end
    end
  end
endtask

// Noise 1 is bridge requests that read no filter, on both lanes, and noise 2 adds ReadShared
// requests of the spare agents to sets of their own. Noise 3 is instead ReadShared requests
// of every agent to more lines of L's set, sent before the acknowledge, so that several
// requests give up their turn and enter the pipeline again while the waiter is released.
localparam int LOOPERS = 6;
task automatic victim_ack_round(int round, bit calibrate, int kind, int noise, int offset,
                                inout int span);
  int               set = round % SF_SETS;
  int               base = round * 64;
  int               late_port = (NUM_CPU_PORTS > 2) ? 2 : 0;
  longint           line_l = known_line(set, base + 20);
  longint           line_y = known_line(set, base + 21);
  longint           fillers[$];
  longint           noise_lines[$];
  longint           start;
  longint           evicted;
  longint           waiter_end;
  string            waiter_name;
  mkc_hn_tb_io_txn  blockers[$];
  mkc_hn_tb_io_txn  io_noise[$];
  mkc_hn_tb_chi_txn cpu_noise[$];
  int               noise_ports[$];
  mkc_hn_tb_chi_txn first = null;
  mkc_hn_tb_chi_txn cpu_waiter = null;
  mkc_hn_tb_io_txn  io_waiter = null;
  mkc_hn_tb_chi_txn late = null;

  block_ways(set, base, 1, fillers, blockers);
  note_snoops(1);
  start = cycle + 8;
  first = agents[0].request(line_l, CHI_READ_SHARED, start);
  case (kind)
    0: cpu_waiter = agents[1].request(line_l, CHI_READ_SHARED, start + 4);
    1: io_waiter = bridge.read_line(line_l, FAB_RD_SNAPSHOT);
    default: begin
      io_waiter = bridge.write_line(line_l, FAB_WR_FULL, mkc_hn_random_line(), '1, 1, 1);
      io_waiter.force_commit = 1;
    end
  endcase
  if (io_waiter != null) io_waiter.at_cycle = start + 4;
  if (!calibrate) late = agents[late_port].request(line_y, CHI_READ_SHARED, start + span + offset);

  // other requests in the pipeline around the acknowledge
  if (!calibrate && (noise == 1 || noise == 2)) begin
    int far = (set + SF_SETS / 2) % SF_SETS;
    for (int step = 0; step < NOISE_CYCLES; step++) begin
      mkc_hn_tb_io_txn txn = bridge.read_line(known_line(far, base + 32 + step), FAB_RD_NOSNOOP);
      txn.at_cycle = start + span - NOISE_CYCLES / 2 + step;
      io_noise.push_back(txn);
      txn = bridge.write_line(known_line(far, base + 48 + step), FAB_WR_NOSNOOP,
                              mkc_hn_random_line(), '1, 1, 1);
      txn.at_cycle = start + span - NOISE_CYCLES / 2 + step;
      io_noise.push_back(txn);
    end
  end
  if (!calibrate && noise == 3) begin
    for (int index = 0; index < LOOPERS; index++) begin
      int port = (2 + index) % NUM_CPU_PORTS;
      noise_lines.push_back(known_line(set, base + 22 + index));
      noise_ports.push_back(port);
      cpu_noise.push_back(agents[port].request(noise_lines[index], CHI_READ_SHARED,
                                               start + span - 12 + index));
    end
  end
  if (!calibrate && noise == 2) begin
    for (int port = 3; port < int'(NUM_CPU_PORTS); port++) begin
      for (int step = 0; step < NOISE_CYCLES; step++) begin
        longint noise_line = known_line((set + 1 + step) % SF_SETS, base + 8 * port + step);
        if ((set + 1 + step) % SF_SETS == set) continue;
        noise_lines.push_back(noise_line);
        noise_ports.push_back(port);
        cpu_noise.push_back(agents[port].request(noise_line, CHI_READ_SHARED,
                                                 start + span - NOISE_CYCLES / 2 + step));
      end
    end
  end

  wait_chi(0, first);
  if (cpu_waiter != null) wait_chi(1, cpu_waiter);
  if (io_waiter != null) wait_io(io_waiter);
  if (late != null) wait_chi(late_port, late);
  foreach (io_noise[index]) wait_io(io_noise[index]);
  foreach (cpu_noise[index]) wait_chi(noise_ports[index], cpu_noise[index]);
  wait_cycles(40);
  if (calibrate) begin
    span = int'(first.ack_cycle - first.request_cycle);
    $display("NOTE: acknowledge %0d cycles after the request", span);
  end else begin
    evicted = eviction_cycle(line_l);
    waiter_end = cpu_waiter != null ? cpu_waiter.ack_cycle :
        io_waiter.is_write ? io_waiter.ack_cycle : io_waiter.done_cycle;
    waiter_name = cpu_waiter != null ? cpu_waiter.describe(1) : io_waiter.describe();
    $display(
        "NOTE: round %0d: line 0x%0h, %s, noise %0d, new request %0d cycles from the acknowledge, eviction in cycle %0d, waiter ends in cycle %0d",
        round, line_l, waiter_name, noise, late.request_cycle - first.ack_cycle, evicted,
        waiter_end);
    if (evicted >= 0 && evicted <= waiter_end) begin
      mkc_hn_tb_error($sformatf(
                      "line 0x%0h evicted in cycle %0d while %s (at the port in cycle %0d, served after the acknowledge of cycle %0d) was open until cycle %0d",
                      line_l,
                      evicted,
                      waiter_name,
                      cpu_waiter != null ? cpu_waiter.request_cycle : io_waiter.request_cycle,
                      first.ack_cycle,
                      waiter_end
                      ));
    end
    // A write-full frees the entry, so only a read waiter leaves L to be evicted.
    if (kind < 2 && evicted < 0) begin
      mkc_hn_tb_error($sformatf("line 0x%0h was never evicted, so no request needed a victim",
                                line_l));
    end
  end
  note_snoops(0);

  unblock_ways(fillers, blockers);
  give_up(line_l);
  give_up(line_y);
  foreach (noise_lines[index]) give_up(noise_lines[index]);
endtask

// REQUEST FOR THE VICTIM LINE
// Line V fills the one free way of a set. A ReadShared of another line of the set takes V as
// its victim, and a request for V (bridge write-full, bridge read-snapshot or an agent's
// ReadShared) arrives in every cycle from a few before that request to a few after the
// eviction snoop. Either V is served first and is no victim until it ends, or it is
// evicted and the request then finds no entry. The reference model takes both and checks
// that the two never overlap.
task automatic test_victim_arrival();
  int delay = -1;
  int round = 0;
  int outcomes[2];
  victim_arrival_round(round++, 1, 0, 0, delay, outcomes);
  expect_true(delay > 0, "the calibration round saw no eviction");
  outcomes = '{0, 0};
  for (int kind = 0; kind < 3; kind++) begin
    if (kind == 2 && NUM_CPU_PORTS < 3) continue;
    for (int step = -ARRIVAL_MARGIN; step <= delay + ARRIVAL_MARGIN && !test_done; step++) begin
      victim_arrival_round(round++, 0, kind, step, delay, outcomes);
    end
  end
  $display("RESULT victim_first=%0d request_first=%0d", outcomes[0], outcomes[1]);
endtask

task automatic victim_arrival_round(int round, bit calibrate, int kind, int step, inout int delay,
                                    ref int outcomes[2]);
  int               set = round % SF_SETS;
  int               base = round * 32;
  int               new_port = (NUM_CPU_PORTS > 1) ? 1 : 0;
  longint           line_v = known_line(set, base + 20);
  longint           line_y = known_line(set, base + 21);
  longint           fillers[$];
  longint           start;
  longint           evicted;
  longint           served = -1;
  mkc_hn_tb_io_txn  blockers[$];
  mkc_hn_tb_chi_txn request_y = null;
  mkc_hn_tb_chi_txn cpu_request = null;
  mkc_hn_tb_io_txn  io_request = null;

  block_ways(set, base, 1, fillers, blockers);
  read_line_at(0, line_v, CHI_READ_SHARED);
  note_snoops(1);
  start = cycle + 8;
  request_y = agents[new_port].request(line_y, CHI_READ_SHARED, start);
  if (!calibrate) begin
    case (kind)
      0: begin
        io_request = bridge.write_line(line_v, FAB_WR_FULL, mkc_hn_random_line(), '1, 1, 1);
        io_request.force_commit = 1;
      end
      1: io_request = bridge.read_line(line_v, FAB_RD_SNAPSHOT);
      default: cpu_request = agents[2].request(line_v, CHI_READ_SHARED, start + step);
    endcase
    if (io_request != null) io_request.at_cycle = start + step;
  end

  wait_chi(new_port, request_y);
  if (io_request != null) wait_io(io_request);
  if (cpu_request != null) wait_chi(2, cpu_request);
  wait_cycles(40);
  evicted = eviction_cycle(line_v);
  if (calibrate) begin
    delay = int'(evicted - request_y.request_cycle);
    $display("NOTE: eviction snoop %0d cycles after the request", delay);
  end else begin
    longint arrival = cpu_request != null ? cpu_request.request_cycle : io_request.request_cycle;
    if (cpu_request != null) served = cpu_request.ack_cycle;
    else if (io_request.is_write) served = io_request.completion_cycle;
    else served = io_request.done_cycle;
    if (evicted >= 0 && evicted < served) outcomes[0]++;
    else outcomes[1]++;
    $display(
        "NOTE: round %0d: line 0x%0h, request %0d cycles after the new request, eviction in cycle %0d, answer in cycle %0d",
        round, line_v, arrival - request_y.request_cycle, evicted, served);
    expect_true(arrival == start + step, $sformatf(
                "the request for line 0x%0h went in cycle %0d, planned for %0d", line_v, arrival,
                start + step));
  end
  note_snoops(0);

  unblock_ways(fillers, blockers);
  give_up(line_v);
  give_up(line_y);
endtask

// GIVE-UP CHAIN
// Every eviction tracker is kept busy by an eviction whose snoop response an agent holds
// back. Agent 0's ReadShared R of line L, in a full set, then finds no tracker and gives up
// its turn, while a bridge write-full W arrives on L. W is served first and keeps L past its
// completion. The trackers are then let go, W is acknowledged with an abort, and a later
// ReadShared X of L arrives in single-cycle steps around W's acknowledge. R must be served
// after W and before X, and L must never be a victim.
task automatic test_victim_give_up();
  int round = 0;
  for (int offset = GIVE_UP_FIRST; offset <= GIVE_UP_LAST && !test_done; offset++) begin
    give_up_round(round++, offset, 0, 0);
  end
  for (int offset = LATE_FIRST; offset <= LATE_LAST && !test_done; offset++) begin
    give_up_round(round++, 2, offset, 0);
  end
endtask

// As above, but W is abandoned by a one-cycle link reset instead of its acknowledge, and X
// arrives in single-cycle steps around the link reset.
task automatic test_victim_give_up_link();
  int round = 0;
  if (NUM_CPU_PORTS < 4) begin
    mkc_hn_tb_error("victim_give_up_link needs four CPU ports");
    return;
  end
  for (int offset = LATE_FIRST; offset <= LATE_LAST && !test_done; offset++) begin
    give_up_round(round++, 2, offset, 1);
  end
endtask

task automatic give_up_round(int round, int write_offset, int late_offset, bit link);
  int               holder = (NUM_CPU_PORTS > 1) ? 1 : 0;
  int               owner = (NUM_CPU_PORTS > 2) ? 2 : 0;
  int               late_port = (NUM_CPU_PORTS > 3) ? 3 : -1;
  int               set = EVICT_TRACKERS % SF_SETS;
  int               base = round * 64;
  int               snoops;
  longint           line_l = known_line(set, base + 40);
  longint           held[$];
  longint           victims[$];
  longint           start;
  longint           write_end;
  longint           late_arrival;
  longint           late_answer;
  mkc_hn_tb_chi_txn reads[$];
  mkc_hn_tb_chi_txn extra[$];
  mkc_hn_tb_chi_txn request_r = null;
  mkc_hn_tb_chi_txn late_cpu = null;
  mkc_hn_tb_io_txn  late_io = null;
  mkc_hn_tb_io_txn  write_w = null;

  // sets full, one per eviction tracker, and R's set full of lines with no transaction
  for (int tracker = 0; tracker < int'(EVICT_TRACKERS); tracker++) begin
    for (int way = 0; way < int'(SF_WAYS); way++) begin
      held.push_back(known_line(tracker, base + tracker * 8 + way));
      reads.push_back(agents[holder].request(held[held.size()-1], CHI_READ_SHARED));
    end
  end
  foreach (reads[index]) wait_chi(holder, reads[index]);
  reads.delete();
  for (int way = 0; way < int'(SF_WAYS); way++) begin
    victims.push_back(known_line(set, base + 32 + way));
    reads.push_back(agents[owner].request(victims[way], CHI_READ_SHARED));
  end
  foreach (reads[index]) wait_chi(owner, reads[index]);

  // every eviction tracker waits on a held snoop response
  snoops = agents[holder].snoops_seen[CHI_SNP_UNIQUE];
  agents[holder].snoops_held = 1;
  for (int tracker = 0; tracker < int'(EVICT_TRACKERS); tracker++) begin
    held.push_back(known_line(tracker, base + tracker * 8 + SF_WAYS));
    extra.push_back(agents[holder].request(held[held.size()-1], CHI_READ_SHARED));
  end
  while (agents[holder].snoops_seen[CHI_SNP_UNIQUE] < snoops + int'(EVICT_TRACKERS) && !test_done)
    @(posedge clk);

  // R gives up, and W takes the line
  note_snoops(1);
  start = cycle + 8;
  request_r = agents[0].request(line_l, CHI_READ_SHARED, start);
  write_w = bridge.write_line(line_l, FAB_WR_FULL, mkc_hn_random_line(), '1, 1, 1);
  write_w.at_cycle = start + write_offset;
  write_w.ack_held = 1;
  write_w.force_commit = 0;
  wait_io_completed(write_w);
  wait_cycles(4);
  agents[holder].snoops_held = 0;

  // W ends at its acknowledge or at the link reset, and X arrives around it
  write_end = write_w.completion_cycle + HOLD_CYCLES;
  if (late_port >= 0) begin
    late_cpu = agents[late_port].request(line_l, CHI_READ_SHARED, write_end + late_offset);
  end else begin
    late_io = bridge.read_line(line_l, FAB_RD_SNAPSHOT);
    late_io.at_cycle = write_end + late_offset;
  end
  if (link) begin
    bridge.reset_end = write_end;
    wait_until_cycle(write_end - 1);
    io_link_rst_n <= 1'b0;
    @(posedge clk);
    io_link_rst_n <= 1'b1;
  end else begin
    wait_until_cycle(write_end - 2);
    write_w.ack_held = 0;
    wait_io(write_w);
  end

  wait_chi(0, request_r);
  if (late_cpu != null) wait_chi(late_port, late_cpu);
  if (late_io != null) wait_io(late_io);
  foreach (extra[index]) wait_chi(holder, extra[index]);
  wait_cycles(40);
  late_arrival = late_cpu != null ? late_cpu.request_cycle : late_io.request_cycle;
  late_answer = late_cpu != null ? late_cpu.ack_cycle : late_io.done_cycle;
  $display(
      "NOTE: round %0d: line 0x%0h, W %0d cycles after R, W completed in cycle %0d and ended in cycle %0d, R acknowledged in cycle %0d, X %0d cycles from W's end, answered in cycle %0d",
      round, line_l, write_w.request_cycle - request_r.request_cycle, write_w.completion_cycle,
      link ? write_end : write_w.ack_cycle, request_r.ack_cycle,
      late_arrival - (link ? write_end : write_w.ack_cycle), late_answer);
  expect_true(request_r.ack_cycle > write_w.completion_cycle, $sformatf(
              "%s was answered before the bridge write that it gave its turn to (completion in cycle %0d, acknowledge in cycle %0d)",
              request_r.describe(0), write_w.completion_cycle, request_r.ack_cycle));
  expect_true(late_answer > request_r.ack_cycle, $sformatf(
              "line 0x%0h: the request at the port in cycle %0d was answered in cycle %0d, ahead of %s at the tail of the chain since before cycle %0d (acknowledged in cycle %0d)",
              line_l, late_arrival, late_answer, request_r.describe(0), write_w.completion_cycle,
              request_r.ack_cycle));
  if (eviction_cycle(line_l) >= 0) begin
    mkc_hn_tb_error($sformatf("line 0x%0h was evicted in cycle %0d while requests on it were open",
                              line_l, eviction_cycle(line_l)));
  end
  note_snoops(0);

  foreach (held[index]) give_up(held[index]);
  foreach (victims[index]) give_up(victims[index]);
  give_up(line_l);
endtask
