// Lines every requester draws from. They all hash to this home's slice and crowd a few
// snoop filter sets, so requests meet on lines and ways.
class mkc_hn_tb_lines;
  mkc_hn_tb_config cfg;
  longint          lines[$];
  int              sets[$];

  function new(mkc_hn_tb_config config_value);
    cfg = config_value;
  endfunction

  function int set_of(longint line);
    return int'(line & longint'(cfg.sf_sets - 1));
  endfunction

  // The top group of the fold is set so the whole fold equals the slice number.
  function longint make_line(int set, longint tag);
    longint line = (tag << cfg.sf_set_bits()) | longint'(set);
    int     fold;
    line = line & ~(longint'(7) << 39);
    fold = int'(mkc_slice_hash(mkc_line_addr_t'(line), 8));
    line = line | (longint'((fold ^ cfg.slice_id) & 7) << 39);
    if (int'(mkc_slice_hash(mkc_line_addr_t'(line), cfg.num_slices)) != cfg.slice_id) begin
      mkc_hn_tb_error($sformatf("line 0x%0h does not hash to slice %0d", line, cfg.slice_id));
    end
    return line;
  endfunction

  function void build();
    int set_count = cfg.pool_sets;
    lines.delete();
    sets.delete();
    if (set_count <= 0 || set_count > cfg.sf_sets) set_count = cfg.sf_sets;
    if (set_count > cfg.pool_lines) set_count = cfg.pool_lines;
    while (sets.size() < set_count) begin
      int  set = int'($urandom_range(cfg.sf_sets - 1));
      bit  taken = 0;
      foreach (sets[index]) if (sets[index] == set) taken = 1;
      if (!taken) sets.push_back(set);
    end
    for (int index = 0; index < cfg.pool_lines; index++) begin
      longint tag = longint'(index / set_count) * 64 + longint'($urandom_range(63)) + 1;
      lines.push_back(make_line(sets[index%set_count], tag));
    end
  endfunction

  // A fixed list for directed tests.
  function void use_lines(longint chosen[$]);
    lines = chosen;
  endfunction

  function longint random_line();
    return lines[$urandom_range(lines.size()-1)];
  endfunction

  function longint line_in_set(int set, int index);
    return make_line(set, longint'(index + 1) * 977);
  endfunction
endclass
