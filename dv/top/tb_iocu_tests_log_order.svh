// LOG ORDER TEST SETUP
function automatic void configure_log_order_test();
  if (cfg.test.len() < 10 || cfg.test.substr(0, 9) != "log_order_") return;
  cfg.aw_valid_percent = 100;
  cfg.w_valid_percent  = 100;
  cfg.ar_valid_percent = 100;
  cfg.bready_percent   = 100;
  cfg.rready_percent   = 100;
  cfg.w_lag_max        = 0;
  cfg.cpu_poll_percent = 0;
endfunction

// PORT RECORD
// Cycles of read flits and write data flits by tag and row, and of R beats by ID, since the
// start of the round.
longint order_rxdat_cycle[int];
longint order_txdat_cycle[int];
longint order_r_cycles[int][$];

always @(posedge clk) begin
  if (rst_n) begin
    if (fab_rxdat_valid) order_rxdat_cycle[int'(fab_rxdat.tag)*2+int'(fab_rxdat.beat)] = edge_count;
    if (fab_txdat_valid) order_txdat_cycle[int'(fab_txdat.tag)*2+int'(fab_txdat.beat)] = edge_count;
    if (axi_rvalid && axi_rready) order_r_cycles[int'(axi_rid)].push_back(edge_count);
  end
end

function automatic longint order_last_flit(int tag);
  longint last = -1;
  for (int row = 0; row < cfg.rows_per_line; row++) begin
    if (order_rxdat_cycle.exists(tag * 2 + row) && order_rxdat_cycle[tag*2+row] > last)
      last = order_rxdat_cycle[tag*2+row];
  end
  return last;
endfunction

function automatic longint order_data_flit(int tag, int row);
  return order_txdat_cycle.exists(tag * 2 + row) ? order_txdat_cycle[tag*2+row] : -1;
endfunction

// EXPECTED EVENTS
// An event lies somewhere in cycles low to high. Of two events of one type, the one whose
// window ends before the other's begins must be logged first, and events whose windows meet
// (one cycle, or two timeouts) may be logged in either order.
typedef struct {
  int     kind;
  int     stream;
  bit     tag_valid;
  int     tag;
  longint line_addr;
  longint low;
  longint high;
  string  cause;
} mkc_tb_order_event_t;

typedef struct {
  logic [31:0] counter[NUM_ERR_TYPES];
  logic [31:0] overflow;
} mkc_tb_order_counts_t;

int order_rounds;
int order_events_seen;
int order_records_lost;
int order_pairs_checked;

function automatic void order_expect(ref mkc_tb_order_event_t events[$], input int kind,
                                     input int stream, input bit tag_valid, input int tag,
                                     input longint line, input longint low, input longint high,
                                     input string cause);
  mkc_tb_order_event_t item;
  item.kind      = kind;
  item.stream    = stream;
  item.tag_valid = tag_valid;
  item.tag       = tag_valid ? tag : 0;
  item.line_addr = tag_valid ? line : 0;
  item.low       = low;
  item.high      = high;
  item.cause     = cause;
  events.push_back(item);
endfunction

function automatic string order_describe(mkc_tb_order_event_t item);
  string cycles = (item.low == item.high) ? $sformatf("cycle %0d", item.low) :
      $sformatf("cycles %0d to %0d", item.low, item.high);
  return $sformatf("type %0d (%s, %s)", item.kind, item.cause, cycles);
endfunction

task automatic order_read_counts(output mkc_tb_order_counts_t counts);
  for (int kind = 0; kind < NUM_ERR_TYPES; kind++) begin
    read_register(int'(REG_COUNTER_BASE) + 4 * kind, counts.counter[kind]);
  end
  read_register(int'(REG_LOG_OVERFLOW), counts.overflow);
endtask

// Every round starts with the log empty and INT_STATUS clear.
task automatic order_round_start(string what, output mkc_tb_order_counts_t counts);
  logic [31:0] value;
  order_rxdat_cycle.delete();
  order_txdat_cycle.delete();
  order_r_cycles.delete();
  read_register(int'(REG_LOG_STATUS), value);
  if (value != 0) mkc_tb_error($sformatf("%s: LOG_STATUS 0x%08h before the round", what, value));
  read_register(int'(REG_INT_STATUS), value);
  if (value != 0) mkc_tb_error($sformatf("%s: INT_STATUS 0x%08h before the round", what, value));
  order_read_counts(counts);
endtask

task automatic order_pop_all(ref mkc_tb_log_record records[$]);
  logic [31:0] status;
  logic [31:0] head[3];
  for (int guard = 0; guard <= LOG_ENTRIES; guard++) begin
    mkc_tb_log_record record;
    read_register(int'(REG_LOG_STATUS), status);
    if (!status[0]) return;
    read_register(int'(REG_LOG_HEAD0), head[0]);
    read_register(int'(REG_LOG_HEAD1), head[1]);
    read_register(int'(REG_LOG_HEAD2), head[2]);
    record           = new();
    record.kind      = int'(head[0][3:0]);
    record.stream    = int'(head[0][12:8]);
    record.tag_valid = head[0][16];
    record.tag       = int'(head[0][31:24]);
    record.line_addr = {head[2][9:0], head[1]};
    records.push_back(record);
    ref_model.check_record(record);
    write_register(int'(REG_LOG_POP), 32'h1, "LOG_POP");
    log_popped++;
  end
  mkc_tb_error($sformatf("the log still holds records after %0d pops", LOG_ENTRIES + 1));
endtask

function automatic bit order_same(mkc_tb_order_event_t item, mkc_tb_log_record seen);
  return item.kind == seen.kind && item.stream == seen.stream && item.tag_valid == seen.tag_valid &&
         item.tag == seen.tag && item.line_addr == seen.line_addr;
endfunction

// Pops the log once the events are in, matches each record to one event, and checks the
// order within each type, COUNTER, LOG_OVERFLOW and INT_STATUS.
task automatic log_order_check(string what, mkc_tb_order_event_t events[$],
                           mkc_tb_order_counts_t start_counts);
  mkc_tb_order_counts_t end_counts;
  mkc_tb_log_record     records[$];
  int                   owner[$];
  bit                   used[$];
  int                   per_kind[NUM_ERR_TYPES];
  int                   lost;
  logic [31:0]          status;
  logic [31:0]          status_expected = 0;
  int                   errors_start = mkc_tb_errors;

  wait_cycles(60);
  foreach (per_kind[kind]) per_kind[kind] = 0;
  foreach (events[index]) begin
    per_kind[events[index].kind]++;
    status_expected[events[index].kind] = 1'b1;
    used.push_back(0);
  end
  order_read_counts(end_counts);
  read_register(int'(REG_INT_STATUS), status);
  order_pop_all(records);

  // counts
  foreach (per_kind[kind]) begin
    if (end_counts.counter[kind] - start_counts.counter[kind] != 32'(per_kind[kind])) begin
      mkc_tb_error($sformatf("%s: COUNTER[%0d] grew by %0d, expected %0d", what, kind,
                             end_counts.counter[kind] - start_counts.counter[kind], per_kind[kind]));
    end
  end

  // each record to its event
  foreach (records[position]) begin
    int found = -1;
    foreach (events[index]) begin
      if (!used[index] && order_same(events[index], records[position])) begin
        found = index;
        break;
      end
    end
    owner.push_back(found);
    if (found < 0) begin
      mkc_tb_error($sformatf("%s: log record %0d, %s, matches none of the events caused", what,
                             position, records[position].describe()));
    end else begin
      used[found] = 1;
    end
  end

  // order within each type
  foreach (records[later]) begin
    if (owner[later] < 0) continue;
    for (int earlier = 0; earlier < later; earlier++) begin
      mkc_tb_order_event_t first;
      mkc_tb_order_event_t second;
      if (owner[earlier] < 0) continue;
      first  = events[owner[earlier]];
      second = events[owner[later]];
      if (first.kind != second.kind) continue;
      order_pairs_checked++;
      if (second.high < first.low) begin
        mkc_tb_error($sformatf("%s: the record of %s left the log after the record of %s", what,
                               order_describe(second), order_describe(first)));
      end
    end
  end

  // lost records
  lost = 0;
  foreach (events[index]) begin
    if (used[index]) continue;
    lost++;
    mkc_tb_note($sformatf("%s: no record of %s", what, order_describe(events[index])));
  end
  if (end_counts.overflow - start_counts.overflow != 32'(lost)) begin
    mkc_tb_error($sformatf("%s: %0d of %0d events have no record, but LOG_OVERFLOW grew by %0d",
                           what, lost, events.size(), end_counts.overflow - start_counts.overflow));
  end
  if (lost > 0) status_expected[15] = 1'b1;
  if (status != status_expected) begin
    mkc_tb_error($sformatf("%s: INT_STATUS 0x%08h, expected 0x%08h", what, status, status_expected
                 ));
  end
  if (mkc_tb_errors > errors_start) begin
    foreach (events[index]) mkc_tb_note($sformatf("%s: event %0d, %s", what, index,
                                                  order_describe(events[index])));
    foreach (records[position]) mkc_tb_note($sformatf("%s: record %0d, %s", what, position,
                                                      records[position].describe()));
  end
  order_rounds++;
  order_events_seen += events.size();
  order_records_lost += lost;
  clear_interrupts();
endtask

function automatic void log_order_report(string name);
  $display("RESULT %s rounds=%0d events=%0d pairs=%0d lost=%0d", name, order_rounds,
           order_events_seen, order_pairs_checked, order_records_lost);
  if (order_pairs_checked == 0) mkc_tb_error($sformatf("%s compared no two records", name));
endfunction

// The streams of a round, each once.
function automatic void order_add_stream(ref int streams[$], input int stream);
  foreach (streams[index]) if (streams[index] == stream) return;
  streams.push_back(stream);
endfunction

task automatic order_recover(ref int streams[$], input string what);
  foreach (streams[index]) fabric_recover(streams[index], what);
endtask

// Kinds of a round of two or three events: the first and the last always share one.
function automatic void order_pick_kinds(int count, int kind_a, int kind_b, ref int kinds[$]);
  int shared = mkc_tb_percent(50) ? kind_a : kind_b;
  kinds.delete();
  kinds.push_back(shared);
  if (count == 3) kinds.push_back(mkc_tb_percent(50) ? kind_a : kind_b);
  kinds.push_back(shared);
endfunction

function automatic string order_flag(bit set, string text);
  if (set) return text;
  return "";
endfunction

function automatic int order_gap(int step, int gap);
  return (step == 1) ? gap : mkc_tb_range(1, 4);
endfunction

// WRITE COMPLETION ERRORS
// Held writes on fresh lines get error completions 1 to 4 cycles apart, in age order or
// against it, in one stream or in several. A write of the stream that failed first is aborted
// by then, and its error completion is logged all the same. Status 1 logs ERR_WR_CMP_DATA,
// status 2 and 3 ERR_WR_CMP_NONDATA.
task automatic order_completion_round(int round, int count, int gap, bit reverse);
  mkc_tb_burst          bursts[$];
  longint               lines[$];
  int                   kinds[$];
  int                   statuses[$];
  int                   streams[$];
  mkc_tb_order_event_t  events[$];
  mkc_tb_order_counts_t start_counts;
  longint               due;
  bit                   shared = (round % 3 == 0) || NUM_STREAMS == 1;
  int                   first_stream = (round * 3) % NUM_STREAMS;
  string                what = $sformatf("completion round %0d (%0d writes, gap %0d%s%s)", round,
                                         count, gap, order_flag(reverse, ", youngest first"),
                                         order_flag(shared, ", one stream"));

  order_round_start(what, start_counts);
  order_pick_kinds(count, ERR_WR_CMP_DATA, ERR_WR_CMP_NONDATA, kinds);
  for (int index = 0; index < count; index++) begin
    longint          line = fresh_line();
    int              stream = shared ? first_stream : (first_stream + index) % NUM_STREAMS;
    mkc_tb_home_plan plan = fabric_plan(line, 1);
    plan.hold = 1;
    bursts.push_back(traffic.make_full_write(stream, line, 1, 40 + index, 0));
    lines.push_back(line);
    statuses.push_back((kinds[index] == ERR_WR_CMP_DATA) ? FAB_DATA_ERR : mkc_tb_range(2, 3));
    order_add_stream(streams, stream);
    traffic.aw_queue.push_back(bursts[index]);
  end
  foreach (lines[index]) wait_data_in(lines[index], what);

  due = edge_count + 4;
  for (int step = 0; step < count; step++) begin
    int index = reverse ? count - 1 - step : step;
    if (step > 0) due += order_gap(step, gap);
    release_held_line(lines[index], statuses[index], due, what);
  end
  wait_quiet();

  foreach (bursts[index]) begin
    mkc_tb_line_op op = bursts[index].ops[0];
    if (op.cmp_cycle < 0) mkc_tb_error($sformatf("%s: write %0d got no completion", what, index));
    order_expect(events, kinds[index], op.stream, 1, op.tag, op.line_addr, op.cmp_cycle,
                 op.cmp_cycle, $sformatf("completion status %0d of write %0d, tag %0d",
                                         statuses[index], index, op.tag));
  end
  log_order_check(what, events, start_counts);
  order_recover(streams, what);
endtask

task automatic test_log_order_completions();
  int round = 0;
  start_up();
  for (int count = 2; count <= 3; count++) begin
    for (int gap = 1; gap <= 4; gap++) begin
      for (int reverse = 0; reverse < 2; reverse++) begin
        order_completion_round(round++, count, gap, reverse);
      end
    end
  end
  log_order_report("log_order_completions");
  check_counters();
endtask

// READ FLIT ERRORS
// Held reads on fresh lines get their flits with a bad status or with poison, the last flits
// 1 to 4 cycles apart. The bad row, the status (1 to 3), the row sent first and, for a status
// error, extra poison that ERR_RD_DATA overrides all vary. At 256 bits every other round
// spreads the two flits of the first read released around the flits of the next one, so the
// read whose first flit came first has its last flit in later.
task automatic order_read_round(int round, int count, int gap, bit reverse);
  mkc_tb_burst          bursts[$];
  longint               lines[$];
  int                   kinds[$];
  string                causes[$];
  mkc_tb_home_txn       txns[$];
  mkc_tb_order_event_t  events[$];
  mkc_tb_order_counts_t start_counts;
  longint               due;
  int                   chunks_per_row = cfg.row_bytes / 8;
  bit                   spread = cfg.rows_per_line > 1 && round % 2 == 1;
  int                   first_stream = (round * 5) % NUM_STREAMS;
  string                what = $sformatf("read round %0d (%0d reads, gap %0d%s%s)", round, count,
                                         gap, order_flag(reverse, ", reversed"),
                                         order_flag(spread, ", spread flits"));

  order_round_start(what, start_counts);
  order_pick_kinds(count, ERR_RD_DATA, ERR_RD_POISON, kinds);
  for (int index = 0; index < count; index++) begin
    longint          line = fresh_line();
    int              stream = (first_stream + index % 2) % NUM_STREAMS;
    int              bad_row = mkc_tb_range(0, cfg.rows_per_line - 1);
    mkc_tb_home_plan plan = fabric_plan(line, 0);
    plan.hold       = 1;
    plan.row_status = '{FAB_OK, FAB_OK};
    plan.row_poison = '{0, 0};
    plan.first_row  = mkc_tb_range(0, cfg.rows_per_line - 1);
    if (kinds[index] == ERR_RD_DATA) begin
      plan.row_status[bad_row] = mkc_tb_range(1, 3);
      if (mkc_tb_percent(30)) plan.row_poison[mkc_tb_range(0, cfg.rows_per_line - 1)] = 1;
      causes.push_back($sformatf("read %0d, status %0d in row %0d", index,
                                 plan.row_status[bad_row], bad_row));
    end else begin
      plan.row_poison[bad_row] = mkc_tb_range(1, (1 << chunks_per_row) - 1);
      causes.push_back($sformatf("read %0d, poison 0x%0h in row %0d", index,
                                 plan.row_poison[bad_row], bad_row));
    end
    if (spread && index == (reverse ? count - 1 : 0)) plan.row_gap = gap + 1;
    bursts.push_back(traffic.make_full_read(stream, line, 1, 50 + index, 0));
    lines.push_back(line);
    traffic.ar_queue.push_back(bursts[index]);
  end
  foreach (lines[index]) begin
    mkc_tb_home_txn txn = null;
    for (int waited = 0; waited < 2000 && txn == null; waited++) begin
      txn = home.txn_on_line(lines[index], 0);
      if (txn == null) wait_cycles(1);
    end
    if (txn == null) begin
      mkc_tb_error($sformatf("%s: read %0d never reached the home", what, index));
      return;
    end
    txns.push_back(txn);
  end

  due = edge_count + 4;
  for (int step = 0; step < count; step++) begin
    int index = reverse ? count - 1 - step : step;
    if (step > 0) due += spread ? 1 : order_gap(step, gap);
    release_held_line(lines[index], FAB_OK, due, what);
  end
  wait_quiet();

  foreach (txns[index]) begin
    longint last = order_last_flit(txns[index].tag);
    if (last < 0) mkc_tb_error($sformatf("%s: no flit of read %0d was seen", what, index));
    order_expect(events, kinds[index], bursts[index].stream, 1, txns[index].tag, lines[index],
                 last, last, $sformatf("%s, tag %0d", causes[index], txns[index].tag));
  end
  log_order_check(what, events, start_counts);
endtask

task automatic test_log_order_read_flits();
  int round = 0;
  start_up();
  for (int count = 2; count <= 3; count++) begin
    for (int gap = 1; gap <= 4; gap++) begin
      for (int reverse = 0; reverse < 2; reverse++) begin
        order_read_round(round++, count, gap, reverse);
      end
    end
  end
  log_order_report("log_order_read_flits");
  check_counters();
endtask

// TIMEOUTS
// With S_TIMEOUT = 1 a tracker whose request is first at the port in cycle t0 times out in
// cycles t0 + 256 to t0 + 768 + N + 2. The first tracker of a round sends its request early
// enough that this window closes before the second and third open, so its record must come
// first. The second and third send theirs 1 to 4 cycles apart, so their windows overlap and
// either order is allowed. Causes: a write with no data-buffer grant, a write whose completion
// is late, a read with no flit, and a read refused with its credit grant held back.
localparam int ORDER_TIMEOUT_TICKS = 1;

task automatic order_timeout_start(bit is_write, int cause, int stream, longint line, int id,
                                   int far, output mkc_tb_burst burst);
  mkc_tb_home_plan plan;
  if (is_write && cause == 0) begin
    plan = fabric_plan(line, 1);
    plan.grant_delay = far;
  end else if (is_write) begin
    home.wr_latency_line[line] = far;
  end else if (cause == 0) begin
    home.rd_latency_line[line] = far;
  end else begin
    fabric_refused_read(stream, line, id, 2, far, burst);
    return;
  end
  burst = is_write ? traffic.make_full_write(stream, line, 1, id, 0) :
      traffic.make_full_read(stream, line, 1, id, 0);
  if (is_write) traffic.aw_queue.push_back(burst);
  else traffic.ar_queue.push_back(burst);
endtask

task automatic order_timeout_round(int round, bit is_write, bit reverse, int gap);
  int                   trackers = is_write ? NUM_WR_TRACKERS : NUM_RD_TRACKERS;
  int                   width = 256 * 2 + trackers + 2;
  int                   far = 256 * (ORDER_TIMEOUT_TICKS + 2) + trackers + 2 + 150;
  int                   kind = is_write ? int'(ERR_WR_TIMEOUT) : int'(ERR_RD_TIMEOUT);
  int                   causes[3];
  int                   streams[$];
  mkc_tb_burst          bursts[3];
  mkc_tb_order_event_t  events[$];
  mkc_tb_order_counts_t start_counts;
  string                cause_names[2][2] = '{
      '{"read without a flit", "read refused, credit grant late"},
      '{"write without a grant", "write with a late completion"}
  };
  string                what = $sformatf("%s timeout round %0d (gap %0d%s)",
                                         is_write ? "write" : "read", round, gap,
                                         order_flag(reverse, ", causes swapped"));
  causes = '{reverse, !reverse, reverse};

  order_round_start(what, start_counts);
  for (int index = 0; index < 3; index++) begin
    int stream = (round + index) % NUM_STREAMS;
    if (index == 1) begin
      longint opens = bursts[0].ops[0].req_cycle + width + 2;
      while (edge_count < opens) wait_cycles(1);

      // With one stream the first timeout contains it, and it is re-enabled before the next
      // writes, more than 16 cycles after the failure.
      if (is_write && stream == (round % NUM_STREAMS)) begin
        bit reached;
        wait_stream_state(stream, STREAM_CONTAINED, 0, 100, reached);
        if (!reached) mkc_tb_error($sformatf("%s: stream %0d not contained", what, stream));
        wait_cycles(20);
        stream_command(stream, 2);
        wait_cycles(4);
      end
    end else if (index == 2) begin
      wait_cycles(gap);
    end
    if (is_write) order_add_stream(streams, stream);
    order_timeout_start(is_write, causes[index], stream, fresh_line(), 70 + index, far,
                        bursts[index]);
    if (index == 0) fabric_wait_request(bursts[0].ops[0], what, 2000);
  end
  wait_quiet();

  foreach (bursts[index]) begin
    mkc_tb_line_op op = bursts[index].ops[0];
    order_expect(events, kind, op.stream, 1, op.tag, op.line_addr,
                 op.req_cycle + 256 * ORDER_TIMEOUT_TICKS, op.req_cycle + width + 256 *
                 ORDER_TIMEOUT_TICKS, $sformatf("%s %0d, tag %0d, request in cycle %0d",
                                                cause_names[is_write][causes[index]], index,
                                                op.tag, op.req_cycle));
    if (is_write && !op.aborted) mkc_tb_error($sformatf("%s: write %0d did not abort", what, index));
    if (!is_write && !op.rerror) mkc_tb_error($sformatf("%s: read %0d was not SLVERR", what, index));
  end
  log_order_check(what, events, start_counts);
  order_recover(streams, what);
endtask

task automatic test_log_order_timeouts();
  int round = 0;
  start_up();
  for (int stream = 0; stream < NUM_STREAMS; stream++) set_timeout(stream, ORDER_TIMEOUT_TICKS);
  for (int is_write = 0; is_write < 2; is_write++) begin
    for (int reverse = 0; reverse < 2; reverse++) begin
      order_timeout_round(round++, is_write, reverse, mkc_tb_range(1, 4));
    end
  end
  log_order_report("log_order_timeouts");
  check_counters();
endtask

// OUT-OF-RANGE STREAMS
// AWs and ARs with a stream number of NUM_STREAMS or more are accepted 0 to 4 cycles apart,
// AW first or AR first. Each carries its own out-of-range number, which its record must name.
// An AW and an AR of one cycle may be logged in either order.
task automatic order_range_round(int round, int count, int gap, bit read_first);
  mkc_tb_burst          bursts[$];
  mkc_tb_order_event_t  events[$];
  mkc_tb_order_counts_t start_counts;
  int                   spare = 32 - NUM_STREAMS;
  string                what = $sformatf("stream range round %0d (%0d bursts, gap %0d, %s first)",
                                         round, count, gap, read_first ? "AR" : "AW");

  order_round_start(what, start_counts);
  for (int index = 0; index < count; index++) begin
    int          stream = NUM_STREAMS + (round * 3 + index) % spare;
    bit          is_read = (index % 2 == 0) == read_first;
    mkc_tb_burst burst = is_read ? traffic.make_full_read(stream, fresh_line(), 1, 80 + index, 0) :
        traffic.make_full_write(stream, fresh_line(), 1, 80 + index, 0);
    if (index > 0) wait_cycles(order_gap(index, gap));
    bursts.push_back(burst);
    if (is_read) traffic.ar_queue.push_back(burst);
    else traffic.aw_queue.push_back(burst);
  end
  wait_quiet();

  foreach (bursts[index]) begin
    if (bursts[index].addr_cycle < 0) mkc_tb_error($sformatf("%s: burst %0d not accepted", what,
                                                             index));
    order_expect(events, ERR_STREAM_RANGE, bursts[index].stream, 0, 0, 0,
                 bursts[index].addr_cycle, bursts[index].addr_cycle, $sformatf(
                 "%s %0d, stream %0d", bursts[index].is_write ? "AW" : "AR", index,
                 bursts[index].stream));
  end
  log_order_check(what, events, start_counts);
endtask

task automatic test_log_order_stream_range();
  int round = 0;
  start_up();
  if (NUM_STREAMS > 29) begin
    mkc_tb_error("this configuration leaves too few stream numbers out of range");
    return;
  end
  for (int count = 2; count <= 3; count++) begin
    for (int gap = 1; gap <= 4; gap++) begin
      for (int read_first = 0; read_first < 2; read_first++) begin
        order_range_round(round++, count, gap, read_first);
      end
    end
  end

  // AW and AR in one cycle
  for (int read_first = 0; read_first < 2; read_first++) begin
    order_range_round(round++, 2, 0, read_first);
  end
  log_order_report("log_order_stream_range");
  check_counters();
endtask

// RECORDS WITH AND WITHOUT A TAG
// Read flit errors, whose records carry a tag and a line address, and out-of-range AWs and ARs,
// whose records carry neither, alternate 1 to 4 cycles apart, a read first or an AW or AR
// first. The order between the two types is free, and within each type it must hold.
task automatic order_mixed_round(int round, int gap, bit untagged_first);
  mkc_tb_burst          reads[$];
  mkc_tb_burst          ranges[$];
  longint               lines[$];
  mkc_tb_home_txn       txns[$];
  mkc_tb_order_event_t  events[$];
  mkc_tb_order_counts_t start_counts;
  longint               base;
  longint               offset = 0;
  int                   spare = 32 - NUM_STREAMS;
  string                what = $sformatf("mixed round %0d (gap %0d, %s first)", round, gap,
                                         untagged_first ? "untagged" : "tagged");

  order_round_start(what, start_counts);
  for (int index = 0; index < 2; index++) begin
    longint          line = fresh_line();
    mkc_tb_home_plan plan = fabric_plan(line, 0);
    plan.hold       = 1;
    plan.row_status = '{FAB_OK, FAB_OK};
    plan.row_poison = '{0, 0};
    plan.row_status[mkc_tb_range(0, cfg.rows_per_line - 1)] = mkc_tb_range(1, 3);
    reads.push_back(traffic.make_full_read(index % NUM_STREAMS, line, 1, 120 + index, 0));
    lines.push_back(line);
    traffic.ar_queue.push_back(reads[index]);
  end
  foreach (lines[index]) begin
    mkc_tb_home_txn txn = null;
    for (int waited = 0; waited < 2000 && txn == null; waited++) begin
      txn = home.txn_on_line(lines[index], 0);
      if (txn == null) wait_cycles(1);
    end
    if (txn == null) begin
      mkc_tb_error($sformatf("%s: read %0d never reached the home", what, index));
      return;
    end
    txns.push_back(txn);
  end

  // four events, alternating
  base = edge_count + 8;
  for (int step = 0; step < 4; step++) begin
    bit with_tag = (step % 2 == 0) != untagged_first;
    if (step > 0) offset += order_gap(step, gap);
    if (with_tag) begin
      release_held_line(lines[step/2], FAB_OK, base + offset, what);
    end else begin
      int          stream = NUM_STREAMS + (round * 2 + step / 2) % spare;
      mkc_tb_burst burst = (step / 2 == 0) ?
          traffic.make_full_write(stream, fresh_line(), 1, 122, 0) :
          traffic.make_full_read(stream, fresh_line(), 1, 123, 0);
      ranges.push_back(burst);
      while (edge_count < base + offset - 2) wait_cycles(1);
      if (burst.is_write) traffic.aw_queue.push_back(burst);
      else traffic.ar_queue.push_back(burst);
    end
  end
  wait_quiet();

  foreach (txns[index]) begin
    longint last = order_last_flit(txns[index].tag);
    order_expect(events, ERR_RD_DATA, reads[index].stream, 1, txns[index].tag, lines[index], last,
                 last, $sformatf("read %0d with a bad flit, tag %0d", index, txns[index].tag));
  end
  foreach (ranges[index]) begin
    order_expect(events, ERR_STREAM_RANGE, ranges[index].stream, 0, 0, 0,
                 ranges[index].addr_cycle, ranges[index].addr_cycle, $sformatf(
                 "%s, stream %0d", ranges[index].is_write ? "AW" : "AR", ranges[index].stream));
  end
  log_order_check(what, events, start_counts);
endtask

task automatic test_log_order_mixed();
  int round = 0;
  start_up();
  if (NUM_STREAMS > 29) begin
    mkc_tb_error("this configuration leaves too few stream numbers out of range");
    return;
  end
  for (int gap = 1; gap <= 4; gap++) begin
    for (int untagged_first = 0; untagged_first < 2; untagged_first++) begin
      for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
        order_mixed_round(round++, gap, untagged_first);
      end
    end
  end
  log_order_report("log_order_mixed");
  check_counters();
endtask

`ifdef MKC_TB_RAM_INJECT
// Flip bits of one stored row: two in one chunk for a double-bit error, one for a single.
function automatic void order_flip_bits(bit double_error, int chunk, output int bit_a,
                                        output int bit_b);
  bit_a = chunk * 64 + mkc_tb_range(0, 31);
  bit_b = double_error ? chunk * 64 + 32 + mkc_tb_range(0, 31) : -1;
endfunction

// WRITE BUFFER ERRORS
// Full writes on fresh lines each carry one flip in one row of the write buffer, a double-bit
// error (ERR_WBUF_DED, which fails the write) or a single one (EVT_WBUF_SEC). Their data-buffer
// grants are held and then sent 1 to 4 cycles apart, in age order or against it. A single-bit
// error is an event of the flit of its row. A double-bit error is taken between that flit and
// the last flit of the line, where the failure is placed.
task automatic order_wbuf_round(int round, int count, int gap, bit reverse);
  mkc_tb_burst          bursts[$];
  longint               lines[$];
  int                   kinds[$];
  int                   rows[$];
  int                   failing[$];
  mkc_tb_order_event_t  events[$];
  mkc_tb_order_counts_t start_counts;
  longint               due;
  int                   chunks_per_row = cfg.row_bytes / 8;
  bit                   shared = (round % 3 == 0) || NUM_STREAMS == 1;
  int                   first_stream = (round * 7) % NUM_STREAMS;
  string                what = $sformatf("write buffer round %0d (%0d writes, gap %0d%s)", round,
                                         count, gap, order_flag(reverse, ", youngest first"));

  order_round_start(what, start_counts);
  order_pick_kinds(count, ERR_WBUF_DED, EVT_WBUF_SEC, kinds);
  for (int index = 0; index < count; index++) begin
    longint          line = fresh_line();
    int              stream = shared ? first_stream : (first_stream + index) % NUM_STREAMS;
    int              row = mkc_tb_range(0, cfg.rows_per_line - 1);
    int              chunk = mkc_tb_range(0, chunks_per_row - 1);
    bit              double_error = kinds[index] == ERR_WBUF_DED;
    int unsigned     flips = u_dut.u_ram_inject.mkc_tb_wbuf_injected();
    int              bit_a;
    int              bit_b;
    mkc_tb_home_plan plan = fabric_plan(line, 1);
    mkc_tb_burst     burst = traffic.make_full_write(stream, line, 1, 90 + index, 0);
    plan.grant_hold = 1;
    order_flip_bits(double_error, chunk, bit_a, bit_b);
    if (double_error) begin
      ref_model.buffer_errors[burst.ops[0].uid] = line_poison_t'(1) << (row * chunks_per_row +
                                                                         chunk);
    end
    u_dut.u_ram_inject.mkc_tb_inject_wbuf(-1, row, bit_a, bit_b);
    traffic.aw_queue.push_back(burst);
    for (int waited = 0; waited < 2000; waited++) begin
      if (u_dut.u_ram_inject.mkc_tb_wbuf_injected() != flips) break;
      wait_cycles(1);
    end
    if (u_dut.u_ram_inject.mkc_tb_wbuf_injected() == flips)
      mkc_tb_error($sformatf("%s: the flip of write %0d never landed", what, index));

    // the other row of the line must not take the next flip
    wait_w_done(burst, what);
    wait_cycles(2);
    bursts.push_back(burst);
    lines.push_back(line);
    rows.push_back(row);
  end
  foreach (lines[index]) begin
    mkc_tb_home_txn txn;
    fabric_wait_home_write(lines[index], what, txn);
  end

  due = edge_count + 4;
  for (int step = 0; step < count; step++) begin
    int index = reverse ? count - 1 - step : step;
    if (step > 0) due += order_gap(step, gap);
    if (!home.release_grant(lines[index], due))
      mkc_tb_error($sformatf("%s: no grant held for write %0d", what, index));
  end
  wait_quiet();

  foreach (bursts[index]) begin
    mkc_tb_line_op op = bursts[index].ops[0];
    longint flit = order_data_flit(op.tag, rows[index]);
    longint last = order_data_flit(op.tag, cfg.rows_per_line - 1);
    string  cause = $sformatf("%s error in row %0d of write %0d, tag %0d",
                              (kinds[index] == ERR_WBUF_DED) ? "double-bit" : "single-bit",
                              rows[index], index, op.tag);
    if (flit < 0 || last < 0) mkc_tb_error($sformatf("%s: no data flit of write %0d", what, index));
    if (kinds[index] == EVT_WBUF_SEC) begin
      ref_model.expect_record(EVT_WBUF_SEC, op.stream, 1, op.tag, op.line_addr, flit, 1);
      last = flit;
    end
    order_expect(events, kinds[index], op.stream, 1, op.tag, op.line_addr, flit, last, cause);
  end
  log_order_check(what, events, start_counts);
  foreach (kinds[index]) begin
    if (kinds[index] == ERR_WBUF_DED) order_add_stream(failing, bursts[index].stream);
  end
  order_recover(failing, what);
endtask

task automatic test_log_order_write_buffer();
  int round = 0;
  start_up();
  for (int count = 2; count <= 3; count++) begin
    for (int gap = 1; gap <= 4; gap++) begin
      for (int reverse = 0; reverse < 2; reverse++) begin
        order_wbuf_round(round++, count, gap, reverse);
      end
    end
  end
  log_order_report("log_order_write_buffer");
  check_counters();
endtask

// READ BUFFER ERRORS
// Held full-line reads on fresh lines with their own IDs each carry one flip in one row of the
// read buffer, a double-bit error (ERR_RBUF_DED) or a single one (EVT_RBUF_SEC), counted per R
// beat that reads the row. The hook holds one flip at a time, so each read is released once
// the flip of the one before has landed, 1 to 4 cycles later. The row is read somewhere
// between its flit and its R beat, so that is the window of the event, and only windows
// that do not meet give an order.
task automatic order_rbuf_round(int round, int count, int gap);
  mkc_tb_burst          bursts[$];
  longint               lines[$];
  int                   kinds[$];
  int                   rows[$];
  mkc_tb_order_event_t  events[$];
  mkc_tb_order_counts_t start_counts;
  int                   chunks_per_row = cfg.row_bytes / 8;
  int                   first_stream = (round * 3) % NUM_STREAMS;
  string                what = $sformatf("read buffer round %0d (%0d reads, gap %0d)", round,
                                         count, gap);

  order_round_start(what, start_counts);
  order_pick_kinds(count, ERR_RBUF_DED, EVT_RBUF_SEC, kinds);
  for (int index = 0; index < count; index++) begin
    longint          line = fresh_line();
    mkc_tb_home_plan plan = fabric_plan(line, 0);
    mkc_tb_burst     burst = traffic.make_full_read((first_stream + index) % NUM_STREAMS, line, 1,
                                                    100 + index, 0);
    plan.hold       = 1;
    plan.row_status = '{FAB_OK, FAB_OK};
    plan.row_poison = '{0, 0};
    bursts.push_back(burst);
    lines.push_back(line);
    rows.push_back(mkc_tb_range(0, cfg.rows_per_line - 1));
    traffic.ar_queue.push_back(burst);
  end
  foreach (lines[index]) begin
    for (int waited = 0; waited < 2000 && home.txn_on_line(lines[index], 0) == null; waited++)
      wait_cycles(1);
  end

  for (int index = 0; index < count; index++) begin
    bit          double_error = kinds[index] == ERR_RBUF_DED;
    int          chunk = mkc_tb_range(0, chunks_per_row - 1);
    int unsigned flips = u_dut.u_ram_inject.mkc_tb_rbuf_injected();
    int          bit_a;
    int          bit_b;
    int          waited = 0;
    order_flip_bits(double_error, chunk, bit_a, bit_b);
    if (double_error) begin
      ref_model.read_buffer_errors[bursts[index].ops[0].uid] =
          line_poison_t'(1) << (rows[index] * chunks_per_row + chunk);
    end
    u_dut.u_ram_inject.mkc_tb_inject_rbuf(bursts[index].ops[0].tag - NUM_WR_TRACKERS, rows[index],
                                          bit_a, bit_b);
    release_held_line(lines[index], FAB_OK, edge_count + ((index == 0) ? 4 : gap), what);
    while (u_dut.u_ram_inject.mkc_tb_rbuf_injected() == flips && waited++ < 200) wait_cycles(1);
    if (u_dut.u_ram_inject.mkc_tb_rbuf_injected() == flips)
      mkc_tb_error($sformatf("%s: the flip of read %0d never landed", what, index));

    // the other row of the line must not take the next flip
    while (home.txn_on_line(lines[index], 0) != null && waited++ < 200) wait_cycles(1);
  end
  wait_quiet();

  foreach (bursts[index]) begin
    mkc_tb_line_op op = bursts[index].ops[0];
    longint beat_cycle = -1;
    longint flit = order_rxdat_cycle.exists(op.tag * 2 + rows[index]) ?
        order_rxdat_cycle[op.tag*2+rows[index]] : -1;
    if (order_r_cycles.exists(bursts[index].id) &&
        order_r_cycles[bursts[index].id].size() > rows[index])
      beat_cycle = order_r_cycles[bursts[index].id][rows[index]];
    if (beat_cycle < 0 || flit < 0) begin
      mkc_tb_error($sformatf("%s: no flit or R beat of row %0d of read %0d", what, rows[index],
                             index));
    end
    ref_model.expect_record(kinds[index], op.stream, 1, op.tag, op.line_addr, beat_cycle, 1);
    order_expect(events, kinds[index], op.stream, 1, op.tag, op.line_addr, flit, beat_cycle,
                 $sformatf("%s error in row %0d of read %0d, tag %0d",
                           (kinds[index] == ERR_RBUF_DED) ? "double-bit" : "single-bit",
                           rows[index], index, op.tag));
  end
  log_order_check(what, events, start_counts);
endtask

task automatic test_log_order_read_buffer();
  int round = 0;
  start_up();
  for (int count = 2; count <= 3; count++) begin
    for (int gap = 1; gap <= 4; gap++) begin
      for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
        order_rbuf_round(round++, count, gap);
      end
    end
  end
  log_order_report("log_order_read_buffer");
  check_counters();
endtask
`else
task automatic test_log_order_write_buffer();
  mkc_tb_error("log_order_write_buffer needs the write buffer injection hook, and this build has none");
endtask

task automatic test_log_order_read_buffer();
  mkc_tb_error("log_order_read_buffer needs the read buffer injection hook, and this build has none");
endtask
`endif

// DEVICE POISON
// WUSER poison on two or three line ops, 1 to 4 line ops apart in one INCR burst or across
// two back-to-back bursts, in row 0 or in the last row. Each such line op is one
// EVT_DEV_POISON event when it is written to the write buffer, which follows W order, so the
// records must come in line op order. The last W beat of each line op stands for its event.
task automatic order_poison_round(int round, int count, int gap, bit two_bursts);
  mkc_tb_burst          bursts[$];
  mkc_tb_line_op        poisoned[$];
  int                   poison_rows[$];
  mkc_tb_order_event_t  events[$];
  mkc_tb_order_counts_t start_counts;
  int                   positions[$];
  int                   lines_total;
  int                   chunks_per_row = cfg.row_bytes / 8;
  int                   stream = (round * 3) % NUM_STREAMS;
  string                what = $sformatf("device poison round %0d (%0d lines, gap %0d%s)", round,
                                         count, gap, order_flag(two_bursts, ", two bursts"));

  order_round_start(what, start_counts);
  positions.push_back(mkc_tb_range(0, 1));
  for (int step = 1; step < count; step++) begin
    positions.push_back(positions[step-1] + order_gap(step, gap));
  end
  lines_total = positions[count-1] + 1 + mkc_tb_range(0, 1);
  if (two_bursts) begin
    int split_at = positions[0] + 1;
    bursts.push_back(traffic.make_full_write(stream, fresh_line_run(lines_total), split_at, 110, 0));
    bursts.push_back(traffic.make_full_write((stream + 1) % NUM_STREAMS,
                                             fresh_line_run(lines_total), lines_total - split_at,
                                             111, 0));
  end else begin
    bursts.push_back(traffic.make_full_write(stream, fresh_line_run(lines_total), lines_total, 110,
                                             0));
  end

  // poison on the chosen line ops only
  begin
    int position = 0;
    int next = 0;
    foreach (bursts[index]) begin
      mkc_tb_burst burst = bursts[index];
      foreach (burst.wuser[beat]) burst.wuser[beat] = '0;
      foreach (burst.ops[op_index]) begin
        mkc_tb_line_op op = burst.ops[op_index];
        if (next < count && positions[next] == position) begin
          int row = mkc_tb_percent(50) ? 0 : cfg.rows_per_line - 1;
          int beat = op.first_beat + row;
          burst.wuser[beat] = beat_poison_t'(mkc_tb_range(1, (1 << chunks_per_row) - 1));
          poisoned.push_back(op);
          poison_rows.push_back(row);
          next++;
        end
        op.data   = '0;
        op.mask   = '0;
        op.poison = '0;
        position++;
      end
      burst.merge_write_data(cfg.row_bytes);
    end
  end
  foreach (bursts[index]) traffic.aw_queue.push_back(bursts[index]);
  wait_quiet();

  foreach (poisoned[index]) begin
    mkc_tb_line_op op = poisoned[index];
    order_expect(events, EVT_DEV_POISON, op.stream, 1, op.tag, op.line_addr, op.wdone_cycle,
                 op.wdone_cycle, $sformatf("poison in row %0d of line op %0d, tag %0d",
                                           poison_rows[index], positions[index], op.tag));
  end
  log_order_check(what, events, start_counts);
endtask

// Consecutive lines no other traffic touches
function automatic longint fresh_line_run(int count);
  longint first = fresh_line();
  for (int index = 0; index < (count + 2) / 3; index++) void'(fresh_line());
  return first;
endfunction

task automatic test_log_order_dev_poison();
  int round = 0;
  start_up();
  for (int count = 2; count <= 3; count++) begin
    for (int gap = 1; gap <= 4; gap++) begin
      for (int two_bursts = 0; two_bursts < 2; two_bursts++) begin
        order_poison_round(round++, count, gap, two_bursts);
      end
    end
  end
  log_order_report("log_order_dev_poison");
  check_counters();
endtask
