// ORDERING TEST SETUP
function automatic void configure_ordering_test();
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
    "read_leave_lookup": begin
      cfg.aw_valid_percent = 100;
      cfg.w_valid_percent  = 100;
      cfg.ar_valid_percent = 100;
      cfg.bready_percent   = 100;
      cfg.rready_percent   = 100;
      cfg.w_lag_max        = 0;
      cfg.cpu_poll_percent = 0;
      cfg.set_wr_latency(20, 30);
    end
    default: ;
  endcase
endfunction

// LOOKUP AS A READ LEAVES ITS LINE
// Read R of stream 0 holds line L at the home until the test lets its data go. A write or a
// read of another stream on L is presented at a fixed cycle, and R's last data flit is placed
// from 12 cycles before it to 20 cycles after it, so that in one of the rounds the new operation
// looks L up in the cycle R leaves the line. The home checks that the new operation's request
// comes no earlier than the cycle after R's last flit, and the model checks the data of both.
// The first round, with R long gone, gives the new operation's own latency from AW or AR to
// request, and the sweep must have rounds on both sides: some at that latency and some held
// longer by R.
task automatic test_read_leave_lookup();
  int other = NUM_STREAMS - 1;
  start_up();
  for (int kind = 0; kind < 2; kind++) begin
    longint own_latency = -1;
    int     held_rounds = 0;
    int     free_rounds = 0;
    for (int delta = -12; delta <= 20; delta++) begin
      longint      line = fresh_line();
      longint      present;
      longint      latency;
      mkc_tb_burst held;
      mkc_tb_burst next;
      void'(plan_home_line(line, 0, FAB_OK, -1, 1, 0));
      held = traffic.make_full_read(0, line, 1, 1, 1);
      traffic.ar_queue.push_back(held);
      wait_request(held.ops[0], "held read");

      if (kind == 0) next = traffic.make_full_write(other, line, 1, 2, 0);
      else next = traffic.make_full_read(other, line, 1, 3, 0);
      present = edge_count + 20;
      release_held_line(line, FAB_OK, present + delta, "held read");
      while (edge_count < present) wait_cycles(1);
      if (kind == 0) traffic.aw_queue.push_back(next);
      else traffic.ar_queue.push_back(next);
      wait_quiet();

      if (next.ops[0].req_cycle < 0) begin
        mkc_tb_error($sformatf("%s on line 0x%0h never reached the fabric", next.describe(), line));
        continue;
      end
      latency = next.ops[0].req_cycle - next.addr_cycle;
      if (own_latency < 0) own_latency = latency;
      if (latency > own_latency) held_rounds++;
      else free_rounds++;
    end
    $display("RESULT read_leave_lookup %s own_latency=%0d held_rounds=%0d free_rounds=%0d",
             kind ? "read" : "write", own_latency, held_rounds, free_rounds);
    if (held_rounds == 0 || free_rounds < 2) begin
      mkc_tb_error($sformatf("the %s rounds do not straddle the read's leaving cycle",
                             kind ? "read" : "write"));
    end
  end
  expect_reached("lookup_at_read_tail_leave");
endtask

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
    plan = plan_home_line(line, 1, FAB_OK, (round == 1) ? 40 : 150, 0, 0);
    plan.refuse = (round == 2);
    write_burst = traffic.make_full_write(0, line, 1, 3, 0);
    if (round == 1) write_burst.w_lag = 150;
    traffic.aw_queue.push_back(write_burst);
    wait_accepted(write_burst, "write W");
    read_a = traffic.make_full_read(0, line + 1, 1, 5, 0);
    read_b = traffic.make_full_read(0, traffic.data_line(1) + round * 128, 64, 5, 1);
    read_c = traffic.make_full_read(0, traffic.data_line(2) + round * 128, 32, 5, 1);
    traffic.ar_queue.push_back(read_a);
    traffic.ar_queue.push_back(read_b);
    traffic.ar_queue.push_back(read_c);
    wait_accepted(read_c, "read C");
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

// RESET WITH ACKNOWLEDGES IN TRANSIT
// Data W0 goes to slice 0, whose acknowledges arrive 60 cycles late, and flag W1 to slice 1.
// Reset comes once the flag is visible and W0's commit is still queued at slice 0.
task automatic test_reset_ack_transit();
  start_up();
  for (int round = 0; round < 3; round++) begin
    mkc_tb_burst data_write;
    mkc_tb_burst flag_write;
    longint      data_line = line_on_slice(traffic.data_line(0) + round * 16, 0);
    longint      flag_line = line_on_slice(traffic.flag_line(0) + round * 16, 1);
    int          waited = 0;
    data_write = traffic.make_full_write(0, data_line, 1, 1, 0);
    flag_write = traffic.make_full_write(0, flag_line, 1, 2, 0);
    make_flag(flag_write, data_write);
    void'(plan_home_line(data_line, 1, FAB_OK, -1, 1, 0));
    void'(plan_home_line(flag_line, 1, FAB_OK, -1, 1, 0));
    traffic.aw_queue.push_back(data_write);
    traffic.aw_queue.push_back(flag_write);
    wait_data_in(data_line, "W0");
    wait_data_in(flag_line, "W1");
    release_held_line(data_line, FAB_OK, edge_count + 3, "W0");
    release_held_line(flag_line, FAB_OK, edge_count + 4, "W1");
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
    make_flag(flag_write, data_write);
    traffic.aw_queue.push_back(data_write);
    traffic.aw_queue.push_back(flag_write);
    wait_quiet();
  end
  mkc_tb_note($sformatf("acknowledges applied at reset: %0d", home.acks_applied_at_reset));
endtask
