typedef enum int {
  HOME_GRANT,
  HOME_CREDIT_GRANT,
  HOME_COMPLETION,
  HOME_RETRY,
  HOME_READ_DATA
} mkc_tb_home_kind_e;

// What a test wants the home to do with the next request for a line.
class mkc_tb_home_plan;
  int  kind    = -1;       // -1 any request, 0 read, 1 write
  int  status  = -1;       // completion status of a write, -1 random
  int  latency = -1;       // completion or read data after the request, -1 random
  bit  hold;               // no completion or data until release_line()
  bit  drop;               // never answered
  bit  refuse;             // refused once with a retry
  int  grant_delay = -1;   // data-buffer grant this many cycles after the request, -1 random
  bit  grant_hold;         // no data-buffer grant until release_grant()
  int  row_status[2] = '{-1, -1};  // read flit status per row, -1 random
  int  row_poison[2] = '{-1, -1};  // read flit poison per row, -1 random
  int  first_row = -1;     // row sent first at 256 bits, -1 random
  int  row_gap;            // the second read flit comes this many cycles after the first
  int  retry_status;       // status field of a refusal, which the bridge must ignore
  bit  place_refusal;      // retry and credit grant at the cycles below instead of the settings
  int  retry_delay = 2;    // retry after the request
  int  grant_offset;       // credit grant after the retry, negative for ahead of it
endclass

class mkc_tb_home_txn;
  int            tag;
  bit            is_write;
  longint        line_addr;
  int            slice;
  mkc_fab_op_e   opcode;
  longint        arrival;
  bit            granted;
  longint        grant_cycle = -1;
  int            rows_received;
  line_data_t    data   = '0;
  line_mask_t    mask   = '0;
  line_poison_t  poison = '0;
  longint        cmp_due;
  bit            completed;
  int            status;
  bit            dropped;
  int            rows_sent;
  bit            snapshot_taken;
  line_data_t    snapshot = '0;
  bit            held;             // completion or data waits for release_line()
  bit            grant_held;       // data-buffer grant waits for release_grant()
  bit            ack_received;
  mkc_tb_home_plan plan;
endclass

class mkc_tb_home_msg;
  longint            due;
  longint            order;
  mkc_tb_home_kind_e kind;
  int                slice;
  int                tag;
  int                status;
  int                row;
  line_poison_t      poison = '0;
  bit                planned;          // placed by a test, outside the home settings
  bit                stray;            // expected by no transaction of the bridge
  longint            port_cycle = -1;
  mkc_tb_home_txn    txn;
endclass

class mkc_tb_home_ack;
  longint        apply_cycle;
  int            tag;
  int            slice;
  bit            commit;
  mkc_tb_line_op writer;
endclass

