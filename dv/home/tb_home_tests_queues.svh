// INPUT QUEUES AND CREDITS
// Rx channels are loaded up to their credits while the home cannot serve them, then drained.
// The reference model checks each message is served once, and the tests check credit counts,
// refusal and grant order and the latency bounds at the ports.
localparam int QUEUE_DEPTH = HOME_RX_CREDITS;
localparam int QUEUE_GRANT_BOUND = 6;    // write request to grant, request to retry, retry or end point to credit grant
localparam int QUEUE_LOOKUP_BOUND = 9;   // request to its first message or to mem_arvalid
localparam int QUEUE_COMPLETION_BOUND = 4;  // last write data flit to the completion
localparam int QUEUE_SETTLE = 40;        // quiet cycles after a release before grants are counted
localparam int QUEUE_RATE_REQUESTS = 160;
localparam int QUEUE_IO_CHANNEL = 3 * NUM_CPU_PORTS;  // read lane, write lane, response, data

// PORT RECORDS
bit     queue_watch;
int     queue_grants[IO_PORT+1];              // credit grants per port, IO_PORT the I/O port
longint queue_grant_cycles[IO_PORT+1][$];
longint queue_retry_cycle[IO_PORT+1][int];    // last retry per port and tag
longint queue_dbgrant_cycle[NUM_CPU_PORTS][int];
longint queue_credit_cycles[int][$];          // rx credits per channel
longint queue_request_cycles[int][$];         // new requests and resends per request channel
longint queue_ar_cycle[longint];              // first cycle of mem_arvalid per line
int     queue_next_line;
string  queue_name;
mkc_hn_tb_chi_txn queue_no_chi;               // null arguments, kept in variables for Verilator
mkc_hn_tb_io_txn  queue_no_io;

always @(posedge clk) if (queue_watch && rst_n) queue_sample();

function automatic void note_grant(int port, longint now);
  queue_grants[port]++;
  queue_grant_cycles[port].push_back(now);
endfunction

