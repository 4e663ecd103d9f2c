// Transaction-level reference model of the home. Include it, then
// mkc_hn_coherence.svh, in a package that imports mkc_fabric_pkg.
//
// The monitors call one method per event at the ports. In each cycle call
// clock(cycle) first, then the home's outputs (txreq, txrsp, txdat of every port,
// AR, AW and W handshakes), then its inputs (responses before data, data before
// requests, then R and B). Row data, masks and poison sit in the low bits of the
// 512-bit, 64-bit and 8-bit arguments.
//
//   new(settings)                        sizes, slice and options
//   clock(cycle)
//   reset()                              rst_n asserted
//   io_link_reset()                      first cycle of io_link_rst_n low
//   io_credit()                          any credit pulse of the I/O port's rx channels
//
//   io_request(request, write_lane)      io_rxreq_rd or io_rxreq_wr
//   io_ack(ack)                          io_rxrsp
//   io_write_data(header, data, mask, poison)   io_rxdat
//   io_dbgrant(tag)                      io_txreq data-buffer grant
//   io_credit_grant()                    io_txreq credit grant
//   io_completion(tag, status)           io_txrsp completion
//   io_retry(tag)                        io_txrsp retry
//   io_read_data(header, data, poison)   io_txdat
//   io_message_slice(slice)              slice field of any io_txreq or io_txrsp
//
//   cpu_request(port, request)           cpu_rxreq
//   cpu_snoop_response(port, response)   cpu_rxrsp, kind snoop response
//   cpu_ack(port, tag)                   cpu_rxrsp, kind acknowledge
//   cpu_snoop_data(port, header, data, poison)      cpu_rxdat, kind snoop data
//   cpu_writeback_data(port, header, data, poison)  cpu_rxdat, kind WriteBack data
//   cpu_snoop(port, message)             cpu_txreq SnpShared, SnpUnique, SnpOnce
//   cpu_dbgrant(port, message)           cpu_txreq data-buffer grant
//   cpu_credit_grant(port, message)      cpu_txreq credit grant
//   cpu_completion(port, message)        cpu_txrsp completion
//   cpu_retry(port, message)             cpu_txrsp retry
//   cpu_read_data(port, header, data, poison)       cpu_txdat
//
//   mem_ar(id, addr, len, size, burst)   AR handshake
//   mem_r(id, data, resp, last, user)    R handshake
//   mem_aw(id, addr, len, size, burst)   AW handshake
//   mem_w(data, strb, last, user)        W handshake
//   mem_b(id, resp)                      B handshake
//   mem_valid(arvalid, awvalid)          AR and AW valid, every cycle before the handshakes
//   register_write(address, data, strobe)   APB write that took effect at the end of the cycle
//
//   memory_preload(line, data, poison)   memory contents the testbench set up
//   allow_poison(line, chunks)           chunks broken in the data buffer by the testbench
//   expect_events(type, count)           events the testbench causes inside the home
//   log_record(record)                   a record popped from the error log
//   check_counter(type, value)           a COUNTER register read back
//   final_check()                        end of test, traffic drained
//
// errors and first_error count and name the faults found. Faults of a requester
// or of the memory that the home must drop and log are predicted as ERR_PROTOCOL
// records, not counted as faults.

localparam int MKC_HN_REF_MAX_AGENTS = 8;
localparam int MKC_HN_REF_IO_PORT = 8;  // port number of the I/O port in log records
localparam int MKC_HN_REF_MEM_PORT = 9;
localparam int MKC_HN_REF_EVENT_TYPES = 12;
localparam int MKC_HN_REF_LATE_LOOKUP = 16;  // last cycle after a link reset for the snoops and read of an earlier lookup
localparam int MKC_HN_REF_TICK = 256;  // cycles per timeout tick
localparam int MKC_HN_REF_SNOOP_TIMEOUT = 'h080;
localparam int MKC_HN_REF_MEM_TIMEOUT = 'h084;
localparam int MKC_HN_REF_REQ_TIMEOUT = 'h088;

typedef logic [LINE_BITS-1:0] mkc_hn_ref_data_t;
typedef logic [LINE_BYTES-1:0] mkc_hn_ref_mask_t;
typedef logic [CHUNKS-1:0] mkc_hn_ref_poison_t;

typedef enum int {
  EV_MEM_READ      = 0,
  EV_MEM_WRITE     = 1,
  EV_DBUF_DED      = 2,
  EV_REQ_TIMEOUT   = 3,
  EV_PROTOCOL      = 4,
  EV_MEM_TIMEOUT   = 5,
  EV_SNP_TIMEOUT   = 6,
  EV_SF_DED        = 7,
  EV_SF_SEC        = 8,
  EV_DBUF_SEC      = 9,
  EV_MEM_POISON    = 10,
  EV_DATA_POISON   = 11
} mkc_hn_ref_event_e;

typedef enum int {
  OP_READ_SHARED,
  OP_READ_UNIQUE,
  OP_CLEAN_UNIQUE,
  OP_WRITE_BACK,
  OP_EVICT,
  OP_READ_SNAPSHOT,
  OP_READ_NO_SNOOP,
  OP_WRITE_FULL,
  OP_WRITE_PARTIAL,
  OP_WRITE_NO_SNOOP,
  OP_EVICTION
} mkc_hn_ref_op_e;

typedef enum int {
  FLOW_NONE,
  FLOW_SHARED_ALONE,     // ReadShared, no other holder
  FLOW_SHARED_OWNED,     // ReadShared, another agent unique
  FLOW_SHARED_SHARED,    // ReadShared, shared
  FLOW_UNIQUE_DATA,      // ReadUnique, CleanUnique from a non-holder
  FLOW_UPGRADE,          // CleanUnique from a holder
  FLOW_WRITE_BACK,       // WriteBack from a holder
  FLOW_EVICT,            // Evict from a holder
  FLOW_RELEASE_ONLY,     // WriteBack or Evict from a non-holder
  FLOW_SNAPSHOT_OWNED,
  FLOW_SNAPSHOT_MEMORY,
  FLOW_NO_SNOOP_READ,
  FLOW_IO_WRITE,
  FLOW_IO_WRITE_NO_SNOOP,
  FLOW_EVICTION
} mkc_hn_ref_flow_e;

typedef enum int {
  PHASE_SNOOP,
  PHASE_MEM,
  PHASE_REQ
} mkc_hn_ref_phase_e;

typedef class mkc_hn_coherence;
typedef class mkc_hn_ref_run;
typedef class mkc_hn_ref_txn;
typedef class mkc_hn_ref_burst;

// One timed phase of a tracker. Ending before early never times out, still open after
// late has timed out, and in between the ports tell.
class mkc_hn_ref_phase;
  mkc_hn_ref_phase_e kind;
  mkc_hn_ref_run     run;
  mkc_hn_ref_txn     txn;  // requester phases
  longint            line;
  longint            start;
  int                ticks;
  longint            early;
  longint            late;
  longint            closed = -1;
  bit                fired;
  bit                free;  // closed inside the window with the outcome unseen

  function bit open();
    return closed < 0 && !fired;
  endfunction

  // The timeout may have fired by now, as far as the ports have shown.
  function bit may_fire(longint cycle);
    return ticks != 0 && !fired && cycle >= early && (closed < 0 || free);
  endfunction
endclass

function automatic mkc_hn_ref_data_t mkc_hn_ref_byte_bits(mkc_hn_ref_mask_t mask);
  mkc_hn_ref_data_t bits = '0;
  for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
    if (mask[byte_index]) bits[8*byte_index+:8] = 8'hFF;
  end
  return bits;
endfunction

function automatic mkc_hn_ref_poison_t mkc_hn_ref_chunks(mkc_hn_ref_mask_t mask);
  mkc_hn_ref_poison_t chunks = '0;
  for (int chunk = 0; chunk < CHUNKS; chunk++) chunks[chunk] = |mask[8*chunk+:8];
  return chunks;
endfunction

function automatic int mkc_hn_ref_status(logic [1:0] resp);
  return resp == 2'd3 ? 2 : resp == 2'd2 ? 1 : 0;
endfunction

class mkc_hn_ref_settings;
  int data_width = 512;
  int num_cpu_ports = 4;
  int home_trackers = 64;
  int io_write_trackers = 64;
  int io_write_tags = 64;
  int evict_trackers = 4;
  int sf_sets = 1024;
  int sf_ways = 8;
  int slice_id = 0;
  int free_lag = 16;  // cycles between a visible end point and its tracker counting as free
  int entry_limit = 0;  // cycles from the port into the hazard check, 0 when traffic leaves it open
  bit quiet;          // count faults without printing them
endclass

class mkc_hn_ref_record;
  int     kind;
  int     port = 15;
  bit     tag_valid;
  int     tag;
  bit     line_valid;
  longint line;
endclass

// One request, from the port until its last message.
class mkc_hn_ref_txn;
  int               port;
  mkc_hn_ref_op_e   op;
  int               tag;
  longint           line;
  bit               resend;
  longint           accepted;
  longint           ended = -1;
  bit               refused;
  bit               credit_granted;
  longint           grant_cycle = -1;
  bit               resent;
  bit               dbgrant;
  int               rows_in;
  mkc_hn_ref_data_t new_data = '0;
  mkc_hn_ref_mask_t new_mask = '0;
  mkc_hn_ref_poison_t new_poison = '0;
  bit               answered;  // its tag carries no more answers
  bit               acked;
  bit               finished;
  bit               abandoned;
  bit               late;  // abandoned unseen, its lookup's snoops and read may still come
  longint           late_until = -1;
  mkc_hn_ref_phase  req_phase;
  mkc_hn_ref_run    run;
  // plan, decided from the line's entry when the transaction leads the line
  mkc_hn_ref_flow_e flow;
  bit [7:0]         targets = '0;
  bit [7:0]         optional = '0;  // agents the filter may or may not still list
  mkc_chi_rxreq_e   snoop_kind;
  int               owner;
  bit               owner_dirty;

  function bit is_io();
    return port == MKC_HN_REF_IO_PORT;
  endfunction

  function bit is_io_write();
    return op inside {OP_WRITE_FULL, OP_WRITE_PARTIAL, OP_WRITE_NO_SNOOP};
  endfunction

  function int tracker_kind();
    return is_io_write() ? 1 : op == OP_EVICTION ? 2 : 0;
  endfunction

  function string describe();
    return $sformatf("%s port %0d tag %0d line 0x%0h", op.name(), port, tag, line);
  endfunction
endclass

// One transaction holding a line. Until a message names the request, every
// waiting request that fits the messages seen so far stays a candidate.
class mkc_hn_ref_run;
  longint             line;
  int                 id = -1;
  mkc_hn_ref_txn      candidates[$];
  bit [7:0]           snooped = '0;
  bit [7:0]           responded = '0;
  bit [7:0]           data_announced = '0;
  bit [7:0]           data_dropped = '0;
  mkc_chi_rxreq_e     kind_sent[MKC_HN_REF_MAX_AGENTS];
  int                 data_rows;
  int                 data_agent = -1;
  bit                 data_valid;
  mkc_hn_ref_data_t   data = '0;
  mkc_hn_ref_poison_t data_poison = '0;
  bit                 read_issued;
  int                 read_rows;
  bit                 read_done;
  mkc_hn_ref_data_t   read_data = '0;
  mkc_hn_ref_poison_t read_poison = '0;
  int                 read_status[2];
  bit                 write_issued;
  bit                 write_done;
  bit                 b_done;
  int                 b_status;
  bit [1:0]           rows_sent = '0;
  int                 row_status[2];
  int                 row_state[2];
  mkc_hn_ref_data_t   sent_data = '0;
  mkc_hn_ref_poison_t sent_poison = '0;
  bit                 answered;
  bit                 completed;
  bit                 dbgrant;
  int                 wb_rows;
  mkc_hn_ref_data_t   wb_data = '0;
  mkc_hn_ref_poison_t wb_poison = '0;
  bit                 acked;
  bit                 commit;
  bit                 abandoned;
  longint             read_late_until = -1;  // last cycle for the read of an abandoned run
  bit                 ended;
  // timeouts
  mkc_hn_ref_phase    snoop_phase;
  mkc_hn_ref_phase    read_phase;
  mkc_hn_ref_phase    write_phase;
  bit                 timed_out;  // a snoop or memory timeout fired
  bit                 error_answer;  // what is still to be sent goes out as non-data error
  bit [7:0]           dropped = '0;  // responses after the snoop timeout
  bit [7:0]           window = '0;  // responses inside the snoop window, outcome unseen
  bit [7:0]           late_data = '0;  // agents whose dropped snoop data is still to come
  int                 late_rows[MKC_HN_REF_MAX_AGENTS];

  function mkc_hn_ref_txn txn();
    return candidates.size() > 0 ? candidates[0] : null;
  endfunction
endclass

class mkc_hn_ref_line;
  bit [7:0]           holders = '0;
  int                 owner = -1;  // unique bit set for this agent
  bit                 owner_dirty;  // the home knows the owner's copy is newer than memory
  bit                 incoherent;  // a no-snoop write went past holders
  mkc_hn_ref_data_t   value = '0;
  mkc_hn_ref_poison_t value_poison = '0;
  mkc_hn_ref_mask_t   value_known = '0;
  mkc_hn_ref_data_t   memory = '0;
  mkc_hn_ref_poison_t memory_poison = '0;
  mkc_hn_ref_mask_t   memory_known = '0;
  mkc_hn_ref_poison_t poison_allowed = '0;  // chunks the testbench broke inside the home
  longint             emptied = -1_000_000;  // last cycle the presence vector became empty
  bit [7:0]           doubtful = '0;  // unlisted unless a snoop shows otherwise
  longint             last_end = -1_000_000;  // end point of the line's last transaction
  mkc_hn_ref_run      run;
  mkc_hn_ref_txn      waiting[$];
  bit                 burst_open;
endclass

class mkc_hn_ref_burst;
  int             id;
  longint         line;
  bit             write;
  int             beats;
  mkc_hn_ref_run  run;
  mkc_hn_ref_mask_t written = '0;
  bit             read_failed;
  bit             read_poisoned;
  mkc_hn_ref_phase phase;
