// SETUP
function automatic void configure_review_test();
  case (cfg.test)
    "fence_read_tags": begin
      cfg.ar_valid_percent = 100;
      cfg.rready_percent   = 100;
    end
    "reset_ack_transit": begin
      cfg.ack_delay_max       = 0;
      cfg.ack_order_per_slice = 1;
      cfg.ack_slice_delay[0]  = 60;
      cfg.cpu_poll_percent    = 100;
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
    "split_abort_flag": begin
      cfg.cpu_poll_percent = 100;
      cfg.set_wr_latency(200, 240);
    end
    "retry_timing": begin
      cfg.retry_permille = 150;
    end
    default: ;
  endcase
endfunction

// HELPERS
function automatic mkc_tb_home_plan review_plan(longint line, int kind, int status, int latency,
                                                bit hold, bit drop);
  mkc_tb_home_plan plan = new();
  plan.kind    = kind;
  plan.status  = status;
  plan.latency = latency;
  plan.hold    = hold;
  plan.drop    = drop;
  home.plan_line(line, plan);
  return plan;
endfunction

// The first line at or after start that hashes to the slice.
function automatic longint review_line_on_slice(longint start, int slice);
  longint line = start;
  while (mkc_tb_slice(line, NUM_SLICES) != slice) line++;
  return line;
endfunction

// Same data with random sparse strobes.
function automatic mkc_tb_burst review_partial_write(int stream, longint line, int id);
  mkc_tb_burst burst = traffic.make_full_write(stream, line, 1, id, 0);
  foreach (burst.wstrb[beat]) begin
    beat_strb_t sparse;
    for (int word = 0; word < LINE_BYTES / 32; word++) sparse[word*32+:32] = $urandom();
    burst.wstrb[beat] = burst.wstrb[beat] & sparse;
  end
  burst.split(cfg.row_bytes, traffic.next_op_uid);
  burst.merge_write_data(cfg.row_bytes);
  return burst;
endfunction

// A stimulus step that does not come in time fails the test rather than hanging it.
task automatic review_wait_accepted(mkc_tb_burst burst, string what);
  int waited = 0;
  while (burst.addr_cycle < 0) begin
    if (waited++ > 4000) begin
      mkc_tb_error($sformatf("%s not accepted after %0d cycles", what, waited));
      return;
    end
    wait_cycles(1);
  end
endtask

task automatic review_wait_w_done(mkc_tb_burst burst, string what);
  int waited = 0;
  while (burst.wlast_cycle < 0) begin
    if (waited++ > 4000) begin
      mkc_tb_error($sformatf("%s: W data not taken after %0d cycles", what, waited));
      return;
    end
    wait_cycles(1);
  end
endtask

task automatic review_wait_request(mkc_tb_line_op op, string what);
  int waited = 0;
  while (op.req_cycle < 0) begin
    if (waited++ > 4000) begin
      mkc_tb_error($sformatf("%s: no fabric request after %0d cycles", what, waited));
      return;
    end
    wait_cycles(1);
  end
endtask

task automatic review_wait_ack(mkc_tb_line_op op, string what);
  int waited = 0;
  while (op.ack_cycle < 0) begin
    if (waited++ > 4000) begin
      mkc_tb_error($sformatf("%s: no acknowledge after %0d cycles", what, waited));
      return;
    end
    wait_cycles(1);
  end
endtask

task automatic review_wait_data_in(longint line, string what);
  int waited = 0;
  while (!home.data_in(
      line
  )) begin
    if (waited++ > 4000) begin
      mkc_tb_error($sformatf("%s: write data not at the home after %0d cycles", what, waited));
      return;
    end
    wait_cycles(1);
  end
endtask

task automatic review_release(longint line, int status, longint due, string what);
  if (!home.release_line(line, status, due)) begin
    mkc_tb_error($sformatf("%s: the home holds nothing on line 0x%0h", what, line));
  end
endtask

task automatic review_write_timeout(int stream, int ticks);
  bit     slverr;
  longint access_cycle;
  apb_write(int'(REG_STREAM_BASE) + stream * STREAM_STRIDE + int'(SREG_TIMEOUT), 32'(ticks), 4'hF,
            slverr, access_cycle);
  if (slverr) mkc_tb_error($sformatf("APB write of S_TIMEOUT[%0d] got PSLVERR", stream));
  ref_model.note_timeout(stream, ticks, access_cycle);
