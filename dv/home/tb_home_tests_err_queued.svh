// UNEXPECTED MESSAGES BEHIND WAITING TRAFFIC
// Each round puts legitimate messages on a channel that the home cannot serve at once, and
// unexpected messages right behind them on the same channel. Every unexpected message must
// set its status bit no later than 16 cycles after it is at its port, so an INT_CLEAR 17
// cycles after the last one leaves INT_STATUS 0 and irq low. COUNTER[4] and the records,
// popped or lost, grow by exactly the number of unexpected messages, and the reference model
// checks the legitimate transactions.
localparam int QUEUED_CLEAR_DELAY = 17;  // cycles from the last unexpected message to INT_CLEAR
localparam int QUEUED_ACK_HOLD = 120;  // cycles an acknowledge is withheld
localparam int QUEUED_WATCH = 64;  // cycles irq must stay low after INT_CLEAR
localparam int QUEUED_SETTLE = 200;  // cycles before the counters are read

// ROUND STATE
string queued_name;
int queued_events;
int queued_port_events[int];
logic [31:0] queued_counter_before;
logic [31:0] queued_lost_before;
int queued_model_before;
int queued_next_line;

function automatic void configure_err_queued_test();
  if (!is_err_queued_test(cfg.test)) return;
  directed_only();
  cfg.agent_poison_percent  = 0;
  cfg.io_poison_percent     = 0;
  cfg.agent_tags            = 32;
  cfg.io_same_cycle_percent = 100;
  cfg.io_data_delay_max     = 0;
  cfg.io_ack_delay_max      = 0;
  cfg.snoop_delay_max       = 0;
endfunction

function automatic bit is_err_queued_test(string name);
  return name inside {"err_queued_requests", "err_queued_responses", "err_queued_data"};
endfunction