endclass

class mkc_hn_ref_port;
  mkc_hn_ref_txn tags[int][$];
  mkc_hn_ref_txn refusals[$];  // refusal order, until resent
  int            early_grants;  // credit grants ahead of their retry
endclass

class mkc_hn_ref_model;
  mkc_hn_ref_settings settings;
  mkc_hn_coherence    coherence;
  int                 rows;
  int                 errors;
  string              first_error = "";
  longint             cycle;
  bit                 link_reset;  // waiting for the I/O port's first credit after a link reset
  longint             link_reset_cycle;
  mkc_hn_ref_txn      late[$];  // bridge requests unseen at the link reset, lookup unknown
  mkc_hn_ref_run      late_reads[$];  // abandoned bridge reads whose memory read may still come

  mkc_hn_ref_line     lines[longint];
  mkc_hn_ref_run      id_runs[int];
  mkc_hn_ref_port     ports[MKC_HN_REF_MAX_AGENTS + 1];
  mkc_hn_ref_txn      live[$];  // requests not yet ended, and those ended within the free lag
  mkc_hn_ref_burst    reads[int][$];
  mkc_hn_ref_burst    writes[$];  // AW order
  mkc_hn_ref_burst    b_waits[int][$];

  int                 expected_count[MKC_HN_REF_EVENT_TYPES];
  int                 possible_count[MKC_HN_REF_EVENT_TYPES];  // may or may not happen
  mkc_hn_ref_record   expected_log[MKC_HN_REF_EVENT_TYPES][$];
  int                 runs_done[int];  // runs that ended, by flow

  int                 timeout_ticks[3] = '{64, 64, 256};  // SNOOP_TIMEOUT, MEM_TIMEOUT, REQ_TIMEOUT
  mkc_hn_ref_phase    timers[$];  // phases that may still time out
  longint             ar_since = -1;
  longint             aw_since = -1;
  int                 ar_ticks;
  int                 aw_ticks;

  function new(mkc_hn_ref_settings settings = null);
    if (settings == null) settings = new();
    this.settings = settings;
    rows = LINE_BITS / this.settings.data_width;
    coherence = new(this.settings.num_cpu_ports);
    coherence.quiet = this.settings.quiet;
    for (int port = 0; port <= MKC_HN_REF_MAX_AGENTS; port++) ports[port] = new();
  endfunction

  // REPORTING
  function void fail(string text);
    errors++;
    if (first_error == "") first_error = text;
    if (!settings.quiet) $display("ERROR: cycle %0d: home model: %s", cycle, text);
  endfunction

  function int total_errors();
    return errors + coherence.errors;
  endfunction

  function void predict(mkc_hn_ref_event_e kind, int port, int tag, bit tag_valid, longint line,
                        bit line_valid);
    mkc_hn_ref_record record = new();
    record.kind = kind;
    record.port = port;
    record.tag = tag;
    record.tag_valid = tag_valid;
    record.line = line;
    record.line_valid = line_valid;
    expected_count[kind]++;
    expected_log[kind].push_back(record);
  endfunction

  function void protocol(int port, string text);
    if (!settings.quiet)
      $display("NOTE: cycle %0d: home model: port %0d: %s, dropped and logged", cycle, port, text);
    predict(EV_PROTOCOL, port, 0, 0, 0, 0);
  endfunction

  // HELPERS
  function mkc_hn_ref_line line_of(longint line);
    if (!lines.exists(line)) begin
      mkc_hn_ref_line entry = new();
      lines[line] = entry;
    end
    return lines[line];
  endfunction

  function mkc_hn_ref_data_t row_bits();
    return settings.data_width == LINE_BITS ? '1 : (mkc_hn_ref_data_t'(1) << settings.data_width) - 1;
  endfunction

  function mkc_hn_ref_data_t data_row(mkc_hn_ref_data_t line_data, int row);
    return (line_data >> (row * settings.data_width)) & row_bits();
  endfunction

  function mkc_hn_ref_data_t data_place(mkc_hn_ref_data_t row_data, int row);
    return (row_data & row_bits()) << (row * settings.data_width);
  endfunction

  function mkc_hn_ref_mask_t mask_row(mkc_hn_ref_mask_t mask, int row);
    int width = settings.data_width / 8;
    mkc_hn_ref_mask_t bits = width == LINE_BYTES ? '1 : (mkc_hn_ref_mask_t'(1) << width) - 1;
    return (mask >> (row * width)) & bits;
  endfunction

  function mkc_hn_ref_mask_t mask_place(mkc_hn_ref_mask_t row_mask, int row);
    int width = settings.data_width / 8;
    mkc_hn_ref_mask_t bits = width == LINE_BYTES ? '1 : (mkc_hn_ref_mask_t'(1) << width) - 1;
    return (row_mask & bits) << (row * width);
  endfunction

  function mkc_hn_ref_poison_t poison_row(mkc_hn_ref_poison_t poison, int row);
    int width = settings.data_width / 64;
    return (poison >> (row * width)) & ((mkc_hn_ref_poison_t'(1) << width) - 1);
  endfunction

  function mkc_hn_ref_poison_t poison_place(mkc_hn_ref_poison_t row_poison, int row);
    int width = settings.data_width / 64;
    return (row_poison & ((mkc_hn_ref_poison_t'(1) << width) - 1)) << (row * width);
  endfunction

  function mkc_hn_ref_mask_t row_bytes(int row);
    return mask_place('1, row);
  endfunction

  function bit data_differs(mkc_hn_ref_data_t left, mkc_hn_ref_data_t right,
                            mkc_hn_ref_mask_t known);
    return ((left ^ right) & mkc_hn_ref_byte_bits(known)) != '0;
  endfunction

  function int set_of(longint line);
    return int'(line & longint'(settings.sf_sets - 1));
  endfunction

  function string id_name(int id);
    return $sformatf("%0d.%0d", id >> 7, id & 'h7F);
  endfunction

  function bit [7:0] agent_bit(int agent);
    return 8'(1) << agent;
  endfunction

  function bit id_fits(int id, int kind);
    int index = id & 'h7F;
    if ((id >> 7) != kind) return 0;
    case (kind)
      0: return index < settings.home_trackers;
      1: return index < settings.io_write_trackers;
      default: return index < settings.evict_trackers;
    endcase
  endfunction

  // PLAN
  // Decides the case of a request from the entry it finds when it leads the line.
  function void plan(mkc_hn_ref_txn txn);
    mkc_hn_ref_line entry = line_of(txn.line);
    bit [7:0] others = txn.is_io() ? entry.holders : entry.holders & ~agent_bit(txn.port);
    bit holder = !txn.is_io() && entry.holders[txn.port];
    txn.targets = '0;
    txn.snoop_kind = CHI_SNP_UNIQUE;
    txn.owner = entry.owner >= 0 && (txn.is_io() || entry.owner != txn.port) ? entry.owner : -1;
    txn.owner_dirty = entry.owner_dirty;
    case (txn.op)
      OP_READ_SHARED: begin
        if (others == 0) txn.flow = FLOW_SHARED_ALONE;
        else if (txn.owner >= 0) begin
          txn.flow = FLOW_SHARED_OWNED;
          txn.targets = agent_bit(txn.owner);
          txn.snoop_kind = CHI_SNP_SHARED;
        end else txn.flow = FLOW_SHARED_SHARED;
      end
      OP_READ_UNIQUE: begin
        txn.flow = FLOW_UNIQUE_DATA;
        txn.targets = others;
      end
      OP_CLEAN_UNIQUE: begin
        txn.flow = holder ? FLOW_UPGRADE : FLOW_UNIQUE_DATA;
        txn.targets = others;
      end
      OP_WRITE_BACK: txn.flow = holder ? FLOW_WRITE_BACK : FLOW_RELEASE_ONLY;
      OP_EVICT: txn.flow = holder ? FLOW_EVICT : FLOW_RELEASE_ONLY;
      OP_READ_SNAPSHOT: begin
        if (txn.owner >= 0) begin
          txn.flow = FLOW_SNAPSHOT_OWNED;
          txn.targets = agent_bit(txn.owner);
          txn.snoop_kind = CHI_SNP_ONCE;
        end else txn.flow = FLOW_SNAPSHOT_MEMORY;
      end
      OP_READ_NO_SNOOP: txn.flow = FLOW_NO_SNOOP_READ;
      OP_WRITE_FULL, OP_WRITE_PARTIAL: begin
        txn.flow = FLOW_IO_WRITE;
        txn.targets = entry.holders;
      end
      OP_WRITE_NO_SNOOP: txn.flow = FLOW_IO_WRITE_NO_SNOOP;
      default: begin
        txn.flow = FLOW_EVICTION;
        txn.targets = entry.holders;
      end
    endcase
    txn.optional = '0;
    if (txn.flow inside {FLOW_UNIQUE_DATA, FLOW_UPGRADE, FLOW_IO_WRITE, FLOW_EVICTION}) begin
      txn.optional = entry.doubtful & ~entry.holders
          & (txn.is_io() ? 8'hFF : ~agent_bit(txn.port));
    end
  endfunction

  function bit allocates(mkc_hn_ref_txn txn);
    return txn.op inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_CLEAN_UNIQUE} &&
        line_of(txn.line).holders == 0;
  endfunction

  // Requests on one tag are served in turn, each after the acknowledge of the one before.
  function bit tag_clear(mkc_hn_ref_txn txn);
    mkc_hn_ref_txn requests[$] = ports[txn.port].tags[txn.tag];
    foreach (requests[index]) begin
      if (requests[index] == txn) return 1;
      if (!requests[index].acked && !requests[index].refused && !requests[index].abandoned
          && requests[index].op inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_CLEAN_UNIQUE,
                                     OP_WRITE_FULL, OP_WRITE_PARTIAL, OP_WRITE_NO_SNOOP}) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // RUNS
  function mkc_hn_ref_run new_run(longint line);
    mkc_hn_ref_run run = new();
    mkc_hn_ref_line entry = line_of(line);
    run.line = line;
    entry.run = run;
    return run;
  endfunction

  // A run started by a message that names no request takes every waiting request
  // of the line as a candidate.
  function mkc_hn_ref_run open_run(longint line, string what);
    mkc_hn_ref_line entry = line_of(line);
    mkc_hn_ref_run run;
    if (entry.run != null) return entry.run;
    run = new_run(line);
    foreach (entry.waiting[index]) begin
      mkc_hn_ref_txn txn = entry.waiting[index];
      if (!tag_clear(txn)) continue;
      if (txn.abandoned && !(txn.late && cycle <= txn.late_until)) continue;
      plan(txn);
      txn.run = run;
      run.candidates.push_back(txn);
    end
    if (run.candidates.size() == 0) begin
      fail($sformatf("line 0x%0h: %s, but no request waits on the line", line, what));
    end
    return run;
  endfunction

  function void release_candidate(mkc_hn_ref_txn txn);
    txn.run = null;
    if (txn.abandoned && !txn.late && txn.is_io()) drop(txn);
  endfunction

  // Keeps the candidates for which reason() gives no fault.
  function void narrow(mkc_hn_ref_run run, string reasons[$], string what);
    mkc_hn_ref_txn kept[$];
    if (run.candidates.size() == 0) return;
    foreach (run.candidates[index]) begin
      if (reasons[index] == "") kept.push_back(run.candidates[index]);
    end
    if (kept.size() == 0) begin
      fail($sformatf(
           "line 0x%0h: %s: %s (%s)", run.line, what, reasons[0], run.candidates[0].describe()));
      return;
    end
    foreach (run.candidates[index]) begin
      if (reasons[index] != "") release_candidate(run.candidates[index]);
    end
    run.candidates = kept;
    if (kept.size() == 1 && kept[0].abandoned && kept[0].is_io()) run.abandoned = 1;
  endfunction

  // A message naming a request fixes the run to that request.
  function mkc_hn_ref_run claim(mkc_hn_ref_txn txn, string what);
    mkc_hn_ref_line entry = line_of(txn.line);
    mkc_hn_ref_run run;
    if (txn.run != null) begin
      run = txn.run;
      foreach (run.candidates[index]) begin
        if (run.candidates[index] != txn) release_candidate(run.candidates[index]);
      end
      run.candidates.delete();
      run.candidates.push_back(txn);
      return run;
    end
    if (entry.run != null) drop_late_read(entry.run);
    if (entry.run != null) begin
      fail($sformatf(
           "line 0x%0h: %s for %s while another transaction holds the line",
           txn.line,
           what,
           txn.describe()
           ));
      finish(entry.run, 0);
    end
    if (!tag_clear(txn)) begin
      fail($sformatf(
           "%s: %s before the acknowledge of the tag's previous request", txn.describe(), what));
    end
    run = new_run(txn.line);
    plan(txn);
    txn.run = run;
    run.candidates.push_back(txn);
    return run;
  endfunction

  function void bind_id(mkc_hn_ref_run run, int id, string what);
    if (run.id == id) return;
    if (run.id >= 0) begin
      fail($sformatf(
           "line 0x%0h: %s while tracker %s holds the line", run.line, what, id_name(run.id)));
      return;
    end
    if (id_runs.exists(id)) begin
      fail($sformatf("line 0x%0h: %s, which is busy on line 0x%0h", run.line, what, id_runs[id].line
           ));
      return;
    end
    run.id = id;
    id_runs[id] = run;
  endfunction

  // Finds the run for a snoop or burst of tracker id on a line, opening one when the
  // line is free.
  function mkc_hn_ref_run run_for(int id, longint line, bit may_open, string what);
    mkc_hn_ref_line entry = line_of(line);
    mkc_hn_ref_run run;
    if (id_runs.exists(id) && id_runs[id].line != line) drop_late_read(id_runs[id]);
    if (id_runs.exists(id) && id_runs[id].line != line) hand_over(id_runs[id]);
    if (entry.run != null && entry.run.id != id) drop_late_read(entry.run);
    if (id_runs.exists(id)) begin
      run = id_runs[id];
      if (run.line != line) begin
        fail($sformatf(
             "%s of tracker %s names line 0x%0h, its transaction is on line 0x%0h",
             what,
             id_name(
                 id
             ),
             line,
             run.line
             ));
      end
      return run;
    end
    if (entry.run != null && entry.run.id >= 0 && entry.run.id != id) hand_over(entry.run);
    if (entry.run != null) begin
      bind_id(entry.run, id, what);
      return entry.run;
    end
    if (!may_open) begin
      fail($sformatf("line 0x%0h: %s with no transaction on the line", line, what));
      return null;
    end
    run = open_run(line, what);
    bind_id(run, id, what);
    return run;
  endfunction

  // Another tracker on the line, or the run's own tracker on another line or with a second
  // memory read, shows that a run shared with a read abandoned at the link reset was that
  // read's. A read unseen at the link reset counts as well, because the run already carries
  // a tracker that its lookup may have decided.
  function void hand_over(mkc_hn_ref_run run);
    string reasons[$];
    bit found = 0;
    foreach (run.candidates[index]) begin
      mkc_hn_ref_txn txn = run.candidates[index];
      bit abandoned_read = txn.abandoned && txn.is_io() && !txn.is_io_write();
      reasons.push_back(abandoned_read ? "" : "not the abandoned read");
      if (abandoned_read) found = 1;
    end
    if (!found || run.candidates.size() < 2) return;
    narrow(run, reasons, "hand-over");
    try_end(run);
  endfunction

  function void check_id_kind(mkc_hn_ref_run run, int id, string what);
    string reasons[$];
    foreach (run.candidates[index]) begin
      reasons.push_back(id_fits(id, run.candidates[index].tracker_kind()) ? "" : $sformatf(
                        "tracker %s is not of this request's pool", id_name(id)));
    end
    narrow(run, reasons, what);
  endfunction

  // END POINTS
  function void finish(mkc_hn_ref_run run, bit check);
    mkc_hn_ref_line entry = line_of(run.line);
    mkc_hn_ref_txn txn = run.txn();
    if (run.ended) return;
    run.ended = 1;
    close_phase(run.snoop_phase);
    close_phase(run.read_phase);
    close_phase(run.write_phase);
    if (txn != null) entry.doubtful &= ~(txn.optional & ~run.snooped);
    if (entry.run == run) entry.run = null;
    if (run.id >= 0 && id_runs.exists(run.id) && id_runs[run.id] == run) id_runs.delete(run.id);
    entry.last_end = cycle;
    if (txn != null) begin
      txn.finished = 1;
      txn.ended = cycle;
      foreach (entry.waiting[index]) begin
        if (entry.waiting[index] == txn) begin
          entry.waiting.delete(index);
          break;
        end
      end
      if (check && !run.abandoned) runs_done[int'(txn.flow)]++;
    end
    if (check && run.snooped != run.responded) begin
      fail($sformatf("line 0x%0h: transaction ended with snoop responses outstanding", run.line));
    end
  endfunction

  function bit responses_in(mkc_hn_ref_run run);
    return run.snooped == run.responded
        && ((run.data_announced & ~run.data_dropped) == 0 || run.data_valid);
  endfunction

  function void try_end(mkc_hn_ref_run run);
    mkc_hn_ref_txn txn = run.txn();
    bit done;
    if (run.ended || txn == null || run.candidates.size() != 1) return;
    if (run.abandoned) begin
      done = responses_in(run) && run.late_data == 0 && (!run.read_issued || run.read_done) &&
          (!run.write_issued || run.b_done);
      if (txn.is_io_write() && !run.acked && run.data_valid && !run.write_issued) done = 0;
      if (txn.late && run.snooped != txn.targets) done = 0;
      if (!run.read_issued && cycle <= run.read_late_until) done = 0;
      if (done) finish(run, 1);
      return;
    end
    // after a snoop or memory timeout the tracker waits for every late response
    if (run.timed_out) begin
      case (txn.flow)
        FLOW_SHARED_ALONE, FLOW_SHARED_SHARED, FLOW_SHARED_OWNED, FLOW_UNIQUE_DATA, FLOW_UPGRADE:
        done = run.answered && run.acked;
        FLOW_WRITE_BACK: done = run.completed;
        FLOW_SNAPSHOT_OWNED, FLOW_SNAPSHOT_MEMORY, FLOW_NO_SNOOP_READ: done = run.answered;
        FLOW_IO_WRITE, FLOW_IO_WRITE_NO_SNOOP:
        done = run.acked && (!write_needed(run) || run.b_done);
        default: done = 1;
      endcase
      if (done && run_quiet(run)) finish(run, 1);
      return;
    end
    case (txn.flow)
      FLOW_SHARED_ALONE, FLOW_SHARED_SHARED, FLOW_UNIQUE_DATA, FLOW_UPGRADE:
      done = run.answered && run.acked && (!run.read_issued || run.read_done);
      FLOW_SHARED_OWNED:
      done = run.answered && run.acked && (!run.data_valid || run.b_done)
          && (!run.read_issued || run.read_done);
      FLOW_WRITE_BACK, FLOW_EVICT, FLOW_RELEASE_ONLY: done = run.completed;
      FLOW_SNAPSHOT_OWNED, FLOW_SNAPSHOT_MEMORY, FLOW_NO_SNOOP_READ: done = run.answered;
      FLOW_IO_WRITE, FLOW_IO_WRITE_NO_SNOOP:
      done = run.acked && (write_needed(run) ? run.b_done : 1);
      FLOW_EVICTION:
      done = run.snooped == txn.targets && responses_in(run) && (!run.data_valid || run.b_done);
      default: done = 0;
    endcase
    if (done) finish(run, 1);
  endfunction

  function bit write_needed(mkc_hn_ref_run run);
    return run.acked && (run.commit || run.data_valid);
  endfunction

  // CONTROL
  function void clock(longint cycle);
    this.cycle = cycle;
    coherence.cycle = cycle;
    while (live.size() > 0 && live[0].finished && live[0].ended >= 0
           && live[0].ended + settings.free_lag < cycle) begin
      void'(live.pop_front());
    end
    if (late.size() > 0 && cycle > late[0].late_until) settle_late();
    if (timers.size() > 0) check_timers();
    while (late_reads.size() > 0 && cycle > late_reads[0].read_late_until) begin
      drop_late_read(late_reads.pop_front());
    end
  endfunction

  function void clear();
    lines.delete();
    id_runs.delete();
    reads.delete();
    writes.delete();
    b_waits.delete();
    live.delete();
    for (int port = 0; port <= MKC_HN_REF_MAX_AGENTS; port++) ports[port] = new();
    coherence.reset();
    link_reset = 0;
    late.delete();
    timers.delete();
    timeout_ticks = '{64, 64, 256};
    ar_since = -1;
    aw_since = -1;
    late_reads.delete();
  endfunction

  // The memory keeps its contents across a reset of the home, except the bytes of
  // writes that were still open.
  function void reset();
    mkc_hn_ref_line saved[longint];
    foreach (lines[line]) begin
      mkc_hn_ref_line entry = new();
      entry.memory = lines[line].memory;
      entry.memory_poison = lines[line].memory_poison;
      entry.memory_known = lines[line].memory_known;
      foreach (writes[index]) begin
        if (writes[index].line == line) entry.memory_known = '0;
      end
      foreach (b_waits[id]) begin
        foreach (b_waits[id][index]) begin
          if (b_waits[id][index].line == line) entry.memory_known = '0;
        end
      end
      entry.value = entry.memory;
      entry.value_poison = entry.memory_poison;
      entry.value_known = entry.memory_known;
      saved[line] = entry;
    end
    clear();
    lines = saved;
  endfunction

  function void memory_preload(longint line, mkc_hn_ref_data_t data, mkc_hn_ref_poison_t poison);
    mkc_hn_ref_line entry = line_of(line);
    entry.memory = data;
    entry.memory_poison = poison;
    entry.memory_known = '1;
    entry.value = data;
    entry.value_poison = poison;
    entry.value_known = '1;
    coherence.memory_written(line, data, '1, 0);
  endfunction

  // Chunks of a line that may leave the home poisoned, with any data, because the
  // testbench broke them in the data buffer. Zero ends the allowance.
  function void allow_poison(longint line, mkc_hn_ref_poison_t chunks);
    mkc_hn_ref_line entry = line_of(line);
    entry.poison_allowed = chunks;
  endfunction

  function mkc_hn_ref_mask_t chunk_bytes(mkc_hn_ref_poison_t chunks);
    mkc_hn_ref_mask_t bytes = '0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      if (chunks[chunk]) bytes[8*chunk+:8] = 8'hFF;
    end
    return bytes;
  endfunction

  // Compares one flit with its source, leaving out chunks the testbench broke.
  function void check_flit(string what, longint line, int row, int status, mkc_hn_ref_data_t data,
                           mkc_hn_ref_poison_t poison, mkc_hn_ref_data_t expected,
                           mkc_hn_ref_poison_t expected_poison);
    mkc_hn_ref_poison_t broken = poison_row(line_of(line).poison_allowed, row);
    mkc_hn_ref_mask_t compared = mask_row(~chunk_bytes(line_of(line).poison_allowed), row);
    mkc_hn_ref_poison_t poison_seen = poison_row(poison, 0);
    if (status == 0 && data_differs(data, expected, compared)) begin
      fail($sformatf("%s data differs from its source", what));
    end
    if (status < 2 && ((poison_seen ^ expected_poison) & ~broken) != 0) begin
      fail($sformatf("%s poison %b, expected %b", what, poison_seen, expected_poison));
    end
  endfunction

  function void expect_events(mkc_hn_ref_event_e kind, int count);
    possible_count[kind] += count;
  endfunction

  // REQUESTS
  function mkc_hn_ref_txn new_txn(int port, mkc_hn_ref_op_e op, int tag, longint line, bit resend);
    mkc_hn_ref_txn txn = new();
    txn.port = port;
    txn.op = op;
    txn.tag = tag;
    txn.line = line;
    txn.resend = resend;
    txn.accepted = cycle;
    return txn;
  endfunction

  // A refusal keeps its tag until it is resent, and the resend on the oldest granted refusal
  // is the one request that may carry that tag.
  function bit tag_busy(int port, int tag, bit resend);
    mkc_hn_ref_txn requests[$] = ports[port].tags[tag];
    foreach (requests[index]) begin
      if (!requests[index].answered && !requests[index].abandoned) return 1;
    end
    foreach (ports[port].refusals[index]) begin
      mkc_hn_ref_txn refusal = ports[port].refusals[index];
      if (refusal.tag != tag) continue;
      if (resend && index == 0 && refusal.credit_granted) continue;
      return 1;
    end
    return 0;
  endfunction

  function void accept(mkc_hn_ref_txn txn);
    mkc_hn_ref_port port = ports[txn.port];
    mkc_hn_ref_txn requests[$] = port.tags[txn.tag];
    requests.push_back(txn);
    port.tags[txn.tag] = requests;
    line_of(txn.line).waiting.push_back(txn);
    live.push_back(txn);
  endfunction

  // The resend must be the head of the port's refusals that have a grant.
  function bit take_resend(int port_index, mkc_hn_ref_op_e op, int tag, longint line);
    mkc_hn_ref_port port = ports[port_index];
    mkc_hn_ref_txn head;
    if (port.refusals.size() == 0 || !port.refusals[0].credit_granted) begin
      protocol(port_index, $sformatf("resend of tag %0d with no unmatched credit grant", tag));
      return 0;
    end
    head = port.refusals.pop_front();
    head.resent = 1;
    head.finished = 1;
    head.ended = cycle;
    if (head.op != op || head.tag != tag || head.line != line) begin
      fail($sformatf(
           "port %0d: resend %s tag %0d line 0x%0h is not the oldest refusal (%s)",
           port_index,
           op.name(),
           tag,
           line,
           head.describe()
           ));
    end
    return 1;
  endfunction

  function void cpu_request(int port, mkc_chi_req_t request);
    mkc_hn_ref_op_e op;
    mkc_hn_ref_txn txn;
    if (request.opcode > CHI_EVICT) begin
      protocol(port, "undefined request opcode");
      return;
    end
    op = mkc_hn_ref_op_e'(int'(request.opcode));
    if (tag_busy(port, request.tag, request.reserved)) begin
      protocol(port, $sformatf("request on tag %0d, which is not answered yet", request.tag));
      return;
    end
    if (request.reserved && !take_resend(port, op, request.tag, request.line_addr)) return;
    txn = new_txn(port, op, request.tag, request.line_addr, request.reserved);
    accept(txn);
    if (op inside {OP_WRITE_BACK, OP_EVICT}) coherence.release_requested(port, txn.line);
  endfunction

  function void io_request(mkc_fab_req_t request, bit write_lane);
    mkc_hn_ref_op_e op;
    mkc_hn_ref_txn txn;
    if (link_reset) fail("request on the I/O port before its first credit after the link reset");
    case (request.opcode)
      FAB_RD_SNAPSHOT: op = OP_READ_SNAPSHOT;
      FAB_RD_NOSNOOP:  op = OP_READ_NO_SNOOP;
      FAB_WR_FULL:     op = OP_WRITE_FULL;
      FAB_WR_PARTIAL:  op = OP_WRITE_PARTIAL;
      FAB_WR_NOSNOOP:  op = OP_WRITE_NO_SNOOP;
      default: begin
        protocol(MKC_HN_REF_IO_PORT, "undefined request opcode");
        return;
      end
    endcase
    if (write_lane != (op inside {OP_WRITE_FULL, OP_WRITE_PARTIAL, OP_WRITE_NO_SNOOP})) begin
      fail($sformatf("I/O request %s on the wrong lane", op.name()));
    end
    if (write_lane && request.tag >= settings.io_write_tags) begin
      protocol(MKC_HN_REF_IO_PORT, $sformatf("write tag %0d", request.tag));
      return;
    end
    if (tag_busy(MKC_HN_REF_IO_PORT, request.tag, request.reserved)) begin
      protocol(MKC_HN_REF_IO_PORT, $sformatf(
               "request on tag %0d, which is not answered yet", request.tag));
      return;
    end
    if (request.reserved && !take_resend(
            MKC_HN_REF_IO_PORT, op, request.tag, request.line_addr
        )) begin
      return;
    end
    txn = new_txn(MKC_HN_REF_IO_PORT, op, request.tag, request.line_addr, request.reserved);
    accept(txn);
  endfunction

  // Oldest request on the tag that still expects a message of the given sort.
  function mkc_hn_ref_txn find(int port, int tag, int sort);
    if (!ports[port].tags.exists(tag)) return null;
    foreach (ports[port].tags[tag][index]) begin
      mkc_hn_ref_txn txn = ports[port].tags[tag][index];
      if (txn.abandoned || txn.refused) continue;
      case (sort)
        0: if (!txn.answered) return txn;  // answer or retry
        1: if (txn.answered && !txn.acked && txn.op inside {OP_READ_SHARED, OP_READ_UNIQUE,
                                                             OP_CLEAN_UNIQUE, OP_WRITE_FULL,
                                                             OP_WRITE_PARTIAL,
                                                             OP_WRITE_NO_SNOOP}) return txn;
        2: if (txn.dbgrant && txn.rows_in < rows) return txn;  // write data
        default: ;
      endcase
    end
    return null;
  endfunction

  function void forget_tag(mkc_hn_ref_txn txn);
    mkc_hn_ref_port port = ports[txn.port];
    mkc_hn_ref_txn requests[$];
    if (!port.tags.exists(txn.tag)) return;
    requests = port.tags[txn.tag];
    foreach (requests[index]) begin
      if (requests[index] == txn) begin
        requests.delete(index);
        break;
      end
    end
    if (requests.size() == 0) port.tags.delete(txn.tag);
    else port.tags[txn.tag] = requests;
  endfunction

  // RETRY AND CREDIT GRANT
  // A refusal needs a full pool or an earlier refusal still waiting. Trackers that
  // ended within the free lag, and requests that arrived up to the lag later, count as
  // busy, because neither end point nor allocation is visible to the cycle.
  function bit refusal_possible(mkc_hn_ref_txn txn);
    bit write_pool = txn.is_io_write();
    int capacity = write_pool ? settings.io_write_trackers :
        settings.home_trackers - settings.num_cpu_ports - 1;
    int busy = 0;
    foreach (live[index]) begin
      mkc_hn_ref_txn other = live[index];
      if (other == txn || other.is_io_write() != write_pool) continue;
      if (other.refused && !other.resent) begin
        if (other.accepted <= txn.accepted
            && (!other.credit_granted || other.grant_cycle + settings.free_lag >= txn.accepted)) begin
          return 1;
        end
        continue;
      end
      if (other.accepted > txn.accepted + settings.free_lag
          || other.resend && other.accepted > txn.accepted)
        continue;
      if (other.finished && other.ended + settings.free_lag < txn.accepted) continue;
      busy++;
    end
    return busy >= capacity;
  endfunction

  function void retry(int port, int tag);
    mkc_hn_ref_txn txn = find(port, tag, 0);
    if (link_reset && port == MKC_HN_REF_IO_PORT) fail("retry to the bridge during its link reset");
    if (txn == null) begin
      fail($sformatf("port %0d: retry for tag %0d with no request outstanding", port, tag));
      return;
    end
    if (txn.resend) fail($sformatf("%s: resend refused", txn.describe()));
    if (txn.run != null || txn.dbgrant) begin
      fail($sformatf("%s: refused after it was served", txn.describe()));
    end
    if (!txn.resend && !refusal_possible(txn)) begin
      fail($sformatf(
           "%s: refused while its pool had a free tracker and no refusal waited", txn.describe()));
    end
    txn.refused = 1;
    txn.answered = 1;
    forget_tag(txn);
    begin
      mkc_hn_ref_line entry = line_of(txn.line);
      foreach (entry.waiting[index]) begin
        if (entry.waiting[index] == txn) begin
          entry.waiting.delete(index);
          break;
        end
      end
    end
    ports[port].refusals.push_back(txn);
    if (ports[port].early_grants > 0) begin
      ports[port].early_grants--;
      txn.credit_granted = 1;
      txn.grant_cycle = cycle;
    end
  endfunction

  function void credit_grant(int port);
    if (link_reset && port == MKC_HN_REF_IO_PORT) begin
      fail("credit grant to the bridge during its link reset");
    end
    foreach (ports[port].refusals[index]) begin
      if (!ports[port].refusals[index].credit_granted) begin
        ports[port].refusals[index].credit_granted = 1;
        ports[port].refusals[index].grant_cycle = cycle;
        return;
      end
    end
    // A grant may pass its retry, so it must match a request still open.
    begin
      int open = 0;
      foreach (live[index]) begin
        if (live[index].port == port && !live[index].answered && !live[index].resend
            && live[index].run == null && !live[index].dbgrant)
          open++;
      end
      if (ports[port].early_grants >= open) begin
        fail($sformatf("port %0d: credit grant with no refusal to match", port));
        return;
      end
    end
    ports[port].early_grants++;
  endfunction

  function void io_retry(int tag);
    retry(MKC_HN_REF_IO_PORT, tag);
  endfunction

  function void cpu_retry(int port, mkc_chi_rxrsp_t message);
    if (message.slice != settings.slice_id)
      fail($sformatf("port %0d: retry with slice %0d", port, message.slice));
    retry(port, message.tag);
  endfunction

  function void io_credit_grant();
    credit_grant(MKC_HN_REF_IO_PORT);
  endfunction

  function void cpu_credit_grant(int port, mkc_chi_rxreq_t message);
    if (message.slice != settings.slice_id || message.id != 0 || message.line_addr != 0) begin
      fail($sformatf("port %0d: credit grant fields", port));
    end
    credit_grant(port);
  endfunction

  function void io_message_slice(int slice);
    if (slice != settings.slice_id) fail($sformatf("I/O message with slice %0d", slice));
  endfunction

  // SNOOPS
  function void cpu_snoop(int port, mkc_chi_rxreq_t message);
    longint line = message.line_addr;
    int id = message.id;
    mkc_chi_rxreq_e kind = message.kind;
    mkc_hn_ref_run run;
    mkc_hn_ref_line entry = line_of(line);
    string reasons[$];
    string what = $sformatf("%s to agent %0d", kind.name(), port);
    if (message.slice != settings.slice_id)
      fail($sformatf("%s with slice %0d", what, message.slice));
    if ((id >> 7) == 2 && !id_runs.exists(id)) begin
      start_eviction(port, id, line);
    end
    run = run_for(id, line, 1, what);
    if (run == null) return;
    check_id_kind(run, id, what);
    foreach (run.candidates[index]) begin
      mkc_hn_ref_txn txn = run.candidates[index];
      if (!txn.is_io() && txn.port == port) reasons.push_back("snoop to the requester");
      else if (!txn.targets[port] && !txn.optional[port]) begin
        reasons.push_back("snoop to an agent the flow does not snoop");
      end else if (txn.snoop_kind != kind) begin
        reasons.push_back($sformatf("the flow sends %s", txn.snoop_kind.name()));
      end else if (txn.late) begin
        reasons.push_back(cycle > txn.late_until ? $sformatf(
                          "snoop later than cycle %0d after the link reset", MKC_HN_REF_LATE_LOOKUP) : "");
      end else if ((run.abandoned || txn.abandoned) && txn.op != OP_EVICTION
                   && !txn.is_io_write()) begin
        reasons.push_back("snoop after the link reset");
      end else reasons.push_back("");
    end
    narrow(run, reasons, what);

    // an agent a timed-out snoop may have left listed turns out to be listed
    if (entry.doubtful[port]) begin
      foreach (run.candidates[index]) begin
        if (run.candidates[index].optional[port]) run.candidates[index].targets[port] = 1;
      end
      entry.holders[port]  = 1;
      entry.doubtful[port] = 0;
    end
    if (run.snooped[port]) fail($sformatf("line 0x%0h: second snoop to agent %0d", line, port));
    if (!entry.holders[port]) begin
      fail($sformatf("line 0x%0h: %s, which the filter does not list", line, what));
    end
    run.snooped[port] = 1;
    run.kind_sent[port] = kind;
    if (run.snoop_phase == null) begin
      run.snoop_phase = start_phase(PHASE_SNOOP, line, cycle, timeout_ticks[PHASE_SNOOP]);
      run.snoop_phase.run = run;
    end
    coherence.snooped(port, line);
  endfunction

  // The snoop phase ends once every snoop is out and every response and its data are in.
  function void snoop_progress(mkc_hn_ref_run run);
    mkc_hn_ref_txn txn = run.txn();
    if (run.snoop_phase == null || !run.snoop_phase.open() || !responses_in(run)) return;
    if (run.candidates.size() == 1 && (run.snooped & txn.targets) != txn.targets) return;
    close_phase(run.snoop_phase);
  endfunction

  // An eviction takes a line with an entry and no transaction, for a request that must
  // allocate in a full set.
  function void start_eviction(int port, int id, longint line);
    mkc_hn_ref_line entry = line_of(line);
    mkc_hn_ref_txn txn;
    mkc_hn_ref_run run;
    int set = set_of(line);
    int used = 0;
    bit requester = 0;
    longint earliest = entry.last_end;  // no earlier cycle can have taken the victim
    longint first_request = -1;
    if (entry.run != null) drop_late_read(entry.run);
    if (entry.run != null) begin
      fail($sformatf("line 0x%0h: eviction of a line with a transaction", line));
      return;
    end
    if (entry.last_end >= cycle) begin
      fail($sformatf("line 0x%0h: eviction snoop in the cycle the line's transaction ended", line));
    end
    foreach (entry.waiting[index]) begin
      if (entry.waiting[index].is_io_write() && entry.waiting[index].dbgrant
          && !entry.waiting[index].abandoned) begin
        fail($sformatf("line 0x%0h: eviction of a line a granted bridge write waits on", line));
      end
    end
    if (entry.holders == 0) fail($sformatf("line 0x%0h: eviction of a line with no entry", line));
    foreach (lines[other]) begin
      mkc_hn_ref_line candidate = lines[other];
      if (set_of(other) != set) continue;
      if (candidate.holders != 0 || candidate.emptied + settings.free_lag >= cycle) used++;
      else if (candidate.run != null && candidate.run.txn() != null
               && candidate.run.txn().op inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_CLEAN_UNIQUE}
               && !candidate.run.answered)
        used++;
      if (other != line) begin
        foreach (candidate.waiting[index]) begin
          mkc_hn_ref_txn waiter = candidate.waiting[index];
          if (!allocates(waiter)) continue;
          requester = 1;
          if (first_request < 0 || waiter.accepted < first_request) first_request = waiter.accepted;
        end
      end
    end
    if (first_request > earliest) earliest = first_request;
    if (settings.entry_limit > 0) check_victim_waiters(line, earliest);
    if (used < settings.sf_ways) begin
      fail($sformatf("line 0x%0h: eviction while set %0d has a free way", line, set));
    end
    if (!requester) begin
      fail($sformatf("line 0x%0h: eviction with no request that must allocate in set %0d", line, set
           ));
    end
    txn = new_txn(15, OP_EVICTION, 0, line, 0);
    txn.finished = 0;
    run = new_run(line);
    plan(txn);
    txn.run = run;
    run.candidates.push_back(txn);
    bind_id(run, id, "eviction");
  endfunction

  // The victim was taken in cycle earliest or later. A request at the port entry_limit cycles
  // before that was in the hazard check by then, so its line could not be the victim.
  function void check_victim_waiters(longint line, longint earliest);
    mkc_hn_ref_line entry = line_of(line);
    foreach (entry.waiting[index]) begin
      mkc_hn_ref_txn txn = entry.waiting[index];
      if (txn.finished || txn.refused || txn.abandoned || !tag_clear(txn)) continue;
      if (txn.accepted + settings.entry_limit > earliest) continue;
      fail($sformatf(
           "line 0x%0h: eviction while %s, at the port in cycle %0d, waits on the line (victim taken in cycle %0d or later)",
           line,
           txn.describe(),
           txn.accepted,
           earliest
           ));
    end
  endfunction

  function void cpu_snoop_response(int port, mkc_chi_rsp_t response);
    int id = response.id;
    mkc_hn_ref_run run = id_runs.exists(id) ? id_runs[id] : null;
    mkc_hn_ref_line entry;
    mkc_chi_rxreq_e kind;
    bit shared = response.shared;
    bit data = response.data;
    if (run == null || !run.snooped[port] || run.responded[port]) begin
      protocol(port, $sformatf(
               "snoop response naming tracker %s with no snoop outstanding", id_name(id)));
      return;
    end
    entry = line_of(run.line);
    kind = run.kind_sent[port];
    if (run.snoop_phase != null && run.snoop_phase.fired) begin
      late_response(run, port, kind, shared, data);
      return;
    end
    if (run.snoop_phase != null && run.snoop_phase.may_fire(cycle)) run.window[port] = 1;
    run.responded[port] = 1;
    if (kind == CHI_SNP_UNIQUE && shared) begin
      protocol(port, "SnpUnique answered with shared set");
      shared = 0;
    end
    if (data && entry.owner != port) begin
      protocol(port, "snoop data from an agent that is not the unique owner");
      data = 0;
      run.data_dropped[port] = 1;
      run.data_announced[port] = 1;
    end
    if (!data && entry.owner == port && entry.owner_dirty) begin
      fail($sformatf(
           "line 0x%0h: agent %0d answered %s without the dirty line", run.line, port, kind.name()
           ));
    end
    if (data) begin
      run.data_announced[port] = 1;
      run.data_agent = port;
    end
    coherence.snoop_answered(port, run.line, kind, shared, data);
    case (kind)
      CHI_SNP_SHARED: begin
        if (!shared) drop_holder(entry, port);
        entry.owner = -1;
        entry.owner_dirty = 0;
      end
      CHI_SNP_UNIQUE: begin
        drop_holder(entry, port);
        if (entry.owner == port) begin
          entry.owner = -1;
          entry.owner_dirty = 0;
        end
      end
      default: if (data) entry.owner_dirty = 1;
    endcase
    snoop_progress(run);
    try_end(run);
  endfunction

  function void cpu_snoop_data(int port, mkc_chi_wdat_t header, mkc_hn_ref_data_t data,
                               mkc_hn_ref_poison_t poison);
    int id = header.id;
    mkc_hn_ref_run run = id_runs.exists(id) ? id_runs[id] : null;
    mkc_hn_ref_line entry;
    if (run == null || !run.data_announced[port] || run.data_agent != port && !run.data_dropped[port]) begin
      protocol(port, $sformatf("snoop data naming tracker %s with none outstanding", id_name(id)));
      return;
    end
    if (run.data_dropped[port]) begin
      if (run.late_data[port] && ++run.late_rows[port] >= rows) begin
        run.late_data[port] = 0;
        try_end(run);
      end
      return;
    end
    if (header.beat != run.data_rows || header.beat >= rows || header.last != (header.beat == rows - 1)) begin
      protocol(port, "snoop data flit out of order");
      return;
    end
    run.data = run.data & ~data_place('1, header.beat) | data_place(data, header.beat);
    run.data_poison = run.data_poison & ~poison_place('1, header.beat)
        | poison_place(poison, header.beat);
    run.data_rows++;
    if (run.data_rows < rows) return;
    run.data_valid = 1;
    entry = line_of(run.line);
    entry.value = run.data;
    entry.value_poison = run.data_poison;
    entry.value_known = '1;
    if (run.data_poison != 0) predict(EV_DATA_POISON, port, 0, 0, run.line, 1);
    coherence.snoop_data(port, run.line, run.data);
    snoop_progress(run);
    try_end(run);
  endfunction

  // ANSWERS TO A CACHING AGENT
  function void cpu_read_data(int port, mkc_chi_rdat_t header, mkc_hn_ref_data_t data,
                              mkc_hn_ref_poison_t poison);
    mkc_hn_ref_txn txn = find(port, header.tag, 0);
    mkc_hn_ref_run run;
    mkc_hn_ref_line entry;
    int row = header.beat;
    int status;
    int state;
    mkc_hn_ref_data_t expected;
    mkc_hn_ref_poison_t expected_poison;
    string what = $sformatf("read data row %0d", row);
    if (header.slice != settings.slice_id)
      fail($sformatf("port %0d: read data with slice %0d", port, header.slice));
    if (txn == null || !(txn.op inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_CLEAN_UNIQUE})) begin
      fail($sformatf("port %0d: read data for tag %0d with no read outstanding", port, header.tag));
      return;
    end
    run = claim(txn, what);
    entry = line_of(txn.line);
    if (!(txn.flow inside {FLOW_SHARED_ALONE, FLOW_SHARED_OWNED, FLOW_SHARED_SHARED,
                           FLOW_UNIQUE_DATA})) begin
      fail($sformatf("%s: answered with data in flow %s", txn.describe(), txn.flow.name()));
      return;
    end
    if (row >= rows || run.rows_sent[row]) begin
      fail($sformatf("%s: %s sent twice or beyond the line", txn.describe(), what));
      return;
    end
    if (!run.error_answer && header.status == 2 && !read_failed(run, row)) begin
      mkc_hn_ref_phase phase = timeout_seen(run);
      if (phase != null) fire(phase);
    end
    if (run.error_answer) begin
      error_flit($sformatf("%s: %s", txn.describe(), what), header.status, data, poison);
      status = 2;
      state  = 0;
    end else begin
      settle(run.snoop_phase);
      settle(run.read_phase);
      if (run.snooped != txn.targets) begin
        fail($sformatf(
             "%s: data sent before every snoop (snooped %b, expected %b)",
             txn.describe(),
             run.snooped,
             txn.targets
             ));
      end else if (!responses_in(run)) begin
        fail($sformatf("%s: data sent before every snoop response", txn.describe()));
      end
      if (run.data_valid) begin
        expected = data_row(run.data, row);
        expected_poison = poison_row(run.data_poison, row);
        status = 0;
        state = txn.flow == FLOW_UNIQUE_DATA ? CHI_STATE_UD : CHI_STATE_S;
      end else if (run.read_rows > row) begin
        expected = data_row(run.read_data, row);
        expected_poison = poison_row(run.read_poison, row);
        status = run.read_status[row];
        state = txn.flow == FLOW_SHARED_ALONE || txn.flow == FLOW_UNIQUE_DATA ? CHI_STATE_UC :
            CHI_STATE_S;
      end else begin
        fail($sformatf("%s: %s with neither snoop data nor its memory beat", txn.describe(), what));
        return;
      end
      if (header.status != status) begin
        fail($sformatf("%s: %s status %0d, expected %0d", txn.describe(), what, header.status, status
             ));
      end
      check_flit($sformatf("%s: %s", txn.describe(), what), txn.line, row, status, data, poison,
                 expected, expected_poison);
    end
    if (status == 0 && !entry.incoherent) begin
      mkc_hn_ref_mask_t known = entry.value_known & row_bytes(
          row
      ) & ~chunk_bytes(
          entry.poison_allowed
      );
      if (data_differs(data_place(data, row), entry.value, known)) begin
        fail($sformatf("%s: %s is not the line's latest value", txn.describe(), what));
      end
    end
    run.rows_sent[row] = 1;
    run.row_status[row] = header.status;
    run.row_state[row] = header.state;
    run.sent_data |= data_place(data, row);
    run.sent_poison |= poison_place(poison, row);
    if (header.status == 2 && header.state != 0) begin
      fail($sformatf("%s: %s at non-data error with state %0d", txn.describe(), what, header.state
           ));
    end else if (header.status != 2 && header.state != state && header.state != 0) begin
      fail($sformatf(
           "%s: %s granted state %0d, expected %0d", txn.describe(), what, header.state, state));
    end
    if (run.rows_sent != (rows == 2 ? 2'b11 : 2'b01)) return;
    grant_line(run, txn, state);
  endfunction

  // The last row settles whether the line is granted.
  function void grant_line(mkc_hn_ref_run run, mkc_hn_ref_txn txn, int state);
    mkc_hn_ref_line entry = line_of(txn.line);
    bit failed = 0;
    bit unspecified = 0;
    for (int row = 0; row < rows; row++) begin
      if (run.row_status[row] == 2) failed = 1;
      if (run.row_status[row] == 1) unspecified = 1;
    end
    for (int row = 0; row < rows; row++) begin
      if (!failed && run.row_state[row] != state) begin
        fail($sformatf(
             "%s: row %0d granted state %0d, expected %0d",
             txn.describe(),
             row,
             run.row_state[row],
             state
             ));
      end
    end
    run.answered = 1;
    txn.answered = 1;
    void'(start_req_phase(txn));
    if (failed) begin
      drop_holder(entry, txn.port);
      coherence.denied(txn.port, txn.line);
      return;
    end
    case (txn.flow)
      FLOW_SHARED_ALONE: begin
        entry.holders = agent_bit(txn.port);
        entry.owner = txn.port;
        entry.owner_dirty = 0;
      end
      FLOW_UNIQUE_DATA: begin
        entry.holders = agent_bit(txn.port);
        entry.owner = txn.port;
        entry.owner_dirty = state == CHI_STATE_UD;
      end
      default: begin
        entry.holders[txn.port] = 1;
        entry.owner = -1;
        entry.owner_dirty = 0;
      end
    endcase
    if (entry.holders == agent_bit(txn.port)) check_capacity(txn.line);
    coherence.granted(txn.port, txn.line, mkc_chi_state_e'(state), run.sent_data, !unspecified);
  endfunction

  // Lines whose entry may already be freed inside the home are not counted.
  function void check_capacity(longint line);
    int set = set_of(line);
    int used = 0;
    foreach (lines[other]) begin
      mkc_hn_ref_line entry = lines[other];
      if (set_of(other) != set || entry.holders == 0) continue;
      if (entry.run != null && entry.run.txn() != null
          && entry.run.txn().flow inside {FLOW_WRITE_BACK, FLOW_EVICT, FLOW_IO_WRITE,
                                          FLOW_EVICTION})
        continue;
      used++;
    end
    if (used > settings.sf_ways) begin
      fail($sformatf(
           "line 0x%0h: set %0d lists %0d lines in %0d ways", line, set, used, settings.sf_ways));
    end
  endfunction

  function void cpu_dbgrant(int port, mkc_chi_rxreq_t message);
    int tag = message.id[TAG_W-1:0];
    mkc_hn_ref_txn txn = find(port, tag, 0);
    mkc_hn_ref_run run;
    if (message.slice != settings.slice_id || message.id[HN_ID_W-1] || message.line_addr != 0) begin
      fail($sformatf("port %0d: data-buffer grant fields", port));
    end
    if (txn == null || txn.op != OP_WRITE_BACK) begin
      fail($sformatf(
           "port %0d: data-buffer grant for tag %0d with no WriteBack outstanding", port, tag));
      return;
    end
    run = claim(txn, "data-buffer grant");
    if (txn.flow != FLOW_WRITE_BACK) begin
      fail($sformatf("%s: data-buffer grant to a non-holder", txn.describe()));
    end
    if (run.dbgrant) fail($sformatf("%s: second data-buffer grant", txn.describe()));
    run.dbgrant = 1;
    txn.dbgrant = 1;
    void'(start_req_phase(txn));
  endfunction

  function void cpu_writeback_data(int port, mkc_chi_wdat_t header, mkc_hn_ref_data_t data,
                                   mkc_hn_ref_poison_t poison);
    int tag = header.id[TAG_W-1:0];
    mkc_hn_ref_txn txn = find(port, tag, 0);
    mkc_hn_ref_run run;
    if (txn == null || txn.op != OP_WRITE_BACK || !txn.dbgrant || txn.run == null) begin
      protocol(port, $sformatf("WriteBack data for tag %0d with no grant outstanding", tag));
      return;
    end
    run = txn.run;
    if (header.beat != run.wb_rows || header.beat >= rows || header.last != (header.beat == rows - 1)) begin
      protocol(port, "WriteBack data flit out of order");
      return;
    end
    run.wb_data = run.wb_data & ~data_place('1, header.beat) | data_place(data, header.beat);
    run.wb_poison = run.wb_poison & ~poison_place('1, header.beat)
        | poison_place(poison, header.beat);
    run.wb_rows++;
    if (run.wb_rows == rows) close_phase(txn.req_phase);
    if (run.wb_rows == rows && run.wb_poison != 0)
      predict(EV_DATA_POISON, port, tag, 1, txn.line, 1);
  endfunction

  function void cpu_completion(int port, mkc_chi_rxrsp_t message);
    mkc_hn_ref_txn txn = find(port, message.tag, 0);
    mkc_hn_ref_run run;
    mkc_hn_ref_line entry;
    int status = message.status;
    if (message.slice != settings.slice_id)
      fail($sformatf("port %0d: completion with slice %0d", port, message.slice));
    if (txn == null || !(txn.op inside {OP_CLEAN_UNIQUE, OP_WRITE_BACK, OP_EVICT})) begin
      fail($sformatf(
           "port %0d: completion for tag %0d with no such request outstanding", port, message.tag));
      return;
    end
    run = claim(txn, "completion");
    entry = line_of(txn.line);
    if (!run.error_answer && status == 2 && txn.flow inside {FLOW_UPGRADE, FLOW_WRITE_BACK}
        && !(run.b_done && run.b_status == 2)) begin
      mkc_hn_ref_phase phase = timeout_seen(run);
      if (phase != null) fire(phase);
    end
    case (txn.flow)
      FLOW_UPGRADE: begin
        // a non-data error leaves the requester in S
        if (run.error_answer) begin
          if (status != 2) begin
            fail($sformatf(
                 "%s: completion status %0d after a timeout, expected non-data error",
                 txn.describe(),
                 status
                 ));
          end
        end else begin
          settle(run.snoop_phase);
          if (run.snooped != txn.targets || !responses_in(run)) begin
            fail($sformatf("%s: completion before every snoop was answered", txn.describe()));
          end
          if (status != 0) fail($sformatf("%s: completion status %0d", txn.describe(), status));
          entry.holders = agent_bit(txn.port);
          entry.owner = txn.port;
          entry.owner_dirty = 0;
          coherence.upgraded(txn.port, txn.line);
        end
        run.answered = 1;
        txn.answered = 1;
        void'(start_req_phase(txn));
      end
      FLOW_WRITE_BACK: begin
        if (run.error_answer) begin
          if (status != 2) begin
            fail($sformatf(
                 "%s: completion status %0d after a timeout, expected non-data error",
                 txn.describe(),
                 status
                 ));
          end
        end else if (!run.dbgrant || run.wb_rows < rows || !run.write_done || !run.b_done) begin
          fail($sformatf("%s: completion before the WriteBack data reached memory", txn.describe()
               ));
        end else if (status != run.b_status) begin
          fail($sformatf(
               "%s: completion status %0d, B gave %0d", txn.describe(), status, run.b_status));
        end else settle(run.write_phase);
        remove_holder(entry, txn.port);
        coherence.released(txn.port, txn.line, run.wb_rows == rows, run.wb_data);
      end
      FLOW_EVICT, FLOW_RELEASE_ONLY: begin
        if (status != 0) fail($sformatf("%s: completion status %0d", txn.describe(), status));
        if (run.dbgrant)
          fail($sformatf("%s: non-holder given a data-buffer grant", txn.describe()));
        remove_holder(entry, txn.port);
        coherence.released(txn.port, txn.line, 0, '0);
      end
      default: begin
        fail($sformatf("%s: answered with a completion in flow %s", txn.describe(), txn.flow.name()
             ));
        return;
      end
    endcase
    run.completed = 1;
    run.answered = 1;
    txn.answered = 1;
    if (txn.flow != FLOW_UPGRADE) forget_tag(txn);
    try_end(run);
  endfunction

  function void drop_holder(mkc_hn_ref_line entry, int agent);
    if (entry.holders == agent_bit(agent)) entry.emptied = cycle;
    entry.holders[agent] = 0;
  endfunction

  function void remove_holder(mkc_hn_ref_line entry, int agent);
    drop_holder(entry, agent);
    if (entry.owner == agent) begin
      entry.owner = -1;
      entry.owner_dirty = 0;
    end
  endfunction

  function void cpu_ack(int port, int tag);
    mkc_hn_ref_txn txn = find(port, tag, 1);
    if (txn == null || txn.run == null) begin
      protocol(port, $sformatf("acknowledge for tag %0d with no transaction waiting for it", tag));
      return;
    end
    txn.acked = 1;
    txn.run.acked = 1;
    close_phase(txn.req_phase);
    forget_tag(txn);
    try_end(txn.run);
  endfunction

  // BRIDGE WRITES
  function void io_dbgrant(int tag);
    mkc_hn_ref_txn txn = find(MKC_HN_REF_IO_PORT, tag, 0);
    if (link_reset) fail("data-buffer grant to the bridge during its link reset");
    if (txn == null || !txn.is_io_write() || txn.dbgrant) begin
      fail($sformatf("I/O data-buffer grant for tag %0d with no write waiting for it", tag));
      return;
    end
    if (!tag_clear(txn)) begin
      fail($sformatf("%s: grant before the acknowledge of the tag's previous write", txn.describe()
           ));
    end
    txn.dbgrant = 1;
    void'(start_req_phase(txn));
  endfunction

  function void io_write_data(mkc_fab_wdat_t header, mkc_hn_ref_data_t data, mkc_hn_ref_mask_t mask,
                              mkc_hn_ref_poison_t poison);
    mkc_hn_ref_txn txn = find(MKC_HN_REF_IO_PORT, header.tag, 2);
    if (txn == null) begin
      protocol(MKC_HN_REF_IO_PORT, $sformatf(
               "write data for tag %0d with no grant outstanding", header.tag));
      return;
    end
    if (header.beat != txn.rows_in || header.beat >= rows || header.last != (header.beat == rows - 1)) begin
      protocol(MKC_HN_REF_IO_PORT, "write data flit out of order");
      return;
    end
    txn.new_data = txn.new_data & ~data_place('1, header.beat) | data_place(data, header.beat);
    txn.new_mask = txn.new_mask & ~mask_place('1, header.beat) | mask_place(mask, header.beat);
    txn.new_poison = txn.new_poison & ~poison_place('1, header.beat)
        | poison_place(poison, header.beat);
    txn.rows_in++;
    if (txn.rows_in == rows) close_phase(txn.req_phase);
    if (txn.rows_in == rows && txn.new_poison != 0) begin
      predict(EV_DATA_POISON, MKC_HN_REF_IO_PORT, txn.tag, 1, txn.line, 1);
    end
  endfunction

  function void io_completion(int tag, int status);
    mkc_hn_ref_txn txn = find(MKC_HN_REF_IO_PORT, tag, 0);
    mkc_hn_ref_run run;
    mkc_hn_ref_line entry;
    if (link_reset) fail("completion to the bridge during its link reset");
    if (txn == null || !txn.is_io_write() || !txn.dbgrant) begin
      fail($sformatf("I/O completion for tag %0d with no granted write outstanding", tag));
      return;
    end
    run = claim(txn, "completion");
    entry = line_of(txn.line);
    if (!run.error_answer && status == 2) begin
      mkc_hn_ref_phase phase = timeout_seen(run);
      if (phase != null) fire(phase);
    end
    if (run.error_answer) begin
      // agents that did not answer stay listed
      if (status != 2) begin
        fail($sformatf(
             "%s: completion status %0d after a timeout, expected non-data error",
             txn.describe(),
             status
             ));
      end
      run.completed = 1;
      run.answered = 1;
      txn.answered = 1;
      void'(start_req_phase(txn));
      return;
    end
    settle(run.snoop_phase);
    if (txn.rows_in < rows) fail($sformatf("%s: completion before the data is in", txn.describe()));
    if (run.snooped != txn.targets) begin
      fail($sformatf(
           "%s: completion without every snoop (snooped %b, expected %b)",
           txn.describe(),
           run.snooped,
           txn.targets
           ));
    end else if (!responses_in(run)) begin
      fail($sformatf("%s: completion before every snoop was answered", txn.describe()));
    end
    if (status != 0) fail($sformatf("%s: completion status %0d", txn.describe(), status));
    if (txn.flow == FLOW_IO_WRITE) begin
      if (entry.holders != 0) entry.emptied = cycle;
      entry.holders = '0;
      entry.owner = -1;
      entry.owner_dirty = 0;
    end
    run.completed = 1;
    run.answered = 1;
    txn.answered = 1;
    void'(start_req_phase(txn));
  endfunction

  function void io_ack(mkc_fab_ack_t ack);
    mkc_hn_ref_txn txn = find(MKC_HN_REF_IO_PORT, ack.tag, 1);
    mkc_hn_ref_run run;
    if (txn == null || txn.run == null) begin
      protocol(MKC_HN_REF_IO_PORT, $sformatf(
               "acknowledge for tag %0d with no write waiting", ack.tag));
      return;
    end
    run = txn.run;
    txn.acked = 1;
    run.acked = 1;
    run.commit = ack.commit;
    close_phase(txn.req_phase);
    forget_tag(txn);
    try_end(run);
  endfunction

  // BRIDGE READS
  function void io_read_data(mkc_fab_rdat_t header, mkc_hn_ref_data_t data,
                             mkc_hn_ref_poison_t poison);
    mkc_hn_ref_txn txn = find(MKC_HN_REF_IO_PORT, header.tag, 0);
    mkc_hn_ref_run run;
    mkc_hn_ref_line entry;
    int row = header.beat;
    int status;
    mkc_hn_ref_data_t expected;
    mkc_hn_ref_poison_t expected_poison;
    string what = $sformatf("read data row %0d", row);
    if (link_reset) fail("read data to the bridge during its link reset");
    if (txn == null || txn.is_io_write()) begin
      fail($sformatf("I/O read data for tag %0d with no read outstanding", header.tag));
      return;
    end
    run = claim(txn, what);
    entry = line_of(txn.line);
    if (row >= rows || run.rows_sent[row]) begin
      fail($sformatf("%s: %s sent twice or beyond the line", txn.describe(), what));
      return;
    end
    if (!run.error_answer && header.status == 2 && !read_failed(run, row)) begin
      mkc_hn_ref_phase phase = timeout_seen(run);
      if (phase != null) fire(phase);
    end
    if (run.error_answer) begin
      error_flit($sformatf("%s: %s", txn.describe(), what), header.status, data, poison);
      status = 2;
    end else begin
      settle(run.snoop_phase);
      settle(run.read_phase);
      if (run.snooped != txn.targets || !responses_in(run)) begin
        fail($sformatf("%s: data sent before the owner's snoop response", txn.describe()));
      end
      if (run.data_valid) begin
        expected = data_row(run.data, row);
        expected_poison = poison_row(run.data_poison, row);
        status = 0;
      end else if (run.read_rows > row) begin
        expected = data_row(run.read_data, row);
        expected_poison = poison_row(run.read_poison, row);
        status = run.read_status[row];
      end else begin
        fail($sformatf("%s: %s with neither snoop data nor its memory beat", txn.describe(), what));
        return;
      end
      if (header.status != status) begin
        fail($sformatf("%s: %s status %0d, expected %0d", txn.describe(), what, header.status, status
             ));
      end
      check_flit($sformatf("%s: %s", txn.describe(), what), txn.line, row, status, data, poison,
                 expected, expected_poison);
    end
    if (status == 0 && txn.flow != FLOW_NO_SNOOP_READ && !entry.incoherent) begin
      mkc_hn_ref_mask_t known = entry.value_known & row_bytes(
          row
      ) & ~chunk_bytes(
          entry.poison_allowed
      );
      if (data_differs(data_place(data, row), entry.value, known)) begin
        fail($sformatf("%s: %s is not the line's latest value", txn.describe(), what));
      end
    end
    run.rows_sent[row] = 1;
    if (run.rows_sent != (rows == 2 ? 2'b11 : 2'b01)) return;
    run.answered = 1;
    txn.answered = 1;
    forget_tag(txn);
    try_end(run);
  endfunction

  // MEMORY
  function bit burst_fields(string what, logic [47:0] addr, logic [7:0] len, logic [2:0] size,
                            logic [1:0] burst);
    int size_expected = settings.data_width == 512 ? 6 : 5;
    if (addr[5:0] != 0 || len != rows - 1 || size != size_expected || burst != 2'd1) begin
      fail($sformatf(
           "%s: address 0x%0h, length %0d, size %0d, burst %0d", what, addr, len, size, burst));
      return 0;
    end
    return 1;
  endfunction

  function void mem_ar(int id, logic [47:0] addr, logic [7:0] len, logic [2:0] size,
                       logic [1:0] burst);
    longint line = addr >> OFFSET_W;
    mkc_hn_ref_line entry = line_of(line);
    mkc_hn_ref_run run;
    mkc_hn_ref_burst record;
    string reasons[$];
    string what = $sformatf("memory read of tracker %s", id_name(id));
    void'(burst_fields(what, addr, len, size, burst));
    if (entry.burst_open)
      fail($sformatf("line 0x%0h: %s while a burst is outstanding", line, what));
    if (id_runs.exists(id) && id_runs[id].line == line && id_runs[id].read_done) begin
      hand_over(id_runs[id]);
    end
    run = run_for(id, line, 1, what);
    record = new();
    record.id = id;
    record.line = line;
    record.run = run;
    record.phase = start_phase(PHASE_MEM, line, ar_since >= 0 ? ar_since : cycle,
                               ar_since >= 0 ? ar_ticks : timeout_ticks[PHASE_MEM]);
    record.phase.run = run;
    ar_since = -1;
    reads[id].push_back(record);
    entry.burst_open = 1;
    if (run == null) return;
    run.read_phase = record.phase;
    check_id_kind(run, id, what);
    foreach (run.candidates[index]) begin
      reasons.push_back(read_refusal(run, run.candidates[index]));
    end
    narrow(run, reasons, what);
    run.read_issued = 1;
  endfunction

  function string read_refusal(mkc_hn_ref_run run, mkc_hn_ref_txn txn);
    if (run.read_issued) return "second memory read";
    if (txn.owner >= 0 && run.dropped[txn.owner]
        && txn.flow inside {FLOW_UNIQUE_DATA, FLOW_SHARED_OWNED, FLOW_SNAPSHOT_OWNED}) begin
      return "memory read after the owner's snoop timed out";
    end
    if (txn.late) begin
      if (cycle > txn.late_until) begin
        return $sformatf("memory read later than cycle %0d after the link reset", MKC_HN_REF_LATE_LOOKUP);
      end
      if (!(txn.flow inside {FLOW_SNAPSHOT_MEMORY, FLOW_NO_SNOOP_READ})) begin
        return "memory read after the link reset that the lookup did not decide";
      end
      return "";
    end
    if (run.abandoned || txn.abandoned) begin
      return cycle <= run.read_late_until ? "" : "memory read after the link reset";
    end
    case (txn.flow)
      FLOW_SHARED_ALONE, FLOW_SHARED_SHARED, FLOW_SNAPSHOT_MEMORY, FLOW_NO_SNOOP_READ: return "";
      FLOW_UNIQUE_DATA: begin
        if (txn.owner < 0) return "";
        if (!run.responded[txn.owner]) return "read before the owner's snoop response";
        if (run.data_announced[txn.owner] && !run.data_dropped[txn.owner]) begin
          return "read although the owner returned data";
        end
        return "";
      end
      FLOW_SHARED_OWNED, FLOW_SNAPSHOT_OWNED: begin
        if (!run.responded[txn.owner]) return "read before the owner's snoop response";
        if (run.data_announced[txn.owner] && !run.data_dropped[txn.owner]) begin
          return "read although the owner returned data";
        end
        return "";
      end
      default: return $sformatf("flow %s reads no memory", txn.flow.name());
    endcase
  endfunction

  function void mem_r(int id, mkc_hn_ref_data_t data, logic [1:0] resp, bit last,
                      mkc_hn_ref_poison_t user);
    mkc_hn_ref_burst record;
    mkc_hn_ref_line entry;
    mkc_hn_ref_run run;
    int row;
    if (!reads.exists(id) || reads[id].size() == 0) begin
      protocol(MKC_HN_REF_MEM_PORT, $sformatf("R with ID %s and no read outstanding", id_name(id)));
      return;
    end
    record = reads[id][0];
    row = record.beats++;
    entry = line_of(record.line);
    run = record.run;
    if (last != (row == rows - 1))
      fail($sformatf("R of tracker %s: RLAST wrong on beat %0d", id_name(id), row));
    if (resp >= 2) record.read_failed = 1;
    if (poison_row(user, 0) != 0) record.read_poisoned = 1;
    if (resp < 2) begin
      mkc_hn_ref_mask_t known = entry.memory_known & row_bytes(row);
      mkc_hn_ref_mask_t fresh = ~entry.memory_known & row_bytes(row);
      mkc_hn_ref_data_t placed = data_place(data, row);
      mkc_hn_ref_poison_t placed_poison = poison_place(user, row);
      if (data_differs(placed, entry.memory, known)) begin
        fail($sformatf("line 0x%0h: memory returned row %0d unlike its last write", record.line, row
             ));
      end
      entry.memory = entry.memory & ~mkc_hn_ref_byte_bits(fresh)
          | placed & mkc_hn_ref_byte_bits(fresh);
      entry.memory_poison = entry.memory_poison & ~mkc_hn_ref_chunks(fresh)
          | placed_poison & mkc_hn_ref_chunks(fresh);
      entry.memory_known |= fresh;
      if (entry.owner < 0 || run != null && run.txn() != null && run.txn().flow != FLOW_NO_SNOOP_READ) begin
        mkc_hn_ref_mask_t unknown = ~entry.value_known & row_bytes(row) & entry.memory_known;
        entry.value = entry.value & ~mkc_hn_ref_byte_bits(unknown)
            | entry.memory & mkc_hn_ref_byte_bits(unknown);
        entry.value_poison = entry.value_poison & ~mkc_hn_ref_chunks(unknown)
            | entry.memory_poison & mkc_hn_ref_chunks(unknown);
        entry.value_known |= unknown;
      end
      coherence.memory_read(record.line, entry.memory, entry.memory_known);
    end
    if (run != null) begin
      run.read_data = run.read_data & ~data_place('1, row) | data_place(data, row);
      run.read_poison = run.read_poison & ~poison_place('1, row) | poison_place(user, row);
      run.read_status[row] = mkc_hn_ref_status(resp);
      run.read_rows = row + 1;
    end
    if (!last && row < rows - 1) return;
    void'(reads[id].pop_front());
    entry.burst_open = 0;
    close_phase(record.phase);
    if (record.read_failed)
      response_event(record.phase, EV_MEM_READ, run, record.line);
    if (record.read_poisoned)
      response_event(record.phase, EV_MEM_POISON, run, record.line);
    if (run != null) begin
      run.read_done = 1;
      try_end(run);
    end
  endfunction

  // A late response of a timed-out burst is dropped and not logged.
  function void response_event(mkc_hn_ref_phase phase, mkc_hn_ref_event_e kind, mkc_hn_ref_run run,
                               longint line);
    if (phase.fired) return;
    if (phase.free) possible_count[kind]++;
    else predict(kind, run_port(run), run_tag(run), run_tagged(run), line, 1);
  endfunction

  function int run_port(mkc_hn_ref_run run);
    if (run == null || run.candidates.size() != 1) return 15;
    return run.txn().port;
  endfunction

  function int run_tag(mkc_hn_ref_run run);
    if (run == null || run.candidates.size() != 1) return 0;
    return run.txn().tag;
  endfunction

  function bit run_tagged(mkc_hn_ref_run run);
    return run != null && run.candidates.size() == 1 && run.txn().op != OP_EVICTION;
  endfunction

  function void mem_aw(int id, logic [47:0] addr, logic [7:0] len, logic [2:0] size,
                       logic [1:0] burst);
    longint line = addr >> OFFSET_W;
    mkc_hn_ref_line entry = line_of(line);
    mkc_hn_ref_run run;
    mkc_hn_ref_burst record;
    string reasons[$];
    string what = $sformatf("memory write of tracker %s", id_name(id));
    void'(burst_fields(what, addr, len, size, burst));
    if (entry.burst_open)
      fail($sformatf("line 0x%0h: %s while a burst is outstanding", line, what));
    run = run_for(id, line, 0, what);
    record = new();
    record.id = id;
    record.line = line;
    record.write = 1;
    record.run = run;
    record.phase = start_phase(PHASE_MEM, line, aw_since >= 0 ? aw_since : cycle,
                               aw_since >= 0 ? aw_ticks : timeout_ticks[PHASE_MEM]);
    record.phase.run = run;
    aw_since = -1;
    writes.push_back(record);
    entry.burst_open = 1;
    if (run == null) return;
    run.write_phase = record.phase;
    check_id_kind(run, id, what);
    foreach (run.candidates[index]) begin
      reasons.push_back(write_refusal(run, run.candidates[index]));
    end
    narrow(run, reasons, what);
    run.write_issued = 1;
  endfunction

  function string write_refusal(mkc_hn_ref_run run, mkc_hn_ref_txn txn);
    if (run.write_issued) return "second memory write";
    case (txn.flow)
      FLOW_SHARED_OWNED, FLOW_EVICTION: begin
        if (run.data_agent < 0 || run.data_dropped[run.data_agent])
          return "write with no snoop data";
        return "";
      end
      FLOW_WRITE_BACK: return run.dbgrant ? "" : "write before the data-buffer grant";
      FLOW_IO_WRITE, FLOW_IO_WRITE_NO_SNOOP: begin
        if (run.abandoned && !run.acked) begin
          return run.data_valid && responses_in(run) ? "" :
              "write of an abandoned bridge write with no dirty old line";
        end
        if (!run.acked) return "write before the acknowledge";
        if (!run.commit && !run.data_valid) return "write after an abort with an empty old line";
        return "";
      end
      default: return $sformatf("flow %s writes no memory", txn.flow.name());
    endcase
  endfunction

  // What a run writes to memory, once it is known.
  function bit write_content(mkc_hn_ref_run run, output mkc_hn_ref_data_t data,
                             output mkc_hn_ref_mask_t strobe, output mkc_hn_ref_poison_t poison);
    mkc_hn_ref_txn txn = run.txn();
    data = '0;
    strobe = '1;
    poison = '0;
    if (txn == null) return 0;
    case (txn.flow)
      FLOW_SHARED_OWNED, FLOW_EVICTION: begin
        data = run.data;
        poison = run.data_poison;
        return run.data_valid;
      end
      FLOW_WRITE_BACK: begin
        data = run.wb_data;
        poison = run.wb_poison;
        return run.wb_rows == rows;
      end
      FLOW_IO_WRITE, FLOW_IO_WRITE_NO_SNOOP: begin
        mkc_hn_ref_poison_t masked_chunks = mkc_hn_ref_chunks(txn.new_mask);
        if (!run.acked || !run.commit) begin
          data = run.data;
          poison = run.data_poison;
          return run.data_valid;
        end
        if (txn.op == OP_WRITE_PARTIAL && run.data_valid) begin
          mkc_hn_ref_data_t bits = mkc_hn_ref_byte_bits(txn.new_mask);
          data = txn.new_data & bits | run.data & ~bits;
          poison = txn.new_poison & masked_chunks
              | run.data_poison & mkc_hn_ref_chunks(~txn.new_mask);
          return 1;
        end
        data = txn.new_data;
        strobe = txn.new_mask;
        poison = txn.new_poison & masked_chunks;
        return txn.rows_in == rows;
      end
      default: return 0;
    endcase
  endfunction

  function void mem_w(mkc_hn_ref_data_t data, mkc_hn_ref_mask_t strb, bit last,
                      mkc_hn_ref_poison_t user);
    mkc_hn_ref_burst record;
    mkc_hn_ref_line entry;
    mkc_hn_ref_data_t expected;
    mkc_hn_ref_mask_t strobe;
    mkc_hn_ref_poison_t poison;
    mkc_hn_ref_mask_t row_strobe;
    int row;
    if (writes.size() == 0) begin
      fail("W beat with no AW before it");
      return;
    end
    record = writes[0];
    row = record.beats++;
    entry = line_of(record.line);
    if (last != (row == rows - 1))
      fail($sformatf("W of tracker %s: WLAST wrong on beat %0d", id_name(record.id), row));
    if (record.run != null && write_content(record.run, expected, strobe, poison)) begin
      mkc_hn_ref_poison_t broken = poison_row(entry.poison_allowed, row);
      mkc_hn_ref_mask_t strobe_seen = mask_row(mask_place(strb, 0), 0);
      mkc_hn_ref_mask_t strobe_expected = mask_row(strobe, row);
      mkc_hn_ref_mask_t compared = strobe & row_bytes(row) & ~chunk_bytes(entry.poison_allowed);
      mkc_hn_ref_poison_t poison_seen = poison_row(user, 0);
      mkc_hn_ref_poison_t poison_expected = poison_row(poison, row);
      string where = $sformatf("line 0x%0h: W row %0d", record.line, row);
      if (strobe_seen != strobe_expected) begin
        fail($sformatf("%s strobes %h, expected %h", where, strobe_seen, strobe_expected));
      end
      if (data_differs(data_place(data, row), expected, compared)) begin
        fail($sformatf("%s data is not the expected line", where));
      end
      if (((poison_seen ^ poison_expected) & ~broken) != 0) begin
        fail($sformatf("%s poison %b, expected %b", where, poison_seen, poison_expected));
      end
    end else if (record.run != null) begin
      fail($sformatf("line 0x%0h: W row %0d before its data is known", record.line, row));
    end
    row_strobe = mask_place(strb, row);
    entry.memory = entry.memory & ~mkc_hn_ref_byte_bits(row_strobe)
        | data_place(data, row) & mkc_hn_ref_byte_bits(row_strobe);
    entry.memory_poison = entry.memory_poison & ~mkc_hn_ref_chunks(row_strobe)
        | poison_place(user, row) & mkc_hn_ref_chunks(row_strobe);
    entry.memory_known |= row_strobe;
    record.written |= row_strobe;
    if (!last && row < rows - 1) return;
    void'(writes.pop_front());
    b_waits[record.id].push_back(record);
    if (record.run != null) begin
      record.run.write_done = 1;
      written(record.run, record);
    end
  endfunction

  // The line's value follows every write that reaches memory.
  function void written(mkc_hn_ref_run run, mkc_hn_ref_burst record);
    mkc_hn_ref_line entry = line_of(record.line);
    mkc_hn_ref_txn txn = run.txn();
    bit no_snoop = txn != null && txn.flow == FLOW_IO_WRITE_NO_SNOOP;
    entry.value = entry.memory;
    entry.value_poison = entry.memory_poison;
    entry.value_known = entry.memory_known;
    if (txn != null && txn.is_io_write()) begin
      coherence.memory_written(record.line, entry.memory, record.written, no_snoop);
      if (no_snoop && entry.holders != 0) entry.incoherent = 1;
    end
    if (entry.holders == 0) entry.incoherent = 0;
  endfunction

  function void mem_b(int id, logic [1:0] resp);
    mkc_hn_ref_burst record;
    mkc_hn_ref_line entry;
    mkc_hn_ref_run run;
    if (!b_waits.exists(id) || b_waits[id].size() == 0) begin
      protocol(MKC_HN_REF_MEM_PORT, $sformatf("B with ID %s and no write outstanding", id_name(id)
               ));
      return;
    end
    record = b_waits[id].pop_front();
    entry = line_of(record.line);
    run = record.run;
    entry.burst_open = 0;
    close_phase(record.phase);
    if (resp >= 2) begin
      response_event(record.phase, EV_MEM_WRITE, run, record.line);
      entry.memory_known &= ~record.written;
      entry.value_known &= ~record.written;
    end
    if (run == null) return;
    run.b_done = 1;
    run.b_status = mkc_hn_ref_status(resp);
    try_end(run);
  endfunction

  // LINK RESET
  // Acknowledges already in are carried out, and everything else of the bridge is dropped
  // or rolled back as an abort. A request that has shown nothing may have had its lookup
  // already, so it stays a candidate for the snoops and memory read that lookup decided
  // until the late limit.
  function void io_link_reset();
    mkc_hn_ref_port port = ports[MKC_HN_REF_IO_PORT];
    mkc_hn_ref_txn tag_blocked[$];
    if (link_reset) return;
    link_reset = 1;
    link_reset_cycle = cycle;
    port.refusals.delete();
    port.early_grants = 0;
    foreach (live[index]) begin
      if (live[index].port == MKC_HN_REF_IO_PORT) close_phase(live[index].req_phase);
    end

    // requests still waiting for their tag's acknowledge had no lookup
    foreach (live[index]) begin
      if (live[index].port == MKC_HN_REF_IO_PORT && !live[index].finished && !tag_clear(live[index]))
        tag_blocked.push_back(live[index]);
    end

    foreach (live[index]) begin
      mkc_hn_ref_txn txn = live[index];
      mkc_hn_ref_run run = txn.run;
      if (txn.port != MKC_HN_REF_IO_PORT || txn.finished) continue;
      if (txn.acked) continue;
      if (run != null && run.candidates.size() > 1 && !txn.is_io_write()
          && (run.snooped != 0 || run.read_issued)) begin
        txn.abandoned = 1;
        continue;
      end
      if (run == null || run.candidates.size() != 1 && !txn.is_io_write()
          || run.snooped == 0 && !run.read_issued && !run.completed) begin
        if (run != null) begin
          foreach (run.candidates[slot]) begin
            if (run.candidates[slot] == txn) run.candidates.delete(slot);
          end
          if (run.candidates.size() == 0 && !run.ended) begin
            mkc_hn_ref_line entry = line_of(run.line);
            run.ended = 1;
            if (entry.run == run) entry.run = null;
            if (run.id >= 0 && id_runs.exists(run.id)) id_runs.delete(run.id);
          end
          txn.run = null;
        end
        if (txn.refused || blocked(tag_blocked, txn)) drop(txn);
        else begin
          txn.abandoned = 1;
          txn.late = 1;
          txn.late_until = cycle + MKC_HN_REF_LATE_LOOKUP;
          late.push_back(txn);
        end
        continue;
      end
      txn.abandoned = 1;
      run.abandoned = 1;
      foreach (run.candidates[slot]) begin
        if (run.candidates[slot] != txn) release_candidate(run.candidates[slot]);
      end
      run.candidates.delete();
      run.candidates.push_back(txn);
      if (read_may_follow(run, txn)) begin
        run.read_late_until = cycle + MKC_HN_REF_LATE_LOOKUP;
        late_reads.push_back(run);
      end
      try_end(run);
    end
    foreach (port.tags[tag]) begin
      mkc_hn_ref_txn kept[$];
      foreach (port.tags[tag][index]) begin
        if (port.tags[tag][index].acked && !port.tags[tag][index].finished) begin
          kept.push_back(port.tags[tag][index]);
        end
      end
      port.tags[tag] = kept;
    end
  endfunction

  function bit blocked(mkc_hn_ref_txn list[$], mkc_hn_ref_txn txn);
    foreach (list[index]) if (list[index] == txn) return 1;
    return 0;
  endfunction

  // A bridge read whose owner answered its SnpOnce without data before the link reset may
  // have decided its memory read then, and the AR of a decided read still comes.
  function bit read_may_follow(mkc_hn_ref_run run, mkc_hn_ref_txn txn);
    if (txn.flow != FLOW_SNAPSHOT_OWNED || run.read_issued || !responses_in(run)) return 0;
    return !run.data_announced[txn.owner] || run.data_dropped[txn.owner];
  endfunction

  // A message of another transaction on the line or the tracker, the late limit or the
  // port's first credit shows that the read was not issued and the tracker freed at the
  // link reset.
  function void drop_late_read(mkc_hn_ref_run run);
    if (run == null || run.read_late_until < 0 || run.read_issued) return;
    run.read_late_until = -1;
    try_end(run);
  endfunction

  // Past the late limit, or at the port's first credit, a request that nothing was seen
  // for had no lookup. It counts as dropped at the link reset, because its tracker would
  // have freed there. A read that shares a run whose snoops or memory read its lookup may
  // have decided stays a candidate, as a read abandoned after its lookup.
  function void settle_late(bit credit = 0);
    mkc_hn_ref_txn kept[$];
    foreach (late[index]) begin
      mkc_hn_ref_txn txn = late[index];
      mkc_hn_ref_run run = txn.run;
      if (txn.finished) continue;
      if (!credit && cycle <= txn.late_until) begin
        kept.push_back(txn);
        continue;
      end
      if (run != null && run.candidates.size() > 1 && !txn.is_io_write()
          && (run.read_issued || run.snooped != 0)) begin
        txn.late = 0;
        continue;
      end
      if (run == null || run.candidates.size() > 1) begin
        if (run != null) begin
          foreach (run.candidates[slot]) begin
            if (run.candidates[slot] == txn) run.candidates.delete(slot);
          end
        end
        drop(txn);
        txn.ended = link_reset_cycle;
        continue;
      end
      if (cycle <= txn.late_until) begin
        kept.push_back(txn);
        continue;
      end
      if (run.snooped != txn.targets) begin
        fail($sformatf(
             "%s: snoops to %b missing %0d cycles after the link reset, %b were sent",
             txn.describe(),
             txn.targets,
             MKC_HN_REF_LATE_LOOKUP,
             run.snooped
             ));
        txn.targets = run.snooped;
        try_end(run);
      end
    end
    late = kept;
  endfunction

  function void drop(mkc_hn_ref_txn txn);
    mkc_hn_ref_line entry = line_of(txn.line);
    txn.abandoned = 1;
    txn.finished = 1;
    txn.ended = cycle;
    txn.run = null;
    foreach (entry.waiting[index]) begin
      if (entry.waiting[index] == txn) begin
        entry.waiting.delete(index);
        break;
      end
    end
  endfunction

  function void io_credit();
    if (!link_reset) return;
    settle_late(1);
    foreach (late_reads[index]) drop_late_read(late_reads[index]);
    late_reads.delete();
    foreach (live[index]) begin
      mkc_hn_ref_run run = live[index].run;
      if (live[index].abandoned && run != null && run.candidates.size() > 1
          && responses_in(run) && (!run.read_issued || run.read_done))
        continue;
      if (live[index].abandoned && run != null && run.candidates.size() > 1
          && live[index].is_io() && !live[index].is_io_write()) begin
        leave_run(run, live[index]);
        continue;
      end
      if (live[index].port == MKC_HN_REF_IO_PORT && !live[index].finished
          && !live[index].refused) begin
        fail($sformatf(
             "%s: I/O credit after the link reset while it is still open", live[index].describe()));
      end
    end
    link_reset = 0;
  endfunction

  // TIMEOUTS
  function void register_write(int address, logic [31:0] data, logic [3:0] strobe);
    int          index;
    logic [15:0] ticks;
    case (address)
      MKC_HN_REF_SNOOP_TIMEOUT: index = PHASE_SNOOP;
      MKC_HN_REF_MEM_TIMEOUT:   index = PHASE_MEM;
      MKC_HN_REF_REQ_TIMEOUT:   index = PHASE_REQ;
      default: return;
    endcase
    ticks = 16'(timeout_ticks[index]);
    if (strobe[0]) ticks[7:0] = data[7:0];
    if (strobe[1]) ticks[15:8] = data[15:8];
    timeout_ticks[index] = int'(ticks);
  endfunction

  function void mem_valid(bit arvalid, bit awvalid);
    if (arvalid && ar_since < 0) begin
      ar_since = cycle;
      ar_ticks = timeout_ticks[PHASE_MEM];
    end
    if (awvalid && aw_since < 0) begin
      aw_since = cycle;
      aw_ticks = timeout_ticks[PHASE_MEM];
    end
  endfunction

  function mkc_hn_ref_event_e phase_event(mkc_hn_ref_phase phase);
    case (phase.kind)
      PHASE_SNOOP: return EV_SNP_TIMEOUT;
      PHASE_MEM:   return EV_MEM_TIMEOUT;
      default:     return EV_REQ_TIMEOUT;
    endcase
  endfunction

  function mkc_hn_ref_phase start_phase(mkc_hn_ref_phase_e kind, longint line, longint start,
                                        int ticks);
    mkc_hn_ref_phase phase = new();
    int spread = settings.home_trackers + settings.io_write_trackers + settings.evict_trackers;
    phase.kind  = kind;
    phase.line  = line;
    phase.start = start;
    phase.ticks = ticks;
    phase.early = start + longint'(MKC_HN_REF_TICK) * ticks;
    phase.late  = start + longint'(MKC_HN_REF_TICK) * (ticks + 2) + spread;
    if (ticks != 0) timers.push_back(phase);
    return phase;
  endfunction

  function mkc_hn_ref_phase start_req_phase(mkc_hn_ref_txn txn);
    mkc_hn_ref_phase phase = start_phase(PHASE_REQ, txn.line, cycle, timeout_ticks[PHASE_REQ]);
    phase.txn = txn;
    txn.req_phase = phase;
    return phase;
  endfunction

  // Inside the window the outcome stays open until the ports show it.
  function void close_phase(mkc_hn_ref_phase phase);
    if (phase == null || !phase.open()) return;
    phase.closed = cycle;
    if (phase.ticks != 0 && cycle >= phase.early) begin
      phase.free = 1;
      possible_count[phase_event(phase)]++;
    end
  endfunction

  // An answer sent as if the phase had not timed out settles a phase closed in the window.
  function void settle(mkc_hn_ref_phase phase);
    if (phase == null || !phase.free) return;
    phase.free = 0;
    possible_count[phase_event(phase)]--;
  endfunction

  function void check_timers();
    mkc_hn_ref_phase kept[$];
    foreach (timers[index]) begin
      mkc_hn_ref_phase phase = timers[index];
      if (!phase.open()) continue;
      if (cycle > phase.late) begin
        fire(phase);
        continue;
      end
      kept.push_back(phase);
    end
    timers = kept;
  endfunction

  // The phase of a run that a non-data error, which no failing response explains, shows
  // to have timed out.
  function mkc_hn_ref_phase timeout_seen(mkc_hn_ref_run run);
    if (run.snoop_phase != null && run.snoop_phase.may_fire(cycle)) return run.snoop_phase;
    if (run.read_phase != null && run.read_phase.may_fire(cycle)) return run.read_phase;
    if (run.write_phase != null && run.write_phase.may_fire(cycle)) return run.write_phase;
    return null;
  endfunction

  function void fire(mkc_hn_ref_phase phase);
    mkc_hn_ref_run     run = phase.run;
    mkc_hn_ref_event_e kind = phase_event(phase);
    if (phase.fired) return;
    phase.fired = 1;
    if (phase.free) begin
      phase.free = 0;
      possible_count[kind]--;
    end
    if (!settings.quiet) begin
      $display("NOTE: cycle %0d: home model: line 0x%0h: %s timed out", cycle, phase.line,
               phase.kind.name());
    end
    if (phase.kind == PHASE_REQ) begin
      predict(kind, phase.txn.port, phase.txn.tag, 1, phase.line, 1);
      return;
    end
    predict(kind, run_port(run), run_tag(run), run_tagged(run), phase.line, 1);
    if (run == null || run.ended) return;
    run.timed_out = 1;
    if (!run.answered) run.error_answer = 1;
    if (phase.kind == PHASE_SNOOP) snoop_timed_out(run, phase);
  endfunction

  // Missing responses and data are dropped when they come, and their agents stay listed as
  // they were. Responses inside the window may have come before or after the timeout, so
  // an agent they removed may still be listed.
  function void snoop_timed_out(mkc_hn_ref_run run, mkc_hn_ref_phase phase);
    mkc_hn_ref_line entry = line_of(run.line);
    mkc_hn_ref_txn  txn = run.txn();
    int             agent = run.data_agent;
    for (int other = 0; other < settings.num_cpu_ports; other++) begin
      if (run.window[other] && !entry.holders[other]) begin
        entry.doubtful[other] = 1;
        coherence.listing_kept(other, run.line);
      end
    end
    if (agent >= 0 && !run.data_dropped[agent] && !run.data_valid) begin
      run.data_dropped[agent] = 1;
      run.late_data[agent] = 1;
      run.late_rows[agent] = run.data_rows;
      if (run.kind_sent[agent] != CHI_SNP_ONCE) lose_value(run.line);
    end else if (agent >= 0 && run.data_valid && run.error_answer && txn != null
                 && !(txn.flow inside {FLOW_SHARED_OWNED, FLOW_EVICTION, FLOW_IO_WRITE})) begin
      lose_value(run.line);
    end

    // an eviction frees the victim way whatever the agents answered
    if (txn != null && txn.flow == FLOW_EVICTION) begin
      if (entry.holders != 0) entry.emptied = cycle;
      entry.holders  = '0;
      entry.doubtful = '0;
      entry.owner    = -1;
      entry.owner_dirty = 0;
    end
  endfunction

  // Dirty data dropped after a timeout leaves the line with no known value.
  function void lose_value(longint line);
    mkc_hn_ref_line entry = line_of(line);
    entry.value_known = '0;
    coherence.data_lost(line);
  endfunction

  function void late_response(mkc_hn_ref_run run, int port, mkc_chi_rxreq_e kind, bit shared,
                              bit data);
    mkc_hn_ref_line entry = line_of(run.line);
    run.responded[port] = 1;
    run.dropped[port] = 1;
    if (data) begin
      run.data_announced[port] = 1;
      run.data_dropped[port] = 1;
      run.late_data[port] = 1;
      run.late_rows[port] = 0;
    end
    coherence.snoop_answered(port, run.line, kind, shared, data);
    if (data && kind != CHI_SNP_ONCE) lose_value(run.line);
    if (entry.holders[port]) coherence.listing_kept(port, run.line);
    try_end(run);
  endfunction

  function bit read_failed(mkc_hn_ref_run run, int row);
    return !run.data_valid && run.read_rows > row && run.read_status[row] == 2;
  endfunction

  // What a timeout sends is a non-data error with data and poison zero.
  function void error_flit(string what, int status, mkc_hn_ref_data_t data,
                           mkc_hn_ref_poison_t poison);
    if (status != 2) begin
      fail($sformatf("%s status %0d after a timeout, expected non-data error", what, status));
    end else if ((data & row_bits()) != '0 || poison_row(poison, 0) != '0) begin
      fail($sformatf("%s after a timeout carries data or poison", what));
    end
  endfunction

  // Nothing the run waits for is still to come.
  function bit run_quiet(mkc_hn_ref_run run);
    return run.snooped == run.responded && run.late_data == 0
        && (!run.read_issued || run.read_done) && (!run.write_issued || run.b_done);
  endfunction

  // The credit comes once every bridge transaction has ended, so a run that still waits for
  // a response or a burst belongs to another of its candidates.
  function void leave_run(mkc_hn_ref_run run, mkc_hn_ref_txn txn);
    string reasons[$];
    foreach (run.candidates[index]) begin
      reasons.push_back(run.candidates[index] == txn ? "open at the I/O port's first credit" : "");
    end
    narrow(run, reasons, "I/O credit");
    try_end(run);
  endfunction

  // ERROR LOG
  function void log_record(mkc_hn_ref_record record);
    mkc_hn_ref_record expected;
    if (record.kind < 0 || record.kind >= MKC_HN_REF_EVENT_TYPES) begin
      fail($sformatf("log record of type %0d", record.kind));
      return;
    end
    // The model learns of a timeout at its late bound or from an answer, so timeout records
    // are matched by line rather than in order.
    if (record.kind inside {EV_REQ_TIMEOUT, EV_MEM_TIMEOUT, EV_SNP_TIMEOUT}) begin
      foreach (expected_log[record.kind][index]) begin
        if (expected_log[record.kind][index].line == record.line) begin
          expected_log[record.kind].delete(index);
          return;
        end
      end
      if (possible_count[record.kind] > 0) begin
        possible_count[record.kind]--;
        expected_count[record.kind]++;
        return;
      end
    end
    if (expected_log[record.kind].size() == 0) begin
      if (possible_count[record.kind] > 0) begin
        possible_count[record.kind]--;
        expected_count[record.kind]++;
        return;
      end
      fail($sformatf(
           "unexpected log record of type %0d, port %0d, line 0x%0h",
           record.kind,
           record.port,
           record.line
           ));
      return;
    end
    expected = expected_log[record.kind].pop_front();
    if (record.kind == EV_PROTOCOL) begin
      if (record.port != expected.port) begin
        fail($sformatf("protocol record for port %0d, expected port %0d", record.port, expected.port
             ));
      end
      return;
    end
    if (record.line_valid != expected.line_valid || expected.line_valid
        && record.line != expected.line) begin
      fail($sformatf(
           "log record of type %0d for line 0x%0h, expected line 0x%0h",
           record.kind,
           record.line,
           expected.line
           ));
    end
  endfunction

  // Counter values the testbench read back must match the events predicted.
  function void check_counter(mkc_hn_ref_event_e kind, longint value);
    if (value < expected_count[kind] || value > expected_count[kind] + possible_count[kind]) begin
      fail($sformatf(
           "COUNTER[%0d] is %0d, expected %0d to %0d",
           kind,
           value,
           expected_count[kind],
           expected_count[kind] + possible_count[kind]
           ));
    end
  endfunction

  // END OF TEST
  function void final_check();
    foreach (live[index]) begin
      mkc_hn_ref_txn txn = live[index];
      if (txn.finished) continue;
      if (txn.refused) fail($sformatf("%s: refused and never resent", txn.describe()));
      else fail($sformatf("%s: never finished", txn.describe()));
    end
    foreach (lines[line]) begin
      if (lines[line].run != null) begin
        fail($sformatf("line 0x%0h: transaction still holds the line", line));
      end
      if (lines[line].burst_open) fail($sformatf("line 0x%0h: memory burst still open", line));
    end
    foreach (ports[port]) begin
      if (ports[port].early_grants != 0) begin
        fail($sformatf("port %0d: %0d credit grants with no refusal", port, ports[port].early_grants
             ));
      end
      foreach (ports[port].refusals[index]) begin
        if (!ports[port].refusals[index].credit_granted) begin
          fail($sformatf(
               "%s: refusal never got its credit grant", ports[port].refusals[index].describe()));
        end
      end
    end
    coherence.final_check();
  endfunction
endclass