endtask

task automatic review_reenable(int stream);
  bit     slverr;
  longint access_cycle;
  apb_write(int'(REG_STREAM_BASE) + stream * STREAM_STRIDE + int'(SREG_CMD), 32'h2, 4'hF, slverr,
            access_cycle);
  if (slverr) mkc_tb_error($sformatf("APB write of S_CMD[%0d] got PSLVERR", stream));
  ref_model.note_command(stream, 2, access_cycle);
endtask

function automatic void review_make_flag(mkc_tb_burst flag, mkc_tb_burst data);
  flag.is_flag = 1;
  foreach (data.ops[position]) flag.flag_deps.push_back(data.ops[position]);
  observer.add_flag_line(flag.ops[0].line_addr);
endfunction

// FENCED READ AND READ TAGS
// Strict read A waits on a slow write of its stream while relaxed reads B (64 lines) and C (32
// lines) of the same ID follow; together they ask for every read tag. The write is slow in three
// ways: a long completion, W data that comes late, and a refusal.
task automatic test_fence_read_tags();
  start_up();
  for (int round = 0; round < 3; round++) begin
    mkc_tb_burst     write_burst;
    mkc_tb_burst     read_a;
    mkc_tb_burst     read_b;
    mkc_tb_burst     read_c;
    longint          line = traffic.data_line(0) + round * 8;
    mkc_tb_home_plan plan;
    plan = review_plan(line, 1, FAB_OK, (round == 1) ? 40 : 150, 0, 0);
    plan.refuse = (round == 2);
    write_burst = traffic.make_full_write(0, line, 1, 3, 0);
    if (round == 1) write_burst.w_lag = 150;
    traffic.aw_queue.push_back(write_burst);
    review_wait_accepted(write_burst, "write W");
    read_a = traffic.make_full_read(0, line + 1, 1, 5, 0);
    read_b = traffic.make_full_read(0, traffic.data_line(1) + round * 128, 64, 5, 1);
    read_c = traffic.make_full_read(0, traffic.data_line(2) + round * 128, 32, 5, 1);
    traffic.ar_queue.push_back(read_a);
    traffic.ar_queue.push_back(read_b);
    traffic.ar_queue.push_back(read_c);
    review_wait_accepted(read_c, "read C");
    if (write_burst.ops[0].cmp_cycle >= 0) begin
      mkc_tb_error($sformatf("round %0d: write W completed before read C was accepted", round));
    end
    wait_quiet();
    mkc_tb_note($sformatf(
                "round %0d: W completion %0d, A request %0d, B and C done in cycles %0d and %0d",
                round,
                write_burst.ops[0].cmp_cycle,
                read_a.ops[0].req_cycle,
                read_b.resp_cycle,
                read_c.resp_cycle
                ));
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
      void'(review_plan(lines[index], 1, FAB_OK, -1, 1, 0));
      writes[index] = traffic.make_full_write(0, lines[index], 1, index + 1, index == 1);
      traffic.aw_queue.push_back(writes[index]);
    end
    for (int index = 0; index < 3; index++)
    review_wait_data_in(lines[index], $sformatf("W%0d", index));
    wait_cycles(round * 3);
    due = edge_count + 6;
    review_release(lines[2], FAB_DATA_ERR, due, "W2");
    review_release(lines[0], (round == 0) ? FAB_NONDATA_ERR : FAB_DATA_ERR, due + 1, "W0");
    review_release(lines[1], FAB_OK, due + 2, "W1");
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
    review_reenable(0);
    wait_cycles(20);
  end
endtask

