// One committed value of a line
class mkc_sys_version;
  int            index;
  line_data_t    data;
  mkc_tb_line_op writer;   // null for a CPU store or the initial contents
  longint        cycle;
endclass

// Line values in the order the homes make them visible, and the bridge's write line ops from
// AW acceptance to their acknowledge at the home.
class mkc_sys_board;
  mkc_sys_config cfg;
  mkc_sys_version versions[longint][$];

  // bridge port
  mkc_tb_line_op unsent_writes[longint][$];  // per line, AW order
  mkc_tb_line_op write_of_tag[int];
  mkc_tb_line_op stream_writes[MAX_STREAMS][$];
  longint        failure_cycle[MAX_STREAMS][$];
  longint        failure_age[MAX_STREAMS][$];
  mkc_tb_line_op bridge_commits[MAX_STREAMS][$];
  longint        commit_cycles[$];
  int            write_age;

  // home ports
  mkc_tb_line_op home_writes[MAX_SLICES][int][$];  // per slice and tag, oldest first
  bit            home_data_seen[MAX_SLICES][int][$];
  longint        home_reads[MAX_SLICES][int][$];
  mkc_tb_line_op home_commits[MAX_STREAMS][$];
  int            lines_committed;
  int            lines_aborted;
  int            cpu_stores;
  int            read_flits_checked;

  function new(mkc_sys_config config_value);
    cfg = config_value;
  endfunction

  // LINE VALUES
  function mkc_sys_version latest(longint line);
    if (!versions.exists(line)) begin
      mkc_sys_version first = new();
      first.index = 0;
      first.data  = mkc_tb_memory::initial_data(line);
      first.cycle = -1;
      versions[line].push_back(first);
    end
    return versions[line][versions[line].size()-1];
  endfunction

  function mkc_sys_version add_version(longint line, line_data_t data, mkc_tb_line_op writer,
                                       longint now);
    mkc_sys_version previous = latest(line);
    mkc_sys_version next = new();
    next.index  = previous.index + 1;
    next.data   = data;
    next.writer = writer;
    next.cycle  = now;
    versions[line].push_back(next);
    return next;
  endfunction

  function void cpu_store(longint line, line_data_t data, longint now);
    void'(add_version(line, data, null, now));
    cpu_stores++;
  endfunction

  // A value handed out now must be the line's latest.
  function void check_value(string who, longint line, line_data_t data);
    mkc_sys_version current = latest(line);
    if (data !== current.data) begin
      int match = -1;
      foreach (versions[line][position])
      if (versions[line][position].data === data) match = position;
      mkc_tb_error($sformatf(
                   "%s got line 0x%0h at %s (latest is version %0d)\n  seen     %h\n  expected %h",
                   who,
                   line,
                   match < 0 ? "a value it never had" : $sformatf(
                       "version %0d", match
                   ),
                   current.index,
                   data,
                   current.data
                   ));
    end
  endfunction

  // A bridge read may return any version from the one visible at its AR on.
  function bit value_since(longint line, line_data_t data, int oldest);
    void'(latest(line));
    foreach (versions[line][position]) begin
      if (position >= oldest && versions[line][position].data === data) return 1;
    end
    return 0;
  endfunction

  // BRIDGE PORT
  function void aw_accepted(mkc_tb_burst burst, longint now);
    burst.addr_cycle = now;
    foreach (burst.ops[position]) begin
      mkc_tb_line_op op = burst.ops[position];
      op.age = write_age++;
      unsent_writes[op.line_addr].push_back(op);
      if (op.stream < MAX_STREAMS) stream_writes[op.stream].push_back(op);
    end
  endfunction

  function void bridge_write_request(mkc_fab_req_t req, longint now);
    mkc_tb_line_op op;
    if (req.reserved) return;
    if (!unsent_writes.exists(req.line_addr) || unsent_writes[req.line_addr].size() == 0) begin
      mkc_tb_error($sformatf(
                   "bridge sent a write to line 0x%0h with no write line op", req.line_addr));
      return;
    end
    op = unsent_writes[req.line_addr].pop_front();
    op.tag       = int'(req.tag);
    op.slice     = int'(req.slice);
    op.req_cycle = now;
    write_of_tag[int'(req.tag)] = op;
    if (int'(req.slice) != mkc_tb_slice(req.line_addr, cfg.num_slices)) begin
      mkc_tb_error($sformatf("%s sent to slice %0d", op.describe(), req.slice));
    end
  endfunction

  function void bridge_completion(mkc_fab_rxrsp_t rsp, longint now);
    mkc_tb_line_op op;
    if (rsp.kind != FAB_COMPLETION || int'(rsp.tag) >= cfg.num_wr_trackers) return;
    if (!write_of_tag.exists(int'(rsp.tag))) return;
    op = write_of_tag[int'(rsp.tag)];
    op.cmp_cycle  = now;
    op.cmp_status = int'(rsp.status);
    if (rsp.status != FAB_OK && op.stream < MAX_STREAMS) begin
      failure_cycle[op.stream].push_back(now);
      failure_age[op.stream].push_back(op.age);
    end
  endfunction

  // Strict writes commit in age order, and none commits from F+4 after an older failure.
  function void bridge_ack(mkc_fab_ack_t ack, longint now);
    mkc_tb_line_op op;
    if (!write_of_tag.exists(int'(ack.tag))) begin
      mkc_tb_error($sformatf("acknowledge for write tag %0d with no request", ack.tag));
      return;
    end
    op = write_of_tag[int'(ack.tag)];
    write_of_tag.delete(int'(ack.tag));
    op.ack_cycle = now;
    if (!ack.commit) return;
    commit_cycles.push_back(now);
    if (op.stream >= MAX_STREAMS) return;
    bridge_commits[op.stream].push_back(op);
    foreach (failure_cycle[op.stream][position]) begin
      if (failure_age[op.stream][position] < op.age && now >= failure_cycle[op.stream][position] + 4)
        mkc_tb_error($sformatf(
                     "%s committed in cycle %0d after an older write failed in cycle %0d",
                     op.describe(),
                     now,
                     failure_cycle[op.stream][position]
                     ));
    end
    if (op.relaxed) return;
    foreach (stream_writes[op.stream][position]) begin
      mkc_tb_line_op older = stream_writes[op.stream][position];
      if (older.age >= op.age) break;
      if (older.ack_cycle < 0 || older.ack_cycle >= now) begin
        mkc_tb_error(
            $sformatf(
            "%s committed in cycle %0d ahead of older %s", op.describe(), now, older.describe()));
        break;
      end
    end
    while (stream_writes[op.stream].size() > 0 && stream_writes[op.stream][0].ack_cycle >= 0 &&
           stream_writes[op.stream][0].ack_cycle < now)
    void'(stream_writes[op.stream].pop_front());
  endfunction

  // HOME PORTS
  function void home_write_request(int slice, mkc_fab_req_t req, longint now);
    mkc_tb_line_op op;
    if (req.reserved) return;
    if (!write_of_tag.exists(int'(req.tag))) begin
      mkc_tb_error($sformatf("home %0d got write tag %0d that the bridge never sent", slice, req.tag
                   ));
      return;
    end
    op = write_of_tag[int'(req.tag)];
    if (op.line_addr != longint'(req.line_addr) || op.slice != slice) begin
      mkc_tb_error($sformatf(
                   "home %0d got write tag %0d line 0x%0h, sent as %s",
                   slice,
                   req.tag,
                   req.line_addr,
                   op.describe()
                   ));
    end
    home_writes[slice][int'(req.tag)].push_back(op);
    home_data_seen[slice][int'(req.tag)].push_back(0);
  endfunction

  function void home_write_data(int slice, mkc_fab_wdat_t dat, line_data_t data, line_mask_t mask,
                                longint now);
    int tag = int'(dat.tag);
    mkc_tb_line_op op;
    int position = -1;
    if (home_writes[slice].exists(tag)) begin
      foreach (home_data_seen[slice][tag][index]) begin
        if (!home_data_seen[slice][tag][index]) begin
          position = index;
          break;
        end
      end
    end
    if (position < 0) begin
      mkc_tb_error($sformatf("home %0d got write data for tag %0d with no request", slice, tag));
      return;
    end
    home_data_seen[slice][tag][position] = 1;
    op = home_writes[slice][tag][position];
    op.data_cycle = now;
    if (mask !== op.mask || !mkc_tb_masked_equal(data, op.data, op.mask)) begin
      mkc_tb_error($sformatf(
                   "home %0d got data for %s that differs from its W beats", slice, op.describe()));
    end
  endfunction

  // The write becomes visible at its home when the commit acknowledge arrives.
  function void home_ack(int slice, mkc_fab_ack_t ack, longint now);
    int tag = int'(ack.tag);
    mkc_tb_line_op op;
    mkc_sys_version version;
    if (!home_writes[slice].exists(tag) || home_writes[slice][tag].size() == 0) begin
      mkc_tb_error($sformatf("home %0d got an acknowledge for tag %0d with no write", slice, tag));
      return;
    end
    op = home_writes[slice][tag].pop_front();
    void'(home_data_seen[slice][tag].pop_front());
    if (!ack.commit) begin
      op.aborted = 1;
      lines_aborted++;
      return;
    end
    version = add_version(op.line_addr, mkc_sys_merge(latest(op.line_addr).data, op.data, op.mask),
                          op, now);
    op.committed = 1;
    op.version   = version.index;
    lines_committed++;
    if (op.stream < MAX_STREAMS) home_commits[op.stream].push_back(op);
  endfunction

  function void home_read_request(int slice, mkc_fab_req_t req);
    if (req.reserved) return;
    if (int'(req.slice) != slice || mkc_tb_slice(req.line_addr, cfg.num_slices) != slice) begin
      mkc_tb_error(
          $sformatf(
          "home %0d got a read of line 0x%0h for slice %0d", slice, req.line_addr, req.slice));
    end
    home_reads[slice][int'(req.tag)].push_back(longint'(req.line_addr));
  endfunction

  // Read data leaving a home is the line's latest value, or an error from memory.
  function void home_read_data(int slice, mkc_fab_rdat_t dat, line_data_t data,
                               line_poison_t poison);
    int tag = int'(dat.tag);
    longint line;
    mkc_sys_mem_error_e kind;
    if (!home_reads[slice].exists(tag) || home_reads[slice][tag].size() == 0) begin
      mkc_tb_error($sformatf("home %0d sent read data for tag %0d with no read", slice, tag));
      return;
    end
    line = home_reads[slice][tag].pop_front();
    kind = mkc_sys_error_kind(line);
    read_flits_checked++;
    if (kind == MEM_READ_SLVERR) begin
      if (dat.status != FAB_DATA_ERR)
        mkc_tb_error(
            $sformatf(
            "home %0d read of line 0x%0h status %0d, memory said SLVERR", slice, line, dat.status));
      return;
    end
    if (dat.status != FAB_OK) begin
      mkc_tb_error($sformatf("home %0d read of line 0x%0h status %0d", slice, line, dat.status));
      return;
    end
    if (poison !== ((kind == MEM_READ_POISON) ? mkc_sys_error_poison(line) : '0)) begin
      mkc_tb_error($sformatf("home %0d read of line 0x%0h poison %h", slice, line, poison));
    end
    check_value($sformatf("bridge read at home %0d", slice), line, data);
  endfunction

  // Within each stream the homes apply commits in the bridge's commit order.
  function void final_check();
    for (int stream = 0; stream < MAX_STREAMS; stream++) begin
      if (home_commits[stream].size() != bridge_commits[stream].size()) begin
        mkc_tb_error($sformatf(
                     "stream %0d: %0d commits sent, %0d applied at the homes",
                     stream,
                     bridge_commits[stream].size(),
                     home_commits[stream].size()
                     ));
        continue;
      end
      foreach (home_commits[stream][position]) begin
        if (home_commits[stream][position] != bridge_commits[stream][position]) begin
          mkc_tb_error($sformatf(
                       "stream %0d: commit %0d applied as %s, sent as %s",
                       stream,
                       position,
                       home_commits[stream][position].describe(),
                       bridge_commits[stream][position].describe()
                       ));
          break;
        end
      end
    end
    foreach (unsent_writes[line]) begin
      if (unsent_writes[line].size() > 0)
        mkc_tb_error($sformatf("%s never reached the fabric", unsent_writes[line][0].describe()));
    end
  endfunction
endclass
