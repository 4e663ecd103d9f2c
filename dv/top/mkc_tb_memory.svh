class mkc_tb_memory;
  mkc_tb_line_state lines[longint];
  int               next_version_index = 1;

  // Untouched lines read as a fixed pattern of their own address.
  static function line_data_t initial_data(longint line_addr);
    line_data_t data;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      data[chunk*64+:64] = {16'hC0DE, 8'(chunk), line_addr[39:0]} ^ 64'h5A5A_0000_0000_0000;
    end
    return data;
  endfunction

  function mkc_tb_line_state get(longint line_addr);
    mkc_tb_line_state state;
    mkc_tb_version    version;
    if (lines.exists(line_addr)) return lines[line_addr];
    state               = new();
    state.line_addr     = line_addr;
    state.data          = initial_data(line_addr);
    version             = new();
    version.index       = 0;
    version.data        = state.data;
    version.mask        = '1;
    version.visible_cycle = -1;
    version.writer      = null;
    state.versions.push_back(version);
    lines[line_addr] = state;
    return state;
  endfunction

  function bit is_blocked(longint line_addr);
    if (!lines.exists(line_addr)) return 0;
    return lines[line_addr].blocked;
  endfunction

  // Completion merges and blocks until the acknowledge
  function void merge(longint line_addr, line_data_t data, line_mask_t mask, int tag);
    mkc_tb_line_state state = get(line_addr);
    state.saved = state.data;
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      if (mask[byte_index]) state.data[byte_index*8+:8] = data[byte_index*8+:8];
    end
    state.blocked     = 1;
    state.blocked_tag = tag;
  endfunction

  function mkc_tb_version commit(longint line_addr, line_mask_t mask, mkc_tb_line_op writer,
                                 longint cycle);
    mkc_tb_line_state state = get(line_addr);
    mkc_tb_version    version = new();
    version.index         = next_version_index++;
    version.data          = state.data;
    version.mask          = mask;
    version.visible_cycle = cycle;
    version.writer        = writer;
    state.versions.push_back(version);
    state.blocked     = 0;
    state.blocked_tag = -1;
    return version;
  endfunction

  function void restore(longint line_addr);
    mkc_tb_line_state state = get(line_addr);
    state.data        = state.saved;
    state.blocked     = 0;
    state.blocked_tag = -1;
  endfunction

  // Versions that were visible at some cycle of [first, last] and not older than minimum.
  function bit find_version(longint line_addr, line_data_t data, line_mask_t mask, longint first,
                            longint last, int minimum, output mkc_tb_version found);
    mkc_tb_line_state state = get(line_addr);
    found = null;
    for (int position = state.versions.size() - 1; position >= 0; position--) begin
      mkc_tb_version version = state.versions[position];
      longint ends = (position == state.versions.size() - 1) ? 64'h7FFF_FFFF_FFFF_FFFF
                                                              : state.versions[position + 1].visible_cycle;
      if (version.visible_cycle > last) continue;
      if (ends <= first) break;
      if (version.index < minimum) continue;
      if (mkc_tb_masked_equal(version.data, data, mask)) begin
        found = version;
        return 1;
      end
    end
    return 0;
  endfunction
endclass
