// FABRIC TEST SETUP
function automatic void configure_fabric_test();
  if (cfg.test.substr(0, 6) == "fabric_") begin
    home.check_rx_credits   = 1;
    home.check_resend_order = 1;
  end
  if (cfg.test == "fabric_timeouts") home.handout[3] = cfg.rows_per_line;
  case (cfg.test)
    "fabric_status", "fabric_retry", "fabric_timeouts", "fabric_stream_states",
    "fabric_bad_grant", "fabric_unexpected_write_tag": begin
      cfg.aw_valid_percent = 100;
      cfg.w_valid_percent  = 100;
      cfg.ar_valid_percent = 100;
      cfg.bready_percent   = 100;
      cfg.rready_percent   = 100;
      cfg.w_lag_max        = 0;
      cfg.cpu_poll_percent = 0;
      cfg.set_wr_latency(20, 40);
      cfg.set_rd_latency(20, 40);
    end
    "tag_reuse_ack": begin
      cfg.aw_valid_percent    = 100;
      cfg.w_valid_percent     = 100;
      cfg.ack_delay_max       = 0;
      cfg.ack_order_per_slice = 1;
      cfg.ack_slice_delay[0]  = 40;
      cfg.grant_delay_min     = 1;
      cfg.grant_delay_max     = 1;
      cfg.set_wr_latency(6, 12);
    end
    "retry_timing": begin
      cfg.retry_permille = 150;
    end
    "fabric_credit_starve": begin
      cfg.tx_credits   = 4;
      cfg.num_bursts   = 240;
      cfg.w_lag_max    = 16;
      cfg.read_percent = 50;
      cfg.set_wr_latency(20, 60);
      cfg.set_rd_latency(20, 60);
    end
    "fabric_trackers_full": begin
      cfg.aw_valid_percent = 100;
      cfg.w_valid_percent  = 100;
      cfg.ar_valid_percent = 100;
      cfg.bready_percent   = 80;
      cfg.rready_percent   = 80;
      cfg.w_lag_max        = 4;
      cfg.cpu_poll_percent = 0;
    end
    "fabric_one_credit": begin
      cfg.tx_credits        = 1;
      cfg.credit_return_max = 4;
      cfg.num_bursts        = 300;
      cfg.w_early_percent   = 10;
      home.handout[3]       = cfg.rows_per_line;
    end
    "fabric_reset_busy": begin
      cfg.aw_valid_percent = 100;
      cfg.w_valid_percent  = 100;
      cfg.ar_valid_percent = 100;
      cfg.retry_permille   = 60;
      cfg.tx_credits       = 4;
      cfg.set_wr_latency(20, 60);
    end
    default: ;
  endcase
endfunction

// HELPERS
function automatic mkc_tb_home_plan fabric_plan(longint line, int kind);
  mkc_tb_home_plan plan = new();
  plan.kind = kind;
  home.plan_line(line, plan);
  return plan;
endfunction

function automatic void fabric_relaxed(mkc_tb_burst burst);
  burst.relaxed = 1;
  foreach (burst.ops[position]) burst.ops[position].relaxed = 1;
endfunction

function automatic void fabric_no_snoop(mkc_tb_burst burst);
  burst.nosnoop = 1;
  foreach (burst.ops[position]) burst.ops[position].nosnoop = 1;
endfunction

// One line read with beats of 8 bytes, so every beat carries its whole row.
function automatic mkc_tb_burst fabric_narrow_read(int stream, longint line, int id);
  mkc_tb_burst burst = traffic.make_full_read(stream, line, 1, id, 0);
  burst.size = 3;
  burst.len  = LINE_BYTES / 8 - 1;
  burst.split(cfg.row_bytes, traffic.next_op_uid);
  return burst;
endfunction

task automatic fabric_wait_request(mkc_tb_line_op op, string what, int limit);
  int waited = 0;
  while (op.req_cycle < 0 && waited < limit) begin
    wait_cycles(1);
    waited++;
  end
  if (op.req_cycle < 0) mkc_tb_error($sformatf("%s: no request within %0d cycles", what, limit));
endtask

