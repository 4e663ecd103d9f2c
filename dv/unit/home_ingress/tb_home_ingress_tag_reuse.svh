// BRIDGE TAG REUSE
// The bridge may reuse a write tag as soon as it sends the acknowledge, so the new write can
// reach the home first. The home holds it until that acknowledge has been applied.
localparam int unsigned REUSE_ROUNDS = 12;
localparam int unsigned REUSE_BOUND = 40;  // cycles a request or acknowledge may take

typedef struct {
  int unsigned            cycle;
  mkc_hn_tracker_t        id;
  mkc_hn_op_e             op;
  int                     port;
  int                     tag;
  logic [LINE_ADDR_W-1:0] line;
} reuse_slot_t;

reuse_slot_t reuse_slots[$];  // pipeline slots not yet claimed by the test
int unsigned reuse_wr_credits;
int unsigned reuse_rsp_credits;
int unsigned reuse_ack_clear[$];  // trackers whose acknowledge was applied this cycle
int unsigned reuse_acks[$];  // trackers named by in_tk_ack, in order
int unsigned reuse_ack_cycle[$];
int unsigned reuse_wait_max;
int reuse_held_tag;  // tag whose new write must wait, or -1

task automatic reuse_observe();
  if (io_rxreq_wr_credit) reuse_wr_credits++;
  if (io_rxrsp_credit) reuse_rsp_credits++;

  if (in_pl_request_q.valid && pl_in_ready_q) begin
    reuse_slot_t s;
    s.cycle = cycle;
    s.id    = in_pl_request_q.id;
    s.op    = in_pl_request_q.op;
    s.port  = (in_pl_request_q.port == IO_PORT) ? IO : int'(in_pl_request_q.port);
    s.tag   = int'(in_pl_request_q.tag);
    s.line  = in_pl_request_q.line_addr;
    if (s.port == IO && s.tag == reuse_held_tag) begin
      fail($sformatf("new write on tag %0d served before the tag's acknowledge", s.tag));
    end
    reuse_slots.push_back(s);
  end

  if (in_tk_ack.valid) begin
    reuse_acks.push_back(flat_of(in_tk_ack.id));
    reuse_ack_cycle.push_back(cycle);
    reuse_ack_clear.push_back(flat_of(in_tk_ack.id));
  end

  for (int p = 0; p < NP; p++) begin
    if (in_eg_retry_q[p].valid) begin
      fail($sformatf("retry of port %0d tag %0d with the pools idle", p, in_eg_retry_q[p].tag));
    end
    if (in_eg_credit_grant_q[p]) fail($sformatf("credit grant to port %0d with no retry", p));
  end
  if (in_rg_err[0].valid) fail($sformatf("error record %p with nothing unexpected", in_rg_err[0]));
endtask

// Inputs of a cycle are set before this call. Outputs are read after they settle, and the
// inputs of the next cycle start idle at its falling edge.
task automatic reuse_next();
  #1;
  reuse_observe();
  @(negedge clk);
  cycle++;
  drive_idle();
  tk_all_free = '0;
  while (reuse_ack_clear.size() != 0) tk_in_ack_expected_q[reuse_ack_clear.pop_front()] = 1'b0;
endtask

task automatic reuse_send_write(int tag, logic [LINE_ADDR_W-1:0] line);
  for (int waited = 0; reuse_wr_credits == 0; waited++) begin
    if (waited == REUSE_BOUND) begin
      fail($sformatf("no write lane credit for tag %0d", tag));
      return;
    end
    reuse_next();
  end
  reuse_wr_credits--;
  io_rxreq_wr_valid     = 1'b1;
  io_rxreq_wr.opcode    = FAB_WR_FULL;
  io_rxreq_wr.reserved  = 1'b0;
  io_rxreq_wr.tag       = 8'(tag);
  io_rxreq_wr.line_addr = line;
  reuse_next();
endtask

task automatic reuse_send_ack(int tag, bit commit);
  for (int waited = 0; reuse_rsp_credits == 0; waited++) begin
    if (waited == REUSE_BOUND) begin
      fail($sformatf("no response credit for the acknowledge of tag %0d", tag));
      return;
    end
    reuse_next();
  end
  reuse_rsp_credits--;
  io_rxrsp_valid  = 1'b1;
  io_rxrsp.commit = commit;
  io_rxrsp.tag    = 8'(tag);
  reuse_next();
endtask

// tracker and slot cycle of the write on tag, tracker -1 after a time-out
task automatic reuse_wait_slot(int tag, logic [LINE_ADDR_W-1:0] line, output int tracker,
                               output int unsigned at);
  tracker = -1;
  at      = 0;
  for (int waited = 0; waited <= REUSE_BOUND; waited++) begin
    foreach (reuse_slots[i]) begin
      if (reuse_slots[i].port == IO && reuse_slots[i].tag == tag) begin
        reuse_slot_t s;
        s = reuse_slots[i];
        reuse_slots.delete(i);
        tracker = flat_of(s.id);
        at      = s.cycle;
        if (s.id.kind != HN_KIND_IO_WRITE || s.op != HN_OP_WR_FULL || s.line != line) begin
          fail($sformatf("write on tag %0d reached the pipeline as %p", tag, s));
        end
        return;
      end
    end
    reuse_next();
  end
  fail($sformatf("write on tag %0d never reached the pipeline", tag));
