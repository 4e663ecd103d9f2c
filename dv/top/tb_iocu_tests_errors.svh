// ERROR TEST SETUP
function automatic void configure_error_test();
  case (cfg.test)
    "rand_errors": begin
      cfg.w_early_percent    = 10;
      cfg.poison_percent     = 5;
      cfg.cmp_error_permille = 12;
      cfg.rd_error_permille  = 8;
      cfg.rd_poison_permille = 8;
      cfg.late_cycles        = 1500;
      cfg.num_bursts         = 400;
      cfg.max_cycles         = 100000;
    end
    "retry_older", "fail_after_completed", "timeout_race", "reenable_reads", "drain_reenable",
    "relaxed_fence", "wbuf_ded", "unsplit_at_failure": begin
      cfg.aw_valid_percent = 100;
      cfg.w_valid_percent  = 100;
      cfg.ar_valid_percent = 100;
      cfg.bready_percent   = 100;
      cfg.rready_percent   = 100;
      cfg.w_lag_max        = 0;
      cfg.cpu_poll_percent = 0;
      cfg.set_wr_latency(30, 40);
      cfg.set_rd_latency(30, 40);
      cfg.credit_grant_min = 150;
      cfg.credit_grant_max = 180;
    end
    "split_abort_flag": begin
      cfg.cpu_poll_percent = 100;
      cfg.set_wr_latency(200, 240);
    end
    default: ;
  endcase
endfunction

// REGISTER HELPERS
longint fresh_line_next;
int log_popped;
bit service_stop;
bit service_running;
longint contained_since[MAX_STREAMS];

function automatic int stream_block(int stream);
  return int'(REG_STREAM_BASE) + stream * STREAM_STRIDE;
endfunction

// Lines no other traffic of the run touches
function automatic longint fresh_line();
  if (fresh_line_next == 0) fresh_line_next = traffic.base_line + 24'h300000;
  fresh_line_next += 3;
  return fresh_line_next;
endfunction

