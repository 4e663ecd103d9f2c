class mkc_tb_stream_event;
  longint low;
  longint high;
  int     kind;   // 0 failure, 1 drain, 2 re-enable
endclass

class mkc_tb_failure;
  longint        age;        // the failing write
  longint        low;        // failure cycle F lies in [low, high]
  longint        high;
  bit            definite;
  longint        reenable = 64'h7FFF_FFFF_FFFF_FFFF;  // first re-enable access from F on
  mkc_tb_stream_event state_event;
endclass

// One error log record, as predicted or as read from LOG_HEAD0 to LOG_HEAD2
class mkc_tb_log_record;
  int     kind;
  int     stream;
  bit     tag_valid;
  int     tag;
  longint line_addr;
  longint cycle;
  bit     any_stream;   // a read the model could not tie to one stream
  bit     any_line;     // a tag of an idle tracker, whose line address is not specified
  int     op_uid = -1;  // unsent line op that may have timed out, its tag unknown
  longint passed_by = -1;  // event whose record came first, when this one was taken as lost

  function string describe();
    return $sformatf(
        "type %0d stream %0d tag valid %0d tag %0d line 0x%0h",
        kind,
        stream,
        tag_valid,
        tag,
        line_addr
    );
  endfunction
endclass

class mkc_tb_setting;
  longint cycle;  // APB access cycle, the value holds from the next cycle
  int     value;
endclass

class mkc_tb_flit_note;
  int         tag;
  int         op_uid;
  longint     req_cycle;
  int         row;
  longint     cycle;
  line_data_t data;
endclass

class mkc_tb_request;
  int           tag;
  bit           is_write;
  longint       line_addr;
  mkc_fab_op_e  opcode;
  bit           relaxed;
  int           slice;
  longint       cycle;
  bit           refused;   // waiting for its resend
  bit           delayed;   // the home holds its response back
  longint       arrival;   // when the held response comes, -1 for never
endclass

