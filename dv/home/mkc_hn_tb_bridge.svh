class mkc_hn_tb_io_txn;
  int             uid;
  int             tag = -1;
  bit             is_write;
  mkc_fab_op_e    opcode;
  longint         line;
  bit             relaxed;
  int             stream;
  longint         at_cycle = -1;    // a directed request goes no earlier than this cycle
  mkc_hn_line_t   data;
  mkc_hn_mask_t   mask;
  mkc_hn_poison_t poison;

  // progress
  longint         request_cycle = -1;
  int             retries;
  bit             awaiting;         // sent, neither answered nor refused
  bit             refused;          // retried, waiting for its credit grant
  bit             granted;
  longint         grant_cycle = -1;
  int             rows_sent;
  longint         data_ready = -1;
  longint         data_done_cycle = -1;
  bit             completed;
  int             status;
  longint         completion_cycle = -1;
  bit             must_abort;
  longint         ack_ready = -1;   // earliest acknowledge cycle once it may be acknowledged
  bit             ack_held;         // a test keeps the acknowledge back
  int             force_commit = -1;  // 1 commit, 0 abort, -1 the model decides
  bit             ack_sent;
  bit             commit;
  longint         ack_cycle = -1;

  // read
  bit [ROWS_MAX-1:0] rows_seen;
  int             row_status[ROWS_MAX];
  mkc_hn_line_t   rdata;
  mkc_hn_poison_t rpoison;
  longint         done_cycle = -1;

  function string describe();
    return $sformatf("bridge %s tag %0d line 0x%0h", mkc_hn_fab_op_name(opcode), tag, line);
  endfunction
endclass