// RESET WITH ACKNOWLEDGES IN TRANSIT
// Data W0 goes to slice 0, whose acknowledges arrive 60 cycles late, and flag W1 to slice 1.
// Reset comes once the flag is visible and W0's commit is still queued at slice 0.
task automatic test_reset_ack_transit();
  start_up();
  for (int round = 0; round < 3; round++) begin
    mkc_tb_burst data_write;
    mkc_tb_burst flag_write;
    longint      data_line = review_line_on_slice(traffic.data_line(0) + round * 16, 0);
    longint      flag_line = review_line_on_slice(traffic.flag_line(0) + round * 16, 1);
    int          waited = 0;
    data_write = traffic.make_full_write(0, data_line, 1, 1, 0);
    flag_write = traffic.make_full_write(0, flag_line, 1, 2, 0);
    review_make_flag(flag_write, data_write);
    void'(review_plan(data_line, 1, FAB_OK, -1, 1, 0));
    void'(review_plan(flag_line, 1, FAB_OK, -1, 1, 0));
    traffic.aw_queue.push_back(data_write);
    traffic.aw_queue.push_back(flag_write);
    review_wait_data_in(data_line, "W0");
    review_wait_data_in(flag_line, "W1");
    review_release(data_line, FAB_OK, edge_count + 3, "W0");
    review_release(flag_line, FAB_OK, edge_count + 4, "W1");
    while (!(flag_write.ops[0].version >= 0 && data_write.ops[0].ack_cycle >= 0) &&
    waited++
    < 2000) begin
      wait_cycles(1);
    end
    if (flag_write.ops[0].version < 0 || data_write.ops[0].version >= 0 || !data_write.ops[0].committed) begin
      mkc_tb_error($sformatf(
                   "round %0d: no flag visible with the data commit in transit (flag version %0d, data version %0d, data committed %0d)",
                   round,
                   flag_write.ops[0].version,
                   data_write.ops[0].version,
                   data_write.ops[0].committed
                   ));
    end
    observer.poll(flag_line, edge_count);
    assert_reset(mkc_tb_range(2, 8));
    observer.sweep(edge_count);
    if (data_write.ops[0].version < 0) begin
      mkc_tb_error($sformatf("round %0d: data commit sent before the reset was never applied", round
                   ));
    end
    wait_cycles(mkc_tb_range(0, 3));

    // same lines again after the reset
    data_write = traffic.make_full_write(0, data_line, 1, 1, 0);
    flag_write = traffic.make_full_write(0, flag_line, 1, 2, 0);
    review_make_flag(flag_write, data_write);
    traffic.aw_queue.push_back(data_write);
    traffic.aw_queue.push_back(flag_write);
    wait_quiet();
  end
  mkc_tb_note($sformatf("acknowledges applied at reset: %0d", home.acks_applied_at_reset));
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
  review_write_timeout(1, 1);
  review_write_timeout(2, 1);
  void'(review_plan(line, 1, -1, -1, 0, 1));
  first = traffic.make_full_write(1, line, 1, 1, 0);
  traffic.aw_queue.push_back(first);
  review_wait_request(first.ops[0], "write W0");
  queued = traffic.make_full_read(2, line, 1, 2, 0);
  traffic.ar_queue.push_back(queued);
  review_wait_accepted(queued, "read R");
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
  review_write_timeout(1, 1);
  review_write_timeout(2, 1);
  write_late_mode(2, 1);
  void'(review_plan(line, 0, -1, -1, 0, 1));
  first = traffic.make_full_read(1, line, 1, 1, 0);
  traffic.ar_queue.push_back(first);
  review_wait_request(first.ops[0], "read R0");
  queued = traffic.make_full_write(2, line, 1, 2, 0);
  traffic.aw_queue.push_back(queued);
  review_wait_accepted(queued, "write W");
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
  review_write_timeout(1, (slow_latency > 0) ? 0 : 1);
  void'(review_plan(
      line_shared, 0, -1, (slow_latency > 0) ? slow_latency : -1, 0, slow_latency == 0
  ));
  slow_read = traffic.make_full_read(1, line_shared, 1, 1, 0);
  traffic.ar_queue.push_back(slow_read);
  review_wait_request(slow_read.ops[0], "read of stream 1");

  void'(review_plan(line_older, 1, -1, -1, 1, 0));
  older = traffic.make_full_write(0, line_older, 1, 2, 0);
  traffic.aw_queue.push_back(older);
  review_wait_data_in(line_older, "older write");
  dropped = traffic.make_full_write(0, line_shared, 1, 3, 0);
  traffic.aw_queue.push_back(dropped);
  review_wait_w_done(dropped, "write D");
  wait_cycles(10);

  review_release(line_older, FAB_DATA_ERR, edge_count + 2, "older write");
  review_wait_ack(older.ops[0], "older write");
  failure_cycle = older.ops[0].cmp_cycle;
  review_reenable(0);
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
  void'(review_plan(line_older, 1, -1, -1, 1, 0));
  older      = traffic.make_full_write(0, line_older, 1, 1, 0);
  data_burst = traffic.make_full_write(0, traffic.data_line(0), 48, 2, 0);
  flag_burst = traffic.make_full_write(0, traffic.flag_line(0), 1, 3, 0);
  review_make_flag(flag_burst, data_burst);
  traffic.aw_queue.push_back(older);
  traffic.aw_queue.push_back(data_burst);
  traffic.aw_queue.push_back(flag_burst);
  review_wait_data_in(line_older, "older write");
  review_wait_request(data_burst.ops[4], "data line 4");
  foreach (data_burst.ops[position]) if (data_burst.ops[position].req_cycle >= 0) sent++;
  if (sent >= data_burst.ops.size() - 4) begin
    mkc_tb_error($sformatf(
                 "%0d of %0d data lines already sent at the failure", sent, data_burst.ops.size()));
  end
  review_release(line_older, FAB_NONDATA_ERR, edge_count + 2, "older write");
  review_wait_ack(older.ops[0], "older write");
  review_reenable(0);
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
  review_make_flag(flag_burst, data_burst);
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
    void'(review_plan(line_older, 1, -1, -1, 1, 0));
    void'(review_plan(line, 1, FAB_OK, 300, 0, 0));
    older = traffic.make_full_write(2, line_older, 1, 1, 0);
    traffic.aw_queue.push_back(older);
    review_wait_data_in(line_older, "older write of stream 2");
    first = traffic.make_full_write(1, line, 1, 2, 0);
    traffic.aw_queue.push_back(first);
    review_wait_request(first.ops[0], "T1");
    middle = traffic.make_full_write(2, line, 1, 3, 0);
    traffic.aw_queue.push_back(middle);
    review_wait_w_done(middle, "T2");
    if (round == 0) begin
      last = traffic.make_full_write(3, line, 1, 4, 0);
      traffic.aw_queue.push_back(last);
      review_wait_w_done(last, "T3");
    end else begin
      last = traffic.make_full_read(3, line, 1, 4, 0);
      traffic.ar_queue.push_back(last);
      review_wait_accepted(last, "T3");
    end
    wait_cycles(8);
    review_release(line_older, FAB_DATA_ERR, edge_count + 2, "older write of stream 2");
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
    review_reenable(2);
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
    void'(review_plan(line_older + round, 1, -1, -1, 1, 0));
    older = traffic.make_full_write(0, line_older + round, 1, 1, 0);
    traffic.aw_queue.push_back(older);
    review_wait_data_in(line_older + round, "older write");
    for (int index = 0; index < filler_count; index++) begin
      longint line = traffic.data_line(1) + round * 256 + index;
      void'(review_plan(line, 1, FAB_OK, 600, 0, 0));
      fillers.push_back(traffic.make_full_write(1, line, 1, 2, 0));
      traffic.aw_queue.push_back(fillers[index]);
    end
    review_wait_request(fillers[filler_count-1].ops[0], "last filler");
    dropped = traffic.make_full_write(0, traffic.data_line(0) + 320 + round, 1, 3, 0);
    dropped.w_lag = 250;
    traffic.aw_queue.push_back(dropped);
    review_wait_accepted(dropped, "write D");
    for (int index = 0; index < 4; index++) begin
      partials.push_back(review_partial_write(1, traffic.data_line(2) + round * 16 + index, 4));
      traffic.aw_queue.push_back(partials[index]);
    end
    wait_cycles(10);
    review_release(line_older + round, FAB_DATA_ERR, edge_count + 2, "older write");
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
    review_reenable(0);
    wait_cycles(8);
  end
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
    line = review_line_on_slice(line + 1, (index % 4 == 3 && NUM_SLICES > 1) ? 1 : 0);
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
