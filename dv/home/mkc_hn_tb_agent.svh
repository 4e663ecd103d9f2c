class mkc_hn_tb_cache_entry;
  longint              line;
  mkc_hn_cache_state_e state = CACHE_I;
  mkc_hn_line_t        data;
  mkc_hn_poison_t      poison;
  int                  pending_tag = -1;  // the one request outstanding on the line
  bit                  snooped_out;       // a snoop took the line while its WriteBack or Evict waited
endclass

class mkc_hn_tb_chi_txn;
  int                  tag;
  mkc_chi_op_e         opcode;
  longint              line;
  mkc_hn_cache_state_e from_state;
  longint              request_cycle = -1;
  int                  retries;
  bit                  awaiting;          // sent, not yet answered or refused
  bit                  refused;
  bit                  granted;
  int                  rows_sent;         // WriteBack data
  bit [ROWS_MAX-1:0]   rows_seen;
  int                  row_status[ROWS_MAX];
  mkc_chi_state_e      row_state[ROWS_MAX];
  mkc_hn_line_t        rdata;
  mkc_hn_poison_t      rpoison;
  bit                  answered;          // data or completion in, acknowledge to send
  bit                  ack_sent;
  longint              ack_cycle = -1;
  longint              at_cycle = -1;     // a directed request goes no earlier than this cycle
  int                  forced_tag = -1;   // a directed request on this tag, see request_on_tag
  bit                  finished;          // acknowledge sent, or WriteBack or Evict completed

  function string describe(int port);
    return
        $sformatf("agent %0d %s tag %0d line 0x%0h", port, mkc_hn_chi_op_name(opcode), tag, line);
  endfunction
endclass

class mkc_hn_tb_rsp_item;
  mkc_chi_rsp_t        message;
  longint              due;
  bit                  sent;
  mkc_hn_tb_chi_txn    acknowledges;      // the transaction an acknowledge ends
endclass

class mkc_hn_tb_dat_item;
  mkc_chi_txdat_e      kind;
  int                  id;
  mkc_hn_line_t        data;
  mkc_hn_poison_t      poison;
  int                  rows_sent;
  mkc_hn_tb_rsp_item   after;             // snoop data follows its response
  mkc_hn_tb_chi_txn    write_back;
  longint              due;
endclass

class mkc_hn_tb_snoop_note;
  longint              cycle;
  mkc_chi_rxreq_t      message;
endclass