endtask

task automatic reuse_wait_ack(int tracker, output int unsigned at);
  at = 0;
  for (int waited = 0; waited <= REUSE_BOUND; waited++) begin
    if (reuse_acks.size() != 0) begin
      int named;
      named = reuse_acks.pop_front();
      at    = reuse_ack_cycle.pop_front();
      if (named != tracker) begin
        fail($sformatf("acknowledge applied to tracker %0d, expected %0d", named, tracker));
      end
      return;
    end
    reuse_next();
  end
  fail($sformatf("acknowledge for tracker %0d never applied", tracker));
endtask

// The tracker stand-in leaves the request unanswered for a few cycles, then answers it and
// expects its acknowledge.
task automatic reuse_answer(int tracker);
  tk_in_answered_q[tracker]      = 1'b0;
  tk_in_ack_expected_q[tracker]  = 1'b0;
  tk_in_data_expected_q[tracker] = 1'b0;
  repeat (2 + $urandom_range(3)) reuse_next();
  tk_in_answered_q[tracker]     = 1'b1;
  tk_in_ack_expected_q[tracker] = 1'b1;
  reuse_next();
endtask

task automatic reuse_free(int tracker);
  tk_all_free[tracker] = 1'b1;
  reuse_next();
endtask

task automatic tag_reuse_test();
  int unsigned rounds_done;

  cycle  = 0;
  errors = 0;
  reuse_wr_credits  = 0;
  reuse_rsp_credits = 0;
  reuse_held_tag    = -1;
  reuse_wait_max    = 0;
  rounds_done       = 0;
  rst_n             = 1'b0;
  io_link_rst_n     = 1'b1;
  pl_in_init_done_q = 1'b0;
  pl_in_ready_q     = 1'b0;
  dt_in_write_ready = 1'b1;
  eg_in_retry_taken        = '1;
  eg_in_credit_grant_taken = '1;
  tk_all_free           = '0;
  tk_in_answered_q      = '0;
  tk_in_data_expected_q = '0;
  tk_in_ack_expected_q  = '0;
  tk_in_link_clean      = 1'b1;
  for (int t = 0; t < NT; t++) begin
    sn_in_expect_q[t] = '0;
    sn_in_drop_q[t]   = '0;
  end
  drive_idle();
  repeat (3) @(negedge clk);
  rst_n = 1'b1;
  repeat (5) @(negedge clk);
  pl_in_init_done_q = 1'b1;
  pl_in_ready_q     = 1'b1;

  for (int waited = 0; reuse_wr_credits < CREDITS || reuse_rsp_credits < CREDITS; waited++) begin
    if (waited == 2 * REUSE_BOUND) begin
      fail("the I/O port did not give out its initial credits");
      break;
    end
    reuse_next();
  end

  // Tag 0 is left out, because an idle read lane carries tag 0.
  for (int round = 0; round < REUSE_ROUNDS && errors == 0; round++) begin
    int                     tag;
    logic [LINE_ADDR_W-1:0] first_line;
    logic [LINE_ADDR_W-1:0] second_line;
    int                     first;
    int                     second;
    int unsigned            first_at;
    int unsigned            second_at;
    int unsigned            ack_at;
    int unsigned            hold;

    tag         = 1 + (round % (WRITE_TAGS_USED - 1));
    first_line  = LINE_ADDR_W'({$urandom, $urandom});
    second_line = LINE_ADDR_W'({$urandom, $urandom});

    reuse_send_write(tag, first_line);
    reuse_wait_slot(tag, first_line, first, first_at);
    if (first < 0) break;
    reuse_answer(first);

    // new write on the tag, acknowledge of the old one some cycles later
    reuse_send_write(tag, second_line);
    reuse_held_tag = tag;
    hold = 4 + $urandom_range(20);
    repeat (hold) reuse_next();
    reuse_send_ack(tag, 1'($urandom));
    reuse_wait_ack(first, ack_at);
    reuse_held_tag = -1;
    reuse_wait_slot(tag, second_line, second, second_at);
    if (second < 0) break;
    if (second_at <= ack_at) begin
      fail($sformatf("tag %0d: new write in %0d, acknowledge in %0d", tag, second_at, ack_at));
    end
    if (second == first) fail($sformatf("new write on tag %0d took busy tracker %0d", tag, first));
    if (second_at - ack_at > reuse_wait_max) reuse_wait_max = second_at - ack_at;

    // the old write keeps its tracker until B, then the new one ends in order
    repeat ($urandom_range(3)) reuse_next();
    reuse_free(first);
    reuse_answer(second);
    reuse_send_ack(tag, 1'b1);
    reuse_wait_ack(second, ack_at);
    reuse_free(second);
    rounds_done++;
  end

  repeat (10) reuse_next();
  if (reuse_slots.size() != 0) fail($sformatf("%0d unsent requests served", reuse_slots.size()));
  if (rounds_done != REUSE_ROUNDS) fail($sformatf("only %0d rounds done", rounds_done));
  $display("RESULT tag reuse rounds %0d, longest wait after the acknowledge %0d cycles",
           rounds_done, reuse_wait_max);
  if (errors == 0) $display("TEST PASSED");
  else $display("TEST FAILED with %0d errors", errors);
endtask
