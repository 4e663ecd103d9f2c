// ORDERING TEST SETUP
function automatic void configure_ordering_test();
  case (cfg.test)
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
      void'(review_plan(line, 0, FAB_OK, -1, 1, 0));
      held = traffic.make_full_read(0, line, 1, 1, 1);
      traffic.ar_queue.push_back(held);
      review_wait_request(held.ops[0], "held read");

      if (kind == 0) next = traffic.make_full_write(other, line, 1, 2, 0);
      else next = traffic.make_full_read(other, line, 1, 3, 0);
      present = edge_count + 20;
      review_release(line, FAB_OK, present + delta, "held read");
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
