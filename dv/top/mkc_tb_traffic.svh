typedef enum int {
  TRAFFIC_NONE,
  TRAFFIC_RANDOM,
  TRAFFIC_WRITE_STREAM,
  TRAFFIC_READ_STREAM,
  TRAFFIC_MIXED
} mkc_tb_pattern_e;

typedef enum int {
  STROBE_FULL,
  STROBE_SPARSE,
  STROBE_EMPTY,
  STROBE_ANY
} mkc_tb_strobe_e;

class mkc_tb_traffic;
  mkc_tb_config     cfg;
  mkc_tb_observer   observer;
  mkc_tb_burst      aw_queue[$];
  mkc_tb_burst      ar_queue[$];
  int               next_burst_uid;
  int               next_op_uid;
  mkc_tb_pattern_e  pattern = TRAFFIC_NONE;
  int               write_target;
  int               read_target;
  int               writes_made;
  int               reads_made;
  int               queue_depth = 2;

  // address map, in lines
  longint           base_line;
  int               region_lines = 64;
  int               streams[$];
  int               ids[$];
  longint           shared_lines[$];
  int               shared_percent;      // data writes and reads that go to the shared lines
  int               flag_percent = 20;
  int               out_of_range_percent;

  // producer state
  mkc_tb_line_op    data_since_flag[MAX_STREAMS][$];
  int               flag_sequence[MAX_STREAMS];
  mkc_tb_line_op    recent_writes[MAX_STREAMS][$];

  // streaming patterns
  real              write_rate = 1.0;
  real              read_rate  = 1.0;
  real              write_tokens;
  real              read_tokens;
  longint           write_cursor;
  int               stream_lines = 4096;
  int               max_burst_lines = 4;
  int               max_read_lines = 8;

  function new(mkc_tb_config config_value, mkc_tb_observer observer_value);
    cfg            = config_value;
    observer       = observer_value;
    shared_percent = cfg.shared_percent;
    base_line = (longint'($urandom_range(16'h7FFF)) << 26) | (longint'($urandom_range(15)) << 22);
    for (int stream = 0; stream < cfg.num_streams; stream++) streams.push_back(stream);
    for (int count = 0; count < cfg.num_ids; count++) ids.push_back($urandom_range(1023));
    for (int count = 0; count < 2; count++)
      shared_lines.push_back(base_line + 24'hC00000 + count * 37);
  endfunction

  // Everything in flight on the AXI side is lost on reset.
  function void reset();
    aw_queue.delete();
    ar_queue.delete();
    for (int stream = 0; stream < MAX_STREAMS; stream++) begin
      data_since_flag[stream].delete();
      recent_writes[stream].delete();
    end
  endfunction

  function void use_streams(int count);
    streams.delete();
    for (int stream = 0; stream < count && stream < cfg.num_streams; stream++)
    streams.push_back(stream);
  endfunction

  function void use_ids(int count);
    ids.delete();
    for (int index = 0; index < count; index++) ids.push_back($urandom_range(1023));
  endfunction

  // ADDRESSES
  function longint data_line(int stream);
    return base_line + 24'h040000 + stream * 24'h001000;
  endfunction

  function longint flag_line(int stream);
    return base_line + 24'h080000 + stream * 64;
  endfunction

  function int max_size();
    return (cfg.row_bytes == LINE_BYTES) ? 6 : 5;
  endfunction

  function int random_id();
    return ids[$urandom_range(ids.size()-1)];
  endfunction

  function int random_stream();
    if (mkc_tb_percent(out_of_range_percent) && cfg.num_streams < MAX_STREAMS) begin
      return mkc_tb_range(cfg.num_streams, MAX_STREAMS - 1);
    end
    return streams[$urandom_range(streams.size()-1)];
  endfunction

  // BURSTS
  function mkc_tb_burst new_burst(bit is_write, int stream);
    mkc_tb_burst burst = new(next_burst_uid++);
    burst.is_write = is_write;
    burst.stream   = stream;
    burst.id       = random_id();
    burst.relaxed  = mkc_tb_percent(cfg.relaxed_percent);
    burst.nosnoop  = mkc_tb_percent(cfg.nosnoop_percent);
    return burst;
  endfunction

  // A random legal burst inside [first_line, first_line + lines).
  function void shape_burst(mkc_tb_burst burst, longint first_line, int lines);
    longint region_start = first_line << OFFSET_W;
    longint region_end   = (first_line + lines) << OFFSET_W;
    int     choice       = $urandom_range(99);
    int     size         = mkc_tb_percent(50) ? max_size() : mkc_tb_range(0, max_size());
    longint bytes_per_beat = longint'(1) << size;
    burst.size = size;
    if (choice < 70) begin
      longint start;
      longint room;
      int     span = mkc_tb_percent(10) ? mkc_tb_range(1, 16) : mkc_tb_range(1, 4);
      int     beats;
      burst.kind = 1;
      start = region_start + $urandom_range(int'(region_end - region_start) - 1);
      room  = (region_end - (start & ~(bytes_per_beat - 1))) / bytes_per_beat;
      beats = int'((longint'(span) * LINE_BYTES) / bytes_per_beat);
      if (beats < 1) beats = 1;
      beats = mkc_tb_range(1, beats);
      if (beats > room) beats = int'(room);
      if (beats > 256) beats = 256;
      if (beats < 1) beats = 1;
      burst.addr = start;
      burst.len  = beats - 1;
    end else if (choice < 85) begin
      int     beats = 2 << $urandom_range(3);
      longint container = bytes_per_beat * beats;
      longint container_base;
      while (container > region_end - region_start && beats > 2) begin
        beats     = beats / 2;
        container = bytes_per_beat * beats;
      end
      burst.kind     = 2;
      container_base = region_start + container * $urandom_range(int'((region_end - region_start) / container) - 1);
      burst.addr     = container_base + bytes_per_beat * $urandom_range(beats - 1);
      burst.len      = beats - 1;
    end else begin
      burst.kind = 0;
      burst.addr = region_start + $urandom_range(int'(region_end - region_start) - 1);
      burst.len  = mkc_tb_range(0, 15);
    end
  endfunction

  // Strobes cover only the active lanes of each beat.
  function void fill_write_data(mkc_tb_burst burst, bit full);
    longint bytes_per_beat = longint'(1) << burst.size;
    burst.wdata.delete();
    burst.wstrb.delete();
    burst.wuser.delete();
    burst.split(cfg.row_bytes, next_op_uid);
    for (int beat = 0; beat <= burst.len; beat++) begin
      longint     address = burst.beat_addr[beat];
      int         low     = int'(address % cfg.row_bytes);
      int         high    = int'(((address & ~(bytes_per_beat - 1)) % cfg.row_bytes) + bytes_per_beat - 1);
      beat_strb_t strobe  = '0;
      for (int lane = low; lane <= high; lane++) strobe[lane] = 1'b1;
      if (!full && mkc_tb_percent(cfg.sparse_percent)) begin
        beat_strb_t sparse;
        for (int word = 0; word < 2; word++) sparse[word*32+:32] = $urandom();
        if (mkc_tb_percent(30)) sparse = sparse & {$urandom(), $urandom()};
        strobe = strobe & sparse;
      end
      burst.wdata.push_back(mkc_tb_random_line());
      burst.wstrb.push_back(strobe);
      burst.wuser.push_back(mkc_tb_percent(cfg.poison_percent) ? beat_poison_t'($urandom_range(255
                            )) : '0);
    end
    burst.merge_write_data(cfg.row_bytes);
  endfunction

  function void finish_write(mkc_tb_burst burst);
    burst.w_early = mkc_tb_percent(cfg.w_early_percent);
    burst.w_lag   = mkc_tb_range(0, cfg.w_lag_max);
    aw_queue.push_back(burst);
    writes_made++;
  endfunction

  function mkc_tb_burst make_full_write(int stream, longint line, int lines, int id, bit relaxed);
    mkc_tb_burst burst = new(next_burst_uid++);
    burst.is_write = 1;
    burst.stream   = stream;
    burst.id       = id;
    burst.relaxed  = relaxed;
    burst.nosnoop  = 0;
    burst.kind     = 1;
    burst.size     = max_size();
    burst.addr     = line << OFFSET_W;
    burst.len      = lines * cfg.rows_per_line - 1;
    fill_write_data(burst, 1);
    return burst;
  endfunction

  function mkc_tb_burst make_full_read(int stream, longint line, int lines, int id, bit relaxed);
    mkc_tb_burst burst = new(next_burst_uid++);
    burst.is_write = 0;
    burst.stream   = stream;
    burst.id       = id;
    burst.relaxed  = relaxed;
    burst.nosnoop  = 0;
    burst.kind     = 1;
    burst.size     = max_size();
    burst.addr     = line << OFFSET_W;
    burst.len      = lines * cfg.rows_per_line - 1;
    burst.split(cfg.row_bytes, next_op_uid);
    return burst;
  endfunction

  // DIRECTED SHAPES
  // A burst of the given shape. Write strobes cover the active lanes (STROBE_FULL), a random
  // part of them (STROBE_SPARSE), nothing (STROBE_EMPTY) or random lanes anywhere in the row
  // (STROBE_ANY), and poison_percent of the beats carry random WUSER bits.
  // STROBE_ANY is legal for the bridge, which takes WSTRB as given and never compares it with
  // the beat address.
  function mkc_tb_burst make_shaped(bit is_write, int stream, int id, longint addr, int len,
                                    int size, int kind, bit relaxed, bit nosnoop,
                                    int strobes = STROBE_FULL, int poison_percent = 0);
    mkc_tb_burst burst = new(next_burst_uid++);
    burst.is_write = is_write;
    burst.stream   = stream;
    burst.id       = id;
    burst.relaxed  = relaxed;
    burst.nosnoop  = nosnoop;
    burst.kind     = kind;
    burst.size     = size;
    burst.addr     = addr;
    burst.len      = len;
    if (!is_write) begin
      burst.split(cfg.row_bytes, next_op_uid);
      return burst;
    end
    fill_write_data(burst, 1);
    foreach (burst.wstrb[beat]) begin
      if (strobes == STROBE_EMPTY) begin
        burst.wstrb[beat] = '0;
      end else if (strobes == STROBE_SPARSE) begin
        beat_strb_t sparse;
        for (int word = 0; word < 2; word++) sparse[word*32+:32] = $urandom();
        burst.wstrb[beat] &= sparse;
      end else if (strobes == STROBE_ANY) begin
        burst.wstrb[beat] = '0;
        for (int lane = 0; lane < cfg.row_bytes; lane++)
        burst.wstrb[beat][lane] = $urandom_range(1);
      end
      burst.wuser[beat] = mkc_tb_percent(poison_percent) ?
          beat_poison_t'($urandom_range(1, (1 << (cfg.row_bytes / 8)) - 1)) : '0;
    end
    foreach (burst.ops[position]) begin
      burst.ops[position].data   = '0;
      burst.ops[position].mask   = '0;
      burst.ops[position].poison = '0;
    end
    burst.merge_write_data(cfg.row_bytes);
    return burst;
  endfunction

  // PRODUCER PATTERN
  function void random_write();
    int          stream = random_stream();
    mkc_tb_burst burst;
    bit          in_range = stream < cfg.num_streams;
    if (in_range && data_since_flag[stream].size() > 0 && mkc_tb_percent(flag_percent)) begin
      burst = new_burst(1, stream);
      burst.relaxed = 0;
      burst.kind    = 1;
      burst.size    = mkc_tb_percent(50) ? 3 : max_size();
      burst.addr    = flag_line(stream) << OFFSET_W;
      burst.len     = (burst.size == 3) ? 0 : cfg.rows_per_line - 1;
      fill_write_data(burst, 1);
      burst.is_flag = 1;
      foreach (data_since_flag[stream][position])
      burst.flag_deps.push_back(data_since_flag[stream][position]);
      data_since_flag[stream].delete();
      flag_sequence[stream]++;
      observer.add_flag_line(flag_line(stream));
    end else begin
      burst = new_burst(1, stream);
      if (mkc_tb_percent(shared_percent)) begin
        longint line = shared_lines[$urandom_range(shared_lines.size()-1)];
        shape_burst(burst, line, 1);
      end else begin
        shape_burst(burst, data_line(in_range ? stream : 0), region_lines);
      end
      fill_write_data(burst, 0);
      if (in_range) begin
        foreach (burst.ops[position]) begin
          data_since_flag[stream].push_back(burst.ops[position]);
          recent_writes[stream].push_back(burst.ops[position]);
          if (recent_writes[stream].size() > 8) void'(recent_writes[stream].pop_front());
        end
      end
    end
    finish_write(burst);
  endfunction

  function void random_read();
    int          stream = random_stream();
    mkc_tb_burst burst  = new_burst(0, stream);
    int          choice = $urandom_range(99);
    bit          in_range = stream < cfg.num_streams;
    if (choice < shared_percent) begin
      shape_burst(burst, shared_lines[$urandom_range(shared_lines.size()-1)], 1);
    end else if (in_range && choice < 40 && recent_writes[stream].size() > 0) begin
      // strict read of a line its own stream just wrote
      mkc_tb_line_op op = recent_writes[stream][$urandom_range(recent_writes[stream].size()-1)];
      burst.relaxed = 0;
      shape_burst(burst, op.line_addr, 1);
    end else if (choice < 55) begin
      shape_burst(burst, flag_line(streams[$urandom_range(streams.size()-1)]), 1);
    end else if (choice < 70) begin
      shape_burst(burst, data_line(streams[$urandom_range(streams.size()-1)]), region_lines);
    end else begin
      shape_burst(burst, data_line(in_range ? stream : 0), region_lines);
    end
    burst.split(cfg.row_bytes, next_op_uid);
    ar_queue.push_back(burst);
    reads_made++;
  endfunction

  // CYCLE
  function void fill(longint now);
    case (pattern)
      TRAFFIC_RANDOM: begin
        while (aw_queue.size() < queue_depth && writes_made < write_target) random_write();
        while (ar_queue.size() < queue_depth && reads_made < read_target) random_read();
      end
      TRAFFIC_WRITE_STREAM, TRAFFIC_MIXED: begin
        write_tokens += write_rate;
        if (write_tokens > 8.0) write_tokens = 8.0;
        while (aw_queue.size() < queue_depth && writes_made < write_target) begin
          int lines = mkc_tb_range(1, max_burst_lines);
          mkc_tb_burst burst;
          if (write_tokens < lines) break;
          write_tokens -= lines;
          if (write_cursor + lines > stream_lines) write_cursor = 0;
          burst = make_full_write(
              streams[0],
              data_line(
                  streams[0]
              ) + write_cursor,
              lines,
              ids[writes_made%ids.size()],
              0
          );
          aw_queue.push_back(burst);
          write_cursor += lines;
          writes_made++;
        end
        if (pattern == TRAFFIC_MIXED) fill_stream_reads(base_line + 24'h100000);
      end
      TRAFFIC_READ_STREAM: fill_stream_reads(base_line + 24'h100000);
      default: ;
    endcase
  endfunction

  function void fill_stream_reads(longint first_line);
    read_tokens += read_rate;
    if (read_tokens > 8.0) read_tokens = 8.0;
    while (ar_queue.size() < queue_depth && reads_made < read_target) begin
      int lines = mkc_tb_range(1, max_read_lines);
      mkc_tb_burst burst;
      if (read_tokens < lines) break;
      read_tokens -= lines;
      burst = make_full_read(streams[0], first_line + $urandom_range(65535), lines, random_id(), 0);
      ar_queue.push_back(burst);
      reads_made++;
    end
  endfunction

  function bit done();
    return writes_made >= write_target && reads_made >= read_target && aw_queue.size() == 0 &&
           ar_queue.size() == 0;
  endfunction
endclass
