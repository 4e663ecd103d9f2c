// Data buffer test against a line store model with masks, poison and injected bit flips.
module tb_home_data
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned DATA_WIDTH        = 512,
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned IO_WRITE_TAGS     = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  parameter int unsigned SF_SETS           = 1024,
  parameter int unsigned SF_WAYS           = 8,
  parameter int unsigned NUM_SLICES        = 8
);

  localparam int STRB_W = DATA_WIDTH / 8;
  localparam int POISON_W = DATA_WIDTH / 64;
  localparam int ROWS = LINE_BITS / DATA_WIDTH;

  // Stored row layout, for the bit flips only: data, check bits, mask, mask check, poison twice.
  localparam int MASK_AT = DATA_WIDTH + 8 * POISON_W;
  localparam int POISON_COPY_AT = MASK_AT + STRB_W + 8 + POISON_W;
  localparam int WORD_W = POISON_COPY_AT + POISON_W;

  typedef logic [DATA_WIDTH-1:0] data_t;
  typedef logic [STRB_W-1:0] mask_t;
  typedef logic [POISON_W-1:0] chunks_t;

  // LINE STORE MODEL
  // Flips are kept per chunk as single or double, and per row for the mask.
  typedef struct {
    bit      written;
    data_t   data;
    mask_t   mask;
    chunks_t poison;
    chunks_t single;
    chunks_t double;
    int      mask_flips;
    chunks_t poison_flip;
  } row_model_t;

  typedef struct {
    int              due;
    bit              to_memory;
    mkc_hn_tracker_t id;
    logic            beat;
    data_t           data;
    mask_t           compare;   // bytes whose value is known
    mask_t           mask;
    chunks_t         poison;
    bit              uncorrectable;
  } response_t;

  typedef struct {
    int              due;
    bit              double;
    mkc_hn_tracker_t id;
  } error_t;

  // DUT SIGNALS
  logic                  clk;
  logic                  rst_n;
  mkc_hn_dbuf_write_t    in_dt_write;
  data_t                 in_dt_write_data;
  mask_t                 in_dt_write_mask;
  chunks_t               in_dt_write_poison;
  logic                  dt_in_write_ready;
  mkc_hn_mem_beat_t      mem_all_r_q;
  data_t                 mem_all_r_data_q;
  chunks_t               mem_all_r_poison_q;
  mkc_hn_dbuf_written_t  dt_all_written;
  mkc_hn_dbuf_read_t     eg_dt_read;
  logic                  dt_eg_read_ready;
  mkc_hn_dbuf_response_t dt_eg_response_q;
  data_t                 dt_eg_data_q;
  chunks_t               dt_eg_poison_q;
  mkc_hn_dbuf_read_t     mem_dt_read;
  logic                  dt_mem_read_ready;
  mkc_hn_dbuf_response_t dt_mem_response_q;
  data_t                 dt_mem_data_q;
  mask_t                 dt_mem_mask_q;
  chunks_t               dt_mem_poison_q;
  mkc_hn_err_event_t     dt_rg_err [DT_ERR_PORTS];

  mkc_hn_data #(
    .DATA_WIDTH        (DATA_WIDTH),
    .HOME_TRACKERS     (HOME_TRACKERS),
    .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
    .EVICT_TRACKERS    (EVICT_TRACKERS)
  ) u_dut (
    .clk                (clk),
    .rst_n              (rst_n),
    .in_dt_write        (in_dt_write),
    .in_dt_write_data   (in_dt_write_data),
    .in_dt_write_mask   (in_dt_write_mask),
    .in_dt_write_poison (in_dt_write_poison),
    .dt_in_write_ready  (dt_in_write_ready),
    .mem_all_r_q        (mem_all_r_q),
    .mem_all_r_data_q   (mem_all_r_data_q),
    .mem_all_r_poison_q (mem_all_r_poison_q),
    .dt_all_written     (dt_all_written),
    .eg_dt_read         (eg_dt_read),
    .dt_eg_read_ready   (dt_eg_read_ready),
    .dt_eg_response_q   (dt_eg_response_q),
    .dt_eg_data_q       (dt_eg_data_q),
    .dt_eg_poison_q     (dt_eg_poison_q),
    .mem_dt_read        (mem_dt_read),
    .dt_mem_read_ready  (dt_mem_read_ready),
    .dt_mem_response_q  (dt_mem_response_q),
    .dt_mem_data_q      (dt_mem_data_q),
    .dt_mem_mask_q      (dt_mem_mask_q),
    .dt_mem_poison_q    (dt_mem_poison_q),
    .dt_rg_err          (dt_rg_err)
  );

  // SETTINGS
  int cycles = 20000;
  int inject_percent = 0;
  int reset_period = 0;
  int write_percent = 60;
  int beat_percent = 40;
  int read_percent = 50;

  // STATE
  row_model_t      rows[int];
  bit              locked[int];
  response_t       responses[$];
  error_t          errors[2][$];
  int              cycle = 0;
  int              failures = 0;
  bit              running = 1'b1;
  int              reads_checked = 0;
  int              merges_checked = 0;
  int              writes_done = 0;
  int              beats_done = 0;
  int              events_seen[2] = '{0, 0};
  int              resets_done = 0;
  // injections armed with the write in flight, applied after it lands
  logic [WORD_W-1:0] ingress_flip;
  logic [WORD_W-1:0] beat_flip;
  bit                flip_pending = 1'b0;
  int                flip_address;
  logic [WORD_W-1:0] flip_bits;

  function automatic void fail(string text);
    $display("ERROR: cycle %0d: %s", cycle, text);
    failures++;
  endfunction

  function automatic int tracker_key(mkc_hn_tracker_t id);
    return int'(id.kind) * 128 + int'(id.index);
  endfunction

  function automatic int row_key(mkc_hn_tracker_t id, mkc_hn_dbuf_line_e line, logic beat);
    return (tracker_key(id) * 2 + int'(line)) * 2 + int'(beat);
  endfunction

  function automatic mkc_hn_tracker_t random_tracker(mkc_hn_kind_e kind);
    mkc_hn_tracker_t id;
    id.kind = kind;
    case (kind)
      HN_KIND_HOME:     id.index = mkc_hn_index_t'($urandom_range(HOME_TRACKERS - 1));
      HN_KIND_IO_WRITE: id.index = mkc_hn_index_t'($urandom_range(IO_WRITE_TRACKERS - 1));
      default:          id.index = mkc_hn_index_t'($urandom_range(EVICT_TRACKERS - 1));
    endcase
    return id;
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int w = 0; w < DATA_WIDTH / 32; w++) value[w*32+:32] = $urandom();
    return value;
  endfunction

  function automatic mask_t random_mask();
    mask_t value;
    int    pick = $urandom_range(9);
    if (pick < 3) return '1;
    if (pick == 3) return '0;
    for (int w = 0; w < STRB_W / 8; w++) begin
      // whole chunks on or off, or random bytes
      if (pick < 7) value[w*8+:8] = ($urandom_range(1) == 1) ? 8'hFF : 8'h00;
      else value[w*8+:8] = 8'($urandom());
    end
    return value;
  endfunction

  function automatic chunks_t random_poison();
    return ($urandom_range(7) == 0) ? chunks_t'($urandom()) : '0;
  endfunction

  // Picks the bits to flip in one stored row and records them in the model row.
  function automatic logic [WORD_W-1:0] random_flip(inout row_model_t row);
    logic [WORD_W-1:0] flip = '0;
    int                chunk = $urandom_range(POISON_W - 1);
    int                first;
    int                second;
    int                pick = $urandom_range(5);
    case (pick)
      0, 1: begin
        flip[chunk*64+$urandom_range(63)] = 1'b1;
        row.single[chunk] = 1'b1;
      end
      2: begin
        first  = $urandom_range(63);
        second = (first + 1 + $urandom_range(62)) % 64;
        flip[chunk*64+first]  = 1'b1;
        flip[chunk*64+second] = 1'b1;
        row.double[chunk]     = 1'b1;
      end
      3: begin
        flip[MASK_AT+$urandom_range(STRB_W-1)] = 1'b1;
        row.mask_flips = 1;
      end
      4: begin
        first  = $urandom_range(STRB_W - 1);
        second = (first + 1 + $urandom_range(STRB_W - 2)) % STRB_W;
        flip[MASK_AT+first]  = 1'b1;
        flip[MASK_AT+second] = 1'b1;
        row.mask_flips       = 2;
      end
      default: begin
        flip[POISON_COPY_AT+chunk] = 1'b1;
        row.poison_flip[chunk]     = 1'b1;
      end
    endcase
    return flip;
  endfunction

  // EXPECTED READS
  function automatic mask_t chunk_bytes(chunks_t chunks);
    mask_t bytes;
    for (int b = 0; b < STRB_W; b++) bytes[b] = chunks[b/8];
    return bytes;
  endfunction

  function automatic mask_t used_mask(row_model_t row);
    return (row.mask_flips >= 2) ? '1 : row.mask;
  endfunction

  // Poison, single and double flags of one row read, given the chunks that are checked.
  function automatic void row_result(row_model_t row, chunks_t checked, output chunks_t poison,
                                     output bit single, output bit double);
    bit mask_double = (row.mask_flips >= 2);
    poison = row.poison | row.poison_flip | (row.double & checked) | {POISON_W{mask_double}};
    single = (|(row.single & checked)) || (row.mask_flips == 1);
    double = (|(row.double & checked)) || mask_double;
  endfunction

  function automatic void expect_read(bit to_memory, mkc_hn_dbuf_read_t read);
    response_t  response;
    row_model_t new_row;
    row_model_t old_row;
    chunks_t    checked;
    chunks_t    old_checked;
    chunks_t    new_poison;
    chunks_t    old_poison;
    mask_t      new_mask;
    bit         single;
    bit         double;
    bit         old_single;
    bit         old_double;
    mkc_hn_dbuf_line_e line = read.merge ? DBUF_OWN : read.line;
    if (read.merge) merges_checked++;
    response.to_memory = to_memory;
    response.id        = read.id;
    response.beat      = read.beat;
    new_row            = rows[row_key(read.id, line, read.beat)];
    new_mask           = used_mask(new_row);
    for (int k = 0; k < POISON_W; k++) checked[k] = |new_mask[k*8+:8];
    row_result(new_row, checked, new_poison, single, double);
    if (single) errors[0].push_back('{cycle + 2, 1'b0, read.id});
    if (double) errors[1].push_back('{cycle + 2, 1'b1, read.id});
    if (!read.merge) begin
      response.due           = cycle + 2;
      response.data          = new_row.data;
      response.compare       = ~chunk_bytes(new_row.double);
      response.mask          = new_mask;
      response.poison        = new_poison;
      response.uncorrectable = double;
    end else begin
      old_row = rows[row_key(read.id, DBUF_OLD, read.beat)];
      for (int k = 0; k < POISON_W; k++) old_checked[k] = ~&new_mask[k*8+:8];
      row_result(old_row, old_checked, old_poison, old_single, old_double);
      if (old_single) errors[0].push_back('{cycle + 3, 1'b0, read.id});
      if (old_double) errors[1].push_back('{cycle + 3, 1'b1, read.id});
      response.due = cycle + 3;
      for (int b = 0; b < STRB_W; b++) begin
        response.data[b*8+:8] = new_mask[b] ? new_row.data[b*8+:8] : old_row.data[b*8+:8];
        response.compare[b]   = new_mask[b] ? !new_row.double[b/8] : !old_row.double[b/8];
      end
      for (int k = 0; k < POISON_W; k++) begin
        response.poison[k] = (new_poison[k] && (|new_mask[k*8+:8])) ||
            (old_poison[k] && old_checked[k]);
      end
      response.mask          = '1;
      response.uncorrectable = double || old_double;
    end
    responses.push_back(response);
  endfunction

  // CLOCK AND RESET
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DRIVE
  mkc_hn_dbuf_write_t held_write;
  data_t              held_data;
  mask_t              held_mask;
  chunks_t            held_poison;
  logic [WORD_W-1:0]  held_flip;
  int                 reset_left = 0;
  bit                 egress_taken = 1'b0;  // cleared by the next drive, not in the clock edge
  bit                 memory_taken = 1'b0;

  function automatic bit targeted(mkc_hn_tracker_t id);
    return (held_write.valid && held_write.id == id) || (mem_all_r_q.valid && mem_all_r_q.id == id)
        || locked.exists(tracker_key(id));
  endfunction

  task automatic drive_idle();
    in_dt_write        = '0;
    mem_all_r_q        = '0;
    eg_dt_read         = '0;
    mem_dt_read        = '0;
    held_write         = '0;
    in_dt_write_data   = '0;
    in_dt_write_mask   = '0;
    in_dt_write_poison = '0;
    mem_all_r_data_q   = '0;
    mem_all_r_poison_q = '0;
  endtask

  task automatic drive_beat();
    mkc_hn_tracker_t id;
    logic            beat;
    mem_all_r_q = '0;
    beat_flip   = '0;
    if (!running || $urandom_range(99) >= beat_percent) return;
    id   = random_tracker(($urandom_range(7) == 0) ? HN_KIND_EVICT : HN_KIND_HOME);
    beat = 1'($urandom_range(ROWS - 1));
    if (targeted(id)) return;
    mem_all_r_q.valid  = 1'b1;
    mem_all_r_q.id     = id;
    mem_all_r_q.beat   = beat;
    mem_all_r_q.last   = (int'(beat) == ROWS - 1);
    mem_all_r_q.status = mkc_fab_status_e'($urandom_range(2));
    mem_all_r_data_q   = random_data();
    mem_all_r_poison_q = random_poison();
  endtask

  task automatic drive_write();
    mkc_hn_tracker_t id;
    int              pick;
    if (held_write.valid || !running || $urandom_range(99) >= write_percent) return;
    pick = $urandom_range(5);
    id = random_tracker((pick < 3) ? HN_KIND_IO_WRITE : (pick == 5) ? HN_KIND_EVICT : HN_KIND_HOME);
    if (targeted(id)) return;
    held_write.valid = 1'b1;
    held_write.id    = id;
    held_write.beat  = 1'($urandom_range(ROWS - 1));
    held_write.last  = (int'(held_write.beat) == ROWS - 1);
    held_mask        = '1;
    held_poison      = random_poison();
    held_data        = random_data();
    if (pick == 0) begin
      held_write.line   = DBUF_OLD;
      held_write.source = DATA_SRC_SNOOP;
    end else if (pick < 3) begin
      held_write.line   = DBUF_OWN;
      held_write.source = DATA_SRC_IO_WRITE;
      held_mask         = random_mask();
    end else begin
      held_write.line   = DBUF_OWN;
      held_write.source = (pick == 3) ? DATA_SRC_WRITE_BACK : DATA_SRC_SNOOP;
    end
  endtask

  function automatic bit written(mkc_hn_tracker_t id, mkc_hn_dbuf_line_e line, logic beat);
    int key = row_key(id, line, beat);
    return rows.exists(key) && rows[key].written;
  endfunction

  // A read names a tracker no write is aimed at and locks it until its response.
  task automatic drive_read(bit to_memory, inout mkc_hn_dbuf_read_t read);
    mkc_hn_tracker_t   id;
    mkc_hn_dbuf_line_e line;
    logic              beat;
    bit                merge;
    int                pick;
    if (read.valid || !running || $urandom_range(99) >= read_percent) return;
    pick = $urandom_range(3);
    if (!to_memory) id = random_tracker((pick == 0) ? HN_KIND_EVICT : HN_KIND_HOME);
    else
      id = random_tracker(
          (pick < 2) ? HN_KIND_IO_WRITE : (pick == 2) ? HN_KIND_EVICT : HN_KIND_HOME
      );
    beat  = 1'($urandom_range(ROWS - 1));
    line  = (id.kind == HN_KIND_IO_WRITE && $urandom_range(3) == 0) ? DBUF_OLD : DBUF_OWN;
    merge = (id.kind == HN_KIND_IO_WRITE) && ($urandom_range(1) == 1);
    if (targeted(id) || !written(id, line, beat)) return;
    merge = merge && written(id, DBUF_OLD, beat) && written(id, DBUF_OWN, beat);
    locked[tracker_key(id)] = 1'b1;
    read.valid = 1'b1;
    read.id    = id;
    read.line  = merge ? DBUF_OWN : line;
    read.merge = merge;
    read.beat  = beat;
  endtask

  function automatic bit reset_draw();
    return $urandom_range(reset_period) == 0;
  endfunction

  always @(negedge clk) begin
    if (flip_pending) begin
      u_dut.u_ram.g_behavioral.memory_q[flip_address] ^= flip_bits;
      flip_pending = 1'b0;
    end
    if (reset_left > 0) begin
      reset_left--;
      rst_n = (reset_left == 0);
    end else if (running && reset_period > 0 && cycle > 50 && reset_draw()) begin
      reset_left = 2 + $urandom_range(4);
      rst_n      = 1'b0;
      resets_done++;
      drive_idle();
      rows.delete();
      locked.delete();
      responses.delete();
      errors[0].delete();
      errors[1].delete();
    end
    if (!rst_n) begin
      drive_idle();
      egress_taken = 1'b0;
      memory_taken = 1'b0;
    end else begin
      if (egress_taken) eg_dt_read = '0;
      if (memory_taken) mem_dt_read = '0;
      egress_taken = 1'b0;
      memory_taken = 1'b0;
      drive_beat();
      drive_write();
      drive_read(1'b0, eg_dt_read);
      drive_read(1'b1, mem_dt_read);
      in_dt_write        = held_write;
      in_dt_write_data   = held_data;
      in_dt_write_mask   = held_mask;
      in_dt_write_poison = held_poison;
    end
  end

  // MODEL WRITE
  task automatic store(mkc_hn_tracker_t id, mkc_hn_dbuf_line_e line, logic beat, data_t data,
                       mask_t mask, chunks_t poison);
    row_model_t row;
    row.written     = 1'b1;
    row.data        = data;
    row.mask        = mask;
    row.poison      = poison;
    row.single      = '0;
    row.double      = '0;
    row.mask_flips  = 0;
    row.poison_flip = '0;
    if ($urandom_range(99) < inject_percent) begin
      flip_bits    = random_flip(row);
      flip_address = int'(u_dut.u_ram.wr_addr_i);
      flip_pending = 1'b1;
    end
    rows[row_key(id, line, beat)] = row;
  endtask

  // OBSERVE
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (dt_eg_response_q.valid || dt_mem_response_q.valid || dt_rg_err[0].valid ||
          dt_rg_err[1].valid) begin
        fail("output valid during reset");
      end
    end else begin
      check_written();
      if (mem_all_r_q.valid) begin
        store(mem_all_r_q.id, DBUF_OWN, mem_all_r_q.beat, mem_all_r_data_q, '1, mem_all_r_poison_q);
        beats_done++;
      end else if (in_dt_write.valid && dt_in_write_ready) begin
        store(in_dt_write.id, in_dt_write.line, in_dt_write.beat, in_dt_write_data,
              in_dt_write_mask, in_dt_write_poison);
        writes_done++;
        held_write = '0;
      end
      if (eg_dt_read.valid && dt_eg_read_ready) begin
        expect_read(1'b0, eg_dt_read);
        egress_taken = 1'b1;
      end
      if (mem_dt_read.valid && dt_mem_read_ready) begin
        expect_read(1'b1, mem_dt_read);
        memory_taken = 1'b1;
      end
      check_response();
      check_errors();
    end
  end

  task automatic check_written();
    mkc_hn_dbuf_written_t expected = '0;
    if (mem_all_r_q.valid) begin
      expected.valid  = 1'b1;
      expected.id     = mem_all_r_q.id;
      expected.line   = DBUF_OWN;
      expected.last   = mem_all_r_q.last;
      expected.source = DATA_SRC_MEMORY;
      expected.poison = |mem_all_r_poison_q;
    end else if (in_dt_write.valid) begin
      expected.valid  = 1'b1;
      expected.id     = in_dt_write.id;
      expected.line   = in_dt_write.line;
      expected.last   = in_dt_write.last;
      expected.source = in_dt_write.source;
      expected.poison = |in_dt_write_poison;
    end
    if (dt_in_write_ready == mem_all_r_q.valid) fail("ingress write ready wrong");
    if (dt_all_written.valid != expected.valid || expected.valid && dt_all_written != expected) begin
      fail($sformatf("write event %p, expected %p", dt_all_written, expected));
    end
  endtask

  task automatic check_response();
    response_t             expected;
    mkc_hn_dbuf_response_t seen;
    data_t                 data;
    chunks_t               poison;
    bit                    to_memory;
    if (!dt_eg_response_q.valid && !dt_mem_response_q.valid) begin
      if (responses.size() > 0 && responses[0].due <= cycle) fail("read response missing");
      while (responses.size() > 0 && responses[0].due <= cycle) begin
        locked.delete(tracker_key(responses[0].id));
        void'(responses.pop_front());
      end
      return;
    end
    to_memory = dt_mem_response_q.valid;
    seen      = to_memory ? dt_mem_response_q : dt_eg_response_q;
    data      = to_memory ? dt_mem_data_q : dt_eg_data_q;
    poison    = to_memory ? dt_mem_poison_q : dt_eg_poison_q;
    if (responses.size() == 0) begin
      fail("read response with no read outstanding");
      return;
    end
    expected = responses.pop_front();
    locked.delete(tracker_key(expected.id));
    if (expected.due != cycle || expected.to_memory != to_memory) begin
      fail($sformatf(
           "response in cycle %0d to %s, expected cycle %0d to %s",
           cycle,
           to_memory ? "memory" : "egress",
           expected.due,
           expected.to_memory ? "memory" : "egress"
           ));
      return;
    end
    if (seen.id != expected.id || seen.beat != expected.beat ||
        seen.uncorrectable != expected.uncorrectable) begin
      fail($sformatf(
           "response %p, expected tracker %0h beat %0d uncorrectable %0d",
           seen,
           expected.id,
           expected.beat,
           expected.uncorrectable
           ));
    end
    for (int b = 0; b < STRB_W; b++) begin
      if (expected.compare[b] && data[b*8+:8] !== expected.data[b*8+:8]) begin
        fail($sformatf(
             "tracker %0h beat %0d byte %0d is %02h, expected %02h",
             expected.id,
             expected.beat,
             b,
             data[b*8+:8],
             expected.data[b*8+:8]
             ));
        break;
      end
    end
    if (poison !== expected.poison) begin
      fail($sformatf("tracker %0h poison %b, expected %b", expected.id, poison, expected.poison));
    end
    if (to_memory && dt_mem_mask_q !== expected.mask) begin
      fail($sformatf("tracker %0h mask %h, expected %h", expected.id, dt_mem_mask_q, expected.mask
           ));
    end
    reads_checked++;
  endtask

  task automatic check_errors();
    for (int e = 0; e < 2; e++) begin
      bit seen = dt_rg_err[e].valid;
      if (seen) begin
        events_seen[e]++;
        if (dt_rg_err[e].kind != (e == 1 ? ERR_DBUF_DED : EVT_DBUF_SEC) ||
            !dt_rg_err[e].from_tracker || !dt_rg_err[e].id_valid) begin
          fail($sformatf("error record %p", dt_rg_err[e]));
        end
      end
      if (errors[e].size() > 0 && errors[e][0].due < cycle) begin
        fail($sformatf(
             "%s event for tracker %0h missing", e == 1 ? "double" : "single", errors[e][0].id));
        void'(errors[e].pop_front());
      end
      if (seen && (errors[e].size() == 0 || errors[e][0].due != cycle)) begin
        fail($sformatf(
             "unexpected %s event for tracker %0h", e == 1 ? "double" : "single", dt_rg_err[e].id));
      end else if (seen) begin
        if (errors[e][0].id != dt_rg_err[e].id) begin
          fail($sformatf("event for tracker %0h, expected %0h", dt_rg_err[e].id, errors[e][0].id));
        end
        void'(errors[e].pop_front());
      end
    end
  endtask

  // MAIN
  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("inject=%d", inject_percent));
    void'($value$plusargs("reset=%d", reset_period));
    void'($value$plusargs("write=%d", write_percent));
    void'($value$plusargs("beat=%d", beat_percent));
    void'($value$plusargs("read=%d", read_percent));
    // A falling edge at the start, so the asynchronous reset takes hold before the first clock.
    rst_n = 1'b1;
    drive_idle();
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (cycle >= cycles);
    running = 1'b0;
    repeat (10) @(posedge clk);
    if (responses.size() != 0 || errors[0].size() != 0 || errors[1].size() != 0) begin
      fail("reads or events still outstanding at the end");
    end
    if (reads_checked < cycles / 20) fail($sformatf("only %0d reads checked", reads_checked));
    if (inject_percent > 0 && (events_seen[0] == 0 || events_seen[1] == 0)) begin
      fail("injected flips raised no single or no double event");
    end
    $display("RESULT merges=%0d", merges_checked);
    $display("RESULT reads=%0d writes=%0d beats=%0d single=%0d double=%0d resets=%0d",
             reads_checked, writes_done, beats_done, events_seen[0], events_seen[1], resets_done);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", failures);
    $finish;
  end

endmodule
