class mkc_sys_mem_burst;
  int           id;
  longint       line;
  longint       due;
  line_data_t   data;
  line_poison_t poison;
  int           resp;
endclass

// AXI4 memory behind one home: one line per burst, each answered after a random latency.
class mkc_sys_memory;
  mkc_sys_config    cfg;
  int               slice;
  line_data_t       data[longint];
  line_poison_t     poison[longint];
  mkc_sys_mem_burst aw_waiting[$];   // accepted AWs waiting for their W beat
  mkc_sys_mem_burst b_pending[$];
  mkc_sys_mem_burst r_pending[$];
  mkc_sys_mem_out_t out;
  mkc_sys_mem_burst b_current;
  mkc_sys_mem_burst r_current;
  int               reads;
  int               writes;

  function new(mkc_sys_config config_value, int slice_value);
    cfg   = config_value;
    slice = slice_value;
    out   = '{default: '0};
  endfunction

  function line_data_t read_line(longint line);
    return data.exists(line) ? data[line] : mkc_tb_memory::initial_data(line);
  endfunction

  function void check_burst(string channel, longint addr, int len, int size, int burst);
    if (addr[5:0] != 0 || len != 0 || size != 6 || burst != 1) begin
      mkc_tb_error($sformatf(
                   "home %0d memory %s addr 0x%0h len %0d size %0d burst %0d is not one line",
                   slice,
                   channel,
                   addr,
                   len,
                   size,
                   burst
                   ));
    end
    if (mkc_tb_slice(addr >> OFFSET_W, cfg.num_slices) != slice) begin
      mkc_tb_error(
          $sformatf(
          "home %0d memory %s for line 0x%0h of another slice", slice, channel, addr >> OFFSET_W));
    end
  endfunction

  function longint due_after(int id, longint now, mkc_sys_mem_burst list[$]);
    longint due = now + mkc_tb_range(cfg.mem_latency_min, cfg.mem_latency_max);
    foreach (list[position])
    if (list[position].id == id && list[position].due >= due) due = list[position].due + 1;
    return due;
  endfunction

  function void step(longint now, mkc_sys_mem_in_t port);
    if (port.awvalid && out.awready) begin
      mkc_sys_mem_burst burst = new();
      check_burst("AW", port.awaddr, port.awlen, port.awsize, port.awburst);
      burst.id   = port.awid;
      burst.line = port.awaddr >> OFFSET_W;
      aw_waiting.push_back(burst);
    end
    if (port.wvalid && out.wready) begin
      if (aw_waiting.size() == 0) begin
        mkc_tb_error($sformatf("home %0d memory W beat ahead of its AW", slice));
      end else begin
        mkc_sys_mem_burst burst = aw_waiting.pop_front();
        line_data_t current = read_line(burst.line);
        line_poison_t chunks = poison.exists(burst.line) ? poison[burst.line] : '0;
        if (!port.wlast) mkc_tb_error($sformatf("home %0d memory W beat without WLAST", slice));
        data[burst.line] = mkc_sys_merge(current, port.wdata, port.wstrb);
        for (int chunk = 0; chunk < CHUNKS; chunk++) begin
          if (port.wstrb[chunk*8+:8] != 8'h00) chunks[chunk] = port.wuser[chunk];
        end
        poison[burst.line] = chunks;
        burst.resp = 0;
        burst.due  = due_after(burst.id, now, b_pending);
        b_pending.push_back(burst);
        writes++;
      end
    end
    if (port.arvalid && out.arready) begin
      mkc_sys_mem_burst burst = new();
      mkc_sys_mem_error_e kind;
      check_burst("AR", port.araddr, port.arlen, port.arsize, port.arburst);
      burst.id     = port.arid;
      burst.line   = port.araddr >> OFFSET_W;
      burst.data   = read_line(burst.line);
      burst.poison = poison.exists(burst.line) ? poison[burst.line] : '0;
      kind         = mkc_sys_error_kind(burst.line);
      burst.resp   = (kind == MEM_READ_SLVERR) ? 2 : 0;
      if (kind == MEM_READ_POISON) burst.poison |= mkc_sys_error_poison(burst.line);
      burst.due = due_after(burst.id, now, r_pending);
      r_pending.push_back(burst);
      reads++;
    end
    if (out.bvalid && port.bready) b_current = null;
    if (out.rvalid && port.rready) r_current = null;
  endfunction

  // Oldest due burst first; a burst of one ID never passes an older one of the same ID.
  function mkc_sys_mem_burst pick(ref mkc_sys_mem_burst list[$], longint next);
    int best = -1;
    foreach (list[position]) begin
      if (list[position].due <= next && (best < 0 || list[position].due < list[best].due))
        best = position;
    end
    if (best < 0) return null;
    begin
      mkc_sys_mem_burst chosen = list[best];
      list.delete(best);
      return chosen;
    end
  endfunction

  function void advance(longint next);
    out.awready = mkc_tb_percent(cfg.mem_ready_percent);
    out.wready  = mkc_tb_percent(cfg.mem_ready_percent);
    out.arready = mkc_tb_percent(cfg.mem_ready_percent);
    if (b_current == null) b_current = pick(b_pending, next);
    if (r_current == null) r_current = pick(r_pending, next);
    out.bvalid = b_current != null;
    if (b_current != null) begin
      out.bid   = b_current.id;
      out.bresp = b_current.resp;
    end
    out.rvalid = r_current != null;
    if (r_current != null) begin
      out.rid   = r_current.id;
      out.rdata = r_current.data;
      out.rresp = r_current.resp;
      out.rlast = 1'b1;
      out.ruser = r_current.poison;
    end
  endfunction

  function bit idle();
    return aw_waiting.size() == 0 && b_pending.size() == 0 && r_pending.size() == 0 &&
           b_current == null && r_current == null;
  endfunction
endclass
