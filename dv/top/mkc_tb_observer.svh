typedef class mkc_tb_ref_model;

class mkc_tb_observer;
  mkc_tb_config    cfg;
  mkc_tb_memory    memory;
  mkc_tb_ref_model ref_model;
  longint       flag_lines[$];
  longint       last_flag_age[longint];
  int           checked_version[longint];
  int           polls;
  int           flags_checked;
  mkc_tb_line_op waiting_flag[$];     // CPU reads of data lines that wait out a block
  mkc_tb_line_op waiting_data[$];
  int           deps_excused;

  function new(mkc_tb_config config_value, mkc_tb_memory memory_value);
    cfg    = config_value;
    memory = memory_value;
  endfunction

  function void add_flag_line(longint line);
    foreach (flag_lines[position]) if (flag_lines[position] == line) return;
    flag_lines.push_back(line);
  endfunction

  function void step(longint now);
    recheck_waiting();
    if (flag_lines.size() == 0 || !mkc_tb_percent(cfg.cpu_poll_percent)) return;
    poll(flag_lines[$urandom_range(flag_lines.size()-1)], now);
  endfunction

  function void sweep(longint now);
    recheck_waiting();
    foreach (flag_lines[position]) poll(flag_lines[position], now);
  endfunction

  function void poll(longint line, longint now);
    mkc_tb_line_state state = memory.get(line);
    mkc_tb_version    version;
    mkc_tb_line_op    flag;
    polls++;
    if (state.blocked) return;
    version = state.current();
    flag    = version.writer;
    if (flag == null || flag.burst == null || !flag.burst.is_flag) return;
    if (last_flag_age.exists(line) && last_flag_age[line] > flag.age) begin
      mkc_tb_error($sformatf(
                   "flag line 0x%0h went back from a newer flag to %s", line, flag.describe()));
    end
    last_flag_age[line] = flag.age;
    if (checked_version.exists(line) && checked_version[line] == version.index) return;
    checked_version[line] = version.index;
    flags_checked++;
    foreach (flag.burst.flag_deps[position]) check_data(flag, flag.burst.flag_deps[position]);
  endfunction

  // A CPU read of a blocked data line waits for the block to clear, so the check waits too.
  function void recheck_waiting();
    int position = 0;
    while (position < waiting_data.size()) begin
      if (memory.is_blocked(waiting_data[position].line_addr)) begin
        position++;
      end else begin
        mkc_tb_line_op flag    = waiting_flag[position];
        mkc_tb_line_op data_op = waiting_data[position];
        waiting_flag.delete(position);
        waiting_data.delete(position);
        check_data(flag, data_op);
      end
    end
  endfunction

  function void check_data(mkc_tb_line_op flag, mkc_tb_line_op data_op);
    mkc_tb_line_state state = memory.get(data_op.line_addr);
    line_data_t       visible = state.blocked ? state.saved : state.data;
    line_mask_t       overwritten = '0;
    if (data_op.version < 0 && lost_before_reenable(flag, data_op)) begin
      deps_excused++;
      return;
    end
    if (data_op.version < 0 && state.blocked) begin
      waiting_flag.push_back(flag);
      waiting_data.push_back(data_op);
      return;
    end
    if (data_op.version < 0) begin
      mkc_tb_error($sformatf(
                   "CPU sees %s but not %s written before it", flag.describe(), data_op.describe()
                   ));
      return;
    end
    foreach (state.versions[position]) begin
      if (state.versions[position].index > data_op.version)
        overwritten |= state.versions[position].mask;
    end
    if (!mkc_tb_masked_equal(visible, data_op.data, data_op.mask & ~overwritten)) begin
      mkc_tb_error($sformatf(
                   "CPU sees %s but line 0x%0h lacks the bytes of %s\n  seen     %h\n  expected %h",
                   flag.describe(),
                   data_op.line_addr,
                   data_op.describe(),
                   visible,
                   data_op.data
                   ));
    end
  endfunction

  // Software that re-enables a stream accepts that writes lost to the containment stay lost, so
  // a flag accepted after the re-enable may cover them. A flag of the same episode may not.
  function bit lost_before_reenable(mkc_tb_line_op flag, mkc_tb_line_op data_op);
    if (ref_model == null || data_op.committed) return 0;
    if (!ref_model.write_may_be_lost(data_op)) return 0;
    return ref_model.reenable_between(
        data_op.stream, data_op.burst.addr_cycle, flag.burst.addr_cycle
    ) >= 0;
  endfunction
endclass