task automatic run_err_queued_test();
  apb_write(REG_INT_MASK, 32'h0);
  case (cfg.test)
    "err_queued_requests": begin
      queued_tag_wait_round();
      queued_pool_round();
    end
    "err_queued_responses": begin
      queued_ack_round(0);
      queued_ack_round(NUM_CPU_PORTS - 1);
    end
    "err_queued_data": begin
      queued_data_round();
      queued_snoop_data_round();
    end
    default: ;
  endcase
  wait_idle();
  drain_log();
  check_counters();
endtask

// LINES
// Every round takes fresh lines, one set after another, so no set fills.
function automatic longint queued_line();
  int set = (200 + queued_next_line) % int'(SF_SETS);
  int index = 40 + queued_next_line / int'(SF_SETS);
  queued_next_line++;
  return known_line(set, index);
endfunction

// INJECTION
function automatic void count_unexpected(int port);
  queued_events++;
  if (!queued_port_events.exists(port)) queued_port_events[port] = 0;
  queued_port_events[port]++;
endfunction

function automatic void unexpected_request(int port, int opcode, int tag, bit reserved = 0);
  agents[port].inject_request(opcode, tag, queued_line(), reserved);
  count_unexpected(port);
endfunction

function automatic void unexpected_response(int port, mkc_chi_txrsp_e kind, int id);
  agents[port].inject_response(kind, id, 0);
  count_unexpected(port);
endfunction

function automatic void unexpected_flit(int port, mkc_chi_txdat_e kind, int id, int row);
  agents[port].inject_flit(kind, id, row);
  count_unexpected(port);
endfunction

function automatic void unexpected_io_request(int lane, int opcode, int tag, bit reserved = 0);
  bridge.inject_request(lane, opcode, tag, queued_line(), reserved);
  count_unexpected(IO_PORT);
endfunction

function automatic void unexpected_io_ack(int tag);
  bridge.inject_ack(tag, 1);
  count_unexpected(IO_PORT);
endfunction

function automatic void unexpected_io_flit(int tag, int row);
  bridge.inject_flit(tag, row);
  count_unexpected(IO_PORT);
endfunction

function automatic bit injections_pending();
  if (bridge.injected_acks.size() > 0 || bridge.injected_flits.size() > 0) return 1;
  if (bridge.injected_reqs[0].size() > 0 || bridge.injected_reqs[1].size() > 0) return 1;
  foreach (agents[port]) begin
    if (agents[port].injected_reqs.size() > 0 || agents[port].injected_rsps.size() > 0) return 1;
    if (agents[port].injected_flits.size() > 0) return 1;
  end
  return 0;
endfunction

function automatic longint last_injection();
  longint last = -1;
  foreach (bridge.injected_last[channel]) begin
    if (bridge.injected_last[channel] > last) last = bridge.injected_last[channel];
  end
  foreach (agents[port]) begin
    foreach (agents[port].injected_last[channel]) begin
      if (agents[port].injected_last[channel] > last) last = agents[port].injected_last[channel];
    end
  end
  return last;
endfunction

function automatic void inject_behind_all(bit on);
  bridge.inject_behind = on;
  foreach (agents[port]) agents[port].inject_behind = on;
endfunction

// Shared home trackers left once the given number are taken.
function automatic int shared_trackers(int taken);
  return int'(HOME_TRACKERS) - int'(NUM_CPU_PORTS) - 1 - taken;
endfunction

// WAITS
task automatic wait_answered(int port, mkc_hn_tb_chi_txn txn);
  for (int waited = 0; !txn.answered && !txn.finished && !test_done; waited++) begin
    if (waited == WAIT_LIMIT) begin
      mkc_hn_tb_error(
          $sformatf(
          "%s: %s got no answer in %0d cycles", queued_name, txn.describe(port), WAIT_LIMIT));
      break;
    end
    @(posedge clk);
  end
endtask

task automatic wait_all_chi(int port, mkc_hn_tb_chi_txn txns[$]);
  foreach (txns[index]) wait_chi(port, txns[index]);
endtask

task automatic wait_all_io(mkc_hn_tb_io_txn txns[$]);
  foreach (txns[index]) wait_io(txns[index]);
endtask

task automatic wait_sent(int port, mkc_hn_tb_chi_txn txn);
  for (int waited = 0; txn.request_cycle < 0 && !test_done; waited++) begin
    if (waited == WAIT_LIMIT) begin
      mkc_hn_tb_error($sformatf("%s: %s was never sent", queued_name, txn.describe(port)));
      break;
    end
    @(posedge clk);
  end
endtask

function automatic int snoop_responses_queued(int port);
  int count = 0;
  foreach (agents[port].rsp_queue[position]) begin
    if (agents[port].rsp_queue[position].message.kind == CHI_SNOOP_RESP) count++;
  end
  return count;
endfunction

// Every agent gives up the lines it holds, so the next round starts with an empty filter.
task automatic give_up_lines();
  foreach (agents[port]) begin
    mkc_hn_tb_chi_txn txns[$];
    foreach (agents[port].cache[line]) begin
      mkc_hn_tb_cache_entry entry = agents[port].cache[line];
      if (entry.state != CACHE_I && entry.pending_tag < 0) begin
        txns.push_back(agents[port].request(line, agents[port].give_up_op(entry.state)));
      end
    end
    wait_all_chi(port, txns);
  end
endtask

// ROUND CHECKS
task automatic queued_round_begin(string name);
  logic [31:0] status;
  bit          slverr;
  queued_name   = name;
  queued_events = 0;
  queued_port_events.delete();
  wait_rx_credits(name);
  clear_interrupts();
  apb_read(REG_INT_STATUS, status, slverr);
  expect_true(status == 0, $sformatf("%s: INT_STATUS 0x%08h before the round", name, status));
  read_counter(EV_PROTOCOL, queued_counter_before);
  apb_read(REG_LOG_OVERFLOW, queued_lost_before, slverr);
  queued_model_before = monitor.ref_model.expected_count[EV_PROTOCOL];
  mkc_hn_tb_note($sformatf("%s: round starts in cycle %0d", name, edge_count));
endtask

// An INT_CLEAR write whose access phase is the cycle after the call's third edge, with irq
// as it stands in that cycle.
task automatic clear_sampled(output longint access_cycle, output bit irq_seen);
  @(posedge clk);
  apb_psel    <= 1'b1;
  apb_penable <= 1'b0;
  apb_pwrite  <= 1'b1;
  apb_paddr   <= APB_ADDR_W'(REG_INT_CLEAR);
  apb_pwdata  <= 32'h0000_FFFF;
  apb_pstrb   <= 4'hF;
  apb_pprot   <= 3'h0;
  @(posedge clk);
  apb_penable <= 1'b1;
  @(posedge clk);
  access_cycle = edge_count;
  irq_seen     = irq;
  if (!apb_pready || apb_pslverr) begin
    mkc_hn_tb_error($sformatf("%s: INT_CLEAR write not taken in its first access cycle", queued_name
                    ));
  end
  apb_psel    <= 1'b0;
  apb_penable <= 1'b0;
endtask

// Waits for the last unexpected message of the round to leave its model, then clears the
// status 17 cycles after it was at its port.
task automatic queued_round_timing();
  longint      last;
  longint      clear_cycle;
  bit          irq_seen;
  logic [31:0] status;
  bit          slverr;
  for (int waited = 0; injections_pending() && !test_done; waited++) begin
    if (waited == WAIT_LIMIT) begin
      mkc_hn_tb_error(
          $sformatf("%s: unexpected messages still queued after %0d cycles", queued_name, WAIT_LIMIT
          ));
      return;
    end
    @(posedge clk);
  end
  last = last_injection();
  mkc_hn_tb_note($sformatf(
                 "%s: %0d unexpected messages, the last at its port in cycle %0d",
                 queued_name,
                 queued_events,
                 last
                 ));
  if (edge_count > last + QUEUED_CLEAR_DELAY - 3) begin
    mkc_hn_tb_error($sformatf(
                    "%s: the last unexpected message (cycle %0d) was seen too late to time INT_CLEAR",
                    queued_name,
                    last
                    ));
    return;
  end
  wait_until_cycle(last + QUEUED_CLEAR_DELAY - 3);
  clear_sampled(clear_cycle, irq_seen);
  if (clear_cycle != last + QUEUED_CLEAR_DELAY) begin
    mkc_hn_tb_error($sformatf(
                    "%s: INT_CLEAR in cycle %0d, %0d cycles after the last unexpected message, expected %0d",
                    queued_name,
                    clear_cycle,
                    clear_cycle - last,
                    QUEUED_CLEAR_DELAY
                    ));
  end
  expect_true(irq_seen, $sformatf(
              "%s: irq low in cycle %0d, %0d cycles after the last of %0d unexpected messages",
              queued_name,
              clear_cycle,
              clear_cycle - last,
              queued_events
              ));
  wait_cycles(2);
  expect_true(!irq, $sformatf(
              "%s: irq high 2 cycles after INT_CLEAR (cycle %0d)", queued_name, clear_cycle));
  apb_read(REG_INT_STATUS, status, slverr);
  expect_true(status == 0, $sformatf(
              "%s: INT_STATUS 0x%08h after INT_CLEAR in cycle %0d, %0d cycles after the last unexpected message (cycle %0d)",
              queued_name,
              status,
              clear_cycle,
              clear_cycle - last,
              last
              ));
  for (int waited = 0; waited < QUEUED_WATCH; waited++) begin
    @(posedge clk);
    if (irq) begin
      mkc_hn_tb_error($sformatf(
                      "%s: irq high again in cycle %0d, %0d cycles after the last unexpected message (cycle %0d)",
                      queued_name,
                      edge_count,
                      edge_count - last,
                      last
                      ));
      break;
    end
  end
endtask

// Counts once the round has drained. Records of one type keep their order, so those popped
// from each port never outnumber its unexpected messages.
task automatic queued_round_end();
  logic [31:0] counter_after;
  logic [31:0] lost_after;
  bit          slverr;
  int          popped[EVENT_TYPES];
  int          ports[$];
  int          per_port[int];
  int          predicted = monitor.ref_model.expected_count[EV_PROTOCOL] - queued_model_before;
  wait_cycles(QUEUED_SETTLE);
  read_counter(EV_PROTOCOL, counter_after);
  apb_read(REG_LOG_OVERFLOW, lost_after, slverr);
  pop_records(0, popped, ports);
  expect_true(predicted == queued_events, $sformatf(
              "%s: the reference model takes %0d messages for unexpected, the test injected %0d",
              queued_name,
              predicted,
              queued_events
              ));
  expect_true(counter_after - queued_counter_before == queued_events, $sformatf(
              "%s: COUNTER[4] grew by %0d, expected %0d",
              queued_name,
              counter_after - queued_counter_before,
              queued_events
              ));
  expect_true(popped[EV_PROTOCOL] + (lost_after - queued_lost_before) == queued_events, $sformatf(
              "%s: %0d records popped and %0d lost, expected %0d in all",
              queued_name,
              popped[EV_PROTOCOL],
              lost_after - queued_lost_before,
              queued_events
              ));
  foreach (popped[kind]) begin
    if (kind != EV_PROTOCOL && popped[kind] != 0) begin
      mkc_hn_tb_error($sformatf("%s: %0d records of type %0d", queued_name, popped[kind], kind));
    end
  end
  foreach (ports[index]) begin
    int port = ports[index];
    if (!per_port.exists(port)) per_port[port] = 0;
    per_port[port]++;
  end
  foreach (per_port[port]) begin
    int sent = queued_port_events.exists(port) ? queued_port_events[port] : 0;
    expect_true(per_port[port] <= sent, $sformatf(
                "%s: %0d ERR_PROTOCOL records for port %0d, which carried %0d unexpected messages",
                queued_name,
                per_port[port],
                port,
                sent
                ));
  end
  mkc_hn_tb_note($sformatf(
                 "%s: COUNTER[4] +%0d, %0d records popped, LOG_OVERFLOW +%0d",
                 queued_name,
                 counter_after - queued_counter_before,
                 popped[EV_PROTOCOL],
                 lost_after - queued_lost_before
                 ));
  clear_interrupts();
endtask

// REQUESTS BEHIND A TAG THAT WAITS FOR ITS ACKNOWLEDGE
// Agent 0 withholds the acknowledge of a ReadShared and sends its next request on the same
// tag, which the home holds until that acknowledge, then two more requests. Undefined
// opcodes, a request on the held tag and a resend with no credit grant follow on the same
// channel. On the I/O port a write goes in the cycle of its tag's acknowledge, so it waits
// for that acknowledge, with unexpected write and read requests behind it.
task automatic queued_tag_wait_round();
  int               port = 0;
  int               tag;
  int               write_tag = 5;
  longint           answered_cycle;
  mkc_hn_tb_chi_txn first;
  mkc_hn_tb_chi_txn later[$];
  mkc_hn_tb_io_txn  blocker;
  mkc_hn_tb_io_txn  io_later[$];
  queued_round_begin("tag wait");

  agents[port].acks_held = 1;
  first = agents[port].request(queued_line(), CHI_READ_SHARED);
  blocker = bridge.write_line(queued_line(), FAB_WR_FULL, mkc_hn_random_line(), '1, 0, 1,
                              write_tag);
  blocker.force_commit = 1;
  blocker.ack_held     = 1;
  wait_answered(port, first);
  wait_io_completed(blocker);
  answered_cycle = edge_count;
  tag = first.tag;

  // legitimate traffic first, the unexpected messages behind it
  inject_behind_all(1);
  later.push_back(agents[port].request_on_tag(queued_line(), CHI_READ_SHARED, tag));
  later.push_back(agents[port].request(queued_line(), CHI_READ_SHARED));
  later.push_back(agents[port].request(queued_line(), CHI_READ_UNIQUE));
  unexpected_request(port, 5, (tag + 1) % cfg.agent_tags);
  unexpected_request(port, 6, (tag + 2) % cfg.agent_tags);
  unexpected_request(port, int'(CHI_READ_SHARED), tag);
  unexpected_request(port, int'(CHI_READ_SHARED), (tag + 3) % cfg.agent_tags, 1);
  unexpected_request(port, 7, (tag + 4) % cfg.agent_tags);

  io_later.push_back(bridge.write_line(
                     queued_line(), FAB_WR_FULL, mkc_hn_random_line(), '1, 1, 1, write_tag));
  io_later.push_back(bridge.read_line(queued_line(), FAB_RD_SNAPSHOT));
  foreach (io_later[index]) io_later[index].force_commit = 1;
  blocker.ack_held = 0;
  unexpected_io_request(1, int'(FAB_WR_FULL), IO_WRITE_TAGS + 3);
  unexpected_io_request(1, int'(FAB_WR_FULL), write_tag);
  unexpected_io_request(1, int'(FAB_WR_FULL), write_tag + 1, 1);
  unexpected_io_request(0, 5, IO_WRITE_TAGS + 1);
  unexpected_io_request(0, 7, IO_WRITE_TAGS + 2);

  queued_round_timing();
  inject_behind_all(0);

  // The acknowledge goes out no earlier than QUEUED_ACK_HOLD cycles after the answer.
  wait_until_cycle(answered_cycle + QUEUED_ACK_HOLD);
  expect_true(!later[0].answered && later[0].rows_seen == 0, $sformatf(
              "%s: the request on tag %0d was served before the tag's acknowledge", queued_name, tag
              ));
  agents[port].acks_held = 0;
  wait_chi(port, first);
  wait_all_chi(port, later);
  wait_io(blocker);
  wait_all_io(io_later);
  queued_round_end();
  give_up_lines();
endtask

// REQUESTS BEHIND A FULL POOL
// With every memory read held, the agents and the bridge send more requests than there are
// home trackers, over every request channel at once, so requests queue for the pipeline and
// then for trackers. Unexpected requests follow on agent 0 and the bridge. In a second step
// the pool is still full and refusals wait for their grants: more requests on agent 0 and the
// bridge, each followed by a request on a refused tag, a resend with no credit grant and an
// undefined opcode.
task automatic queued_pool_round();
  int               reads = 8;
  int               per_agent = (int'(HOME_TRACKERS) + 8 - reads + int'(NUM_CPU_PORTS) - 1) /
      int'(NUM_CPU_PORTS);
  longint           held[$];
  mkc_hn_tb_chi_txn txns[NUM_CPU_PORTS][$];
  mkc_hn_tb_io_txn  io_txns[$];
  mkc_hn_tb_chi_txn refused[$];
  mkc_hn_tb_io_txn  io_refused[$];
  int               spare;
  int               refused_tag = -1;
  int               free_tag = -1;
  int               io_refused_tag = -1;
  int               io_free_tag = -1;
  queued_round_begin("full pool");
  if (per_agent > cfg.agent_tags - 8) per_agent = cfg.agent_tags - 8;

  for (int index = 0; index < per_agent * int'(NUM_CPU_PORTS) + reads + 12; index++) begin
    held.push_back(queued_line());
    memory.hold_line(held[index]);
  end
  for (int index = 0; index < per_agent; index++) begin
    foreach (agents[port]) begin
      txns[port].push_back(agents[port].request(held[index*NUM_CPU_PORTS+port], CHI_READ_SHARED));
    end
  end
  for (int index = 0; index < reads; index++) begin
    io_txns.push_back(bridge.read_line(held[per_agent*NUM_CPU_PORTS+index], FAB_RD_SNAPSHOT));
  end
  io_txns.push_back(bridge.write_line(queued_line(), FAB_WR_FULL, mkc_hn_random_line(), '1, 0, 1));
  io_txns[$].force_commit = 1;

  // The first request of agent 0 enters the pipeline among the first, so its tag is busy.
  inject_behind_all(1);
  wait_sent(0, txns[0][0]);
  unexpected_request(0, 5, txns[0][0].tag);
  unexpected_request(0, int'(CHI_READ_SHARED), txns[0][0].tag);
  unexpected_request(0, 6, txns[0][1].tag);
  unexpected_io_request(0, 6, IO_WRITE_TAGS + 4);
  unexpected_io_request(1, int'(FAB_WR_FULL), IO_WRITE_TAGS + 5);
  queued_round_timing();
  expect_true(
      txns[0][0].retries == 0, $sformatf(
      "%s: the first request of agent 0 was refused, so the test's tag check is void", queued_name
      ));
  queued_round_end();

  // Second step: the refusals wait, because no tracker frees while memory is held. A first
  // group of requests is refused, and the first refusal of a port whose reserve was still free
  // takes it, so no credit grant can follow for the second group.
  queued_round_begin("full pool, refusals waiting");
  spare = per_agent * int'(NUM_CPU_PORTS) + reads;
  for (int index = 0; index < 3; index++) begin
    refused.push_back(agents[0].request(held[spare+index], CHI_READ_SHARED));
    io_refused.push_back(bridge.read_line(held[spare+3+index], FAB_RD_SNAPSHOT));
  end
  for (int waited = 0; !test_done; waited++) begin
    bit settled = 1;
    foreach (refused[index]) if (refused[index].retries == 0) settled = 0;
    foreach (io_refused[index]) if (io_refused[index].retries == 0) settled = 0;
    if (settled) break;
    if (waited == WAIT_LIMIT) begin
      mkc_hn_tb_error($sformatf("%s: requests to a full pool were not refused", queued_name));
      break;
    end
    @(posedge clk);
  end
  wait_cycles(50);
  foreach (refused[index]) if (refused[index].refused) refused_tag = refused[index].tag;
  foreach (io_refused[index]) if (io_refused[index].refused) io_refused_tag = io_refused[index].tag;
  for (int tag = 0; tag < cfg.agent_tags && free_tag < 0; tag++) begin
    if (!agents[0].txns.exists(tag)) free_tag = tag;
  end
  for (
      int tag = IO_WRITE_TAGS; tag < IO_WRITE_TAGS + cfg.io_read_tags && io_free_tag < 0; tag++
  ) begin
    if (!bridge.txns.exists(tag)) io_free_tag = tag;
  end
  if (refused_tag < 0 || io_refused_tag < 0) begin
    mkc_hn_tb_error($sformatf("%s: no request waits as a refusal", queued_name));
  end else begin
    for (int index = 0; index < 3; index++) begin
      refused.push_back(agents[0].request(held[spare+6+index], CHI_READ_SHARED));
      io_refused.push_back(bridge.read_line(held[spare+9+index], FAB_RD_SNAPSHOT));
    end
    unexpected_request(0, int'(CHI_READ_UNIQUE), refused_tag);
    unexpected_request(0, int'(CHI_READ_SHARED), free_tag, 1);
    unexpected_request(0, 7, free_tag);
    unexpected_io_request(0, int'(FAB_RD_SNAPSHOT), io_refused_tag);
    unexpected_io_request(0, int'(FAB_RD_SNAPSHOT), io_free_tag, 1);
    unexpected_io_request(0, 5, io_free_tag);
    queued_round_timing();
  end
  txns[0] = {txns[0], refused};
  io_txns = {io_txns, io_refused};
  inject_behind_all(0);
  foreach (held[index]) memory.release_line(held[index]);
  foreach (agents[port]) wait_all_chi(port, txns[port]);
  wait_all_io(io_txns);
  queued_round_end();
  give_up_lines();
endtask

// ACKNOWLEDGES FROM EVERY PORT
// Every agent and the bridge hold up to four acknowledges, as many as the shared trackers
// allow, because a tracker stays busy until its acknowledge, and the snooped agent also holds its
// responses to a SnpShared and a SnpOnce behind its acknowledges. All go out together, so
// every response channel carries an acknowledge in the same cycles. Port u then carries an
// unexpected acknowledge and an unexpected snoop response behind its good ones, the snooped
// agent an unexpected snoop response behind its snoop responses and the bridge an
// acknowledge for a tag with no write behind its own.
task automatic queued_ack_round(int unexpected_port);
  int               count = shared_trackers(2) / int'(NUM_CPU_PORTS);
  int               owner = (NUM_CPU_PORTS > 1) ? 1 : 0;
  int               reader = (NUM_CPU_PORTS > 2) ? 2 : 0;
  longint           owned[2];
  mkc_hn_tb_chi_txn txns[NUM_CPU_PORTS][$];
  mkc_hn_tb_chi_txn snooping[$];
  mkc_hn_tb_io_txn  io_txns[$];
  mkc_hn_tb_io_txn  snapshot;
  int               free_tag = -1;
  queued_round_begin($sformatf("acknowledges, unexpected on port %0d", unexpected_port));
  if (count > 4) count = 4;
  if (NUM_CPU_PORTS < 2) begin
    mkc_hn_tb_error($sformatf("%s: needs two CPU ports", queued_name));
    return;
  end
  foreach (owned[index]) begin
    owned[index] = queued_line();
    read_line_at(owner, owned[index], CHI_READ_SHARED);
    expect_state(owner, owned[index], CACHE_UC, "ReadShared, no other holder");
  end

  foreach (agents[port]) agents[port].acks_held = 1;
  bridge.acks_held = 1;
  foreach (agents[port]) begin
    for (int index = 0; index < count; index++) begin
      txns[port].push_back(agents[port].request(queued_line(), CHI_READ_SHARED));
    end
  end
  for (int index = 0; index < count; index++) begin
    io_txns.push_back(bridge.write_line(
                      queued_line(), FAB_WR_FULL, mkc_hn_random_line(), '1, index, 1));
    io_txns[index].force_commit = 1;
  end
  foreach (agents[port]) foreach (txns[port][index]) wait_answered(port, txns[port][index]);
  foreach (io_txns[index]) wait_io_completed(io_txns[index]);

  // The snoop responses queue behind the owner's acknowledges.
  agents[owner].snoops_held = 1;
  snooping.push_back(agents[reader].request(owned[0], CHI_READ_SHARED));
  snapshot = bridge.read_line(owned[1], FAB_RD_SNAPSHOT);
  for (int waited = 0; snoop_responses_queued(owner) < 2 && !test_done; waited++) begin
    if (waited == WAIT_LIMIT) begin
      mkc_hn_tb_error($sformatf("%s: agent %0d got no snoops", queued_name, owner));
      break;
    end
    @(posedge clk);
  end

  // everything released in one step
  for (int tag = 0; tag < cfg.agent_tags && free_tag < 0; tag++) begin
    if (!agents[unexpected_port].txns.exists(tag)) free_tag = tag;
  end
  inject_behind_all(1);
  unexpected_response(unexpected_port, CHI_COMP_ACK, free_tag);
  unexpected_response(unexpected_port, CHI_SNOOP_RESP, 9'h0BE);
  if (owner != unexpected_port) unexpected_response(owner, CHI_SNOOP_RESP, 9'h0BF);
  unexpected_io_ack(IO_WRITE_TAGS - 1);
  unexpected_io_ack(io_txns[0].tag);
  foreach (agents[port]) agents[port].acks_held = 0;
  agents[owner].snoops_held = 0;
  bridge.acks_held = 0;
  queued_round_timing();
  inject_behind_all(0);

  foreach (agents[port]) wait_all_chi(port, txns[port]);
  wait_all_chi(reader, snooping);
  wait_all_io(io_txns);
  wait_io(snapshot);
  queued_round_end();
  give_up_lines();
endtask

// DATA FROM EVERY PORT
// Every agent holds WriteBack data for up to three granted WriteBacks (as many as the shared
// trackers hold beside the reads) and the bridge the data of
// three granted writes, while memory holds the data of a read per agent and four bridge
// reads. All go at once, so data flits of every port and R beats contend. Agent u and the
// bridge then send unexpected flits behind their own: WriteBack data and snoop data with no
// grant or snoop outstanding, a flit beyond a line just sent, and a beat 1 at 512 bits.
task automatic queued_data_round();
  int               count = shared_trackers(int'(NUM_CPU_PORTS) + 4) / int'(NUM_CPU_PORTS);
  int               unexpected_port = NUM_CPU_PORTS - 1;
  longint           dirty[NUM_CPU_PORTS][$];
  longint           reads[$];
  mkc_hn_tb_chi_txn txns[NUM_CPU_PORTS][$];
  mkc_hn_tb_chi_txn write_backs[NUM_CPU_PORTS][$];
  mkc_hn_tb_io_txn  io_txns[$];
  int               ar_before;
  int               free_tag = -1;
  queued_round_begin("data");
  if (count > 3) count = 3;
  if (count < 1) count = 1;

  foreach (agents[port]) begin
    for (int index = 0; index < count; index++) begin
      dirty[port].push_back(queued_line());
      txns[port].push_back(agents[port].request(dirty[port][index], CHI_READ_UNIQUE));
    end
  end
  foreach (agents[port]) begin
    wait_all_chi(port, txns[port]);
    foreach (dirty[port][index]) agents[port].store(cycle, dirty[port][index]);
    txns[port].delete();
  end

  // reads held at memory, WriteBacks and writes granted with their data held
  ar_before = memory.ar_count;
  foreach (agents[port]) begin
    reads.push_back(queued_line());
    memory.hold_line(reads[$]);
    txns[port].push_back(agents[port].request(reads[$], CHI_READ_SHARED));
  end
  for (int index = 0; index < 4; index++) begin
    reads.push_back(queued_line());
    memory.hold_line(reads[$]);
    io_txns.push_back(bridge.read_line(reads[$], FAB_RD_NOSNOOP));
  end
  foreach (agents[port]) agents[port].data_held = 1;
  bridge.data_held = 1;
  foreach (agents[port]) begin
    foreach (dirty[port][index]) begin
      write_backs[port].push_back(agents[port].request(dirty[port][index], CHI_WRITE_BACK));
    end
  end
  for (int index = 0; index < count; index++) begin
    io_txns.push_back(bridge.write_line(
                      queued_line(), FAB_WR_FULL, mkc_hn_random_line(), '1, index, 1));
    io_txns[$].force_commit = 1;
  end
  for (int waited = 0; !test_done; waited++) begin
    bit ready = memory.ar_count - ar_before >= reads.size();
    foreach (agents[port])
    foreach (write_backs[port][index]) begin
      if (!write_backs[port][index].granted) ready = 0;
    end
    foreach (io_txns[index]) if (io_txns[index].is_write && !io_txns[index].granted) ready = 0;
    if (ready) break;
    if (waited == WAIT_LIMIT) begin
      mkc_hn_tb_error($sformatf("%s: grants or memory reads missing", queued_name));
      break;
    end
    @(posedge clk);
  end

  for (int tag = 0; tag < cfg.agent_tags && free_tag < 0; tag++) begin
    if (!agents[unexpected_port].txns.exists(tag)) free_tag = tag;
  end
  inject_behind_all(1);
  unexpected_flit(unexpected_port, CHI_WB_DATA, free_tag, 0);
  unexpected_flit(unexpected_port, CHI_WB_DATA, write_backs[unexpected_port][count-1].tag, 0);
  unexpected_flit(unexpected_port, CHI_SNOOP_DATA, 9'h0C0, 0);
  if (cfg.rows_per_line == 1) unexpected_flit(unexpected_port, CHI_WB_DATA, free_tag, 1);
  unexpected_io_flit(IO_WRITE_TAGS - 1, 0);
  unexpected_io_flit(io_txns[$].tag, 0);
  foreach (agents[port]) agents[port].data_held = 0;
  bridge.data_held = 0;
  foreach (reads[index]) memory.release_line(reads[index]);
  queued_round_timing();
  inject_behind_all(0);

  foreach (agents[port]) begin
    wait_all_chi(port, txns[port]);
    wait_all_chi(port, write_backs[port]);
  end
  wait_all_io(io_txns);
  queued_round_end();
  give_up_lines();
endtask

// SNOOP DATA BEHIND SNOOP DATA
// The owner holds four lines dirty and withholds its answers to four snoops. Once released, its
// response channel carries the four responses and then eight unexpected snoop responses, and
// its data channel the four lines of snoop data and then eight unexpected snoop data flits.
task automatic queued_snoop_data_round();
  int               owner = NUM_CPU_PORTS - 1;
  int               count = 4;
  longint           dirty[$];
  mkc_hn_tb_chi_txn txns[$];
  mkc_hn_tb_chi_txn readers[NUM_CPU_PORTS][$];
  mkc_hn_tb_io_txn  snapshot;
  queued_round_begin("snoop data");
  if (NUM_CPU_PORTS < 2) begin
    mkc_hn_tb_error($sformatf("%s: needs two CPU ports", queued_name));
    return;
  end
  for (int index = 0; index < count; index++) begin
    dirty.push_back(queued_line());
    txns.push_back(agents[owner].request(dirty[index], CHI_READ_UNIQUE));
  end
  wait_all_chi(owner, txns);
  foreach (dirty[index]) agents[owner].store(cycle, dirty[index]);

  agents[owner].snoops_held = 1;
  for (int index = 0; index < count - 1; index++) begin
    int reader = index % (int'(NUM_CPU_PORTS) - 1);
    readers[reader].push_back(agents[reader].request(
                              dirty[index], index % 2 ? CHI_READ_UNIQUE : CHI_READ_SHARED));
  end
  snapshot = bridge.read_line(dirty[count-1], FAB_RD_SNAPSHOT);
  for (int waited = 0; snoop_responses_queued(owner) < count && !test_done; waited++) begin
    if (waited == WAIT_LIMIT) begin
      mkc_hn_tb_error($sformatf(
                      "%s: agent %0d got %0d of %0d snoops",
                      queued_name,
                      owner,
                      snoop_responses_queued(
                          owner
                      ),
                      count
                      ));
      break;
    end
    @(posedge clk);
  end

  inject_behind_all(1);
  for (int index = 0; index < 8; index++) begin
    unexpected_response(owner, CHI_SNOOP_RESP, 190 + index);
    unexpected_flit(owner, CHI_SNOOP_DATA, 190 + index, cfg.rows_per_line - 1);
  end
  agents[owner].snoops_held = 0;
  queued_round_timing();
  inject_behind_all(0);

  foreach (readers[port]) wait_all_chi(port, readers[port]);
  wait_io(snapshot);
  queued_round_end();
  give_up_lines();
endtask
