typedef class mkc_tb_burst;

class mkc_tb_line_op;
  int            uid;
  mkc_tb_burst   burst;
  int            index;          // position in the burst
  bit            is_write;
  longint        line_addr;
  int            stream;
  bit            relaxed;
  bit            nosnoop;
  int            first_beat;
  int            last_beat;

  // write contents
  line_data_t    data         = '0;
  line_mask_t    mask         = '0;
  line_poison_t  poison       = '0;
  longint        wdone_cycle  = -1;  // last W beat of the op accepted

  // fabric progress
  int            tag          = -1;
  int            slice        = -1;
  longint        req_cycle    = -1;
  longint        data_cycle   = -1;
  longint        cmp_cycle    = -1;
  int            cmp_status   = -1;
  longint        ack_cycle    = -1;
  bit            committed;
  bit            aborted;
  bit            may_drop;         // the bridge may legally never send it
  int            version      = -1;
  longint        age          = -1;  // allocation order among ops of one kind
  bit            must_abort;       // this write failed
  bit            must_not_send;    // a younger strict write committed past it
  bit            may_error;        // a read that containment may answer SLVERR
  bit            must_error;       // a strict read whose fence holds a failed write
  bit            timeout_possible; // response held back far enough to time out

  // read
  mkc_tb_line_op required_write;   // newest same-stream write of the line ahead of a strict read
  mkc_tb_line_op fence[$];          // writes a strict read waits for
  bit            match_unique;     // no other read of the line could have taken the request
  bit            match_shared;     // lost an ambiguous match to another read of the line
  line_data_t    rdata        = '0;
  line_mask_t    rmask        = '0;  // rows seen on R so far
  bit            rerror;           // a beat came back SLVERR
  int            row_status[2];    // as sent by the home
  line_poison_t  row_poison   = '0;
  line_data_t    row_data     = '0;
  bit [1:0]      rows_from_home;
  longint        rlast_cycle  = -1;

  function new(int uid_value);
    uid = uid_value;
  endfunction

  function string describe();
    return $sformatf(
        "%s op %0d (burst %0d line %0d, stream %0d, line 0x%0h%s%s)",
        is_write ? "write" : "read",
        uid,
        burst_uid(),
        index,
        stream,
        line_addr,
        relaxed ? ", relaxed" : "",
        nosnoop ? ", no-snoop" : ""
    );
  endfunction

  extern function int burst_uid();
endclass

