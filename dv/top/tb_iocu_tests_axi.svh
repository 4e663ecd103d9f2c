// SETUP
function automatic void configure_axi_test();
  case (cfg.test)
    "rbuf_errors": begin
      cfg.aw_valid_percent = 100;
      cfg.ar_valid_percent = 100;
      cfg.bready_percent   = 100;
      cfg.rready_percent   = 100;
      cfg.cpu_poll_percent = 0;
      cfg.set_rd_latency(20, 40);
    end
    "axi_bursts", "axi_limits": begin
      cfg.bready_percent   = 35;
      cfg.rready_percent   = 35;
      cfg.w_lag_max        = 12;
      cfg.w_early_percent  = 20;
      cfg.cpu_poll_percent = 0;
      cfg.set_wr_latency(20, 50);
      cfg.set_rd_latency(20, 50);
    end
    "w_ahead_of_aw", "untagged_read_lines": begin
      cfg.aw_valid_percent = 100;
      cfg.w_valid_percent  = 100;
      cfg.ar_valid_percent = 100;
      cfg.bready_percent   = 100;
      cfg.rready_percent   = 100;
      cfg.cpu_poll_percent = 0;
      cfg.set_wr_latency(20, 40);
      cfg.set_rd_latency(20, 40);
    end
    "regs_walk", "log_full", "int_clear_race": begin
      cfg.bready_percent   = 100;
      cfg.rready_percent   = 100;
      cfg.cpu_poll_percent = 0;
    end
    "b_held_long": begin
      cfg.aw_valid_percent = 100;
      cfg.w_valid_percent  = 100;
      cfg.bready_percent   = 100;
      cfg.w_lag_max        = 0;
      cfg.cpu_poll_percent = 0;
      cfg.set_wr_latency(2, 6);
    end
    default: ;
  endcase
endfunction

// HELPERS
localparam int AXI_FIXED = 0;
localparam int AXI_INCR = 1;
localparam int AXI_WRAP = 2;

longint axi_line_next;

// Lines of their own, aligned to 4 KB so a test can place a page boundary where it wants one
function automatic longint axi_lines(int count);
  longint first;
  if (axi_line_next == 0) axi_line_next = traffic.base_line + 24'h200000;
  first = axi_line_next;
  axi_line_next += ((count + 63) / 64 + 1) * 64;
  return first;
endfunction

function automatic int axi_random_stream();
  return $urandom_range((NUM_STREAMS < 4 ? NUM_STREAMS : 4) - 1);
endfunction