class mkc_hn_tb_bridge;
  mkc_hn_tb_config     cfg;
  mkc_hn_tb_lines      pool;

  // PORT DRIVES
  bit                  rd_valid;
  mkc_fab_req_t        rd;
  bit                  wr_valid;
  mkc_fab_req_t        wr;
  bit                  ack_valid;
  mkc_fab_ack_t        ack;
  bit                  dat_valid;
  mkc_fab_wdat_t       dat;
  mkc_hn_line_t        dat_data;
  mkc_hn_mask_t        dat_mask;
  mkc_hn_poison_t      dat_poison;
  bit                  credit_out[3];     // request, response, data

  // CREDITS
  mkc_hn_tb_credit_in  lane_credit[2];    // read lane, write lane
  mkc_hn_tb_credit_in  rsp_credit;
  mkc_hn_tb_credit_in  dat_credit;
  mkc_hn_tb_credit_out home_credit[3];

  // STATE
  mkc_hn_tb_io_txn     txns[int];
  int                  line_busy[longint];     // tag of the bridge operation on the line
  int                  refusals[MAX_SLICES][$];
  int                  grant_count[MAX_SLICES];
  int                  resend_queue[2][$];
  int                  data_queue[$];          // granted writes in grant order
  mkc_hn_tb_io_txn     stream_writes[int][$];  // writes of a stream not yet acknowledged
  mkc_hn_tb_io_txn     directed[$];            // test requests, sent ahead of random ones
  bit                  freed_now[int];         // tags freed by this cycle's acknowledge
  bit                  lines_freed_now[longint];
  int                  ops_left;
  int                  uid_next;
  bit                  in_reset_q = 1;
  longint              cycle_one = -1;         // cycle 1 after the last reset of the port
  longint              reset_end = -1;         // last reset cycle, when a test sets it ahead
  bit                  credits_early;          // credits handed out again from reset_end + 1
  bit                  traffic_on = 1;
  bit                  acks_held;              // no acknowledge goes out while set
  bit                  lane_held[2];           // no new request on the lane while set
  bit                  data_held;              // no write data goes out while set
  mkc_fab_ack_t        injected_acks[$];       // acknowledges no transaction expects
  mkc_fab_wdat_t       injected_flits[$];      // data flits no grant asked for
  mkc_fab_req_t        injected_reqs[2][$];    // requests of no transaction, per lane
  bit                  inject_behind;          // injected messages wait for the bridge's own ready ones
  longint              injected_last[4] = '{-1, -1, -1, -1};  // read lane, write lane, response, data
  longint              abandoned[int];         // tag to the reset that dropped its transaction

  // statistics
  int                  requests;
  int                  resends;
  int                  retries_seen;
  int                  grants_ahead;           // credit grants that found no refusal listed
  int                  reads_done;
  int                  commits;
  int                  aborts;
  int                  link_resets;
  longint              first_credit_delay = -1;  // first lane credit after cycle 1
  int                  stale_messages;         // home messages for abandoned transactions

  function new(mkc_hn_tb_config config_value, mkc_hn_tb_lines pool_value);
    cfg  = config_value;
    pool = pool_value;
    lane_credit[0] = new("the I/O read lane", HOME_RX_CREDITS);
    lane_credit[1] = new("the I/O write lane", HOME_RX_CREDITS);
    rsp_credit     = new("the I/O response channel", HOME_RX_CREDITS);
    dat_credit     = new("the I/O data channel", HOME_RX_CREDITS);
    home_credit[0] = new("io_txreq");
    home_credit[1] = new("io_txrsp");
    home_credit[2] = new("io_txdat");
    ops_left = cfg.io_ops;
  endfunction

  // RESET
  // A reset of the port is a reset of the bridge: every tag, credit and refusal is gone.
  // An acknowledge on the wire in the first reset cycle is ignored by the home, so its
  // transaction is abandoned with the open ones.
  function void drop_all(longint now);
    foreach (txns[tag]) abandoned[tag] = now;
    if (ack_valid) abandoned[int'(ack.tag)] = now;
    txns.delete();
    line_busy.delete();
    for (int slice = 0; slice < MAX_SLICES; slice++) begin
      refusals[slice].delete();
      grant_count[slice] = 0;
    end
    resend_queue[0].delete();
    resend_queue[1].delete();
    data_queue.delete();
    stream_writes.delete();
    for (int lane = 0; lane < 2; lane++) lane_credit[lane].reset();
    rsp_credit.reset();
    dat_credit.reset();
    for (int channel = 0; channel < 3; channel++) home_credit[channel].clear();
    drive_idle();
  endfunction

  function void drive_idle();
    rd_valid  = 0;
    wr_valid  = 0;
    ack_valid = 0;
    dat_valid = 0;
    for (int channel = 0; channel < 3; channel++) credit_out[channel] = 0;
  endfunction

  // CYCLE
  function void step(longint now, mkc_hn_io_wires_t port, bit in_reset);
    freed_now.delete();
    lines_freed_now.delete();
    if (in_reset) begin
      if (!in_reset_q) begin
        drop_all(now);
        link_resets++;
      end
      in_reset_q = 1;
      drive_idle();
      check_quiet(port, "while the port is in reset");
      if (now == reset_end) begin
        // The reset ends with this cycle, so the credits go out from the next one.
        for (int channel = 0; channel < 3; channel++) begin
          home_credit[channel].reset(BRIDGE_RX_CREDITS);
          credit_out[channel] = home_credit[channel].next_wire(now + 1);
        end
        credits_early = 1;
      end
      return;
    end
    if (in_reset_q) begin
      // The reset ended with this cycle, so the next one is cycle 1.
      check_quiet(port, "in the cycle before cycle 1 after the reset of the port");
      in_reset_q = 0;
      cycle_one  = now + 1;
      first_credit_delay = -1;
      if (credits_early) begin
        home_credit[0].count_wire(port.txreq_credit);
        home_credit[1].count_wire(port.txrsp_credit);
        home_credit[2].count_wire(port.txdat_credit);
      end else begin
        for (int channel = 0; channel < 3; channel++) home_credit[channel].reset(BRIDGE_RX_CREDITS);
      end
      credits_early = 0;
    end else begin
      receive(now, port);
    end
    plan_next(now);
  endfunction

  function void receive(longint now, mkc_hn_io_wires_t port);
    lane_credit[0].receive(port.rxreq_rd_credit, now);
    lane_credit[1].receive(port.rxreq_wr_credit, now);
    rsp_credit.receive(port.rxrsp_credit, now);
    dat_credit.receive(port.rxdat_credit, now);
    if (first_credit_delay < 0 && (port.rxreq_rd_credit || port.rxreq_wr_credit)) begin
      first_credit_delay = now - cycle_one;
    end

    // A credit grant in the cycle of a retry counts first.
    if (port.txreq_valid) begin
      home_credit[0].consume(now, return_delay());
      receive_request(now, port.txreq);
    end
    if (port.txrsp_valid) begin
      home_credit[1].consume(now, return_delay());
      receive_response(now, port.txrsp);
    end
    if (port.txdat_valid) begin
      home_credit[2].consume(now, return_delay());
      receive_data(now, port);
    end
    home_credit[0].count_wire(port.txreq_credit);
    home_credit[1].count_wire(port.txrsp_credit);
    home_credit[2].count_wire(port.txdat_credit);
  endfunction

  // Every valid and credit output of the port is low while it is in reset, and the home holds
  // no credit of the bridge before cycle 1.
  function void check_quiet(mkc_hn_io_wires_t port, string when);
    if (port.txreq_valid || port.txrsp_valid || port.txdat_valid) begin
      mkc_hn_tb_error($sformatf("I/O message from the home %s", when));
    end
    if (port.rxreq_rd_credit || port.rxreq_wr_credit || port.rxrsp_credit || port.rxdat_credit)
      mkc_hn_tb_error($sformatf("I/O credit from the home %s", when));
  endfunction

  // A message for a tag whose transaction a reset of the port abandoned, with no new
  // transaction on the tag since, belongs to the abandoned one.
  function bit stale(string what, int tag);
    if (!abandoned.exists(tag)) return 0;
    stale_messages++;
    mkc_hn_tb_error($sformatf(
                    "%s for tag %0d, whose transaction the port's reset in cycle %0d abandoned",
                    what,
                    tag,
                    abandoned[tag]
                    ));
    return 1;
  endfunction

  // The bridge owes a credit back from cycle n+2 at the latest.
  function int return_delay();
    return mkc_hn_percent(cfg.io_credit_late_percent) ? 1 : 0;
  endfunction

  function void check_slice(string what, mkc_slice_t slice);
    if (int'(slice) != cfg.slice_id) begin
      mkc_hn_tb_error($sformatf(
                      "%s names slice %0d, the home is slice %0d", what, slice, cfg.slice_id));
    end
  endfunction

  // HOME REQUEST CHANNEL
  function void receive_request(longint now, mkc_fab_rxreq_t message);
    int slice = int'(message.slice);
    check_slice("I/O request channel message", message.slice);
    if (slice >= MAX_SLICES) slice = 0;
    if (message.kind == FAB_CREDIT_GRANT) begin
      if (refusals[slice].size() > 0) begin
        queue_resend(refusals[slice].pop_front());
      end else begin
        grant_count[slice]++;
        grants_ahead++;
      end
      return;
    end
    begin
      int tag = int'(message.tag);
      mkc_hn_tb_io_txn txn;
      if (stale("data-buffer grant", tag)) return;
      if (!txns.exists(tag) || !txns[tag].is_write || !txns[tag].awaiting) begin
        mkc_hn_tb_error($sformatf("data-buffer grant for tag %0d, which has no write waiting", tag
                        ));
        return;
      end
      txn = txns[tag];
      txn.awaiting    = 0;
      txn.granted     = 1;
      txn.grant_cycle = now;
      txn.data_ready  = now + 1 + mkc_hn_range(0, cfg.io_data_delay_max);
      data_queue.push_back(tag);
    end
  endfunction

  function void queue_resend(int tag);
    if (!txns.exists(tag) || !txns[tag].refused) begin
      mkc_hn_tb_error($sformatf("credit grant matched tag %0d, which has no refusal", tag));
      return;
    end
    txns[tag].refused = 0;
    resend_queue[txns[tag].is_write].push_back(tag);
  endfunction

  // HOME RESPONSE CHANNEL
  function void receive_response(longint now, mkc_fab_rxrsp_t message);
    int              tag = int'(message.tag);
    mkc_hn_tb_io_txn txn;
    check_slice("I/O response", message.slice);
    if (stale(message.kind == FAB_RETRY ? "retry" : "completion", tag)) return;
    if (!txns.exists(tag)) begin
      mkc_hn_tb_error($sformatf(
                      "%s for tag %0d, which has no request",
                      message.kind == FAB_RETRY ? "retry" : "completion",
                      tag
                      ));
      return;
    end
    txn = txns[tag];
    if (message.kind == FAB_RETRY) begin
      if (!txn.awaiting || txn.rows_seen != 0) begin
        mkc_hn_tb_error($sformatf("retry of %s, which is not waiting for an answer", txn.describe()
                        ));
        return;
      end
      txn.awaiting = 0;
      txn.refused  = 1;
      txn.retries++;
      retries_seen++;
      if (grant_count[cfg.slice_id] > 0) begin
        grant_count[cfg.slice_id]--;
        queue_resend(tag);
      end else begin
        refusals[cfg.slice_id].push_back(tag);
      end
      return;
    end

    if (!txn.is_write || !txn.granted || txn.completed || txn.rows_sent < cfg.rows_per_line ||
        txn.data_done_cycle > now) begin
      mkc_hn_tb_error($sformatf("completion of %s before its data or a second time", txn.describe()
                      ));
      return;
    end
    if (message.status == 2'd3)
      mkc_hn_tb_error($sformatf("completion of %s with status 3", txn.describe()));
    txn.completed        = 1;
    txn.status           = int'(message.status);
    txn.completion_cycle = now;
    if (txn.status != int'(FAB_OK)) abort_stream_from(txn);
  endfunction

  // A failed write aborts itself and every later write of its stream not yet acknowledged.
  function void abort_stream_from(mkc_hn_tb_io_txn failed);
    bit later = 0;
    foreach (stream_writes[failed.stream][position]) begin
      mkc_hn_tb_io_txn txn = stream_writes[failed.stream][position];
      if (txn == failed) later = 1;
      if (later) txn.must_abort = 1;
    end
  endfunction

  // HOME DATA CHANNEL
  function void receive_data(longint now, mkc_hn_io_wires_t port);
    int              tag = int'(port.txdat.tag);
    int              row = int'(port.txdat.beat);
    mkc_hn_tb_io_txn txn;
    if (stale("read data flit", tag)) return;
    if (!txns.exists(
            tag
        ) || txns[tag].is_write || !(txns[tag].awaiting || txns[tag].rows_seen != 0)) begin
      mkc_hn_tb_error($sformatf("read data flit for tag %0d, which has no read waiting", tag));
      return;
    end
    txn = txns[tag];
    if (row >= cfg.rows_per_line || txn.rows_seen[row]) begin
      mkc_hn_tb_error($sformatf("read data flit row %0d of %s is not expected", row, txn.describe()
                      ));
      return;
    end
    if (port.txdat.status == 2'd3) begin
      mkc_hn_tb_error($sformatf("read data flit of %s with status 3", txn.describe()));
    end
    txn.awaiting        = 0;
    txn.rows_seen[row]  = 1'b1;
    txn.row_status[row] = int'(port.txdat.status);
    for (int lane = 0; lane < cfg.row_bytes; lane++) begin
      txn.rdata[(row*cfg.row_bytes+lane)*8+:8] = port.txdat_data[lane*8+:8];
    end
    for (int chunk = 0; chunk < cfg.row_bytes / 8; chunk++) begin
      txn.rpoison[row*(cfg.row_bytes/8)+chunk] = port.txdat_poison[chunk];
    end
    if (txn.rows_seen == (1 << cfg.rows_per_line) - 1) begin
      txn.done_cycle = now;
      reads_done++;
      free_txn(txn);
    end
  endfunction

  function void free_txn(mkc_hn_tb_io_txn txn);
    txns.delete(txn.tag);
    if (line_busy.exists(txn.line) && line_busy[txn.line] == txn.tag) line_busy.delete(txn.line);
  endfunction

  // NEXT CYCLE
  // Acknowledges are picked first, because they free the tag and the line a new request may
  // take in the same cycle.
  function void plan_next(longint now);
    longint next = now + 1;
    plan_ack(next);
    plan_data(next);
    plan_request(1, next);
    plan_request(0, next);
    for (int channel = 0; channel < 3; channel++)
    credit_out[channel] = home_credit[channel].next_wire(next);
  endfunction

  // A strict write is acknowledged once every earlier write of its stream has its completion,
  // and after every earlier strict write's acknowledge. A relaxed write waits for nothing.
  function bit may_acknowledge(mkc_hn_tb_io_txn txn);
    if (!txn.completed || txn.ack_sent || txn.ack_held) return 0;
    if (txn.relaxed) return 1;
    foreach (stream_writes[txn.stream][position]) begin
      mkc_hn_tb_io_txn earlier = stream_writes[txn.stream][position];
      if (earlier == txn) return 1;
      if (!earlier.completed) return 0;
      if (!earlier.relaxed && !earlier.ack_sent) return 0;
    end
    return 1;
  endfunction

  function void plan_ack(longint next);
    mkc_hn_tb_io_txn chosen;
    bit              own_ready;
    ack_valid = 0;
    foreach (stream_writes[stream]) begin
      foreach (stream_writes[stream][position]) begin
        mkc_hn_tb_io_txn txn = stream_writes[stream][position];
        if (!may_acknowledge(txn)) continue;
        if (txn.ack_ready < 0) txn.ack_ready = next + mkc_hn_range(0, cfg.io_ack_delay_max);
        if (txn.ack_ready > next) continue;
        if (chosen == null || txn.completion_cycle < chosen.completion_cycle) chosen = txn;
      end
    end
    own_ready = chosen != null && !acks_held;
    if (injected_acks.size() > 0 && rsp_credit.available() && !(inject_behind && own_ready)) begin
      rsp_credit.spend();
      ack_valid = 1;
      ack       = injected_acks.pop_front();
      injected_last[2] = next;
      return;
    end
    if (chosen == null || acks_held || !rsp_credit.available()) return;
    rsp_credit.spend();
    if (chosen.force_commit >= 0) begin
      chosen.commit = chosen.force_commit[0];
    end else begin
      chosen.commit = !chosen.must_abort && chosen.status == int'(FAB_OK) &&
          !mkc_hn_permille(cfg.io_abort_permille);
    end
    if (!chosen.commit) abort_stream_from(chosen);
    chosen.ack_sent  = 1;
    chosen.ack_cycle = next;
    if (chosen.commit) commits++;
    else aborts++;
    ack_valid        = 1;
    ack.commit       = chosen.commit;
    ack.slice        = mkc_slice_t'(cfg.slice_id);
    ack.tag          = mkc_tag_t'(chosen.tag);
    foreach (stream_writes[chosen.stream][position]) begin
      if (stream_writes[chosen.stream][position] == chosen) begin
        stream_writes[chosen.stream].delete(position);
        break;
      end
    end
    freed_now[chosen.tag]        = 1;
    lines_freed_now[chosen.line] = 1;
    free_txn(chosen);
  endfunction

  // Flits of one line go out back to back in grant order, each on a data credit.
  function bit own_data_ready(longint next);
    if (data_held || data_queue.size() == 0 || !txns.exists(data_queue[0])) return 0;
    return txns[data_queue[0]].data_ready <= next;
  endfunction

  function void plan_data(longint next);
    mkc_hn_tb_io_txn txn;
    int              row;
    bit              behind = inject_behind && own_data_ready(next);
    dat_valid = 0;
    if (injected_flits.size() > 0 && dat_credit.available() && !behind) begin
      dat_credit.spend();
      dat_valid  = 1;
      dat        = injected_flits.pop_front();
      dat_data   = mkc_hn_random_line();
      dat_mask   = '1;
      dat_poison = '0;
      injected_last[3] = next;
      return;
    end
    if (data_held || data_queue.size() == 0 || !dat_credit.available()) return;
    if (!txns.exists(data_queue[0])) begin
      void'(data_queue.pop_front());
      return;
    end
    txn = txns[data_queue[0]];
    if (txn.data_ready > next) return;
    dat_credit.spend();
    row = txn.rows_sent;
    dat_valid  = 1;
    dat.slice  = mkc_slice_t'(cfg.slice_id);
    dat.tag    = mkc_tag_t'(txn.tag);
    dat.beat   = row[0];
    dat.last   = (row == cfg.rows_per_line - 1);
    dat_data   = txn.data >> (row * cfg.row_bytes * 8);
    dat_mask   = txn.mask >> (row * cfg.row_bytes);
    dat_poison = txn.poison >> (row * (cfg.row_bytes / 8));
    txn.rows_sent++;
    if (txn.rows_sent == cfg.rows_per_line) begin
      txn.data_done_cycle = next;
      void'(data_queue.pop_front());
    end
  endfunction

  function bit own_request_ready(int lane, longint next);
    if (resend_queue[lane].size() > 0) return 1;
    if (lane_held[lane] || !lane_credit[lane].available()) return 0;
    foreach (directed[position]) begin
      mkc_hn_tb_io_txn txn = directed[position];
      int              tag = txn.tag;
      if (txn.is_write != (lane == 1)) continue;
      if (txn.at_cycle > next) return 0;
      if (tag < 0) tag = free_tag(txn.is_write);
      return tag >= 0 && tag_free(tag) && line_free(txn.line);
    end
    return 0;
  endfunction

  // Resends go ahead of new requests and take no lane credit, an injected resend included.
  function void plan_request(int lane, longint next);
    mkc_hn_tb_io_txn txn;
    bit              behind = inject_behind && own_request_ready(lane, next);
    if (lane == 1) wr_valid = 0;
    else rd_valid = 0;
    if (injected_reqs[lane].size() > 0 &&
        (injected_reqs[lane][0].reserved || lane_credit[lane].available()) && !behind) begin
      mkc_fab_req_t request = injected_reqs[lane].pop_front();
      if (!request.reserved) lane_credit[lane].spend();
      if (lane == 1) begin
        wr_valid = 1;
        wr       = request;
      end else begin
        rd_valid = 1;
        rd       = request;
      end
      injected_last[lane] = next;
      return;
    end
    if (resend_queue[lane].size() > 0) begin
      txn = txns[resend_queue[lane].pop_front()];
      send(lane, txn, 1, next);
      resends++;
      return;
    end
    if (lane_held[lane] || !lane_credit[lane].available()) return;
    txn = take_directed(lane, next);
    if (txn == null && traffic_on && ops_left > 0 && mkc_hn_percent(cfg.io_req_percent)) begin
      txn = make_random(lane == 1);
      if (txn != null) ops_left--;
    end
    if (txn == null) return;
    lane_credit[lane].spend();
    send(lane, txn, 0, next);
    requests++;
  endfunction

  function void send(int lane, mkc_hn_tb_io_txn txn, bit reserved, longint next);
    mkc_fab_req_t request;
    request.opcode    = txn.opcode;
    request.relaxed   = txn.relaxed;
    request.reserved  = reserved;
    request.slice     = mkc_slice_t'(cfg.slice_id);
    request.tag       = mkc_tag_t'(txn.tag);
    request.line_addr = mkc_line_addr_t'(txn.line);
    txn.awaiting      = 1;
    if (!reserved) txn.request_cycle = next;
    if (lane == 1) begin
      wr_valid = 1;
      wr       = request;
    end else begin
      rd_valid = 1;
      rd       = request;
    end
  endfunction

  // NEW REQUESTS
  // A tag or line freed by this cycle's acknowledge is taken again only now and then, so the
  // home sees both the crossing and the plain case.
  function bit tag_free(int tag);
    if (txns.exists(tag)) return 0;
    if (freed_now.exists(tag)) return mkc_hn_percent(cfg.io_same_cycle_percent);
    return 1;
  endfunction

  function bit line_free(longint line);
    if (line_busy.exists(line)) return 0;
    if (lines_freed_now.exists(line)) return mkc_hn_percent(cfg.io_same_cycle_percent);
    return 1;
  endfunction

  function int open_writes();
    int count = 0;
    foreach (txns[tag]) if (txns[tag].is_write) count++;
    return count;
  endfunction

  function int free_tag(bit is_write);
    int first = is_write ? 0 : cfg.io_write_tags;
    int count = is_write ? cfg.io_write_tags : cfg.io_read_tags;
    int start = int'($urandom_range(count - 1));
    for (int offset = 0; offset < count; offset++) begin
      int tag = first + (start + offset) % count;
      if (tag_free(tag)) return tag;
    end
    return -1;
  endfunction

  function mkc_hn_tb_io_txn make_random(bit is_write);
    mkc_hn_tb_io_txn txn;
    longint          line = -1;
    int              tag;
    if (is_write != (!mkc_hn_percent(cfg.io_read_percent))) return null;
    if (is_write && cfg.io_max_writes > 0 && open_writes() >= cfg.io_max_writes) return null;
    tag = free_tag(is_write);
    if (tag < 0) return null;
    for (int attempt = 0; attempt < 4 && line < 0; attempt++) begin
      longint candidate = pool.random_line();
      if (line_free(candidate)) line = candidate;
    end
    if (line < 0) return null;
    txn = new();
    txn.is_write = is_write;
    txn.line     = line;
    if (is_write) begin
      if (mkc_hn_percent(cfg.io_nosnoop_percent)) txn.opcode = FAB_WR_NOSNOOP;
      else if (mkc_hn_percent(cfg.io_partial_percent)) txn.opcode = FAB_WR_PARTIAL;
      else txn.opcode = FAB_WR_FULL;
      txn.data   = mkc_hn_random_line();
      txn.mask   = (txn.opcode == FAB_WR_FULL || mkc_hn_percent(20)) ? '1 : mkc_hn_random_mask();
      if (txn.opcode == FAB_WR_PARTIAL && mkc_hn_percent(5)) txn.mask = '0;
      txn.poison = '0;
      if (mkc_hn_percent(cfg.io_poison_percent)) txn.poison[$urandom_range(CHUNKS-1)] = 1'b1;
    end else begin
      txn.opcode = mkc_hn_percent(cfg.io_nosnoop_percent) ? FAB_RD_NOSNOOP : FAB_RD_SNAPSHOT;
    end
    txn.relaxed = mkc_hn_percent(cfg.io_relaxed_percent);
    txn.stream  = mkc_hn_range(0, cfg.io_streams - 1);
    claim(txn, tag);
    return txn;
  endfunction

  function void claim(mkc_hn_tb_io_txn txn, int tag);
    txn.uid = uid_next++;
    txn.tag = tag;
    txns[tag] = txn;
    abandoned.delete(tag);
    line_busy[txn.line] = tag;
    if (txn.is_write) stream_writes[txn.stream].push_back(txn);
  endfunction

  // DIRECTED REQUESTS
  // A directed request waits for its lane credit, its tag and its line like any other.
  function mkc_hn_tb_io_txn take_directed(int lane, longint next);
    foreach (directed[position]) begin
      mkc_hn_tb_io_txn txn = directed[position];
      int              tag = txn.tag;
      if (txn.is_write != (lane == 1)) continue;
      if (txn.at_cycle > next) return null;
      if (tag < 0) tag = free_tag(txn.is_write);
      if (tag < 0 || !tag_free(tag) || !line_free(txn.line)) return null;
      directed.delete(position);
      claim(txn, tag);
      return txn;
    end
    return null;
  endfunction

  function mkc_hn_tb_io_txn write_line(longint line, mkc_fab_op_e opcode, mkc_hn_line_t data,
                                       mkc_hn_mask_t mask, int stream = 0, bit relaxed = 0,
                                       int tag = -1);
    mkc_hn_tb_io_txn txn = new();
    txn.is_write = 1;
    txn.opcode   = opcode;
    txn.line     = line;
    txn.data     = data;
    txn.mask     = mask;
    txn.poison   = '0;
    txn.stream   = stream;
    txn.relaxed  = relaxed;
    txn.tag      = tag;
    directed.push_back(txn);
    return txn;
  endfunction

  function mkc_hn_tb_io_txn read_line(longint line, mkc_fab_op_e opcode = FAB_RD_SNAPSHOT,
                                      int tag = -1);
    mkc_hn_tb_io_txn txn = new();
    txn.is_write = 0;
    txn.opcode   = opcode;
    txn.line     = line;
    txn.tag      = tag;
    directed.push_back(txn);
    return txn;
  endfunction

  function void inject_request(int lane, int opcode, int tag, longint line, bit reserved = 0);
    mkc_fab_req_t message;
    message.opcode    = mkc_fab_op_e'(opcode);
    message.relaxed   = 1'b0;
    message.reserved  = reserved;
    message.slice     = mkc_slice_t'(cfg.slice_id);
    message.tag       = mkc_tag_t'(tag);
    message.line_addr = mkc_line_addr_t'(line);
    injected_reqs[lane].push_back(message);
  endfunction

  function void inject_ack(int tag, bit commit);
    mkc_fab_ack_t message;
    message.commit = commit;
    message.slice  = mkc_slice_t'(cfg.slice_id);
    message.tag    = mkc_tag_t'(tag);
    injected_acks.push_back(message);
  endfunction

  function void inject_flit(int tag, int row);
    mkc_fab_wdat_t message;
    message.slice = mkc_slice_t'(cfg.slice_id);
    message.tag   = mkc_tag_t'(tag);
    message.beat  = row[0];
    message.last  = (row == cfg.rows_per_line - 1);
    injected_flits.push_back(message);
  endfunction

  function bit idle();
    return txns.size() == 0 && directed.size() == 0 && injected_acks.size() == 0 &&
        injected_flits.size() == 0 && injected_reqs[0].size() == 0 && injected_reqs[1].size() == 0;
  endfunction

  function bit done();
    return idle() && (ops_left == 0 || !traffic_on);
  endfunction

  function void dump_state();
    foreach (txns[tag]) begin
      mkc_hn_tb_io_txn txn = txns[tag];
      $display("  %s: awaiting %0d refused %0d granted %0d rows %0d completed %0d ack %0d",
               txn.describe(), txn.awaiting, txn.refused, txn.granted, txn.rows_sent,
               txn.completed, txn.ack_sent);
    end
    $display("  bridge: refusals %0d, grants ahead %0d, credits rd %0d wr %0d rsp %0d dat %0d",
             refusals[cfg.slice_id].size(), grant_count[cfg.slice_id], lane_credit[0].held,
             lane_credit[1].held, rsp_credit.held, dat_credit.held);
  endfunction
endclass
