  // FLOWS
  // Every expectation below is read off the flow tables of Mackerel home interface, section
  // "Flows", and its sections "Timeouts" and "Link reset of the I/O port".

  // Port numbers past the configuration's CPU ports fold back onto them, as agent() does.
  function automatic mkc_hn_port_t port_of(int unsigned p);
    return mkc_hn_port_t'(p % NUM_CPU_PORTS);
  endfunction

  function automatic int unsigned other_port(int unsigned p, int unsigned k);
    return (p + 1 + k) % NUM_CPU_PORTS;
  endfunction

  function automatic mkc_hn_way_t any_way();
    return mkc_hn_way_t'($urandom_range(7));
  endfunction

  function automatic text_t sorted(text_t list);
    text_t copy;
    copy = list;
    copy.sort();
    return copy;
  endfunction

  function automatic void check_logs(int unsigned t, text_t memory, text_t messages, text_t updates,
                                     text_t errors);
    check_list("memory bursts", t, memory_log[t], memory);
    check_list("grants and completions", t, message_log[t], messages);
    check_list("filter updates", t, update_log[t], updates);
    // Records of different types may enter the log in either order.
    check_list("error records", t, sorted(error_log[t]), sorted(errors));
    flows_done++;
  endfunction

  function automatic void check_data(int unsigned t, mkc_fab_status_e one_status,
                                     mkc_chi_state_e one_state, bit with_state);
    mkc_fab_status_e status[2];
    mkc_chi_state_e  state[2];
    uniform(status, state, one_status, one_state);
    check_flits(t, status, state, with_state);
  endfunction

  // CACHING REQUESTS

  task automatic flow_read_shared_alone(int unsigned t, int unsigned p, mkc_tag_t tag);
    mkc_line_addr_t line;
    mkc_hn_way_t    way;
    line = fresh_line();
    way  = any_way();
    default_plan(t);
    request(t, HN_OP_READ_SHARED, port_of(p), tag, line, 1'b0);
    lookup(t, 1'b0, way, '0, 1'b0, '0);
    wait_free(t);
    check_data(t, FAB_OK, CHI_STATE_UC, 1'b1);
    check_logs(t, texts(read_of(line)), texts(), texts(update_of(line, way, agent(p), 1'b1)),
               texts());
    check_end(t, "free after the acknowledge", time_ack[t]);
  endtask

  task automatic flow_read_shared_owner(int unsigned t, int unsigned p, mkc_tag_t tag, bit dirty,
                                        mkc_fab_status_e b_status);
    mkc_line_addr_t line;
    mkc_hn_way_t    way;
    int unsigned    q;
    text_t          errors;
    line = fresh_line();
    way  = any_way();
    q    = other_port(p, $urandom_range(2));
    default_plan(t);
    plan_snoop_dirty[t]  = dirty;
    plan_snoop_kept[t]   = dirty ? agent(q) : '0;
    plan_write_status[t] = b_status;
    if (dirty && b_status != FAB_OK) begin
      errors = texts(error_of(ERR_MEM_WRITE, port_of(p), 1'b1, tag, 1'b0, '0));
    end
    request(t, HN_OP_READ_SHARED, port_of(p), tag, line, 1'b0);
    lookup(t, 1'b1, way, agent(q), 1'b1, agent(q));
    wait_free(t);
    check_data(t, FAB_OK, CHI_STATE_S, 1'b1);
    if (dirty) begin
      // The owner kept S and its dirty line went to the requester and to memory.
      check_logs(t, texts(write_of(line, 1'b0, 1'b0, 1'b0)), texts(),
                 texts(update_of(line, way, agent(p) | agent(q), 1'b0)), errors);
      check_order(t, "free after B", time_write_done[t], time_free[t]);
      check_order(t, "free after the acknowledge", time_ack[t], time_free[t]);
      check_end(t, "free after B and the acknowledge", later(time_ack[t], time_write_done[t]));
    end else begin
      check_logs(t, texts(read_of(line)), texts(), texts(update_of(line, way, agent(p), 1'b0)),
                 texts());
      check_order(t, "read after the snoop response", time_snoop_done[t], time_read[t]);
      check_end(t, "free after the acknowledge", time_ack[t]);
    end
  endtask

  task automatic flow_read_shared_shared(int unsigned t, int unsigned p, mkc_tag_t tag);
    mkc_line_addr_t   line;
    mkc_hn_way_t      way;
    mkc_hn_presence_t holders;
    line    = fresh_line();
    way     = any_way();
    holders = agent(other_port(p, 0)) | agent(other_port(p, 1));
    default_plan(t);
    request(t, HN_OP_READ_SHARED, port_of(p), tag, line, 1'b0);
    lookup(t, 1'b1, way, holders, 1'b0, '0);
    wait_free(t);
    check_data(t, FAB_OK, CHI_STATE_S, 1'b1);
    check_logs(t, texts(read_of(line)), texts(), texts(update_of(line, way, holders | agent(p), 1'b0)),
               texts());
    check_end(t, "free after the acknowledge", time_ack[t]);
  endtask

  task automatic flow_read_unique_miss(int unsigned t, int unsigned p, mkc_tag_t tag);
    mkc_line_addr_t line;
    mkc_hn_way_t    way;
    line = fresh_line();
    way  = any_way();
    default_plan(t);
    request(t, HN_OP_READ_UNIQUE, port_of(p), tag, line, 1'b0);
    lookup(t, 1'b0, way, '0, 1'b0, '0);
    wait_free(t);
    check_data(t, FAB_OK, CHI_STATE_UC, 1'b1);
    check_logs(t, texts(read_of(line)), texts(), texts(update_of(line, way, agent(p), 1'b1)),
               texts());
    check_end(t, "free after the acknowledge", time_ack[t]);
  endtask

  // A request behind another transaction on its line does nothing until its lookup.
  task automatic flow_read_unique_waiting(int unsigned t, int unsigned p, mkc_tag_t tag);
    mkc_line_addr_t line;
    mkc_hn_way_t    way;
    line = fresh_line();
    way  = any_way();
    default_plan(t);
    request(t, HN_OP_READ_UNIQUE, port_of(p), tag, line, 1'b1);
    wait_cycles(40);
    if (memory_log[t].size() != 0 || message_log[t].size() != 0 || update_log[t].size() != 0 ||
        flit_count[t][0] != 0 || flit_count[t][1] != 0) begin
      fail($sformatf("waiting request %0d acted before its lookup", t));
    end
    lookup(t, 1'b0, way, '0, 1'b0, '0);
    wait_free(t);
    check_data(t, FAB_OK, CHI_STATE_UC, 1'b1);
    check_logs(t, texts(read_of(line)), texts(), texts(update_of(line, way, agent(p), 1'b1)),
               texts());
    check_order(t, "read after the lookup", time_load[t], time_read[t]);
    check_end(t, "free after the acknowledge", time_ack[t]);
  endtask

  // With every other holder in S the read goes out without waiting for the responses.
  task automatic flow_read_unique_shared(int unsigned t, int unsigned p, mkc_tag_t tag,
                                         bit from_holder);
    mkc_line_addr_t   line;
    mkc_hn_way_t      way;
    mkc_hn_presence_t others;
    line   = fresh_line();
    way    = any_way();
    others = agent(other_port(p, 0)) | agent(other_port(p, 2));
    default_plan(t);
    plan_snoop_delay[t] = 40;
    request(t, HN_OP_READ_UNIQUE, port_of(p), tag, line, 1'b0);
    lookup(t, 1'b1, way, others | (from_holder ? agent(p) : '0), 1'b0, others);
    wait_free(t);
    check_data(t, FAB_OK, CHI_STATE_UC, 1'b1);
    check_logs(t, texts(read_of(line)), texts(), texts(update_of(line, way, agent(p), 1'b1)),
               texts());
    check_order(t, "read before the snoop responses", time_read[t], time_snoop_done[t]);
    check_end(t, "free after the acknowledge", time_ack[t]);
  endtask

  task automatic flow_read_unique_owner(int unsigned t, int unsigned p, mkc_tag_t tag, bit dirty);
    mkc_line_addr_t line;
    mkc_hn_way_t    way;
    int unsigned    q;
    line = fresh_line();
    way  = any_way();
    q    = other_port(p, $urandom_range(2));
    default_plan(t);
    plan_snoop_dirty[t] = dirty;
    request(t, HN_OP_READ_UNIQUE, port_of(p), tag, line, 1'b0);
    lookup(t, 1'b1, way, agent(q), 1'b1, agent(q));
    wait_free(t);
    if (dirty) begin
      check_data(t, FAB_OK, CHI_STATE_UD, 1'b1);
      check_logs(t, texts(), texts(), texts(update_of(line, way, agent(p), 1'b1)), texts());
    end else begin
      check_data(t, FAB_OK, CHI_STATE_UC, 1'b1);
      check_logs(t, texts(read_of(line)), texts(), texts(update_of(line, way, agent(p), 1'b1)),
                 texts());
      check_order(t, "read after the owner's response", time_snoop_done[t], time_read[t]);
    end
    check_end(t, "free after the acknowledge", time_ack[t]);
  endtask

  task automatic flow_clean_unique_holder(int unsigned t, int unsigned p, mkc_tag_t tag,
                                          bit with_others);
    mkc_line_addr_t   line;
    mkc_hn_way_t      way;
    mkc_hn_presence_t others;
    line   = fresh_line();
    way    = any_way();
    others = with_others ? agent(other_port(p, 1)) : '0;
    default_plan(t);
    request(t, HN_OP_CLEAN_UNIQUE, port_of(p), tag, line, 1'b0);
    lookup(t, 1'b1, way, agent(p) | others, 1'b0, others);
    wait_free(t);
    check_no_flits(t);
    check_logs(t, texts(), texts(completion_of(FAB_OK)), texts(update_of(line, way, agent(p), 1'b1)),
               texts());
    if (with_others) begin
      check_order(t, "completion after the snoop responses", time_snoop_done[t], time_answer[t]);
    end
    check_end(t, "free after the acknowledge", time_ack[t]);
  endtask

  task automatic flow_clean_unique_nonholder(int unsigned t, int unsigned p, mkc_tag_t tag);
    mkc_line_addr_t line;
    mkc_hn_way_t    way;
    int unsigned    q;
    line = fresh_line();
    way  = any_way();
    q    = other_port(p, 0);
    default_plan(t);
    request(t, HN_OP_CLEAN_UNIQUE, port_of(p), tag, line, 1'b0);
    lookup(t, 1'b1, way, agent(q), 1'b0, agent(q));
    wait_free(t);
    check_data(t, FAB_OK, CHI_STATE_UC, 1'b1);
    check_logs(t, texts(read_of(line)), texts(), texts(update_of(line, way, agent(p), 1'b1)),
               texts());
    check_end(t, "free after the acknowledge", time_ack[t]);
  endtask

  task automatic flow_write_back_holder(int unsigned t, int unsigned p, mkc_tag_t tag,
                                        mkc_fab_status_e b_status);
    mkc_line_addr_t line;
    mkc_hn_way_t    way;
    text_t          errors;
    line = fresh_line();
    way  = any_way();
    default_plan(t);
    plan_write_status[t] = b_status;
    request(t, HN_OP_WRITE_BACK, port_of(p), tag, line, 1'b0);
    lookup(t, 1'b1, way, agent(p), 1'b1, '0);
    wait_free(t);
    check_no_flits(t);
    if (b_status != FAB_OK) begin
      errors = texts(error_of(ERR_MEM_WRITE, port_of(p), 1'b1, tag, 1'b0, '0));
    end
    check_logs(t, texts(write_of(line, 1'b0, 1'b0, 1'b0)),
               texts(grant_of(port_of(p), tag), completion_of(b_status)),
               texts(update_of(line, way, '0, 1'b0)), errors);
    check_order(t, "completion after B", time_write_done[t], time_answer[t]);
    check_end(t, "free after the completion", time_answer[t]);
  endtask

  task automatic flow_evict_holder(int unsigned t, int unsigned p, mkc_tag_t tag);
    mkc_line_addr_t line;
    mkc_hn_way_t    way;
    int unsigned    q;
    line = fresh_line();
    way  = any_way();
    q    = other_port(p, 1);
    default_plan(t);
    request(t, HN_OP_EVICT, port_of(p), tag, line, 1'b0);
    lookup(t, 1'b1, way, agent(p) | agent(q), 1'b0, '0);
    wait_free(t);
    check_no_flits(t);
    check_logs(t, texts(), texts(completion_of(FAB_OK)), texts(update_of(line, way, agent(q), 1'b0)),
               texts());
    check_end(t, "free after the completion", time_answer[t]);
  endtask

  task automatic flow_give_up_nonholder(int unsigned t, int unsigned p, mkc_tag_t tag,
                                        mkc_hn_op_e op, bit hit);
    mkc_line_addr_t line;
    int unsigned    q;
    line = fresh_line();
    q    = other_port(p, 0);
    default_plan(t);
    request(t, op, port_of(p), tag, line, 1'b0);
    lookup(t, hit, any_way(), hit ? agent(q) : '0, hit, '0);
    wait_free(t);
    check_no_flits(t);
    check_logs(t, texts(), texts(completion_of(FAB_OK)), texts(), texts());
    check_end(t, "free after the completion", time_answer[t]);
  endtask

  // BRIDGE READS

  task automatic flow_snapshot_owner(int unsigned t, mkc_tag_t tag, bit dirty);
    mkc_line_addr_t line;
    int unsigned    q;
    line = fresh_line();
    q    = $urandom_range(NUM_CPU_PORTS - 1);
    default_plan(t);
    plan_snoop_dirty[t] = dirty;
    plan_snoop_kept[t]  = agent(q);
    request(t, HN_OP_RD_SNAPSHOT, IO_PORT, tag, line, 1'b0);
    lookup(t, 1'b1, any_way(), agent(q), 1'b1, agent(q));
    wait_free(t);
    check_data(t, FAB_OK, CHI_STATE_S, 1'b0);
    check_logs(t, dirty ? texts() : texts(read_of(line)), texts(), texts(), texts());
    check_end(t, "free after the last flit", time_answer[t]);
  endtask

  task automatic flow_bridge_read(int unsigned t, mkc_tag_t tag, mkc_hn_op_e op);
    mkc_line_addr_t   line;
    mkc_hn_presence_t holders;
    line    = fresh_line();
    holders = agent(0) | agent(NUM_CPU_PORTS - 1);
    default_plan(t);
    request(t, op, IO_PORT, tag, line, 1'b0);
    // Shared holders are not snooped, and read-no-snoop ignores even a unique owner.
    if (op == HN_OP_RD_NOSNOOP) begin
      lookup(t, 1'b1, any_way(), agent(1), 1'b1, '0);
    end else begin
      lookup(t, 1'b1, any_way(), holders, 1'b0, '0);
    end
    wait_free(t);
    check_data(t, FAB_OK, CHI_STATE_S, 1'b0);
    check_logs(t, texts(read_of(line)), texts(), texts(), texts());
    check_end(t, "free after the last flit", time_answer[t]);
  endtask

  // BRIDGE WRITES

  task automatic flow_bridge_write(int unsigned t, mkc_tag_t tag, mkc_hn_op_e op,
                                   mkc_hn_presence_t holders, bit exclusive, bit dirty, bit commit,
                                   bit waiting, mkc_fab_status_e b_status = FAB_OK);
    mkc_line_addr_t line;
    mkc_hn_way_t    way;
    bit             snooped;
    text_t          memory;
    text_t          errors;
    line    = fresh_line();
    way     = any_way();
    snooped = (op != HN_OP_WR_NOSNOOP) && holders != '0;
    default_plan(t);
    plan_snoop_dirty[t]  = dirty;
    plan_commit[t]       = commit;
    plan_write_status[t] = b_status;
    request(t, op, IO_PORT, tag, line, waiting);
    if (waiting) begin
      // The grant goes out while the line is still held by another transaction.
      wait_cycles(40);
      if (message_log[t].size() != 1 || tk_in_data_expected_q[t]) begin
        fail($sformatf("waiting write %0d: grant or data missing before it holds its line", t));
      end
    end
    lookup(t, holders != '0, way, holders, exclusive, snooped ? holders : '0);
    wait_free(t);
    check_no_flits(t);
    if (commit && op == HN_OP_WR_PARTIAL && dirty) begin
      memory = texts(write_of(line, 1'b0, 1'b1, 1'b0));
    end else if (commit) begin
      memory = texts(write_of(line, 1'b0, 1'b0, 1'b1));
    end else if (dirty) begin
      memory = texts(write_of(line, 1'b1, 1'b0, 1'b0));
    end
    if (memory.size() != 0 && b_status != FAB_OK) begin
      errors = texts(error_of(ERR_MEM_WRITE, IO_PORT, 1'b1, tag, 1'b0, '0));
    end
    check_logs(t, memory, texts(grant_of(IO_PORT, tag), completion_of(FAB_OK)),
               snooped ? texts(update_of(line, way, '0, 1'b0)) : texts(), errors);
    if (snooped) begin
      check_order(t, "completion after the snoop responses", time_snoop_done[t], time_answer[t]);
    end
    if (memory.size() != 0) begin
      check_end(t, "free after B", time_write_done[t]);
    end else begin
      check_end(t, "free after the acknowledge", time_ack[t]);
    end
  endtask

  // EVICTION

  task automatic flow_eviction(int unsigned t, int unsigned p, mkc_tag_t tag, int unsigned k,
                               bit dirty, mkc_fab_status_e b_status);
    mkc_line_addr_t   line;
    mkc_line_addr_t   victim;
    mkc_hn_way_t      way;
    mkc_hn_presence_t holders;
    int unsigned      e;
    line    = fresh_line();
    victim  = fresh_line();
    way     = any_way();
    e       = EVICT_BASE + k;
    holders = dirty ? agent(other_port(p, 0)) : (agent(other_port(p, 0)) | agent(p));
    default_plan(t);
    default_plan(e);
    plan_snoop_dirty[e]  = dirty;
    plan_write_status[e] = b_status;
    request(t, HN_OP_READ_UNIQUE, port_of(p), tag, line, 1'b0);
    lookup_victim(t, way, k, victim, holders, dirty);
    wait_free(t);
    wait_free(e);
    check_data(t, FAB_OK, CHI_STATE_UC, 1'b1);
    check_logs(t, texts(read_of(line)), texts(), texts(update_of(line, way, agent(p), 1'b1)),
               texts());
    // An eviction has no requester, so its record names no port and no tag.
    check_logs(e, dirty ? texts(write_of(victim, 1'b0, 1'b0, 1'b0)) : texts(), texts(),
               texts(update_of(victim, way, '0, 1'b0)),
               (dirty && b_status != FAB_OK) ?
                   texts(error_of(ERR_MEM_WRITE, NO_PORT, 1'b0, '0, 1'b0, '0)) : texts());
    check_order(t, "requester's read after the victim way is invalid", time_update[e], time_read[t]);
    check_end(e, "free after the write or the invalidation",
              dirty ? later(time_write_done[e], time_update[e]) : time_update[e]);
  endtask

  // MEMORY ERRORS AND POISON

  task automatic flow_read_errors(int unsigned t, int unsigned p, mkc_tag_t tag,
                                  mkc_fab_status_e last_status, bit poison);
    mkc_line_addr_t  line;
    mkc_hn_way_t     way;
    mkc_fab_status_e status[2];
    mkc_chi_state_e  state[2];
    text_t           errors;
    bit              granted;
    line    = fresh_line();
    way     = any_way();
    granted = (last_status != FAB_NONDATA_ERR);
    default_plan(t);
    plan_read_status[t][BEATS-1] = last_status;
    plan_read_poison[t][0]       = poison ? POISON_W'(1) : '0;
    request(t, HN_OP_READ_SHARED, port_of(p), tag, line, 1'b0);
    lookup(t, 1'b0, way, '0, 1'b0, '0);
    wait_free(t);
    uniform(status, state, FAB_OK, CHI_STATE_UC);
    status[BEATS-1] = last_status;
    state[BEATS-1]  = granted ? CHI_STATE_UC : CHI_STATE_S;
    check_flits(t, status, state, 1'b1);
    if (last_status != FAB_OK) begin
      errors.push_back(error_of(ERR_MEM_READ, port_of(p), 1'b1, tag, 1'b0, '0));
    end
    if (poison) begin
      errors.push_back(error_of(EVT_MEM_POISON, port_of(p), 1'b1, tag, 1'b0, '0));
    end
    // A line with a non-data error is not granted, and the requester is not listed.
    check_logs(t, texts(read_of(line)), texts(),
               texts(update_of(line, way, granted ? agent(p) : '0, granted)), errors);
  endtask

  task automatic flow_bridge_read_errors(int unsigned t, mkc_tag_t tag, mkc_hn_op_e op,
                                         mkc_fab_status_e last_status, bit poison);
    mkc_line_addr_t  line;
    mkc_fab_status_e status[2];
    mkc_chi_state_e  state[2];
    text_t           errors;
    line = fresh_line();
    default_plan(t);
    plan_read_status[t][BEATS-1] = last_status;
    plan_read_poison[t][0]       = poison ? POISON_W'(1) : '0;
    request(t, op, IO_PORT, tag, line, 1'b0);
    lookup(t, 1'b0, any_way(), '0, 1'b0, '0);
    wait_free(t);
    uniform(status, state, FAB_OK, CHI_STATE_S);
    status[BEATS-1] = last_status;
    check_flits(t, status, state, 1'b0);
    if (last_status != FAB_OK) begin
      errors.push_back(error_of(ERR_MEM_READ, IO_PORT, 1'b1, tag, 1'b0, '0));
    end
    if (poison) begin
      errors.push_back(error_of(EVT_MEM_POISON, IO_PORT, 1'b1, tag, 1'b0, '0));
    end
    check_logs(t, texts(read_of(line)), texts(), texts(), errors);
    check_end(t, "free after the last flit", time_answer[t]);
  endtask

  // TIMEOUTS

  task automatic set_timeouts(int unsigned snoop, int unsigned memory, int unsigned requester);
    @(posedge clk);
    #1;
    rg_tk_snoop_timeout = TIMEOUT_W'(snoop);
    rg_tk_mem_timeout   = TIMEOUT_W'(memory);
    rg_tk_req_timeout   = TIMEOUT_W'(requester);
  endtask

  task automatic wait_error(int unsigned t);
    int unsigned start;
    start = cycle;
    while (error_log[t].size() == 0 && cycle - start < FLOW_LIMIT) begin
      @(posedge clk);
    end
    if (error_log[t].size() == 0) begin
      fail($sformatf("tracker %0d (%s) never timed out", t, plan_op[t].name()));
    end
  endtask

  // One tick of 256 cycles: never before t0 + 256, always by t0 + 768 + the tracker count. The
  // record takes a few cycles more to come out.
  function automatic void check_window(int unsigned t, string phase, int unsigned t0);
    if (time_error[t] < t0 + 256 || time_error[t] > t0 + 768 + NUM_TRACKERS + 16) begin
      fail($sformatf("tracker %0d %s timeout at %0d, phase opened at %0d", t, phase, time_error[t],
                     t0));
    end
  endfunction

  task automatic wait_still_busy(int unsigned t, int unsigned count);
    wait_cycles(count);
    if (freed[t]) begin
      fail($sformatf("tracker %0d (%s) freed with a response missing", t, plan_op[t].name()));
    end
  endtask

  // With a shared holder the read goes out at once, and its data waits for the responses
  // and is then dropped.
  task automatic flow_snoop_timeout_read(int unsigned t, int unsigned p, mkc_tag_t tag, bit owner);
    mkc_line_addr_t line;
    mkc_hn_way_t    way;
    int unsigned    q;
    line = fresh_line();
    way  = any_way();
    q    = other_port(p, 1);
    set_timeouts(1, 0, 0);
    default_plan(t);
    plan_snoop_reply[t] = 1'b0;
    request(t, HN_OP_READ_UNIQUE, port_of(p), tag, line, 1'b0);
    lookup(t, 1'b1, way, agent(q), owner, agent(q));
    wait_error(t);
    check_window(t, "snoop", time_load[t]);
    wait_still_busy(t, 100);
    if (!tk_in_answered_q[t] || time_ack[t] == 0) begin
      fail("requester of a snoop timeout was not answered");
    end
    // The tag is reused while the late response is still missing.
    flow_read_unique_miss((t + 1) % 8, p, tag);
    release_snoop(t, 1'b1);
    wait_free(t);
    // Every flit is a non-data error, no read follows the missing response, and the owner stays.
    check_data(t, FAB_NONDATA_ERR, CHI_STATE_S, 1'b1);
    check_logs(t, owner ? texts() : texts(read_of(line)), texts(),
               texts(update_of(line, way, agent(q), owner)),
               texts(error_of(ERR_SNP_TIMEOUT, port_of(p), 1'b1, tag, 1'b0, agent(q))));
    check_end(t, "free after the late response", time_snoop_done[t]);
    set_timeouts(64, 64, 256);
  endtask

  task automatic flow_memory_timeout_read(int unsigned t, int unsigned p, mkc_tag_t tag);
    mkc_line_addr_t line;
    mkc_hn_way_t    way;
    line = fresh_line();
    way  = any_way();
    set_timeouts(0, 1, 0);
    default_plan(t);
    plan_mem_reply[t]      = 1'b0;
    plan_read_status[t][0] = FAB_DATA_ERR;
    request(t, HN_OP_READ_SHARED, port_of(p), tag, line, 1'b0);
    lookup(t, 1'b0, way, '0, 1'b0, '0);
    wait_error(t);
    check_window(t, "memory", time_read[t]);
    wait_still_busy(t, 100);
    flow_read_shared_alone((t + 1) % 8, p, tag);
    release_memory(t);
    wait_free(t);
    // The late burst is dropped without a record, although it carries an error.
    check_data(t, FAB_NONDATA_ERR, CHI_STATE_S, 1'b1);
    check_logs(t, texts(read_of(line)), texts(), texts(update_of(line, way, '0, 1'b0)),
               texts(error_of(ERR_MEM_TIMEOUT, port_of(p), 1'b1, tag, 1'b0, '0)));
    check_end(t, "free after the late R", time_read_done[t]);
    set_timeouts(64, 64, 256);
  endtask

  // The requester stays in S, and the silent holder stays listed.
  task automatic flow_snoop_timeout_clean_unique(int unsigned t, int unsigned p, mkc_tag_t tag);
    mkc_line_addr_t line;
    mkc_hn_way_t    way;
    int unsigned    q;
    line = fresh_line();
    way  = any_way();
    q    = other_port(p, 0);
    set_timeouts(1, 0, 0);
    default_plan(t);
    plan_snoop_reply[t] = 1'b0;
    request(t, HN_OP_CLEAN_UNIQUE, port_of(p), tag, line, 1'b0);
    lookup(t, 1'b1, way, agent(p) | agent(q), 1'b0, agent(q));
    wait_error(t);
    check_window(t, "snoop", time_load[t]);
    wait_still_busy(t, 100);
    release_snoop(t, 1'b0);
    wait_free(t);
    check_no_flits(t);
    check_logs(t, texts(), texts(completion_of(FAB_NONDATA_ERR)),
               texts(update_of(line, way, agent(p) | agent(q), 1'b0)),
               texts(error_of(ERR_SNP_TIMEOUT, port_of(p), 1'b1, tag, 1'b0, agent(q))));
    check_order(t, "free after the late response", time_snoop_done[t], time_free[t]);
    check_order(t, "free after the acknowledge", time_ack[t], time_free[t]);
    check_end(t, "free after the late response and the acknowledge",
              later(time_snoop_done[t], time_ack[t]));
    set_timeouts(64, 64, 256);
  endtask

  // A missing acknowledge is only logged, and the tracker frees when it comes.
  task automatic flow_ack_timeout(int unsigned t, int unsigned p, mkc_tag_t tag);
    mkc_line_addr_t line;
    mkc_hn_way_t    way;
    line = fresh_line();
    way  = any_way();
    set_timeouts(0, 0, 1);
    default_plan(t);
    plan_ack[t] = 1'b0;
    request(t, HN_OP_READ_SHARED, port_of(p), tag, line, 1'b0);
    lookup(t, 1'b0, way, '0, 1'b0, '0);
    wait_error(t);
    check_window(t, "requester", time_answer[t]);
    wait_still_busy(t, 50);
    ack_queue.push_back('{tracker: t, due: cycle, commit: 1'b1});
    wait_free(t);
    check_data(t, FAB_OK, CHI_STATE_UC, 1'b1);
    check_logs(t, texts(read_of(line)), texts(), texts(update_of(line, way, agent(p), 1'b1)),
               texts(error_of(ERR_REQ_TIMEOUT, port_of(p), 1'b1, tag, 1'b0, '0)));
    check_end(t, "free after the late acknowledge", time_ack[t]);
    set_timeouts(64, 64, 256);
  endtask

  // A timeout after the answer sends nothing, and the tag is free for reuse while the tracker
  // keeps its index and line until B.
  task automatic flow_write_b_timeout(int unsigned t, mkc_tag_t tag);
    mkc_line_addr_t line;
    line = fresh_line();
    set_timeouts(0, 1, 0);
    default_plan(t);
    plan_mem_reply[t] = 1'b0;
    request(t, HN_OP_WR_FULL, IO_PORT, tag, line, 1'b0);
    lookup(t, 1'b0, any_way(), '0, 1'b0, '0);
    wait_error(t);
    wait_still_busy(t, 50);
    if (!tk_in_answered_q[t] || tk_in_ack_expected_q[t]) begin
      fail("bridge write past its acknowledge still holds its tag");
    end
    flow_bridge_write(WRITE_BASE + (t - WRITE_BASE + 1) % 8, tag, HN_OP_WR_FULL, '0, 1'b0, 1'b0,
                      1'b1, 1'b0);
    release_memory(t);
    wait_free(t);
    check_logs(t, texts(write_of(line, 1'b0, 1'b0, 1'b1)),
               texts(grant_of(IO_PORT, tag), completion_of(FAB_OK)), texts(),
               texts(error_of(ERR_MEM_TIMEOUT, IO_PORT, 1'b1, tag, 1'b1, '0)));
    check_end(t, "free after the late B", time_write_done[t]);
    set_timeouts(64, 64, 256);
  endtask

  task automatic flow_write_back_timeouts(int unsigned t, int unsigned p, mkc_tag_t tag,
                                          bit data_late);
    mkc_line_addr_t   line;
    mkc_hn_way_t      way;
    mkc_hn_presence_t others;
    line = fresh_line();
    way  = any_way();
    default_plan(t);
    if (data_late) begin
      set_timeouts(0, 0, 1);
      plan_send_data[t] = 1'b0;
    end else begin
      set_timeouts(0, 1, 0);
      plan_mem_reply[t] = 1'b0;
    end
    others = SOLO ? '0 : agent(other_port(p, 0));
    request(t, HN_OP_WRITE_BACK, port_of(p), tag, line, 1'b0);
    lookup(t, 1'b1, way, agent(p) | others, 1'b0, '0);
    wait_error(t);
    if (data_late) begin
      // A requester timeout is only logged, and the WriteBack goes on with the late data.
      wait_still_busy(t, 20);
      send_data(t, cycle);
      wait_free(t);
      check_logs(t, texts(write_of(line, 1'b0, 1'b0, 1'b0)),
                 texts(grant_of(port_of(p), tag), completion_of(FAB_OK)),
                 texts(update_of(line, way, others, 1'b0)),
                 texts(error_of(ERR_REQ_TIMEOUT, port_of(p), 1'b1, tag, 1'b0, '0)));
    end else begin
      wait_still_busy(t, 50);
      release_memory(t);
      wait_free(t);
      check_logs(t, texts(write_of(line, 1'b0, 1'b0, 1'b0)),
                 texts(grant_of(port_of(p), tag), completion_of(FAB_NONDATA_ERR)),
                 texts(update_of(line, way, others, 1'b0)),
                 texts(error_of(ERR_MEM_TIMEOUT, port_of(p), 1'b1, tag, 1'b0, '0)));
      check_end(t, "free after the late B", time_write_done[t]);
    end
    set_timeouts(64, 64, 256);
  endtask

  task automatic flow_read_shared_write_timeout(int unsigned t, int unsigned p, mkc_tag_t tag);
    mkc_line_addr_t line;
    mkc_hn_way_t    way;
    int unsigned    q;
    line = fresh_line();
    way  = any_way();
    q    = other_port(p, 0);
    set_timeouts(0, 1, 0);
    default_plan(t);
    plan_snoop_dirty[t] = 1'b1;
    plan_snoop_kept[t]  = agent(q);
    plan_mem_reply[t]   = 1'b0;
    request(t, HN_OP_READ_SHARED, port_of(p), tag, line, 1'b0);
    lookup(t, 1'b1, way, agent(q), 1'b1, agent(q));
    wait_error(t);
    wait_still_busy(t, 50);
    release_memory(t);
    wait_free(t);
    check_data(t, FAB_OK, CHI_STATE_S, 1'b1);
    check_logs(t, texts(write_of(line, 1'b0, 1'b0, 1'b0)), texts(),
               texts(update_of(line, way, agent(p) | agent(q), 1'b0)),
               texts(error_of(ERR_MEM_TIMEOUT, port_of(p), 1'b1, tag, 1'b1, '0)));
    set_timeouts(64, 64, 256);
  endtask

  task automatic flow_write_snoop_timeout(int unsigned t, mkc_tag_t tag);
    mkc_line_addr_t line;
    mkc_hn_way_t    way;
    int unsigned    q;
    line = fresh_line();
    way  = any_way();
    q    = $urandom_range(NUM_CPU_PORTS - 1);
    set_timeouts(1, 0, 0);
    default_plan(t);
    plan_snoop_reply[t] = 1'b0;
    plan_commit[t]      = 1'b0;
    request(t, HN_OP_WR_PARTIAL, IO_PORT, tag, line, 1'b0);
    lookup(t, 1'b1, way, agent(q), 1'b1, agent(q));
    wait_error(t);
    check_window(t, "snoop", time_load[t]);
    wait_still_busy(t, 100);
    release_snoop(t, 1'b1);
    wait_free(t);
    // The silent owner stays listed, the completion carries the error, and the abort writes
    // nothing because no dirty data reached the old line in time.
    check_logs(t, texts(), texts(grant_of(IO_PORT, tag), completion_of(FAB_NONDATA_ERR)),
               texts(update_of(line, way, agent(q), 1'b1)),
               texts(error_of(ERR_SNP_TIMEOUT, IO_PORT, 1'b1, tag, 1'b0, agent(q))));
    check_order(t, "completion after the timeout", time_load[t] + 256, time_answer[t]);
    set_timeouts(64, 64, 256);
  endtask

  task automatic flow_evict_snoop_timeout(int unsigned t, int unsigned p, mkc_tag_t tag,
                                          int unsigned k);
    mkc_line_addr_t line;
    mkc_line_addr_t victim;
    mkc_hn_way_t    way;
    int unsigned    e;
    int unsigned    q;
    line   = fresh_line();
    victim = fresh_line();
    way    = any_way();
    e      = EVICT_BASE + k;
    q      = other_port(p, 2);
    set_timeouts(1, 0, 0);
    default_plan(t);
    default_plan(e);
    plan_snoop_reply[e] = 1'b0;
    request(t, HN_OP_READ_SHARED, port_of(p), tag, line, 1'b0);
    lookup_victim(t, way, k, victim, agent(q), 1'b1);
    wait_free(t);
    wait_still_busy(e, 20);
    release_snoop(e, 1'b1);
    wait_free(e);
    // The victim way is written invalid anyway and the requester goes on.
    check_data(t, FAB_OK, CHI_STATE_UC, 1'b1);
    check_logs(t, texts(read_of(line)), texts(), texts(update_of(line, way, agent(p), 1'b1)),
               texts());
    check_logs(e, texts(), texts(), texts(update_of(victim, way, '0, 1'b0)),
               texts(error_of(ERR_SNP_TIMEOUT, NO_PORT, 1'b0, '0, 1'b0, agent(q))));
    check_window(e, "snoop", time_load[e]);
    set_timeouts(64, 64, 256);
  endtask

  // LINK RESET

  task automatic link_reset_begin();
    // The link reset takes the bridge's queued data and acknowledges with it.
    for (int k = written_queue.size() - 1; k >= 0; k--) begin
      if (written_queue[k].tracker >= WRITE_BASE) begin
        written_queue.delete(k);
      end
    end
    for (int k = ack_queue.size() - 1; k >= 0; k--) begin
      if (ack_queue[k].tracker >= WRITE_BASE) begin
        ack_queue.delete(k);
      end
    end
    @(posedge clk);
    #1;
    in_all_link_down = 1'b1;
    in_tk_link_abort = 1'b1;
  endtask

  task automatic link_reset_end();
    int unsigned start;
    start = cycle;
    while (!tk_in_link_clean && cycle - start < FLOW_LIMIT) begin
      @(posedge clk);
    end
    if (!tk_in_link_clean) begin
      fail("bridge trackers still busy long after the link reset");
    end
    @(posedge clk);
    #1;
    in_tk_link_abort = 1'b0;
    in_all_link_down = 1'b0;
  endtask

  task automatic flow_link_write(int unsigned t, mkc_tag_t tag, link_phase_e phase);
    mkc_line_addr_t   line;
    mkc_hn_way_t      way;
    mkc_hn_presence_t holders;
    int unsigned      abort_time;
    text_t            memory;
    text_t            messages;
    text_t            updates;
    line    = fresh_line();
    way     = any_way();
    holders = (phase == LINK_SNOOPING_CLEAN) ? (agent(1) | agent(2)) : agent(3);
    default_plan(t);
    plan_snoop_dirty[t] = (phase != LINK_SNOOPING_CLEAN);
    plan_snoop_delay[t] = (phase inside {LINK_SNOOPING_DIRTY, LINK_SNOOPING_CLEAN}) ? 80 : 10;
    plan_ack[t]         = (phase inside {LINK_ACKNOWLEDGED, LINK_ABORTED_DIRTY});
    plan_commit[t]      = (phase == LINK_ACKNOWLEDGED);
    plan_send_data[t]   = (phase != LINK_SNOOPED_NO_DATA);
    plan_mem_latency[t] = 60;
    request(t, HN_OP_WR_PARTIAL, IO_PORT, tag, line, phase == LINK_WAITING);
    if (phase == LINK_WAITING) begin
      wait_cycles(30);
    end else if (phase == LINK_COMPLETED_CLEAN) begin
      lookup(t, 1'b0, way, '0, 1'b0, '0);
    end else begin
      lookup(t, 1'b1, way, holders, phase != LINK_SNOOPING_CLEAN, holders);
    end
    case (phase)
      LINK_SNOOPING_DIRTY, LINK_SNOOPING_CLEAN: wait_cycles(20);
      LINK_SNOOPED_NO_DATA: begin
        while (time_snoop_done[t] == 0) @(posedge clk);
        wait_cycles(10);
      end
      LINK_COMPLETED_DIRTY, LINK_COMPLETED_CLEAN: begin
        while (time_answer[t] == 0) @(posedge clk);
        wait_cycles(10);
      end
      LINK_ACKNOWLEDGED, LINK_ABORTED_DIRTY: begin
        while (memory_log[t].size() == 0) @(posedge clk);
      end
      default: ;
    endcase
    link_reset_begin();
    abort_time = cycle;
    if (tk_in_link_clean) begin
      fail("link clean while a bridge write is busy");
    end
    wait_free(t);
    link_reset_end();

    case (phase)
      LINK_WAITING: begin
        messages = texts(grant_of(IO_PORT, tag));
        check_free_window(t, "the link reset", abort_time, 8);
      end
      LINK_SNOOPING_DIRTY: begin
        // The dirty data moved by the snoop is written back, so the line keeps its contents.
        messages = texts(grant_of(IO_PORT, tag));
        updates  = texts(update_of(line, way, '0, 1'b0));
        memory   = texts(write_of(line, 1'b1, 1'b0, 1'b0));
        check_end(t, "free after B of the old line", time_write_done[t]);
      end
      LINK_SNOOPING_CLEAN: begin
        messages = texts(grant_of(IO_PORT, tag));
        updates  = texts(update_of(line, way, '0, 1'b0));
        check_free_window(t, "the last response", time_snoop_done[t], 10);
      end
      LINK_SNOOPED_NO_DATA: begin
        messages = texts(grant_of(IO_PORT, tag));
        updates  = texts(update_of(line, way, '0, 1'b0));
        memory   = texts(write_of(line, 1'b1, 1'b0, 1'b0));
        check_end(t, "free after B of the old line", time_write_done[t]);
      end
      LINK_COMPLETED_DIRTY, LINK_ABORTED_DIRTY: begin
        messages = texts(grant_of(IO_PORT, tag), completion_of(FAB_OK));
        updates  = texts(update_of(line, way, '0, 1'b0));
        memory   = texts(write_of(line, 1'b1, 1'b0, 1'b0));
        check_end(t, "free after B of the old line", time_write_done[t]);
      end
      LINK_COMPLETED_CLEAN: begin
        messages = texts(grant_of(IO_PORT, tag), completion_of(FAB_OK));
        check_free_window(t, "the link reset", abort_time, 8);
      end
      default: begin
        messages = texts(grant_of(IO_PORT, tag), completion_of(FAB_OK));
        updates  = texts(update_of(line, way, '0, 1'b0));
        memory   = texts(write_of(line, 1'b0, 1'b1, 1'b0));
        check_end(t, "free after B of the committed line", time_write_done[t]);
      end
    endcase
    check_logs(t, memory, messages, updates, texts());
  endtask

  task automatic flow_link_read(int unsigned t, mkc_tag_t tag, bit waiting);
    mkc_line_addr_t line;
    int unsigned    abort_time;
    line = fresh_line();
    default_plan(t);
    plan_mem_latency[t] = 60;
    request(t, HN_OP_RD_NOSNOOP, IO_PORT, tag, line, waiting);
    if (!waiting) begin
      lookup(t, 1'b0, any_way(), '0, 1'b0, '0);
      while (memory_log[t].size() == 0) @(posedge clk);
    end
    wait_cycles(5);
    link_reset_begin();
    abort_time = cycle;
    wait_free(t);
    link_reset_end();
    check_no_flits(t);
    check_logs(t, waiting ? texts() : texts(read_of(line)), texts(), texts(), texts());
    if (waiting) begin
      check_free_window(t, "the link reset", abort_time, 8);
    end else begin
      check_free_window(t, "the last R beat", time_read_done[t], 10);
    end
  endtask

  // CONCURRENT FLOWS
  // Home flows on trackers 0 to 3 and bridge writes on the first four write trackers, started
  // together, so the picks, the shared channels and the one-per-cycle events interleave.

  // Only trackers below the eviction tracker count evict, each with an eviction tracker of its
  // own. With one CPU port the flows that need another agent are replaced by the others.
  localparam int unsigned SOLO_PICKS[10] = '{0, 4, 7, 9, 12, 13, 14, 16, 17, 18};

  task automatic random_home_flow(int unsigned t);
    int unsigned     p;
    int unsigned     pick;
    mkc_tag_t        tag;
    mkc_fab_status_e b_status;
    p        = $urandom_range(NUM_CPU_PORTS - 1);
    tag      = mkc_tag_t'($urandom);
    pick     = $urandom_range(18);
    b_status = ($urandom_range(7) == 0) ? FAB_DATA_ERR : FAB_OK;
    if (pick == 15 && t >= EVICT_TRACKERS) begin
      pick = 0;
    end
    if (SOLO && pick inside {1, 2, 3, 5, 6, 8, 10, 11}) begin
      pick = SOLO_PICKS[$urandom_range(9)];
    end
    case (pick)
      0:  flow_read_shared_alone(t, p, tag);
      1:  flow_read_shared_owner(t, p, tag, 1'b1, b_status);
      2:  flow_read_shared_owner(t, p, tag, 1'b0, FAB_OK);
      3:  flow_read_shared_shared(t, p, tag);
      4:  flow_read_unique_miss(t, p, tag);
      5:  flow_read_unique_shared(t, p, tag, $urandom_range(1));
      6:  flow_read_unique_owner(t, p, tag, $urandom_range(1));
      7:  flow_clean_unique_holder(t, p, tag, !SOLO && $urandom_range(1));
      8:  flow_clean_unique_nonholder(t, p, tag);
      9:  flow_write_back_holder(t, p, tag, b_status);
      10: flow_evict_holder(t, p, tag);
      11: flow_give_up_nonholder(t, p, tag, HN_OP_WRITE_BACK, 1'b1);
      12: flow_snapshot_owner(t, tag, $urandom_range(1));
      13: flow_bridge_read(t, tag, HN_OP_RD_SNAPSHOT);
      14: flow_bridge_read(t, tag, HN_OP_RD_NOSNOOP);
      15: flow_eviction(t, p, tag, t, $urandom_range(1), b_status);
      16: flow_read_errors(t, p, tag, FAB_DATA_ERR, $urandom_range(1));
      17: flow_bridge_read_errors(t, tag, HN_OP_RD_NOSNOOP, FAB_NONDATA_ERR, $urandom_range(1));
      default: flow_give_up_nonholder(t, p, tag, HN_OP_EVICT, 1'b0);
    endcase
  endtask

  task automatic random_write_flow(int unsigned t);
    mkc_tag_t         tag;
    mkc_hn_presence_t holders;
    bit               exclusive;
    mkc_hn_op_e       op;
    tag       = mkc_tag_t'($urandom_range(63));
    exclusive = $urandom_range(1);
    holders   = exclusive ? agent($urandom_range(NUM_CPU_PORTS - 1)) :
                (mkc_hn_presence_t'($urandom) & AGENTS);
    case ($urandom_range(2))
      0:       op = HN_OP_WR_FULL;
      1:       op = HN_OP_WR_PARTIAL;
      default: op = HN_OP_WR_NOSNOOP;
    endcase
    flow_bridge_write(t, tag, op, holders, exclusive && holders != '0,
                      exclusive && holders != '0 && op != HN_OP_WR_NOSNOOP && $urandom_range(1),
                      $urandom_range(1), $urandom_range(3) == 0,
                      ($urandom_range(7) == 0) ? FAB_DATA_ERR : FAB_OK);
  endtask