class mkc_tb_ref_model;
  mkc_tb_config  cfg;
  mkc_tb_memory  memory;

  // FAILURE LIMITS
  // A failure presented in cycle F lets commits of younger writes of its stream out up to
  // cycle F + FAIL_COMMIT_WINDOW and no later.
  localparam int FAIL_COMMIT_WINDOW = 3;
  localparam int FAIL_ACCEPT_WINDOW = 3;  // requests accepted up to F + 3 may still pass
  localparam int FAIL_MARK_WINDOW = 16;  // bursts accepted up to F + 16 may still be marked
  localparam int COMMAND_WINDOW = 3;  // drain and re-enable act within 3 cycles
  localparam longint NEVER = 64'h3FFF_FFFF_FFFF_FFFF;  // leaves room for a window on top

  // AXI expectations
  mkc_tb_burst   b_queue[int][$];
  mkc_tb_burst   r_queue[int][$];
  int            bursts_open;
  longint        write_age_next;
  longint        read_age_next;

  // ordering state
  mkc_tb_line_op stream_writes[MAX_STREAMS][$];
  mkc_tb_line_op pending_writes[longint][$];
  mkc_tb_line_op pending_reads[longint][$];
  mkc_tb_line_op latest_write[longint];           // key {line, stream}
  mkc_tb_failure failures[MAX_STREAMS][$];
  mkc_tb_stream_event stream_events[MAX_STREAMS][$];
  mkc_tb_setting late_mode_writes[MAX_STREAMS][$];
  mkc_tb_setting timeout_writes[MAX_STREAMS][$];

  // fabric state
  mkc_tb_request requests[int];                   // by tag, from first request to leaving
  mkc_tb_line_op tag_op[int];
  int            line_owner[longint];             // tag in flight on the line
  mkc_tb_flit_note line_history[longint][$];      // last read flits of a line, for reports
  longint        line_free_cycle[longint];        // next request allowed from this cycle

  // options
  bit            expect_early_before_completion;

  // unsent timeouts, by op uid
  mkc_tb_line_op unsent_watch[$];                 // ops not yet armed, by due cycle
  mkc_tb_line_op unsent_idle[$];                  // ops of streams whose timeouts are off
  mkc_tb_line_op unsent_required[$];              // by deadline
  longint        unsent_from[int];                // earliest cycle the op can be ready
  longint        unsent_due[int];                 // earliest cycle it can time out unsent
  longint        unsent_deadline[int];            // it must have timed out by then if still unsent
  mkc_tb_line_op unsent_armed[int];
  mkc_tb_log_record unsent_record[int];
  mkc_tb_failure unsent_failure[int];
  bit [1:0]      unsent_prior[int];               // timeout_possible and may_drop before arming

  // error log expectations
  mkc_tb_log_record log_exact[NUM_ERR_TYPES][$];   // types whose every event is known
  mkc_tb_log_record log_possible[$];               // events that may or may not happen
  int            count_exact[NUM_ERR_TYPES];
  int            count_possible[NUM_ERR_TYPES];    // upper bound on top of count_exact
  int            records_skipped;                  // expected records missing from the log
  mkc_tb_log_record log_lost[NUM_ERR_TYPES][$];    // the records behind records_skipped
  int            stream_errors_exact[MAX_STREAMS];
  int            stream_errors_possible[MAX_STREAMS];
  longint        reenables[MAX_STREAMS][$];
  line_poison_t  buffer_errors[int];                // chunks a test broke in the write buffer, by op
  line_poison_t  read_buffer_errors[int];           // double-bit errors a test put in the read buffer, by op

  // statistics
  int            lines_committed;
  int            lines_aborted;
  int            lines_read;
  longint        commit_cycles[$];
  longint        read_line_cycles[$];
  longint        write_fabric_time_sum;
  longint        write_overhead_sum;
  longint        write_lifetime_count;
  longint        read_fabric_time_sum;             // request to the line's last R beat
  longint        read_overhead_sum;                // AR handshake to request
  longint        read_lifetime_count;
  int            b_count;
  int            r_burst_count;
  int            write_lines_open;    // accepted write ops without an acknowledge

  function new(mkc_tb_config config_value, mkc_tb_memory memory_value);
    cfg    = config_value;
    memory = memory_value;
  endfunction

  // Every response is lost on reset; the home memory stays.
  function void reset();
    b_queue.delete();
    r_queue.delete();
    bursts_open = 0;
    for (int stream = 0; stream < MAX_STREAMS; stream++) begin
      stream_writes[stream].delete();
      failures[stream].delete();
      stream_events[stream].delete();
      late_mode_writes[stream].delete();
      timeout_writes[stream].delete();
      reenables[stream].delete();
      stream_errors_exact[stream]    = 0;
      stream_errors_possible[stream] = 0;
    end
    for (int kind = 0; kind < NUM_ERR_TYPES; kind++) begin
      log_exact[kind].delete();
      log_lost[kind].delete();
      count_exact[kind]    = 0;
      count_possible[kind] = 0;
    end
    log_possible.delete();
    records_skipped = 0;
    pending_writes.delete();
    pending_reads.delete();
    write_lines_open = 0;
    latest_write.delete();
    requests.delete();
    tag_op.delete();
    line_owner.delete();
    line_free_cycle.delete();
    line_history.delete();
    unsent_watch.delete();
    unsent_idle.delete();
    unsent_required.delete();
    unsent_from.delete();
    unsent_due.delete();
    unsent_deadline.delete();
    unsent_armed.delete();
    unsent_record.delete();
    unsent_failure.delete();
    unsent_prior.delete();
  endfunction

  // REGISTER SHADOW
  function void note_late_mode(int stream, int value, longint cycle);
    mkc_tb_setting setting = new();
    setting.cycle = cycle;
    setting.value = value;
    late_mode_writes[stream].push_back(setting);
  endfunction

  function void note_timeout(int stream, int value, longint cycle);
    mkc_tb_setting setting = new();
    setting.cycle = cycle;
    setting.value = value;
    timeout_writes[stream].push_back(setting);
    reschedule_unsent(stream);
  endfunction

  function void note_command(int stream, int kind, longint cycle);
    mkc_tb_stream_event event_item = new();
    event_item.low  = cycle + 1;
    event_item.high = cycle + COMMAND_WINDOW;
    event_item.kind = kind;
    add_stream_event(stream, event_item);
    if (cfg.verbose > 0)
      mkc_tb_note($sformatf(
                  "%s of stream %0d written in cycle %0d",
                  (kind == 1) ? "drain" : "re-enable",
                  stream,
                  cycle
                  ));
    if (kind != 2) return;
    reenables[stream].push_back(cycle);
    foreach (failures[stream][position]) begin
      mkc_tb_failure failure = failures[stream][position];
      if (failure.low <= cycle && failure.reenable > cycle) failure.reenable = cycle;
    end
  endfunction

  // Events are kept in order of their first possible cycle, because a timeout window can be
  // known long before a command that comes ahead of it.
  function void add_stream_event(int stream, mkc_tb_stream_event event_item);
    int position = stream_events[stream].size();
    while (position > 0 && stream_events[stream][position-1].low > event_item.low) position--;
    stream_events[stream].insert(position, event_item);
  endfunction

  // The failure can abort or mark this write: it is younger, and it was accepted before the
  // stream was re-enabled or close enough to the failure to be marked.
  function bit failure_covers(mkc_tb_failure failure, mkc_tb_line_op op);
    if (failure.age >= op.age) return 0;
    return op.burst.addr_cycle <= failure.reenable || op.burst.addr_cycle <= failure.high + FAIL_MARK_WINDOW;
  endfunction

  // The write must not commit after the failure's window: it was accepted before the re-enable.
  function bit failure_forbids_commit(mkc_tb_failure failure, mkc_tb_line_op op);
    return failure.definite && failure.age < op.age && op.burst.addr_cycle <= failure.reenable;
  endfunction

  function bit write_may_be_lost(mkc_tb_line_op op);
    if (op.aborted || op.may_drop || op.burst.no_fabric || op.must_abort) return 1;
    if (op.stream >= MAX_STREAMS) return 0;
    foreach (failures[op.stream][position])
    if (failure_covers(failures[op.stream][position], op)) return 1;
    return 0;
  endfunction

  // Re-enable access in (from, to], or -1
  function longint reenable_between(int stream, longint from, longint to);
    foreach (reenables[stream][position]) begin
      if (reenables[stream][position] > from && reenables[stream][position] <= to)
        return reenables[stream][position];
    end
    return -1;
  endfunction

  // The S_CTRL writes from the last one before the AW up to the B.
  function string describe_mode_writes(int stream, longint accepted, longint now);
    string  text = "";
    longint from = -1;
    foreach (late_mode_writes[stream][position]) begin
      if (late_mode_writes[stream][position].cycle < accepted)
        from = late_mode_writes[stream][position].cycle;
    end
    foreach (late_mode_writes[stream][position]) begin
      if (late_mode_writes[stream][position].cycle < from || late_mode_writes[stream][position].cycle > now)
        continue;
      text = {
        text,
        $sformatf(
            "\n    S_CTRL[%0d] <= %0d in cycle %0d",
            stream,
            late_mode_writes[stream][position].value,
            late_mode_writes[stream][position].cycle
        )
      };
    end
    return text;
  endfunction

  function int late_mode_at(int stream, longint cycle);
    int value = 0;
    foreach (late_mode_writes[stream][position]) begin
      if (late_mode_writes[stream][position].cycle < cycle)
        value = late_mode_writes[stream][position].value;
    end
    return value;
  endfunction

  function int timeout_at(int stream, longint cycle);
    int value = int'(TIMEOUT_RESET);
    foreach (timeout_writes[stream][position]) begin
      if (timeout_writes[stream][position].cycle < cycle)
        value = timeout_writes[stream][position].value;
    end
    return value;
  endfunction

  // Possible stream states in a cycle, as a set over {NORMAL, CONTAINED, DRAINING}.
  static function bit [2:0] apply_event(bit [2:0] states, int kind);
    bit [2:0] result = '0;
    for (int state = 0; state < 3; state++) begin
      if (!states[state]) continue;
      case (kind)
        0: result[STREAM_CONTAINED] = 1'b1;
        1: result[(state == STREAM_NORMAL) ? STREAM_DRAINING : state] = 1'b1;
        default: result[STREAM_NORMAL] = 1'b1;
      endcase
    end
    return result;
  endfunction

  // Two events whose windows overlap can take effect in either order, for example a failure at
  // the port in the cycle of a re-enable access.
  function bit [2:0] stream_states_at(int stream, longint cycle);
    bit [2:0]           states = 3'b001;
    bit [2:0]           before_previous = 3'b001;
    mkc_tb_stream_event previous;
    foreach (stream_events[stream][position]) begin
      mkc_tb_stream_event event_item = stream_events[stream][position];
      bit [2:0]           entering = states;
      if (cycle > event_item.high) begin
        states = apply_event(states, event_item.kind);
        if (previous != null && cycle > previous.high && event_item.low <= previous.high) begin
          states |= apply_event(apply_event(before_previous, event_item.kind), previous.kind);
        end
      end else if (cycle >= event_item.low) begin
        states = states | apply_event(states, event_item.kind);
      end
      before_previous = entering;
      previous        = event_item;
    end
    return states;
  endfunction

  function void classify_burst(mkc_tb_burst burst, longint cycle);
    bit [2:0] states;
    if (burst.stream >= cfg.num_streams) begin
      burst.no_fabric = 1;
      expect_record(ERR_STREAM_RANGE, burst.stream, 0, 0, 0, cycle, 1);
      return;
    end
    states = stream_states_at(burst.stream, cycle);
    if (!states[STREAM_NORMAL]) burst.no_fabric = 1;
    else if (states != 3'b001) burst.no_fabric_maybe = 1;
  endfunction

  // AXI ACCEPTANCE
  function void aw_accepted(mkc_tb_burst burst, longint cycle);
    burst.addr_cycle = cycle;
    burst.lines_open_before = write_lines_open;
    burst.late_mode  = (burst.stream < cfg.num_streams) ? late_mode_at(burst.stream, cycle) : 0;
    classify_burst(burst, cycle);
    b_queue[burst.id].push_back(burst);
    bursts_open++;
    foreach (burst.ops[position]) begin
      mkc_tb_line_op op = burst.ops[position];
      op.age = write_age_next++;
      if (burst.no_fabric) continue;
      if (op.poison != '0) expect_count(EVT_DEV_POISON, op.stream, 0);
      if (burst.no_fabric_maybe || failure_pending(op.stream, cycle)) op.may_drop = 1;
      stream_writes[op.stream].push_back(op);
      if (op.wdone_cycle >= 0) watch_unsent(op, cycle);
      write_lines_open++;
      pending_writes[op.line_addr].push_back(op);
      latest_write[{op.line_addr[41:0], 5'(op.stream)}] = op;
    end
    if (cfg.verbose > 1) mkc_tb_note($sformatf("AW %s", burst.describe()));
  endfunction

  function void w_beat(mkc_tb_burst burst, int beat, longint cycle);
    mkc_tb_line_op op = burst.ops[burst.beat_op[beat]];
    burst.w_beats_done++;
    if (beat == op.last_beat) begin
      op.wdone_cycle = cycle;
      if (burst.addr_cycle >= 0 && !burst.no_fabric) watch_unsent(op, cycle);
    end
    if (beat == burst.len) burst.wlast_cycle = cycle;
  endfunction

  function void ar_accepted(mkc_tb_burst burst, longint cycle);
    burst.addr_cycle = cycle;
    classify_burst(burst, cycle);
    r_queue[burst.id].push_back(burst);
    bursts_open++;
    foreach (burst.ops[position]) begin
      mkc_tb_line_op op = burst.ops[position];
      longint key = {op.line_addr[41:0], 5'(op.stream)};
      op.age = read_age_next++;
      op.row_status[0] = 0;
      op.row_status[1] = 0;
      if (burst.no_fabric) continue;
      if (burst.no_fabric_maybe || failure_pending(op.stream, cycle)) begin
        op.may_drop  = 1;
        op.may_error = 1;
      end
      if (!op.relaxed) begin
        if (latest_write.exists(key)) op.required_write = latest_write[key];
        foreach (stream_writes[op.stream][index]) begin
          mkc_tb_line_op write_op = stream_writes[op.stream][index];
          if (write_op.ack_cycle < 0 && write_op.cmp_status != FAB_OK) begin
            op.fence.push_back(write_op);
            if (write_op.must_abort) op.must_error = 1;
          end
        end
      end
      pending_reads[op.line_addr].push_back(op);
      watch_unsent(op, cycle);
    end
    if (cfg.verbose > 1) mkc_tb_note($sformatf("AR %s", burst.describe()));
  endfunction

  // AXI RESPONSES
  function void b_response(int id, int resp, longint cycle);
    mkc_tb_burst burst;
    bit          all_acked = 1;
    bit          all_committed = 1;
    bit          okay_allowed;
    bit          slverr_allowed;
    longint      last_ack = -1;
    if (!b_queue.exists(id) || b_queue[id].size() == 0) begin
      mkc_tb_error($sformatf("B for ID 0x%0h with no write burst outstanding", id));
      return;
    end
    burst = b_queue[id].pop_front();
    if (b_queue[id].size() == 0) b_queue.delete(id);
    burst.responded  = 1;
    burst.resp_cycle = cycle;
    bursts_open--;
    b_count++;
    if (burst.wlast_cycle < 0 || burst.wlast_cycle >= cycle) begin
      mkc_tb_error($sformatf(
                   "B of %s before the cycle after its WLAST (WLAST cycle %0d)",
                   burst.describe(),
                   burst.wlast_cycle
                   ));
    end

    foreach (burst.ops[position]) begin
      mkc_tb_line_op op = burst.ops[position];
      if (op.ack_cycle >= 0) begin
        if (op.ack_cycle > last_ack) last_ack = op.ack_cycle;
        if (!op.committed) all_committed = 0;
      end else begin
        all_acked     = 0;
        all_committed = 0;
      end
    end

    if (burst.no_fabric) begin
      okay_allowed   = 0;
      slverr_allowed = 1;
    end else if (burst.late_mode) begin
      bit early = 0;
      foreach (burst.ops[position]) begin
        mkc_tb_line_op op = burst.ops[position];
        if (op.ack_cycle < 0) begin
          if (op.req_cycle >= 0 || !op.may_drop) begin
            mkc_tb_error($sformatf(
                         "late-mode B of %s (AW cycle %0d) before the acknowledge of %s%s",
                         burst.describe(),
                         burst.addr_cycle,
                         op.describe(),
                         describe_mode_writes(
                             burst.stream, burst.addr_cycle, cycle
                         )
                         ));
            early = 1;
          end else begin
            op.must_not_send = 1;
          end
        end
      end
      okay_allowed   = all_committed || early;
      slverr_allowed = !all_committed || burst.no_fabric_maybe;
    end else begin
      okay_allowed   = 1;
      slverr_allowed = burst.no_fabric_maybe || stream_failed_since(burst);
      // Early B must beat the home whenever all of the burst's lines could hold a tracker at once
      // and its WLAST came well ahead of the first completion.
      if (expect_early_before_completion &&
          burst.lines_open_before + burst.ops.size() <= cfg.num_wr_trackers) begin
        longint first_completion = -1;
        foreach (burst.ops[position]) begin
          longint completion = burst.ops[position].cmp_cycle;
          if (completion >= 0 && (first_completion < 0 || completion < first_completion))
            first_completion = completion;
        end
        if (first_completion >= 0 && first_completion < cycle && burst.wlast_cycle + 20 < first_completion) begin
          mkc_tb_error($sformatf(
                       "early-mode B of %s in cycle %0d, after the completion of one of its lines in cycle %0d (WLAST %0d)",
                       burst.describe(),
                       cycle,
                       first_completion,
                       burst.wlast_cycle
                       ));
        end
      end
    end
    if (burst.no_fabric_maybe) okay_allowed = 1;
    if (!burst.no_fabric && !burst.late_mode && resp == AXI_RESP_OKAY)
      note_ready_by(burst.ops[burst.ops.size()-1], cycle);

    if (resp == AXI_RESP_OKAY && !okay_allowed) begin
      mkc_tb_error($sformatf("B OKAY for %s, expected SLVERR", burst.describe()));
    end else if (resp == AXI_RESP_SLVERR && !slverr_allowed) begin
      mkc_tb_error($sformatf("B SLVERR for %s, expected OKAY", burst.describe()));
    end else if (resp != AXI_RESP_OKAY && resp != AXI_RESP_SLVERR) begin
      mkc_tb_error($sformatf("B response %0d for %s", resp, burst.describe()));
    end
    if (cfg.verbose > 1) mkc_tb_note($sformatf("B %s resp %0d", burst.describe(), resp));
  endfunction

  // A failure known ahead of its window (a held-back response) can still catch this op.
  function bit failure_pending(int stream, longint cycle);
    if (stream >= MAX_STREAMS) return 0;
    foreach (failures[stream][position]) begin
      if (failures[stream][position].high + FAIL_ACCEPT_WINDOW >= cycle) return 1;
    end
    return 0;
  endfunction

  function bit stream_failed_since(mkc_tb_burst burst);
    if (burst.stream >= cfg.num_streams) return 0;
    foreach (failures[burst.stream][position]) begin
      if (failures[burst.stream][position].high + FAIL_MARK_WINDOW >= burst.addr_cycle) return 1;
    end
    return 0;
  endfunction

  function void r_beat(int id, beat_data_t data, int resp, bit last, beat_poison_t user,
                       longint cycle);
    mkc_tb_burst   burst;
    mkc_tb_line_op op;
    int            beat;
    int            row;
    beat_data_t    row_mask_bits;
    beat_poison_t  all_ones;
    if (!r_queue.exists(id) || r_queue[id].size() == 0) begin
      mkc_tb_error($sformatf("R beat for ID 0x%0h with no read burst outstanding", id));
      return;
    end
    burst = r_queue[id][0];
    beat  = burst.r_beats_done++;
    op    = burst.ops[burst.beat_op[beat]];
    row   = burst.beat_row[beat];
    row_mask_bits = (cfg.row_bytes == LINE_BYTES) ? '1 : beat_data_t'({256{1'b1}});
    all_ones      = beat_poison_t'((1 << (cfg.row_bytes / 8)) - 1);
    data = data & row_mask_bits;
    user = user & all_ones;

    if (burst.addr_cycle >= cycle) begin
      mkc_tb_error($sformatf("R beat of %s before the cycle after its AR", burst.describe()));
    end
    if (last != (beat == burst.len)) begin
      mkc_tb_error($sformatf("RLAST %0d on beat %0d of %s", last, beat, burst.describe()));
    end

    if (resp == AXI_RESP_SLVERR) begin
      op.rerror = 1;
      check_error_beat(burst, op, row, data, user, all_ones);
    end else if (resp == AXI_RESP_OKAY) begin
      if (burst.no_fabric) begin
        mkc_tb_error($sformatf("R OKAY for %s, answered without the fabric", burst.describe()));
      end
      if (op.must_error) begin
        mkc_tb_error($sformatf("R OKAY for %s, its fence holds a failed write", op.describe()));
      end
      if (user != '0) begin
        mkc_tb_error($sformatf("RUSER 0x%0h on an OKAY beat of %s", user, op.describe()));
      end
      if (read_buffer_row_errors(op, row) != '0) begin
        mkc_tb_error($sformatf(
                     "R OKAY for %s, row %0d has a read buffer double-bit error", op.describe(), row
                     ));
      end
      if (op.row_status[row] != FAB_OK || row_poison(op, row) != '0) begin
        if (op.match_unique) begin
          mkc_tb_error(
              $sformatf(
              "R OKAY for %s, the home sent row %0d with an error or poison", op.describe(), row));
        end
      end
      op.rdata[row*cfg.row_bytes*8+:256] = data[255:0];
      if (cfg.row_bytes == LINE_BYTES) op.rdata = data;
      op.rmask |= mkc_tb_row_mask(row, cfg.row_bytes);
    end else begin
      mkc_tb_error($sformatf("R response %0d for %s", resp, burst.describe()));
    end

    if (beat == op.last_beat) finish_read_op(op, cycle);
    if (beat == burst.len) begin
      void'(r_queue[id].pop_front());
      if (r_queue[id].size() == 0) r_queue.delete(id);
      burst.responded  = 1;
      burst.resp_cycle = cycle;
      bursts_open--;
      r_burst_count++;
      if (cfg.verbose > 1) mkc_tb_note($sformatf("R done %s", burst.describe()));
    end
  endfunction

  function void check_error_beat(mkc_tb_burst burst, mkc_tb_line_op op, int row, beat_data_t data,
                                 beat_poison_t user, beat_poison_t all_ones);
    int           chunks = cfg.row_bytes / 8;
    beat_poison_t poison = row_poison(op, row);
    bit           containment = burst.no_fabric || op.must_error || op.may_error ||
                                op.timeout_possible;
    bit           flit_error  = op.rows_from_home[row] &&
                                (op.row_status[row] != FAB_OK || poison != '0);
    if (burst.no_fabric || op.must_error) begin
      if (data != '0 || user != all_ones) begin
        mkc_tb_error($sformatf(
                     "SLVERR beat of %s without the fabric has RDATA 0x%0h RUSER 0x%0h",
                     op.describe(),
                     data,
                     user
                     ));
      end
      return;
    end
    if (op.rows_from_home[row] && read_buffer_row_errors(op, row) != '0) begin
      check_read_buffer_beat(op, row, data, user, all_ones);
      return;
    end
    if (flit_error) begin
      if (op.row_status[row] != FAB_OK && user != all_ones) begin
        mkc_tb_error($sformatf(
                     "RUSER 0x%0h for a row of %s that arrived with status %0d",
                     user,
                     op.describe(),
                     op.row_status[row]
                     ));
      end else if (op.row_status[row] == FAB_OK && user != poison) begin
        mkc_tb_error($sformatf(
                     "RUSER 0x%0h for a row of %s that arrived with poison 0x%0h",
                     user,
                     op.describe(),
                     poison
                     ));
      end
      return;
    end
    if (containment && data == '0 && user == all_ones) return;
    if (!op.match_unique && line_had_error(op)) return;
    mkc_tb_error($sformatf("R SLVERR for %s (RUSER 0x%0h), no error expected", op.describe(), user
                 ));
  endfunction

  function beat_poison_t read_buffer_row_errors(mkc_tb_line_op op, int row);
    int chunks = cfg.row_bytes / 8;
    if (!read_buffer_errors.exists(op.uid)) return '0;
    return beat_poison_t'((read_buffer_errors[op.uid] >> (row * chunks)) & ((1 << chunks) - 1));
  endfunction

  // The bad chunks join the row's poison in RUSER, and the other chunks carry the received data.
  function void check_read_buffer_beat(mkc_tb_line_op op, int row, beat_data_t data,
                                       beat_poison_t user, beat_poison_t all_ones);
    beat_poison_t broken   = read_buffer_row_errors(op, row);
    beat_poison_t expected = (op.row_status[row] != FAB_OK) ? all_ones : row_poison(op, row) | broken;
    beat_data_t   sent     = beat_data_t'(op.row_data >> (row * cfg.row_bytes * 8));
    if (user != expected) begin
      mkc_tb_error($sformatf(
                   "RUSER 0x%0h for row %0d of %s with read buffer errors in chunks 0x%0h, expected 0x%0h",
                   user,
                   row,
                   op.describe(),
                   broken,
                   expected
                   ));
    end
    for (int chunk = 0; chunk < cfg.row_bytes / 8; chunk++) begin
      if (broken[chunk] || data[chunk*64+:64] === sent[chunk*64+:64]) continue;
      mkc_tb_error($sformatf(
                   "RDATA chunk %0d of row %0d of %s is 0x%016h, the home sent 0x%016h",
                   chunk,
                   row,
                   op.describe(),
                   data[chunk*64+:64],
                   sent[chunk*64+:64]
                   ));
    end
  endfunction

  function beat_poison_t row_poison(mkc_tb_line_op op, int row);
    int chunks = cfg.row_bytes / 8;
    return beat_poison_t'((op.row_poison >> (row * chunks)) & ((1 << chunks) - 1));
  endfunction

  function bit line_had_error(mkc_tb_line_op op);
    return cfg.rd_error_permille > 0 || cfg.rd_poison_permille > 0;
  endfunction

  // A read op returned every beat: its OKAY rows must be one state of the line seen in its window.
  function void finish_read_op(mkc_tb_line_op op, longint cycle);
    mkc_tb_version found;
    int            minimum = 0;
    op.rlast_cycle = cycle;
    lines_read++;
    if (op.req_cycle >= 0) begin
      read_fabric_time_sum += cycle - op.req_cycle;
      read_overhead_sum += op.req_cycle - op.burst.addr_cycle;
      read_lifetime_count++;
      read_line_cycles.push_back(cycle);
    end
    if (op.rerror || op.rmask == '0) return;
    if (op.required_write != null && !op.relaxed) begin
      mkc_tb_line_op write_op = op.required_write;
      if (write_op.committed) begin
        minimum = write_op.version;
      end else if (!write_op.aborted && !write_op.may_drop && !write_op.must_abort &&
                   write_op.cmp_status == FAB_OK) begin
        mkc_tb_error($sformatf(
                     "strict %s returned before %s of its stream committed",
                     op.describe(),
                     write_op.describe()
                     ));
      end
    end
    if (op.match_unique && op.rows_from_home != '0) begin
      line_mask_t home_mask = '0;
      for (int row = 0; row < cfg.rows_per_line; row++) begin
        if (op.rows_from_home[row]) home_mask |= mkc_tb_row_mask(row, cfg.row_bytes);
      end
      if (!mkc_tb_masked_equal(op.rdata, op.row_data, op.rmask & home_mask)) begin
        mkc_tb_error($sformatf(
                     "RDATA of %s differs from the data the home sent (tag %0d, rows %b, %s)\n  seen %h\n  sent %h",
                     op.describe(),
                     op.tag,
                     op.rmask[0] + 2 * op.rmask[LINE_BYTES-1],
                     op.burst.describe(),
                     op.rdata,
                     op.row_data
                     ));
        foreach (line_history[op.line_addr][position]) begin
          mkc_tb_flit_note note = line_history[op.line_addr][position];
          $display("    tag %0d (op %0d) requested %0d, row %0d at the port in cycle %0d: %h",
                   note.tag, note.op_uid, note.req_cycle, note.row, note.cycle, note.data);
        end
        return;
      end
    end
    if (!memory.find_version(
            op.line_addr, op.rdata, op.rmask, op.burst.addr_cycle, cycle, minimum, found
        )) begin
      mkc_tb_error($sformatf(
                   "RDATA of %s is no state of the line between cycles %0d and %0d%s\n  seen %h\n  now  %h",
                   op.describe(),
                   op.burst.addr_cycle,
                   cycle,
                   minimum > 0 ? $sformatf(
                       " at or after version %0d", minimum
                   ) : "",
                   op.rdata,
                   memory.get(
                       op.line_addr
                   ).data
                   ));
    end
  endfunction

  // FABRIC REQUESTS
  function void fabric_request(bit write_lane, mkc_fab_req_t req, longint cycle);
    int            tag  = int'(req.tag);
    longint        line = longint'(req.line_addr);
    mkc_tb_request request;
    int            expected_slice = mkc_tb_slice(line, cfg.num_slices);

    if (int'(req.slice) != expected_slice) begin
      mkc_tb_error($sformatf(
                   "request tag %0d line 0x%0h went to slice %0d, the hash gives %0d",
                   tag,
                   line,
                   req.slice,
                   expected_slice
                   ));
    end
    if (write_lane) begin
      if (tag >= cfg.num_wr_trackers)
        mkc_tb_error($sformatf("write request with read tag %0d", tag));
      if (!(req.opcode inside {FAB_WR_FULL, FAB_WR_PARTIAL, FAB_WR_NOSNOOP})) begin
        mkc_tb_error($sformatf("write lane opcode %0d", req.opcode));
      end
    end else begin
      if (tag < cfg.num_wr_trackers || tag >= cfg.num_wr_trackers + cfg.num_rd_trackers) begin
        mkc_tb_error($sformatf("read request with tag %0d outside the read tags", tag));
      end
      if (!(req.opcode inside {FAB_RD_SNAPSHOT, FAB_RD_NOSNOOP})) begin
        mkc_tb_error($sformatf("read lane opcode %0d", req.opcode));
      end
    end

    if (req.reserved) begin
      if (!requests.exists(tag) || !requests[tag].refused) begin
        mkc_tb_error($sformatf("resend of tag %0d that has no retry outstanding", tag));
        return;
      end
      request = requests[tag];
      if (request.line_addr != line || request.opcode != req.opcode || request.slice != int'(req.slice) ||
          request.relaxed != req.relaxed) begin
        mkc_tb_error($sformatf("resend of tag %0d is no copy of its request", tag));
      end
      request.refused = 0;
      return;
    end

    if (requests.exists(tag)) begin
      mkc_tb_error(
          $sformatf(
          "new request on tag %0d, which still belongs to line 0x%0h", tag, requests[tag].line_addr
          ));
    end
    request           = new();
    request.tag       = tag;
    request.is_write  = write_lane;
    request.line_addr = line;
    request.opcode    = req.opcode;
    request.relaxed   = req.relaxed;
    request.slice     = int'(req.slice);
    request.cycle     = cycle;
    requests[tag]     = request;

    // line hazard
    if (line_owner.exists(line)) begin
      mkc_tb_error($sformatf(
                   "request tag %0d on line 0x%0h while tag %0d is in flight there",
                   tag,
                   line,
                   line_owner[line]
                   ));
    end else if (line_free_cycle.exists(line) && cycle < line_free_cycle[line]) begin
      mkc_tb_error($sformatf(
                   "request tag %0d on line 0x%0h in cycle %0d, allowed from %0d",
                   tag,
                   line,
                   cycle,
                   line_free_cycle[line]
                   ));
    end
    line_owner[line] = tag;

    if (!write_lane) match_read(request, cycle);
    if (cfg.verbose > 2)
      mkc_tb_note($sformatf("request tag %0d line 0x%0h opcode %0d", tag, line, req.opcode));
  endfunction

  function bit fence_clear(mkc_tb_line_op op, longint cycle);
    foreach (op.fence[index]) begin
      mkc_tb_line_op write_op = op.fence[index];
      if (write_op.cmp_status == FAB_OK && write_op.cmp_cycle < cycle) continue;
      if (write_op.ack_cycle >= 0 && write_op.ack_cycle <= cycle) continue;
      if (write_op.may_drop && write_op.req_cycle < 0) continue;
      return 0;
    end
    return 1;
  endfunction

  function void match_read(mkc_tb_request request, longint cycle);
    int            chosen = -1;
    int            count  = 0;
    mkc_tb_line_op op;
    if (pending_reads.exists(request.line_addr)) begin
      foreach (pending_reads[request.line_addr][position]) begin
        mkc_tb_line_op candidate = pending_reads[request.line_addr][position];
        bit nosnoop = (request.opcode == FAB_RD_NOSNOOP);
        if (candidate.nosnoop != nosnoop || candidate.relaxed != request.relaxed) continue;
        if (candidate.burst.addr_cycle >= cycle) continue;
        count++;
        if (!candidate.relaxed && !fence_clear(candidate, cycle)) continue;
        if (candidate.required_write != null && candidate.required_write.ack_cycle < 0 &&
            !candidate.required_write.may_drop && !candidate.relaxed)
          continue;
        if (chosen < 0) chosen = position;
      end
    end
    if (chosen < 0) begin
      mkc_tb_error($sformatf(
                   "read request tag %0d line 0x%0h (opcode %0d, relaxed %0d) matches no accepted read whose fence is clear%s",
                   request.tag,
                   request.line_addr,
                   request.opcode,
                   request.relaxed,
                   explain_reads(
                       request.line_addr, cycle
                   )
                   ));
      return;
    end
    op = pending_reads[request.line_addr][chosen];
    if (count > 1) begin
      foreach (pending_reads[request.line_addr][position]) begin
        mkc_tb_line_op candidate = pending_reads[request.line_addr][position];
        candidate.match_shared = 1;
        if (unsent_record.exists(candidate.uid)) widen_stream(unsent_record[candidate.uid]);
      end
    end
    pending_reads[request.line_addr].delete(chosen);
    if (pending_reads[request.line_addr].size() == 0) pending_reads.delete(request.line_addr);
    op.tag          = request.tag;
    op.slice        = request.slice;
    op.req_cycle    = cycle;
    op.match_unique = (count == 1) && !op.match_shared;
    tag_op[request.tag] = op;
    unsent_cleared(op, cycle);
  endfunction

  function string explain_reads(longint line, longint cycle);
    string text = "";
    if (!pending_reads.exists(line)) return "\n  no read of the line is waiting";
    foreach (pending_reads[line][position]) begin
      mkc_tb_line_op candidate = pending_reads[line][position];
      text = {
        text,
        $sformatf("\n  waiting %s, AR cycle %0d", candidate.describe(), candidate.burst.addr_cycle)
      };
      foreach (candidate.fence[index]) begin
        mkc_tb_line_op write_op = candidate.fence[index];
        if (write_op.cmp_status == FAB_OK && write_op.cmp_cycle < cycle) continue;
        if (write_op.ack_cycle >= 0 && write_op.ack_cycle <= cycle) continue;
        text = {
          text,
          $sformatf(
              "\n    fence holds %s: AW %0d, last W %0d, request %0d, completion %0d status %0d",
              write_op.describe(),
              write_op.burst.addr_cycle,
              write_op.wdone_cycle,
              write_op.req_cycle,
              write_op.cmp_cycle,
              write_op.cmp_status
          )
        };
      end
      if (candidate.required_write != null) begin
        text = {
          text,
          $sformatf(
              "\n    newest same-stream write of the line %s: acknowledge %0d",
              candidate.required_write.describe(),
              candidate.required_write.ack_cycle
          )
        };
      end
    end
    return text;
  endfunction

  function void fabric_retry(int tag, longint cycle);
    if (requests.exists(tag)) requests[tag].refused = 1;
  endfunction

  // The whole line has arrived at the home: find the write op it belongs to.
  function void fabric_write_data(int tag, line_data_t data, line_mask_t mask, line_poison_t poison,
                                  longint cycle);
    mkc_tb_request request;
    mkc_tb_line_op op;
    int            chosen = -1;
    if (!requests.exists(tag)) begin
      mkc_tb_error($sformatf("write data for tag %0d with no request", tag));
      return;
    end
    request = requests[tag];
    if (pending_writes.exists(request.line_addr)) begin
      foreach (pending_writes[request.line_addr][position]) begin
        mkc_tb_line_op candidate = pending_writes[request.line_addr][position];
        line_poison_t broken = buffer_errors.exists(candidate.uid) ? buffer_errors[candidate.uid] : '0;
        if (candidate.mask == mask && mkc_tb_masked_equal(
                candidate.data, data, mask & ~chunk_bytes(broken)
            ) && (candidate.poison | broken) == poison) begin
          chosen = position;
          break;
        end
        if (!candidate.may_drop) break;
      end
    end
    if (chosen < 0) begin
      if (pending_writes.exists(request.line_addr)) begin
        op = pending_writes[request.line_addr][0];
        mkc_tb_error($sformatf(
                     "write tag %0d on line 0x%0h carries other data than the next write of the line, %s\n  mask %h seen %h\n  data seen %h\n  expected  %h\n  poison seen %h expected %h",
                     tag,
                     request.line_addr,
                     op.describe(),
                     mask,
                     op.mask,
                     data,
                     op.data,
                     poison,
                     op.poison
                     ));
      end else begin
        mkc_tb_error($sformatf(
                     "write tag %0d on line 0x%0h matches no accepted write", tag, request.line_addr
                     ));
      end
      return;
    end
    op = pending_writes[request.line_addr][chosen];
    for (int position = 0; position < chosen; position++) begin
      pending_writes[request.line_addr][position].must_not_send = 1;
    end
    pending_writes[request.line_addr].delete(chosen);
    if (pending_writes[request.line_addr].size() == 0) pending_writes.delete(request.line_addr);

    op.tag        = tag;
    op.slice      = request.slice;
    op.req_cycle  = request.cycle;
    op.data_cycle = cycle;
    tag_op[tag]   = op;
    unsent_cleared(op, request.cycle);
    if (op.poison != '0) begin
      count_possible[EVT_DEV_POISON]--;
      count_exact[EVT_DEV_POISON]++;
    end
    if (buffer_errors.exists(op.uid)) begin
      expect_record(ERR_WBUF_DED, op.stream, 1, tag, op.line_addr, cycle, 1);
      void'(add_failure(op, cycle, cycle, 1));
    end
    if (request.delayed) apply_timeout(op, request);
    if (op.must_not_send) begin
      mkc_tb_error(
          $sformatf(
          "%s reached the fabric after a younger write of its stream committed", op.describe()));
    end
    if (op.wdone_cycle < 0 || op.wdone_cycle >= request.cycle) begin
      mkc_tb_error($sformatf(
                   "%s requested in cycle %0d before its last W beat was in (cycle %0d)",
                   op.describe(),
                   request.cycle,
                   op.wdone_cycle
                   ));
    end
    if (op.nosnoop && request.opcode != FAB_WR_NOSNOOP ||
        !op.nosnoop && op.mask == '1 && request.opcode != FAB_WR_FULL ||
        !op.nosnoop && op.mask != '1 && request.opcode != FAB_WR_PARTIAL) begin
      mkc_tb_error($sformatf("%s sent with opcode %0d", op.describe(), request.opcode));
    end
    if (op.relaxed != request.relaxed) begin
      mkc_tb_error($sformatf("%s sent with relaxed %0d", op.describe(), request.relaxed));
    end
  endfunction

  function void fabric_completion(int tag, int status, longint cycle);
    mkc_tb_line_op op;
    if (!tag_op.exists(tag)) return;
    op            = tag_op[tag];
    op.cmp_cycle  = cycle;
    op.cmp_status = status;
    if (status != FAB_OK) begin
      expect_record((status == FAB_DATA_ERR) ? ERR_WR_CMP_DATA : ERR_WR_CMP_NONDATA, op.stream, 1,
                    tag, op.line_addr, cycle, 1);
      void'(add_failure(op, cycle, cycle, 1));
    end
  endfunction

  // A write of the stream fails in a cycle of [low, high].
  function mkc_tb_failure add_failure(mkc_tb_line_op failed, longint low, longint high,
                                      bit definite);
    mkc_tb_failure      failure = new();
    mkc_tb_stream_event event_item = new();
    int                 stream = failed.stream;
    failure.age      = failed.age;
    failure.low      = low;
    failure.high     = high;
    failure.definite = definite;
    failures[stream].push_back(failure);
    failed.must_abort = definite;
    // A failure that may not happen leaves the stream state open from then on.
    event_item.low  = low;
    event_item.high = definite ? high + FAIL_ACCEPT_WINDOW : 64'h7FFF_FFFF_FFFF_FFFF;
    event_item.kind = 0;
    failure.state_event = event_item;
    add_stream_event(stream, event_item);
    foreach (stream_writes[stream][position]) begin
      mkc_tb_line_op op = stream_writes[stream][position];
      if (op.age > failed.age && op.req_cycle < 0) op.may_drop = 1;
    end
    foreach (pending_reads[line]) begin
      foreach (pending_reads[line][position]) begin
        mkc_tb_line_op op = pending_reads[line][position];
        if (op.stream != stream) continue;
        op.may_error = 1;
        op.may_drop  = 1;
        foreach (op.fence[index]) if (op.fence[index] == failed && definite) op.must_error = 1;
      end
    end
    if (cfg.verbose > 0)
      mkc_tb_note($sformatf("failure of %s in [%0d, %0d]", failed.describe(), low, high));
    return failure;
  endfunction

  function void fabric_ack(int tag, bit commit, longint cycle);
    mkc_tb_line_op op;
    if (!tag_op.exists(tag)) begin
      mkc_tb_error($sformatf("acknowledge for tag %0d, which has no write in flight", tag));
      return;
    end
    op = tag_op[tag];
    if (op.cmp_cycle < 0 || op.cmp_cycle >= cycle) begin
      mkc_tb_error($sformatf(
                   "acknowledge of %s before the cycle after its completion", op.describe()));
    end
    if (commit) begin
      if (op.cmp_status != FAB_OK) begin
        mkc_tb_error($sformatf(
                     "commit of %s after completion status %0d", op.describe(), op.cmp_status));
      end
      if (op.must_abort) mkc_tb_error($sformatf("commit of failed %s", op.describe()));
      if (op.passed_by != null) begin
        mkc_tb_error($sformatf(
                     "commit of %s, which the strict commit of younger %s passed as failed",
                     op.describe(),
                     op.passed_by.describe()
                     ));
      end
      foreach (failures[op.stream][position]) begin
        mkc_tb_failure failure = failures[op.stream][position];
        if (failure_forbids_commit(failure, op) && cycle > failure.high + FAIL_COMMIT_WINDOW) begin
          mkc_tb_error($sformatf(
                       "commit of %s in cycle %0d after an older write of its stream failed in cycle %0d (AW cycle %0d)",
                       op.describe(),
                       cycle,
                       failure.high,
                       op.burst.addr_cycle
                       ));
        end
      end
      if (!op.relaxed) check_strict_commit(op, cycle);
      op.committed = 1;
      lines_committed++;
      commit_cycles.push_back(cycle);
      if (op.wdone_cycle >= 0) begin
        write_fabric_time_sum += cycle - op.req_cycle;
        write_overhead_sum += op.req_cycle - op.wdone_cycle;
        write_lifetime_count++;
      end
    end else begin
      bit expected = op.cmp_status != FAB_OK || op.must_abort || op.timeout_possible;
      foreach (failures[op.stream][position]) begin
        if (failure_covers(failures[op.stream][position], op)) expected = 1;
      end
      if (!expected) mkc_tb_error($sformatf("abort of %s, which did not fail", op.describe()));
      op.aborted = 1;
      lines_aborted++;
    end
    op.ack_cycle = cycle;
    write_lines_open--;
    release_line(op.line_addr, tag, cycle);
    tag_op.delete(tag);
    requests.delete(tag);
    while (stream_writes[op.stream].size() > 0 &&
           (stream_writes[op.stream][0].ack_cycle >= 0 || stream_writes[op.stream][0].must_not_send)) begin
      void'(stream_writes[op.stream].pop_front());
    end
  endfunction

  // A failure does not reach writes accepted once a later re-enable has taken effect.
  function bit reenabled_after(int stream, mkc_tb_failure failure, longint accepted);
    foreach (stream_events[stream][position]) begin
      mkc_tb_stream_event event_item = stream_events[stream][position];
      if (event_item.kind == 2 && event_item.low > failure.high && event_item.high < accepted)
        return 1;
    end
    return 0;
  endfunction

  function void check_strict_commit(mkc_tb_line_op op, longint cycle);
    foreach (stream_writes[op.stream][position]) begin
      mkc_tb_line_op older = stream_writes[op.stream][position];
      if (older.age >= op.age) break;
      if (older.ack_cycle >= 0 && older.ack_cycle < cycle) continue;
      if (older.req_cycle < 0 && older.may_drop) begin
        older.must_not_send = 1;
      end else if (failed_before(older, op.burst.addr_cycle)) begin
        if (older.passed_by == null) older.passed_by = op;
      end else begin
        mkc_tb_error($sformatf(
                     "strict commit of %s while older %s is not acknowledged",
                     op.describe(),
                     older.describe()
                     ));
      end
    end
  endfunction

  // The write may have failed, or been aborted, before the given cycle. Strict writes accepted
  // from then on do not wait for it, so one that commits after all was passed illegally.
  function bit failed_before(mkc_tb_line_op op, longint accepted);
    foreach (failures[op.stream][position]) begin
      mkc_tb_failure failure = failures[op.stream][position];
      if (failure.low >= accepted) continue;
      if (failure.age == op.age || failure_covers(failure, op)) return 1;
    end
    return 0;
  endfunction

  function void release_line(longint line, int tag, longint free_from);
    if (line_owner.exists(line) && line_owner[line] == tag) line_owner.delete(line);
    line_free_cycle[line] = free_from;
  endfunction

  function void home_commit(int tag, mkc_tb_version version);
    mkc_tb_line_op op = version.writer;
    if (op != null) op.version = version.index;
  endfunction

  // A read flit is at the port: remember what the home sent.
  function void fabric_read_flit(int tag, int row, int status, line_poison_t poison,
                                 line_data_t data, bit last, longint cycle);
    mkc_tb_line_op op;
    int            chunks = cfg.row_bytes / 8;
    if (!tag_op.exists(tag)) begin
      if (last && requests.exists(tag)) begin
        release_line(requests[tag].line_addr, tag, cycle + 1);
        requests.delete(tag);
      end
      return;
    end
    op = tag_op[tag];
    begin
      mkc_tb_flit_note note = new();
      note.tag       = tag;
      note.op_uid    = op.uid;
      note.req_cycle = op.req_cycle;
      note.row       = row;
      note.cycle     = cycle;
      note.data      = data;
      line_history[op.line_addr].push_back(note);
      if (line_history[op.line_addr].size() > 8) void'(line_history[op.line_addr].pop_front());
    end
    op.rows_from_home[row] = 1'b1;
    op.row_status[row]     = status;
    for (int chunk = 0; chunk < chunks; chunk++) op.row_poison[row*chunks+chunk] = poison[chunk];
    op.row_data[row*cfg.row_bytes*8+:256] = data[255:0];
    if (cfg.row_bytes == LINE_BYTES) op.row_data = data;
    if (last) begin
      note_read_errors(op, tag, cycle);
      release_line(op.line_addr, tag, cycle + 1);
      tag_op.delete(tag);
      requests.delete(tag);
    end
  endfunction

  // One record per read line with a bad flit, taken when the last flit is in. The late flits of
  // a timed-out read are not logged.
  function void note_read_errors(mkc_tb_line_op op, int tag, longint cycle);
    bit status_error = 0;
    for (int row = 0; row < cfg.rows_per_line; row++) begin
      if (op.rows_from_home[row] && op.row_status[row] != FAB_OK) status_error = 1;
    end
    if (status_error) begin
      expect_record(ERR_RD_DATA, op.stream, 1, tag, op.line_addr, cycle, !op.timeout_possible,
                    !op.match_unique);
    end else if (op.row_poison != '0) begin
      expect_record(ERR_RD_POISON, op.stream, 1, tag, op.line_addr, cycle, !op.timeout_possible,
                    !op.match_unique);
    end
  endfunction

  // Bytes of the chunks set in a poison vector; a chunk with a double-bit error carries no
  // defined data.
  static function line_mask_t chunk_bytes(line_poison_t chunks);
    line_mask_t mask = '0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) if (chunks[chunk]) mask[chunk*8+:8] = 8'hFF;
    return mask;
  endfunction

  // ERROR LOG
  // A read request names no stream, so when two reads of one line wait the model may have
  // given the request to the wrong one. Its record may then carry either stream.
  function void expect_record(int kind, int stream, bit tag_valid, int tag, longint line,
                              longint cycle, bit definite, bit any_stream = 0, bit any_line = 0);
    mkc_tb_log_record record = new();
    bit               counted = kind <= int'(ERR_STREAM_RANGE) && stream < cfg.num_streams;
    record.kind       = kind;
    record.stream     = stream;
    record.tag_valid  = tag_valid;
    record.tag        = tag;
    record.line_addr  = line;
    record.cycle      = cycle;
    record.any_stream = any_stream;
    record.any_line   = any_line;
    if (any_stream) begin
      for (int other = 0; other < cfg.num_streams && other < MAX_STREAMS; other++)
      stream_errors_possible[other]++;
      counted = 0;
    end
    if (definite) begin
      log_exact[kind].push_back(record);
      count_exact[kind]++;
      if (counted) stream_errors_exact[stream]++;
    end else begin
      log_possible.push_back(record);
      count_possible[kind]++;
      if (counted) stream_errors_possible[stream]++;
    end
  endfunction

  function int records_missing();
    int count = records_skipped;
    for (int kind = 0; kind < NUM_ERR_TYPES; kind++) count += log_exact[kind].size();
    return count;
  endfunction

  // Once the log has been read out, the records of the type still expected were lost, so a
  // later record cannot be taken for one of them.
  function int close_records(int kind);
    int count = log_exact[kind].size();
    foreach (log_exact[kind][position]) log_lost[kind].push_back(log_exact[kind][position]);
    log_exact[kind].delete();
    records_skipped += count;
    return count;
  endfunction

  // An event counted but not checked record by record, such as device poison.
  function void expect_count(int kind, int stream, bit definite);
    bit counted = kind <= int'(ERR_STREAM_RANGE) && stream < cfg.num_streams;
    if (definite) count_exact[kind]++;
    else count_possible[kind]++;
    if (counted && definite) stream_errors_exact[stream]++;
    else if (counted) stream_errors_possible[stream]++;
  endfunction

  static function bit same_record(mkc_tb_log_record left, mkc_tb_log_record right);
    return left.kind == right.kind && (left.stream == right.stream || left.any_stream || right.any_stream) &&
           left.tag_valid == right.tag_valid &&
           (!left.tag_valid || (left.tag == right.tag || left.op_uid >= 0 || right.op_uid >= 0) &&
            (left.line_addr == right.line_addr || left.any_line || right.any_line));
  endfunction

  // Records of one type come in event order, and a lost record leaves a gap. Events of one
  // cycle, such as an AW and an AR, may come in either order, and timeouts fire in an order the
  // model does not know.
  function void check_record(mkc_tb_log_record seen);
    int found = -1;
    if (seen.kind >= NUM_ERR_TYPES) begin
      mkc_tb_error($sformatf("log record of unknown %s", seen.describe()));
      return;
    end
    if (!seen.tag_valid && (seen.tag != 0 || seen.line_addr != 0)) begin
      mkc_tb_error($sformatf("log record without a tag carries a tag or line: %s", seen.describe()
                   ));
    end

    // Expectations are not always made in event order, so the record goes to the earliest event
    // it fits, and every earlier event of its type lost its record.
    foreach (log_exact[seen.kind][position]) begin
      if (!same_record(log_exact[seen.kind][position], seen)) continue;
      if (found < 0 || log_exact[seen.kind][position].cycle < log_exact[seen.kind][found].cycle)
        found = position;
    end
    if (found >= 0) begin
      mkc_tb_log_record match = log_exact[seen.kind][found];
      log_exact[seen.kind].delete(found);
      if (seen.kind == int'(ERR_WR_TIMEOUT) || seen.kind == int'(ERR_RD_TIMEOUT)) return;
      for (int position = log_exact[seen.kind].size() - 1; position >= 0; position--) begin
        mkc_tb_log_record lost = log_exact[seen.kind][position];
        if (lost.cycle >= match.cycle) continue;
        lost.passed_by = match.cycle;
        log_lost[seen.kind].push_back(lost);
        log_exact[seen.kind].delete(position);
        records_skipped++;
      end
      return;
    end
    // A record with a known tag goes first, ahead of an unsent op that may have written it.
    for (int any_tag = 0; any_tag < 2; any_tag++) begin
      foreach (log_possible[position]) begin
        mkc_tb_log_record match = log_possible[position];
        if ((match.op_uid >= 0) != any_tag || !same_record(match, seen)) continue;
        log_possible.delete(position);
        if (any_tag) unsent_logged(match, seen);
        return;
      end
    end
    if (seen.kind == int'(EVT_DEV_POISON) && count_possible[EVT_DEV_POISON] + count_exact[EVT_DEV_POISON] > 0 &&
        seen.stream < cfg.num_streams) begin
      return;
    end
    foreach (log_lost[seen.kind][position]) begin
      mkc_tb_log_record lost = log_lost[seen.kind][position];
      if (!same_record(lost, seen)) continue;
      mkc_tb_error($sformatf(
                   "log record %s of the event in cycle %0d is out of event order, %s",
                   seen.describe(),
                   lost.cycle,
                   (lost.passed_by < 0) ? "after the log was read out" : $sformatf(
                       "after the record of the event in cycle %0d", lost.passed_by)
                   ));
      log_lost[seen.kind].delete(position);
      records_skipped--;
      return;
    end
    mkc_tb_error($sformatf(
                 "log record %s matches no expected event%s",
                 seen.describe(),
                 (log_exact[seen.kind].size() > 0) ? $sformatf(
                     ", next expected of its type: %s", log_exact[seen.kind][0].describe()
                 ) : ""
                 ));
  endfunction

  // Responses held back by the home. A write is only known once its data has arrived, so the
  // timeout window is worked out when the op is linked to its tag.
  function void response_delayed(int tag, longint arrival, longint cycle);
    if (!requests.exists(tag)) return;
    requests[tag].delayed = 1;
    requests[tag].arrival = arrival;
    if (tag_op.exists(tag)) apply_timeout(tag_op[tag], requests[tag]);
  endfunction

  // The tracker times out somewhere in [t0 + 256 T, t0 + 256 (T + 2) + N + 2], and a response
  // before the window start always wins.
  function void apply_timeout(mkc_tb_line_op op, mkc_tb_request request);
    int     ticks    = timeout_at(op.stream, request.cycle);
    int     trackers = request.is_write ? cfg.num_wr_trackers : cfg.num_rd_trackers;
    longint low;
    longint high;
    longint arrival  = request.arrival;
    if (ticks == 0) return;
    low  = request.cycle + 256 * ticks;
    high = request.cycle + 256 * (ticks + 2) + trackers + 2;
    if (arrival >= 0 && arrival < low) return;
    op.timeout_possible = 1;
    expect_record(request.is_write ? ERR_WR_TIMEOUT : ERR_RD_TIMEOUT, op.stream, 1, request.tag,
                  op.line_addr, low, arrival < 0 || arrival > high,
                  !request.is_write && !op.match_unique);
    if (request.is_write)
      void'(add_failure(
          op, low, (arrival >= 0 && arrival < high) ? arrival : high, arrival < 0 || arrival > high
      ));
  endfunction

  // UNSENT TIMEOUTS
  // A tracker that has not sent its request is timed from the cycle t1 it became ready, which
  // the ports do not show. The model takes the earliest t1 (last W beat or AR handshake) and
  // allows the timeout from t1 + 256 T on while the op is still unsent. It becomes required
  // only where an upper bound on t1 is known: an early-mode B OKAY is sent no earlier than the
  // cycle its WLAST line op is in the write buffer.
  function longint earliest_unsent_fire(int stream, longint from);
    int     ticks = timeout_at(stream, from);
    longint best  = (ticks > 0) ? from + 256 * longint'(ticks) : NEVER;
    foreach (timeout_writes[stream][position]) begin
      mkc_tb_setting setting   = timeout_writes[stream][position];
      longint        effective = setting.cycle + 1;
      if (effective <= from || setting.value == 0) continue;
      if (effective + 256 * longint'(setting.value) < best)
        best = effective + 256 * longint'(setting.value);
    end
    return best;
  endfunction

  // A strict read is split no earlier than the cycle its fence cleared.
  function longint fence_clear_cycle(mkc_tb_line_op op);
    longint latest = -1;
    foreach (op.fence[index]) begin
      mkc_tb_line_op write_op = op.fence[index];
      longint        cleared  = NEVER;
      if (write_op.cmp_status == FAB_OK && write_op.cmp_cycle >= 0)
        cleared = write_op.cmp_cycle + 1;
      if (write_op.ack_cycle >= 0 && write_op.ack_cycle < cleared) cleared = write_op.ack_cycle;
      if (write_op.may_drop && write_op.req_cycle < 0) cleared = -1;
      if (cleared > latest) latest = cleared;
    end
    return latest;
  endfunction

  function bit timeout_changed(int stream, longint from, longint to);
    foreach (timeout_writes[stream][position]) begin
      if (timeout_writes[stream][position].cycle >= from && timeout_writes[stream][position].cycle < to)
        return 1;
    end
    return 0;
  endfunction

  function bit unsent_waiting(mkc_tb_line_op op);
    return !op.burst.no_fabric && op.req_cycle < 0 && op.ack_cycle < 0 && op.rlast_cycle < 0;
  endfunction

  // A write request whose data has not arrived is not yet tied to an op.
  function bit unlinked_write_on(longint line);
    int tag;
    if (!line_owner.exists(line)) return 0;
    tag = line_owner[line];
    return requests.exists(tag) && requests[tag].is_write && !tag_op.exists(tag);
  endfunction

  function bit covered_by_other_failure(mkc_tb_line_op op);
    if (op.burst.no_fabric_maybe || op.must_abort) return 1;
    foreach (failures[op.stream][position]) begin
      mkc_tb_failure failure = failures[op.stream][position];
      if (unsent_failure.exists(op.uid) && unsent_failure[op.uid] == failure) continue;
      if (failure_covers(failure, op)) return 1;
    end
    return 0;
  endfunction

  function void watch_unsent(mkc_tb_line_op op, longint from);
    if (op.stream >= MAX_STREAMS || unsent_from.exists(op.uid)) return;
    unsent_from[op.uid] = from;
    schedule_unsent(op);
  endfunction

  function void schedule_unsent(mkc_tb_line_op op);
    longint due = earliest_unsent_fire(op.stream, unsent_from[op.uid]);
    int     position = unsent_watch.size();
    if (!unsent_waiting(op) || unsent_armed.exists(op.uid)) return;
    unsent_due[op.uid] = due;
    if (due == NEVER) begin
      unsent_idle.push_back(op);
      return;
    end
    while (position > 0 && unsent_due[unsent_watch[position-1].uid] > due) position--;
    unsent_watch.insert(position, op);
  endfunction

  // A new S_TIMEOUT value can bring the due cycle of a waiting op forward.
  function void reschedule_unsent(int stream);
    mkc_tb_line_op moved[$];
    for (int position = unsent_watch.size() - 1; position >= 0; position--) begin
      if (unsent_watch[position].stream != stream) continue;
      moved.push_back(unsent_watch[position]);
      unsent_watch.delete(position);
    end
    for (int position = unsent_idle.size() - 1; position >= 0; position--) begin
      if (unsent_idle[position].stream != stream) continue;
      moved.push_back(unsent_idle[position]);
      unsent_idle.delete(position);
    end
    foreach (moved[position]) schedule_unsent(moved[position]);
  endfunction

  // Called once per cycle before the fabric and the responses of that cycle are checked.
  function void step(longint cycle);
    while (unsent_watch.size() > 0 && unsent_due[unsent_watch[0].uid] <= cycle) begin
      mkc_tb_line_op op = unsent_watch.pop_front();
      if (!unsent_waiting(op) || unsent_armed.exists(op.uid)) continue;
      if (!op.is_write && !op.relaxed) begin
        longint split_from = fence_clear(op, cycle) ? fence_clear_cycle(op) : cycle + 1;
        if (split_from > unsent_from[op.uid]) begin
          unsent_from[op.uid] = split_from;
          schedule_unsent(op);
          continue;
        end
      end
      arm_unsent(op, unsent_due[op.uid]);
    end
    while (unsent_required.size() > 0 && unsent_deadline[unsent_required[0].uid] <= cycle) begin
      mkc_tb_line_op op = unsent_required.pop_front();
      if (!unsent_waiting(
              op
          ) || !unsent_armed.exists(
              op.uid
          ) || covered_by_other_failure(
              op
          ) || unlinked_write_on(
              op.line_addr
          ) || timeout_changed(
              op.stream, unsent_from[op.uid], cycle
          )) begin
        continue;
      end
      require_unsent(op, cycle);
    end
  endfunction

  function void arm_unsent(mkc_tb_line_op op, longint low);
    mkc_tb_log_record record;
    unsent_prior[op.uid] = {op.timeout_possible, op.may_drop};
    unsent_armed[op.uid] = op;
    op.timeout_possible  = 1;
    if (op.is_write) op.may_drop = 1;
    expect_record(op.is_write ? ERR_WR_TIMEOUT : ERR_RD_TIMEOUT, op.stream, 1, 0, op.line_addr, low,
                  0, !op.is_write && op.match_shared);
    record        = log_possible[log_possible.size() - 1];
    record.op_uid = op.uid;
    record.tag    = -1;
    unsent_record[op.uid] = record;
    if (op.is_write) begin
      bit failed = op.must_abort;
      unsent_failure[op.uid] = add_failure(op, low, NEVER, 0);
      op.must_abort = failed;
    end
    if (cfg.verbose > 0)
      mkc_tb_note($sformatf("%s may time out unsent from cycle %0d", op.describe(), low));
  endfunction

  // The WLAST op of an early-mode burst answered OKAY was ready by the B cycle.
  function void note_ready_by(mkc_tb_line_op op, longint cycle);
    int     ticks = timeout_at(op.stream, cycle);
    longint deadline;
    int     position = unsent_required.size();
    if (ticks == 0 || !unsent_waiting(
            op
        ) || !unsent_from.exists(
            op.uid
        ) || unsent_deadline.exists(
            op.uid
        ))
      return;
    deadline = cycle + 256 * longint'(ticks + 2) + cfg.num_wr_trackers + 3;
    unsent_deadline[op.uid] = deadline;
    while (position > 0 && unsent_deadline[unsent_required[position-1].uid] > deadline) position--;
    unsent_required.insert(position, op);
  endfunction

  function void require_unsent(mkc_tb_line_op op, longint cycle);
    mkc_tb_log_record record = unsent_record[op.uid];
    mkc_tb_failure    failure;
    bit               counted = op.stream < cfg.num_streams;
    foreach (log_possible[position]) begin
      if (log_possible[position] != record) continue;
      log_possible.delete(position);
      log_exact[record.kind].push_back(record);
      count_possible[record.kind]--;
      count_exact[record.kind]++;
      if (counted) begin
        stream_errors_possible[op.stream]--;
        stream_errors_exact[op.stream]++;
      end
      break;
    end
    if (unsent_failure.exists(op.uid)) begin
      failure = unsent_failure[op.uid];
      if (!failure.definite || failure.high > cycle) begin
        failure.definite = 1;
        if (failure.high > cycle) failure.high = cycle;
        failure.state_event.high = failure.high + FAIL_ACCEPT_WINDOW;
      end
    end
    op.must_not_send = 1;
    if (cfg.verbose > 0)
      mkc_tb_note($sformatf("%s must have timed out unsent by cycle %0d", op.describe(), cycle));
  endfunction

  // The op sent its request, so it did not time out before it. A record already popped for it
  // may belong to another armed op of the line, which then takes this op's expectation.
  function void unsent_cleared(mkc_tb_line_op op, longint sent_cycle);
    mkc_tb_log_record record;
    int               kept = -1;
    if (!unsent_armed.exists(op.uid)) return;
    record = unsent_record[op.uid];
    foreach (log_possible[position]) if (log_possible[position] == record) kept = position;
    if (kept < 0) begin
      foreach (log_possible[position]) begin
        mkc_tb_log_record other = log_possible[position];
        if (kept < 0 && other.op_uid >= 0 && other.op_uid != op.uid && same_unsent(
                other, record
            )) begin
          kept = position;
        end
      end
    end
    if (kept < 0 && unsent_deadline.exists(op.uid) && sent_cycle >= unsent_deadline[op.uid]) begin
      mkc_tb_error($sformatf(
                   "%s sent its request in cycle %0d, it must have timed out by cycle %0d",
                   op.describe(),
                   sent_cycle,
                   unsent_deadline[op.uid]
                   ));
    end else if (kept < 0) begin
      mkc_tb_error($sformatf(
                   "%s sent its request in cycle %0d after its timeout record was logged",
                   op.describe(),
                   sent_cycle
                   ));
    end else begin
      mkc_tb_log_record removed = log_possible[kept];
      log_possible.delete(kept);
      count_possible[removed.kind]--;
      count_stream_possible(removed, -1);
      if (removed != record) begin
        unsent_record[removed.op_uid] = record;
        record.op_uid = removed.op_uid;
      end else if (unsent_failure.exists(op.uid) && !unsent_failure[op.uid].definite) begin
        drop_failure(op.stream, unsent_failure[op.uid]);
      end
    end
    op.timeout_possible = unsent_prior[op.uid][1];
    unsent_armed.delete(op.uid);
    unsent_record.delete(op.uid);
    unsent_failure.delete(op.uid);
  endfunction

  static function bit same_unsent(mkc_tb_log_record left, mkc_tb_log_record right);
    return left.kind == right.kind && left.line_addr == right.line_addr &&
           (left.stream == right.stream || left.any_stream || right.any_stream);
  endfunction

  function void count_stream_possible(mkc_tb_log_record record, int change);
    if (record.any_stream) begin
      for (int other = 0; other < cfg.num_streams && other < MAX_STREAMS; other++)
      stream_errors_possible[other] += change;
    end else if (record.stream < cfg.num_streams) begin
      stream_errors_possible[record.stream] += change;
    end
  endfunction

  // A read request on the line went to one of several waiting reads, so the one still waiting
  // may be of another stream.
  function void widen_stream(mkc_tb_log_record record);
    bit waiting = 0;
    foreach (log_possible[position]) if (log_possible[position] == record) waiting = 1;
    if (!waiting || record.any_stream) return;
    count_stream_possible(record, -1);
    record.any_stream = 1;
    count_stream_possible(record, 1);
  endfunction

  function void drop_failure(int stream, mkc_tb_failure failure);
    foreach (failures[stream][position]) begin
      if (failures[stream][position] != failure) continue;
      failures[stream].delete(position);
      break;
    end
    foreach (stream_events[stream][position]) begin
      if (stream_events[stream][position] != failure.state_event) continue;
      stream_events[stream].delete(position);
      break;
    end
  endfunction

  // A timeout record taken by an armed op. The failure window closes when no other armed op of
  // the line could have written it.
  function void unsent_logged(mkc_tb_log_record match, mkc_tb_log_record seen);
    mkc_tb_line_op op;
    int            low  = (match.kind == int'(ERR_WR_TIMEOUT)) ? 0 : cfg.num_wr_trackers;
    int            high = (match.kind == int'(ERR_WR_TIMEOUT)) ? cfg.num_wr_trackers :
                          cfg.num_wr_trackers + cfg.num_rd_trackers;
    if (seen.tag < low || seen.tag >= high) begin
      mkc_tb_error($sformatf("timeout record %s carries a tag outside its trackers", seen.describe()
                   ));
    end
    if (!unsent_armed.exists(match.op_uid)) return;
    op = unsent_armed[match.op_uid];
    foreach (log_possible[position]) begin
      mkc_tb_log_record other = log_possible[position];
      if (other.op_uid >= 0 && same_unsent(other, match)) return;
    end
    if (!op.is_write || !unsent_failure.exists(op.uid)) return;
    begin
      mkc_tb_failure failure = unsent_failure[op.uid];
      if (failure.high > mkc_tb_cycle) failure.high = mkc_tb_cycle;
      failure.definite         = 1;
      failure.state_event.high = failure.high + FAIL_ACCEPT_WINDOW;
    end
    op.must_not_send = 1;
  endfunction

  // A late-mode burst whose write never gets its completion never gets its B either.
  function bit burst_stuck(mkc_tb_burst burst);
    if (!burst.is_write || !burst.late_mode || burst.no_fabric) return 0;
    foreach (burst.ops[position]) begin
      int tag = burst.ops[position].tag;
      if (burst.ops[position].ack_cycle < 0 && tag >= 0 && requests.exists(
              tag
          ) && requests[tag].delayed && requests[tag].arrival < 0) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function int stuck_bursts();
    int count = 0;
    foreach (b_queue[id]) begin
      foreach (b_queue[id][position]) if (burst_stuck(b_queue[id][position])) count++;
    end
    return count;
  endfunction

  // A burst of the stream accepted by the given cycle that still waits for its response
  function mkc_tb_burst open_burst(int stream, longint accepted_by);
    foreach (b_queue[id]) begin
      foreach (b_queue[id][position]) begin
        mkc_tb_burst burst = b_queue[id][position];
        if (burst.stream == stream && burst.addr_cycle <= accepted_by) return burst;
      end
    end
    foreach (r_queue[id]) begin
      foreach (r_queue[id][position]) begin
        mkc_tb_burst burst = r_queue[id][position];
        if (burst.stream == stream && burst.addr_cycle <= accepted_by) return burst;
      end
    end
    return null;
  endfunction

  // END OF TEST
  function void final_check();
    foreach (b_queue[id]) begin
      foreach (b_queue[id][position]) begin
        if (burst_stuck(b_queue[id][position])) continue;
        mkc_tb_error($sformatf("no B for %s", b_queue[id][position].describe()));
      end
    end
    foreach (r_queue[id]) begin
      foreach (r_queue[id][position]) begin
        mkc_tb_error($sformatf(
                     "R incomplete for %s (%0d beats)",
                     r_queue[id][position].describe(),
                     r_queue[id][position].r_beats_done
                     ));
      end
    end
    for (int stream = 0; stream < MAX_STREAMS; stream++) begin
      foreach (stream_writes[stream][position]) begin
        mkc_tb_line_op op = stream_writes[stream][position];
        if (op.ack_cycle < 0 && !op.may_drop && !op.timeout_possible) begin
          mkc_tb_error($sformatf("no acknowledge for %s", op.describe()));
        end
      end
    end
    foreach (requests[tag]) begin
      if (requests[tag].refused)
        mkc_tb_error($sformatf("tag %0d was refused and never resent", tag));
    end
  endfunction

  function void dump_state();
    int shown = 0;
    foreach (b_queue[id]) begin
      mkc_tb_burst burst = b_queue[id][0];
      $display("  waiting for B: %s, AW %0d, WLAST %0d, %0d W beats", burst.describe(),
               burst.addr_cycle, burst.wlast_cycle, burst.w_beats_done);
      foreach (burst.ops[position]) begin
        mkc_tb_line_op op = burst.ops[position];
        $display("    %s tag %0d request %0d completion %0d acknowledge %0d", op.describe(),
                 op.tag, op.req_cycle, op.cmp_cycle, op.ack_cycle);
      end
    end
    foreach (r_queue[id]) begin
      mkc_tb_burst burst = r_queue[id][0];
      $display("  waiting for R: %s, AR %0d, %0d beats done", burst.describe(), burst.addr_cycle,
               burst.r_beats_done);
      foreach (burst.ops[position]) begin
        mkc_tb_line_op op = burst.ops[position];
        $display("    %s tag %0d request %0d rows from home %b", op.describe(), op.tag,
                 op.req_cycle, op.rows_from_home);
      end
    end
    foreach (requests[tag]) begin
      if (shown++ > 40) break;
      $display("  tag %0d line 0x%0h %s since %0d%s", tag, requests[tag].line_addr,
               requests[tag].is_write ? "write" : "read", requests[tag].cycle,
               requests[tag].refused ? ", refused, no resend yet" : "");
    end
  endfunction

  // Early B can come long before the lines are sent, so accepted write lines that must still
  // reach the fabric count too.
  // Trackers whose responses the home dropped are never freed, so they do not count.
  function bit quiet();
    if (bursts_open != stuck_bursts()) return 0;
    foreach (requests[tag]) begin
      if (!(requests[tag].delayed && requests[tag].arrival < 0)) return 0;
    end
    for (int stream = 0; stream < MAX_STREAMS; stream++) begin
      foreach (stream_writes[stream][position]) begin
        mkc_tb_line_op op = stream_writes[stream][position];
        if (op.ack_cycle < 0 && !op.may_drop && !(op.tag >= 0 && requests.exists(
                op.tag
            ) && requests[op.tag].delayed && requests[op.tag].arrival < 0)) begin
          return 0;
        end
      end
    end
    return 1;
  endfunction
endclass