class mkc_hn_tb_agent;
  mkc_hn_tb_config      cfg;
  mkc_hn_tb_lines       pool;
  mkc_hn_tb_monitor     monitor;
  int                   port;

  // PORT DRIVES
  bit                   req_valid;
  mkc_chi_req_t         req;
  bit                   rsp_valid;
  mkc_chi_rsp_t         rsp;
  bit                   dat_valid;
  mkc_chi_wdat_t        dat;
  mkc_hn_line_t         dat_data;
  mkc_hn_poison_t       dat_poison;
  bit                   credit_out[3];       // request, response, data

  // CREDITS
  mkc_hn_tb_credit_in   req_credit;
  mkc_hn_tb_credit_in   rsp_credit;
  mkc_hn_tb_credit_in   dat_credit;
  mkc_hn_tb_credit_out  home_credit[3];

  // STATE
  mkc_hn_tb_cache_entry cache[longint];
  mkc_hn_tb_chi_txn     txns[int];
  int                   refusals[MAX_SLICES][$];
  int                   grant_count[MAX_SLICES];
  int                   resend_queue[$];
  mkc_hn_tb_rsp_item    rsp_queue[$];
  mkc_hn_tb_dat_item    dat_queue[$];
  mkc_hn_tb_chi_txn     directed[$];
  int                   ops_left;
  bit                   in_reset_q = 1;
  longint               cycle_one = -1;
  bit                   traffic_on = 1;
  bit                   stores_on = 1;
  bit                   snoops_held;         // no snoop response goes out while set
  bit                   acks_held;           // no completion acknowledge goes out while set
  bit                   data_held;           // no snoop or WriteBack data goes out while set
  bit                   inject_behind;       // injected messages wait for the agent's own ready ones
  longint               injected_last[3] = '{-1, -1, -1};  // last injected request, response, flit at the port
  mkc_chi_rsp_t         injected_rsps[$];    // responses no snoop or answer asked for
  mkc_chi_wdat_t        injected_flits[$];
  mkc_chi_req_t         injected_reqs[$];
  int                   false_snoop_data;    // snoops still to answer with data from a clean copy
  bit                   stale_listing[longint];  // lines a timed-out snoop response leaves listed
  bit                   note_snoops;
  mkc_hn_tb_snoop_note  snoop_notes[$];
  longint               first_credit_delay = -1;

  // statistics
  int                   requests;
  int                   resends;
  int                   retries_seen;
  int                   grants_ahead;
  int                   snoops_seen[3];
  int                   snoop_data_sent;
  int                   stores;
  int                   opcodes_sent[5];
  int                   states_granted[3];
  int                   non_holder_answers;  // WriteBack or Evict completed without a grant

  function new(mkc_hn_tb_config config_value, mkc_hn_tb_lines pool_value,
               mkc_hn_tb_monitor monitor_value, int port_value);
    cfg     = config_value;
    pool    = pool_value;
    monitor = monitor_value;
    port    = port_value;
    req_credit = new($sformatf("CPU port %0d request channel", port), HOME_RX_CREDITS);
    rsp_credit = new($sformatf("CPU port %0d response channel", port), HOME_RX_CREDITS);
    dat_credit = new($sformatf("CPU port %0d data channel", port), HOME_RX_CREDITS);
    home_credit[0] = new($sformatf("cpu_txreq[%0d]", port));
    home_credit[1] = new($sformatf("cpu_txrsp[%0d]", port));
    home_credit[2] = new($sformatf("cpu_txdat[%0d]", port));
    ops_left = cfg.agent_ops;
  endfunction

  // RESET
  // Only the main reset reaches an agent, and it loses its cache with it.
  function void drop_all();
    cache.delete();
    txns.delete();
    for (int slice = 0; slice < MAX_SLICES; slice++) begin
      refusals[slice].delete();
      grant_count[slice] = 0;
    end
    resend_queue.delete();
    rsp_queue.delete();
    dat_queue.delete();
    req_credit.reset();
    rsp_credit.reset();
    dat_credit.reset();
    for (int channel = 0; channel < 3; channel++) home_credit[channel].clear();
    drive_idle();
  endfunction

  function void drive_idle();
    req_valid = 0;
    rsp_valid = 0;
    dat_valid = 0;
    for (int channel = 0; channel < 3; channel++) credit_out[channel] = 0;
  endfunction

  function mkc_hn_cache_state_e state_of(longint line);
    return cache.exists(line) ? cache[line].state : CACHE_I;
  endfunction

  function int occupancy();
    return cache.size();
  endfunction

  // CYCLE
  function void step(longint now, mkc_hn_cpu_wires_t wires, bit in_reset);
    if (in_reset) begin
      if (!in_reset_q) drop_all();
      in_reset_q = 1;
      drive_idle();
      return;
    end
    if (in_reset_q) begin
      in_reset_q = 0;
      cycle_one  = now + 1;
      first_credit_delay = -1;
      for (int channel = 0; channel < 3; channel++) begin
        home_credit[channel].reset(cfg.agent_credits[channel]);
      end
    end else begin
      receive(now, wires);
    end
    plan_next(now);
  endfunction

  function void receive(longint now, mkc_hn_cpu_wires_t wires);
    req_credit.receive(wires.rxreq_credit, now);
    rsp_credit.receive(wires.rxrsp_credit, now);
    dat_credit.receive(wires.rxdat_credit, now);
    if (first_credit_delay < 0 && wires.rxreq_credit) first_credit_delay = now - cycle_one;
    if (wires.txreq_valid) begin
      home_credit[0].consume(now, credit_delay());
      receive_request(now, wires.txreq);
    end
    if (wires.txrsp_valid) begin
      home_credit[1].consume(now, credit_delay());
      receive_response(now, wires.txrsp);
    end
    if (wires.txdat_valid) begin
      home_credit[2].consume(now, credit_delay());
      receive_data(now, wires);
    end
    home_credit[0].count_wire(wires.txreq_credit);
    home_credit[1].count_wire(wires.txrsp_credit);
    home_credit[2].count_wire(wires.txdat_credit);
  endfunction

  function int credit_delay();
    return mkc_hn_range(0, cfg.agent_credit_delay_max);
  endfunction

  function void check_slice(string what, mkc_slice_t slice);
    if (int'(slice) != cfg.slice_id) begin
      mkc_hn_tb_error(
          $sformatf(
          "agent %0d: %s names slice %0d, the home is slice %0d", port, what, slice, cfg.slice_id));
    end
  endfunction

  // HOME REQUEST CHANNEL
  function void receive_request(longint now, mkc_chi_rxreq_t message);
    check_slice("home request", message.slice);
    case (message.kind)
      CHI_SNP_SHARED, CHI_SNP_UNIQUE, CHI_SNP_ONCE: receive_snoop(now, message);
      CHI_DBGRANT: receive_grant(now, int'(message.id[TAG_W-1:0]));
      CHI_CREDIT_GRANT: begin
        if (refusals[cfg.slice_id].size() > 0) begin
          queue_resend(refusals[cfg.slice_id].pop_front());
        end else begin
          grant_count[cfg.slice_id]++;
          grants_ahead++;
        end
      end
      default: mkc_hn_tb_error($sformatf("agent %0d: home request of kind %0d", port, message.kind));
    endcase
  endfunction

  function void queue_resend(int tag);
    if (!txns.exists(tag) || !txns[tag].refused) begin
      mkc_hn_tb_error($sformatf(
                      "agent %0d: credit grant matched tag %0d, which has no refusal", port, tag));
      return;
    end
    txns[tag].refused = 0;
    resend_queue.push_back(tag);
  endfunction

  // SNOOPS
  // The response reports the state the line is left in, and a dirty line goes with it, also
  // one whose WriteBack still waits. Shared is set whenever the agent keeps the line.
  function void receive_snoop(longint now, mkc_chi_rxreq_t message);
    longint               line = longint'(message.line_addr);
    mkc_hn_tb_cache_entry entry = cache.exists(line) ? cache[line] : null;
    mkc_hn_tb_chi_txn     pending;
    mkc_hn_tb_rsp_item    item = new();
    bit                   giving_up;
    bit                   keeps = 0;
    bit                   with_data = 0;
    bit                   false_data = 0;
    int                   kind_index = int'(message.kind);
    if (kind_index < 3) snoops_seen[kind_index]++;
    if (note_snoops) begin
      mkc_hn_tb_snoop_note note = new();
      note.cycle   = now;
      note.message = message;
      snoop_notes.push_back(note);
    end
    if (entry != null && entry.pending_tag >= 0) pending = txns[entry.pending_tag];
    giving_up = pending != null && pending.opcode inside {CHI_WRITE_BACK, CHI_EVICT} &&
        !entry.snooped_out;

    if ((entry == null || entry.state == CACHE_I) && !giving_up && stale_listing.exists(line)) begin
      stale_listing.delete(line);
    end else if (entry == null || (entry.state == CACHE_I && !giving_up)) begin
      mkc_hn_tb_error(
          $sformatf(
          "agent %0d: snoop %0d for line 0x%0h, which it does not hold", port, message.kind, line));
    end else if (giving_up) begin
      with_data = pending.opcode == CHI_WRITE_BACK;
      if (message.kind == CHI_SNP_ONCE) begin
        keeps = 1;
      end else begin
        entry.snooped_out = 1;
      end
    end else begin
      if (message.kind != CHI_SNP_UNIQUE && entry.state == CACHE_S) begin
        mkc_hn_tb_error($sformatf(
                        "agent %0d: snoop %0d for line 0x%0h, which it holds only in S",
                        port,
                        message.kind,
                        line
                        ));
      end
      with_data = entry.state == CACHE_UD;
      // The flits of a false answer carry data no copy holds, so using them shows.
      if (!with_data && false_snoop_data > 0) begin
        with_data  = 1;
        false_data = 1;
        false_snoop_data--;
      end
      case (message.kind)
        CHI_SNP_SHARED: begin
          keeps       = 1;
          entry.state = CACHE_S;
        end
        CHI_SNP_ONCE: keeps = 1;
        default: entry.state = CACHE_I;
      endcase
      if (entry.state == CACHE_I && entry.pending_tag < 0) cache.delete(line);
    end

    item.message.kind  = CHI_SNOOP_RESP;
    item.message.shared = keeps;
    item.message.data  = with_data;
    item.message.slice = mkc_slice_t'(cfg.slice_id);
    item.message.id    = message.id;
    item.due           = now + 1 + mkc_hn_range(cfg.snoop_delay_min, cfg.snoop_delay_max);
    rsp_queue.push_back(item);
    if (with_data) begin
      mkc_hn_tb_dat_item flits = new();
      flits.kind   = CHI_SNOOP_DATA;
      flits.id     = int'(message.id);
      flits.data   = false_data ? ~entry.data : entry.data;
      flits.poison = entry.poison;
      flits.after  = item;
      flits.due    = item.due;
      dat_queue.push_back(flits);
      snoop_data_sent++;
    end
  endfunction

  // WRITEBACK GRANT
  function void receive_grant(longint now, int tag);
    mkc_hn_tb_chi_txn     txn;
    mkc_hn_tb_cache_entry entry;
    mkc_hn_tb_dat_item    flits = new();
    if (!txns.exists(tag) || txns[tag].opcode != CHI_WRITE_BACK || !txns[tag].awaiting) begin
      mkc_hn_tb_error(
          $sformatf(
          "agent %0d: data-buffer grant for tag %0d, which has no WriteBack waiting", port, tag));
      return;
    end
    txn   = txns[tag];
    entry = cache[txn.line];
    if (entry.snooped_out) begin
      mkc_hn_tb_error($sformatf(
                      "%s: data-buffer grant after a snoop took the line", txn.describe(port)));
    end
    txn.awaiting = 0;
    txn.granted  = 1;
    flits.kind       = CHI_WB_DATA;
    flits.id         = tag;
    flits.data       = entry.data;
    flits.poison     = entry.poison;
    flits.write_back = txn;
    flits.due        = now + 1;
    dat_queue.push_back(flits);
  endfunction

  // HOME RESPONSE CHANNEL
  function void receive_response(longint now, mkc_chi_rxrsp_t message);
    int                   tag = int'(message.tag);
    mkc_hn_tb_chi_txn     txn;
    mkc_hn_tb_cache_entry entry;
    check_slice("home response", message.slice);
    if (!txns.exists(tag)) begin
      mkc_hn_tb_error($sformatf(
                      "agent %0d: %s for tag %0d, which has no request",
                      port,
                      message.kind == FAB_RETRY ? "retry" : "completion",
                      tag
                      ));
      return;
    end
    txn   = txns[tag];
    entry = cache[txn.line];
    if (message.kind == FAB_RETRY) begin
      if (!txn.awaiting || txn.rows_seen != 0) begin
        mkc_hn_tb_error($sformatf("%s: retry while not waiting for an answer", txn.describe(port)));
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

    if (message.status == 2'd3)
      mkc_hn_tb_error($sformatf("%s: completion with status 3", txn.describe(port)));
    case (txn.opcode)
      CHI_WRITE_BACK, CHI_EVICT: begin
        if (!txn.awaiting && !txn.granted) begin
          mkc_hn_tb_error($sformatf(
                          "%s: completion while not waiting for an answer", txn.describe(port)));
          return;
        end
        if (txn.opcode == CHI_WRITE_BACK && txn.granted && txn.rows_sent < cfg.rows_per_line) begin
          mkc_hn_tb_error($sformatf("%s: completion before its data", txn.describe(port)));
        end

        // Without a grant the home took the agent for a non-holder, which it may only do
        // after a snoop has taken the dirty line.
        if (!txn.granted) begin
          non_holder_answers++;
          if (txn.opcode == CHI_WRITE_BACK && !entry.snooped_out) begin
            mkc_hn_tb_error($sformatf(
                            "%s: completed without a grant while the line is still dirty here",
                            txn.describe(
                                port
                            )
                            ));
          end
        end
        txn.finished = 1;
        txns.delete(tag);
        cache.delete(txn.line);
      end
      CHI_CLEAN_UNIQUE: begin
        if (!txn.awaiting) begin
          mkc_hn_tb_error($sformatf(
                          "%s: completion while not waiting for an answer", txn.describe(port)));
          return;
        end
        if (entry.state != CACHE_S) begin
          mkc_hn_tb_error(
              $sformatf("%s: completion without data for a line no longer held", txn.describe(port)
              ));
        end
        txn.awaiting = 0;
        if (message.status != FAB_NONDATA_ERR && entry.state == CACHE_S) entry.state = CACHE_UC;
        answer(now, txn);
      end
      default: begin
        mkc_hn_tb_error($sformatf("%s: completion instead of data", txn.describe(port)));
      end
    endcase
  endfunction

  // HOME DATA CHANNEL
  // Any flit with a non-data error means the line is not granted. A data error poisons its row.
  function void receive_data(longint now, mkc_hn_cpu_wires_t wires);
    int                   tag = int'(wires.txdat.tag);
    int                   row = int'(wires.txdat.beat);
    mkc_hn_tb_chi_txn     txn;
    mkc_hn_tb_cache_entry entry;
    bit                   failed = 0;
    mkc_chi_state_e       granted;
    check_slice("read data flit", wires.txdat.slice);
    if (!txns.exists(
            tag
        ) || txns[tag].opcode inside {CHI_WRITE_BACK, CHI_EVICT} ||
            !(txns[tag].awaiting || txns[tag].rows_seen != 0)) begin
      mkc_hn_tb_error(
          $sformatf("agent %0d: read data flit for tag %0d, which has no read waiting", port, tag));
      return;
    end
    txn = txns[tag];
    if (row >= cfg.rows_per_line || txn.rows_seen[row]) begin
      mkc_hn_tb_error($sformatf(
                      "%s: read data flit row %0d is not expected", txn.describe(port), row));
      return;
    end
    txn.awaiting        = 0;
    txn.rows_seen[row]  = 1'b1;
    txn.row_status[row] = int'(wires.txdat.status);
    txn.row_state[row]  = wires.txdat.state;
    for (int lane = 0; lane < cfg.row_bytes; lane++) begin
      txn.rdata[(row*cfg.row_bytes+lane)*8+:8] = wires.txdat_data[lane*8+:8];
    end
    for (int chunk = 0; chunk < cfg.row_bytes / 8; chunk++) begin
      txn.rpoison[row*(cfg.row_bytes/8)+chunk] =
          wires.txdat_poison[chunk] || (wires.txdat.status == FAB_DATA_ERR);
    end
    if (txn.rows_seen != (1 << cfg.rows_per_line) - 1) return;

    granted = txn.row_state[0];
    for (int index = 0; index < cfg.rows_per_line; index++) begin
      if (txn.row_status[index] == int'(FAB_NONDATA_ERR)) failed = 1;
      if (txn.row_status[index] == 3)
        mkc_hn_tb_error($sformatf("%s: read flit with status 3", txn.describe(port)));
    end
    for (int index = 0; index < cfg.rows_per_line; index++) begin
      if (!failed && txn.row_state[index] != granted) begin
        mkc_hn_tb_error($sformatf("%s: rows carry different granted states", txn.describe(port)));
      end
      if (txn.row_status[index] == int'(FAB_NONDATA_ERR) && txn.row_state[index] != CHI_STATE_S) begin
        mkc_hn_tb_error(
            $sformatf(
            "%s: non-data error flit with state %0d", txn.describe(port), txn.row_state[index]));
      end
    end
    entry = cache[txn.line];
    if (failed) begin
      entry.state = CACHE_I;
    end else begin
      if (txn.opcode == CHI_READ_SHARED && !(granted inside {CHI_STATE_S, CHI_STATE_UC})) begin
        mkc_hn_tb_error($sformatf("%s: granted state %0d", txn.describe(port), granted));
      end
      if (txn.opcode != CHI_READ_SHARED && !(granted inside {CHI_STATE_UC, CHI_STATE_UD})) begin
        mkc_hn_tb_error($sformatf("%s: granted state %0d", txn.describe(port), granted));
      end
      if (int'(granted) < 3) states_granted[granted]++;
      entry.state  = (granted == CHI_STATE_UD) ? CACHE_UD :
                     (granted == CHI_STATE_UC) ? CACHE_UC : CACHE_S;
      entry.data   = txn.rdata;
      entry.poison = txn.rpoison;
    end
    answer(now, txn);
  endfunction

  // The acknowledge goes out as soon as the answer is in, whatever its status.
  function void answer(longint now, mkc_hn_tb_chi_txn txn);
    mkc_hn_tb_rsp_item item = new();
    txn.answered        = 1;
    item.message.kind   = CHI_COMP_ACK;
    item.message.shared = 1'b0;
    item.message.data   = 1'b0;
    item.message.slice  = mkc_slice_t'(cfg.slice_id);
    item.message.id     = mkc_hn_id_t'(txn.tag);
    item.due            = now + 1 + mkc_hn_range(0, cfg.ack_delay_max);
    item.acknowledges   = txn;
    rsp_queue.push_back(item);
  endfunction

  // NEXT CYCLE
  function void plan_next(longint now);
    longint next = now + 1;
    plan_response(next);
    plan_data(next);
    plan_request(next);
    if (stores_on && traffic_on) begin
      plan_store(now);
      plan_load();
    end
    for (int channel = 0; channel < 3; channel++)
    credit_out[channel] = home_credit[channel].next_wire(next);
  endfunction

  function bit response_ready(mkc_hn_tb_rsp_item item, longint next);
    if (item.due > next) return 0;
    if (snoops_held && item.message.kind == CHI_SNOOP_RESP) return 0;
    if (acks_held && item.acknowledges != null) return 0;
    return 1;
  endfunction

  function bit own_response_ready(longint next);
    foreach (rsp_queue[position]) if (response_ready(rsp_queue[position], next)) return 1;
    return 0;
  endfunction

  function void plan_response(longint next);
    rsp_valid = 0;
    if (!rsp_credit.available()) return;
    if (injected_rsps.size() > 0 && !(inject_behind && own_response_ready(next))) begin
      rsp_credit.spend();
      rsp_valid = 1;
      rsp       = injected_rsps.pop_front();
      injected_last[1] = next;
      return;
    end
    foreach (rsp_queue[position]) begin
      mkc_hn_tb_rsp_item item = rsp_queue[position];
      if (!response_ready(item, next)) continue;
      rsp_credit.spend();
      rsp_valid = 1;
      rsp       = item.message;
      item.sent = 1;
      rsp_queue.delete(position);
      if (item.acknowledges != null) begin
        item.acknowledges.ack_cycle = next;
        finish(item.acknowledges);
      end
      return;
    end
  endfunction

  // The acknowledge ends the transaction, so the tag and the line are free from here. A request
  // sent on the tag ahead of the acknowledge keeps the tag.
  function void finish(mkc_hn_tb_chi_txn txn);
    txn.ack_sent = 1;
    txn.finished = 1;
    if (txns.exists(txn.tag) && txns[txn.tag] == txn) txns.delete(txn.tag);
    if (cache.exists(txn.line)) begin
      cache[txn.line].pending_tag = -1;
      if (cache[txn.line].state == CACHE_I) cache.delete(txn.line);
    end
  endfunction

  // Flits of one line go back to back, beat 0 first, snoop data no earlier than its response.
  function bit own_data_ready(longint next);
    mkc_hn_tb_dat_item flits;
    if (data_held || dat_queue.size() == 0) return 0;
    flits = dat_queue[0];
    return flits.due <= next && (flits.after == null || flits.after.sent);
  endfunction

  function void plan_data(longint next);
    mkc_hn_tb_dat_item flits;
    int                row;
    bit                behind = inject_behind && own_data_ready(next);
    dat_valid = 0;
    if (injected_flits.size() > 0 && dat_credit.available() && !behind) begin
      dat_credit.spend();
      dat_valid  = 1;
      dat        = injected_flits.pop_front();
      dat_data   = mkc_hn_random_line();
      dat_poison = '0;
      injected_last[2] = next;
      return;
    end
    if (!dat_credit.available() || !own_data_ready(next)) return;
    flits = dat_queue[0];
    dat_credit.spend();
    row        = flits.rows_sent;
    dat_valid  = 1;
    dat.kind   = flits.kind;
    dat.slice  = mkc_slice_t'(cfg.slice_id);
    dat.id     = mkc_hn_id_t'(flits.id);
    dat.beat   = row[0];
    dat.last   = (row == cfg.rows_per_line - 1);
    dat_data   = flits.data >> (row * cfg.row_bytes * 8);
    dat_poison = flits.poison >> (row * (cfg.row_bytes / 8));
    flits.rows_sent++;
    if (flits.rows_sent == cfg.rows_per_line) begin
      if (flits.write_back != null) flits.write_back.rows_sent = cfg.rows_per_line;
      void'(dat_queue.pop_front());
    end
  endfunction

  // A resend takes no request credit, an injected one included.
  function void plan_request(longint next);
    mkc_hn_tb_chi_txn txn;
    bit               behind = inject_behind && own_request_ready(next);
    req_valid = 0;
    if (injected_reqs.size() > 0 && (injected_reqs[0].reserved || req_credit.available()) &&
        !behind) begin
      if (!injected_reqs[0].reserved) req_credit.spend();
      req_valid = 1;
      req       = injected_reqs.pop_front();
      injected_last[0] = next;
      return;
    end
    if (resend_queue.size() > 0) begin
      txn = txns[resend_queue.pop_front()];
      send(txn, 1, next);
      resends++;
      return;
    end
    if (!req_credit.available()) return;
    txn = take_directed(next);
    if (txn == null && traffic_on && ops_left > 0 && mkc_hn_percent(cfg.agent_req_percent)) begin
      txn = make_random();
      if (txn != null) ops_left--;
    end
    if (txn == null) return;
    req_credit.spend();
    send(txn, 0, next);
    requests++;
  endfunction

  function void send(mkc_hn_tb_chi_txn txn, bit reserved, longint next);
    req_valid         = 1;
    req.opcode        = txn.opcode;
    req.reserved      = reserved;
    req.slice         = mkc_slice_t'(cfg.slice_id);
    req.tag           = mkc_tag_t'(txn.tag);
    req.line_addr     = mkc_line_addr_t'(txn.line);
    txn.awaiting      = 1;
    if (!reserved) begin
      txn.request_cycle = next;
      opcodes_sent[int'(txn.opcode)]++;
    end
  endfunction

  // NEW REQUESTS
  function int free_tag();
    int start = int'($urandom_range(cfg.agent_tags - 1));
    for (int offset = 0; offset < cfg.agent_tags; offset++) begin
      int tag = (start + offset) % cfg.agent_tags;
      if (!txns.exists(tag)) return tag;
    end
    return -1;
  endfunction

  function mkc_hn_tb_chi_txn open_request(longint line, mkc_chi_op_e opcode, int tag,
                                          mkc_hn_tb_chi_txn txn = null);
    mkc_hn_tb_cache_entry entry;
    if (txn == null) txn = new();
    if (!cache.exists(line)) begin
      entry       = new();
      entry.line  = line;
      entry.state = CACHE_I;
      cache[line] = entry;
    end
    entry            = cache[line];
    txn.tag          = tag;
    txn.opcode       = opcode;
    txn.line         = line;
    txn.from_state   = entry.state;
    entry.pending_tag = tag;
    entry.snooped_out = 0;
    txns[tag]        = txn;
    return txn;
  endfunction

  // A line the agent gives up goes with Evict when clean and WriteBack when dirty.
  function mkc_chi_op_e give_up_op(mkc_hn_cache_state_e state);
    return (state == CACHE_UD) ? CHI_WRITE_BACK : CHI_EVICT;
  endfunction

  function mkc_hn_tb_chi_txn make_random();
    int                   tag = free_tag();
    longint               line = pool.random_line();
    mkc_hn_tb_cache_entry entry;
    mkc_chi_op_e          opcode;
    if (tag < 0) return null;
    entry = cache.exists(line) ? cache[line] : null;
    if (entry != null && entry.pending_tag >= 0) return null;
    if (entry == null) begin
      if (occupancy() >= cfg.cache_lines) begin
        longint victims[$];
        foreach (cache[held]) begin
          if (cache[held].pending_tag < 0 && cache[held].state != CACHE_I) victims.push_back(held);
        end
        if (victims.size() == 0) return null;
        line   = victims[$urandom_range(victims.size() - 1)];
        opcode = give_up_op(cache[line].state);
      end else begin
        opcode = mkc_hn_percent(cfg.agent_unique_percent) ? CHI_READ_UNIQUE : CHI_READ_SHARED;
      end
    end else if (mkc_hn_percent(cfg.agent_evict_percent)) begin
      opcode = give_up_op(entry.state);
    end else if (entry.state == CACHE_S) begin
      opcode = mkc_hn_percent(cfg.agent_clean_percent) ? CHI_CLEAN_UNIQUE : CHI_READ_UNIQUE;
    end else begin
      return null;
    end
    return open_request(line, opcode, tag);
  endfunction

  // LOCAL STORES
  // A store to a line held unique makes it dirty. Only the coherence checker sees it.
  function void plan_store(longint now);
    longint candidates[$];
    if (!mkc_hn_percent(cfg.agent_store_percent)) return;
    foreach (cache[line]) begin
      if (cache[line].pending_tag < 0 && cache[line].state inside {CACHE_UC, CACHE_UD}) begin
        candidates.push_back(line);
      end
    end
    if (candidates.size() == 0) return;
    store(now, candidates[$urandom_range(candidates.size()-1)]);
  endfunction

  // A hit on a held line must see the line's latest value.
  function void plan_load();
    longint candidates[$];
    if (!mkc_hn_percent(cfg.agent_load_percent)) return;
    foreach (cache[line]) begin
      if (cache[line].pending_tag < 0 && cache[line].state != CACHE_I) candidates.push_back(line);
    end
    if (candidates.size() == 0) return;
    begin
      longint line = candidates[$urandom_range(candidates.size()-1)];
      monitor.agent_load(port, line, cache[line].data);
    end
  endfunction

  function void store(longint now, longint line);
    mkc_hn_tb_cache_entry entry = cache[line];
    entry.data   = mkc_hn_random_line();
    entry.poison = '0;
    if (mkc_hn_percent(cfg.agent_poison_percent)) entry.poison[$urandom_range(CHUNKS-1)] = 1'b1;
    entry.state = CACHE_UD;
    stores++;
    monitor.agent_store(port, line, entry.data);
  endfunction

  // DIRECTED REQUESTS
  // A tag whose transaction has its answer and only owes the acknowledge may carry the next
  // request, which the home holds until that acknowledge.
  function bit tag_reusable(int tag);
    return !txns.exists(tag) || txns[tag].answered && !txns[tag].ack_sent;
  endfunction

  function int directed_tag(mkc_hn_tb_chi_txn txn);
    if (txn.forced_tag < 0) return free_tag();
    return tag_reusable(txn.forced_tag) ? txn.forced_tag : -1;
  endfunction

  function bit own_request_ready(longint next);
    mkc_hn_tb_chi_txn txn;
    if (resend_queue.size() > 0) return 1;
    if (directed.size() == 0 || !req_credit.available()) return 0;
    txn = directed[0];
    if (txn.at_cycle > next) return 0;
    if (cache.exists(txn.line) && cache[txn.line].pending_tag >= 0) return 0;
    return directed_tag(txn) >= 0;
  endfunction

  function mkc_hn_tb_chi_txn take_directed(longint next);
    mkc_hn_tb_chi_txn     txn;
    mkc_hn_tb_cache_entry entry;
    int                   tag;
    if (directed.size() == 0) return null;
    txn = directed[0];
    if (txn.at_cycle > next) return null;
    entry = cache.exists(txn.line) ? cache[txn.line] : null;
    if (entry != null && entry.pending_tag >= 0) return null;
    tag = directed_tag(txn);
    if (tag < 0) return null;
    void'(directed.pop_front());
    return open_request(txn.line, txn.opcode, tag, txn);
  endfunction

  function mkc_hn_tb_chi_txn request(longint line, mkc_chi_op_e opcode, longint at_cycle = -1);
    mkc_hn_tb_chi_txn txn = new();
    txn.line     = line;
    txn.opcode   = opcode;
    txn.at_cycle = at_cycle;
    directed.push_back(txn);
    return txn;
  endfunction

  function mkc_hn_tb_chi_txn request_on_tag(longint line, mkc_chi_op_e opcode, int tag);
    mkc_hn_tb_chi_txn txn = request(line, opcode);
    txn.forced_tag = tag;
    return txn;
  endfunction

  function void inject_response(mkc_chi_txrsp_e kind, int id, bit data);
    mkc_chi_rsp_t message;
    message.kind   = kind;
    message.shared = 1'b0;
    message.data   = data;
    message.slice  = mkc_slice_t'(cfg.slice_id);
    message.id     = mkc_hn_id_t'(id);
    injected_rsps.push_back(message);
  endfunction

  function void inject_request(int opcode, int tag, longint line, bit reserved = 0);
    mkc_chi_req_t message;
    message.opcode    = mkc_chi_op_e'(opcode);
    message.reserved  = reserved;
    message.slice     = mkc_slice_t'(cfg.slice_id);
    message.tag       = mkc_tag_t'(tag);
    message.line_addr = mkc_line_addr_t'(line);
    injected_reqs.push_back(message);
  endfunction

  function void inject_flit(mkc_chi_txdat_e kind, int id, int row);
    mkc_chi_wdat_t message;
    message.kind  = kind;
    message.slice = mkc_slice_t'(cfg.slice_id);
    message.id    = mkc_hn_id_t'(id);
    message.beat  = row[0];
    message.last  = (row == cfg.rows_per_line - 1);
    injected_flits.push_back(message);
  endfunction

  function bit idle();
    return txns.size() == 0 && directed.size() == 0 && rsp_queue.size() == 0 &&
        dat_queue.size() == 0 && injected_rsps.size() == 0 && injected_flits.size() == 0 &&
        injected_reqs.size() == 0;
  endfunction

  function bit done();
    return idle() && (ops_left == 0 || !traffic_on);
  endfunction

  function void dump_state();
    foreach (txns[tag]) begin
      mkc_hn_tb_chi_txn txn = txns[tag];
      $display("  %s: awaiting %0d refused %0d granted %0d rows %b answered %0d", txn.describe(port
               ), txn.awaiting, txn.refused, txn.granted, txn.rows_seen, txn.answered);
    end
    foreach (cache[line]) begin
      $display("  agent %0d line 0x%0h %s%s", port, line, mkc_hn_state_name(cache[line].state),
               cache[line].snooped_out ? " snooped out" : "");
    end
    $display("  agent %0d: %0d responses and %0d data lines queued, refusals %0d", port,
             rsp_queue.size(), dat_queue.size(), refusals[cfg.slice_id].size());
  endfunction
endclass
