class mkc_sys_cache_line;
  longint         line;
  mkc_sys_state_e state = LINE_I;
  line_data_t     data;
  line_poison_t   poison;
  bit             busy;        // a request is outstanding on the line
  bit             giving_up;   // the request is a WriteBack or Evict
  int             version = -1;
  mkc_tb_line_op  writer;
endclass

class mkc_sys_txn;
  int          tag;
  mkc_chi_op_e opcode;
  longint      line;
  int          slice;
  longint      sent_cycle;
endclass

class mkc_sys_rsp_item;
  mkc_chi_rsp_t    message;
  longint          due;
  mkc_sys_txn      ends;       // an acknowledge frees this transaction's tag
  int              data_index = -1;
endclass

class mkc_sys_dat_item;
  mkc_chi_wdat_t header;
  line_data_t    data;
  line_poison_t  poison;
  bit            released;
endclass

// One data line a flag covers, waiting for the observer to read it
class mkc_sys_dep_check;
  mkc_tb_line_op flag;
  mkc_tb_line_op data_op;
endclass

// A CPU cache on one caching port of every home. The random agent loads, upgrades, stores,
// writes back and evicts; the observer polls flags and then reads the data behind them.
class mkc_sys_agent;
  mkc_sys_config     cfg;
  mkc_sys_board      board;
  int                port;
  bit                observer;
  string             name;

  mkc_sys_cache_line lines[longint];
  mkc_sys_txn        txns[int];
  int                free_tags[$];
  int                refusals[MAX_SLICES][$];
  int                grant_count[MAX_SLICES];
  mkc_sys_txn        resend_queue[MAX_SLICES][$];
  mkc_sys_txn        request_queue[MAX_SLICES][$];
  mkc_sys_rsp_item   rsp_queue[MAX_SLICES][$];
  mkc_sys_dat_item   dat_queue[MAX_SLICES][$];
  int                home_credits[MAX_SLICES][3];
  int                home_credits_seen[MAX_SLICES][3];
  int                owed[MAX_SLICES][3];
  mkc_sys_cpu_out_t  out[MAX_SLICES];

  // address sets
  longint            readable[$];   // lines the agent only reads
  longint            writable[$];   // lines the agent may store to
  bit                is_writable[longint];
  bit                active;
  longint            preload[$];    // lines to read once, in order

  // observer
  longint            flag_lines[$];
  bit                flag_checked[int];
  mkc_sys_dep_check  dep_checks[$];
  int                flags_seen;
  int                deps_checked;

  // statistics
  int                requests;
  int                retries;
  int                snoops;
  int                snoop_data;
  int                stores;
  int                fills;

  function new(mkc_sys_config config_value, mkc_sys_board board_value, int port_value,
               bit observer_value);
    cfg      = config_value;
    board    = board_value;
    port     = port_value;
    observer = observer_value;
    name     = $sformatf("%s %0d", observer ? "observer" : "agent", port);
    reset();
  endfunction

  function void reset();
    lines.delete();
    txns.delete();
    free_tags.delete();
    for (int tag = 0; tag < SYS_AGENT_TAGS; tag++) free_tags.push_back(tag);
    for (int slice = 0; slice < MAX_SLICES; slice++) begin
      refusals[slice].delete();
      grant_count[slice] = 0;
      resend_queue[slice].delete();
      request_queue[slice].delete();
      rsp_queue[slice].delete();
      dat_queue[slice].delete();
      for (int channel = 0; channel < 3; channel++) begin
        home_credits[slice][channel] = 0;
        home_credits_seen[slice][channel] = 0;
        owed[slice][channel] = SYS_HOME_CREDITS;
      end
      out[slice] = '{default: '0};
    end
  endfunction

  function void add_writable(longint line);
    writable.push_back(line);
    is_writable[line] = 1;
  endfunction

  function mkc_sys_cache_line entry(longint line);
    if (!lines.exists(line)) begin
      mkc_sys_cache_line created = new();
      created.line = line;
      lines[line] = created;
    end
    return lines[line];
  endfunction

  function mkc_sys_state_e state_of(longint line);
    return lines.exists(line) ? lines[line].state : LINE_I;
  endfunction

  function int held();
    int count = 0;
    foreach (lines[line]) if (lines[line].state != LINE_I) count++;
    return count;
  endfunction

  // RECEIVE
  function void step(longint now, mkc_sys_cpu_in_t wires[MAX_SLICES]);
    for (int slice = 0; slice < cfg.num_slices; slice++) begin
      for (int channel = 0; channel < 3; channel++) begin
        home_credits[slice][channel] += wires[slice].credit[channel];
        home_credits_seen[slice][channel] += wires[slice].credit[channel];
      end
      if (wires[slice].req_valid) begin
        owed[slice][0]++;
        receive_request(slice, wires[slice].req, now);
      end
      if (wires[slice].rsp_valid) begin
        owed[slice][1]++;
        receive_response(slice, wires[slice].rsp, now);
      end
      if (wires[slice].dat_valid) begin
        owed[slice][2]++;
        receive_data(slice, wires[slice].dat, wires[slice].dat_data, wires[slice].dat_poison, now);
      end
    end
    if (active) begin
      if (observer) observe(now);
      else if (preload.size() > 0) load_next(now);
      else if (mkc_tb_percent(cfg.agent_percent)) act(now);
    end
  endfunction

  function void receive_request(int slice, mkc_chi_rxreq_t message, longint now);
    if (int'(message.slice) != slice)
      mkc_tb_error($sformatf("%s: home %0d request carries slice %0d", name, slice, message.slice));
    case (message.kind)
      CHI_SNP_SHARED, CHI_SNP_UNIQUE, CHI_SNP_ONCE: receive_snoop(slice, message, now);
      CHI_DBGRANT: begin
        int tag = int'(message.id[7:0]);
        mkc_sys_txn txn;
        mkc_sys_dat_item item;
        if (!txns.exists(tag) || txns[tag].opcode != CHI_WRITE_BACK || txns[tag].slice != slice) begin
          mkc_tb_error($sformatf("%s: home %0d data-buffer grant for tag %0d with no WriteBack",
                                 name, slice, tag));
          return;
        end
        txn = txns[tag];
        item = new();
        item.header.kind = CHI_WB_DATA;
        item.header.slice = mkc_slice_t'(slice);
        item.header.id = mkc_hn_id_t'(tag);
        item.header.beat = 1'b0;
        item.header.last = 1'b1;
        item.data = lines[txn.line].data;
        item.poison = lines[txn.line].poison;
        item.released = 1;
        dat_queue[slice].push_back(item);
      end
      CHI_CREDIT_GRANT: begin
        if (refusals[slice].size() > 0) queue_resend(slice, refusals[slice].pop_front());
        else grant_count[slice]++;
      end
      default: mkc_tb_error($sformatf("%s: home %0d request kind %0d", name, slice, message.kind));
    endcase
  endfunction

  function void queue_resend(int slice, int tag);
    if (!txns.exists(tag)) begin
      mkc_tb_error($sformatf("%s: credit grant from home %0d for unknown tag %0d", name, slice, tag
                   ));
      return;
    end
    resend_queue[slice].push_back(txns[tag]);
  endfunction

  // The state changes when the snoop arrives, and the answer leaves 10 to 30 cycles later.
  function void receive_snoop(int slice, mkc_chi_rxreq_t message, longint now);
    longint line = longint'(message.line_addr);
    mkc_sys_cache_line held_line = lines.exists(line) ? lines[line] : null;
    mkc_sys_rsp_item item = new();
    bit shared = 0;
    bit with_data = 0;
    snoops++;
    if (mkc_tb_slice(line, cfg.num_slices) != slice)
      mkc_tb_error($sformatf("%s: home %0d snooped line 0x%0h of another slice", name, slice, line
                   ));
    if (held_line != null && held_line.state != LINE_I) begin
      with_data = held_line.state == LINE_UD;
      case (message.kind)
        CHI_SNP_SHARED: begin
          if (held_line.giving_up) held_line.state = LINE_I;
          else held_line.state = LINE_S;
        end
        CHI_SNP_UNIQUE: held_line.state = LINE_I;
        default: ;
      endcase
      shared = held_line.state != LINE_I;
    end
    item.message.kind   = CHI_SNOOP_RESP;
    item.message.shared = shared;
    item.message.data   = with_data;
    item.message.slice  = mkc_slice_t'(slice);
    item.message.id     = message.id;
    item.due = now + mkc_tb_range(cfg.snoop_delay_min, cfg.snoop_delay_max);
    if (with_data) begin
      mkc_sys_dat_item data_item = new();
      data_item.header.kind = CHI_SNOOP_DATA;
      data_item.header.slice = mkc_slice_t'(slice);
      data_item.header.id = message.id;
      data_item.header.beat = 1'b0;
      data_item.header.last = 1'b1;
      data_item.data = held_line.data;
      data_item.poison = held_line.poison;
      dat_queue[slice].push_back(data_item);
      item.data_index = 1;
      snoop_data++;
      board.check_value($sformatf("%s snoop data", name), line, held_line.data);
    end
    rsp_queue[slice].push_back(item);
  endfunction

  function void receive_response(int slice, mkc_chi_rxrsp_t message, longint now);
    int tag = int'(message.tag);
    mkc_sys_txn txn;
    if (int'(message.slice) != slice)
      mkc_tb_error($sformatf("%s: home %0d response carries slice %0d", name, slice, message.slice
                   ));
    if (!txns.exists(tag) || txns[tag].slice != slice) begin
      mkc_tb_error($sformatf("%s: home %0d response for tag %0d with no request", name, slice, tag
                   ));
      return;
    end
    txn = txns[tag];
    if (message.kind == FAB_RETRY) begin
      retries++;
      if (grant_count[slice] > 0) begin
        grant_count[slice]--;
        queue_resend(slice, tag);
      end else begin
        refusals[slice].push_back(tag);
      end
      return;
    end
    case (txn.opcode)
      CHI_CLEAN_UNIQUE: begin
        mkc_sys_cache_line held_line = lines[txn.line];
        if (held_line.state != LINE_S)
          mkc_tb_error($sformatf(
                       "%s: CleanUnique of line 0x%0h completed for a non-holder", name, txn.line));
        if (message.status != FAB_NONDATA_ERR) held_line.state = LINE_UC;
        acknowledge(slice, txn);
      end
      CHI_WRITE_BACK, CHI_EVICT: begin
        lines.delete(txn.line);
        finish(txn);
      end
      default: begin
        mkc_tb_error($sformatf(
                     "%s: home %0d completion for a read of line 0x%0h", name, slice, txn.line));
      end
    endcase
  endfunction

  function void receive_data(int slice, mkc_chi_rdat_t header, line_data_t data,
                             line_poison_t poison, longint now);
    int tag = int'(header.tag);
    mkc_sys_txn txn;
    mkc_sys_cache_line held_line;
    if (int'(header.slice) != slice)
      mkc_tb_error($sformatf("%s: home %0d data carries slice %0d", name, slice, header.slice));
    if (!txns.exists(tag) || txns[tag].slice != slice || txns[tag].opcode > CHI_CLEAN_UNIQUE) begin
      mkc_tb_error($sformatf("%s: home %0d read data for tag %0d with no read", name, slice, tag));
      return;
    end
    txn = txns[tag];
    held_line = entry(txn.line);
    if (header.status == FAB_NONDATA_ERR) begin
      held_line.state = LINE_I;
    end else begin
      mkc_sys_version current = board.latest(txn.line);
      if (header.status == FAB_OK) board.check_value(name, txn.line, data);
      if (txn.opcode == CHI_READ_SHARED && header.state == CHI_STATE_UD)
        mkc_tb_error($sformatf("%s: ReadShared of line 0x%0h granted UD", name, txn.line));
      if (txn.opcode != CHI_READ_SHARED && header.state == CHI_STATE_S)
        mkc_tb_error($sformatf("%s: %s of line 0x%0h granted S", name, txn.opcode.name(), txn.line
                     ));
      held_line.state   = (header.state == CHI_STATE_S) ? LINE_S :
          (header.state == CHI_STATE_UC) ? LINE_UC : LINE_UD;
      held_line.data    = data;
      held_line.poison  = poison;
      held_line.version = current.index;
      held_line.writer  = current.writer;
      fills++;
    end
    acknowledge(slice, txn);
    if (observer && held_line.state != LINE_I) examine(held_line);
  endfunction

  function void acknowledge(int slice, mkc_sys_txn txn);
    mkc_sys_rsp_item item = new();
    item.message.kind   = CHI_COMP_ACK;
    item.message.shared = 1'b0;
    item.message.data   = 1'b0;
    item.message.slice  = mkc_slice_t'(slice);
    item.message.id     = mkc_hn_id_t'(txn.tag);
    item.due  = 0;
    item.ends = txn;
    rsp_queue[slice].push_back(item);
  endfunction

  function void finish(mkc_sys_txn txn);
    if (lines.exists(txn.line)) begin
      lines[txn.line].busy = 0;
      lines[txn.line].giving_up = 0;
    end
    txns.delete(txn.tag);
    free_tags.push_back(txn.tag);
  endfunction

  // REQUESTS
  function bit can_request();
    return txns.size() < cfg.agent_outstanding && free_tags.size() > 0;
  endfunction

  function void request(longint line, mkc_chi_op_e opcode, longint now);
    mkc_sys_txn txn = new();
    mkc_sys_cache_line held_line = entry(line);
    txn.tag        = free_tags.pop_front();
    txn.opcode     = opcode;
    txn.line       = line;
    txn.slice      = mkc_tb_slice(line, cfg.num_slices);
    txn.sent_cycle = now;
    txns[txn.tag]  = txn;
    held_line.busy = 1;
    held_line.giving_up = opcode == CHI_WRITE_BACK || opcode == CHI_EVICT;
    request_queue[txn.slice].push_back(txn);
    requests++;
  endfunction

  function void give_up(mkc_sys_cache_line held_line, longint now);
    request(held_line.line, held_line.state == LINE_UD ? CHI_WRITE_BACK : CHI_EVICT, now);
  endfunction

  function void load_next(longint now);
    while (preload.size() > 0 && can_request()) begin
      longint line = preload.pop_front();
      if (state_of(line) == LINE_I && !(lines.exists(line) && lines[line].busy))
        request(line, CHI_READ_SHARED, now);
    end
  endfunction

  function void act(longint now);
    longint line;
    mkc_sys_cache_line held_line;
    int choice = $urandom_range(99);
    if (!can_request()) return;
    if (held() > cfg.agent_capacity) begin
      foreach (lines[candidate]) begin
        if (lines[candidate].state != LINE_I && !lines[candidate].busy && mkc_tb_percent(30)) begin
          give_up(lines[candidate], now);
          return;
        end
      end
    end
    if (writable.size() > 0 && (readable.size() == 0 || choice < 50))
      line = writable[$urandom_range(writable.size()-1)];
    else if (readable.size() > 0) line = readable[$urandom_range(readable.size()-1)];
    else return;
    held_line = entry(line);
    if (held_line.busy) return;
    choice = $urandom_range(99);
    case (held_line.state)
      LINE_I: request(line, (choice < 60) ? CHI_READ_SHARED : CHI_READ_UNIQUE, now);
      LINE_S: begin
        if (is_writable.exists(line) && choice < 50) request(line, CHI_CLEAN_UNIQUE, now);
        else if (choice < 80) give_up(held_line, now);
      end
      default: begin
        if (is_writable.exists(line) && choice < 60) store(held_line, now);
        else give_up(held_line, now);
      end
    endcase
  endfunction

  function void store(mkc_sys_cache_line held_line, longint now);
    held_line.data  = mkc_tb_random_line();
    held_line.state = LINE_UD;
    board.cpu_store(held_line.line, held_line.data, now);
    stores++;
  endfunction

  // OBSERVER
  function void observe(longint now);
    mkc_sys_dep_check check;
    int position = 0;

    // data behind flags already seen
    while (position < dep_checks.size()) begin
      mkc_sys_cache_line held_line;
      check = dep_checks[position];
      held_line = lines.exists(check.data_op.line_addr) ? lines[check.data_op.line_addr] : null;
      if (held_line != null && held_line.state != LINE_I && !held_line.busy) begin
        check_dep(check, held_line);
        dep_checks.delete(position);
        continue;
      end
      if ((held_line == null || !held_line.busy) && can_request())
        request(check.data_op.line_addr, CHI_READ_SHARED, now);
      position++;
    end

    // drop a cached line now and then, so flags and data are fetched again
    if (mkc_tb_percent(cfg.observer_evict_percent) && can_request()) begin
      foreach (lines[line]) begin
        if (lines[line].state != LINE_I && !lines[line].busy && mkc_tb_percent(20)) begin
          give_up(lines[line], now);
          break;
        end
      end
    end

    if (flag_lines.size() > 0 && mkc_tb_percent(cfg.observer_percent)) begin
      longint line = flag_lines[$urandom_range(flag_lines.size()-1)];
      mkc_sys_cache_line held_line = entry(line);
      if (held_line.busy) return;
      if (held_line.state != LINE_I) examine(held_line);
      else if (can_request()) request(line, CHI_READ_SHARED, now);
    end
  endfunction

  // A flag value names the flag write that made it, and with it the data written before it.
  function void examine(mkc_sys_cache_line held_line);
    mkc_tb_line_op flag = held_line.writer;
    if (flag == null || flag.burst == null || !flag.burst.is_flag) begin
      foreach (dep_checks[position]) begin
        if (dep_checks[position].data_op.line_addr == held_line.line) begin
          check_dep(dep_checks[position], held_line);
          dep_checks.delete(position);
          break;
        end
      end
      return;
    end
    if (flag_checked.exists(flag.uid)) return;
    flag_checked[flag.uid] = 1;
    flags_seen++;
    foreach (flag.burst.flag_deps[position]) begin
      mkc_sys_dep_check check = new();
      check.flag    = flag;
      check.data_op = flag.burst.flag_deps[position];
      dep_checks.push_back(check);
    end
  endfunction

  // The data line must hold the write made before the flag, or a later one.
  function void check_dep(mkc_sys_dep_check check, mkc_sys_cache_line held_line);
    deps_checked++;
    if (check.data_op.version < 0) begin
      mkc_tb_error($sformatf(
                   "%s saw %s set, but %s written before it is not visible",
                   name,
                   check.flag.describe(),
                   check.data_op.describe()
                   ));
    end else if (held_line.version < check.data_op.version) begin
      mkc_tb_error($sformatf(
                   "%s saw %s set, then read line 0x%0h at version %0d, older than %s (version %0d)",
                   name,
                   check.flag.describe(),
                   held_line.line,
                   held_line.version,
                   check.data_op.describe(),
                   check.data_op.version
                   ));
    end
  endfunction

  // DRIVE
  function void advance(longint next);
    for (int slice = 0; slice < MAX_SLICES; slice++) begin
      out[slice] = '{default: '0};
      if (slice >= cfg.num_slices) continue;

      // request: resends first, on the credit reserved for them
      if (resend_queue[slice].size() > 0) begin
        mkc_sys_txn txn = resend_queue[slice].pop_front();
        out[slice].req_valid = 1'b1;
        out[slice].req = make_request(txn, 1'b1);
      end else if (request_queue[slice].size() > 0 && home_credits[slice][0] > 0) begin
        mkc_sys_txn txn = request_queue[slice].pop_front();
        home_credits[slice][0]--;
        txn.sent_cycle = next;
        out[slice].req_valid = 1'b1;
        out[slice].req = make_request(txn, 1'b0);
      end

      // response
      if (home_credits[slice][1] > 0) begin
        foreach (rsp_queue[slice][position]) begin
          mkc_sys_rsp_item item = rsp_queue[slice][position];
          if (item.due > next) continue;
          home_credits[slice][1]--;
          out[slice].rsp_valid = 1'b1;
          out[slice].rsp = item.message;
          if (item.ends != null) finish(item.ends);
          if (item.data_index >= 0) release_snoop_data(slice, item.message.id);
          rsp_queue[slice].delete(position);
          break;
        end
      end

      // data
      if (home_credits[slice][2] > 0 && dat_queue[slice].size() > 0 && dat_queue[slice][0].released
          ) begin
        mkc_sys_dat_item item = dat_queue[slice].pop_front();
        home_credits[slice][2]--;
        out[slice].dat_valid  = 1'b1;
        out[slice].dat        = item.header;
        out[slice].dat_data   = item.data;
        out[slice].dat_poison = item.poison;
      end

      for (int channel = 0; channel < 3; channel++) begin
        if (owed[slice][channel] > 0) begin
          out[slice].credit[channel] = 1'b1;
          owed[slice][channel]--;
        end
      end
    end
  endfunction

  function void release_snoop_data(int slice, mkc_hn_id_t id);
    foreach (dat_queue[slice][position]) begin
      if (!dat_queue[slice][position].released && dat_queue[slice][position].header.kind ==
          CHI_SNOOP_DATA && dat_queue[slice][position].header.id == id) begin
        dat_queue[slice][position].released = 1;
        return;
      end
    end
  endfunction

  function mkc_chi_req_t make_request(mkc_sys_txn txn, bit reserved);
    mkc_chi_req_t req;
    req.opcode    = txn.opcode;
    req.reserved  = reserved;
    req.slice     = mkc_slice_t'(txn.slice);
    req.tag       = mkc_tag_t'(txn.tag);
    req.line_addr = mkc_line_addr_t'(txn.line);
    return req;
  endfunction

  function bit idle();
    if (txns.size() > 0 || dep_checks.size() > 0 || preload.size() > 0) return 0;
    for (int slice = 0; slice < MAX_SLICES; slice++) begin
      if (rsp_queue[slice].size() > 0 || dat_queue[slice].size() > 0) return 0;
    end
    return 1;
  endfunction

  function void dump_state();
    mkc_tb_note($sformatf(
                "%s: %0d requests open, %0d lines held, %0d flag checks waiting",
                name,
                txns.size(),
                held(),
                dep_checks.size()
                ));
    foreach (txns[tag]) begin
      mkc_tb_note($sformatf(
                  "  tag %0d %s line 0x%0h home %0d sent %0d",
                  tag,
                  txns[tag].opcode.name(),
                  txns[tag].line,
                  txns[tag].slice,
                  txns[tag].sent_cycle
                  ));
    end
  endfunction
endclass