task automatic set_timeout(int stream, int ticks);
  bit     slverr;
  longint access_cycle;
  apb_write(stream_block(stream) + int'(SREG_TIMEOUT), 32'(ticks), 4'hF, slverr, access_cycle);
  if (slverr) mkc_tb_error($sformatf("APB write of S_TIMEOUT[%0d] got PSLVERR", stream));
  ref_model.note_timeout(stream, ticks, access_cycle);
endtask

// kind 1 drain, 2 re-enable, 3 both bits
task automatic stream_command(int stream, int kind);
  bit     slverr;
  longint access_cycle;
  apb_write(stream_block(stream) + int'(SREG_CMD), 32'(kind), 4'hF, slverr, access_cycle);
  if (slverr) mkc_tb_error($sformatf("APB write of S_CMD[%0d] got PSLVERR", stream));
  ref_model.note_command(stream, (kind == 1) ? 1 : 2, access_cycle);
endtask

task automatic write_register(int address, logic [31:0] value, string name);
  bit     slverr;
  longint access_cycle;
  apb_write(address, value, 4'hF, slverr, access_cycle);
  if (slverr) mkc_tb_error($sformatf("APB write of %s got PSLVERR", name));
endtask

task automatic read_register(int address, output logic [31:0] value);
  bit slverr;
  apb_read(address, value, slverr);
  if (slverr) mkc_tb_error($sformatf("APB read of 0x%03h got PSLVERR", address));
endtask

// The state must be one the model allows in the access cycle.
task automatic read_stream_status(int stream, output int state, output bit idle, output int count);
  logic [31:0] value;
  bit          slverr;
  longint      access_cycle;
  bit [2:0]    allowed;
  apb_access(0, stream_block(stream) + int'(SREG_STATUS), '0, 4'h0, value, slverr, access_cycle);
  state   = int'(value[1:0]);
  idle    = value[4];
  count   = int'(value[31:16]);
  allowed = ref_model.stream_states_at(stream, access_cycle);
  if (slverr || state > 2 || !allowed[state] || value[15:5] != 0 || value[3:2] != 0) begin
    mkc_tb_error($sformatf(
                 "S_STATUS[%0d] reads 0x%08h in cycle %0d, allowed states %b",
                 stream,
                 value,
                 access_cycle,
                 allowed
                 ));
  end

  // The idle bit may lag by 4 cycles, so only bursts accepted 5 or more cycles ago count.
  if (idle) begin
    mkc_tb_burst waiting = ref_model.open_burst(stream, access_cycle - 5);
    if (waiting != null) begin
      mkc_tb_error($sformatf(
                   "S_STATUS[%0d] reads idle in cycle %0d while %s (AW or AR cycle %0d) has no response",
                   stream,
                   access_cycle,
                   waiting.describe(),
                   waiting.addr_cycle
                   ));
    end
  end
endtask

task automatic wait_stream_state(int stream, int wanted, bit want_idle, int limit,
                                 output bit reached);
  int state;
  bit idle;
  int count;
  reached = 0;
  for (int tries = 0; tries < limit; tries++) begin
    read_stream_status(stream, state, idle, count);
    if (state == wanted && (idle || !want_idle)) begin
      reached = 1;
      return;
    end
    wait_cycles(6);
  end
endtask

// Pops every record and checks it against the events the model expects.
task automatic drain_log();
  logic [31:0] status;
  logic [31:0] head[3];
  for (int guard = 0; guard < 64; guard++) begin
    mkc_tb_log_record record;
    read_register(int'(REG_LOG_STATUS), status);
    if (status[15:8] > 16 || status[0] != (status[15:8] != 0) || status[7:1] != 0 || status[31:16] != 0) begin
      mkc_tb_error($sformatf("LOG_STATUS reads 0x%08h", status));
    end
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
    if (head[0][7:4] != 0 || head[0][15:13] != 0 || head[0][23:17] != 0 || head[2][31:10] != 0) begin
      mkc_tb_error(
          $sformatf(
          "log record with reserved bits set: 0x%08h 0x%08h 0x%08h", head[0], head[1], head[2]));
    end
    ref_model.check_record(record);
    write_register(int'(REG_LOG_POP), 32'h1, "LOG_POP");
    log_popped++;
  end
endtask

task automatic clear_interrupts();
  logic [31:0] status;
  read_register(int'(REG_INT_STATUS), status);
  if (status[31:16] != 0 || status[14:13] != 0)
    mkc_tb_error($sformatf("INT_STATUS reads 0x%08h", status));
  if (status != 0) write_register(int'(REG_INT_CLEAR), status, "INT_CLEAR");
endtask

// Counters against the model, once the run is quiet and the log has been read out.
task automatic check_counters();
  logic [31:0] value;
  logic [31:0] overflow;
  logic [31:0] log_status;
  longint      total = 0;
  string       text = "";
  for (int kind = 0; kind < NUM_ERR_TYPES; kind++) begin
    int low  = ref_model.count_exact[kind];
    int high = low + ref_model.count_possible[kind];
    read_register(int'(REG_COUNTER_BASE) + 4 * kind, value);
    total += value;
    text = {text, $sformatf(" %0d:%0d(%0d-%0d)", kind, value, low, high)};
    if (value < low || value > high) begin
      mkc_tb_error($sformatf("COUNTER[%0d] is %0d, expected %0d to %0d", kind, value, low, high));
    end
  end
  read_register(int'(REG_LOG_OVERFLOW), overflow);
  read_register(int'(REG_LOG_STATUS), log_status);
  if (total != log_popped + log_status[15:8] + overflow) begin
    mkc_tb_error($sformatf(
                 "counters sum to %0d, but %0d records were popped, %0d wait and %0d were lost",
                 total,
                 log_popped,
                 log_status[15:8],
                 overflow
                 ));
  end
  mkc_tb_note($sformatf("counters, seen(expected):%s", text));
  if (ref_model.records_missing() > overflow) begin
    mkc_tb_error($sformatf(
                 "%0d expected records never reached the log, LOG_OVERFLOW is %0d",
                 ref_model.records_missing(),
                 overflow
                 ));
  end
  for (int stream = 0; stream < NUM_STREAMS; stream++) begin
    int low  = ref_model.stream_errors_exact[stream];
    int high = low + ref_model.stream_errors_possible[stream];
    read_register(stream_block(stream) + int'(SREG_ERR_COUNT), value);
    if (value < low || value > high) begin
      mkc_tb_error($sformatf(
                   "S_ERR_COUNT[%0d] is %0d, expected %0d to %0d", stream, value, low, high));
    end
  end
  mkc_tb_note($sformatf(
              "log: %0d records popped, %0d lost, counters sum %0d", log_popped, overflow, total));
endtask

// ERROR SERVICE
// Software as a driver would run it: read the log, clear the status and re-enable contained
// streams, after the idle bit if it comes within the limit and without it otherwise.
task automatic error_service(int streams, int idle_limit);
  service_running = 1;
  apb_polling     = 1;
  for (int stream = 0; stream < MAX_STREAMS; stream++) contained_since[stream] = -1;
  while (!service_stop) begin
    for (int waited = 0; waited < 150 && !irq && !service_stop; waited++) wait_cycles(1);
    drain_log();
    clear_interrupts();
    for (int stream = 0; stream < streams; stream++) begin
      int state;
      bit idle;
      int count;
      read_stream_status(stream, state, idle, count);
      if (state == STREAM_NORMAL) begin
        contained_since[stream] = -1;
        continue;
      end
      if (contained_since[stream] < 0) contained_since[stream] = edge_count;
      if (idle || edge_count - contained_since[stream] > idle_limit) begin
        if (!idle) mkc_tb_note($sformatf("stream %0d re-enabled before it went idle", stream));
        stream_command(stream, 2);
        contained_since[stream] = -1;
      end
    end
  end
  apb_polling     = 0;
  service_running = 0;
endtask

task automatic stop_error_service();
  service_stop = 1;
  while (service_running) wait_cycles(1);
  service_stop = 0;
endtask

// RANDOM ERROR TRAFFIC
// Completion errors, read errors and poison, device poison and late responses across many
// streams in both B modes. Timeouts are short so late responses land after them. +range=P
// sends P% of the bursts to a stream number out of range. With +drop_lines=N, N single-line bursts on lines of their own lose their response, each with an
// ID of its own because a late-mode B behind a lost completion never comes.
task automatic test_rand_errors();
  int streams = (NUM_STREAMS < 16) ? NUM_STREAMS : 16;
  int drop_lines = 0;
  void'($value$plusargs("drop_lines=%d", drop_lines));
  start_up();
  for (int stream = 0; stream < streams; stream++) begin
    set_timeout(stream, 2);
    write_late_mode(stream, $urandom_range(1));
  end
  traffic.use_streams(streams);
  void'($value$plusargs("range=%d", traffic.out_of_range_percent));
  fork
    error_service(streams, 3000);
  join_none
  start_random(cfg.num_bursts);
  for (int count = 0; count < drop_lines; count++) begin
    longint line = fresh_line();
    int     stream = $urandom_range(streams - 1);
    int     id = 1000 + count;
    wait_cycles(mkc_tb_range(100, 600));
    home.drop_line[line] = 1;
    if (count % 2 == 0) traffic.aw_queue.push_back(traffic.make_full_write(stream, line, 1, id, 0));
    else traffic.ar_queue.push_back(traffic.make_full_read(stream, line, 1, id, 0));
  end
  wait_quiet();
  stop_error_service();
  drain_log();
  clear_interrupts();
  check_counters();
  if (irq) mkc_tb_error("irq high after every status bit was cleared");
endtask

// RETRIED WRITE OLDER THAN COMPLETED SUCCESSORS
// The oldest write of a stream is refused and its credit grant comes late, so its successors
// hold OK completions before it is resent. They must wait and commit after it in order.
task automatic test_retry_older();
  start_up();
  for (int round = 0; round < 6; round++) begin
    int          stream = round % ((NUM_STREAMS < 4) ? NUM_STREAMS : 4);
    int          count  = 2 + round % 3;
    mkc_tb_burst older;
    mkc_tb_burst successors[$];
    longint      line = fresh_line();
    int          retries_before = home.retries;
    write_late_mode(stream, round % 2);
    home.refuse_line[line] = 1;
    older = traffic.make_full_write(stream, line, 1, 5, 0);
    traffic.aw_queue.push_back(older);
    for (int index = 0; index < count; index++) begin
      mkc_tb_burst successor = traffic.make_full_write(
          stream,
          fresh_line(),
          1 + index % 2,
          (index == 0) ? 5 : 6 + index,
          round == 5 && index == 1
      );
      successors.push_back(successor);
      traffic.aw_queue.push_back(successor);
    end
    wait_quiet();
    if (home.retries == retries_before)
      mkc_tb_error($sformatf("round %0d: the oldest write was not refused", round));
    if (!older.ops[0].committed)
      mkc_tb_error($sformatf("round %0d: the retried write did not commit", round));
    foreach (successors[index]) begin
      foreach (successors[index].ops[position]) begin
        mkc_tb_line_op op = successors[index].ops[position];
        if (op.cmp_cycle < 0 || op.cmp_cycle >= older.ops[0].cmp_cycle) begin
          mkc_tb_error($sformatf(
                       "round %0d: %s had no completion before the retried write (cycle %0d against %0d)",
                       round,
                       op.describe(),
                       op.cmp_cycle,
                       older.ops[0].cmp_cycle
                       ));
        end
        if (!op.committed)
          mkc_tb_error($sformatf("round %0d: %s did not commit", round, op.describe()));
        if (!op.relaxed && op.ack_cycle <= older.ops[0].ack_cycle) begin
          mkc_tb_error($sformatf(
                       "round %0d: %s committed in cycle %0d, before the retried write in cycle %0d",
                       round,
                       op.describe(),
                       op.ack_cycle,
                       older.ops[0].ack_cycle
                       ));
        end
      end
    end
    mkc_tb_note($sformatf(
                "round %0d: retried write completed in cycle %0d, %0d successors waited, commit in cycle %0d",
                round,
                older.ops[0].cmp_cycle,
                count,
                older.ops[0].ack_cycle
                ));
  end
endtask

// FAILURE AFTER EVERY SUCCESSOR HAS COMPLETED
// The oldest write fails once every younger write of its stream holds an OK completion. The
// stream is then checked through its registers, the log, the counters and the interrupt, and
// re-enabled once idle. The last round adds a second failure while the stream is contained.
task automatic test_fail_after_completed();
  start_up();
  for (int round = 0; round < 4; round++) begin
    int          stream = (round * 3) % NUM_STREAMS;
    int          kind   = (round % 2 == 0) ? int'(ERR_WR_CMP_DATA) : int'(ERR_WR_CMP_NONDATA);
    bit          second = (round == 3);
    mkc_tb_burst failing;
    mkc_tb_burst successors[$];
    mkc_tb_burst refused_write;
    mkc_tb_burst refused_read;
    longint      line = fresh_line();
    longint      failure_cycle;
    logic [31:0] counter_before[NUM_ERR_TYPES];
    logic [31:0] errors_before;
    logic [31:0] value;
    int          expected_records = second ? 2 : 1;
    bit          reached;
    int          state;
    bit          idle;
    int          count;
    for (int index = 0; index < NUM_ERR_TYPES; index++) begin
      read_register(int'(REG_COUNTER_BASE) + 4 * index, counter_before[index]);
    end
    read_register(stream_block(stream) + int'(SREG_ERR_COUNT), errors_before);
    write_late_mode(stream, round % 2);

    // traffic
    home.cmp_status_line[line] = (kind == int'(ERR_WR_CMP_DATA)) ? FAB_DATA_ERR : FAB_NONDATA_ERR;
    home.wr_latency_line[line] = 200;
    failing = traffic.make_full_write(stream, line, 1, 9, 0);
    traffic.aw_queue.push_back(failing);
    for (int index = 0; index < 4; index++) begin
      mkc_tb_burst successor = traffic.make_full_write(stream, fresh_line(), 1, 10 + index % 2, 0);
      if (second && index == 3) begin
        home.cmp_status_line[successor.ops[0].line_addr] = FAB_NONDATA_ERR;
        home.wr_latency_line[successor.ops[0].line_addr] = 300;
      end
      successors.push_back(successor);
      traffic.aw_queue.push_back(successor);
    end
    while (failing.ops[0].cmp_cycle < 0) wait_cycles(1);
    failure_cycle = failing.ops[0].cmp_cycle;
    foreach (successors[index]) begin
      mkc_tb_line_op op = successors[index].ops[0];
      if (second && index == 3) continue;
      if (op.cmp_cycle < 0 || op.cmp_cycle >= failure_cycle) begin
        mkc_tb_error($sformatf(
                     "round %0d: %s had no completion before the failure in cycle %0d",
                     round,
                     op.describe(),
                     failure_cycle
                     ));
      end
    end

    // requests after F + 4 are answered without the fabric
    while (edge_count < failure_cycle + 5) wait_cycles(1);
    refused_write = traffic.make_full_write(stream, fresh_line(), 1, 9, 0);
    refused_read  = traffic.make_full_read(stream, line, 1, 9, 0);
    traffic.aw_queue.push_back(refused_write);
    traffic.ar_queue.push_back(refused_read);
    read_stream_status(stream, state, idle, count);
    if (state != STREAM_CONTAINED)
      mkc_tb_error($sformatf("round %0d: S_STATUS[%0d] state %0d after F + 4", round, stream, state
                   ));
    wait_quiet();
    if (!refused_write.no_fabric || !refused_read.no_fabric) begin
      mkc_tb_error($sformatf("round %0d: requests after F + 4 were not accepted after F + 4", round
                   ));
    end
    foreach (successors[index]) begin
      if (successors[index].ops[0].committed) begin
        mkc_tb_note($sformatf(
                    "round %0d: %s committed in cycle %0d, failure in cycle %0d",
                    round,
                    successors[index].ops[0].describe(),
                    successors[index].ops[0].ack_cycle,
                    failure_cycle
                    ));
      end
    end

    // registers, log, counters and interrupt
    wait_stream_state(stream, STREAM_CONTAINED, 1, 200, reached);
    if (!reached)
      mkc_tb_error($sformatf(
                   "round %0d: stream %0d never became idle while contained", round, stream));
    read_stream_status(stream, state, idle, count);
    if (count != errors_before + expected_records) begin
      mkc_tb_error($sformatf(
                   "round %0d: S_STATUS error count %0d, expected %0d",
                   round,
                   count,
                   errors_before + expected_records
                   ));
    end
    read_register(stream_block(stream) + int'(SREG_ERR_COUNT), value);
    if (value != errors_before + expected_records) begin
      mkc_tb_error($sformatf(
                   "round %0d: S_ERR_COUNT[%0d] %0d, expected %0d",
                   round,
                   stream,
                   value,
                   errors_before + expected_records
                   ));
    end
    for (int index = 0; index < NUM_ERR_TYPES; index++) begin
      int added = 0;
      if (index == kind) added++;
      if (second && index == int'(ERR_WR_CMP_NONDATA)) added++;
      read_register(int'(REG_COUNTER_BASE) + 4 * index, value);
      if (value != counter_before[index] + added) begin
        mkc_tb_error($sformatf(
                     "round %0d: COUNTER[%0d] %0d, expected %0d",
                     round,
                     index,
                     value,
                     counter_before[index] + added
                     ));
      end
    end
    check_interrupt_registers(round, kind, second);
    read_register(int'(REG_LOG_STATUS), value);
    if (value != {16'h0, 8'(expected_records), 8'h1}) begin
      mkc_tb_error(
          $sformatf(
          "round %0d: LOG_STATUS 0x%08h with %0d records expected", round, value, expected_records
          ));
    end
    check_head(round, kind, stream, failing.ops[0]);
    write_register(int'(REG_LOG_POP), $urandom(), "LOG_POP");
    log_popped++;
    if (second) begin
      check_head(round, ERR_WR_CMP_NONDATA, stream, successors[3].ops[0]);
      write_register(int'(REG_LOG_POP), 32'h0, "LOG_POP");
      log_popped++;
    end
    expect_read(int'(REG_LOG_STATUS), 32'h0, 0, "LOG_STATUS after the pops");
    expect_read(int'(REG_LOG_HEAD0), 32'h0, 0, "LOG_HEAD0 of an empty log");
    expect_read(int'(REG_LOG_HEAD1), 32'h0, 0, "LOG_HEAD1 of an empty log");
    expect_read(int'(REG_LOG_HEAD2), 32'h0, 0, "LOG_HEAD2 of an empty log");
    write_register(int'(REG_LOG_POP), 32'h1, "LOG_POP of an empty log");
    expect_read(int'(REG_LOG_STATUS), 32'h0, 0, "LOG_STATUS after popping an empty log");

    // drain is ignored while contained, re-enable with both bits set is taken
    stream_command(stream, 1);
    wait_cycles(4);
    read_stream_status(stream, state, idle, count);
    if (state != STREAM_CONTAINED)
      mkc_tb_error($sformatf("round %0d: drain moved a contained stream to %0d", round, state));
    stream_command(stream, 3);
    wait_cycles(4);
    read_stream_status(stream, state, idle, count);
    if (state != STREAM_NORMAL || !idle) begin
      mkc_tb_error(
          $sformatf(
          "round %0d: stream %0d state %0d idle %0d after re-enable", round, stream, state, idle));
    end

    // the stream works again
    traffic.aw_queue.push_back(traffic.make_full_write(stream, line, 1, 9, 0));
    traffic.ar_queue.push_back(traffic.make_full_read(stream, line, 1, 9, 0));
    wait_quiet();
  end
endtask

task automatic check_head(int round, int kind, int stream, mkc_tb_line_op op);
  mkc_tb_log_record expected = new();
  expected.kind      = kind;
  expected.stream    = stream;
  expected.tag_valid = 1;
  expected.tag       = op.tag;
  expected.line_addr = op.line_addr;
  expect_read(int'(REG_LOG_HEAD0), {8'(op.tag), 7'h0, 1'b1, 3'h0, 5'(stream), 4'h0, 4'(kind)}, 0,
              $sformatf("LOG_HEAD0 in round %0d", round));
  expect_read(int'(REG_LOG_HEAD1), op.line_addr[31:0], 0, $sformatf("LOG_HEAD1 in round %0d", round
              ));
  expect_read(int'(REG_LOG_HEAD2), {22'h0, op.line_addr[41:32]}, 0, $sformatf(
              "LOG_HEAD2 in round %0d", round));
  ref_model.check_record(expected);
endtask

// Status, mask and clear around one logged failure of the given type. A register write at the
// end of cycle X changes the bit in X + 1, and irq follows in X + 2.
task automatic check_interrupt_registers(int round, int kind, bit second);
  logic [15:0] status = 16'(1) << kind;
  if (second) status[ERR_WR_CMP_NONDATA] = 1'b1;
  expect_read(int'(REG_INT_STATUS), {16'h0, status}, 0, $sformatf("INT_STATUS in round %0d", round
              ));
  if (!irq)
    mkc_tb_error($sformatf("round %0d: irq low with INT_STATUS 0x%04h unmasked", round, status));
  irq_write(int'(REG_INT_MASK), {16'h0, INT_MASK_RESET | status}, 0, $sformatf(
            "INT_MASK covering the status in round %0d", round));
  expect_read(int'(REG_INT_STATUS), {16'h0, status}, 0, $sformatf(
              "INT_STATUS masked in round %0d", round));
  irq_write(int'(REG_INT_MASK), {16'h0, INT_MASK_RESET}, 1, $sformatf(
            "INT_MASK back to reset in round %0d", round));
  irq_write(int'(REG_INT_CLEAR), {16'h0, status & ~(16'(1) << kind)}, 1, $sformatf(
            "INT_CLEAR of the other bits in round %0d", round));
  irq_write(int'(REG_INT_CLEAR), 32'hFFFF_FFFF, 0, $sformatf(
            "INT_CLEAR of every bit in round %0d", round));
  expect_read(int'(REG_INT_STATUS), 32'h0, 0, $sformatf("INT_STATUS cleared in round %0d", round));
endtask

// irq must hold the given level from the second cycle after the write on.
task automatic irq_write(int address, logic [31:0] value, bit level, string name);
  bit     slverr;
  longint access_cycle;
  longint settled = -1;
  apb_write(address, value, 4'hF, slverr, access_cycle);
  if (slverr) mkc_tb_error($sformatf("APB write of %s got PSLVERR", name));
  for (int count = 1; count <= 12; count++) begin
    wait_cycles(1);
    if (irq == level && settled < 0) settled = access_cycle + count;
    if (irq != level) settled = -1;
  end
  if (settled < 0 || settled > access_cycle + 2) begin
    mkc_tb_error($sformatf(
                 "irq after the %s written in cycle %0d: %s",
                 name,
                 access_cycle,
                 (settled < 0) ? $sformatf(
                     "not %0d within 12 cycles", level
                 ) : $sformatf(
                     "%0d from cycle %0d, expected from cycle %0d", level, settled, access_cycle + 2
                 )
                 ));
  end
endtask

// TIMEOUT IN THE CYCLE OF ITS LATE RESPONSE
// With T = 1 the timeout fires somewhere in [t0 + 256, t0 + 768 + N + 2]. Each trial starts at
// one fixed phase of the run, so the request leaves at the same offset from a tick, and the
// home answers a chosen number of cycles after the request. A search finds the last delay the
// response wins and the first the timeout wins, then every delay around the boundary is run
// again. The cycle where the response meets the firing timeout lies on that boundary.
task automatic test_timeout_race();
  int stream = NUM_STREAMS - 1;
  int phase  = $urandom_range(255);
  start_up();
  set_timeout(stream, 1);
  write_late_mode(stream, 1);
  race_search(1, stream, phase);
  race_search(0, stream, phase);
endtask

task automatic race_search(bit is_write, int stream, int phase);
  string  name     = is_write ? "write" : "read";
  int     trackers = is_write ? NUM_WR_TRACKERS : NUM_RD_TRACKERS;
  int     low      = 200;
  int     high     = 256 * 3 + trackers + 2 + 4;
  bit     timed_out;
  int     tag;
  int     first_tag = -1;
  longint offset;
  longint first_offset = -1;
  int     boundary;
  race_trial(is_write, stream, phase, low, timed_out, tag, offset);
  if (timed_out)
    mkc_tb_error($sformatf(
                 "%s answered %0d cycles after its request timed out with T = 1", name, low));
  first_tag    = tag;
  first_offset = offset;
  race_trial(is_write, stream, phase, high, timed_out, tag, offset);
  if (!timed_out)
    mkc_tb_error($sformatf(
                 "%s answered %0d cycles after its request did not time out with T = 1", name, high
                 ));
  while (high - low > 1) begin
    int middle = (low + high) / 2;
    race_trial(is_write, stream, phase, middle, timed_out, tag, offset);
    if (tag != first_tag || offset != first_offset) begin
      mkc_tb_note($sformatf(
                  "%s trial at %0d took tag %0d at tick offset %0d, the first took tag %0d at %0d",
                  name,
                  middle,
                  tag,
                  offset,
                  first_tag,
                  first_offset
                  ));
    end
    if (timed_out) high = middle;
    else low = middle;
  end
  boundary = low;

  // every delay around the boundary, twice
  for (int pass = 0; pass < 2; pass++) begin
    for (int delay = boundary - 2; delay <= boundary + 3; delay++) begin
      race_trial(is_write, stream, phase, delay, timed_out, tag, offset);
      if (timed_out != (delay > boundary)) begin
        mkc_tb_note($sformatf(
                    "%s answered after %0d cycles %s, the boundary found was %0d (tag %0d, tick offset %0d)",
                    name,
                    delay,
                    timed_out ? "timed out" : "was not timed out",
                    boundary,
                    tag,
                    offset
                    ));
      end
    end
  end
  $display(
      "RESULT timeout_race_%s response_wins_at=%0d timeout_wins_at=%0d tag=%0d request_tick_offset=%0d",
      name, boundary, boundary + 1, first_tag, first_offset);
endtask

// One write or read on a line of its own, answered delay cycles after its request. The outcome
// at the AXI port and the log must agree.
task automatic race_trial(bit is_write, int stream, int phase, int delay, output bit timed_out,
                          output int tag, output longint offset);
  longint        line = fresh_line();
  int            kind = is_write ? int'(ERR_WR_TIMEOUT) : int'(ERR_RD_TIMEOUT);
  mkc_tb_burst   burst;
  mkc_tb_line_op op;
  logic [31:0]   count_start;
  logic [31:0]   count_end;
  bit            reached;
  read_register(int'(REG_COUNTER_BASE) + 4 * kind, count_start);
  while ((edge_count - reset_release_cycle) % 256 != phase) wait_cycles(1);
  if (is_write) begin
    home.wr_latency_line[line] = delay;
    burst = traffic.make_full_write(stream, line, 1, 40, 0);
    traffic.aw_queue.push_back(burst);
  end else begin
    home.rd_latency_line[line] = delay;
    burst = traffic.make_full_read(stream, line, 1, 41, 0);
    traffic.ar_queue.push_back(burst);
  end
  wait_quiet();
  op     = burst.ops[0];
  tag    = op.tag;
  offset = (op.req_cycle - reset_release_cycle) % 256;
  if (is_write) begin
    if (op.committed == op.aborted)
      mkc_tb_error($sformatf(
                   "write answered after %0d cycles: committed %0d aborted %0d",
                   delay,
                   op.committed,
                   op.aborted
                   ));
    timed_out = op.aborted;
    if (op.cmp_cycle - op.req_cycle != delay) begin
      mkc_tb_note($sformatf(
                  "write completion came %0d cycles after its request, %0d wanted",
                  op.cmp_cycle - op.req_cycle,
                  delay
                  ));
    end
  end else begin
    timed_out = op.rerror;
  end
  read_register(int'(REG_COUNTER_BASE) + 4 * kind, count_end);
  if (count_end - count_start != 32'(timed_out)) begin
    mkc_tb_error($sformatf(
                 "%s answered after %0d cycles %s, but COUNTER[%0d] went from %0d to %0d",
                 is_write ? "write" : "read",
                 delay,
                 timed_out ? "timed out" : "did not time out",
                 kind,
                 count_start,
                 count_end
                 ));
  end
  drain_log();
  clear_interrupts();
  if (is_write && timed_out) begin
    wait_stream_state(stream, STREAM_CONTAINED, 1, 100, reached);
    if (!reached)
      mkc_tb_error($sformatf("stream %0d not contained and idle after a write timeout", stream));
    stream_command(stream, 2);
    wait_cycles(4);
  end
endtask

// RE-ENABLE WITH READS IN FLIGHT
// Reads of a stream hold trackers when a write of the stream fails and the stream is
// re-enabled at once. They finish normally, a strict read fenced on the failed write and a read
// accepted while contained stay SLVERR, and new traffic of the stream works.
task automatic test_reenable_reads();
  start_up();
  for (int round = 0; round < 3; round++) begin
    int          stream = (round * 7) % NUM_STREAMS;
    mkc_tb_burst in_flight[$];
    mkc_tb_burst failing;
    mkc_tb_burst fenced;
    mkc_tb_burst during;
    mkc_tb_burst after_write;
    mkc_tb_burst after_read;
    longint      line = fresh_line();
    longint      failure_cycle;
    write_late_mode(stream, round % 2);
    for (int index = 0; index < 4; index++) begin
      longint      read_line = fresh_line();
      mkc_tb_burst reader;
      home.rd_latency_line[read_line] = 400;
      reader = traffic.make_full_read(stream, read_line, 1, 20 + index % 2, index % 2);
      in_flight.push_back(reader);
      traffic.ar_queue.push_back(reader);
    end
    foreach (in_flight[index]) while (in_flight[index].ops[0].req_cycle < 0) wait_cycles(1);

    home.cmp_status_line[line] = (round % 2) ? FAB_NONDATA_ERR : FAB_DATA_ERR;
    home.wr_latency_line[line] = 60;
    failing = traffic.make_full_write(stream, line, 1, 22, 0);
    traffic.aw_queue.push_back(failing);
    while (failing.addr_cycle < 0) wait_cycles(1);
    fenced = traffic.make_full_read(stream, fresh_line(), 1, 23, 0);
    traffic.ar_queue.push_back(fenced);
    while (failing.ops[0].cmp_cycle < 0) wait_cycles(1);
    failure_cycle = failing.ops[0].cmp_cycle;
    while (edge_count < failure_cycle + 5) wait_cycles(1);
    during = traffic.make_full_read(stream, fresh_line(), 1, 24, 0);
    traffic.ar_queue.push_back(during);
    while (during.addr_cycle < 0) wait_cycles(1);

    foreach (in_flight[index]) begin
      if (in_flight[index].ops[0].rlast_cycle >= 0) begin
        mkc_tb_error(
            $sformatf(
            "round %0d: %s finished before the re-enable", round, in_flight[index].describe()));
      end
    end
    stream_command(stream, 2);
    wait_cycles(4);
    after_write = traffic.make_full_write(stream, fresh_line(), 1, 25, 0);
    after_read  = traffic.make_full_read(stream, after_write.ops[0].line_addr, 1, 26, 0);
    traffic.aw_queue.push_back(after_write);
    traffic.ar_queue.push_back(after_read);
    wait_quiet();

    foreach (in_flight[index]) begin
      if (in_flight[index].ops[0].rerror)
        mkc_tb_error($sformatf(
                     "round %0d: %s in flight answered SLVERR", round, in_flight[index].describe()
                     ));
    end
    if (!fenced.ops[0].rerror)
      mkc_tb_error($sformatf(
                   "round %0d: strict read fenced on the failed write answered OKAY", round));
    if (!during.no_fabric || !during.ops[0].rerror)
      mkc_tb_error($sformatf("round %0d: read accepted while contained answered OKAY", round));
    if (!after_write.ops[0].committed)
      mkc_tb_error($sformatf("round %0d: write after the re-enable did not commit", round));
    if (after_read.ops[0].rerror)
      mkc_tb_error($sformatf("round %0d: read after the re-enable answered SLVERR", round));
    drain_log();
    clear_interrupts();
  end
endtask

// DRAIN AND RE-ENABLE
// A healthy stream is drained with writes and reads in flight. They finish normally, new
// requests answer SLVERR and nothing is logged. The stream goes idle, is re-enabled and works.
task automatic test_drain_reenable();
  start_up();
  for (int round = 0; round < 2; round++) begin
    int          stream = (round * 5) % NUM_STREAMS;
    mkc_tb_burst writes[$];
    mkc_tb_burst reads[$];
    mkc_tb_burst refused_write;
    mkc_tb_burst refused_read;
    logic [31:0] counter_before[NUM_ERR_TYPES];
    logic [31:0] errors_before;
    logic [31:0] value;
    bit          reached;
    int          state;
    bit          idle;
    int          count;
    for (int index = 0; index < NUM_ERR_TYPES; index++) begin
      read_register(int'(REG_COUNTER_BASE) + 4 * index, counter_before[index]);
    end
    read_register(stream_block(stream) + int'(SREG_ERR_COUNT), errors_before);
    write_late_mode(stream, round);

    for (int index = 0; index < 6; index++) begin
      longint      line = fresh_line();
      mkc_tb_burst burst;
      home.wr_latency_line[line] = 200;
      burst = traffic.make_full_write(stream, line, 1, 50 + index % 3, index == 4);
      writes.push_back(burst);
      traffic.aw_queue.push_back(burst);
    end
    for (int index = 0; index < 3; index++) begin
      longint      line = fresh_line();
      mkc_tb_burst burst;
      home.rd_latency_line[line] = 200;
      burst = traffic.make_full_read(stream, line, 1, 53 + index, index == 1);
      reads.push_back(burst);
      traffic.ar_queue.push_back(burst);
    end
    foreach (writes[index]) while (writes[index].ops[0].data_cycle < 0) wait_cycles(1);
    foreach (reads[index]) while (reads[index].ops[0].req_cycle < 0) wait_cycles(1);

    stream_command(stream, 1);
    wait_cycles(4);
    read_stream_status(stream, state, idle, count);
    if (state != STREAM_DRAINING || idle) begin
      mkc_tb_error($sformatf(
                   "round %0d: stream %0d state %0d idle %0d after drain with work in flight",
                   round,
                   stream,
                   state,
                   idle
                   ));
    end
    refused_write = traffic.make_full_write(stream, fresh_line(), 1, 56, 0);
    refused_read  = traffic.make_full_read(stream, fresh_line(), 1, 57, 0);
    traffic.aw_queue.push_back(refused_write);
    traffic.ar_queue.push_back(refused_read);
    wait_quiet();

    foreach (writes[index]) begin
      if (!writes[index].ops[0].committed)
        mkc_tb_error($sformatf(
                     "round %0d: %s in flight did not commit", round, writes[index].describe()));
    end
    foreach (reads[index]) begin
      if (reads[index].ops[0].rerror)
        mkc_tb_error($sformatf(
                     "round %0d: %s in flight answered SLVERR", round, reads[index].describe()));
    end
    if (!refused_write.no_fabric || !refused_read.no_fabric) begin
      mkc_tb_error($sformatf(
                   "round %0d: requests after the drain were not answered without the fabric", round
                   ));
    end

    wait_stream_state(stream, STREAM_DRAINING, 1, 100, reached);
    if (!reached)
      mkc_tb_error($sformatf("round %0d: drained stream %0d never became idle", round, stream));
    expect_read(int'(REG_INT_STATUS), 32'h0, 0, $sformatf(
                "INT_STATUS after a drain in round %0d", round));
    expect_read(int'(REG_LOG_STATUS), 32'h0, 0, $sformatf(
                "LOG_STATUS after a drain in round %0d", round));
    for (int index = 0; index < NUM_ERR_TYPES; index++) begin
      expect_read(int'(REG_COUNTER_BASE) + 4 * index, counter_before[index], 0, $sformatf(
                  "COUNTER[%0d] after a drain", index));
    end
    expect_read(stream_block(stream) + int'(SREG_ERR_COUNT), errors_before, 0,
                "S_ERR_COUNT after a drain");
    if (irq) mkc_tb_error($sformatf("round %0d: irq high after a drain", round));

    stream_command(stream, round == 0 ? 2 : 3);
    wait_cycles(4);
    read_stream_status(stream, state, idle, count);
    if (state != STREAM_NORMAL || !idle) begin
      mkc_tb_error(
          $sformatf(
          "round %0d: stream %0d state %0d idle %0d after re-enable", round, stream, state, idle));
    end
    begin
      mkc_tb_burst again_write = traffic.make_full_write(stream, fresh_line(), 2, 58, 0);
      mkc_tb_burst again_read  = traffic.make_full_read(stream, again_write.ops[1].line_addr, 1, 59, 0);
      traffic.aw_queue.push_back(again_write);
      traffic.ar_queue.push_back(again_read);
      wait_quiet();
      if (!again_write.ops[0].committed || !again_write.ops[1].committed || again_read.ops[0].rerror) begin
        mkc_tb_error($sformatf("round %0d: traffic after the re-enable failed", round));
      end
    end
  end
endtask

function automatic string signed_offset(int offset);
  return (offset < 0) ? $sformatf("%0d", offset) : $sformatf("+%0d", offset);
endfunction

// FAILURE WITH A RELAXED WRITE HOLDING AN OK COMPLETION AND A FENCED STRICT READ
// The relaxed write completes delta cycles from the failing completion (cycle F). It may commit
// only with its acknowledge at the port by F + the window, and the strict read that waits on
// the failing write answers SLVERR on every beat.
task automatic test_relaxed_fence();
  int deltas[$] = '{-6, -4, -3, -2, -1, 1, 2, 3};
  start_up();
  foreach (deltas[round]) begin
    int          stream = (round * 3) % NUM_STREAMS;
    longint      line = fresh_line();
    longint      relaxed_line = fresh_line();
    longint      failure_cycle;
    mkc_tb_burst failing;
    mkc_tb_burst reader;
    mkc_tb_burst relaxed;
    bit          reached;
    home.cmp_status_line[line] = (round % 2) ? FAB_NONDATA_ERR : FAB_DATA_ERR;
    home.wr_latency_line[line] = 250;
    failing = traffic.make_full_write(stream, line, 1, 30, 0);
    traffic.aw_queue.push_back(failing);
    while (failing.addr_cycle < 0) wait_cycles(1);
    reader = traffic.make_full_read(stream, fresh_line(), 2, 31, 0);
    traffic.ar_queue.push_back(reader);
    while (failing.ops[0].req_cycle < 0) wait_cycles(1);
    failure_cycle = failing.ops[0].req_cycle + 250;
    home.wr_complete_at[relaxed_line] = failure_cycle + deltas[round];
    relaxed = traffic.make_full_write(stream, relaxed_line, 1, 32, 1);
    traffic.aw_queue.push_back(relaxed);
    wait_quiet();

    if (failing.ops[0].cmp_cycle != failure_cycle || relaxed.ops[0].cmp_cycle != failure_cycle + deltas[round]) begin
      mkc_tb_error($sformatf(
                   "round %0d: completions in cycles %0d and %0d, wanted %0d and %0d",
                   round,
                   failing.ops[0].cmp_cycle,
                   relaxed.ops[0].cmp_cycle,
                   failure_cycle,
                   failure_cycle + deltas[round]
                   ));
    end
    foreach (reader.ops[index]) begin
      if (!reader.ops[index].rerror)
        mkc_tb_error($sformatf(
                     "round %0d: fenced %s answered OKAY", round, reader.ops[index].describe()));
    end
    mkc_tb_note($sformatf(
                "relaxed write completed in cycle F%s, %s in cycle F%s",
                signed_offset(
                    deltas[round]
                ),
                relaxed.ops[0].committed ? "commit" : "abort",
                signed_offset(
                    int'(relaxed.ops[0].ack_cycle - failure_cycle)
                )
                ));
    drain_log();
    clear_interrupts();
    wait_stream_state(stream, STREAM_CONTAINED, 1, 100, reached);
    if (!reached)
      mkc_tb_error($sformatf("round %0d: stream %0d not contained and idle", round, stream));
    stream_command(stream, 2);
    wait_cycles(4);
  end
endtask

// PARTIAL WRITE WITH A WRITE BUFFER DOUBLE-BIT ERROR
// Two bits of one chunk of a partial write are flipped in the write buffer. In a chunk with a
// strobed byte the flit carries poison on it and the write fails, with F at its last data flit.
// In a chunk with no strobed byte the flips are ignored. The hook comes from the bound
// injection module, so the build must define MKC_TB_RAM_INJECT along with it.
task automatic test_wbuf_ded();
`ifdef MKC_TB_RAM_INJECT
  start_up();
  for (int round = 0; round < 4; round++) begin
    int          stream  = (round * 3) % NUM_STREAMS;
    bit          enabled = (round % 2 == 0);
    int          chunk   = enabled ? 5 : 6;
    int          chunks_per_row = cfg.row_bytes / 8;
    int          row     = chunk / chunks_per_row;
    int          bit_a   = (chunk % chunks_per_row) * 64 + mkc_tb_range(0, 31);
    int          bit_b   = bit_a + mkc_tb_range(1, 32);
    longint      line    = fresh_line();
    line_mask_t  mask    = '0;
    mkc_tb_burst partial;
    mkc_tb_burst successor;
    logic [31:0] count_start;
    logic [31:0] count_end;
    int unsigned flips_start = u_dut.u_ram_inject.mkc_tb_wbuf_injected();
    bit          reached;
    read_register(int'(REG_COUNTER_BASE) + 4 * int'(ERR_WBUF_DED), count_start);
    write_late_mode(stream, round / 2);

    // bytes 0 to 19 and 40 to 43: chunks 0 and 1 whole, 2 and 5 in part
    for (int index = 0; index < 20; index++) mask[index] = 1'b1;
    for (int index = 40; index < 44; index++) mask[index] = 1'b1;
    partial = traffic.make_full_write(stream, line, 1, 60, 0);
    foreach (partial.wstrb[beat]) begin
      partial.wstrb[beat] = '0;
      for (int lane = 0; lane < cfg.row_bytes; lane++)
      partial.wstrb[beat][lane] = mask[beat*cfg.row_bytes+lane];
      partial.wuser[beat] = '0;
    end
    partial.ops[0].mask   = '0;
    partial.ops[0].data   = '0;
    partial.ops[0].poison = '0;
    partial.merge_write_data(cfg.row_bytes);
    if (enabled) ref_model.buffer_errors[partial.ops[0].uid] = line_poison_t'(1) << chunk;
    successor = traffic.make_full_write(stream, fresh_line(), 1, 61, 0);

    u_dut.u_ram_inject.mkc_tb_inject_wbuf(-1, row, bit_a, bit_b);
    traffic.aw_queue.push_back(partial);
    traffic.aw_queue.push_back(successor);
    wait_quiet();

    if (u_dut.u_ram_inject.mkc_tb_wbuf_injected() != flips_start + 1 ||
        u_dut.u_ram_inject.mkc_tb_wbuf_last_slot() != partial.ops[0].tag) begin
      mkc_tb_error($sformatf(
                   "round %0d: the flips did not land in the slot of the partial write (tag %0d)",
                   round,
                   partial.ops[0].tag
                   ));
    end
    read_register(int'(REG_COUNTER_BASE) + 4 * int'(ERR_WBUF_DED), count_end);
    if (count_end != count_start + 32'(enabled)) begin
      mkc_tb_error($sformatf(
                   "round %0d: COUNTER[%0d] went from %0d to %0d with the error in %s chunk",
                   round,
                   ERR_WBUF_DED,
                   count_start,
                   count_end,
                   enabled ? "a strobed" : "an empty"
                   ));
    end
    if (enabled == partial.ops[0].committed) begin
      mkc_tb_error($sformatf(
                   "round %0d: the partial write %s",
                   round,
                   enabled ? "committed over a double-bit error" :
                             "did not commit with the error in an empty chunk"
                   ));
    end
    drain_log();
    clear_interrupts();
    if (enabled) begin
      wait_stream_state(stream, STREAM_CONTAINED, 1, 100, reached);
      if (!reached)
        mkc_tb_error($sformatf("round %0d: stream %0d not contained and idle", round, stream));
      stream_command(stream, 2);
      wait_cycles(4);
    end
  end
`else
  mkc_tb_error("wbuf_ded needs the write buffer injection hook, and this build has none");
`endif
endtask

// A BURST STILL WAITING TO BE SPLIT WHEN ITS STREAM FAILS
// A write burst of the stream is accepted before the failure, but its W data comes 400 cycles
// later, so it is not fully split when the older write fails. It must be marked: no line of it
// commits, the stream is not idle while it waits, and the mark holds across a re-enable made
// before the stream goes idle.
task automatic test_unsplit_at_failure();
  start_up();
  for (int round = 0; round < 4; round++) begin
    int          stream = (round * 5) % NUM_STREAMS;
    bit          early_reenable = (round >= 2);
    longint      line = fresh_line();
    longint      failure_cycle;
    mkc_tb_burst failing;
    mkc_tb_burst held;
    bit          reached;
    int          state;
    bit          idle;
    int          count;
    write_late_mode(stream, round % 2);
    home.cmp_status_line[line] = FAB_NONDATA_ERR;
    home.wr_latency_line[line] = 40;
    failing = traffic.make_full_write(stream, line, 1, 70, 0);
    held    = traffic.make_full_write(stream, fresh_line(), 3, 71, 0);
    held.w_lag = 400;
    traffic.aw_queue.push_back(failing);
    traffic.aw_queue.push_back(held);
    while (failing.ops[0].cmp_cycle < 0) wait_cycles(1);
    failure_cycle = failing.ops[0].cmp_cycle;
    if (held.addr_cycle < 0 || held.addr_cycle >= failure_cycle) begin
      mkc_tb_error($sformatf(
                   "round %0d: the held burst was accepted in cycle %0d, not before the failure in cycle %0d",
                   round,
                   held.addr_cycle,
                   failure_cycle
                   ));
    end
    while (edge_count < failure_cycle + 8) wait_cycles(1);
    read_stream_status(stream, state, idle, count);
    if (state != STREAM_CONTAINED)
      mkc_tb_error($sformatf(
                   "round %0d: stream %0d state %0d after the failure", round, stream, state));
    if (early_reenable) begin
      stream_command(stream, 2);
      wait_cycles(4);
    end
    for (int poll = 0; poll < 6; poll++) begin
      wait_cycles(40);
      read_stream_status(stream, state, idle, count);
    end
    wait_quiet();
    foreach (held.ops[index]) begin
      if (held.ops[index].committed) begin
        mkc_tb_error($sformatf(
                     "round %0d: %s, accepted before the failure in cycle %0d, committed in cycle %0d",
                     round,
                     held.ops[index].describe(),
                     failure_cycle,
                     held.ops[index].ack_cycle
                     ));
      end
    end
    drain_log();
    clear_interrupts();
    if (!early_reenable) begin
      wait_stream_state(stream, STREAM_CONTAINED, 1, 100, reached);
      if (!reached)
        mkc_tb_error($sformatf("round %0d: stream %0d not contained and idle", round, stream));
      stream_command(stream, 2);
      wait_cycles(4);
    end
    traffic.aw_queue.push_back(traffic.make_full_write(stream, fresh_line(), 1, 72, 0));
    wait_quiet();
  end
endtask

// SECOND FAILURE IN A STREAM
// W0, W1 (relaxed) and W2 of one stream hold their completions. W2 fails, W0 fails a cycle later
// and W1 completes OK a cycle after that, so W1 may commit only by F+2 of W0's failure.
task automatic test_second_failure();
  start_up();
  for (int round = 0; round < 2; round++) begin
    mkc_tb_burst writes[3];
    longint      lines[3];
    longint      due;
    for (int index = 0; index < 3; index++) begin
      lines[index] = traffic.data_line(0) + round * 8 + index;
      void'(plan_home_line(lines[index], 1, FAB_OK, -1, 1, 0));
      writes[index] = traffic.make_full_write(0, lines[index], 1, index + 1, index == 1);
      traffic.aw_queue.push_back(writes[index]);
    end
    for (int index = 0; index < 3; index++)
    wait_data_in(lines[index], $sformatf("W%0d", index));
    wait_cycles(round * 3);
    due = edge_count + 6;
    release_held_line(lines[2], FAB_DATA_ERR, due, "W2");
    release_held_line(lines[0], (round == 0) ? FAB_NONDATA_ERR : FAB_DATA_ERR, due + 1, "W0");
    release_held_line(lines[1], FAB_OK, due + 2, "W1");
    wait_quiet();
    if (writes[0].ops[0].cmp_cycle != writes[2].ops[0].cmp_cycle + 1 ||
        writes[1].ops[0].cmp_cycle != writes[0].ops[0].cmp_cycle + 1) begin
      mkc_tb_error($sformatf(
                   "completions at the port in cycles %0d, %0d, %0d, not one cycle apart from W2",
                   writes[0].ops[0].cmp_cycle,
                   writes[1].ops[0].cmp_cycle,
                   writes[2].ops[0].cmp_cycle
                   ));
    end
    mkc_tb_note($sformatf(
                "round %0d: W0 fails in %0d, W1 acknowledged in %0d with commit %0d",
                round,
                writes[0].ops[0].cmp_cycle,
                writes[1].ops[0].ack_cycle,
                writes[1].ops[0].committed
                ));
    stream_command(0, 2);
    wait_cycles(20);
  end
endtask

// TIMED-OUT LINE AHEAD OF A QUEUED OPERATION
// The home drops the answer to the first operation on the line, so its tracker times out and
// never leaves. The next operation on the line, of another stream, must still get exactly one
// response. The queued one may also time out, so either outcome is allowed for it.
task automatic test_timeout_behind_write();
  mkc_tb_burst first;
  mkc_tb_burst queued;
  longint      line = traffic.data_line(1) + 3;
  start_up();
  set_timeout(1, 1);
  set_timeout(2, 1);
  void'(plan_home_line(line, 1, -1, -1, 0, 1));
  first = traffic.make_full_write(1, line, 1, 1, 0);
  traffic.aw_queue.push_back(first);
  wait_request(first.ops[0], "write W0");
  queued = traffic.make_full_read(2, line, 1, 2, 0);
  traffic.ar_queue.push_back(queued);
  wait_accepted(queued, "read R");
  queued.ops[0].timeout_possible = 1;
  queued.ops[0].may_error        = 1;
  wait_quiet();
  mkc_tb_note(
      $sformatf(
      "read R answered in cycle %0d, request %0d", queued.resp_cycle, queued.ops[0].req_cycle));
endtask

task automatic test_timeout_behind_read();
  mkc_tb_burst first;
  mkc_tb_burst queued;
  longint      line = traffic.data_line(1) + 5;
  start_up();
  set_timeout(1, 1);
  set_timeout(2, 1);
  write_late_mode(2, 1);
  void'(plan_home_line(line, 0, -1, -1, 0, 1));
  first = traffic.make_full_read(1, line, 1, 1, 0);
  traffic.ar_queue.push_back(first);
  wait_request(first.ops[0], "read R0");
  queued = traffic.make_full_write(2, line, 1, 2, 0);
  traffic.aw_queue.push_back(queued);
  wait_accepted(queued, "write W");
  queued.ops[0].timeout_possible = 1;
  queued.ops[0].may_drop         = 1;
  wait_quiet();
  mkc_tb_note(
      $sformatf(
      "write W answered in cycle %0d, request %0d", queued.resp_cycle, queued.ops[0].req_cycle));
endtask

// RE-ENABLE AND A DROPPED WRITE IN THE FENCE
// Write D of stream 0 waits on line L behind a read of stream 1 whose data never comes. An
// older write of stream 0 fails, D is dropped, stream 0 is re-enabled at once, and a new strict
// read of stream 0 on another line must complete.
task automatic test_reenable_fence();
  mkc_tb_burst slow_read;
  mkc_tb_burst older;
  mkc_tb_burst dropped;
  mkc_tb_burst fenced;
  longint      line_shared = traffic.data_line(1) + 7;
  longint      line_older  = traffic.data_line(0) + 1;
  longint      failure_cycle;
  int          slow_latency = 0;
  start_up();
  // +slow_read=N answers the read after N cycles instead of never, to see what the fence waits on
  void'($value$plusargs("slow_read=%d", slow_latency));
  set_timeout(1, (slow_latency > 0) ? 0 : 1);
  void'(plan_home_line(
      line_shared, 0, -1, (slow_latency > 0) ? slow_latency : -1, 0, slow_latency == 0
  ));
  slow_read = traffic.make_full_read(1, line_shared, 1, 1, 0);
  traffic.ar_queue.push_back(slow_read);
  wait_request(slow_read.ops[0], "read of stream 1");

  void'(plan_home_line(line_older, 1, -1, -1, 1, 0));
  older = traffic.make_full_write(0, line_older, 1, 2, 0);
  traffic.aw_queue.push_back(older);
  wait_data_in(line_older, "older write");
  dropped = traffic.make_full_write(0, line_shared, 1, 3, 0);
  traffic.aw_queue.push_back(dropped);
  wait_w_done(dropped, "write D");
  wait_cycles(10);

  release_held_line(line_older, FAB_DATA_ERR, edge_count + 2, "older write");
  wait_ack(older.ops[0], "older write");
  failure_cycle = older.ops[0].cmp_cycle;
  stream_command(0, 2);
  while (edge_count < failure_cycle + 24) wait_cycles(1);

  fenced = traffic.make_full_read(0, traffic.data_line(0) + 9, 1, 4, 0);
  traffic.ar_queue.push_back(fenced);
  wait_quiet();
  if (dropped.ops[0].req_cycle >= 0)
    mkc_tb_error("write D reached the fabric after its stream failed");
  // D is dropped before the AR, so it holds no fence and the read goes at home latency. A
  // timeout of stream 0 (64 ticks) must not be what lets it out.
  if (fenced.resp_cycle < 0 || fenced.resp_cycle > fenced.addr_cycle + 400) begin
    mkc_tb_error($sformatf(
                 "strict read accepted in cycle %0d answered in cycle %0d, more than 400 cycles later",
                 fenced.addr_cycle,
                 fenced.resp_cycle
                 ));
  end
  mkc_tb_note($sformatf(
              "failure %0d, strict read accepted %0d and answered %0d",
              failure_cycle,
              fenced.addr_cycle,
              fenced.resp_cycle
              ));
endtask

// FAILURE WHILE A BURST AND ITS FLAG ARE SPLIT
// A 48-line data burst and its flag burst of stream 0 follow a write that fails while most of the
// data lines wait for trackers. The stream is re-enabled at once; the flag must never become
// visible, then a fresh data and flag pair must.
task automatic test_split_abort_flag();
  mkc_tb_burst older;
  mkc_tb_burst data_burst;
  mkc_tb_burst flag_burst;
  longint      line_older = traffic.data_line(0) + 200;
  int          sent = 0;
  start_up();
  void'(plan_home_line(line_older, 1, -1, -1, 1, 0));
  older      = traffic.make_full_write(0, line_older, 1, 1, 0);
  data_burst = traffic.make_full_write(0, traffic.data_line(0), 48, 2, 0);
  flag_burst = traffic.make_full_write(0, traffic.flag_line(0), 1, 3, 0);
  make_flag(flag_burst, data_burst);
  traffic.aw_queue.push_back(older);
  traffic.aw_queue.push_back(data_burst);
  traffic.aw_queue.push_back(flag_burst);
  wait_data_in(line_older, "older write");
  wait_request(data_burst.ops[4], "data line 4");
  foreach (data_burst.ops[position]) if (data_burst.ops[position].req_cycle >= 0) sent++;
  if (sent >= data_burst.ops.size() - 4) begin
    mkc_tb_error($sformatf(
                 "%0d of %0d data lines already sent at the failure", sent, data_burst.ops.size()));
  end
  release_held_line(line_older, FAB_NONDATA_ERR, edge_count + 2, "older write");
  wait_ack(older.ops[0], "older write");
  stream_command(0, 2);
  wait_quiet();
  if (flag_burst.ops[0].req_cycle >= 0)
    mkc_tb_error("the flag reached the fabric after the failure");
  mkc_tb_note($sformatf(
              "failure in cycle %0d with %0d of %0d data lines sent",
              older.ops[0].cmp_cycle,
              sent,
              data_burst.ops.size()
              ));

  data_burst = traffic.make_full_write(0, traffic.data_line(0) + 64, 4, 2, 0);
  flag_burst = traffic.make_full_write(0, traffic.flag_line(0), 1, 3, 0);
  make_flag(flag_burst, data_burst);
  traffic.aw_queue.push_back(data_burst);
  traffic.aw_queue.push_back(flag_burst);
  wait_quiet();
  if (!flag_burst.ops[0].committed) mkc_tb_error("the flag after the re-enable did not commit");
endtask

// THREE-DEEP CHAIN WITH THE MIDDLE STREAM CONTAINED
// T1 (stream 1) holds line L, T2 (stream 2) and T3 (stream 3) queue behind it. Stream 2 fails
// and T2 is dropped; T3 must still wait for T1's acknowledge. In the second round T3 is a read.
task automatic test_chain_contained();
  start_up();
  for (int round = 0; round < 2; round++) begin
    mkc_tb_burst older;
    mkc_tb_burst first;
    mkc_tb_burst middle;
    mkc_tb_burst last;
    longint      line       = traffic.data_line(1) + 32 + round;
    longint      line_older = traffic.data_line(2) + 40 + round;
    void'(plan_home_line(line_older, 1, -1, -1, 1, 0));
    void'(plan_home_line(line, 1, FAB_OK, 300, 0, 0));
    older = traffic.make_full_write(2, line_older, 1, 1, 0);
    traffic.aw_queue.push_back(older);
    wait_data_in(line_older, "older write of stream 2");
    first = traffic.make_full_write(1, line, 1, 2, 0);
    traffic.aw_queue.push_back(first);
    wait_request(first.ops[0], "T1");
    middle = traffic.make_full_write(2, line, 1, 3, 0);
    traffic.aw_queue.push_back(middle);
    wait_w_done(middle, "T2");
    if (round == 0) begin
      last = traffic.make_full_write(3, line, 1, 4, 0);
      traffic.aw_queue.push_back(last);
      wait_w_done(last, "T3");
    end else begin
      last = traffic.make_full_read(3, line, 1, 4, 0);
      traffic.ar_queue.push_back(last);
      wait_accepted(last, "T3");
    end
    wait_cycles(8);
    release_held_line(line_older, FAB_DATA_ERR, edge_count + 2, "older write of stream 2");
    wait_quiet();
    if (first.ops[0].cmp_cycle < older.ops[0].cmp_cycle + 20) begin
      mkc_tb_error($sformatf(
                   "T1 completed in cycle %0d, too close to the failure in %0d",
                   first.ops[0].cmp_cycle,
                   older.ops[0].cmp_cycle
                   ));
    end
    if (last.ops[0].req_cycle >= 0 && last.ops[0].req_cycle < first.ops[0].ack_cycle) begin
      mkc_tb_error($sformatf(
                   "T3 requested in cycle %0d, before T1's acknowledge in %0d",
                   last.ops[0].req_cycle,
                   first.ops[0].ack_cycle
                   ));
    end
    mkc_tb_note($sformatf(
                "round %0d: failure %0d, T1 acknowledge %0d, T2 request %0d, T3 request %0d",
                round,
                older.ops[0].cmp_cycle,
                first.ops[0].ack_cycle,
                middle.ops[0].req_cycle,
                last.ops[0].req_cycle
                ));
    stream_command(2, 2);
    wait_cycles(8);
  end
endtask

// DROPPED WRITE WITH W LAGGING AW
// Every write tracker but one is busy when write D of stream 0 arrives with its W data 250 cycles
// behind its AW. An older write of stream 0 fails and D is dropped before its data comes. Partial
// writes of stream 1 wait for a tracker; D's late data must land in none of them.
task automatic test_drop_w_lag();
  mkc_tb_burst older;
  mkc_tb_burst dropped;
  mkc_tb_burst fillers[$];
  mkc_tb_burst partials[$];
  longint      line_older = traffic.data_line(0) + 300;
  int          filler_count = NUM_WR_TRACKERS - 2;
  start_up();
  for (int round = 0; round < 2; round++) begin
    fillers.delete();
    partials.delete();
    if (round == 1) write_late_mode(0, 1);
    void'(plan_home_line(line_older + round, 1, -1, -1, 1, 0));
    older = traffic.make_full_write(0, line_older + round, 1, 1, 0);
    traffic.aw_queue.push_back(older);
    wait_data_in(line_older + round, "older write");
    for (int index = 0; index < filler_count; index++) begin
      longint line = traffic.data_line(1) + round * 256 + index;
      void'(plan_home_line(line, 1, FAB_OK, 600, 0, 0));
      fillers.push_back(traffic.make_full_write(1, line, 1, 2, 0));
      traffic.aw_queue.push_back(fillers[index]);
    end
    wait_request(fillers[filler_count-1].ops[0], "last filler");
    dropped = traffic.make_full_write(0, traffic.data_line(0) + 320 + round, 1, 3, 0);
    dropped.w_lag = 250;
    traffic.aw_queue.push_back(dropped);
    wait_accepted(dropped, "write D");
    for (int index = 0; index < 4; index++) begin
      partials.push_back(make_sparse_write(1, traffic.data_line(2) + round * 16 + index, 4));
      traffic.aw_queue.push_back(partials[index]);
    end
    wait_cycles(10);
    release_held_line(line_older + round, FAB_DATA_ERR, edge_count + 2, "older write");
    wait_quiet();
    if (dropped.ops[0].req_cycle >= 0)
      mkc_tb_error("write D reached the fabric after its stream failed");
    if (dropped.wlast_cycle < older.ops[0].cmp_cycle + 100) begin
      mkc_tb_error($sformatf(
                   "write D's WLAST in cycle %0d, not well after the failure in %0d",
                   dropped.wlast_cycle,
                   older.ops[0].cmp_cycle
                   ));
    end
    mkc_tb_note($sformatf(
                "round %0d: failure %0d, D WLAST %0d, D B %0d, first partial request %0d",
                round,
                older.ops[0].cmp_cycle,
                dropped.wlast_cycle,
                dropped.resp_cycle,
                partials[0].ops[0].req_cycle
                ));
    stream_command(0, 2);
    wait_cycles(8);
  end
endtask

// STREAM IDLE BIT
// S_STATUS idle is read at random while half of the streams carry traffic. An unused stream
// must always read idle. A used stream must read busy while it has had an open burst or a
// fabric tag for the last 6 cycles, which covers the 4-cycle delay of the bit. The second
// phase makes reads time out, so tags wait for late data after their R beats have gone.
int idle_tag_stream[int];
longint idle_tag_cycle[int];
int idle_checks_busy;

function automatic void note_tag_streams();
  foreach (ref_model.tag_op[tag]) begin
    if (!ref_model.requests.exists(tag)) continue;
    idle_tag_stream[tag] = ref_model.tag_op[tag].stream;
    idle_tag_cycle[tag]  = ref_model.requests[tag].cycle;
  end
endfunction

function automatic string open_work(int stream, longint latest);
  foreach (ref_model.b_queue[id]) begin
    foreach (ref_model.b_queue[id][position]) begin
      mkc_tb_burst burst = ref_model.b_queue[id][position];
      if (burst.stream == stream && burst.addr_cycle >= 0 && burst.addr_cycle <= latest)
        return burst.describe();
    end
  end
  foreach (ref_model.r_queue[id]) begin
    foreach (ref_model.r_queue[id][position]) begin
      mkc_tb_burst burst = ref_model.r_queue[id][position];
      if (burst.stream == stream && burst.addr_cycle >= 0 && burst.addr_cycle <= latest)
        return burst.describe();
    end
  end
  foreach (ref_model.requests[tag]) begin
    mkc_tb_request request = ref_model.requests[tag];
    if (!idle_tag_stream.exists(tag) || idle_tag_cycle[tag] != request.cycle) continue;
    if (idle_tag_stream[tag] == stream && request.cycle <= latest) begin
      return $sformatf(
          "fabric tag %0d of line 0x%0h, requested in cycle %0d",
          tag,
          request.line_addr,
          request.cycle
      );
    end
  end
  return "";
endfunction

task automatic check_idle_bit(int stream, int used);
  logic [31:0] value;
  logic [31:0] rdata;
  bit          slverr;
  longint      access_cycle;
  string       work;
  apb_access(0, int'(REG_STREAM_BASE) + stream * STREAM_STRIDE + int'(SREG_STATUS), '0, 4'h0, rdata,
             slverr, access_cycle);
  value = rdata;
  if (slverr) mkc_tb_error($sformatf("read of S_STATUS[%0d] got PSLVERR", stream));
  if (stream >= used) begin
    if (!value[4])
      mkc_tb_error($sformatf("unused stream %0d reads busy in cycle %0d", stream, access_cycle));
    return;
  end
  if (!value[4]) begin
    idle_checks_busy++;
    return;
  end
  wait_cycles(1);
  work = open_work(stream, access_cycle - 6);
  if (work != "") begin
    mkc_tb_error($sformatf("stream %0d reads idle in cycle %0d with %s", stream, access_cycle, work
                 ));
  end
endtask

task automatic poll_idle_bits(int used);
  while (!traffic.done() || !ref_model.quiet() || !home.idle()) begin
    check_idle_bit($urandom_range(NUM_STREAMS - 1), used);
    wait_cycles(mkc_tb_range(0, 12));
  end
endtask

task automatic test_stream_idle();
  int used = (NUM_STREAMS > 1) ? NUM_STREAMS / 2 : 1;
  bit slverr;
  longint access_cycle;
  start_up();
  fork
    forever begin
      @(posedge clk);
      note_tag_streams();
    end
  join_none
  traffic.use_streams(used);
  for (int stream = 0; stream < used; stream++) write_late_mode(stream, stream % 2);

  // early and late B with writes still at the home
  cfg.set_wr_latency(60, 200);
  start_random(cfg.num_bursts / 2);
  poll_idle_bits(used);
  wait_quiet();

  // read timeouts with the data held back past them
  for (int stream = 0; stream < used; stream++) begin
    apb_write(int'(REG_STREAM_BASE) + stream * STREAM_STRIDE + int'(SREG_TIMEOUT), 32'd1, 4'hF,
              slverr, access_cycle);
    ref_model.note_timeout(stream, 1, access_cycle);
  end
  cfg.read_percent  = 100;
  cfg.late_permille = 150;
  cfg.late_cycles   = 1500;
  start_random(cfg.num_bursts / 4);
  poll_idle_bits(used);
  wait_quiet();

  wait_cycles(8);
  for (int stream = 0; stream < NUM_STREAMS; stream++) begin
    logic [31:0] value;
    apb_read(int'(REG_STREAM_BASE) + stream * STREAM_STRIDE + int'(SREG_STATUS), value, slverr);
    if (!value[4])
      mkc_tb_error($sformatf("stream %0d reads busy after the traffic has drained", stream));
  end
  mkc_tb_note($sformatf("%0d busy reads of used streams", idle_checks_busy));
  if (idle_checks_busy == 0) mkc_tb_error("no used stream ever read busy");
endtask
