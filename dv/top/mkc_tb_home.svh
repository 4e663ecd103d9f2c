typedef enum int {
  HOME_GRANT,
  HOME_CREDIT_GRANT,
  HOME_COMPLETION,
  HOME_RETRY,
  HOME_READ_DATA
} mkc_tb_home_kind_e;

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
  mkc_tb_home_txn    txn;
endclass

class mkc_tb_home_ack;
  longint        apply_cycle;
  int            tag;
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

  // Link reset: drop every transaction and give blocked lines their old contents back.
  function void abandon();
    foreach (txns[tag]) begin
      if (txns[tag].completed && memory.is_blocked(txns[tag].line_addr) &&
          memory.get(txns[tag].line_addr).blocked_tag == tag) begin
        memory.restore(txns[tag].line_addr);
      end
    end
    txns.delete();
    waiters.delete();
    for (int channel = 0; channel < 3; channel++) begin
      out_queue[channel].delete();
      rx_credits[channel] = 0;
    end
    ack_pipe.delete();
    refused.delete();
    for (int slice = 0; slice < MAX_SLICES; slice++) reserved_grants[slice] = 0;
    for (int counter = 0; counter < 4; counter++) begin
      bridge_credits[counter] = 0;
      handout_left[counter]   = 0;
      credit_returns[counter].delete();
      credit_out[counter]     = 0;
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
    while (position > 0 && out_queue[channel][position - 1].due > message.due) position--;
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
    credit_returns[counter].push_back(now + 1 + mkc_tb_range(0, cfg.credit_return_max));
  endfunction

  function void use_credit(int counter, string name);
    if (bridge_credits[counter] <= 0) begin
      mkc_tb_error($sformatf("bridge sent on the %s without a credit", name));
    end
    bridge_credits[counter]--;
  endfunction

  // CYCLE
  function void step(longint now);
    if (in_reset) begin
      if (!reset_seen) abandon();
      reset_seen = 1;
      for (int counter = 0; counter < 4; counter++) credit_out[counter] = 0;
      rxreq_valid = 0;
      rxrsp_valid = 0;
      rxdat_valid = 0;
      return;
    end
    if (reset_seen) begin
      reset_seen    = 0;
      handout_start = now + 1 + mkc_tb_range(0, 2);
      for (int counter = 0; counter < 4; counter++) handout_left[counter] = cfg.tx_credits;
    end

    // credits in this cycle
    for (int counter = 0; counter < 4; counter++) begin
      if (credit_out[counter]) bridge_credits[counter]++;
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

    for (int counter = 0; counter < 4; counter++) begin
      credit_out[counter] = 0;
      if (now + 1 >= handout_start && handout_left[counter] > 0) begin
        credit_out[counter] = 1;
        handout_left[counter]--;
      end else if (credit_returns[counter].size() > 0 && credit_returns[counter][0] <= now + 1) begin
        credit_out[counter] = 1;
        void'(credit_returns[counter].pop_front());
      end
    end
  endfunction

  // REQUESTS
  function void receive_request(bit write_lane, mkc_fab_req_t req, longint now);
    int             tag   = int'(req.tag);
    int             slice = int'(req.slice);
    mkc_tb_home_txn txn;
    requests_seen++;
    ref_model.fabric_request(write_lane, req, now);
    if (req.reserved) begin
      if (reserved_grants[slice] <= 0) begin
        mkc_tb_error($sformatf("resend of tag %0d to slice %0d without a credit grant", tag, slice));
      end else begin
        reserved_grants[slice]--;
      end
      if (!refused.exists(tag)) begin
        mkc_tb_error($sformatf("resend of tag %0d that the home never refused", tag));
      end
      refused.delete(tag);
    end else begin
      use_credit(write_lane ? 1 : 0, write_lane ? "write lane" : "read lane");
      return_credit(write_lane ? 1 : 0, now);
    end
    if (txns.exists(tag)) begin
      mkc_tb_error($sformatf("request on tag %0d while the home still holds its transaction", tag));
      return;
    end
    if (slice >= cfg.num_slices) return;

    txn           = new();
    txn.tag       = tag;
    txn.is_write  = write_lane;
    txn.line_addr = longint'(req.line_addr);
    txn.slice     = slice;
    txn.opcode    = req.opcode;

    // refusal
    if (!req.reserved && (mkc_tb_chance(cfg.retry_permille) || take_refusal(txn.line_addr))) begin
      longint retry_due;
      longint grant_due;
      if (cfg.grant_first) begin
        grant_due = now + 1;
        retry_due = now + mkc_tb_range(2, cfg.refuse_delay_max);
      end else begin
        retry_due = now + mkc_tb_range(1, cfg.refuse_delay_max);
        grant_due = retry_due + mkc_tb_range(cfg.credit_grant_min, cfg.credit_grant_max);
      end
      push_message(1, new_message(HOME_RETRY, retry_due, slice, tag));
      push_message(0, new_message(HOME_CREDIT_GRANT, grant_due, slice, 0));
      refused[tag] = 1;
      retries++;
      return;
    end

    // The bridge may ask for a line before its acknowledge for that line has arrived here.
    if (memory.is_blocked(txn.line_addr) || waiters.exists(txn.line_addr)) begin
      blocked_waits++;
      waiters[txn.line_addr].push_back(txn);
      txns[tag] = txn;
      return;
    end
    accept(txn, now);
  endfunction

  function void accept(mkc_tb_home_txn txn, longint now);
    int slice = txn.slice;
    txn.arrival = now;
    txns[txn.tag] = txn;
    if (txn.is_write) begin
      bit late;
      push_message(0, new_message(HOME_GRANT, now + mkc_tb_range(cfg.grant_delay_min, cfg.grant_delay_max),
                                  slice, txn.tag));
      txn.cmp_due = now + mkc_tb_range(cfg.wr_latency_min[slice], cfg.wr_latency_max[slice]);
      txn.status  = FAB_OK;
      if (mkc_tb_chance(cfg.cmp_error_permille)) begin
        txn.status = mkc_tb_percent(50) ? FAB_DATA_ERR : FAB_NONDATA_ERR;
      end
      txn.dropped = mkc_tb_chance(cfg.drop_permille) || take_drop(txn.line_addr);
      late        = !txn.dropped && mkc_tb_chance(cfg.late_permille);
      if (late) txn.cmp_due += cfg.late_cycles;
      late = late || override_write(txn, now);
      if (txn.dropped || late) ref_model.response_delayed(txn.tag, txn.dropped ? -1 : txn.cmp_due, now);
    end else begin
      longint due = now + mkc_tb_range(cfg.rd_latency_min[slice], cfg.rd_latency_max[slice]);
      int     first_row = (cfg.rows_per_line > 1) ? mkc_tb_range(0, 1) : 0;
      if (rd_latency_line.exists(txn.line_addr)) begin
        due = now + rd_latency_line[txn.line_addr];
        rd_latency_line.delete(txn.line_addr);
      end
      txn.dropped = mkc_tb_chance(cfg.drop_permille) || take_drop(txn.line_addr);
      if (!txn.dropped && mkc_tb_chance(cfg.late_permille)) due += cfg.late_cycles;
      if (txn.dropped || due > now + cfg.rd_latency_max[slice]) begin
        ref_model.response_delayed(txn.tag, txn.dropped ? -1 : due, now);
      end
      if (txn.dropped) return;
      for (int count = 0; count < cfg.rows_per_line; count++) begin
        mkc_tb_home_msg message = new_message(HOME_READ_DATA, due, slice, txn.tag);
        message.row    = (first_row + count) % cfg.rows_per_line;
        message.status = FAB_OK;
        message.poison = '0;
        if (mkc_tb_chance(cfg.rd_error_permille)) message.status = mkc_tb_range(1, 3);
        if (mkc_tb_chance(cfg.rd_poison_permille)) begin
          message.poison = line_poison_t'($urandom_range(255)) | line_poison_t'(1);
        end
        message.txn = txn;
        push_message(2, message);
      end
    end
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
    if (!txns.exists(tag) || !txns[tag].is_write || !txns[tag].granted || txns[tag].grant_cycle >= now) begin
      mkc_tb_error($sformatf("data flit for tag %0d without a data-buffer grant", tag));
      return;
    end
    txn = txns[tag];
    if (int'(txdat.slice) != txn.slice) begin
      mkc_tb_error($sformatf("data flit of tag %0d names slice %0d, the request went to %0d",
                             tag, txdat.slice, txn.slice));
    end
    if (row != txn.rows_received || row >= cfg.rows_per_line) begin
      mkc_tb_error($sformatf("data flit of tag %0d is row %0d, expected row %0d", tag, row, txn.rows_received));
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
      txn.poison[row * (cfg.row_bytes / 8) + chunk] = txdat_poison[chunk];
    end
    txn.rows_received++;
    if (txn.rows_received == cfg.rows_per_line) begin
      ref_model.fabric_write_data(tag, txn.data, txn.mask, txn.poison, now);
      if (!txn.dropped) begin
        mkc_tb_home_msg message = new_message(HOME_COMPLETION, (txn.cmp_due > now + 1) ? txn.cmp_due : now + 1,
                                              txn.slice, tag);
        message.status = txn.status;
        message.txn    = txn;
        push_message(1, message);
      end
    end
  endfunction

  // ACKNOWLEDGES
  function void receive_ack(longint now);
    int             tag = int'(txrsp.tag);
    mkc_tb_home_ack ack = new();
    longint         apply_cycle = now + mkc_tb_range(0, cfg.ack_delay_max);
    use_credit(2, "response channel");
    return_credit(2, now);
    if (!txns.exists(tag) || !txns[tag].completed) begin
      mkc_tb_error($sformatf("acknowledge for tag %0d, which has no completion", tag));
    end else if (int'(txrsp.slice) != txns[tag].slice) begin
      mkc_tb_error($sformatf("acknowledge of tag %0d names slice %0d, the request went to %0d",
                             tag, txrsp.slice, txns[tag].slice));
    end
    ack.writer = ref_model.tag_op.exists(tag) ? ref_model.tag_op[tag] : null;
    ref_model.fabric_ack(tag, txrsp.commit, now);
    if (ack_pipe.size() > 0 && ack_pipe[ack_pipe.size() - 1].apply_cycle > apply_cycle) begin
      apply_cycle = ack_pipe[ack_pipe.size() - 1].apply_cycle;
    end
    ack.apply_cycle = apply_cycle;
    ack.tag         = tag;
    ack.commit      = txrsp.commit;
    ack_pipe.push_back(ack);
  endfunction

  function void apply_acks(longint now);
    while (ack_pipe.size() > 0 && ack_pipe[0].apply_cycle <= now) begin
      mkc_tb_home_ack ack = ack_pipe.pop_front();
      mkc_tb_home_txn txn;
      if (!txns.exists(ack.tag) || !txns[ack.tag].completed) continue;
      txn = txns[ack.tag];
      if (ack.commit) begin
        mkc_tb_version version = memory.commit(txn.line_addr, txn.mask, ack.writer, now);
        ref_model.home_commit(ack.tag, version);
      end else begin
        memory.restore(txn.line_addr);
      end
      txns.delete(ack.tag);
      wake_line(txn.line_addr, now);
    end
  endfunction

  function void wake_line(longint line, longint now);
    while (waiters.exists(line) && !memory.is_blocked(line)) begin
      mkc_tb_home_txn txn = waiters[line].pop_front();
      if (waiters[line].size() == 0) waiters.delete(line);
      accept(txn, now);
      if (!txn.is_write) break;
    end
  endfunction

  // SENDING
  function void send_message(int channel, longint port_cycle);
    mkc_tb_home_msg message;
    mkc_tb_home_txn txn;
    if (rx_credits[channel] <= 0 || out_queue[channel].size() == 0) return;
    if (out_queue[channel][0].due > port_cycle) return;
    message = out_queue[channel].pop_front();
    txn     = message.txn;
    rx_credits[channel]--;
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
        reserved_grants[message.slice]++;
        rxreq_valid = 1;
        rxreq.kind  = FAB_CREDIT_GRANT;
        rxreq.slice = mkc_slice_t'(message.slice);
        rxreq.tag   = '0;
      end
      HOME_RETRY: begin
        ref_model.fabric_retry(message.tag, port_cycle);
        rxrsp_valid  = 1;
        rxrsp.kind   = FAB_RETRY;
        rxrsp.status = FAB_OK;
        rxrsp.slice  = mkc_slice_t'(message.slice);
        rxrsp.tag    = mkc_tag_t'(message.tag);
      end
      HOME_COMPLETION: begin
        if (memory.is_blocked(txn.line_addr)) begin
          mkc_tb_error($sformatf("completion of tag %0d would wait on line 0x%0h, blocked by tag %0d",
                                 message.tag, txn.line_addr, memory.get(txn.line_addr).blocked_tag));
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
            mkc_tb_error($sformatf("read of tag %0d would wait on line 0x%0h, blocked by tag %0d",
                                   message.tag, txn.line_addr, memory.get(txn.line_addr).blocked_tag));
          end
          txn.snapshot       = memory.get(txn.line_addr).data;
          txn.snapshot_taken = 1;
        end
        row_data     = txn.snapshot >> (message.row * cfg.row_bytes * 8);
        txn.rows_sent++;
        last         = (txn.rows_sent == cfg.rows_per_line);
        rxdat_valid  = 1;
        rxdat.status = mkc_fab_status_e'(message.status);
        rxdat.tag    = mkc_tag_t'(message.tag);
        rxdat.beat   = message.row[0];
        rxdat_data   = row_data;
        rxdat_poison = message.poison;
        ref_model.fabric_read_flit(message.tag, message.row, message.status, message.poison, row_data,
                                   last, port_cycle);
        if (last) txns.delete(message.tag);
      end
      default: ;
    endcase
  endfunction

  function void dump_state();
    foreach (txns[tag]) begin
      mkc_tb_home_txn txn = txns[tag];
      $display("  home tag %0d %s line 0x%0h slice %0d arrival %0d granted %0d rows %0d completed %0d%s",
               tag, txn.is_write ? "write" : "read", txn.line_addr, txn.slice, txn.arrival, txn.granted,
               txn.rows_received, txn.completed, txn.dropped ? " dropped" : "");
    end
    for (int channel = 0; channel < 3; channel++) begin
      $display("  home channel %0d: %0d queued, %0d credits", channel, out_queue[channel].size(),
               rx_credits[channel]);
    end
    foreach (refused[tag]) $display("  home refused tag %0d", tag);
  endfunction

  function bit idle();
    foreach (txns[tag]) if (!txns[tag].dropped) return 0;
    return ack_pipe.size() == 0 && out_queue[0].size() == 0 && out_queue[1].size() == 0 &&
           out_queue[2].size() == 0;
  endfunction
endclass