task automatic read_counter(int kind, output logic [31:0] value);
  read_register(int'(REG_COUNTER_BASE) + 4 * kind, value);
endtask

// READ BUFFER ERRORS
// Flips land in one row of the read buffer after the home's flit is written there. A double-bit
// error makes every beat reading that row SLVERR with the bad chunk in RUSER, whichever lanes
// the beat uses, and a single-bit error is corrected. Each such beat is one event. With
// +narrow=1 every read is four narrow beats in the flipped row, otherwise one full line.
typedef enum int {
  RBUF_DATA_SINGLE,
  RBUF_CHECK_SINGLE,
  RBUF_TWO_SINGLES,
  RBUF_DATA_DOUBLE,
  RBUF_MIXED_DOUBLE
} mkc_tb_rbuf_flip_e;

typedef enum int {
  FLIT_CLEAN,
  FLIT_POISON,
  FLIT_ERROR
} mkc_tb_flit_e;

int rbuf_injections;

task automatic test_rbuf_errors();
`ifdef MKC_TB_RAM_INJECT
  int round = 0;
  bit narrow = 0;
  void'($value$plusargs("narrow=%d", narrow));
  start_up();
  for (int row = 0; row < cfg.rows_per_line; row++) begin
    for (int kind = RBUF_DATA_SINGLE; kind <= RBUF_MIXED_DOUBLE; kind++) begin
      for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
        rbuf_case(round++, kind, row, narrow, 0);
      end
    end
    rbuf_case(round++, RBUF_DATA_DOUBLE, row, narrow, FLIT_POISON);
    rbuf_case(round++, RBUF_MIXED_DOUBLE, row, narrow, FLIT_POISON);
    rbuf_case(round++, RBUF_DATA_DOUBLE, row, narrow, FLIT_ERROR);
    rbuf_case(round++, RBUF_DATA_SINGLE, row, narrow, FLIT_ERROR);
  end
  drain_log();
  clear_interrupts();
  check_counters();
  mkc_tb_note($sformatf("%0d read buffer flips applied in %0d rounds", rbuf_injections, round));
  if (irq) mkc_tb_error("irq high after every status bit was cleared");
`else
  mkc_tb_error("rbuf_errors needs the read buffer injection hook, and this build has none");
`endif
endtask

`ifdef MKC_TB_RAM_INJECT
task automatic rbuf_case(int round, int kind, int row, bit narrow, int flit);
  int            chunks_per_row = cfg.row_bytes / 8;
  int            chunk  = mkc_tb_range(0, chunks_per_row - 1);
  int            other  = (chunk + mkc_tb_range(1, chunks_per_row - 1)) % chunks_per_row;
  int            low    = mkc_tb_range(0, 31);
  int            bit_a  = chunk * 64 + low;
  int            bit_b  = -1;
  bit            double_error = (kind == RBUF_DATA_DOUBLE || kind == RBUF_MIXED_DOUBLE);
  int            event_kind = double_error ? int'(ERR_RBUF_DED) : int'(EVT_RBUF_SEC);
  int            stream = round % NUM_STREAMS;
  int            id     = (round % 2) ? 10'h3FF : 10'h000;
  longint        line   = fresh_line();
  int            beats_in_row;
  mkc_tb_burst   burst;
  mkc_tb_line_op op;
  logic [31:0]   ded_before;
  logic [31:0]   sec_before;
  logic [31:0]   errors_before;
  logic [31:0]   value;
  logic [15:0]   expected_status;
  int unsigned   flips_before = u_dut.u_ram_inject.mkc_tb_rbuf_injected();
  int            state;
  bit            idle;
  int            count;
  string         name = $sformatf("round %0d (flip %0d, row %0d)", round, kind, row);

  if (narrow) name = {name, " narrow"};
  if (flit == FLIT_POISON) name = {name, " poisoned"};
  if (flit == FLIT_ERROR) name = {name, " error status"};
  case (kind)
    RBUF_CHECK_SINGLE: bit_a = DATA_WIDTH + chunk * 8 + mkc_tb_range(0, 7);
    RBUF_TWO_SINGLES:  bit_b = other * 64 + mkc_tb_range(0, 63);
    RBUF_DATA_DOUBLE:  bit_b = chunk * 64 + 32 + mkc_tb_range(0, 31);
    RBUF_MIXED_DOUBLE: bit_b = DATA_WIDTH + chunk * 8 + mkc_tb_range(0, 7);
    default: ;
  endcase

  read_counter(ERR_RBUF_DED, ded_before);
  read_counter(EVT_RBUF_SEC, sec_before);
  read_register(stream_block(stream) + int'(SREG_ERR_COUNT), errors_before);

  // Narrow beats cover the first 16 bytes of the row, so the bad chunk is often outside them.
  if (narrow) begin
    burst = traffic.make_shaped(0, stream, id, (line << OFFSET_W) + row * cfg.row_bytes, 3, 2,
                                AXI_INCR, 0, round % 3 == 0);
    beats_in_row = 4;
  end else begin
    burst = traffic.make_full_read(stream, line, 1, id, 0);
    beats_in_row = 1;
  end
  op = burst.ops[0];
  if (double_error) begin
    ref_model.read_buffer_errors[op.uid] = line_poison_t'(1) << (row * chunks_per_row + chunk);
  end

  if (flit == FLIT_POISON) cfg.rd_poison_permille = 1000;
  if (flit == FLIT_ERROR) cfg.rd_error_permille = 1000;
  u_dut.u_ram_inject.mkc_tb_inject_rbuf(-1, row, bit_a, bit_b);
  traffic.ar_queue.push_back(burst);
  while (op.req_cycle < 0 && !test_done) wait_cycles(1);
  cfg.rd_poison_permille = 0;
  cfg.rd_error_permille  = 0;
  wait_quiet();

  if (u_dut.u_ram_inject.mkc_tb_rbuf_injected() != flips_before + 1 ||
      u_dut.u_ram_inject.mkc_tb_rbuf_last_index() != op.tag - NUM_WR_TRACKERS) begin
    mkc_tb_error($sformatf("%s: the flips did not land in read tag %0d", name, op.tag));
    return;
  end
  rbuf_injections++;
  if (op.rerror != (double_error || flit != FLIT_CLEAN)) begin
    mkc_tb_error(
        $sformatf(
        "%s: the read %s", name, op.rerror ? "answered SLVERR" : "answered OKAY on every beat"));
  end

  // events, one per beat that read the row
  for (int beat = 0; beat < beats_in_row; beat++) begin
    ref_model.expect_record(event_kind, stream, 1, op.tag, op.line_addr, op.rlast_cycle, 1);
  end
  read_counter(ERR_RBUF_DED, value);
  if (value != ded_before + (double_error ? beats_in_row : 0)) begin
    mkc_tb_error($sformatf(
                 "%s: COUNTER[%0d] went from %0d to %0d", name, ERR_RBUF_DED, ded_before, value));
  end
  read_counter(EVT_RBUF_SEC, value);
  if (value != sec_before + (double_error ? 0 : beats_in_row)) begin
    mkc_tb_error($sformatf(
                 "%s: COUNTER[%0d] went from %0d to %0d", name, EVT_RBUF_SEC, sec_before, value));
  end
  read_register(stream_block(stream) + int'(SREG_ERR_COUNT), value);
  if (value != errors_before + (double_error ? beats_in_row : 0) + (flit != FLIT_CLEAN)) begin
    mkc_tb_error($sformatf(
                 "%s: S_ERR_COUNT[%0d] went from %0d to %0d", name, stream, errors_before, value));
  end

  // A read buffer error is no failure of the stream.
  read_stream_status(stream, state, idle, count);
  if (state != STREAM_NORMAL || !idle) begin
    mkc_tb_error($sformatf("%s: S_STATUS[%0d] state %0d idle %0d", name, stream, state, idle));
  end
  expected_status = 16'(1) << event_kind;
  if (flit == FLIT_POISON) expected_status[ERR_RD_POISON] = 1'b1;
  if (flit == FLIT_ERROR) expected_status[ERR_RD_DATA] = 1'b1;
  expect_read(int'(REG_INT_STATUS), {16'h0, expected_status}, 0, $sformatf("INT_STATUS, %s", name));
  rbuf_interrupt(name, expected_status);
  drain_log();
  expect_read(int'(REG_LOG_STATUS), 32'h0, 0, $sformatf("LOG_STATUS after the pops, %s", name));
endtask
`endif

// The reset mask, its inverse over the status bits, and a mask open for the status, then a
// clear of the status drops irq.
task automatic rbuf_interrupt(string name, logic [15:0] status);
  logic [15:0] masks[4] = '{
      INT_MASK_RESET,
      INT_MASK_RESET ^ status,
      INT_MASK_RESET,
      INT_MASK_RESET & ~status
  };
  if (irq != |(status & ~INT_MASK_RESET)) begin
    mkc_tb_error($sformatf(
                 "%s: irq %0d with INT_STATUS 0x%04h and the reset mask", name, irq, status));
  end
  foreach (masks[index]) begin
    irq_write(int'(REG_INT_MASK), {16'h0, masks[index]}, |(status & ~masks[index]), $sformatf(
              "INT_MASK 0x%04h, %s", masks[index], name));
  end
  irq_write(int'(REG_INT_CLEAR), {16'h0, status}, 0, $sformatf("INT_CLEAR, %s", name));
  irq_write(int'(REG_INT_MASK), {16'h0, INT_MASK_RESET}, 0, $sformatf("INT_MASK reset, %s", name));
  expect_read(int'(REG_INT_STATUS), 32'h0, 0, $sformatf("INT_STATUS cleared, %s", name));
endtask

// AXI BURSTS
// Every burst type at every legal size, for writes and reads, under B and R backpressure. The
// model checks the line ops, masks, poison, opcodes and R data of each one.
int r_interleaves;
int r_stalls;
int b_stalls;
bit axi_monitor_stop;

// R beats of another ID inside an open burst, and the AXI rule that a stalled response holds.
task automatic axi_response_monitor();
  int                    open_id = -1;
  bit                    r_held;
  bit                    b_held;
  logic [ID_W-1:0]       rid;
  logic [DATA_WIDTH-1:0] rdata;
  logic [1:0]            rresp;
  logic                  rlast;
  logic [ID_W-1:0]       bid;
  logic [1:0]            bresp;
  while (!axi_monitor_stop) begin
    @(posedge clk);
    if (!rst_n) begin
      open_id = -1;
      r_held  = 0;
      b_held  = 0;
      continue;
    end
    if (r_held && (!axi_rvalid || axi_rid != rid || axi_rdata != rdata || axi_rresp != rresp ||
                   axi_rlast != rlast)) begin
      mkc_tb_error("R payload changed or RVALID dropped before RREADY");
    end
    if (b_held && (!axi_bvalid || axi_bid != bid || axi_bresp != bresp)) begin
      mkc_tb_error("B payload changed or BVALID dropped before BREADY");
    end
    r_held = axi_rvalid && !axi_rready;
    b_held = axi_bvalid && !axi_bready;
    if (r_held) r_stalls++;
    if (b_held) b_stalls++;
    rid   = axi_rid;
    rdata = axi_rdata;
    rresp = axi_rresp;
    rlast = axi_rlast;
    bid   = axi_bid;
    bresp = axi_bresp;
    if (axi_rvalid && axi_rready) begin
      if (open_id >= 0 && int'(axi_rid) != open_id) r_interleaves++;
      open_id = axi_rlast ? -1 : int'(axi_rid);
    end
  end
endtask

// A legal start for the burst kind: unaligned INCR and FIXED, WRAP aligned to the beat.
function automatic longint axi_start(longint line, int kind, int size, int len, bit aligned);
  longint bytes_per_beat = longint'(1) << size;
  longint container      = bytes_per_beat * (len + 1);
  longint base           = line << OFFSET_W;
  if (kind == AXI_WRAP) begin
    longint offset = aligned ? 0 : bytes_per_beat * mkc_tb_range(1, len);
    return base + (container > LINE_BYTES ? 0 : container * mkc_tb_range(
        0, int'(LINE_BYTES / container) - 1
    )) + offset;
  end
  if (aligned)
    return base + bytes_per_beat * mkc_tb_range(0, int'(LINE_BYTES / bytes_per_beat) - 1);
  return base + mkc_tb_range(0, LINE_BYTES - 1);
endfunction

function automatic int axi_random_id();
  int pool[6] = '{10'h3FF, 10'h3FE, 10'h000, 10'h001, 10'h200, 10'h155};
  return pool[$urandom_range(5)];
endfunction

// One write and one read of the same shape, the read often from the lines just written.
function automatic void axi_pair(longint addr, int len, int size, int kind, int strobes,
                                 int poison_percent);
  int          stream = axi_random_stream();
  mkc_tb_burst write_burst;
  mkc_tb_burst read_burst;
  write_burst = traffic.make_shaped(1, stream, axi_random_id(), addr, len, size, kind,
                                    mkc_tb_percent(30), mkc_tb_percent(30), strobes,
                                    poison_percent);
  write_burst.w_early = mkc_tb_percent(cfg.w_early_percent);
  write_burst.w_lag   = mkc_tb_range(0, cfg.w_lag_max);
  traffic.aw_queue.push_back(write_burst);
  read_burst = traffic.make_shaped(
      0,
      mkc_tb_percent(
          70
      ) ? stream : axi_random_stream(),
      axi_random_id(),
      addr,
      len,
      size,
      kind,
      mkc_tb_percent(
          30
      ),
      mkc_tb_percent(
          30)
  );
  traffic.ar_queue.push_back(read_burst);
endfunction

task automatic axi_settle();
  while (traffic.aw_queue.size() > 6 || traffic.ar_queue.size() > 6) wait_cycles(4);
endtask

// The line op examples of the interface document, through the model's own split.
function automatic void check_split_examples();
  longint addresses[4] = '{48'h1030, 48'h2050, 48'h3008, 48'h4010};
  int     kinds[4]     = '{AXI_INCR, AXI_WRAP, AXI_WRAP, AXI_FIXED};
  int     sizes[4]     = '{4, 4, 3, 4};
  int     lens[4]      = '{7, 7, 3, 3};
  string  expected[4]  = '{"0x1000:1 0x1040:4 0x1080:3", "0x2040:3 0x2000:4 0x2040:1",
                           "0x3000:3 0x3000:1", "0x4000:4"};
  foreach (addresses[index]) begin
    mkc_tb_burst burst = traffic.make_shaped(0, 0, 0, addresses[index], lens[index], sizes[index],
                                             kinds[index], 0, 0);
    string       seen  = "";
    foreach (burst.ops[position]) begin
      mkc_tb_line_op op = burst.ops[position];
      seen = {
        seen,
        (position > 0) ? " " : "",
        $sformatf("0x%0h:%0d", op.line_addr << OFFSET_W, op.last_beat - op.first_beat + 1)
      };
    end
    if (seen != expected[index]) begin
      mkc_tb_error($sformatf(
                   "line ops of %s are %s, expected %s", burst.describe(), seen, expected[index]));
    end
  end
endfunction

task automatic test_axi_bursts();
  int largest = traffic.max_size();
  check_split_examples();
  start_up();
  axi_monitor_stop = 0;
  fork
    axi_response_monitor();
  join_none

  for (int kind = AXI_FIXED; kind <= AXI_WRAP; kind++) begin
    for (int size = 0; size <= largest; size++) begin
      longint bytes_per_beat = longint'(1) << size;
      for (int shape = 0; shape < 4; shape++) begin
        int     len;
        longint line = axi_lines(8);
        longint addr;
        case (kind)
          AXI_FIXED: len = mkc_tb_range(0, 15);
          AXI_INCR:  len = (shape == 3) ? mkc_tb_range(16, 63) : mkc_tb_range(0, 15);
          default:   len = (2 << (shape % 4)) - 1;
        endcase
        addr = axi_start(line, kind, size, len, shape == 0);

        // INCR crossing 4 KB, from the last line of a page
        if (kind == AXI_INCR && shape == 2) begin
          longint page_end = (line + 64) << OFFSET_W;
          addr = page_end - bytes_per_beat * mkc_tb_range(1, 4) - mkc_tb_range(0, int'(bytes_per_beat) - 1);
          len  = mkc_tb_range(4, 12);
        end
        axi_pair(addr, len, size, kind, shape, (shape % 2) ? 50 : 0);
        axi_settle();
      end
    end
  end

  // WRAP containers inside one line, started at every beat
  for (int size = 0; size <= 4 && size <= largest; size++) begin
    for (int beats = 2; beats <= 16; beats *= 2) begin
      longint container = (longint'(1) << size) * beats;
      longint line;
      if (container > LINE_BYTES / 2) continue;
      line = axi_lines(1);
      for (int start = 0; start < beats; start += (beats > 4) ? beats / 4 : 1) begin
        axi_pair((line << OFFSET_W) + container + start * (longint'(1) << size), beats - 1, size,
                 AXI_WRAP, (start % 2) ? STROBE_ANY : STROBE_FULL, 0);
      end
      axi_settle();
    end
  end
  wait_quiet();
  drain_log();
  clear_interrupts();
  check_counters();
  axi_monitor_stop = 1;
  axi_report();
endtask

function automatic void axi_report();
  mkc_tb_note($sformatf(
              "R beats interleaved across IDs %0d times, R stalls %0d, B stalls %0d",
              r_interleaves,
              r_stalls,
              b_stalls
              ));
  if (r_stalls == 0 || b_stalls == 0) mkc_tb_error("no B or R backpressure was applied");
endfunction

// AXI LIMITS
// Bursts of the maximum length, IDs at both ends of the range, the top and bottom of the
// address space and stream numbers past NUM_STREAMS.
task automatic test_axi_limits();
  int          largest = traffic.max_size();
  longint      top_line = (longint'(1) << LINE_ADDR_W) - 1;
  mkc_tb_burst burst;
  start_up();
  axi_monitor_stop = 0;
  fork
    axi_response_monitor();
  join_none

  // 256-beat INCR at the widest and narrowest size, and 16-beat WRAP and FIXED
  axi_pair(axi_lines(256 * (1 << largest) / LINE_BYTES) << OFFSET_W, 255, largest, AXI_INCR,
           STROBE_FULL, 10);
  axi_pair((axi_lines(5) << OFFSET_W) + 3, 255, 0, AXI_INCR, STROBE_SPARSE, 0);
  axi_pair(axi_lines(16) << OFFSET_W, 15, largest, AXI_WRAP, STROBE_FULL, 0);
  axi_pair((axi_lines(1) << OFFSET_W) + 7, 15, 0, AXI_FIXED, STROBE_SPARSE, 20);
  axi_settle();

  // top and bottom of the address space
  burst = traffic.make_shaped(1, 0, 10'h3FF, (top_line << OFFSET_W) + 8, 6, 3, AXI_INCR, 0, 0);
  traffic.aw_queue.push_back(burst);
  traffic.ar_queue.push_back(traffic.make_shaped(
                             0, 0, 10'h3FF, (top_line << OFFSET_W) + 8, 6, 3, AXI_INCR, 0, 0));
  traffic.aw_queue.push_back(traffic.make_shaped(1, 0, 10'h000, 48'h0, 3, 4, AXI_WRAP, 0, 1));
  traffic.ar_queue.push_back(traffic.make_shaped(0, 0, 10'h000, 48'h10, 3, 4, AXI_WRAP, 1, 0));
  wait_quiet();

  // stream numbers past the configuration, each answered without the fabric
  for (
      int stream = NUM_STREAMS; stream < MAX_STREAMS; stream += (MAX_STREAMS - NUM_STREAMS + 3) / 4
  ) begin
    longint line = axi_lines(2);
    traffic.aw_queue.push_back(
        traffic.make_shaped(
        1, stream, 10'h3FF, (line << OFFSET_W) + 4, 5, largest, AXI_INCR, 0, 0, STROBE_FULL, 30));
    traffic.ar_queue.push_back(
        traffic.make_shaped(0, stream, 10'h3FF, (line << OFFSET_W) + 4, 5, largest, AXI_INCR, 0, 0
        ));
    traffic.ar_queue.push_back(traffic.make_shaped(
                               0, 0, 10'h3FF, line << OFFSET_W, 0, largest, AXI_INCR, 0, 0));
  end
  wait_quiet();
  drain_log();
  clear_interrupts();
  check_counters();
  axi_monitor_stop = 1;
  axi_report();
endtask

// REGISTER WALK
// Every word of the APB space against the register map, the access rules, byte strobes,
// write-one-to-clear, the log with overflow and empty pops, and the mask combinations.
typedef enum int {
  ACCESS_NONE,
  ACCESS_RO,
  ACCESS_RW,
  ACCESS_WO
} mkc_tb_access_e;

function automatic int reg_access(int address);
  int offset;
  int stream;
  if (address inside {'h000, 'h004, 'h008, 'h010, 'h020, 'h024, 'h028, 'h02C, 'h034})
    return ACCESS_RO;
  if (address >= 'h040 && address < 'h040 + 4 * NUM_ERR_TYPES && address % 4 == 0) return ACCESS_RO;
  if (address == 'h014) return ACCESS_RW;
  if (address inside {'h018, 'h030}) return ACCESS_WO;
  if (address < int'(REG_STREAM_BASE) || address % 4 != 0) return ACCESS_NONE;
  stream = (address - int'(REG_STREAM_BASE)) / STREAM_STRIDE;
  offset = (address - int'(REG_STREAM_BASE)) % STREAM_STRIDE;
  if (stream >= NUM_STREAMS) return ACCESS_NONE;
  case (offset)
    'h00, 'h04: return ACCESS_RW;
    'h08, 'h0C: return ACCESS_RO;
    'h10:       return ACCESS_WO;
    default:    return ACCESS_NONE;
  endcase
endfunction

function automatic logic [31:0] reg_reset_value(int address);
  int offset = (address - int'(REG_STREAM_BASE)) % STREAM_STRIDE;
  case (address)
    'h000: return MKC_ID_VALUE;
    'h004: return {8'(NUM_SLICES), 8'(NUM_STREAMS), 8'(NUM_RD_TRACKERS), 8'(NUM_WR_TRACKERS)};
    'h008: return {8'd10, 8'd48, 16'(DATA_WIDTH)};
    'h014: return {16'h0, INT_MASK_RESET};
    default: ;
  endcase
  if (address >= int'(REG_STREAM_BASE) && offset == 'h04) return 32'(TIMEOUT_RESET);
  if (address >= int'(REG_STREAM_BASE) && offset == 'h08) return 32'h10;
  return 32'h0;
endfunction

function automatic logic [31:0] reg_writable(int address);
  if (address == 'h014) return 32'h0000_9FFF;
  if ((address - int'(REG_STREAM_BASE)) % STREAM_STRIDE == 'h00) return 32'h1;
  return 32'h0000_FFFF;
endfunction

function automatic logic [31:0] strobe_merge(logic [31:0] old_value, logic [31:0] data,
                                             logic [3:0] strobe, logic [31:0] writable);
  logic [31:0] result = old_value;
  for (int lane = 0; lane < 4; lane++) if (strobe[lane]) result[lane*8+:8] = data[lane*8+:8];
  return result & writable;
endfunction

task automatic reg_sweep(string phase, bit every_word);
  for (int address = 0; address < 4096; address += 4) begin
    int access = reg_access(address);
    if (!every_word && access == ACCESS_NONE) continue;
    expect_read(address, (access == ACCESS_NONE || access == ACCESS_WO) ? 32'h0 : reg_reset_value(
                address), access == ACCESS_NONE, $sformatf("%s", phase));
  end
endtask

task automatic reg_write_expect(int address, logic [31:0] data, logic [3:0] strobe,
                                bit expect_error, string name);
  bit     slverr;
  longint access_cycle;
  apb_write(address, data, strobe, slverr, access_cycle);
  if (slverr != expect_error) begin
    mkc_tb_error(
        $sformatf(
        "APB write of %s (0x%03h) PSLVERR %0d, expected %0d", name, address, slverr, expect_error));
  end
endtask

task automatic reg_pop(string name, output mkc_tb_log_record record);
  logic [31:0] head[3];
  read_register(int'(REG_LOG_HEAD0), head[0]);
  read_register(int'(REG_LOG_HEAD1), head[1]);
  read_register(int'(REG_LOG_HEAD2), head[2]);
  record           = new();
  record.kind      = int'(head[0][3:0]);
  record.stream    = int'(head[0][12:8]);
  record.tag_valid = head[0][16];
  record.tag       = int'(head[0][31:24]);
  record.line_addr = {head[2][9:0], head[1]};
  if (head[0][7:4] != 0 || head[0][15:13] != 0 || head[0][23:17] != 0 || head[2][31:10] != 0) begin
    mkc_tb_error(
        $sformatf(
        "%s: record with reserved bits set: 0x%08h 0x%08h 0x%08h", name, head[0], head[1], head[2]
        ));
  end
  ref_model.check_record(record);
  reg_write_expect(int'(REG_LOG_POP), $urandom(), 4'($urandom_range(15)), 0, "LOG_POP");
  log_popped++;
endtask

task automatic test_regs_walk();
  int          stream = NUM_STREAMS - 1;
  logic [31:0] shadow[int];
  logic [31:0] value;
  logic [31:0] count;
  mkc_tb_burst burst;
  mkc_tb_log_record record;
  start_up();

  // RESET VALUES AND UNDEFINED ADDRESSES
  reg_sweep("reset value", 1);
  for (int address = 0; address < 4096; address += 4) begin
    if (reg_access(address) == ACCESS_NONE) continue;
    for (int offset = 1; offset < 4; offset++) begin
      expect_read(address + offset, 32'h0, 1, "unaligned read");
      reg_write_expect(address + offset, $urandom(), 4'hF, 1, "unaligned address");
    end
  end
  for (int address = 0; address < 4096; address += 4) begin
    int access = reg_access(address);
    if (access == ACCESS_NONE || access == ACCESS_RO)
      reg_write_expect(address, $urandom(), 4'($urandom_range(1, 15)), 1, "undefined or read-only");
  end
  reg_sweep("after refused writes", 0);

  // READ-WRITE FIELDS WITH BYTE STROBES
  for (int address = 0; address < 4096; address += 4) begin
    if (reg_access(address) == ACCESS_RW) shadow[address] = reg_reset_value(address);
  end
  for (int pass = 0; pass < 3; pass++) begin
    foreach (shadow[address]) begin
      logic [31:0] data   = (pass == 0) ? 32'hFFFF_FFFF : $urandom();
      logic [3:0]  strobe = (pass == 0) ? 4'hF : 4'($urandom_range(15));
      longint      access_cycle;
      bit          slverr;
      int          owner = (address - int'(REG_STREAM_BASE)) / STREAM_STRIDE;

      // bits 13 and 14 of INT_MASK are left to test_int_mask_reserved
      if (address == int'(REG_INT_MASK)) data[14:13] = 2'b00;
      shadow[address] = strobe_merge(shadow[address], data, strobe, reg_writable(address));
      apb_write(address, data, strobe, slverr, access_cycle);
      if (slverr) mkc_tb_error($sformatf("APB write of 0x%03h got PSLVERR", address));
      if (address >= int'(REG_STREAM_BASE)) begin
        if ((address - int'(REG_STREAM_BASE)) % STREAM_STRIDE == 0)
          ref_model.note_late_mode(owner, int'(shadow[address]), access_cycle);
        else ref_model.note_timeout(owner, int'(shadow[address]), access_cycle);
      end
    end
    foreach (shadow[address]) expect_read(address, shadow[address], 0, "read-write field");
  end
  foreach (shadow[address]) begin
    longint access_cycle;
    bit     slverr;
    int     owner = (address - int'(REG_STREAM_BASE)) / STREAM_STRIDE;
    apb_write(address, reg_reset_value(address), 4'hF, slverr, access_cycle);
    if (slverr) mkc_tb_error($sformatf("APB write of 0x%03h got PSLVERR", address));
    if (address >= int'(REG_STREAM_BASE)) begin
      if ((address - int'(REG_STREAM_BASE)) % STREAM_STRIDE == 0)
        ref_model.note_late_mode(owner, 0, access_cycle);
      else ref_model.note_timeout(owner, int'(TIMEOUT_RESET), access_cycle);
    end
  end
  reg_sweep("after the read-write pass", 0);

  // STREAM COMMANDS
  // Bits in disabled bytes do nothing. Drain moves only a NORMAL stream, and re-enable wins
  // when both bits are written together.
  for (int target = 0; target < NUM_STREAMS; target++) begin
    int block = stream_block(target);
    reg_write_expect(block + int'(SREG_CMD), 32'h3, 4'hE, 0, "S_CMD without byte 0");
    wait_cycles(4);
    reg_expect_state(target, STREAM_NORMAL, "S_CMD without byte 0");
    stream_command(target, 1);
    wait_cycles(4);
    reg_expect_state(target, STREAM_DRAINING, "drain");
    stream_command(target, 1);
    wait_cycles(4);
    reg_expect_state(target, STREAM_DRAINING, "drain while draining");
    reg_write_expect(block + int'(SREG_CMD), 32'h2, 4'hE, 0, "S_CMD without byte 0");
    wait_cycles(4);
    reg_expect_state(target, STREAM_DRAINING, "re-enable in a disabled byte");
    if (target == stream) begin
      traffic.aw_queue.push_back(traffic.make_full_write(target, fresh_line(), 1, 10'h3FF, 0));
      traffic.ar_queue.push_back(traffic.make_full_read(target, fresh_line(), 1, 10'h3FF, 0));
      wait_quiet();
    end
    stream_command(target, 3);
    wait_cycles(4);
    reg_expect_state(target, STREAM_NORMAL, "both command bits");
  end

  // MASK COMBINATIONS
  // A poisoned read (bit 5) and one poisoned write line (bit 12, masked at reset).
  cfg.rd_poison_permille = 1000;
  burst = traffic.make_full_read(stream, fresh_line(), 1, 10'h3FE, 0);
  traffic.ar_queue.push_back(burst);
  while (burst.ops[0].req_cycle < 0 && !test_done) wait_cycles(1);
  cfg.rd_poison_permille = 0;
  traffic.aw_queue.push_back(traffic.make_shaped(
                             1,
                             stream,
                             10'h3FE,
                             fresh_line() << OFFSET_W,
                             cfg.rows_per_line - 1,
                             traffic.max_size(),
                             AXI_INCR,
                             0,
                             0,
                             STROBE_FULL,
                             100
                             ));
  wait_quiet();
  expect_read(int'(REG_INT_STATUS), 32'h0000_1020, 0, "INT_STATUS with two events");
  expect_read(int'(REG_LOG_STATUS), {16'h0, 8'd2, 8'd1}, 0, "LOG_STATUS with two events");
  read_register(stream_block(stream) + int'(SREG_ERR_COUNT), count);
  read_register(stream_block(stream) + int'(SREG_STATUS), value);
  if (count != 1 || value[31:16] != count[15:0]) begin
    mkc_tb_error(
        $sformatf(
        "S_ERR_COUNT[%0d] %0d and S_STATUS 0x%08h after one read error", stream, count, value));
  end
  if (!irq) mkc_tb_error("irq low with bit 5 unmasked");
  irq_write(int'(REG_INT_MASK), 32'h0000_0020, 1, "INT_MASK of bit 5 only");
  irq_write(int'(REG_INT_MASK), 32'h0000_1020, 0, "INT_MASK of both bits");
  irq_write(int'(REG_INT_MASK), 32'h0000_9FFF, 0, "INT_MASK of every bit");
  irq_write(int'(REG_INT_MASK), 32'h0000_0000, 1, "INT_MASK of no bit");
  irq_write(int'(REG_INT_CLEAR), 32'h0000_EF20, 1, "INT_CLEAR of bit 5");
  expect_read(int'(REG_INT_STATUS), 32'h0000_1000, 0, "INT_STATUS after a clear of bit 5");
  irq_write(int'(REG_INT_MASK), 32'h0000_1C00, 0, "INT_MASK back to reset");
  irq_write(int'(REG_INT_MASK), 32'h0000_8FFF, 1, "INT_MASK open for bit 12 only");
  irq_write(int'(REG_INT_CLEAR), 32'h0000_1000, 0, "INT_CLEAR of bit 12");
  reg_write_expect(int'(REG_INT_MASK), {16'h0, INT_MASK_RESET}, 4'hF, 0, "INT_MASK");
  for (int index = 0; index < 2; index++) reg_pop("mask", record);
  check_counters();

  // Reset returns every register, counter and the log to the reset values.
  assert_reset(mkc_tb_range(2, 8));
  wait_cycles(2);
  reg_sweep("after reset", 1);
endtask

task automatic reg_expect_state(int target, int wanted, string name);
  int state;
  bit idle;
  int count;
  read_stream_status(target, state, idle, count);
  if (state != wanted) begin
    mkc_tb_error($sformatf(
                 "S_STATUS[%0d] state %0d after %s, expected %0d", target, state, name, wanted));
  end
endtask

// LOG OVERFLOW
// One burst with poison on every beat gives one event per line, more than the log holds. Once
// the run is quiet every event is in the log or counted as lost, the status bits clear by byte,
// the kept records come out in line order and pops of the empty log change nothing.
task automatic test_log_full();
  int          stream = NUM_STREAMS - 1;
  int          lines = 20;
  int          popped = 0;
  logic [31:0] value;
  logic [31:0] count;
  logic [31:0] overflow;
  longint      first_line;
  longint      previous_line;
  mkc_tb_burst burst;
  mkc_tb_log_record record;
  start_up();
  first_line = axi_lines(lines);
  burst = traffic.make_shaped(1, stream, 10'h155, first_line << OFFSET_W,
                              lines * cfg.rows_per_line - 1, traffic.max_size(), AXI_INCR, 0, 0,
                              STROBE_FULL, 100);
  traffic.aw_queue.push_back(burst);
  wait_quiet();
  read_counter(EVT_DEV_POISON, value);
  read_register(int'(REG_LOG_STATUS), count);
  read_register(int'(REG_LOG_OVERFLOW), overflow);
  if (value != lines || count[15:8] > 16 || count[0] != 1 || count[15:8] + overflow != lines) begin
    mkc_tb_error($sformatf(
                 "%0d poisoned lines: COUNTER[%0d] %0d, LOG_STATUS 0x%08h, LOG_OVERFLOW %0d",
                 lines,
                 EVT_DEV_POISON,
                 value,
                 count,
                 overflow
                 ));
  end
  expect_read(int'(REG_INT_STATUS), 32'h0000_9000, 0, "INT_STATUS after the overflow");
  if (!irq) mkc_tb_error("irq low with the overflow bit unmasked");

  // write-one-to-clear, by byte
  reg_write_expect(int'(REG_INT_STATUS), 32'h0, 4'hF, 1, "INT_STATUS");
  reg_write_expect(int'(REG_INT_CLEAR), 32'hFFFF_FFFF, 4'h0, 0, "INT_CLEAR with no byte");
  expect_read(int'(REG_INT_STATUS), 32'h0000_9000, 0, "INT_STATUS after a clear with no byte");
  if (!irq) mkc_tb_error("irq low after a clear with no byte enabled");
  reg_write_expect(int'(REG_INT_CLEAR), 32'hFFFF_FFFF, 4'hD, 0, "INT_CLEAR without byte 1");
  expect_read(int'(REG_INT_STATUS), 32'h0000_9000, 0, "INT_STATUS after a clear without byte 1");
  reg_write_expect(int'(REG_INT_CLEAR), 32'h0000_1000, 4'h2, 0, "INT_CLEAR of bit 12");
  expect_read(int'(REG_INT_STATUS), 32'h0000_8000, 0, "INT_STATUS after a clear of bit 12");
  irq_write(int'(REG_INT_CLEAR), 32'h0000_8000, 0, "INT_CLEAR of bit 15");

  // A read of the write-only LOG_POP pops nothing.
  expect_read(int'(REG_LOG_POP), 32'h0, 0, "LOG_POP");
  expect_read(int'(REG_LOG_STATUS), count, 0, "LOG_STATUS after a read of LOG_POP");

  // records come in line order, some lost
  previous_line = first_line - 1;
  for (int index = 0; index < 2 * lines; index++) begin
    read_register(int'(REG_LOG_STATUS), value);
    if (!value[0]) break;
    reg_pop("overflow", record);
    popped++;
    if (record.kind != int'(EVT_DEV_POISON) || record.stream != stream || !record.tag_valid ||
        record.tag >= NUM_WR_TRACKERS || record.line_addr <= previous_line ||
        record.line_addr >= first_line + lines) begin
      mkc_tb_error($sformatf(
                   "record %0d after the overflow: %s, lines 0x%0h to 0x%0h",
                   index,
                   record.describe(),
                   first_line,
                   first_line + lines - 1
                   ));
    end
    previous_line = record.line_addr;
  end

  if (popped + overflow != lines) begin
    mkc_tb_error($sformatf("%0d records popped and %0d lost for %0d events", popped, overflow, lines
                 ));
  end

  // pops of an empty log
  for (int index = 0; index < 3; index++) begin
    reg_write_expect(int'(REG_LOG_POP), 32'h0, 4'h0, 0, "LOG_POP of an empty log");
  end
  expect_read(int'(REG_LOG_STATUS), 32'h0, 0, "LOG_STATUS after empty pops");
  expect_read(int'(REG_LOG_HEAD0), 32'h0, 0, "LOG_HEAD0 of an empty log");
  expect_read(int'(REG_LOG_HEAD1), 32'h0, 0, "LOG_HEAD1 of an empty log");
  expect_read(int'(REG_LOG_HEAD2), 32'h0, 0, "LOG_HEAD2 of an empty log");
  expect_read(int'(REG_LOG_OVERFLOW), overflow, 0, "LOG_OVERFLOW after empty pops");
  expect_read(int'(REG_COUNTER_BASE) + 4 * int'(EVT_DEV_POISON), lines, 0,
              "COUNTER after empty pops");

  // pops racing the records of a second poisoned burst
  burst = traffic.make_shaped(
      1,
      stream,
      10'h156,
      axi_lines(
          lines
      ) << OFFSET_W,
      lines * cfg.rows_per_line - 1,
      traffic.max_size(),
      AXI_INCR,
      0,
      0,
      STROBE_FULL,
      100
  );
  traffic.aw_queue.push_back(burst);
  while (burst.resp_cycle < 0 && !test_done) begin
    read_register(int'(REG_LOG_STATUS), value);
    if (value[0]) reg_pop("racing pops", record);
  end
  wait_quiet();
  drain_log();
  check_counters();
endtask

// INT_MASK bits 13 and 14 have no status bit and read 0 whatever is written.
task automatic test_int_mask_reserved();
  start_up();
  reg_write_expect(int'(REG_INT_MASK), 32'hFFFF_FFFF, 4'hF, 0, "INT_MASK");
  expect_read(int'(REG_INT_MASK), 32'h0000_9FFF, 0, "INT_MASK after writing every bit");
  reg_write_expect(int'(REG_INT_MASK), 32'h0000_6000, 4'h2, 0, "INT_MASK");
  expect_read(int'(REG_INT_MASK), 32'h0000_00FF, 0, "INT_MASK after writing bits 13 and 14");
  reg_write_expect(int'(REG_INT_MASK), {16'h0, INT_MASK_RESET}, 4'hF, 0, "INT_MASK");
  expect_read(int'(REG_INT_MASK), {16'h0, INT_MASK_RESET}, 0, "INT_MASK back to reset");
endtask

// INT_CLEAR AGAINST A NEW EVENT
// A poisoned read flit sets INT_STATUS bit 5 within 16 cycles of reaching the port, and an
// INT_CLEAR of the bit is written at offsets around it. A clear before the flit leaves the bit
// set, one more than 16 cycles after it leaves it clear, and in between the outcome may change
// only once, because a clear in the cycle of the event leaves the bit set.
task automatic test_int_clear_race();
  int          stream = NUM_STREAMS - 1;
  int          offsets[$];
  bit          outcomes[$];
  logic [31:0] value;
  start_up();
  for (int offset = -4; offset <= 20; offset++) begin
    longint        line = fresh_line();
    mkc_tb_burst   burst = traffic.make_full_read(stream, line, 1, 10'h2AA, 0);
    mkc_tb_line_op op = burst.ops[0];
    longint        flit_cycle = -1;
    longint        access_cycle;
    bit            slverr;
    home.rd_latency_line[line] = 40;
    cfg.rd_poison_permille = 1000;
    traffic.ar_queue.push_back(burst);
    while (op.req_cycle < 0 && !test_done) wait_cycles(1);
    cfg.rd_poison_permille = 0;

    // The write is set up one cycle ahead of its access phase.
    while (edge_count < op.req_cycle + 40 + offset - 2) wait_cycles(1);
    apb_write(int'(REG_INT_CLEAR), 32'h0000_0020, 4'h1, slverr, access_cycle);
    wait_quiet();
    foreach (ref_model.line_history[line][position]) begin
      if (ref_model.line_history[line][position].op_uid == op.uid &&
          ref_model.line_history[line][position].cycle > flit_cycle)
        flit_cycle = ref_model.line_history[line][position].cycle;
    end
    read_register(int'(REG_INT_STATUS), value);
    if (slverr || flit_cycle < 0 || value[31:6] != 0 || value[4:0] != 0) begin
      mkc_tb_error($sformatf(
                   "offset %0d: INT_CLEAR PSLVERR %0d, last flit cycle %0d, INT_STATUS 0x%08h",
                   offset,
                   slverr,
                   flit_cycle,
                   value
                   ));
    end
    offsets.push_back(int'(access_cycle - flit_cycle));
    outcomes.push_back(value[ERR_RD_POISON]);
    if (value != 0) write_register(int'(REG_INT_CLEAR), value, "INT_CLEAR");
    drain_log();
  end

  foreach (offsets[index]) begin
    bit allowed = (offsets[index] < 0) ? outcomes[index] == 1 :
                  (offsets[index] > 16) ? outcomes[index] == 0 : 1;
    if (!allowed) begin
      mkc_tb_error($sformatf(
                   "INT_CLEAR %0d cycles after the poisoned flit left bit 5 at %0d",
                   offsets[index],
                   outcomes[index]
                   ));
    end
    foreach (offsets[later]) begin
      if (offsets[later] > offsets[index] && outcomes[later] && !outcomes[index]) begin
        mkc_tb_error($sformatf(
                     "bit 5 cleared by INT_CLEAR at offset %0d but kept at offset %0d",
                     offsets[index],
                     offsets[later]
                     ));
      end
    end
  end
  begin
    string text = "";
    foreach (offsets[index]) text = {text, $sformatf(" %0d:%0d", offsets[index], outcomes[index])};
    mkc_tb_note($sformatf("INT_CLEAR offset from the last flit and bit 5 after it:%s", text));
  end
  check_counters();
endtask

// W DATA AHEAD OF ITS AW
// Writes present their W beats up to 6 cycles ahead of their AW, or with it, first on an idle
// bridge and then while every write tag is held by writes whose completions the home keeps back,
// so their line ops wait for a tag with the data already offered. The held writes are then let
// go one at a time, and every write must commit its own data.
task automatic test_w_ahead_of_aw();
  int early_index = 0;
  start_up();
  for (int index = 0; index < 28; index++) begin
    mkc_tb_burst burst = traffic.make_full_write(index % NUM_STREAMS, fresh_line(), 1 + index % 2,
                                                 1 + index % 3, index % 3 == 0);
    burst.w_early = 1;
    burst.aw_lag  = index % 7;
    traffic.aw_queue.push_back(burst);
    if (index % 7 == 6) wait_quiet();
  end

  for (int round = 0; round < 2; round++) begin
    longint      held[$];
    mkc_tb_burst early[$];
    for (int index = 0; index < NUM_WR_TRACKERS; index++) begin
      longint line = fresh_line();
      void'(plan_home_line(line, 1, FAB_OK, -1, 1, 0));
      held.push_back(line);
      traffic.aw_queue.push_back(traffic.make_full_write(index % NUM_STREAMS, line, 1, 5, 1));
    end
    foreach (held[index]) wait_data_in(held[index], "held write");

    for (int index = 0; index < 8; index++) begin
      longint      line = (index % 4 == 3) ? held[index] : fresh_line();
      mkc_tb_burst burst = traffic.make_full_write(index % NUM_STREAMS, line, 1, 6 + index % 2, 0);
      burst.w_early = 1;
      burst.aw_lag  = mkc_tb_range(0, 6);
      early.push_back(burst);
      traffic.aw_queue.push_back(burst);
    end
    wait_cycles(60);
    foreach (early[index]) begin
      if (early[index].ops[0].req_cycle >= 0)
        mkc_tb_error($sformatf("round %0d: %s requested while every write tag was held", round,
                               early[index].describe()));
    end

    foreach (held[index]) begin
      release_held_line(held[index], FAB_OK, edge_count + 2, "held write");
      wait_cycles(mkc_tb_range(1, 12));
    end
    wait_quiet();
    foreach (early[index]) begin
      if (!early[index].ops[0].committed)
        mkc_tb_error($sformatf("round %0d: %s did not commit", round, early[index].describe()));
    end
  end
  expect_reached("wline_at_alloc");
endtask

// UNTAGGED READ LINES BEHIND AN OLDER BURST OF THEIR ID
// Read A holds its line at the home. Behind it, with A's ARID, come bursts whose line ops take
// no tag: first with a stream number out of range, then of a stream that a failed write has
// contained after A was sent. Their line ops are split while A still waits, so several of one
// burst are in before that burst's turn on R. A narrow burst over three lines gives ops of 1, 4
// and 4 beats. Every beat must be SLVERR with RDATA zero and RUSER all ones, ARLEN+1 beats with
// RLAST on the last, after A's beats.
task automatic untagged_behind(int stream, int id, bit contain, string what);
  longint      line = fresh_line();
  longint      spread = fresh_line() + 4;
  mkc_tb_burst older = traffic.make_full_read(0, line, 1, id, 1);
  mkc_tb_burst followers[$];
  void'(plan_home_line(line, 0, FAB_OK, -1, 1, 0));
  traffic.ar_queue.push_back(older);
  wait_request(older.ops[0], what);

  if (contain) begin
    longint failing = fresh_line();
    bit     reached;
    void'(plan_home_line(failing, 1, FAB_DATA_ERR, -1, 0, 0));
    traffic.aw_queue.push_back(traffic.make_full_write(stream, failing, 1, 3, 0));
    wait_stream_state(stream, STREAM_CONTAINED, 0, 200, reached);
    if (!reached) mkc_tb_error($sformatf("%s: stream %0d was not contained", what, stream));
    wait_cycles(8);
  end

  followers.push_back(traffic.make_shaped(0, stream, id, (spread << OFFSET_W) + 48, 8, 4, AXI_INCR,
                                          0, 0));
  followers.push_back(traffic.make_full_read(stream, spread + 8, 3, id, 1));
  followers.push_back(traffic.make_shaped(0, stream, id, (spread << OFFSET_W) + 8, 3, 3,
                                          AXI_FIXED, 0, 0));
  foreach (followers[index]) traffic.ar_queue.push_back(followers[index]);
  foreach (followers[index]) wait_accepted(followers[index], what);
  wait_cycles(40);
  foreach (followers[index]) begin
    if (followers[index].r_beats_done != 0)
      mkc_tb_error($sformatf("%s: %s answered ahead of the older burst of its ID", what,
                             followers[index].describe()));
  end
  release_held_line(line, FAB_OK, edge_count + 2, what);
  wait_quiet();
  foreach (followers[index]) begin
    if (!followers[index].responded)
      mkc_tb_error($sformatf("%s: %s was not answered", what, followers[index].describe()));
  end
  drain_log();
  clear_interrupts();
endtask

task automatic test_untagged_read_lines();
  int stream = NUM_STREAMS - 1;
  start_up();
  if (NUM_STREAMS < MAX_STREAMS) untagged_behind(NUM_STREAMS, 10'h155, 0, "stream out of range");
  untagged_behind(stream, 10'h2AA, 1, "contained stream");
  stream_command(stream, 2);
  wait_cycles(8);
  check_counters();
  expect_reached("untagged_ops_accumulate");
endtask

// ONE B HELD WHILE MANY PASS
// Stream 0 is in late B mode with no timeout, and the home keeps back the completion of one
// single-line write of stream 0 with AWID 1000. Single-line writes of the other streams with
// IDs 0 to 15, or relaxed writes of stream 0 on a one-stream build, then pass it, each answered
// at once, with about four of them open at a time. The held completion is let go at the end.
// Every burst must get its B in ID order, the held one only after its acknowledge.
localparam int HELD_ID = 1000;
localparam int PASSING_OPEN = 4;

task automatic test_b_held_long();
  longint      held_line = fresh_line();
  mkc_tb_burst held;
  mkc_tb_burst passing[$];
  int          b_before;
  int          waited = 0;
  longint      release_cycle;
  start_up();
  write_late_mode(0, 1);
  set_timeout(0, 0);
  void'(plan_home_line(held_line, 1, FAB_OK, -1, 1, 0));
  held = traffic.make_full_write(0, held_line, 1, HELD_ID, 0);
  traffic.aw_queue.push_back(held);
  wait_data_in(held_line, "held write");
  b_before = ref_model.b_count;

  for (int index = 0; index < cfg.num_bursts && !test_done; index++) begin
    int          stream = (NUM_STREAMS > 1) ? 1 + index % (NUM_STREAMS - 1) : 0;
    mkc_tb_burst burst = traffic.make_full_write(stream, fresh_line(), 1, index % 16,
                                                 NUM_STREAMS == 1);
    while (passing.size() - (ref_model.b_count - b_before) >= PASSING_OPEN && !test_done)
      wait_cycles(1);
    passing.push_back(burst);
    traffic.aw_queue.push_back(burst);
  end
  while (ref_model.b_count - b_before < passing.size() && waited++ < 4000 && !test_done)
    wait_cycles(1);
  if (ref_model.b_count - b_before != passing.size()) begin
    mkc_tb_error($sformatf("%0d of %0d passing bursts got their B", ref_model.b_count - b_before,
                           passing.size()));
  end
  if (held.responded) mkc_tb_error("the held burst got its B before its completion");

  release_cycle = edge_count + 2;
  release_held_line(held_line, FAB_OK, release_cycle, "held write");
  wait_quiet();
  if (!held.responded || held.resp_cycle <= release_cycle || !held.ops[0].committed) begin
    mkc_tb_error($sformatf("held burst: B %0d in cycle %0d, committed %0d, completion in cycle %0d",
                           held.responded, held.resp_cycle, held.ops[0].committed, release_cycle));
  end
  foreach (passing[index]) begin
    if (!passing[index].ops[0].committed)
      mkc_tb_error($sformatf("%s did not commit", passing[index].describe()));
  end
  $display("RESULT b_held_long passing=%0d held_b_cycle=%0d", passing.size(), held.resp_cycle);
endtask