task automatic fabric_counter(int kind, output logic [31:0] value);
  read_register(int'(REG_COUNTER_BASE) + 4 * kind, value);
endtask

task automatic fabric_expect_state(int stream, int wanted, string what);
  int state;
  bit idle;
  int count;
  read_stream_status(stream, state, idle, count);
  if (state != wanted) begin
    mkc_tb_error($sformatf("%s: S_STATUS[%0d] state %0d, expected %0d", what, stream, state, wanted
                 ));
  end
endtask

// Waits for the stream to be contained and idle, then re-enables it.
task automatic fabric_recover(int stream, string what);
  bit reached;
  wait_stream_state(stream, STREAM_CONTAINED, 1, 300, reached);
  if (!reached) mkc_tb_error($sformatf("%s: stream %0d not contained and idle", what, stream));
  stream_command(stream, 2);
  wait_cycles(4);
  fabric_expect_state(stream, STREAM_NORMAL, {what, ", after the re-enable"});
endtask

task automatic fabric_service_log();
  drain_log();
  clear_interrupts();
endtask

// STATUS AND POISON
// Every write opcode meets every completion status in both B modes, and every read opcode
// meets every flit status and each poison bit on its own, on whole-row and narrow beats. The
// outcome of each line is checked here against the specification, and the model checks every
// beat, B, acknowledge and log record.
task automatic test_fabric_status();
  int          stream = 0;
  int          statuses[4] = '{FAB_OK, FAB_DATA_ERR, FAB_NONDATA_ERR, 3};
  int          chunks_per_row = cfg.row_bytes / 8;
  mkc_tb_burst reads[$];
  bit          read_bad[$];
  int          id = 1;
  start_up();

  // WRITES
  for (int shape = 0; shape < 4; shape++) begin
    for (int index = 0; index < 4; index++) begin
      longint          line = fresh_line();
      int              status = statuses[(index + shape) % 4];
      mkc_tb_home_plan plan = fabric_plan(line, 1);
      mkc_tb_burst     burst;
      string           what = $sformatf("write shape %0d status %0d", shape, status);
      plan.status = status;
      write_late_mode(stream, (shape + index) % 2);
      if (shape % 2 == 1) burst = make_sparse_write(stream, line, 1 + index % 3);
      else burst = traffic.make_full_write(stream, line, 1, 1 + index % 3, index == 3);
      if (shape >= 2) fabric_no_snoop(burst);
      traffic.aw_queue.push_back(burst);
      wait_quiet();
      if (status == FAB_OK && !burst.ops[0].committed)
        mkc_tb_error($sformatf("%s did not commit", what));
      if (status != FAB_OK && !burst.ops[0].aborted)
        mkc_tb_error($sformatf("%s was not aborted", what));
      if (status != FAB_OK) fabric_recover(stream, what);
      fabric_service_log();
    end
  end

  // READS
  for (int shape = 0; shape < 2 * (4 + CHUNKS + 3); shape++) begin
    bit              nosnoop = shape % 2;
    int              step = shape / 2;
    longint          line = fresh_line();
    mkc_tb_home_plan plan = fabric_plan(line, 0);
    mkc_tb_burst     burst;
    bit              bad = 1;
    int              row = $urandom_range(cfg.rows_per_line - 1);
    if (cfg.rows_per_line > 1) plan.first_row = $urandom_range(1);
    if (step < 4) begin
      plan.row_status[row] = statuses[step];
      bad = step != 0;
    end else if (step < 4 + CHUNKS) begin
      int chunk = step - 4;
      plan.row_poison[chunk/chunks_per_row] = 1 << (chunk % chunks_per_row);
    end else if (step == 4 + CHUNKS) begin
      plan.row_poison[row] = (1 << chunks_per_row) - 1;
    end else if (step == 5 + CHUNKS) begin
      plan.row_poison[row] = 1 << $urandom_range(chunks_per_row - 1);
      plan.row_status[row] = FAB_NONDATA_ERR;
    end else begin
      plan.row_poison[0] = 1 << $urandom_range(chunks_per_row - 1);
      plan.row_status[cfg.rows_per_line-1] = FAB_DATA_ERR;
      if (cfg.rows_per_line > 1) plan.first_row = nosnoop;
    end
    for (int other = 0; other < cfg.rows_per_line; other++) begin
      if (plan.row_status[other] < 0) plan.row_status[other] = FAB_OK;
      if (plan.row_poison[other] < 0) plan.row_poison[other] = 0;
    end
    if (cfg.verbose > 0) begin
      mkc_tb_note($sformatf(
                  "read line 0x%0h: status %0d/%0d poison 0x%0h/0x%0h, row %0d first",
                  line,
                  plan.row_status[0],
                  plan.row_status[1],
                  plan.row_poison[0],
                  plan.row_poison[1],
                  plan.first_row
                  ));
    end
    if (shape % 3 == 2) burst = fabric_narrow_read(stream, line, 20 + id % 4);
    else burst = traffic.make_full_read(stream, line, 1, 20 + id % 4, shape % 4 == 1);
    id++;
    if (nosnoop) fabric_no_snoop(burst);
    traffic.ar_queue.push_back(burst);
    reads.push_back(burst);
    read_bad.push_back(bad);
    if (reads.size() % 6 == 0) begin
      wait_quiet();
      fabric_service_log();
    end
  end
  wait_quiet();
  fabric_service_log();
  foreach (reads[index]) begin
    if (reads[index].ops[0].rerror != read_bad[index]) begin
      mkc_tb_error($sformatf(
                   "%s answered %s, expected %s",
                   reads[index].describe(),
                   reads[index].ops[0].rerror ? "SLVERR" : "OKAY",
                   read_bad[index] ? "SLVERR" : "OKAY"
                   ));
    end
  end
  check_counters();

  for (int opcode = 0; opcode <= int'(FAB_WR_NOSNOOP); opcode++) begin
    if (home.opcodes_seen[opcode] == 0)
      mkc_tb_error($sformatf("no request with opcode %0d reached the home", opcode));
  end
  $display("RESULT fabric_status opcodes=%0d,%0d,%0d,%0d,%0d reads=%0d", home.opcodes_seen[0],
           home.opcodes_seen[1], home.opcodes_seen[2], home.opcodes_seen[3], home.opcodes_seen[4],
           reads.size());
endtask

// CREDIT STARVATION
// With few home credits, each bridge credit counter is held at zero in turn while random
// traffic waits on it, then all four at once. Nothing may be sent without a credit, and
// everything must finish in order once the credits come back. Then the home holds its own
// messages for a while and sends them back to back, and the bridge must return every RX
// credit in time.
function automatic bit fabric_work_waiting(int counter);
  case (counter)
    0: return ref_model.pending_reads.size() > 0;
    1: return ref_model.pending_writes.size() > 0;
    2: begin
      foreach (home.txns[tag]) if (home.txns[tag].completed && !home.txns[tag].ack_received) return 1;
    end
    3: begin
      foreach (home.txns[tag]) begin
        if (home.txns[tag].granted && home.txns[tag].rows_received < cfg.rows_per_line) return 1;
      end
    end
    default: ;
  endcase
  return 0;
endfunction

task automatic fabric_starve(int first, int last, int hold_cycles, ref int starved[4]);
  int waited = 0;

  // The two flits of a line may wait for two data credits, so the hold starts on an even count.
  while (first <= 3 && last >= 3 && cfg.rows_per_line > 1 && waited < 200 &&
         (home.bridge_credits[3] + home.credit_out[3]) % 2 != 0) begin
    wait_cycles(1);
    waited++;
  end
  waited = 0;
  for (int counter = first; counter <= last; counter++) home.credit_hold[counter] = 1;
  while (waited < hold_cycles) begin
    wait_cycles(1);
    waited++;
    for (int counter = first; counter <= last; counter++) begin
      if (home.bridge_credits[counter] == 0 && fabric_work_waiting(counter)) starved[counter]++;
    end
  end
  for (int counter = first; counter <= last; counter++) home.credit_hold[counter] = 0;
endtask

task automatic test_fabric_credit_starve();
  string names[4] = '{"read lane", "write lane", "response", "data"};
  int    starved[4];
  start_up();
  traffic.use_streams(NUM_STREAMS < 2 ? NUM_STREAMS : 2);
  traffic.shared_percent = 20;
  start_random(cfg.num_bursts);
  for (int round = 0; round < 2; round++) begin
    for (int counter = 0; counter < 4; counter++) begin
      wait_cycles(mkc_tb_range(40, 120));
      fabric_starve(counter, counter, 300, starved);
    end
  end
  wait_cycles(60);
  fabric_starve(0, 3, 400, starved);

  // home messages pile up, then go back to back on all three channels
  for (int round = 0; round < 3; round++) begin
    wait_cycles(mkc_tb_range(40, 100));
    home.rx_hold = '{1, 1, 1};
    wait_cycles(150);
    home.rx_hold = '{0, 0, 0};
  end
  wait_quiet();
  for (int counter = 0; counter < 4; counter++) begin
    if (starved[counter] == 0)
      mkc_tb_error($sformatf(
                   "the %s credit counter never sat at zero with work waiting", names[counter]));
  end
  $display("RESULT fabric_credit_starve starved_cycles=%0d,%0d,%0d,%0d rx_credit_low=%0d,%0d,%0d",
           starved[0], starved[1], starved[2], starved[3], home.rx_credit_low[0],
           home.rx_credit_low[1], home.rx_credit_low[2]);
endtask

// FULL TRACKER POOLS
// Every write tracker, then every read tracker, then both, is held busy by the home with more
// AXI traffic waiting. The holds are completions, data-buffer grants or read data, released in
// random order. One stream keeps the commit order strict.
function automatic int fabric_held_count(bit is_write);
  int count = 0;
  foreach (home.txns[tag]) begin
    if (home.txns[tag].is_write == is_write && (home.txns[tag].held || home.txns[tag].grant_held))
      count++;
  end
  return count;
endfunction

// Strict reads would wait on the held writes of the stream, so reads go relaxed beside them.
task automatic fabric_fill_pool(bit is_write, int mode, bit relaxed, ref longint lines[$],
                                ref mkc_tb_burst bursts[$]);
  int trackers = is_write ? NUM_WR_TRACKERS : NUM_RD_TRACKERS;
  for (int index = 0; index < trackers + 6; index++) begin
    longint          line = fresh_line();
    mkc_tb_home_plan plan;
    mkc_tb_burst     burst;
    if (index < trackers) begin
      plan = fabric_plan(line, is_write);
      if (mode == 1 && is_write) plan.grant_hold = 1;
      else plan.hold = 1;
      lines.push_back(line);
    end
    if (is_write) burst = traffic.make_full_write(0, line, 1, index % 8, index % 5 == 4);
    else burst = traffic.make_full_read(0, line, 1, 8 + index % 8, relaxed || index % 3 == 2);
    bursts.push_back(burst);
    if (is_write) traffic.aw_queue.push_back(burst);
    else traffic.ar_queue.push_back(burst);
  end
endtask

task automatic test_fabric_trackers_full();
  start_up();
  for (int round = 0; round < 5; round++) begin
    longint      lines[$];
    mkc_tb_burst bursts[$];
    int          requests_before = home.requests_seen;
    int          held_writes = (round == 0 || round == 1 || round == 3) ? NUM_WR_TRACKERS : 0;
    int          held_reads  = (round >= 2) ? NUM_RD_TRACKERS : 0;
    int          waited = 0;
    int          sent;
    if (held_writes > 0) fabric_fill_pool(1, (round == 1) ? 1 : 0, 0, lines, bursts);
    if (held_reads > 0) fabric_fill_pool(0, 0, round >= 3, lines, bursts);
    if (round == 4) fabric_fill_pool(1, 1, 0, lines, bursts);
    if (round == 4) held_writes = NUM_WR_TRACKERS;
    while ((fabric_held_count(
        1
    ) < held_writes || fabric_held_count(
        0
    ) < held_reads) && waited < 4000) begin
      wait_cycles(1);
      waited++;
    end
    if (waited >= 4000) begin
      mkc_tb_error($sformatf(
                   "round %0d: only %0d write and %0d read trackers held",
                   round,
                   fabric_held_count(
                       1
                   ),
                   fabric_held_count(
                       0
                   )
                   ));
    end
    wait_cycles(200);
    sent = home.requests_seen - requests_before;
    if (sent != held_writes + held_reads) begin
      mkc_tb_error($sformatf(
                   "round %0d: %0d requests reached the home with %0d trackers held",
                   round,
                   sent,
                   held_writes + held_reads
                   ));
    end
    mkc_tb_note($sformatf(
                "round %0d: %0d write and %0d read trackers held, %0d lines waiting",
                round,
                fabric_held_count(
                    1
                ),
                fabric_held_count(
                    0
                ),
                bursts.size() - sent
                ));
    lines.shuffle();
    foreach (lines[index]) begin
      if (!home.release_grant(lines[index], edge_count + 2)) begin
        void'(home.release_line(lines[index], FAB_OK, edge_count + 2));
      end
      if (index % 4 == 3) wait_cycles(1);
    end
    wait_quiet();
    foreach (bursts[index]) begin
      if (bursts[index].is_write && !bursts[index].ops[0].committed)
        mkc_tb_error($sformatf("round %0d: %s did not commit", round, bursts[index].describe()));
      if (!bursts[index].is_write && bursts[index].ops[0].rerror)
        mkc_tb_error($sformatf("round %0d: %s answered SLVERR", round, bursts[index].describe()));
    end
  end
endtask

// RETRY AND CREDIT GRANT
// Refusals placed one by one: the grant after the retry, just ahead of it, long ahead of it
// (the bridge holds an unmatched grant), several refusals on one slice answered by a run of
// grants, a retry whose status field is not zero, and a write aborted while it waits for its
// grant. Grants match refusals per slice in refusal order, so the resends of one lane must
// leave in the order of their retries.
task automatic fabric_refused_write(int stream, longint line, int id, int retry_delay,
                                    int grant_offset, int retry_status, output mkc_tb_burst burst);
  mkc_tb_home_plan plan = fabric_plan(line, 1);
  plan.refuse        = 1;
  plan.place_refusal = 1;
  plan.retry_delay   = retry_delay;
  plan.grant_offset  = grant_offset;
  plan.retry_status  = retry_status;
  burst = traffic.make_full_write(stream, line, 1, id, 0);
  traffic.aw_queue.push_back(burst);
endtask

task automatic fabric_refused_read(int stream, longint line, int id, int retry_delay,
                                   int grant_offset, output mkc_tb_burst burst,
                                   input int retry_status = 0);
  mkc_tb_home_plan plan = fabric_plan(line, 0);
  plan.refuse        = 1;
  plan.place_refusal = 1;
  plan.retry_delay   = retry_delay;
  plan.grant_offset  = grant_offset;
  plan.retry_status  = retry_status;
  burst = traffic.make_full_read(stream, line, 1, id, 0);
  traffic.ar_queue.push_back(burst);
endtask

task automatic test_fabric_retry();
  int          stream = 0;
  mkc_tb_burst burst;
  mkc_tb_burst chain[$];
  int          retries_before;
  start_up();
  write_late_mode(stream, 1);

  // one refusal at a time, write and read
  for (int round = 0; round < 8; round++) begin
    int offsets[4] = '{30, -1, -50, 0};
    int delays[4]  = '{2, 3, 60, 1};
    int shape      = round % 4;
    retries_before = home.retries;
    if (round < 4)
      fabric_refused_write(stream, fresh_line(), 1, delays[shape], offsets[shape],
                           (shape == 3) ? 2 : 0, burst);
    else
      fabric_refused_read(stream, fresh_line(), 2, delays[shape], offsets[shape], burst,
                          (shape == 3) ? 3 : 0);
    wait_quiet();
    if (home.retries != retries_before + 1)
      mkc_tb_error($sformatf("round %0d: the request was not refused", round));
    if (burst.is_write && !burst.ops[0].committed)
      mkc_tb_error($sformatf("round %0d: the refused write did not commit", round));
    if (!burst.is_write && burst.ops[0].rerror)
      mkc_tb_error($sformatf("round %0d: the refused read answered SLVERR", round));
  end
  fabric_service_log();

  // a run of refusals on one slice, grants in a burst once every retry is out
  for (int round = 0; round < 2; round++) begin
    longint line = line_on_slice(fresh_line(), 0);
    chain.delete();
    for (int index = 0; index < 4; index++) begin
      mkc_tb_burst refused;
      if (index % 2 == 0 || round == 0) begin
        fabric_refused_write(stream, line, 3 + index, 2, 80 - 2 * index + round, 0, refused);
      end else begin
        fabric_refused_read(stream, line, 3 + index, 2, 80 - 2 * index + round, refused);
      end
      chain.push_back(refused);
      line = line_on_slice(line + 2, 0);
    end
    wait_quiet();
    foreach (chain[index]) begin
      if (chain[index].is_write && !chain[index].ops[0].committed)
        mkc_tb_error($sformatf("round %0d: refused write %0d did not commit", round, index));
      if (!chain[index].is_write && chain[index].ops[0].rerror)
        mkc_tb_error($sformatf("round %0d: refused read %0d answered SLVERR", round, index));
    end
  end

  // a write aborted while it waits for its grant is still resent, sent and acknowledged abort
  begin
    longint          failing_line = fresh_line();
    mkc_tb_home_plan plan = fabric_plan(failing_line, 1);
    mkc_tb_burst     failing;
    plan.status  = FAB_DATA_ERR;
    plan.latency = 40;
    failing = traffic.make_full_write(stream, failing_line, 1, 8, 0);
    traffic.aw_queue.push_back(failing);
    fabric_refused_write(stream, fresh_line(), 9, 2, 200, 0, burst);
    wait_quiet();
    if (burst.ops[0].req_cycle < 0 || burst.ops[0].data_cycle < 0)
      mkc_tb_error("the aborted refused write never sent its data");
    if (!burst.ops[0].aborted) mkc_tb_error("the refused write younger than a failure committed");
    if (failing.ops[0].cmp_cycle < 0 || burst.ops[0].data_cycle <= failing.ops[0].cmp_cycle)
      mkc_tb_error("the refused write sent its data before the older write failed");
    fabric_recover(stream, "aborted refused write");
    fabric_service_log();
  end

  // the same with a read that is refused and resent while its stream is contained
  begin
    longint          failing_line = fresh_line();
    mkc_tb_home_plan plan = fabric_plan(failing_line, 1);
    mkc_tb_burst     failing;
    plan.status  = FAB_NONDATA_ERR;
    plan.latency = 40;
    failing = traffic.make_full_write(stream, failing_line, 1, 8, 0);
    traffic.aw_queue.push_back(failing);
    fabric_refused_read(stream, fresh_line(), 10, 2, 200, burst);
    fabric_relaxed(burst);
    wait_quiet();
    if (burst.ops[0].rerror) mkc_tb_error("a read that held a tracker before the failure failed");
    fabric_recover(stream, "refused read across a failure");
    fabric_service_log();
  end
  check_counters();
  $display("RESULT fabric_retry retries=%0d resends=%0d", home.retries, home.resends);
endtask

// TIMEOUTS IN EACH PHASE
// With S_TIMEOUT = 1 a tracker times out by t0 + 768 + N + 2. The home answers well after
// that, in each phase of the transaction: before the data-buffer grant, before the credit grant
// of a refusal, with the grant in but no data credit, after the data, before any read flit and,
// at 256 bits, between the two flits.
task automatic fabric_timeout_case(int stream, int phase, int far);
  longint          line = fresh_line();
  mkc_tb_home_plan plan;
  mkc_tb_burst     burst;
  bit              is_write = phase < 3 || phase == 6;
  int              kind = is_write ? int'(ERR_WR_TIMEOUT) : int'(ERR_RD_TIMEOUT);
  logic [31:0]     count_start;
  logic [31:0]     count_end;
  string           names[7] = '{
      "write before its grant",
      "write before its credit grant",
      "write after its data",
      "read before any flit",
      "read with one flit in",
      "read before its credit grant",
      "write waiting to send its data"
  };
  fabric_counter(kind, count_start);
  case (phase)
    0: begin
      plan = fabric_plan(line, 1);
      plan.grant_delay = far;
    end
    1: fabric_refused_write(stream, line, 31, 2, far, 0, burst);
    2: home.wr_latency_line[line] = far;
    3: home.rd_latency_line[line] = far;
    4: begin
      plan = fabric_plan(line, 0);
      plan.latency = 30;
      plan.row_gap = far;
    end
    5: fabric_refused_read(stream, line, 32, 2, far, burst);
    default: begin
      home.wr_latency_line[line] = far + 50;
      fabric_starve_data(stream);
    end
  endcase
  if (phase == 0 || phase == 2 || phase == 6) begin
    burst = traffic.make_full_write(stream, line, 1, 30, 0);
    traffic.aw_queue.push_back(burst);
  end else if (phase == 3 || phase == 4) begin
    burst = traffic.make_full_read(stream, line, 1, 33, 0);
    traffic.ar_queue.push_back(burst);
  end
  if (phase == 6) begin
    int waited = 0;
    while (home.txn_on_line(line, 1) == null && waited++ < 2000) wait_cycles(1);
    wait_cycles(far);
    if (home.data_in(line)) mkc_tb_error("write data went out without a data credit");
    home.credit_hold[3] = 0;
  end
  wait_quiet();
  fabric_counter(kind, count_end);
  if (count_end != count_start + 1) begin
    mkc_tb_error($sformatf(
                 "%s answered %0d cycles late: COUNTER[%0d] went from %0d to %0d",
                 names[phase],
                 far,
                 kind,
                 count_start,
                 count_end
                 ));
  end
  if (is_write && !burst.ops[0].aborted)
    mkc_tb_error($sformatf("timed-out %s was not acknowledged abort", names[phase]));
  if (is_write && burst.ops[0].data_cycle < 0)
    mkc_tb_error($sformatf("timed-out %s never sent its data", names[phase]));
  if (!is_write && !burst.ops[0].rerror)
    mkc_tb_error($sformatf("timed-out %s did not answer SLVERR", names[phase]));
  fabric_service_log();
  if (is_write) fabric_recover(stream, names[phase]);
  mkc_tb_note($sformatf("%s timed out, request in cycle %0d", names[phase], burst.ops[0].req_cycle
              ));
endtask

// The bridge holds one line of data credits in this test. A first write spends them while the
// home keeps their returns, so the next write is granted with no data credit left.
task automatic fabric_starve_data(int stream);
  mkc_tb_burst filler = traffic.make_full_write(stream, fresh_line(), 1, 34, 0);
  home.credit_hold[3] = 1;
  traffic.aw_queue.push_back(filler);
  while (filler.ops[0].data_cycle < 0) wait_cycles(1);
  if (home.bridge_credits[3] != 0)
    mkc_tb_error($sformatf("the bridge still holds %0d data credits", home.bridge_credits[3]));
endtask

task automatic test_fabric_timeouts();
  int stream = NUM_STREAMS - 1;
  int trackers = (NUM_WR_TRACKERS > NUM_RD_TRACKERS) ? NUM_WR_TRACKERS : NUM_RD_TRACKERS;
  int far = 256 * 3 + trackers + 2 + 150;
  start_up();
  set_timeout(stream, 1);
  write_late_mode(stream, 1);
  for (int phase = 0; phase < 7; phase++) begin
    if (phase == 4 && cfg.rows_per_line == 1) continue;
    fabric_timeout_case(stream, phase, far);
  end
  check_counters();
endtask

// STREAM STATES
// Every transition of the stream state machine, through the registers and through failures:
// re-enable and both bits in NORMAL, drain, drain again, both bits from DRAINING, a failure
// while DRAINING, drain ignored while CONTAINED, a second failure while CONTAINED, re-enable
// with reads in flight, a re-enable before idle that a late failure of an aborted write undoes,
// and each command racing a failure.
task automatic fabric_failing_write(int stream, longint line, int id, bit hold,
                                    output mkc_tb_burst burst);
  mkc_tb_home_plan plan = fabric_plan(line, 1);
  plan.hold = hold;
  burst = traffic.make_full_write(stream, line, 1, id, 0);
  traffic.aw_queue.push_back(burst);
endtask

task automatic test_fabric_stream_states();
  int          stream = NUM_STREAMS - 1;
  mkc_tb_burst first;
  mkc_tb_burst second;
  mkc_tb_burst later;
  mkc_tb_burst refused;
  mkc_tb_burst reads[$];
  longint      first_line;
  longint      second_line;
  longint      later_line;
  start_up();
  write_late_mode(stream, 1);

  // register commands alone
  stream_command(stream, 2);
  wait_cycles(4);
  fabric_expect_state(stream, STREAM_NORMAL, "re-enable in NORMAL");
  stream_command(stream, 3);
  wait_cycles(4);
  fabric_expect_state(stream, STREAM_NORMAL, "both bits in NORMAL");
  stream_command(stream, 1);
  wait_cycles(4);
  fabric_expect_state(stream, STREAM_DRAINING, "drain");
  stream_command(stream, 1);
  wait_cycles(4);
  fabric_expect_state(stream, STREAM_DRAINING, "drain while DRAINING");
  stream_command(stream, 3);
  wait_cycles(4);
  fabric_expect_state(stream, STREAM_NORMAL, "both bits in DRAINING");
  stream_command(stream, 1);
  wait_cycles(4);
  stream_command(stream, 2);
  wait_cycles(4);
  fabric_expect_state(stream, STREAM_NORMAL, "re-enable in DRAINING");

  // a failure while DRAINING, a drain while CONTAINED, a second failure while CONTAINED
  first_line  = fresh_line();
  second_line = fresh_line();
  fabric_failing_write(stream, first_line, 1, 1, first);
  fabric_failing_write(stream, second_line, 2, 1, second);
  wait_data_in(first_line, "first write");
  wait_data_in(second_line, "second write");
  stream_command(stream, 1);
  wait_cycles(4);
  fabric_expect_state(stream, STREAM_DRAINING, "drain with writes in flight");
  refused = traffic.make_full_read(stream, fresh_line(), 1, 3, 0);
  traffic.ar_queue.push_back(refused);
  wait_accepted(refused, "read while DRAINING");
  release_held_line(first_line, FAB_DATA_ERR, edge_count + 2, "first write");
  wait_ack(first.ops[0], "first write");
  wait_cycles(6);
  fabric_expect_state(stream, STREAM_CONTAINED, "failure while DRAINING");
  stream_command(stream, 1);
  wait_cycles(4);
  fabric_expect_state(stream, STREAM_CONTAINED, "drain while CONTAINED");
  release_held_line(second_line, FAB_NONDATA_ERR, edge_count + 2, "second write");
  wait_ack(second.ops[0], "second write");
  wait_cycles(6);
  fabric_expect_state(stream, STREAM_CONTAINED, "second failure while CONTAINED");
  wait_quiet();
  if (!refused.no_fabric) mkc_tb_error("a read accepted while DRAINING reached the fabric");
  if (!second.ops[0].aborted) mkc_tb_error("the second failing write committed");
  fabric_service_log();

  // re-enable with reads in flight, both bits set
  for (int index = 0; index < 3; index++) begin
    longint          line = fresh_line();
    mkc_tb_home_plan plan = fabric_plan(line, 0);
    mkc_tb_burst     reader;
    plan.hold = 1;
    reader = traffic.make_full_read(stream, line, 1, 4 + index, index == 2);
    reads.push_back(reader);
  end
  stream_command(stream, 3);
  wait_cycles(4);
  fabric_expect_state(stream, STREAM_NORMAL, "both bits in CONTAINED");
  foreach (reads[index]) traffic.ar_queue.push_back(reads[index]);
  foreach (reads[index]) fabric_wait_request(reads[index].ops[0], "held read", 2000);
  first_line = fresh_line();
  fabric_failing_write(stream, first_line, 1, 1, first);
  wait_data_in(first_line, "third write");
  release_held_line(first_line, FAB_NONDATA_ERR, edge_count + 2, "third write");
  wait_ack(first.ops[0], "third write");
  wait_cycles(6);
  fabric_expect_state(stream, STREAM_CONTAINED, "failure with reads in flight");
  stream_command(stream, 2);
  wait_cycles(4);
  fabric_expect_state(stream, STREAM_NORMAL, "re-enable with reads in flight");
  foreach (reads[index])
    release_held_line(reads[index].ops[0].line_addr, FAB_OK, edge_count + 3, "held read");
  wait_quiet();
  foreach (reads[index]) begin
    if (reads[index].ops[0].rerror)
      mkc_tb_error($sformatf(
                   "%s in flight across the re-enable answered SLVERR", reads[index].describe()));
  end
  fabric_service_log();

  // re-enable before idle, then the late failure of an aborted write contains the stream again
  first_line  = fresh_line();
  second_line = fresh_line();
  later_line  = fresh_line();
  fabric_failing_write(stream, first_line, 1, 1, first);
  fabric_failing_write(stream, second_line, 2, 1, second);
  wait_data_in(first_line, "fourth write");
  wait_data_in(second_line, "fifth write");
  release_held_line(first_line, FAB_DATA_ERR, edge_count + 2, "fourth write");
  wait_ack(first.ops[0], "fourth write");
  wait_cycles(6);
  fabric_expect_state(stream, STREAM_CONTAINED, "failure before an early re-enable");
  stream_command(stream, 2);
  wait_cycles(20);
  fabric_expect_state(stream, STREAM_NORMAL, "re-enable before idle");
  fabric_failing_write(stream, later_line, 3, 1, later);
  wait_data_in(later_line, "write after the re-enable");
  release_held_line(second_line, FAB_DATA_ERR, edge_count + 2, "aborted fifth write");
  wait_ack(second.ops[0], "aborted fifth write");
  wait_cycles(6);
  fabric_expect_state(stream, STREAM_CONTAINED, "late failure of an aborted write");
  release_held_line(later_line, FAB_OK, edge_count + 2, "write after the re-enable");
  wait_quiet();
  if (!later.ops[0].aborted)
    mkc_tb_error("a write accepted after the re-enable committed after a later failure");
  fabric_recover(stream, "late failure");
  fabric_service_log();

  for (int delta = -6; delta <= 6; delta++) begin
    fabric_command_race(stream, 0, delta);
    fabric_command_race(stream, 1, delta);
  end
  check_counters();
endtask

// ONE CREDIT PER COUNTER
// Random traffic with a single credit on each request lane and the response channel, and one
// line of data credits, returned up to 4 cycles late.
task automatic test_fabric_one_credit();
  start_up();
  traffic.use_streams(NUM_STREAMS < 4 ? NUM_STREAMS : 4);
  start_random(cfg.num_bursts);
  wait_quiet();
endtask

// COMMAND AGAINST A FAILURE
// A drain, or a re-enable of a contained stream, is written while a failing completion reaches
// the port delta cycles from the APB access. A failure in the same cycle as a command wins, so
// a drain always ends CONTAINED. A re-enable ends CONTAINED when the failure comes 3 or more
// cycles after the access and NORMAL when it comes 3 or more cycles before it, and either in
// between, which the model checks.
task automatic fabric_command_race(int stream, bit reenable, int delta);
  mkc_tb_burst first;
  mkc_tb_burst second;
  longint      first_line = fresh_line();
  longint      second_line = fresh_line();
  longint      due;
  longint      access_cycle;
  bit          slverr;
  int          state;
  bit          idle;
  int          count;
  int          offset;
  string       what = $sformatf("%s with the failure at %0d", reenable ? "re-enable" : "drain",
                                delta);
  fabric_failing_write(stream, first_line, 1, 1, first);
  fabric_failing_write(stream, second_line, 2, 1, second);
  wait_data_in(first_line, what);
  wait_data_in(second_line, what);
  if (reenable) begin
    release_held_line(first_line, FAB_DATA_ERR, edge_count + 2, what);
    wait_ack(first.ops[0], what);
    wait_cycles(6);
    fabric_expect_state(stream, STREAM_CONTAINED, what);
  end

  // the APB access completes three edges after the call
  due = edge_count + 12;
  release_held_line(reenable ? second_line : first_line, FAB_NONDATA_ERR, due, what);
  while (edge_count < due - delta - 3) wait_cycles(1);
  apb_write(stream_block(stream) + int'(SREG_CMD), reenable ? 32'h2 : 32'h1, 4'hF, slverr,
            access_cycle);
  if (slverr) mkc_tb_error($sformatf("%s: S_CMD got PSLVERR", what));
  ref_model.note_command(stream, reenable ? 2 : 1, access_cycle);
  if (!reenable) release_held_line(second_line, FAB_OK, edge_count + 2, what);
  wait_ack(second.ops[0], what);
  wait_cycles(8);
  read_stream_status(stream, state, idle, count);
  offset = int'((reenable ? second.ops[0].cmp_cycle : first.ops[0].cmp_cycle) - access_cycle);
  mkc_tb_note($sformatf("%s: failure %0d cycles from the access, state %0d", what, offset, state));
  if ((!reenable || offset >= 3) && state != STREAM_CONTAINED ||
      reenable && offset <= -3 && state != STREAM_NORMAL) begin
    mkc_tb_error($sformatf("%s: failure %0d cycles from the access, state %0d", what, offset, state
                 ));
  end
  wait_quiet();
  if (!second.ops[0].aborted) mkc_tb_error($sformatf("%s: the younger write committed", what));
  fabric_service_log();
  read_stream_status(stream, state, idle, count);
  if (state != STREAM_NORMAL) fabric_recover(stream, what);
endtask

// RESET WITH WORK AT THE HOME
// Response credits are held under random traffic so completed writes keep their lines blocked,
// one write and one read are refused with their credit grants far off, and the read lane gets
// no credit. Reset comes then, and AW, AR and an APB read on two of the blocked lines are
// presented in cycle 1. The write lane stays without credits for a while after the reset. A
// round whose reset comes with response credits unspent has missed the case and fails the test.
task automatic test_fabric_reset_busy();
  int unmet = 0;
  int relaxed_percent = cfg.relaxed_percent;
  start_up();
  traffic.use_streams(NUM_STREAMS < 2 ? NUM_STREAMS : 2);
  for (int round = 0; round < 3; round++) begin
    longint      lines[$];
    mkc_tb_burst refused_write;
    mkc_tb_burst refused_read;
    mkc_tb_burst write_burst;
    mkc_tb_burst read_burst;
    logic [31:0] rdata;
    bit          slverr;
    int          blocked = 0;
    int          waited = 0;
    int          writes_seen;
    int          credits_left;
    fabric_refused_write(0, fresh_line(), 45, 2, 6000, 0, refused_write);
    fabric_refused_read(0, fresh_line(), 46, 2, 6000, refused_read);
    fabric_relaxed(refused_read);
    while (home.refused.size() < 2 && waited < 1000) begin
      wait_cycles(1);
      waited++;
    end
    waited = 0;

    // With one stream a strict write is never acknowledged behind the refused one, so the
    // writes that spend the response credits are relaxed there.
    if (NUM_STREAMS < 2) cfg.relaxed_percent = 100;
    start_random(30);
    home.credit_hold[2] = 1;
    while (waited < 3000) begin
      wait_cycles(1);
      waited++;
      blocked = 0;
      foreach (memory.lines[line]) if (memory.lines[line].blocked) blocked++;
      if (blocked >= 2 && (home.bridge_credits[2] == 0 || waited > 400)) break;
    end
    cfg.relaxed_percent = relaxed_percent;
    home.credit_hold[0] = 1;
    wait_cycles(mkc_tb_range(2, 10));
    credits_left = home.bridge_credits[2];
    if (credits_left > 0) unmet++;
    lines.delete();
    foreach (memory.lines[line]) if (memory.lines[line].blocked) lines.push_back(line);
    blocked = lines.size();
    if (blocked < 2 || home.grants_owed() < 2) begin
      mkc_tb_error($sformatf(
                   "round %0d: %0d lines blocked and %0d credit grants owed at the reset",
                   round,
                   blocked,
                   home.grants_owed()
                   ));
    end
    while (lines.size() < 2) lines.push_back(fresh_line());
    mkc_tb_note($sformatf(
                "round %0d: reset after %0d cycles with %0d response credits left, %0d lines blocked, %0d credit grants owed, %0d resends owed, %0d home transactions",
                round,
                waited,
                credits_left,
                blocked,
                home.grants_owed(),
                home.refused.size(),
                home.txns.size()
                ));

    #0.7 rst_n = 1'b0;
    wait_cycles(mkc_tb_range(2, 6));
    wait (reset_handled);
    foreach (lines[index]) begin
      if (memory.is_blocked(lines[index]))
        mkc_tb_error($sformatf("round %0d: line 0x%0h still blocked in reset", round, lines[index]
                     ));
    end
    for (int counter = 0; counter < 4; counter++) home.credit_hold[counter] = 0;
    home.credit_hold[1] = 1;
    write_burst = traffic.make_full_write(0, lines[0], 1, 5, 0);
    write_burst.w_early = 1;
    read_burst = traffic.make_full_read(0, lines[1], 1, 6, 0);
    traffic.aw_queue.push_back(write_burst);
    traffic.ar_queue.push_back(read_burst);
    writes_seen     = home.opcodes_seen[FAB_WR_FULL];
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
    if (rdata !== MKC_ID_VALUE || slverr)
      mkc_tb_error($sformatf("ID read from cycle 1 returned 0x%08h PSLVERR %0d", rdata, slverr));
    if (write_burst.addr_cycle != reset_release_cycle || read_burst.addr_cycle != reset_release_cycle)
    begin
      mkc_tb_error($sformatf(
                   "round %0d: AW in cycle %0d and AR in cycle %0d, cycle 1 is %0d",
                   round,
                   write_burst.addr_cycle,
                   read_burst.addr_cycle,
                   reset_release_cycle
                   ));
    end
    wait_cycles(mkc_tb_range(30, 80));
    if (home.opcodes_seen[FAB_WR_FULL] != writes_seen)
      mkc_tb_error($sformatf("round %0d: write request without a write lane credit", round));
    home.credit_hold[1] = 0;
    wait_quiet();
    if (!write_burst.ops[0].committed || read_burst.ops[0].rerror)
      mkc_tb_error($sformatf("round %0d: the accesses from cycle 1 did not finish normally", round
                   ));
  end
  start_random(40);
  wait_quiet();
  if (unmet > 0)
    mkc_tb_error($sformatf("%0d of 3 rounds reset with response credits unspent", unmet));
endtask

// CREDIT GRANT FROM A SLICE THAT DOES NOT EXIST
// Logged as a protocol error and dropped. A refusal on the slice the bad number folds onto
// must still wait for its own grant, which the home checks on the resend.
task automatic test_fabric_bad_grant();
  int          bad_slice = 7;
  int          folded = bad_slice & (NUM_SLICES - 1);
  logic [31:0] count_start;
  logic [31:0] count_end;
  logic [31:0] errors_start;
  logic [31:0] errors_end;
  logic [31:0] head;
  mkc_tb_burst burst;
  start_up();
  if (NUM_SLICES == MAX_SLICES) begin
    mkc_tb_error("every slice number exists in this configuration");
    return;
  end
  fabric_counter(ERR_PROTOCOL, count_start);
  read_register(stream_block(0) + int'(SREG_ERR_COUNT), errors_start);
  home.inject_credit_grant(bad_slice, edge_count + 2);
  wait_cycles(30);
  fabric_counter(ERR_PROTOCOL, count_end);
  read_register(stream_block(0) + int'(SREG_ERR_COUNT), errors_end);
  if (count_end != count_start + 1)
    mkc_tb_error($sformatf("COUNTER[ERR_PROTOCOL] went from %0d to %0d", count_start, count_end));
  read_register(int'(REG_LOG_HEAD0), head);
  if (head[3:0] != ERR_PROTOCOL)
    mkc_tb_error($sformatf("log head has type %0d, expected ERR_PROTOCOL", head[3:0]));
  write_register(int'(REG_LOG_POP), 32'h1, "LOG_POP");
  clear_interrupts();
  fabric_refused_write(0, line_on_slice(fresh_line(), folded), 1, 2, 120, 0, burst);
  wait_quiet();
  if (!burst.ops[0].committed) mkc_tb_error("the refused write did not commit");
  $display("RESULT fabric_bad_grant protocol_records=%0d log_head0=0x%08h stream0_errors=%0d",
           count_end - count_start, head, errors_end - errors_start);
endtask

// MESSAGES ON A WRITE TAG THAT EXPECTS NONE
// Write W waits at the home in one phase while the home sends a message on W's tag that W
// cannot expect in that phase: a completion before its data-buffer grant, a second grant, a
// retry or a read data flit after its data, and a second completion, with data error status,
// while an older write of its stream holds W's commit back. Each message is dropped and logged
// as ERR_PROTOCOL with W's stream, tag and line. It counts in COUNTER[8] and in the stream's
// error count, sets INT_STATUS bit 8 alone and raises irq within 16 cycles of the message at
// the port. W then finishes as if nothing had come and commits.
typedef enum int {
  STRAY_COMPLETION_BEFORE_GRANT,
  STRAY_SECOND_GRANT,
  STRAY_RETRY_AFTER_DATA,
  STRAY_READ_FLIT,
  STRAY_SECOND_COMPLETION,
  STRAY_CASES
} mkc_tb_stray_e;

task automatic fabric_wait_home_write(longint line, string what, output mkc_tb_home_txn txn);
  int waited = 0;
  txn = home.txn_on_line(line, 1);
  while (txn == null && waited++ < 4000) begin
    wait_cycles(1);
    txn = home.txn_on_line(line, 1);
  end
  if (txn == null) mkc_tb_error($sformatf("%s: no request reached the home", what));
endtask

task automatic fabric_stray_case(int round, mkc_tb_stray_e kind);
  int                stream = NUM_STREAMS - 1 - round % NUM_STREAMS;
  string             what = $sformatf("round %0d (%s)", round, kind.name());
  longint            line = fresh_line();
  longint            older_line = fresh_line();
  mkc_tb_home_plan   plan = fabric_plan(line, 1);
  mkc_tb_burst       older;
  mkc_tb_burst       burst;
  mkc_tb_home_txn    txn;
  mkc_tb_home_msg    message;
  mkc_tb_home_kind_e message_kind;
  int                status = FAB_OK;
  logic [31:0]       count_before;
  logic [31:0]       count_after;
  logic [31:0]       errors_before;
  logic [31:0]       errors_after;
  logic [31:0]       int_status;
  int                waited = 0;

  clear_interrupts();
  fabric_counter(ERR_PROTOCOL, count_before);
  read_register(stream_block(stream) + int'(SREG_ERR_COUNT), errors_before);

  // W in the phase of this round
  if (kind == STRAY_COMPLETION_BEFORE_GRANT) plan.grant_hold = 1;
  else if (kind != STRAY_SECOND_COMPLETION) plan.hold = 1;
  if (kind == STRAY_SECOND_COMPLETION) begin
    fabric_failing_write(stream, older_line, 1, 1, older);
    wait_data_in(older_line, what);
  end
  burst = traffic.make_full_write(stream, line, 1, 2, 0);
  traffic.aw_queue.push_back(burst);
  fabric_wait_home_write(line, what, txn);
  if (txn == null) return;
  if (kind == STRAY_SECOND_COMPLETION) begin
    while (burst.ops[0].cmp_cycle < 0 && waited++ < 4000) wait_cycles(1);
  end else if (kind != STRAY_COMPLETION_BEFORE_GRANT) begin
    wait_data_in(line, what);
  end
  wait_cycles(mkc_tb_range(2, 8));

  // the message
  case (kind)
    STRAY_COMPLETION_BEFORE_GRANT: message_kind = HOME_COMPLETION;
    STRAY_SECOND_GRANT:            message_kind = HOME_GRANT;
    STRAY_RETRY_AFTER_DATA:        message_kind = HOME_RETRY;
    STRAY_READ_FLIT:               message_kind = HOME_READ_DATA;
    default: begin
      message_kind = HOME_COMPLETION;
      status       = FAB_DATA_ERR;
    end
  endcase
  message = home.inject_stray(message_kind, txn.slice, txn.tag, status, edge_count + 2);
  waited  = 0;
  while (message.port_cycle < 0 && waited++ < 200) wait_cycles(1);
  if (message.port_cycle < 0) begin
    mkc_tb_error($sformatf("%s: the home never sent the message", what));
    return;
  end
  irq_pending.push_back(message.port_cycle);
  ref_model.expect_record(ERR_PROTOCOL, stream, 1, txn.tag, line, message.port_cycle, 1);
  wait_cycles(20);

  read_register(int'(REG_INT_STATUS), int_status);
  fabric_counter(ERR_PROTOCOL, count_after);
  read_register(stream_block(stream) + int'(SREG_ERR_COUNT), errors_after);
  if (int_status != 32'(1) << ERR_PROTOCOL) begin
    mkc_tb_error($sformatf("%s: INT_STATUS 0x%08h, expected bit %0d alone", what, int_status,
                           ERR_PROTOCOL));
  end
  if (count_after != count_before + 1) begin
    mkc_tb_error($sformatf("%s: COUNTER[ERR_PROTOCOL] went from %0d to %0d", what, count_before,
                           count_after));
  end
  if (errors_after != errors_before + 1) begin
    mkc_tb_error($sformatf("%s: S_ERR_COUNT[%0d] went from %0d to %0d", what, stream,
                           errors_before, errors_after));
  end
  fabric_expect_state(stream, STREAM_NORMAL, what);

  // W goes on
  case (kind)
    STRAY_COMPLETION_BEFORE_GRANT: begin
      if (!home.release_grant(line, edge_count + 2))
        mkc_tb_error($sformatf("%s: no grant held for line 0x%0h", what, line));
    end
    STRAY_SECOND_COMPLETION: release_held_line(older_line, FAB_OK, edge_count + 2, what);
    default: release_held_line(line, FAB_OK, edge_count + 2, what);
  endcase
  wait_quiet();
  if (!burst.ops[0].committed) mkc_tb_error($sformatf("%s: W did not commit", what));
  if (older != null && !older.ops[0].committed)
    mkc_tb_error($sformatf("%s: the older write did not commit", what));
  fabric_service_log();
endtask

task automatic test_fabric_unexpected_write_tag();
  start_up();
  for (int round = 0; round < 2 * STRAY_CASES; round++) begin
    fabric_stray_case(round, mkc_tb_stray_e'(round % STRAY_CASES));
  end
  check_counters();
  if (irq) mkc_tb_error("irq high after every status bit was cleared");
  expect_reached("protocol_error_write_tag");
endtask

// TAG REUSE AHEAD OF THE ACKNOWLEDGE
// Acknowledges reach slice 0 40 cycles late, so a write that reuses a freed tag reaches the home
// before the acknowledge of the tag's previous write. The home must hold it, and does so at least
// once here.
task automatic test_tag_reuse_ack();
  longint line = traffic.data_line(0);
  start_up();
  for (int index = 0; index < 80; index++) begin
    int stream = index % NUM_STREAMS;
    line = line_on_slice(line + 1, (index % 4 == 3 && NUM_SLICES > 1) ? 1 : 0);
    traffic.aw_queue.push_back(traffic.make_full_write(stream, line, 1, 1 + index % 3, 0));
    if (index % 8 == 7) wait_cycles(mkc_tb_range(0, 20));
  end
  wait_quiet();
  $display("RESULT tag_reuse_ack requests_held_for_ack=%0d", home.tag_waits);
  if (home.tag_waits == 0) mkc_tb_error("no request overtook the acknowledge of its tag");
endtask

// RETRY TIMING
// Random traffic with refusals; the home model checks every retry and credit grant against the
// home settings, and the figures are printed.
task automatic test_retry_timing();
  start_up();
  traffic.use_streams(4);
  start_random(cfg.num_bursts);
  wait_quiet();
  $display(
      "RESULT retry_timing retries=%0d retry_latency_max=%0d grant_gap_min=%0d grant_gap_max=%0d grants_ahead=%0d",
      home.retries, home.retry_latency_max, home.grant_gap_min, home.grant_gap_max,
      home.grants_ahead);
  if (home.retries < 20) mkc_tb_error($sformatf("only %0d refusals", home.retries));
endtask
