class mkc_hn_tb_burst;
  bit             is_write;
  int             id;
  longint         line;
  longint         accepted;
  longint         due = -1;        // response may start from this cycle, -1 not yet known
  int             resp;            // B response
  int             beats_done;
  mkc_hn_line_t   data;
  mkc_hn_mask_t   strobe;
  mkc_hn_poison_t poison;
  int             row_resp[ROWS_MAX];
  mkc_hn_poison_t row_poison_extra;  // RUSER bits injected on top of the stored poison
  bit             stray;           // one R beat, RLAST set, for an ID with no read outstanding
endclass

class mkc_hn_tb_memory;
  mkc_hn_tb_config cfg;

  // IMAGE
  mkc_hn_line_t    image_data[longint];
  mkc_hn_poison_t  image_poison[longint];

  // PORT DRIVES
  bit              awready;
  bit              wready;
  bit              arready;
  bit              bvalid;
  int              bid;
  int              bresp;
  bit              rvalid;
  int              rid;
  mkc_hn_line_t    rdata;
  int              rresp;
  bit              rlast;
  mkc_hn_poison_t  ruser;

  // STATE
  mkc_hn_tb_burst  aw_open[$];      // accepted AW still taking W beats
  mkc_hn_tb_burst  writes[$];       // every W in, waiting for B
  mkc_hn_tb_burst  reads[$];
  mkc_hn_tb_burst  b_current;
  mkc_hn_tb_burst  r_current;
  int              line_open[longint];  // ID of the burst outstanding on a line
  bit              held_ids[int];       // no response for these IDs until released
  bit              held_lines[longint]; // no response for bursts of these lines until released
  int              forced_rresp[longint][$];  // response of the next reads of a line, every row
  int              forced_bresp[longint][$];
  mkc_hn_poison_t  forced_ruser[longint][$];
  int              injected_b[$];       // B responses for IDs with no write outstanding
  int              injected_r[$];       // R beats for IDs with no read outstanding

  // statistics
  int              ar_count;
  int              aw_count;
  int              b_errors;
  int              r_errors;
  int              r_poisoned;
  int              max_open;

  function new(mkc_hn_tb_config config_value);
    cfg = config_value;
  endfunction

  // Untouched lines read as a fixed pattern of their own address.
  static function mkc_hn_line_t initial_data(longint line);
    mkc_hn_line_t data;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      data[chunk*64+:64] = {16'hD1CE, 8'(chunk), line[39:0]} ^ 64'hA5A5_0000_0000_0000;
    end
    return data;
  endfunction

  function mkc_hn_line_t read_line(longint line);
    return image_data.exists(line) ? image_data[line] : initial_data(line);
  endfunction

  function mkc_hn_poison_t read_poison(longint line);
    return image_poison.exists(line) ? image_poison[line] : '0;
  endfunction

  // Directed tests set a line's contents before traffic starts.
  function void preset(longint line, mkc_hn_line_t data, mkc_hn_poison_t poison);
    image_data[line]   = data;
    image_poison[line] = poison;
  endfunction

  function void hold_id(int id);
    held_ids[id] = 1;
  endfunction

  function void release_id(int id);
    held_ids.delete(id);
  endfunction

  function void hold_line(longint line);
    held_lines[line] = 1;
  endfunction

  function void release_line(longint line);
    held_lines.delete(line);
  endfunction

  function void force_read(longint line, int resp, mkc_hn_poison_t poison = '0);
    forced_rresp[line].push_back(resp);
    forced_ruser[line].push_back(poison);
  endfunction

  function void force_write(longint line, int resp);
    forced_bresp[line].push_back(resp);
  endfunction

  function void inject_b(int id);
    injected_b.push_back(id);
  endfunction

  function void inject_r(int id);
    injected_r.push_back(id);
  endfunction

  function bit idle();
    return aw_open.size() == 0 && writes.size() == 0 && reads.size() == 0 &&
        injected_b.size() == 0 && injected_r.size() == 0;
  endfunction

  function void reset();
    aw_open.delete();
    writes.delete();
    reads.delete();
    line_open.delete();
    b_current = null;
    r_current = null;
    bvalid    = 0;
    rvalid    = 0;
    awready   = 0;
    wready    = 0;
    arready   = 0;
  endfunction

  // IDs name a tracker: kind 0 home, 1 bridge write, 2 eviction, then the index.
  function bit id_in_range(int id);
    int kind  = id >> 7;
    int index = id & 127;
    case (kind)
      0:       return index < cfg.home_trackers;
      1:       return index < cfg.io_write_trackers;
      2:       return index < cfg.evict_trackers;
      default: return 0;
    endcase
  endfunction

  function bit check_address(string channel, int id, longint addr, int len, int size, int burst);
    bit good = 1;
    if (addr[OFFSET_W-1:0] != 0) begin
      mkc_hn_tb_error($sformatf("memory %s address 0x%0h is not line aligned", channel, addr));
      good = 0;
    end
    if (len != cfg.rows_per_line - 1 || size != $clog2(cfg.row_bytes) || burst != 1) begin
      mkc_hn_tb_error($sformatf(
                      "memory %s of line 0x%0h has len %0d size %0d burst %0d",
                      channel,
                      addr >> OFFSET_W,
                      len,
                      size,
                      burst
                      ));
      good = 0;
    end
    if (!id_in_range(id)) begin
      mkc_hn_tb_error($sformatf("memory %s ID 0x%0h names no tracker", channel, id));
    end
    if (line_open.exists(addr >> OFFSET_W)) begin
      mkc_hn_tb_error($sformatf(
                      "memory %s on line 0x%0h while the burst of ID 0x%0h is outstanding",
                      channel,
                      addr >> OFFSET_W,
                      line_open[addr>>OFFSET_W]
                      ));
    end
    return good;
  endfunction

  // CYCLE
  function void step(longint now, mkc_hn_mem_wires_t port, bit in_reset);
    if (in_reset) begin
      reset();
      return;
    end

    if (port.awvalid && awready) accept_aw(now, port);
    if (port.wvalid && wready) accept_w(now, port);
    if (port.arvalid && arready) accept_ar(now, port);
    if (bvalid && port.bready) begin
      if (b_current.line >= 0) line_open.delete(b_current.line);
      foreach (writes[position]) begin
        if (writes[position] == b_current) begin
          writes.delete(position);
          break;
        end
      end
      b_current = null;
    end
    if (rvalid && port.rready) begin
      r_current.beats_done++;
      if (r_current.beats_done == cfg.rows_per_line && !r_current.stray) begin
        line_open.delete(r_current.line);
        foreach (reads[position]) begin
          if (reads[position] == r_current) begin
            reads.delete(position);
            break;
          end
        end
      end
      r_current = null;
    end
    if (line_open.size() > max_open) max_open = line_open.size();

    awready = mkc_hn_percent(cfg.mem_awready_percent);
    wready  = mkc_hn_percent(cfg.mem_wready_percent);
    arready = mkc_hn_percent(cfg.mem_arready_percent);
    drive_b(now + 1);
    drive_r(now + 1);
  endfunction

  function void accept_aw(longint now, mkc_hn_mem_wires_t port);
    mkc_hn_tb_burst burst = new();
    burst.is_write = 1;
    burst.id       = int'(port.awid);
    burst.line     = longint'(port.awaddr) >> OFFSET_W;
    burst.accepted = now;
    void'(check_address(
        "AW",
        burst.id,
        longint'(port.awaddr),
        int'(port.awlen),
        int'(port.awsize),
        int'(port.awburst)
    ));
    line_open[burst.line] = burst.id;
    aw_open.push_back(burst);
    aw_count++;
  endfunction

  // A write reaches the image when its last beat is in, whatever its response will be.
  function void accept_w(longint now, mkc_hn_mem_wires_t port);
    mkc_hn_tb_burst burst;
    int             row;
    if (aw_open.size() == 0) begin
      mkc_hn_tb_error("memory W beat before its AW");
      return;
    end
    burst = aw_open[0];
    row   = burst.beats_done;
    for (int lane = 0; lane < cfg.row_bytes; lane++) begin
      burst.data[(row*cfg.row_bytes+lane)*8+:8] = port.wdata[lane*8+:8];
      burst.strobe[row*cfg.row_bytes+lane]      = port.wstrb[lane];
    end
    for (int chunk = 0; chunk < cfg.row_bytes / 8; chunk++) begin
      burst.poison[row*(cfg.row_bytes/8)+chunk] = port.wuser[chunk];
    end
    burst.beats_done++;
    if (port.wlast != (burst.beats_done == cfg.rows_per_line)) begin
      mkc_hn_tb_error(
          $sformatf("memory W beat %0d of line 0x%0h has WLAST %0d", row, burst.line, port.wlast));
    end
    if (burst.beats_done < cfg.rows_per_line) return;

    void'(aw_open.pop_front());
    write_image(burst.line, burst.data, burst.strobe, burst.poison);
    burst.due  = now + 1 + mkc_hn_range(cfg.mem_latency_min, cfg.mem_latency_max);
    burst.resp = 0;
    if (mkc_hn_permille(cfg.mem_wr_slverr_permille)) burst.resp = 2;
    else if (mkc_hn_permille(cfg.mem_wr_decerr_permille)) burst.resp = 3;
    if (forced_bresp.exists(burst.line) && forced_bresp[burst.line].size() > 0) begin
      burst.resp = forced_bresp[burst.line].pop_front();
    end
    if (burst.resp != 0) b_errors++;
    writes.push_back(burst);
  endfunction

  // WUSER bit k is kept for a chunk with any strobed byte.
  function void write_image(longint line, mkc_hn_line_t data, mkc_hn_mask_t strobe,
                            mkc_hn_poison_t poison);
    mkc_hn_line_t   stored = read_line(line);
    mkc_hn_poison_t stored_poison = read_poison(line);
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      if (strobe[byte_index]) stored[byte_index*8+:8] = data[byte_index*8+:8];
    end
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      if (|strobe[chunk*8+:8]) stored_poison[chunk] = poison[chunk];
    end
    image_data[line]   = stored;
    image_poison[line] = stored_poison;
  endfunction

  function void accept_ar(longint now, mkc_hn_mem_wires_t port);
    mkc_hn_tb_burst burst = new();
    burst.is_write = 0;
    burst.id       = int'(port.arid);
    burst.line     = longint'(port.araddr) >> OFFSET_W;
    burst.accepted = now;
    burst.due      = now + 1 + mkc_hn_range(cfg.mem_latency_min, cfg.mem_latency_max);
    void'(check_address(
        "AR",
        burst.id,
        longint'(port.araddr),
        int'(port.arlen),
        int'(port.arsize),
        int'(port.arburst)
    ));
    line_open[burst.line] = burst.id;
    burst.data   = read_line(burst.line);
    burst.poison = read_poison(burst.line);
    for (int row = 0; row < ROWS_MAX; row++) begin
      burst.row_resp[row] = 0;
      if (mkc_hn_permille(cfg.mem_rd_slverr_permille)) burst.row_resp[row] = 2;
      else if (mkc_hn_permille(cfg.mem_rd_decerr_permille)) burst.row_resp[row] = 3;
      if (burst.row_resp[row] != 0 && row < cfg.rows_per_line) r_errors++;
    end
    burst.row_poison_extra = '0;
    if (forced_rresp.exists(burst.line) && forced_rresp[burst.line].size() > 0) begin
      int resp = forced_rresp[burst.line].pop_front();
      for (int row = 0; row < ROWS_MAX; row++) burst.row_resp[row] = resp;
      burst.row_poison_extra = forced_ruser[burst.line].pop_front();
    end
    for (int row = 0; row < cfg.rows_per_line; row++) begin
      if (mkc_hn_permille(cfg.mem_poison_permille)) begin
        burst.row_poison_extra[row*(cfg.row_bytes/8)+$urandom_range(cfg.row_bytes/8-1)] = 1'b1;
        r_poisoned++;
      end
    end
    reads.push_back(burst);
    ar_count++;
  endfunction

  // RESPONSES
  // Only the oldest burst of an ID may answer, so each ID keeps its order while IDs pass
  // each other.
  function bit oldest_of_id(mkc_hn_tb_burst list[$], int position);
    for (int earlier = 0; earlier < position; earlier++) begin
      if (list[earlier].id == list[position].id) return 0;
    end
    return 1;
  endfunction

  function int pick(mkc_hn_tb_burst list[$], longint cycle);
    int candidates[$];
    foreach (list[position]) begin
      if (list[position].due < 0 || list[position].due > cycle) continue;
      if (held_ids.exists(list[position].id) || held_lines.exists(list[position].line)) continue;
      if (!oldest_of_id(list, position)) continue;
      if (cfg.mem_in_order && position != 0) continue;
      candidates.push_back(position);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function void drive_b(longint cycle);
    int position;
    if (b_current == null && injected_b.size() > 0) begin
      b_current      = new();
      b_current.id   = injected_b.pop_front();
      b_current.line = -1;
      b_current.resp = 0;
    end
    if (b_current == null) begin
      position = pick(writes, cycle);
      if (position >= 0) b_current = writes[position];
    end
    bvalid = (b_current != null);
    if (b_current == null) return;
    bid   = b_current.id;
    bresp = b_current.resp;
  endfunction

  function void drive_r(longint cycle);
    int position;
    int row;
    if (r_current == null && injected_r.size() > 0) begin
      r_current       = new();
      r_current.id    = injected_r.pop_front();
      r_current.line  = -1;
      r_current.data  = mkc_hn_random_line();
      r_current.stray = 1;
    end
    if (r_current == null) begin
      position = pick(reads, cycle);
      if (position >= 0) r_current = reads[position];
    end
    rvalid = (r_current != null);
    if (r_current == null) return;
    row   = r_current.beats_done;
    rid   = r_current.id;
    rdata = r_current.data >> (row * cfg.row_bytes * 8);
    rresp = r_current.row_resp[row];
    rlast = r_current.stray || (row == cfg.rows_per_line - 1);
    ruser = (r_current.poison | r_current.row_poison_extra) >> (row * (cfg.row_bytes / 8));
  endfunction

  function void dump_state();
    $display("  memory: %0d AW taking W, %0d writes and %0d reads waiting, %0d lines open",
             aw_open.size(), writes.size(), reads.size(), line_open.size());
    foreach (line_open[line])
    $display("  memory line 0x%0h open for ID 0x%0h", line, line_open[line]);
  endfunction
endclass