function automatic void queue_sample();
  longint now = edge_count;
  for (int port = 0; port < NUM_CPU_PORTS; port++) begin
    if (cpu_txreq_valid[port] && cpu_txreq[port].kind == CHI_CREDIT_GRANT) note_grant(port, now);
    if (cpu_txreq_valid[port] && cpu_txreq[port].kind == CHI_DBGRANT) begin
      queue_dbgrant_cycle[port][int'(cpu_txreq[port].id[TAG_W-1:0])] = now;
    end
    if (cpu_txrsp_valid[port] && cpu_txrsp[port].kind == FAB_RETRY) begin
      queue_retry_cycle[port][int'(cpu_txrsp[port].tag)] = now;
    end
    if (cpu_rxreq_valid[port]) queue_request_cycles[3*port].push_back(now);
    if (cpu_rxreq_credit[port]) queue_credit_cycles[3*port].push_back(now);
    if (cpu_rxrsp_credit[port]) queue_credit_cycles[3*port+1].push_back(now);
    if (cpu_rxdat_credit[port]) queue_credit_cycles[3*port+2].push_back(now);
  end
  if (io_link_rst_n) begin
    if (io_txreq_valid && io_txreq.kind == FAB_CREDIT_GRANT) note_grant(IO_PORT, now);
    if (io_txrsp_valid && io_txrsp.kind == FAB_RETRY) begin
      queue_retry_cycle[IO_PORT][int'(io_txrsp.tag)] = now;
    end
    if (io_rxreq_rd_valid) queue_request_cycles[QUEUE_IO_CHANNEL].push_back(now);
    if (io_rxreq_wr_valid) queue_request_cycles[QUEUE_IO_CHANNEL+1].push_back(now);
    if (io_rxreq_rd_credit) queue_credit_cycles[QUEUE_IO_CHANNEL].push_back(now);
    if (io_rxreq_wr_credit) queue_credit_cycles[QUEUE_IO_CHANNEL+1].push_back(now);
    if (io_rxrsp_credit) queue_credit_cycles[QUEUE_IO_CHANNEL+2].push_back(now);
    if (io_rxdat_credit) queue_credit_cycles[QUEUE_IO_CHANNEL+3].push_back(now);
  end
  if (mem_arvalid && !queue_ar_cycle.exists(longint'(mem_araddr) >> OFFSET_W)) begin
    queue_ar_cycle[longint'(mem_araddr)>>OFFSET_W] = now;
  end
endfunction

// SETUP
function automatic void configure_queue_test();
  if (!is_queue_test(cfg.test)) return;
  if (cfg.test == "queues_rand") begin
    cfg.io_ops            = 700;
    cfg.agent_ops         = 400;
    cfg.io_req_percent    = 70;
    cfg.agent_req_percent = 50;
    cfg.mem_latency_min   = 10;
    cfg.mem_latency_max   = 40;
    return;
  end
  directed_only();
  cfg.agent_tags             = 64;
  cfg.io_read_tags           = 128;
  cfg.agent_poison_percent   = 0;
  cfg.io_poison_percent      = 0;
  cfg.agent_credit_delay_max = 0;
  cfg.io_credit_late_percent = 0;
  cfg.snoop_delay_max        = 0;
  cfg.io_data_delay_max      = 0;
  cfg.io_ack_delay_max       = 0;
  cfg.io_same_cycle_percent  = 0;
  cfg.mem_arready_percent    = 100;
  cfg.mem_awready_percent    = 100;
  cfg.mem_wready_percent     = 100;
  cfg.mem_latency_min        = 4;
  cfg.mem_latency_max        = 8;
endfunction

function automatic bit is_queue_test(string name);
  return name inside {"queues_fill", "queues_back_to_back", "queues_refusals", "queues_reset",
                      "queues_rand"};
endfunction

task automatic run_queue_test();
  queue_watch = 1;
  case (cfg.test)
    "queues_fill": begin
      fill_requests_round();
      fill_responses_round();
      fill_data_round();
    end
    "queues_back_to_back": begin
      rate_rounds();
      lookup_burst_rounds();
      write_burst_round();
    end
    "queues_refusals": refusal_order_round();
    "queues_reset": begin
      main_reset_full_round();
      link_reset_full_round();
    end
    "queues_rand": queue_rand();
    default: ;
  endcase
  wait_idle();
  wait_rx_credits(cfg.test);
  drain_log();
  check_counters();
endtask

// LINES
// Consecutive lines fall in consecutive sets, so a block of SF_SETS lines never evicts.
function automatic longint queue_line();
  int set = queue_next_line % int'(SF_SETS);
  int index = 400 + queue_next_line / int'(SF_SETS);
  queue_next_line++;
  return known_line(set, index);
endfunction

function automatic longint queue_random_line();
  return known_line(int'($urandom_range(SF_SETS - 1)), 100000 + queue_next_line++);
endfunction

// Lines one agent may hold at once without an eviction.
function automatic int sf_room(int agents_sharing);
  return int'(SF_SETS * SF_WAYS) / agents_sharing;
endfunction

function automatic int smallest(int first, int second);
  return first < second ? first : second;
endfunction

// ROUND HELPERS
task automatic queue_round(string name);
  queue_name = name;
  wait_idle();
  wait_rx_credits(name);
  wait_cycles(20);  // trackers freed by the last round count as free
  mkc_hn_tb_note($sformatf("%s: round starts", name));
endtask

task automatic wait_io_sent(mkc_hn_tb_io_txn txn);
  for (int waited = 0; txn.request_cycle < 0 && !test_done; waited++) begin
    if (waited == WAIT_LIMIT) begin
      mkc_hn_tb_error($sformatf("%s: %s was never sent", queue_name, txn.describe()));
      break;
    end
    @(posedge clk);
  end
endtask

task automatic wait_io_granted(mkc_hn_tb_io_txn txn);
  for (int waited = 0; !txn.granted && !test_done; waited++) begin
    if (waited == WAIT_LIMIT) begin
      mkc_hn_tb_error($sformatf("%s: %s got no grant", queue_name, txn.describe()));
      break;
    end
    @(posedge clk);
  end
endtask

task automatic wait_chi_granted(int port, mkc_hn_tb_chi_txn txn);
  for (int waited = 0; !txn.granted && !test_done; waited++) begin
    if (waited == WAIT_LIMIT) begin
      mkc_hn_tb_error($sformatf("%s: %s got no grant", queue_name, txn.describe(port)));
      break;
    end
    @(posedge clk);
  end
endtask

task automatic wait_refused(int port, mkc_hn_tb_chi_txn chi, mkc_hn_tb_io_txn io);
  for (int waited = 0; !test_done; waited++) begin
    if (chi != null ? chi.retries > 0 : io.retries > 0) break;
    if (waited == 200) begin
      mkc_hn_tb_error($sformatf("%s: %s was not refused", queue_name,
                                chi != null ? chi.describe(port) : io.describe()));
      break;
    end
    @(posedge clk);
  end
endtask

// A channel loaded from one sender goes back to back, one message a cycle.
function automatic void expect_back_to_back(string what, longint cycles[$]);
  cycles.sort();
  foreach (cycles[index]) begin
    if (index > 0 && cycles[index] != cycles[index-1] + 1) begin
      mkc_hn_tb_error($sformatf("%s: %s not back to back, message %0d in cycle %0d after %0d",
                                queue_name, what, index, cycles[index], cycles[index-1]));
      return;
    end
  end
endfunction

// Within one lane requests enter the pipeline in arrival order, and while nothing frees a
// tracker, every new request behind a refused one is refused as well.
function automatic void expect_refused_suffix(string what, bit refused[$]);
  foreach (refused[index]) begin
    if (index > 0 && refused[index-1] && !refused[index]) begin
      mkc_hn_tb_error($sformatf(
                      "%s: on %s request %0d was accepted after request %0d was refused",
                      queue_name, what, index, index - 1));
      return;
    end
  end
endfunction

// EVERY CHANNEL FILLED
// Requests: shared trackers are partly taken by reads held at memory, then every agent and
// both bridge lanes send eight requests from the same cycle on, all to lines held at
// memory, so the pipeline takes them one a cycle over seven channels and the pool fills.
task automatic fill_requests_round();
  int               shared = shared_trackers(0);
  int               burst = QUEUE_DEPTH * (int'(NUM_CPU_PORTS) + 1);
  int               prefill = shared - burst / 2;
  int               free_shared;
  int               accepted = 0;
  longint           held[$];
  longint           start;
  longint           sent[$];
  bit               refused[$];
  mkc_hn_tb_chi_txn early[NUM_CPU_PORTS][$];
  mkc_hn_tb_chi_txn txns[NUM_CPU_PORTS][$];
  mkc_hn_tb_io_txn  reads[$];
  mkc_hn_tb_io_txn  writes[$];
  queue_round("requests");
  if (prefill < 0 || sf_room(int'(NUM_CPU_PORTS)) < 2 * QUEUE_DEPTH) prefill = 0;
  free_shared = shared - prefill;

  // PREFILL
  for (int index = 0; index < prefill; index++) begin
    int port = index % int'(NUM_CPU_PORTS);
    held.push_back(queue_line());
    memory.hold_line(held[$]);
    early[port].push_back(agents[port].request(held[$], CHI_READ_SHARED));
  end
  foreach (early[port]) foreach (early[port][index]) wait_sent(port, early[port][index]);
  wait_cycles(30);
  foreach (early[port]) begin
    foreach (early[port][index]) begin
      expect_true(early[port][index].retries == 0, $sformatf(
                  "%s: %s refused while shared trackers were free", queue_name,
                  early[port][index].describe(port)));
    end
  end

  // BURST
  @(posedge clk);
  start = edge_count + 4;
  foreach (agents[port]) begin
    for (int index = 0; index < QUEUE_DEPTH; index++) begin
      held.push_back(queue_line());
      memory.hold_line(held[$]);
      txns[port].push_back(agents[port].request(held[$], CHI_READ_SHARED, start));
    end
  end
  for (int index = 0; index < QUEUE_DEPTH; index++) begin
    held.push_back(queue_line());
    memory.hold_line(held[$]);
    reads.push_back(bridge.read_line(held[$], FAB_RD_SNAPSHOT));
    reads[$].at_cycle = start;
    writes.push_back(bridge.write_line(queue_line(), FAB_WR_FULL, mkc_hn_random_line(), '1,
                                       index % 4, 1));
    writes[$].at_cycle     = start;
    writes[$].force_commit = 1;
  end
  foreach (txns[port]) foreach (txns[port][index]) wait_sent(port, txns[port][index]);
  foreach (reads[index]) wait_io_sent(reads[index]);
  foreach (writes[index]) wait_io_sent(writes[index]);
  foreach (txns[port]) begin
    sent.delete();
    foreach (txns[port][index]) sent.push_back(txns[port][index].request_cycle);
    expect_back_to_back($sformatf("cpu_rxreq[%0d]", port), sent);
  end
  sent.delete();
  foreach (reads[index]) sent.push_back(reads[index].request_cycle);
  expect_back_to_back("io_rxreq_rd", sent);
  sent.delete();
  foreach (writes[index]) sent.push_back(writes[index].request_cycle);
  expect_back_to_back("io_rxreq_wr", sent);

  // Nothing frees while memory is held, so the free shared trackers take exactly as many
  // new requests, and the rest are refused.
  wait_cycles(100);
  foreach (txns[port]) begin
    refused.delete();
    foreach (txns[port][index]) begin
      refused.push_back(txns[port][index].retries > 0);
      if (txns[port][index].retries == 0) accepted++;
    end
    expect_refused_suffix($sformatf("cpu_rxreq[%0d]", port), refused);
  end
  refused.delete();
  foreach (reads[index]) begin
    refused.push_back(reads[index].retries > 0);
    if (reads[index].retries == 0) accepted++;
  end
  expect_refused_suffix("io_rxreq_rd", refused);
  expect_true(accepted == smallest(burst, free_shared), $sformatf(
              "%s: %0d of %0d new home-pool requests accepted with %0d shared trackers free",
              queue_name, accepted, burst, free_shared));
  foreach (writes[index]) begin
    expect_true(writes[index].retries == 0, $sformatf(
                "%s: %s refused with write trackers free", queue_name, writes[index].describe()));
  end
  mkc_hn_tb_note($sformatf("%s: %0d of %0d accepted, %0d shared trackers were free", queue_name,
                           accepted, burst, free_shared));

  // RELEASE
  foreach (held[index]) memory.release_line(held[index]);
  foreach (early[port]) wait_all_chi(port, early[port]);
  foreach (txns[port]) wait_all_chi(port, txns[port]);
  wait_all_io(reads);
  wait_all_io(writes);
  wait_rx_credits(queue_name);
  give_up_lines();
endtask

// Responses: every agent withholds the acknowledges of its answered reads and the bridge
// those of eight completed writes, half of them aborts. All are let go in one cycle, so every
// response channel carries them back to back. The written lines are read back afterwards.
task automatic fill_responses_round();
  int               count = smallest(smallest(QUEUE_DEPTH, shared_trackers(0) / int'(NUM_CPU_PORTS)),
                                     sf_room(int'(NUM_CPU_PORTS)));
  int               writes_count = smallest(QUEUE_DEPTH, int'(IO_WRITE_TRACKERS));
  longint           sent[$];
  mkc_hn_tb_chi_txn txns[NUM_CPU_PORTS][$];
  mkc_hn_tb_io_txn  writes[$];
  mkc_hn_tb_io_txn  checks[$];
  queue_round("responses");
  foreach (agents[port]) agents[port].acks_held = 1;
  bridge.acks_held = 1;
  foreach (agents[port]) begin
    for (int index = 0; index < count; index++) begin
      txns[port].push_back(agents[port].request(queue_line(), CHI_READ_SHARED));
    end
  end
  for (int index = 0; index < writes_count; index++) begin
    writes.push_back(bridge.write_line(queue_line(), index % 3 == 0 ? FAB_WR_PARTIAL : FAB_WR_FULL,
                                       mkc_hn_random_line(),
                                       index % 3 == 0 ? mkc_hn_random_mask() : '1, index % 2, 1));
    writes[$].force_commit = index % 2;
  end
  foreach (txns[port]) foreach (txns[port][index]) wait_answered(port, txns[port][index]);
  foreach (writes[index]) wait_io_completed(writes[index]);
  wait_cycles(30);

  // RELEASE
  foreach (agents[port]) agents[port].acks_held = 0;
  bridge.acks_held = 0;
  foreach (txns[port]) wait_all_chi(port, txns[port]);
  wait_all_io(writes);
  foreach (txns[port]) begin
    sent.delete();
    foreach (txns[port][index]) sent.push_back(txns[port][index].ack_cycle);
    expect_back_to_back($sformatf("cpu_rxrsp[%0d]", port), sent);
  end
  sent.delete();
  foreach (writes[index]) sent.push_back(writes[index].ack_cycle);
  expect_back_to_back("io_rxrsp", sent);
  foreach (writes[index]) checks.push_back(bridge.read_line(writes[index].line, FAB_RD_SNAPSHOT));
  wait_all_io(checks);
  wait_rx_credits(queue_name);
  give_up_lines();
endtask

// Data: every agent holds the data of granted WriteBacks and the bridge that of granted
// writes, eight flits each, while memory holds reads. All go in one cycle, so the data
// channels meet each other and the R beats at the data buffer.
task automatic fill_data_round();
  int               rows = cfg.rows_per_line;
  int               count = smallest(smallest(QUEUE_DEPTH / rows,
                                              shared_trackers(0) / int'(NUM_CPU_PORTS)),
                                     sf_room(int'(NUM_CPU_PORTS)));
  int               reads_count = smallest(4, shared_trackers(0) - count * int'(NUM_CPU_PORTS));
  int               ar_before;
  longint           dirty[NUM_CPU_PORTS][$];
  longint           held[$];
  mkc_hn_tb_chi_txn txns[NUM_CPU_PORTS][$];
  mkc_hn_tb_chi_txn write_backs[NUM_CPU_PORTS][$];
  mkc_hn_tb_io_txn  reads[$];
  mkc_hn_tb_io_txn  writes[$];
  queue_round("data");
  foreach (agents[port]) begin
    for (int index = 0; index < count; index++) begin
      dirty[port].push_back(queue_line());
      txns[port].push_back(agents[port].request(dirty[port][index], CHI_READ_UNIQUE));
    end
  end
  foreach (agents[port]) begin
    wait_all_chi(port, txns[port]);
    foreach (dirty[port][index]) agents[port].store(cycle, dirty[port][index]);
  end

  // reads held at memory, then the grants with their data held
  ar_before = memory.ar_count;
  for (int index = 0; index < reads_count; index++) begin
    held.push_back(queue_line());
    memory.hold_line(held[$]);
    reads.push_back(bridge.read_line(held[$], FAB_RD_NOSNOOP));
  end
  foreach (agents[port]) agents[port].data_held = 1;
  bridge.data_held = 1;
  foreach (agents[port]) begin
    foreach (dirty[port][index]) begin
      write_backs[port].push_back(agents[port].request(dirty[port][index], CHI_WRITE_BACK));
    end
  end
  for (int index = 0; index < QUEUE_DEPTH / rows; index++) begin
    writes.push_back(bridge.write_line(queue_line(), FAB_WR_FULL, mkc_hn_random_line(), '1,
                                       index % 2, 1));
    writes[$].force_commit = 1;
  end
  foreach (write_backs[port]) begin
    foreach (write_backs[port][index]) wait_chi_granted(port, write_backs[port][index]);
  end
  foreach (writes[index]) wait_io_granted(writes[index]);
  for (int waited = 0; memory.ar_count - ar_before < reads_count && !test_done; waited++) begin
    if (waited == WAIT_LIMIT) begin
      mkc_hn_tb_error($sformatf("%s: memory reads missing", queue_name));
      break;
    end
    @(posedge clk);
  end
  wait_cycles(20);

  // RELEASE
  foreach (agents[port]) agents[port].data_held = 0;
  bridge.data_held = 0;
  foreach (held[index]) memory.release_line(held[index]);
  foreach (write_backs[port]) wait_all_chi(port, write_backs[port]);
  wait_all_io(writes);
  wait_all_io(reads);
  wait_rx_credits(queue_name);
  give_up_lines();
endtask

// BACK TO BACK
// Each request channel alone sends requests on distinct lines in random sets. The pipeline
// takes one request a cycle, so the channel's credits come back at one a cycle. The rate is
// measured between the 17th and the last eight credits. Builds whose pools or filter cannot
// hold the traffic without refusals or evictions skip this, because the bound assumes both.
task automatic rate_rounds();
  if (HOME_TRACKERS < 32 || IO_WRITE_TRACKERS < 32 || SF_SETS * SF_WAYS < 1024) begin
    mkc_hn_tb_note("credit rate rounds skipped, the pools or the filter are too small");
    return;
  end
  foreach (agents[port]) rate_round(3 * port, port);
  rate_round(QUEUE_IO_CHANNEL, IO_PORT);
  rate_round(QUEUE_IO_CHANNEL + 1, IO_PORT);
endtask

task automatic rate_round(int channel, int port);
  mkc_hn_tb_chi_txn txns[$];
  mkc_hn_tb_io_txn  io_txns[$];
  longint           credits[$];
  longint           span;
  int               first = 16;
  int               last = QUEUE_RATE_REQUESTS - 9;
  string            name = port == IO_PORT ? (channel == QUEUE_IO_CHANNEL ? "io_rxreq_rd" :
                                              "io_rxreq_wr") : $sformatf("cpu_rxreq[%0d]", port);
  queue_round($sformatf("credit rate on %s", name));
  queue_credit_cycles.delete(channel);
  for (int index = 0; index < QUEUE_RATE_REQUESTS; index++) begin
    if (port != IO_PORT) begin
      txns.push_back(agents[port].request(queue_random_line(), CHI_READ_SHARED));
    end else if (channel == QUEUE_IO_CHANNEL) begin
      io_txns.push_back(bridge.read_line(queue_random_line(), FAB_RD_NOSNOOP));
    end else begin
      io_txns.push_back(bridge.write_line(queue_random_line(), FAB_WR_NOSNOOP, mkc_hn_random_line(),
                                          '1, 0, 1));
      io_txns[$].force_commit = 1;
    end
  end
  wait_all_chi(port == IO_PORT ? 0 : port, txns);
  wait_all_io(io_txns);
  wait_cycles(20);
  credits = queue_credit_cycles[channel];
  if (credits.size() != QUEUE_RATE_REQUESTS) begin
    mkc_hn_tb_error($sformatf("%s: %0d credits returned for %0d requests", queue_name,
                              credits.size(), QUEUE_RATE_REQUESTS));
    return;
  end
  span = credits[last] - credits[first];
  $display("RESULT %s_credits_per_cycle=%0.3f", name, real'(last - first) / real'(span));
  expect_true(span <= (last - first) + (last - first) / 20 + 2, $sformatf(
              "%s: %0d credits in %0d cycles, not one a cycle", queue_name, last - first, span));
  if (port != IO_PORT) give_up_lines();
endtask

// Eight requests back to back on one request channel in an otherwise idle home, each on a
// line nothing holds: each one's memory read (or a WriteBack's data-buffer grant) comes within
// the lookup bound of its own request.
task automatic lookup_burst_rounds();
  int count = smallest(smallest(QUEUE_DEPTH, shared_trackers(0)), sf_room(1));
  foreach (agents[port]) begin
    longint           lines[$];
    longint           sent[$];
    mkc_hn_tb_chi_txn txns[$];
    queue_round($sformatf("ReadUnique and WriteBack bursts on cpu_rxreq[%0d]", port));
    for (int index = 0; index < count; index++) begin
      lines.push_back(queue_line());
      txns.push_back(agents[port].request(lines[index], CHI_READ_UNIQUE, edge_count + 4));
    end
    wait_all_chi(port, txns);
    foreach (txns[index]) begin
      sent.push_back(txns[index].request_cycle);
      expect_lookup_bound(txns[index].describe(port), txns[index].request_cycle,
                          queue_ar_cycle.exists(lines[index]) ? queue_ar_cycle[lines[index]] : -1);
      agents[port].store(cycle, lines[index]);
    end
    expect_back_to_back($sformatf("cpu_rxreq[%0d]", port), sent);

    // WriteBacks, whose grants and data then run back to back
    txns.delete();
    sent.delete();
    @(posedge clk);
    foreach (lines[index]) begin
      txns.push_back(agents[port].request(lines[index], CHI_WRITE_BACK, edge_count + 4));
    end
    wait_all_chi(port, txns);
    foreach (txns[index]) begin
      sent.push_back(txns[index].request_cycle);
      expect_lookup_bound(txns[index].describe(port), txns[index].request_cycle,
                          queue_dbgrant_cycle[port].exists(txns[index].tag) ?
                          queue_dbgrant_cycle[port][txns[index].tag] : -1);
    end
    expect_back_to_back($sformatf("cpu_rxreq[%0d]", port), sent);
  end
  begin
    longint          sent[$];
    mkc_hn_tb_io_txn reads[$];
    queue_round("read burst on io_rxreq_rd");
    for (int index = 0; index < smallest(QUEUE_DEPTH, shared_trackers(0)); index++) begin
      reads.push_back(bridge.read_line(queue_line(), FAB_RD_NOSNOOP));
      reads[$].at_cycle = edge_count + 4;
    end
    wait_all_io(reads);
    foreach (reads[index]) begin
      sent.push_back(reads[index].request_cycle);
      expect_lookup_bound(reads[index].describe(), reads[index].request_cycle,
                          queue_ar_cycle.exists(reads[index].line) ?
                          queue_ar_cycle[reads[index].line] : -1);
    end
    expect_back_to_back("io_rxreq_rd", sent);
  end
endtask

function automatic void expect_lookup_bound(string what, longint request, longint answer);
  if (answer < 0) begin
    mkc_hn_tb_error($sformatf("%s: %s, no first message seen", queue_name, what));
  end else if (answer - request > QUEUE_LOOKUP_BOUND || answer < request) begin
    mkc_hn_tb_error($sformatf("%s: %s in cycle %0d, first message in cycle %0d, bound %0d",
                              queue_name, what, request, answer, QUEUE_LOOKUP_BOUND));
  end
endfunction

// Eight bridge writes back to back on lines nothing holds: each grant within 6 cycles of its
// request. Their data then goes back to back, and each completion comes within 4 cycles of
// its write's last flit. The acknowledges, half of them aborts, go back to back last.
task automatic write_burst_round();
  int              count = smallest(QUEUE_DEPTH, int'(IO_WRITE_TRACKERS));
  longint          sent[$];
  mkc_hn_tb_io_txn writes[$];
  mkc_hn_tb_io_txn checks[$];
  queue_round("write burst on io_rxreq_wr and io_rxdat");
  bridge.data_held = 1;
  bridge.acks_held = 1;
  for (int index = 0; index < count; index++) begin
    writes.push_back(bridge.write_line(queue_line(), index % 2 ? FAB_WR_NOSNOOP : FAB_WR_FULL,
                                       mkc_hn_random_line(), '1, index, 1));
    writes[$].at_cycle     = edge_count + 4;
    writes[$].force_commit = (index % 4 != 3);
  end
  foreach (writes[index]) wait_io_granted(writes[index]);
  foreach (writes[index]) begin
    sent.push_back(writes[index].request_cycle);
    expect_true(writes[index].grant_cycle - writes[index].request_cycle <= QUEUE_GRANT_BOUND,
                $sformatf("%s: %s in cycle %0d, data-buffer grant in cycle %0d, bound %0d",
                          queue_name, writes[index].describe(), writes[index].request_cycle,
                          writes[index].grant_cycle, QUEUE_GRANT_BOUND));
  end
  expect_back_to_back("io_rxreq_wr", sent);
  wait_cycles(30);

  bridge.data_held = 0;
  foreach (writes[index]) wait_io_completed(writes[index]);
  sent.delete();
  foreach (writes[index]) begin
    mkc_hn_tb_io_txn txn = writes[index];
    sent.push_back(txn.data_done_cycle);
    expect_true(txn.completion_cycle - txn.data_done_cycle <= QUEUE_COMPLETION_BOUND, $sformatf(
                "%s: %s last data flit in cycle %0d, completion in cycle %0d, bound %0d",
                queue_name, txn.describe(), txn.data_done_cycle, txn.completion_cycle,
                QUEUE_COMPLETION_BOUND));
  end
  if (cfg.rows_per_line == 1) expect_back_to_back("io_rxdat", sent);
  wait_cycles(10);

  bridge.acks_held = 0;
  wait_all_io(writes);
  sent.delete();
  foreach (writes[index]) sent.push_back(writes[index].ack_cycle);
  expect_back_to_back("io_rxrsp", sent);
  foreach (writes[index]) checks.push_back(bridge.read_line(writes[index].line, FAB_RD_SNAPSHOT));
  wait_all_io(checks);
endtask

// REFUSALS AND CREDIT GRANTS
// Trackers are held by reads whose lines memory holds, so a tracker frees only when the test
// releases its line (or an agent's acknowledge). The refusals are made in an order the ports
// show: waves sent in one cycle from every port, whose mutual order is left to the home, and
// bursts of one port sent only after every earlier refusal was at its port. Each release
// must then give exactly the grant the rules of the pools predict.
typedef enum int {
  HOLD_SHARED,
  HOLD_RESERVE,
  HOLD_WRITE
} queue_hold_e;

// Trackers the test can free, one entry each.
queue_hold_e      hold_kind[$];
int               hold_port[$];
mkc_hn_tb_chi_txn hold_chi[$];
mkc_hn_tb_io_txn  hold_io[$];
longint           hold_line[$];

// Refusals in refusal order. A wave shares one order number, a burst takes one per request.
int               refusal_port[$];
int               refusal_order[$];
bit               refusal_write[$];
bit               refusal_reserved[$];   // a tracker is kept for it
bit               refusal_granted[$];
queue_hold_e      refusal_kind[$];       // the tracker kept for it
longint           refusal_end[$];        // end point that freed that tracker, -1 none
mkc_hn_tb_chi_txn refusal_chi[$];
mkc_hn_tb_io_txn  refusal_io[$];
int               refusal_next_order;
int               expected_grants[IO_PORT+1];

function automatic void add_holder(queue_hold_e kind, int port, mkc_hn_tb_chi_txn chi,
                                   mkc_hn_tb_io_txn io, longint line);
  hold_kind.push_back(kind);
  hold_port.push_back(port);
  hold_chi.push_back(chi);
  hold_io.push_back(io);
  hold_line.push_back(line);
endfunction

function automatic void add_refusal(int port, int order, mkc_hn_tb_chi_txn chi,
                                    mkc_hn_tb_io_txn io);
  refusal_port.push_back(port);
  refusal_order.push_back(order);
  refusal_write.push_back(io != null && io.is_write);
  refusal_reserved.push_back(0);
  refusal_granted.push_back(0);
  refusal_kind.push_back(HOLD_SHARED);
  refusal_end.push_back(-1);
  refusal_chi.push_back(chi);
  refusal_io.push_back(io);
endfunction

// Grants of a port go out in its refusal order, so a port is owed as many grants as the
// longest run of its refusals, from the oldest, that all have a tracker.
function automatic void update_expected_grants();
  foreach (expected_grants[port]) expected_grants[port] = 0;
  for (int port = 0; port <= IO_PORT; port++) begin
    foreach (refusal_port[index]) begin
      if (refusal_port[index] != port) continue;
      if (!refusal_reserved[index]) break;
      expected_grants[port]++;
    end
  end
endfunction

// Oldest waiting refusal of a pool, of one port or (port -1) of any. A wave leaves several
// candidates, which are returned together.
function automatic void oldest_waiting(bit write_pool, int port, output int candidates[$]);
  int order = -1;
  candidates.delete();
  foreach (refusal_port[index]) begin
    if (refusal_reserved[index] || refusal_write[index] != write_pool) continue;
    if (port >= 0 && refusal_port[index] != port) continue;
    if (order >= 0 && refusal_order[index] != order) break;
    order = refusal_order[index];
    candidates.push_back(index);
  end
endfunction

function automatic int refusals_waiting();
  int count = 0;
  foreach (refusal_reserved[index]) if (!refusal_reserved[index]) count++;
  return count;
endfunction

// Trackers freed by the given end points, one each, of one kind, go to the refusals the rules
// of the pools name. Once the grants have settled every port must have exactly the grants
// owed to it, each within 6 cycles of the end point that freed its tracker. Between members of
// one wave the refusal order is the home's, so the port that got the grant tells them apart.
// The 6 cycles are given for an idle home, so when several trackers free in consecutive
// cycles, each earlier grant of the batch to the same port allows one more cycle.
task automatic settle_grants(string step, queue_hold_e kind, int port, longint end_points[$]);
  int candidates[$];
  int batch_grants[IO_PORT+1];
  foreach (batch_grants[index]) batch_grants[index] = 0;
  wait_cycles(QUEUE_SETTLE);
  foreach (end_points[position]) begin
    int chosen;
    case (kind)
      HOLD_SHARED:  oldest_waiting(0, -1, candidates);
      HOLD_RESERVE: oldest_waiting(0, port, candidates);
      default:      oldest_waiting(1, -1, candidates);
    endcase
    if (candidates.size() == 0) continue;
    chosen = candidates[0];
    if (candidates.size() > 1) begin
      chosen = -1;
      update_expected_grants();
      foreach (candidates[choice]) begin
        int index = candidates[choice];
        if (chosen < 0 && queue_grants[refusal_port[index]] > expected_grants[refusal_port[index]])
          chosen = index;
      end
      if (chosen < 0) begin
        mkc_hn_tb_error($sformatf("%s: %s: no port of the oldest wave got the freed tracker",
                                  queue_name, step));
        chosen = candidates[0];
      end
    end
    refusal_reserved[chosen] = 1;
    refusal_kind[chosen]     = kind;
    refusal_end[chosen]      = end_points[smallest(position + candidates.size() - 1,
                                                   end_points.size() - 1)];
    if (cfg.verbose > 0) begin
      mkc_hn_tb_note($sformatf("%s: %s: tracker freed at %0d kept for refusal %0d of port %0d (order %0d, %0d candidates)",
                               queue_name, step, end_points[position], chosen,
                               refusal_port[chosen], refusal_order[chosen], candidates.size()));
    end
  end
  if (cfg.verbose > 0) begin
    for (int grant_port = 0; grant_port <= IO_PORT; grant_port++) begin
      foreach (queue_grant_cycles[grant_port][rank]) begin
        mkc_hn_tb_note($sformatf("%s: credit grant %0d of port %0d in cycle %0d", queue_name,
                                 rank, grant_port, queue_grant_cycles[grant_port][rank]));
      end
    end
  end

  update_expected_grants();
  for (int grant_port = 0; grant_port <= IO_PORT; grant_port++) begin
    if (grant_port >= NUM_CPU_PORTS && grant_port != IO_PORT) continue;
    if (queue_grants[grant_port] != expected_grants[grant_port]) begin
      mkc_hn_tb_error($sformatf("%s: %s: port %0d has had %0d credit grants, expected %0d",
                                queue_name, step, grant_port, queue_grants[grant_port],
                                expected_grants[grant_port]));
      while (queue_grants[grant_port] > expected_grants[grant_port]) begin
        void'(queue_grant_cycles[grant_port].pop_back());
        queue_grants[grant_port]--;
      end
    end
  end

  // new grants, and the resends that now hold their trackers
  foreach (refusal_port[index]) begin
    int grant_port = refusal_port[index];
    int rank = 0;
    if (refusal_granted[index] || !refusal_reserved[index]) continue;
    foreach (refusal_port[earlier]) begin
      if (earlier < index && refusal_port[earlier] == grant_port) rank++;
    end
    if (rank >= queue_grant_cycles[grant_port].size()) continue;
    refusal_granted[index] = 1;
    if (refusal_end[index] >= 0 && queue_grant_cycles[grant_port][rank] - refusal_end[index] >
        QUEUE_GRANT_BOUND + batch_grants[grant_port]) begin
      mkc_hn_tb_error($sformatf(
                      "%s: %s: end point in cycle %0d, credit grant to port %0d in cycle %0d, bound %0d",
                      queue_name, step, refusal_end[index], grant_port,
                      queue_grant_cycles[grant_port][rank],
                      QUEUE_GRANT_BOUND + batch_grants[grant_port]));
    end
    batch_grants[grant_port]++;
    if (!refusal_write[index]) begin
      add_holder(refusal_kind[index], grant_port, refusal_chi[index], refusal_io[index],
                 refusal_chi[index] != null ? refusal_chi[index].line : refusal_io[index].line);
    end
  end
endtask

// One request on a held line from a port, CPU or the I/O read lane.
function automatic void held_request(int port, longint at, ref longint held[$],
                                     output mkc_hn_tb_chi_txn chi, output mkc_hn_tb_io_txn io);
  held.push_back(queue_line());
  memory.hold_line(held[$]);
  chi = null;
  io  = null;
  if (port == IO_PORT) begin
    io = bridge.read_line(held[$], FAB_RD_SNAPSHOT);
    io.at_cycle = at;
  end else begin
    chi = agents[port].request(held[$], CHI_READ_SHARED, at);
  end
endfunction

function automatic longint retry_cycle(int port, mkc_hn_tb_chi_txn chi, mkc_hn_tb_io_txn io);
  int tag = chi != null ? chi.tag : io.tag;
  return queue_retry_cycle[port].exists(tag) ? queue_retry_cycle[port][tag] : -1;
endfunction

function automatic longint sent_cycle(mkc_hn_tb_chi_txn chi, mkc_hn_tb_io_txn io);
  return chi != null ? chi.request_cycle : io.request_cycle;
endfunction

// Requests at several ports in one cycle enter the pipeline one a cycle, so the bound grows by
// one for each other request of the wave.
function automatic void expect_retry_bound(int port, mkc_hn_tb_chi_txn chi, mkc_hn_tb_io_txn io,
                                           int wave = 1);
  longint sent = sent_cycle(chi, io);
  longint retry = retry_cycle(port, chi, io);
  if (retry < 0 || retry - sent > QUEUE_GRANT_BOUND + wave - 1) begin
    mkc_hn_tb_error($sformatf("%s: request of port %0d in cycle %0d, retry in cycle %0d, bound %0d",
                              queue_name, port, sent, retry, QUEUE_GRANT_BOUND + wave - 1));
  end
endfunction

// A refusal whose port's reserve is free gets one grant, within 6 cycles of its retry.
function automatic void expect_reserve_grant(int port, mkc_hn_tb_chi_txn chi, mkc_hn_tb_io_txn io,
                                             int wave = 1);
  longint retry = retry_cycle(port, chi, io);
  expect_retry_bound(port, chi, io, wave);
  if (queue_grants[port] != 1) begin
    mkc_hn_tb_error($sformatf("%s: port %0d's refusal with its reserve free got %0d grants",
                              queue_name, port, queue_grants[port]));
  end else if (queue_grant_cycles[port][0] - retry > QUEUE_GRANT_BOUND) begin
    mkc_hn_tb_error($sformatf("%s: port %0d's retry in cycle %0d, credit grant in cycle %0d, bound %0d",
                              queue_name, port, retry, queue_grant_cycles[port][0],
                              QUEUE_GRANT_BOUND));
  end
  add_refusal(port, refusal_next_order, chi, io);
  refusal_reserved[$] = 1;
  refusal_granted[$]  = 1;
  refusal_kind[$]     = HOLD_RESERVE;
  add_holder(HOLD_RESERVE, port, chi, io, chi != null ? chi.line : io.line);
endfunction

// Lets the line of a held tracker go and waits for the transaction's end point: the
// acknowledge of an agent's read, the last data flit of a bridge read, or the B of a bridge
// write, which the bridge cannot see, so it has no cycle here.
task automatic release_holder(int position, output longint end_point);
  mkc_hn_tb_chi_txn chi = hold_chi[position];
  mkc_hn_tb_io_txn  io = hold_io[position];
  bit               ended = 0;
  memory.release_line(hold_line[position]);
  end_point = -1;
  for (int waited = 0; !ended && !test_done; waited++) begin
    if (chi != null && chi.ack_cycle >= 0) begin
      end_point = chi.ack_cycle;
      ended     = 1;
    end
    if (io != null && !io.is_write && io.done_cycle >= 0) begin
      end_point = io.done_cycle;
      ended     = 1;
    end
    if (io != null && io.is_write && !memory_has_write(io.line)) ended = 1;
    if (waited == WAIT_LIMIT) begin
      mkc_hn_tb_error($sformatf("%s: the holder of line 0x%0h did not end", queue_name,
                                hold_line[position]));
      break;
    end
    if (!ended) @(posedge clk);
  end
  hold_kind.delete(position);
  hold_port.delete(position);
  hold_chi.delete(position);
  hold_io.delete(position);
  hold_line.delete(position);
endtask

task automatic refusal_order_round();
  int               shared = shared_trackers(0);
  int               acks = smallest(smallest(QUEUE_DEPTH, shared), sf_room(1));
  int               ports[$];
  longint           held[$];
  longint           at;
  longint           end_point;
  longint           ack_cycles[$];
  longint           none[$];
  mkc_hn_tb_chi_txn chi;
  mkc_hn_tb_io_txn  io;
  mkc_hn_tb_chi_txn acked[$];
  mkc_hn_tb_io_txn  fillers[$];
  mkc_hn_tb_io_txn  write_fill[$];
  mkc_hn_tb_io_txn  blocked_write;
  queue_round("refusals");
  foreach (agents[port]) ports.push_back(port);
  ports.push_back(IO_PORT);

  // SHARED TRACKERS TAKEN
  // Agent 0 holds the acknowledges of its reads, and bridge reads of held lines take the rest.
  agents[0].acks_held = 1;
  for (int index = 0; index < acks; index++) begin
    acked.push_back(agents[0].request(queue_line(), CHI_READ_SHARED));
  end
  foreach (acked[index]) wait_answered(0, acked[index]);
  for (int index = acks; index < shared; index++) begin
    held_request(IO_PORT, -1, held, chi, io);
    fillers.push_back(io);
    add_holder(HOLD_SHARED, IO_PORT, queue_no_chi, io, io.line);
  end
  foreach (fillers[index]) wait_io_sent(fillers[index]);
  wait_cycles(30);
  foreach (fillers[index]) begin
    expect_true(fillers[index].retries == 0, $sformatf(
                "%s: %s refused while shared trackers were free", queue_name,
                fillers[index].describe()));
  end

  // RESERVES TAKEN
  // The bridge first, then every agent in one cycle: each refusal gets its port's reserve at
  // once, so its grant comes within 6 cycles of its retry.
  held_request(IO_PORT, -1, held, chi, io);
  wait_refused(IO_PORT, queue_no_chi, io);
  wait_cycles(QUEUE_SETTLE);
  expect_reserve_grant(IO_PORT, queue_no_chi, io);
  refusal_next_order++;
  begin
    mkc_hn_tb_chi_txn wave[NUM_CPU_PORTS];
    @(posedge clk);
    at = edge_count + 3;
    foreach (agents[port]) begin
      held_request(port, at, held, chi, io);
      wave[port] = chi;
    end
    foreach (agents[port]) wait_refused(port, wave[port], queue_no_io);
    wait_cycles(QUEUE_SETTLE);
    foreach (agents[port]) begin
      expect_true(wave[port].request_cycle == at, $sformatf(
                  "%s: agent %0d sent its wave request in cycle %0d, planned for %0d", queue_name,
                  port, wave[port].request_cycle, at));
      expect_reserve_grant(port, wave[port], queue_no_io, NUM_CPU_PORTS);
    end
    refusal_next_order++;
  end

  // WAITING REFUSALS
  // A wave from every port in one cycle, then a burst from each port in a random order, each
  // burst sent once every earlier refusal has had its retry. No grant may follow any of them.
  begin
    mkc_hn_tb_chi_txn chis[IO_PORT+1];
    mkc_hn_tb_io_txn  ios[IO_PORT+1];
    @(posedge clk);
    at = edge_count + 3;
    foreach (ports[position]) begin
      held_request(ports[position], at, held, chis[ports[position]], ios[ports[position]]);
    end
    foreach (ports[position]) begin
      int port = ports[position];
      wait_refused(port, chis[port], ios[port]);
      expect_true(sent_cycle(chis[port], ios[port]) == at, $sformatf(
                  "%s: port %0d sent its wave request in cycle %0d, planned for %0d", queue_name,
                  port, sent_cycle(chis[port], ios[port]), at));
      add_refusal(port, refusal_next_order, chis[port], ios[port]);
    end
    refusal_next_order++;
  end
  ports.shuffle();
  foreach (ports[position]) begin
    int               port = ports[position];
    int               length = (position == 0) ? QUEUE_DEPTH : mkc_hn_range(1, 4);
    mkc_hn_tb_chi_txn chis[$];
    mkc_hn_tb_io_txn  ios[$];
    longint           sent[$];
    @(posedge clk);
    at = edge_count + 3;
    for (int index = 0; index < length; index++) begin
      held_request(port, at, held, chi, io);
      chis.push_back(chi);
      ios.push_back(io);
    end
    for (int index = 0; index < length; index++) begin
      wait_refused(port, chis[index], ios[index]);
      sent.push_back(sent_cycle(chis[index], ios[index]));
    end
    wait_cycles(4);
    expect_back_to_back($sformatf("requests of port %0d", port), sent);
    for (int index = 0; index < length; index++) begin
      expect_retry_bound(port, chis[index], ios[index]);
      add_refusal(port, refusal_next_order++, chis[index], ios[index]);
    end
  end
  settle_grants("refusals waiting", HOLD_SHARED, -1, none);

  // WRITE POOL FULL
  // Every write tracker held by a committed write whose B memory holds, then one more write
  // is refused. It waits for its grant behind the I/O port's refused reads even once a write
  // tracker is kept for it.
  for (int index = 0; index < IO_WRITE_TRACKERS; index++) begin
    held.push_back(queue_line());
    memory.hold_line(held[$]);
    write_fill.push_back(bridge.write_line(held[$], FAB_WR_FULL, mkc_hn_random_line(), '1, 0, 1));
    write_fill[$].force_commit = 1;
  end
  foreach (write_fill[index]) begin
    wait_io(write_fill[index]);
    add_holder(HOLD_WRITE, IO_PORT, queue_no_chi, write_fill[index], write_fill[index].line);
  end
  wait_cycles(30);
  blocked_write = bridge.write_line(queue_line(), FAB_WR_FULL, mkc_hn_random_line(), '1, 1, 1);
  blocked_write.force_commit = 1;
  wait_refused(IO_PORT, queue_no_chi, blocked_write);
  add_refusal(IO_PORT, refusal_next_order++, queue_no_chi, blocked_write);
  settle_grants("write refused", HOLD_SHARED, -1, none);

  // ACKNOWLEDGES BACK TO BACK
  // Each one ends a transaction on a shared tracker, which goes to the oldest waiting refusal.
  agents[0].acks_held = 0;
  foreach (acked[index]) wait_chi(0, acked[index]);
  foreach (acked[index]) ack_cycles.push_back(acked[index].ack_cycle);
  expect_back_to_back("cpu_rxrsp[0]", ack_cycles);
  ack_cycles.sort();
  settle_grants($sformatf("%0d acknowledges", acks), HOLD_SHARED, -1, ack_cycles);

  // SINGLE RELEASES
  // A freed shared tracker goes to the oldest refusal of any port, a freed reserve to its own
  // port's oldest or back to the reserve, a freed write tracker to the oldest refused write.
  for (int step = 0; refusals_waiting() > 0 && hold_kind.size() > 0 && !test_done; step++) begin
    int          position = pick_holder();
    queue_hold_e kind = hold_kind[position];
    int          port = hold_port[position];
    longint      ends[$];
    if (step == 400) begin
      mkc_hn_tb_error($sformatf("%s: refusals still waiting after 400 releases", queue_name));
      break;
    end
    release_holder(position, end_point);
    ends.push_back(end_point);
    settle_grants($sformatf("release %0d (%s of port %0d)", step, kind.name(), port), kind, port,
                  ends);
  end
  expect_true(refusals_waiting() == 0, $sformatf("%s: %0d refusals never got a tracker",
                                                 queue_name, refusals_waiting()));

  // DRAIN
  foreach (held[index]) memory.release_line(held[index]);
  foreach (refusal_port[index]) begin
    if (refusal_chi[index] != null) wait_chi(refusal_port[index], refusal_chi[index]);
    else wait_io(refusal_io[index]);
  end
  wait_all_io(fillers);
  wait_all_io(write_fill);
  $display("RESULT refusals=%0d io_grants=%0d", refusal_port.size(), queue_grants[IO_PORT]);
endtask

// Shared trackers mostly, so refusals keep moving, with reserves and write trackers among them.
function automatic int pick_holder();
  int wanted = mkc_hn_percent(60) ? 0 : (mkc_hn_percent(60) ? 1 : 2);
  int choices[$];
  foreach (hold_kind[position]) if (int'(hold_kind[position]) == wanted) choices.push_back(position);
  if (choices.size() == 0) return int'($urandom_range(hold_kind.size() - 1));
  return choices[$urandom_range(choices.size() - 1)];
endfunction

// RESETS WITH FULL QUEUES
// Requests, acknowledges and data go onto every channel from one cycle on, and the reset
// begins in the cycle after the eighth message. After it every port sends again as soon as
// it has a credit. Nothing from before the reset may be answered, and no channel may get more
// than its 8 credits.
task automatic load_channels(input bit agent_requests, output longint start,
                             ref longint held[$], ref mkc_hn_tb_chi_txn chis[NUM_CPU_PORTS][$],
                             ref mkc_hn_tb_io_txn ios[$]);
  int rows = cfg.rows_per_line;
  int data_writes = QUEUE_DEPTH / rows;
  int ack_writes = smallest(QUEUE_DEPTH, int'(IO_WRITE_TRACKERS) - data_writes);
  int acks = smallest(smallest(QUEUE_DEPTH / 2, shared_trackers(0) / int'(NUM_CPU_PORTS)),
                      sf_room(int'(NUM_CPU_PORTS)));
  mkc_hn_tb_io_txn waiting[$];
  foreach (agents[port]) agents[port].acks_held = 1;
  bridge.acks_held = 1;
  foreach (agents[port]) begin
    for (int index = 0; index < acks; index++) begin
      chis[port].push_back(agents[port].request(queue_line(), CHI_READ_SHARED));
    end
  end
  for (int index = 0; index < ack_writes; index++) begin
    ios.push_back(bridge.write_line(queue_line(), FAB_WR_FULL, mkc_hn_random_line(), '1,
                                    index % 2, 1));
    ios[$].force_commit = index % 2;
    waiting.push_back(ios[$]);
  end
  foreach (chis[port]) foreach (chis[port][index]) wait_answered(port, chis[port][index]);
  foreach (waiting[index]) wait_io_completed(waiting[index]);
  bridge.data_held = 1;
  for (int index = 0; index < data_writes; index++) begin
    ios.push_back(bridge.write_line(queue_line(), FAB_WR_FULL, mkc_hn_random_line(), '1, 2, 1));
    ios[$].force_commit = 1;
    wait_io_granted(ios[$]);
  end
  wait_cycles(20);

  // every request channel from cycle start on, with the held messages let go at once
  @(posedge clk);
  start = edge_count + 3;
  foreach (agents[port]) begin
    for (int index = 0; index < QUEUE_DEPTH && agent_requests; index++) begin
      held.push_back(queue_line());
      memory.hold_line(held[$]);
      chis[port].push_back(agents[port].request(held[$], CHI_READ_SHARED, start));
    end
  end
  for (int index = 0; index < QUEUE_DEPTH; index++) begin
    held.push_back(queue_line());
    memory.hold_line(held[$]);
    ios.push_back(bridge.read_line(held[$], FAB_RD_SNAPSHOT));
    ios[$].at_cycle = start;
    ios.push_back(bridge.write_line(queue_line(), FAB_WR_FULL, mkc_hn_random_line(), '1, 3, 1));
    ios[$].at_cycle     = start;
    ios[$].force_commit = 1;
  end
  wait_until_cycle(start - 3);
  foreach (agents[port]) agents[port].acks_held = 0;
  bridge.acks_held = 0;
  bridge.data_held = 0;
endtask

// Traffic for the cycles after a reset, sent as soon as the credits allow.
function automatic void queue_after_reset(ref mkc_hn_tb_chi_txn chis[NUM_CPU_PORTS][$],
                                          ref mkc_hn_tb_io_txn ios[$], input longint at);
  foreach (agents[port]) begin
    for (int index = 0; index < QUEUE_DEPTH; index++) begin
      chis[port].push_back(agents[port].request(queue_line(), CHI_READ_SHARED, at));
    end
  end
  for (int index = 0; index < QUEUE_DEPTH; index++) begin
    ios.push_back(bridge.read_line(queue_line(), FAB_RD_SNAPSHOT));
    ios.push_back(bridge.write_line(queue_line(), FAB_WR_FULL, mkc_hn_random_line(), '1, 0, 1));
    ios[$].force_commit = 1;
  end
endfunction

// The first request of a sender after a reset, whichever it is, is at its port in the cycle
// after its first credit.
function automatic void expect_first_request(string what, mkc_hn_tb_credit_in credit,
                                             int channel);
  longint request = queue_request_cycles.exists(channel) && queue_request_cycles[channel].size() > 0 ?
      queue_request_cycles[channel][0] : -1;
  if (credit.first_cycle < 0 || request != credit.first_cycle + 1) begin
    mkc_hn_tb_error($sformatf("%s: %s first credit in cycle %0d, first request in cycle %0d",
                              queue_name, what, credit.first_cycle, request));
  end
endfunction

task automatic main_reset_full_round();
  longint           start;
  longint           held[$];
  mkc_hn_tb_chi_txn loaded[NUM_CPU_PORTS][$];
  mkc_hn_tb_io_txn  io_loaded[$];
  mkc_hn_tb_chi_txn later[NUM_CPU_PORTS][$];
  mkc_hn_tb_io_txn  io_later[$];
  queue_round("main reset with full queues");
  load_channels(1, start, held, loaded, io_loaded);
  wait_until_cycle(start + QUEUE_DEPTH - 1);
  first_read_armed = 1;
  foreach (held[index]) memory.release_line(held[index]);
  main_reset(3);
  queue_request_cycles.delete();
  foreach (agents[port]) begin
    foreach (loaded[port][index]) begin
      if (loaded[port][index].request_cycle >= start) begin
        expect_true(loaded[port][index].request_cycle < start + QUEUE_DEPTH, $sformatf(
                    "%s: %s sent in cycle %0d, the reset began in cycle %0d", queue_name,
                    loaded[port][index].describe(port), loaded[port][index].request_cycle,
                    start + QUEUE_DEPTH));
      end
    end
  end
  queue_after_reset(later, io_later, -1);
  foreach (later[port]) wait_all_chi(port, later[port]);
  wait_all_io(io_later);
  expect_true(first_read_done, "no register read in cycle 1 after the main reset");
  first_read_done = 0;
  check_first_credits();
  foreach (agents[port]) begin
    expect_first_request($sformatf("cpu_rxreq[%0d]", port), agents[port].req_credit, 3 * port);
  end
  expect_first_request("io_rxreq_rd", bridge.lane_credit[0], QUEUE_IO_CHANNEL);
  expect_first_request("io_rxreq_wr", bridge.lane_credit[1], QUEUE_IO_CHANNEL + 1);
  wait_rx_credits(queue_name);
  give_up_lines();
endtask

// The acknowledges at io_rxrsp before the first cycle of the link reset are applied, so the
// written lines read back committed or restored. The agents send from the first cycle of the
// link reset and from cycle 1 after it.
localparam int QUEUE_LINK_RESET = 3;

task automatic link_reset_full_round();
  longint           start;
  longint           first_cycle;
  longint           held[$];
  mkc_hn_tb_chi_txn loaded[NUM_CPU_PORTS][$];
  mkc_hn_tb_io_txn  io_loaded[$];
  mkc_hn_tb_chi_txn during[NUM_CPU_PORTS];
  mkc_hn_tb_chi_txn later[NUM_CPU_PORTS][$];
  mkc_hn_tb_io_txn  io_later[$];
  mkc_hn_tb_io_txn  checks[$];
  queue_round("link reset with full queues");
  load_channels(0, start, held, loaded, io_loaded);
  first_cycle = start + QUEUE_DEPTH + QUEUE_LINK_RESET + 1;
  foreach (agents[port]) begin
    during[port] = agents[port].request(queue_line(), CHI_READ_SHARED, start + QUEUE_DEPTH);
    for (int index = 0; index < QUEUE_DEPTH; index++) begin
      later[port].push_back(agents[port].request(queue_line(), CHI_READ_SHARED, first_cycle));
    end
  end

  // io_link_rst_n low from cycle start+8, for QUEUE_LINK_RESET cycles
  wait_until_cycle(start + QUEUE_DEPTH - 1);
  io_link_rst_n <= 1'b0;
  wait_until_cycle(start + QUEUE_DEPTH + 1);
  queue_request_cycles.delete(QUEUE_IO_CHANNEL);
  queue_request_cycles.delete(QUEUE_IO_CHANNEL + 1);
  for (int index = 0; index < QUEUE_DEPTH; index++) begin
    io_later.push_back(bridge.read_line(queue_line(), FAB_RD_SNAPSHOT));
    io_later.push_back(bridge.write_line(queue_line(), FAB_WR_FULL, mkc_hn_random_line(), '1, 0,
                                         1));
    io_later[$].force_commit = 1;
  end
  wait_until_cycle(start + QUEUE_DEPTH - 1 + QUEUE_LINK_RESET);
  io_link_rst_n <= 1'b1;
  foreach (held[index]) memory.release_line(held[index]);
  foreach (loaded[port]) wait_all_chi(port, loaded[port]);
  foreach (during[port]) wait_chi(port, during[port]);
  foreach (later[port]) wait_all_chi(port, later[port]);
  wait_all_io(io_later);
  foreach (agents[port]) begin
    expect_true(during[port].request_cycle == start + QUEUE_DEPTH, $sformatf(
                "%s: agent %0d sent in cycle %0d, the first cycle of the link reset is %0d",
                queue_name, port, during[port].request_cycle, start + QUEUE_DEPTH));
    expect_true(later[port][0].request_cycle == first_cycle, $sformatf(
                "%s: agent %0d sent in cycle %0d, cycle 1 after the link reset is %0d",
                queue_name, port, later[port][0].request_cycle, first_cycle));
  end
  expect_true(bridge.cycle_one == first_cycle, $sformatf(
              "%s: the bridge model took cycle %0d for cycle 1, expected %0d", queue_name,
              bridge.cycle_one, first_cycle));
  expect_first_request("io_rxreq_rd", bridge.lane_credit[0], QUEUE_IO_CHANNEL);
  expect_first_request("io_rxreq_wr", bridge.lane_credit[1], QUEUE_IO_CHANNEL + 1);

  // every line a bridge write of before the link reset named, read back
  foreach (io_loaded[index]) begin
    if (io_loaded[index].is_write) begin
      checks.push_back(bridge.read_line(io_loaded[index].line, FAB_RD_SNAPSHOT));
    end
  end
  wait_all_io(checks);
  wait_rx_credits(queue_name);
  give_up_lines();
endtask

// RANDOM TRAFFIC WITH STALLS
// The home is stalled now and then on one side while the traffic runs: memory not ready,
// agents that return no tx credit, a bridge that holds its acknowledges and data, agents that
// hold their data. Every stall is one a legal requester or memory may make.
int queue_ready_percent[3];  // memory AW, W and AR ready outside a stall

task automatic queue_rand();
  int stalls = 0;
  queue_ready_percent = '{cfg.mem_awready_percent, cfg.mem_wready_percent,
                          cfg.mem_arready_percent};
  while (!models_done() && !test_done) begin
    int kind = mkc_hn_range(0, 4);
    wait_cycles(mkc_hn_range(40, 200));
    queue_stall(kind, 1);
    wait_cycles(mkc_hn_range(20, 150));
    queue_stall(kind, 0);
    stalls++;
  end
  wait_done();
  check_first_credits();
  $display("RESULT stalls=%0d", stalls);
endtask

function automatic void queue_stall(int kind, bit on);
  if (kind == 0 || kind == 4) begin
    cfg.mem_awready_percent = on ? 0 : queue_ready_percent[0];
    cfg.mem_wready_percent  = on ? 0 : queue_ready_percent[1];
    cfg.mem_arready_percent = on ? 0 : queue_ready_percent[2];
  end
  if (kind == 1 || kind == 4) begin
    foreach (agents[port]) begin
      if (!on || mkc_hn_percent(60)) begin
        for (int channel = 0; channel < 3; channel++) agents[port].home_credit[channel].hold = on;
      end
    end
  end
  if (kind == 2 || kind == 4) begin
    bridge.acks_held = on;
    bridge.data_held = on;
  end
  if (kind == 3 || kind == 4) foreach (agents[port]) agents[port].data_held = on;
endfunction