class mkc_tb_home;
  mkc_tb_config    cfg;
  mkc_tb_memory    memory;
  mkc_tb_ref_model ref_model;

  // PORT SAMPLES
  bit              in_reset;
  bit              txreq_rd_valid;
  mkc_fab_req_t    txreq_rd;
  bit              txreq_wr_valid;
  mkc_fab_req_t    txreq_wr;
  bit              txrsp_valid;
  mkc_fab_ack_t    txrsp;
  bit              txdat_valid;
  mkc_fab_wdat_t   txdat;
  line_data_t      txdat_data;
  line_mask_t      txdat_mask;
  line_poison_t    txdat_poison;
  bit              rxreq_credit;
  bit              rxrsp_credit;
  bit              rxdat_credit;

  // PORT DRIVES
  bit              credit_out[4];     // read lane, write lane, response, data
  bit              rxreq_valid;
  mkc_fab_rxreq_t  rxreq;
  bit              rxrsp_valid;
  mkc_fab_rxrsp_t  rxrsp;
  bit              rxdat_valid;
  mkc_fab_rdat_t   rxdat;
  line_data_t      rxdat_data;
  line_poison_t    rxdat_poison;

  // STATE
  mkc_tb_home_txn  txns[int];
  mkc_tb_home_txn  waiters[longint][$];
  mkc_tb_home_txn  tag_waiters[int];     // request on a tag whose acknowledge is still in transit
  mkc_tb_home_plan plans[longint][$];
  mkc_tb_home_plan refused_plans[int];
  int              line_busy[longint];   // tag in flight on the line, as seen at the port
  longint          line_free_from[longint];
  bit              slot_taken[2][longint]; // retry and credit grant port cycles
  longint          refused_arrival[int];
  longint          retry_cycle[int];
  longint          grant_cycle[int];
  mkc_tb_home_msg  out_queue[3][$];      // request, response, data
  mkc_tb_home_ack  ack_pipe[$];
  bit              refused[int];
  int              reserved_grants[MAX_SLICES];
  int              bridge_credits[4];
  int              rx_credits[3];
  int              handout_left[4];
  longint          handout_start;
  longint          credit_returns[4][$];
  longint          message_order;
  bit              reset_seen = 1;
  int              flit_tag = -1;          // first row seen, second row expected next

  // statistics
  int              retries;
  int              requests_seen;
  int              blocked_waits;
  int              tag_waits;
  int              acks_applied_at_reset;
  int              retry_latency_max = -1;
  int              grant_gap_min = -1;
  int              grant_gap_max = -1;
  int              grants_ahead;
  int              opcodes_seen[8];
  int              credit_zero_cycles[4];  // cycles the bridge held no credit of a counter
  int              rx_credit_low[3] = '{RX_CREDITS, RX_CREDITS, RX_CREDITS};

  // CREDIT KNOBS
  bit              credit_hold[4];         // hand out no credit of the counter while set
  int              handout[4] = '{-1, -1, -1, -1};  // initial credits per counter, -1 from cfg
  bit              rx_hold[3];             // send nothing on the home channel while set
  bit              check_rx_credits;       // check the bridge's own RX credit returns
  longint          rx_first_cycle;
  int              rx_sent[3];             // messages at the port since reset
  int              rx_returned[3];         // credits the bridge returned since reset
  int              rx_owed[3];             // messages whose credit is due by now
  longint          rx_sent_cycles[3][$];

  // RESEND ORDER
  bit              check_resend_order;     // resends of a slice and lane follow their retries
  int              retry_number[int];      // port order of the retry of a refused tag
  int              next_retry_number;
  int              last_resend[MAX_SLICES][2];
  int              resends;

  // DIRECTED OVERRIDES
  // Set by directed tests for the next transaction on a line, on top of the random knobs.
  int              refuse_line[longint];       // refusals still to give
  int              wr_latency_line[longint];   // completion this many cycles after the request
  longint          wr_complete_at[longint];    // completion in this cycle, if later than the data
  int              cmp_status_line[longint];   // status of the next completion
  int              rd_latency_line[longint];   // read data this many cycles after the request
  bit              drop_line[longint];         // never answer the next transaction

  function new(mkc_tb_config config_value, mkc_tb_memory memory_value, mkc_tb_ref_model ref_value);
    cfg       = config_value;
    memory    = memory_value;
    ref_model = ref_value;
  endfunction

  // LINK RESET
  // Acknowledges the bridge sent before the reset are applied first, in transit or queued at a
  // slice, and only then is the rest abandoned and every line it blocked restored.
  function void abandon(longint now);
    while (ack_pipe.size() > 0) begin
      mkc_tb_home_ack ack = ack_pipe.pop_front();
      if (apply_ack(ack, now, 0)) acks_applied_at_reset++;
    end
    foreach (txns[tag]) begin
      if (txns[tag].completed && memory.is_blocked(
              txns[tag].line_addr
          ) && memory.get(
              txns[tag].line_addr
          ).blocked_tag == tag) begin
        memory.restore(txns[tag].line_addr);
      end
    end
    txns.delete();
    waiters.delete();
    tag_waiters.delete();
    refused_plans.delete();
    line_busy.delete();
    line_free_from.delete();
    slot_taken[0].delete();
    slot_taken[1].delete();
    refused_arrival.delete();
    retry_cycle.delete();
    grant_cycle.delete();
    for (int channel = 0; channel < 3; channel++) begin
      out_queue[channel].delete();
      rx_credits[channel] = 0;
    end
    refused.delete();
    for (int slice = 0; slice < MAX_SLICES; slice++) reserved_grants[slice] = 0;
    for (int counter = 0; counter < 4; counter++) begin
      bridge_credits[counter] = 0;
      handout_left[counter]   = 0;
      credit_returns[counter].delete();
      credit_out[counter] = 0;
    end
    retry_number.delete();
    for (int slice = 0; slice < MAX_SLICES; slice++) last_resend[slice] = '{-1, -1};
    for (int channel = 0; channel < 3; channel++) begin
      rx_sent[channel]     = 0;
      rx_returned[channel] = 0;
      rx_owed[channel]     = 0;
      rx_sent_cycles[channel].delete();
    end
    flit_tag    = -1;
    rxreq_valid = 0;
    rxrsp_valid = 0;
    rxdat_valid = 0;
  endfunction

  function void push_message(int channel, mkc_tb_home_msg message);
    int position;
    message.order = message_order++;
    position = out_queue[channel].size();
    while (position > 0 && out_queue[channel][position-1].due > message.due) position--;
    out_queue[channel].insert(position, message);
  endfunction

  function mkc_tb_home_msg new_message(mkc_tb_home_kind_e kind, longint due, int slice, int tag);
    mkc_tb_home_msg message = new();
    message.kind  = kind;
    message.due   = due;
    message.slice = slice;
    message.tag   = tag;
    return message;
  endfunction

  function void return_credit(int counter, longint now);
    int delay_max = cfg.credit_return_max;
    if (counter < 2 && cfg.request_delay_max >= 0) delay_max = cfg.request_delay_max;
    credit_returns[counter].push_back(now + 1 + mkc_tb_range(0, delay_max));
  endfunction

  function int initial_credits(int counter);
    if (handout[counter] >= 0) return handout[counter];
    if (counter < 2 && cfg.request_credits >= 0) return cfg.request_credits;
    return cfg.tx_credits;
  endfunction

  function void use_credit(int counter, string name);
    if (bridge_credits[counter] <= 0) begin
      mkc_tb_error($sformatf("bridge sent on the %s without a credit", name));
    end
    bridge_credits[counter]--;
  endfunction

  // TEST DIRECTIONS
  function void plan_line(longint line, mkc_tb_home_plan plan);
    plans[line].push_back(plan);
  endfunction

  // One more credit of the counter, at the port in the given cycle unless earlier returns are
  // still queued.
  function void give_credit(int counter, longint port_cycle);
    int position = credit_returns[counter].size();
    while (position > 0 && credit_returns[counter][position-1] > port_cycle) position--;
    credit_returns[counter].insert(position, port_cycle);
  endfunction

  function mkc_tb_home_plan take_plan(longint line, bit is_write);
    mkc_tb_home_plan plan;
    if (!plans.exists(line)) return null;
    foreach (plans[line][position]) begin
      plan = plans[line][position];
      if (plan.kind >= 0 && plan.kind != int'(is_write)) continue;
      plans[line].delete(position);
      if (plans[line].size() == 0) plans.delete(line);
      return plan;
    end
    return null;
  endfunction

  function mkc_tb_home_txn txn_on_line(longint line, bit is_write);
    foreach (txns[tag]) begin
      if (txns[tag].line_addr == line && txns[tag].is_write == is_write) return txns[tag];
    end
    return null;
  endfunction

  // A held write has all its data at the home.
  function bit data_in(longint line);
    mkc_tb_home_txn txn = txn_on_line(line, 1);
    return txn != null && txn.rows_received == cfg.rows_per_line;
  endfunction

  // Lets a held transaction go: its completion (or read data) is at the port in cycle due, or
  // as soon as the data is in for a write that has not sent it yet.
  function bit release_line(longint line, int status, longint due);
    foreach (txns[tag]) begin
      mkc_tb_home_txn txn = txns[tag];
      if (txn.line_addr != line || !txn.held) continue;
      txn.held    = 0;
      txn.status  = status;
      txn.cmp_due = due;
      if (txn.is_write) begin
        if (txn.rows_received == cfg.rows_per_line) queue_completion(txn, due - 1);
      end else begin
        queue_read_data(txn, due);
      end
      return 1;
    end
    return 0;
  endfunction

  // CYCLE
  function void step(longint now);
    if (in_reset) begin
      if (!reset_seen) abandon(now);
      reset_seen = 1;
      for (int counter = 0; counter < 4; counter++) credit_out[counter] = 0;
      rxreq_valid = 0;
      rxrsp_valid = 0;
      rxdat_valid = 0;
      return;
    end
    if (reset_seen) begin
      reset_seen     = 0;
      handout_start  = now + 1 + mkc_tb_range(0, 2);
      rx_first_cycle = now + 1;
      for (int counter = 0; counter < 4; counter++) begin
        handout_left[counter] = initial_credits(counter);
      end
    end

    // credits in this cycle
    for (int counter = 0; counter < 4; counter++) begin
      if (credit_out[counter]) bridge_credits[counter]++;
      if (credit_hold[counter] && bridge_credits[counter] == 0) credit_zero_cycles[counter]++;
    end
    if (check_rx_credits && now >= rx_first_cycle) begin
      check_rx_credit(0, rxreq_credit, now);
      check_rx_credit(1, rxrsp_credit, now);
      check_rx_credit(2, rxdat_credit, now);
    end
    if (rxreq_credit) rx_credits[0]++;
    if (rxrsp_credit) rx_credits[1]++;
    if (rxdat_credit) rx_credits[2]++;

    // messages from the bridge
    if (txrsp_valid) receive_ack(now);
    if (txreq_wr_valid) receive_request(1, txreq_wr, now);
    if (txreq_rd_valid) receive_request(0, txreq_rd, now);
    if (txdat_valid) receive_data(now);
    apply_acks(now);

    // messages to the bridge in the next cycle
    rxreq_valid = 0;
    rxrsp_valid = 0;
    rxdat_valid = 0;
    for (int channel = 0; channel < 3; channel++) send_message(channel, now + 1);
    note_rx_sent(0, rxreq_valid, now + 1);
    note_rx_sent(1, rxrsp_valid, now + 1);
    note_rx_sent(2, rxdat_valid, now + 1);

    for (int counter = 0; counter < 4; counter++) begin
      credit_out[counter] = 0;
      if (credit_hold[counter]) continue;
      if (now + 1 >= handout_start && handout_left[counter] > 0) begin
        credit_out[counter] = 1;
        handout_left[counter]--;
      end else if (credit_returns[counter].size() > 0 && credit_returns[counter][0] <= now + 1) begin
        credit_out[counter] = 1;
        void'(credit_returns[counter].pop_front());
      end
    end
  endfunction

  // RX CREDITS
  // The bridge owes RX_CREDITS from cycle 1 and the credit of a message at the port in cycle n
  // from cycle n+2 at the latest. Its wire must be high in every cycle it owes one, and it
  // never returns more than it has been sent.
  function void check_rx_credit(int channel, bit credit, longint now);
    string names[3] = '{"request", "response", "data"};
    int    owed;
    while (rx_sent_cycles[channel].size() > 0 && rx_sent_cycles[channel][0] <= now - 2) begin
      void'(rx_sent_cycles[channel].pop_front());
      rx_owed[channel]++;
    end
    owed = RX_CREDITS + rx_owed[channel] - rx_returned[channel];
    if (owed > 0 && !credit) begin
      mkc_tb_error(
          $sformatf(
          "bridge owes %0d %s credits to the home and its credit wire is low", owed, names[channel]
          ));
    end
    if (credit) begin
      rx_returned[channel]++;
      if (rx_returned[channel] > RX_CREDITS + rx_sent[channel]) begin
        mkc_tb_error($sformatf(
                     "bridge returned %s credit %0d after only %0d messages",
                     names[channel],
                     rx_returned[channel],
                     rx_sent[channel]
                     ));
      end
    end
  endfunction

  function void note_rx_sent(int channel, bit valid, longint port_cycle);
    if (port_cycle > rx_first_cycle + RX_CREDITS + 2 && rx_credits[channel] < rx_credit_low[channel])
      rx_credit_low[channel] = rx_credits[channel];
    if (!valid) return;
    rx_sent[channel]++;
    rx_sent_cycles[channel].push_back(port_cycle);
  endfunction

  // REQUESTS
  function void receive_request(bit write_lane, mkc_fab_req_t req, longint now);
    int              tag   = int'(req.tag);
    int              slice = int'(req.slice);
    longint          line  = longint'(req.line_addr);
    mkc_tb_home_txn  txn;
    mkc_tb_home_plan plan;
    requests_seen++;
    opcodes_seen[int'(req.opcode)]++;
    ref_model.fabric_request(write_lane, req, now);
    if (req.reserved) begin
      if (reserved_grants[slice] <= 0) begin
        mkc_tb_error($sformatf("resend of tag %0d to slice %0d without a credit grant", tag, slice
                     ));
      end else begin
        reserved_grants[slice]--;
      end
      if (!refused.exists(tag)) begin
        mkc_tb_error($sformatf("resend of tag %0d that the home never refused", tag));
      end
      refused.delete(tag);
      note_resend(tag, slice, write_lane);
      if (refused_plans.exists(tag)) begin
        plan = refused_plans[tag];
        refused_plans.delete(tag);
      end
    end else begin
      use_credit(write_lane ? 1 : 0, write_lane ? "write lane" : "read lane");
      return_credit(write_lane ? 1 : 0, now);
      check_line_free(tag, line, now);
      plan = take_plan(line, write_lane);
    end
    if (slice >= cfg.num_slices) return;

    txn           = new();
    txn.tag       = tag;
    txn.is_write  = write_lane;
    txn.line_addr = line;
    txn.slice     = slice;
    txn.opcode    = req.opcode;
    txn.plan      = plan;

    // refusal
    if (!req.reserved && (plan != null && plan.refuse || mkc_tb_chance(
            cfg.retry_permille
        ) || take_refusal(
            txn.line_addr
        ))) begin
      if (refuse(txn, now)) return;
    end

    // A reused tag can overtake the acknowledge of its previous write; it waits for it.
    if (txns.exists(tag)) begin
      if (txns[tag].is_write && txns[tag].ack_received && !tag_waiters.exists(tag)) begin
        tag_waits++;
        tag_waiters[tag] = txn;
        if (cfg.verbose > 0) begin
          mkc_tb_note(
              $sformatf(
              "request on tag %0d waits for the acknowledge of line 0x%0h", tag, txns[tag].line_addr
              ));
        end
      end else begin
        mkc_tb_error($sformatf(
                     "request on tag %0d while the home still holds its transaction on line 0x%0h without an acknowledge",
                     tag,
                     txns[tag].line_addr
                     ));
      end
      return;
    end
    admit(txn, now);
  endfunction

  // Credit grants carry no tag and match refusals of their slice in retry order, so on one lane
  // the resends of a slice leave in that order.
  function void note_resend(int tag, int slice, bit write_lane);
    int number = retry_number.exists(tag) ? retry_number[tag] : -1;
    resends++;
    retry_number.delete(tag);
    if (!check_resend_order || slice >= MAX_SLICES || number < 0) return;
    if (number < last_resend[slice][write_lane]) begin
      mkc_tb_error($sformatf(
                   "resend of tag %0d (retry %0d) on slice %0d after the resend of retry %0d",
                   tag,
                   number,
                   slice,
                   last_resend[slice][write_lane]
                   ));
    end
    last_resend[slice][write_lane] = number;
  endfunction

  function int grants_owed();
    int count = 0;
    foreach (out_queue[0][position]) if (out_queue[0][position].kind == HOME_CREDIT_GRANT) count++;
    return count;
  endfunction

  // A credit grant for a test, outside any refusal.
  function void inject_credit_grant(int slice, longint due);
    mkc_tb_home_msg grant = new_message(HOME_CREDIT_GRANT, due, slice, 0);
    grant.planned = 1;
    push_message(0, grant);
  endfunction

  // A message no transaction of the bridge expects. The home keeps no state for it and the
  // reference model is not told, so the test states what the bridge must log.
  function mkc_tb_home_msg inject_stray(mkc_tb_home_kind_e kind, int slice, int tag, int status,
                                        longint due);
    mkc_tb_home_msg message = new_message(kind, due, slice, tag);
    int channel = (kind inside {HOME_GRANT, HOME_CREDIT_GRANT}) ? 0 :
                  (kind == HOME_READ_DATA) ? 2 : 1;
    message.status  = status;
    message.planned = 1;
    message.stray   = 1;
    push_message(channel, message);
    return message;
  endfunction

  // Two operations on one line are never in flight together: a write until its acknowledge is at
  // the port, a read until the cycle after its last data flit.
  function void check_line_free(int tag, longint line, longint now);
    if (line_busy.exists(line)) begin
      mkc_tb_error($sformatf(
                   "home: request tag %0d on line 0x%0h while tag %0d is in flight there",
                   tag,
                   line,
                   line_busy[line]
                   ));
    end else if (line_free_from.exists(line) && now < line_free_from[line]) begin
      mkc_tb_error(
          $sformatf(
          "home: request tag %0d on line 0x%0h in the cycle of the last read flit", tag, line));
    end
    line_busy[line] = tag;
  endfunction

  function void line_done(longint line, int tag, longint free_from);
    if (line_busy.exists(line) && line_busy[line] == tag) line_busy.delete(line);
    line_free_from[line] = free_from;
  endfunction

  // The bridge may ask for a line before its acknowledge for that line has arrived here.
  function void admit(mkc_tb_home_txn txn, longint now);
    if (memory.is_blocked(txn.line_addr) || waiters.exists(txn.line_addr)) begin
      blocked_waits++;
      waiters[txn.line_addr].push_back(txn);
      txns[txn.tag] = txn;
      return;
    end
    accept(txn, now);
  endfunction

  // RETRY
  // The retry is at the port within refuse_delay_max cycles of the request and the credit grant
  // credit_grant_min to credit_grant_max cycles after the retry, or ahead of it. Both go out in
  // port cycles reserved here and ahead of other messages, so the figures hold whatever else
  // is queued. A request that finds no free cycle is not refused.
  function bit free_slot(int table_index, longint low, longint high, output longint slot);
    int count = 0;
    int pick;
    slot = -1;
    for (longint port_cycle = low; port_cycle <= high; port_cycle++) begin
      if (!slot_taken[table_index].exists(port_cycle)) count++;
    end
    if (count == 0) return 0;
    pick = mkc_tb_range(0, count - 1);
    for (longint port_cycle = low; port_cycle <= high; port_cycle++) begin
      if (slot_taken[table_index].exists(port_cycle)) continue;
      if (pick == 0) begin
        slot = port_cycle;
        return 1;
      end
      pick--;
    end
    return 0;
  endfunction

  function bit refuse(mkc_tb_home_txn txn, longint now);
    longint retry_due;
    longint grant_due;
    if (txn.plan != null && txn.plan.place_refusal) return refuse_planned(txn, now);
    if (!free_slot(0, now + (cfg.grant_first ? 2 : 1), now + cfg.refuse_delay_max, retry_due))
      return 0;
    if (cfg.grant_first) begin
      if (!free_slot(1, now + 1, retry_due - 1, grant_due)) return 0;
    end else if (!free_slot(
            1, retry_due + cfg.credit_grant_min, retry_due + cfg.credit_grant_max, grant_due
        )) begin
      return 0;
    end
    slot_taken[0][retry_due] = 1;
    slot_taken[1][grant_due] = 1;
    push_message(1, new_message(HOME_RETRY, retry_due, txn.slice, txn.tag));
    push_message(0, new_message(HOME_CREDIT_GRANT, grant_due, txn.slice, txn.tag));
    refused[txn.tag]         = 1;
    refused_arrival[txn.tag] = now;
    if (txn.plan != null) begin
      txn.plan.refuse         = 0;
      refused_plans[txn.tag]  = txn.plan;
    end
    retries++;
    return 1;
  endfunction

  // A refusal placed by the test. Its cycles are kept out of the figure checks.
  function bit refuse_planned(mkc_tb_home_txn txn, longint now);
    longint         retry_due = now + ((txn.plan.retry_delay > 0) ? txn.plan.retry_delay : 1);
    longint         grant_due = retry_due + txn.plan.grant_offset;
    mkc_tb_home_msg retry;
    mkc_tb_home_msg grant;
    if (grant_due <= now) grant_due = now + 1;
    retry         = new_message(HOME_RETRY, retry_due, txn.slice, txn.tag);
    retry.status  = txn.plan.retry_status;
    retry.planned = 1;
    grant         = new_message(HOME_CREDIT_GRANT, grant_due, txn.slice, txn.tag);
    grant.planned = 1;
    push_message(1, retry);
    push_message(0, grant);
    refused[txn.tag] = 1;
    if (grant_due > now + 200) ref_model.response_delayed(txn.tag, grant_due + 1, now);
    txn.plan.refuse         = 0;
    txn.plan.place_refusal  = 0;
    refused_plans[txn.tag]  = txn.plan;
    retries++;
    return 1;
  endfunction

  function void accept(mkc_tb_home_txn txn, longint now);
    int              slice = txn.slice;
    mkc_tb_home_plan plan  = txn.plan;
    txn.arrival = now;
    txns[txn.tag] = txn;
    if (txn.is_write) begin
      bit     late;
      longint grant_due = now + mkc_tb_range(cfg.grant_delay_min, cfg.grant_delay_max);
      if (plan != null && plan.grant_delay >= 0) grant_due = now + plan.grant_delay;
      txn.grant_held = plan != null && plan.grant_hold;
      if (!txn.grant_held) push_message(0, new_message(HOME_GRANT, grant_due, slice, txn.tag));
      txn.cmp_due = now + mkc_tb_range(cfg.wr_latency_min[slice], cfg.wr_latency_max[slice]);
      txn.status  = FAB_OK;
      if (mkc_tb_chance(cfg.cmp_error_permille)) begin
        txn.status = mkc_tb_percent(50) ? FAB_DATA_ERR : FAB_NONDATA_ERR;
      end
      txn.dropped = mkc_tb_chance(cfg.drop_permille) || take_drop(txn.line_addr);
      late        = !txn.dropped && mkc_tb_chance(cfg.late_permille);
      if (late) txn.cmp_due += cfg.late_cycles;
      if (plan != null) begin
        if (plan.latency >= 0) txn.cmp_due = now + plan.latency;
        if (plan.status >= 0) txn.status = plan.status;
        txn.held    = plan.hold;
        txn.dropped = plan.drop;
        late        = 0;
      end
      late = late || override_write(txn, now);

      // The completion cannot come before the data a delayed grant lets out.
      if (grant_due + 2 * cfg.rows_per_line + 2 > txn.cmp_due) begin
        txn.cmp_due = grant_due + 2 * cfg.rows_per_line + 2;
        late = late || txn.cmp_due > now + cfg.wr_latency_max[slice];
      end
      if (txn.dropped || late)
        ref_model.response_delayed(txn.tag, txn.dropped ? -1 : txn.cmp_due, now);
    end else begin
      longint due = now + mkc_tb_range(cfg.rd_latency_min[slice], cfg.rd_latency_max[slice]);
      if (rd_latency_line.exists(txn.line_addr)) begin
        due = now + rd_latency_line[txn.line_addr];
        rd_latency_line.delete(txn.line_addr);
      end
      txn.dropped = mkc_tb_chance(cfg.drop_permille) || take_drop(txn.line_addr);
      if (!txn.dropped && mkc_tb_chance(cfg.late_permille)) due += cfg.late_cycles;
      if (plan != null) begin
        if (plan.latency >= 0) due = now + plan.latency;
        txn.held    = plan.hold;
        txn.dropped = plan.drop;
      end
      if (txn.dropped || due + row_gap(txn) > now + cfg.rd_latency_max[slice]) begin
        ref_model.response_delayed(txn.tag, txn.dropped ? -1 : due + row_gap(txn), now);
      end
      if (txn.dropped || txn.held) return;
      queue_read_data(txn, due);
    end
  endfunction

  function int row_gap(mkc_tb_home_txn txn);
    return (txn.plan != null && cfg.rows_per_line > 1) ? txn.plan.row_gap : 0;
  endfunction

  function void queue_read_data(mkc_tb_home_txn txn, longint due);
    mkc_tb_home_plan plan = txn.plan;
    int first_row = (cfg.rows_per_line > 1) ? mkc_tb_range(0, 1) : 0;
    if (plan != null && plan.first_row >= 0 && cfg.rows_per_line > 1) first_row = plan.first_row;
    for (int count = 0; count < cfg.rows_per_line; count++) begin
      mkc_tb_home_msg message = new_message(
          HOME_READ_DATA, due + count * row_gap(txn), txn.slice, txn.tag
      );
      message.row    = (first_row + count) % cfg.rows_per_line;
      message.status = FAB_OK;
      message.poison = '0;
      if (mkc_tb_chance(cfg.rd_error_permille)) message.status = mkc_tb_range(1, 3);
      if (mkc_tb_chance(cfg.rd_poison_permille)) begin
        message.poison = line_poison_t'($urandom_range(255)) | line_poison_t'(1);
      end
      if (plan != null && plan.row_status[message.row] >= 0)
        message.status = plan.row_status[message.row];
      if (plan != null && plan.row_poison[message.row] >= 0)
        message.poison = line_poison_t'(plan.row_poison[message.row]);
      message.txn = txn;
      push_message(2, message);
    end
  endfunction

  // Lets a held data-buffer grant go in cycle due.
  function bit release_grant(longint line, longint due);
    foreach (txns[tag]) begin
      mkc_tb_home_txn txn = txns[tag];
      if (txn.line_addr != line || !txn.grant_held) continue;
      txn.grant_held = 0;
      if (txn.cmp_due < due + 2 * cfg.rows_per_line + 2)
        txn.cmp_due = due + 2 * cfg.rows_per_line + 2;
      push_message(0, new_message(HOME_GRANT, due, txn.slice, txn.tag));
      return 1;
    end
    return 0;
  endfunction

  function void queue_completion(mkc_tb_home_txn txn, longint now);
    mkc_tb_home_msg message = new_message(
        HOME_COMPLETION, (txn.cmp_due > now + 1) ? txn.cmp_due : now + 1, txn.slice, txn.tag
    );
    message.status = txn.status;
    message.txn    = txn;
    push_message(1, message);
  endfunction

  function bit take_drop(longint line);
    if (!drop_line.exists(line)) return 0;
    drop_line.delete(line);
    return 1;
  endfunction

  function bit take_refusal(longint line);
    if (!refuse_line.exists(line)) return 0;
    if (--refuse_line[line] <= 0) refuse_line.delete(line);
    return 1;
  endfunction

  // Returns 1 when the completion now lies beyond the usual latency, so the model can place
  // its timeout window.
  function bit override_write(mkc_tb_home_txn txn, longint now);
    longint line = txn.line_addr;
    bit     moved = 0;
    if (cmp_status_line.exists(line)) begin
      txn.status = cmp_status_line[line];
      cmp_status_line.delete(line);
    end
    if (wr_latency_line.exists(line)) begin
      txn.cmp_due = now + wr_latency_line[line];
      wr_latency_line.delete(line);
      moved = 1;
    end
    if (wr_complete_at.exists(line)) begin
      txn.cmp_due = wr_complete_at[line];
      wr_complete_at.delete(line);
      moved = 1;
    end
    return moved && !txn.dropped && txn.cmp_due > now + cfg.wr_latency_max[txn.slice];
  endfunction

  // DATA
  function void receive_data(longint now);
    int             tag = int'(txdat.tag);
    int             row = int'(txdat.beat);
    mkc_tb_home_txn txn;
    use_credit(3, "data channel");
    return_credit(3, now);
    if (cfg.rows_per_line > 1) begin
      if (flit_tag >= 0 && flit_tag != tag) begin
        mkc_tb_error($sformatf("data flit of tag %0d between the rows of tag %0d", tag, flit_tag));
      end
      flit_tag = (row == 0) ? tag : -1;
    end
    if (!txns.exists(
            tag
        ) || !txns[tag].is_write || !txns[tag].granted || txns[tag].grant_cycle >= now) begin
      mkc_tb_error($sformatf("data flit for tag %0d without a data-buffer grant", tag));
      return;
    end
    txn = txns[tag];
    if (int'(txdat.slice) != txn.slice) begin
      mkc_tb_error($sformatf(
                   "data flit of tag %0d names slice %0d, the request went to %0d",
                   tag,
                   txdat.slice,
                   txn.slice
                   ));
    end
    if (row != txn.rows_received || row >= cfg.rows_per_line) begin
      mkc_tb_error($sformatf(
                   "data flit of tag %0d is row %0d, expected row %0d", tag, row, txn.rows_received
                   ));
      return;
    end
    if (txdat.last != (row == cfg.rows_per_line - 1)) begin
      mkc_tb_error($sformatf("data flit of tag %0d row %0d has last %0d", tag, row, txdat.last));
    end
    for (int lane = 0; lane < cfg.row_bytes; lane++) begin
      txn.data[(row * cfg.row_bytes + lane) * 8 +: 8] = txdat_data[lane * 8 +: 8];
      txn.mask[row * cfg.row_bytes + lane]            = txdat_mask[lane];
    end
    for (int chunk = 0; chunk < cfg.row_bytes / 8; chunk++) begin
      txn.poison[row*(cfg.row_bytes/8)+chunk] = txdat_poison[chunk];
    end
    txn.rows_received++;
    if (txn.rows_received == cfg.rows_per_line) begin
      ref_model.fabric_write_data(tag, txn.data, txn.mask, txn.poison, now);
      if (!txn.dropped && !txn.held) queue_completion(txn, now);
    end
  endfunction

  // ACKNOWLEDGES
  // An acknowledge reaches its slice up to ack_delay_max cycles later, plus the slice's own
  // delay. They keep port order across slices unless ack_order_per_slice is set.
  function void receive_ack(longint now);
    int             tag = int'(txrsp.tag);
    mkc_tb_home_ack ack = new();
    int             slice = int'(txrsp.slice);
    longint         apply_cycle;
    use_credit(2, "response channel");
    return_credit(2, now);
    if (!txns.exists(tag) || !txns[tag].completed) begin
      mkc_tb_error($sformatf("acknowledge for tag %0d, which has no completion", tag));
    end else if (txns[tag].ack_received) begin
      mkc_tb_error($sformatf("second acknowledge for tag %0d", tag));
    end else begin
      if (int'(txrsp.slice) != txns[tag].slice) begin
        mkc_tb_error($sformatf(
                     "acknowledge of tag %0d names slice %0d, the request went to %0d",
                     tag,
                     txrsp.slice,
                     txns[tag].slice
                     ));
      end
      slice = txns[tag].slice;
      txns[tag].ack_received = 1;
      line_done(txns[tag].line_addr, tag, now);
    end
    if (slice >= MAX_SLICES) slice = 0;
    ack.writer = ref_model.tag_op.exists(tag) ? ref_model.tag_op[tag] : null;
    ref_model.fabric_ack(tag, txrsp.commit, now);
    apply_cycle = now + mkc_tb_range(0, cfg.ack_delay_max) + cfg.ack_slice_delay[slice];
    for (int position = ack_pipe.size() - 1; position >= 0; position--) begin
      if (cfg.ack_order_per_slice && ack_pipe[position].slice != slice) continue;
      if (ack_pipe[position].apply_cycle > apply_cycle)
        apply_cycle = ack_pipe[position].apply_cycle;
      break;
    end
    ack.apply_cycle = apply_cycle;
    ack.tag         = tag;
    ack.slice       = slice;
    ack.commit      = txrsp.commit;
    ack_pipe.push_back(ack);
  endfunction

  function void apply_acks(longint now);
    int position = 0;
    while (position < ack_pipe.size()) begin
      if (ack_pipe[position].apply_cycle <= now) begin
        mkc_tb_home_ack ack = ack_pipe[position];
        ack_pipe.delete(position);
        void'(apply_ack(ack, now, 1));
      end else begin
        position++;
      end
    end
  endfunction

  function bit apply_ack(mkc_tb_home_ack ack, longint now, bit wake);
    mkc_tb_home_txn txn;
    if (!txns.exists(ack.tag) || !txns[ack.tag].completed) return 0;
    txn = txns[ack.tag];
    if (ack.commit) begin
      mkc_tb_version version = memory.commit(txn.line_addr, txn.mask, ack.writer, now);
      ref_model.home_commit(ack.tag, version);
    end else begin
      memory.restore(txn.line_addr);
    end
    txns.delete(ack.tag);
    if (!wake) return 1;
    wake_line(txn.line_addr, now);
    if (tag_waiters.exists(ack.tag)) begin
      mkc_tb_home_txn waiting = tag_waiters[ack.tag];
      tag_waiters.delete(ack.tag);
      admit(waiting, now);
    end
    return 1;
  endfunction

  function void wake_line(longint line, longint now);
    while (waiters.exists(
        line
    ) && !memory.is_blocked(
        line
    )) begin
      mkc_tb_home_txn txn = waiters[line].pop_front();
      if (waiters[line].size() == 0) waiters.delete(line);
      accept(txn, now);
      if (!txn.is_write) break;
    end
  endfunction

  // SENDING
  // Retries and credit grants go out in their reserved cycle, ahead of anything else due.
  function void send_message(int channel, longint port_cycle);
    mkc_tb_home_msg message;
    mkc_tb_home_txn txn;
    int             pick = -1;
    if (rx_hold[channel] || rx_credits[channel] <= 0 || out_queue[channel].size() == 0) return;
    foreach (out_queue[channel][position]) begin
      mkc_tb_home_msg candidate = out_queue[channel][position];
      if (candidate.due > port_cycle) break;
      if (candidate.kind inside {HOME_RETRY, HOME_CREDIT_GRANT}) begin
        pick = position;
        break;
      end
      if (pick < 0) pick = position;
    end
    if (pick < 0) return;
    message = out_queue[channel][pick];
    out_queue[channel].delete(pick);
    txn = message.txn;
    rx_credits[channel]--;
    message.port_cycle = port_cycle;
    if (message.stray) begin
      send_stray(message);
      return;
    end
    case (message.kind)
      HOME_GRANT: begin
        if (!txns.exists(message.tag)) return;
        txn = txns[message.tag];
        txn.granted     = 1;
        txn.grant_cycle = port_cycle;
        rxreq_valid     = 1;
        rxreq.kind      = FAB_DBGRANT;
        rxreq.slice     = mkc_slice_t'(message.slice);
        rxreq.tag       = mkc_tag_t'(message.tag);
      end
      HOME_CREDIT_GRANT: begin
        if (!message.planned) begin
          check_grant_timing(message.tag, port_cycle);
          slot_taken[1].delete(message.due);
        end
        reserved_grants[message.slice]++;
        rxreq_valid = 1;
        rxreq.kind  = FAB_CREDIT_GRANT;
        rxreq.slice = mkc_slice_t'(message.slice);
        rxreq.tag   = '0;
      end
      HOME_RETRY: begin
        if (!message.planned) begin
          check_retry_timing(message.tag, port_cycle);
          slot_taken[0].delete(message.due);
        end
        ref_model.fabric_retry(message.tag, port_cycle);
        retry_number[message.tag] = next_retry_number++;
        rxrsp_valid  = 1;
        rxrsp.kind   = FAB_RETRY;
        rxrsp.status = mkc_fab_status_e'(message.status);
        rxrsp.slice  = mkc_slice_t'(message.slice);
        rxrsp.tag    = mkc_tag_t'(message.tag);
      end
      HOME_COMPLETION: begin
        if (memory.is_blocked(txn.line_addr)) begin
          mkc_tb_error($sformatf(
                       "completion of tag %0d would wait on line 0x%0h, blocked by tag %0d",
                       message.tag,
                       txn.line_addr,
                       memory.get(
                           txn.line_addr
                       ).blocked_tag
                       ));
        end
        memory.merge(txn.line_addr, txn.data, txn.mask, message.tag);
        txn.completed = 1;
        ref_model.fabric_completion(message.tag, message.status, port_cycle);
        rxrsp_valid  = 1;
        rxrsp.kind   = FAB_COMPLETION;
        rxrsp.status = mkc_fab_status_e'(message.status);
        rxrsp.slice  = mkc_slice_t'(message.slice);
        rxrsp.tag    = mkc_tag_t'(message.tag);
      end
      HOME_READ_DATA: begin
        line_data_t row_data;
        bit         last;
        if (!txn.snapshot_taken) begin
          if (memory.is_blocked(txn.line_addr)) begin
            mkc_tb_error($sformatf(
                         "read of tag %0d would wait on line 0x%0h, blocked by tag %0d",
                         message.tag,
                         txn.line_addr,
                         memory.get(
                             txn.line_addr
                         ).blocked_tag
                         ));
          end
          txn.snapshot       = memory.get(txn.line_addr).data;
          txn.snapshot_taken = 1;
        end
        row_data = txn.snapshot >> (message.row * cfg.row_bytes * 8);
        txn.rows_sent++;
        last         = (txn.rows_sent == cfg.rows_per_line);
        rxdat_valid  = 1;
        rxdat.status = mkc_fab_status_e'(message.status);
        rxdat.tag    = mkc_tag_t'(message.tag);
        rxdat.beat   = message.row[0];
        rxdat_data   = row_data;
        rxdat_poison = message.poison;
        ref_model.fabric_read_flit(message.tag, message.row, message.status, message.poison,
                                   row_data, last, port_cycle);
        if (last) begin
          line_done(txn.line_addr, message.tag, port_cycle + 1);
          txns.delete(message.tag);
        end
      end
      default: ;
    endcase
  endfunction

  function void send_stray(mkc_tb_home_msg message);
    case (message.kind)
      HOME_GRANT, HOME_CREDIT_GRANT: begin
        rxreq_valid = 1;
        rxreq.kind  = (message.kind == HOME_GRANT) ? FAB_DBGRANT : FAB_CREDIT_GRANT;
        rxreq.slice = mkc_slice_t'(message.slice);
        rxreq.tag   = mkc_tag_t'(message.tag);
      end
      HOME_COMPLETION, HOME_RETRY: begin
        rxrsp_valid  = 1;
        rxrsp.kind   = (message.kind == HOME_COMPLETION) ? FAB_COMPLETION : FAB_RETRY;
        rxrsp.status = mkc_fab_status_e'(message.status);
        rxrsp.slice  = mkc_slice_t'(message.slice);
        rxrsp.tag    = mkc_tag_t'(message.tag);
      end
      default: begin
        rxdat_valid  = 1;
        rxdat.status = mkc_fab_status_e'(message.status);
        rxdat.tag    = mkc_tag_t'(message.tag);
        rxdat.beat   = message.row[0];
        rxdat_data   = mkc_tb_random_line();
        rxdat_poison = '0;
      end
    endcase
  endfunction

  // Figures of *Mackerel-IOCU verification*, section "Home model settings".
  function void check_retry_timing(int tag, longint port_cycle);
    longint latency = refused_arrival.exists(tag) ? port_cycle - refused_arrival[tag] : -1;
    if (latency < 1 || latency > cfg.refuse_delay_max) begin
      mkc_tb_error($sformatf(
                   "home: retry of tag %0d at the port %0d cycles after its request, allowed 1 to %0d",
                   tag,
                   latency,
                   cfg.refuse_delay_max
                   ));
    end
    if (latency > retry_latency_max) retry_latency_max = int'(latency);
    refused_arrival.delete(tag);
    if (cfg.grant_first) begin
      if (!grant_cycle.exists(tag) || grant_cycle[tag] >= port_cycle) begin
        mkc_tb_error($sformatf("home: retry of tag %0d is not behind its credit grant", tag));
      end
      grant_cycle.delete(tag);
    end else begin
      retry_cycle[tag] = port_cycle;
    end
  endfunction

  function void check_grant_timing(int tag, longint port_cycle);
    if (cfg.grant_first) begin
      grant_cycle[tag] = port_cycle;
      grants_ahead++;
      return;
    end
    if (!retry_cycle.exists(tag)) begin
      mkc_tb_error($sformatf("home: credit grant for tag %0d ahead of its retry", tag));
    end else begin
      int gap = int'(port_cycle - retry_cycle[tag]);
      if (gap < cfg.credit_grant_min || gap > cfg.credit_grant_max) begin
        mkc_tb_error($sformatf(
                     "home: credit grant for tag %0d %0d cycles after its retry, allowed %0d to %0d",
                     tag,
                     gap,
                     cfg.credit_grant_min,
                     cfg.credit_grant_max
                     ));
      end
      if (grant_gap_min < 0 || gap < grant_gap_min) grant_gap_min = gap;
      if (gap > grant_gap_max) grant_gap_max = gap;
      retry_cycle.delete(tag);
    end
  endfunction

  function void dump_state();
    foreach (txns[tag]) begin
      mkc_tb_home_txn txn = txns[tag];
      $display(
          "  home tag %0d %s line 0x%0h slice %0d arrival %0d granted %0d rows %0d completed %0d%s%s%s",
          tag, txn.is_write ? "write" : "read", txn.line_addr, txn.slice, txn.arrival, txn.granted,
          txn.rows_received, txn.completed, txn.dropped ? " dropped" : "", txn.held ? " held" : "",
          txn.ack_received ? " acknowledged" : "");
    end
    foreach (tag_waiters[tag]) $display("  home request on tag %0d waits for its acknowledge", tag);
    for (int channel = 0; channel < 3; channel++) begin
      $display("  home channel %0d: %0d queued, %0d credits", channel, out_queue[channel].size(),
               rx_credits[channel]);
    end
    foreach (refused[tag]) $display("  home refused tag %0d", tag);
    $display("  home acknowledges in transit %0d", ack_pipe.size());
  endfunction

  function bit idle();
    foreach (txns[tag]) if (!txns[tag].dropped) return 0;
    return ack_pipe.size() == 0 && tag_waiters.size() == 0 && out_queue[0].size() == 0 &&
           out_queue[1].size() == 0 && out_queue[2].size() == 0;
  endfunction
endclass