class mkc_tb_burst;
  int              uid;
  bit              is_write;
  int              id;
  longint          addr;
  int              len;
  int              size;
  int              kind;
  int              stream;      // AxUSER stream field as sent
  bit              relaxed;
  bit              nosnoop;

  beat_data_t      wdata[$];
  beat_strb_t      wstrb[$];
  beat_poison_t    wuser[$];
  mkc_tb_line_op   ops[$];
  int              beat_op[$];  // line op of each beat
  int              beat_row[$]; // row of each beat
  longint          beat_addr[$];

  // master side
  longint          w_ready_cycle = 0;  // W beats may start in this cycle
  int              w_lag;              // cycles from the AW handshake to the first W beat
  bit              w_early;            // W may lead the AW
  int              aw_lag;             // with w_early, AWVALID waits this long after W may start
  longint          aw_valid_cycle;
  bit              addr_sent;

  // reference side
  longint          addr_cycle  = -1;
  longint          wlast_cycle = -1;
  int              w_beats_done;
  bit              late_mode;
  int              lines_open_before;  // write lines open when the AW was accepted
  bit              no_fabric;          // answered without the fabric
  bit              no_fabric_maybe;    // accepted inside a failure window
  int              r_beats_done;
  longint          resp_cycle  = -1;
  bit              responded;

  // producer pattern
  bit              is_flag;
  mkc_tb_line_op   flag_deps[$];

  function new(int uid_value);
    uid = uid_value;
  endfunction

  function int beats();
    return len + 1;
  endfunction

  function string describe();
    return $sformatf(
        "%s burst %0d id 0x%0h addr 0x%0h len %0d size %0d %s stream %0d%s%s",
        is_write ? "write" : "read",
        uid,
        id,
        addr,
        len,
        size,
        kind == 0 ? "FIXED" : kind == 1 ? "INCR" : "WRAP",
        stream,
        relaxed ? " relaxed" : "",
        nosnoop ? " no-snoop" : ""
    );
  endfunction

  // Beat addresses follow AXI4. Line ops break at a line change and at the wrap point of an
  // unaligned WRAP, and a FIXED burst is always one op.
  function void split(int row_bytes, ref int next_op_uid);
    longint bytes_per_beat = longint'(1) << size;
    longint aligned        = addr & ~(bytes_per_beat - 1);
    longint container      = bytes_per_beat * (len + 1);
    longint wrap_base      = (addr / container) * container;
    longint address;
    longint previous_line  = -1;
    mkc_tb_line_op op;
    ops.delete();
    beat_op.delete();
    beat_row.delete();
    beat_addr.delete();
    for (int beat = 0; beat <= len; beat++) begin
      bit start_op;
      if (kind == 0) begin
        address = addr;
      end else if (kind == 1) begin
        address = (beat == 0) ? addr : aligned + beat * bytes_per_beat;
      end else begin
        address = addr + beat * bytes_per_beat;
        if (address >= wrap_base + container) address -= container;
      end
      start_op = (beat == 0);
      if (kind != 0 && (address >> OFFSET_W) != previous_line) start_op = 1;
      if (kind == 2 && beat > 0 && address == wrap_base && addr != wrap_base) start_op = 1;
      if (start_op) begin
        op            = new(next_op_uid++);
        op.burst      = this;
        op.index      = ops.size();
        op.is_write   = is_write;
        op.line_addr  = address >> OFFSET_W;
        op.stream     = stream;
        op.relaxed    = relaxed;
        op.nosnoop    = nosnoop;
        op.first_beat = beat;
        op.mask       = '0;
        op.poison     = '0;
        op.data       = '0;
        ops.push_back(op);
      end
      op.last_beat = beat;
      previous_line = address >> OFFSET_W;
      beat_op.push_back(ops.size() - 1);
      beat_addr.push_back(address);
      beat_row.push_back((row_bytes == LINE_BYTES) ? 0 : int'((address >> 5) & 1));
    end
  endfunction

  // Later beats win, and poison follows the chunks a beat strobes.
  function void merge_write_data(int row_bytes);
    int chunks_per_row = row_bytes / 8;
    for (int beat = 0; beat <= len; beat++) begin
      mkc_tb_line_op op = ops[beat_op[beat]];
      int row = beat_row[beat];
      for (int lane = 0; lane < row_bytes; lane++) begin
        if (wstrb[beat][lane]) begin
          op.data[(row * row_bytes + lane) * 8 +: 8] = wdata[beat][lane * 8 +: 8];
          op.mask[row * row_bytes + lane] = 1'b1;
        end
      end
      for (int chunk = 0; chunk < chunks_per_row; chunk++) begin
        if (wuser[beat][chunk] && wstrb[beat][chunk*8+:8] != 8'h00) begin
          op.poison[row*chunks_per_row+chunk] = 1'b1;
        end
      end
    end
  endfunction
endclass

function int mkc_tb_line_op::burst_uid();
  return (burst == null) ? -1 : burst.uid;
endfunction

// A committed state of a line at the home
class mkc_tb_version;
  int            index;
  line_data_t    data;
  line_mask_t    mask;
  longint        visible_cycle;
  mkc_tb_line_op writer;
endclass

class mkc_tb_line_state;
  longint        line_addr;
  line_data_t    data  = '0;      // memory contents, including a merge still blocked
  line_data_t    saved = '0;      // contents to restore on abort
  bit            blocked;
  int            blocked_tag = -1;
  mkc_tb_version versions[$];

  function mkc_tb_version current();
    return versions[versions.size()-1];
  endfunction
endclass
