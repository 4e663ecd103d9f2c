// LOG TEST SETUP
function automatic void configure_log_test();
  case (cfg.test)
    "count_saturation": begin
      cfg.aw_valid_percent = 100;
      cfg.w_valid_percent  = 100;
      cfg.ar_valid_percent = 100;
      cfg.bready_percent   = 100;
      cfg.rready_percent   = 100;
      cfg.cpu_poll_percent = 0;
      cfg.set_rd_latency(20, 40);
    end
    "fabric_error_burst": cfg.cpu_poll_percent = 0;
    default: ;
  endcase
endfunction

// COUNT PRESETS
// A count is forced for two cycles and then released, so it counts on from the preset value.
// This task is the only place that names containment registers.
typedef enum int {
  PRESET_LOG_OVERFLOW,
  PRESET_PROTOCOL_COUNTER,
  PRESET_READ_DATA_COUNTER,
  PRESET_FIRST_STREAM_COUNT,
  PRESET_LAST_STREAM_COUNT
} mkc_tb_preset_e;

logic [31:0] preset_value;

task automatic preset_count(mkc_tb_preset_e target, logic [31:0] value);
`ifdef MKC_TB_RTL_NAMES
  preset_value = value;
  case (target)
    PRESET_LOG_OVERFLOW:       force u_dut.u_containment.overflow_q = preset_value;
    PRESET_PROTOCOL_COUNTER:   force u_dut.u_containment.g_counter[ERR_PROTOCOL].counter_q = preset_value;
    PRESET_READ_DATA_COUNTER:  force u_dut.u_containment.g_counter[ERR_RD_DATA].counter_q = preset_value;
    PRESET_FIRST_STREAM_COUNT: force u_dut.u_containment.g_stream_count[0].count_q = preset_value[15:0];
    default: force u_dut.u_containment.g_stream_count[NUM_STREAMS-1].count_q = preset_value[15:0];
  endcase
  wait_cycles(2);
  case (target)
    PRESET_LOG_OVERFLOW:       release u_dut.u_containment.overflow_q;
    PRESET_PROTOCOL_COUNTER:   release u_dut.u_containment.g_counter[ERR_PROTOCOL].counter_q;
    PRESET_READ_DATA_COUNTER:  release u_dut.u_containment.g_counter[ERR_RD_DATA].counter_q;
    PRESET_FIRST_STREAM_COUNT: release u_dut.u_containment.g_stream_count[0].count_q;
    default: release u_dut.u_containment.g_stream_count[NUM_STREAMS-1].count_q;
  endcase
`else
  mkc_tb_error($sformatf("%s needs a force on an RTL name, and this build has none",
                         target.name()));
`endif
endtask

// COUNT SATURATION
// COUNTER[t] is 32 bits and a stream's error count 16 bits, and both saturate. Reaching the top
// by traffic would take 2^32 or 65,536 events, so each count is preset a little below it.
// Protocol errors on a tag outside every tracker then count in COUNTER[8] and in the count of
// stream 0, three of them at the port in one cycle, and reads of the last stream answered with
// a data error count in COUNTER[4] and in that stream's count. Each count must step up to its
// top and stay there, in S_ERR_COUNT and in S_STATUS alike.
localparam longint COUNTER_TOP = 64'hFFFF_FFFF;
localparam longint STREAM_COUNT_TOP = 64'hFFFF;

function automatic longint saturate(longint value, longint top);
  return (value > top) ? top : value;
endfunction

task automatic expect_counts(int kind, int stream, longint counter, longint stream_count,
                             string what);
  logic [31:0] value;
  read_register(int'(REG_COUNTER_BASE) + 4 * kind, value);
  if (value != counter) begin
    mkc_tb_error($sformatf("%s: COUNTER[%0d] is 0x%08h, expected 0x%08h", what, kind, value,
                           counter));
  end
  read_register(stream_block(stream) + int'(SREG_ERR_COUNT), value);
  if (value != stream_count) begin
    mkc_tb_error($sformatf("%s: S_ERR_COUNT[%0d] is 0x%08h, expected 0x%08h", what, stream, value,
                           stream_count));
  end
  read_register(stream_block(stream) + int'(SREG_STATUS), value);
  if (value[31:16] != stream_count) begin
    mkc_tb_error($sformatf("%s: S_STATUS[%0d] count is 0x%04h, expected 0x%04h", what, stream,
                           value[31:16], stream_count));
  end
endtask

// The steps must carry both counts to their tops, or the test shows nothing.
function automatic void report_saturation(string what, longint counter, longint stream_count);
  $display("RESULT count_saturation %s counter=0x%08h stream_count=0x%04h", what, counter,
           stream_count);
  if (counter != COUNTER_TOP || stream_count != STREAM_COUNT_TOP)
    mkc_tb_error($sformatf("%s: the steps stop short of saturation", what));
endfunction

task automatic test_count_saturation();
  int                stray_tag = 255;
  int                stream = NUM_STREAMS - 1;
  longint            counter;
  longint            stream_count;
  mkc_tb_home_kind_e kinds[3] = '{HOME_COMPLETION, HOME_GRANT, HOME_READ_DATA};
  start_up();
  if (NUM_WR_TRACKERS + NUM_RD_TRACKERS > stray_tag) begin
    mkc_tb_error("every tag names a tracker in this configuration");
    return;
  end

  // protocol errors without a tracker
  counter      = COUNTER_TOP - 2;
  stream_count = STREAM_COUNT_TOP - 2;
  preset_count(PRESET_PROTOCOL_COUNTER, 32'(counter));
  preset_count(PRESET_FIRST_STREAM_COUNT, 32'(stream_count));
  expect_counts(ERR_PROTOCOL, 0, counter, stream_count, "protocol errors, after the preset");
  for (int step = 0; step < 4; step++) begin
    int             messages = (step == 1) ? 3 : 1;
    longint         due = edge_count + 4;
    mkc_tb_home_msg message;
    for (int index = 0; index < messages; index++) begin
      message = home.inject_stray(kinds[index], 0, stray_tag, FAB_OK, due);
      ref_model.expect_record(ERR_PROTOCOL, 0, 0, 0, 0, due, 1);
    end
    wait_cycles(30);
    if (message.port_cycle != due) begin
      mkc_tb_error($sformatf("step %0d: the home sent in cycle %0d, planned %0d", step,
                             message.port_cycle, due));
    end
    counter      = saturate(counter + messages, COUNTER_TOP);
    stream_count = saturate(stream_count + messages, STREAM_COUNT_TOP);
    expect_counts(ERR_PROTOCOL, 0, counter, stream_count, $sformatf(
                  "protocol errors, step %0d", step));
  end
  report_saturation("protocol", counter, stream_count);
  drain_log();
  clear_interrupts();

  // read data errors of the last stream
  counter      = COUNTER_TOP - 1;
  stream_count = STREAM_COUNT_TOP - 1;
  preset_count(PRESET_READ_DATA_COUNTER, 32'(counter));
  preset_count(PRESET_LAST_STREAM_COUNT, 32'(stream_count));
  expect_counts(ERR_RD_DATA, stream, counter, stream_count, "read errors, after the preset");
  for (int step = 0; step < 3; step++) begin
    longint          line = fresh_line();
    mkc_tb_home_plan plan = fabric_plan(line, 0);
    mkc_tb_burst     burst = traffic.make_full_read(stream, line, 1, 4, 0);
    plan.row_status = '{FAB_DATA_ERR, FAB_DATA_ERR};
    traffic.ar_queue.push_back(burst);
    wait_quiet();
    if (!burst.ops[0].rerror) mkc_tb_error($sformatf("read step %0d was not answered SLVERR", step));
    counter      = saturate(counter + 1, COUNTER_TOP);
    stream_count = saturate(stream_count + 1, STREAM_COUNT_TOP);
    expect_counts(ERR_RD_DATA, stream, counter, stream_count, $sformatf("read errors, step %0d",
                                                                       step));
  end
  report_saturation("read_data", counter, stream_count);
  drain_log();
  clear_interrupts();
endtask

// ERROR LOG BALANCE
// Read errors, read poison and out-of-range streams come from different sources while the
// CPU pops the log at random times. Every counted event must end up popped, in the log or
// counted as lost. With events on, poisoned WUSER beats add one EVT_DEV_POISON per write
// line, which the log must take as well.
task automatic pop_log(int limit, ref int popped, ref int poisoned);
  logic [31:0] status;
  logic [31:0] head;
  bit          slverr;
  for (int count = 0; count < limit; count++) begin
    apb_read(int'(REG_LOG_STATUS), status, slverr);
    if (!status[0]) break;
    apb_read(int'(REG_LOG_HEAD0), head, slverr);
    if (head[3:0] >= 4'(NUM_ERR_TYPES))
      mkc_tb_error($sformatf("log record of type %0d", head[3:0]));
    if (head[3:0] == 4'd12) poisoned++;
    pop_one_record();
    popped++;
  end
endtask

task automatic pop_one_record();
  bit     slverr;
  longint access_cycle;
  apb_write(int'(REG_LOG_POP), 32'h0, 4'h0, slverr, access_cycle);
  if (slverr) mkc_tb_error("write to LOG_POP got PSLVERR");
endtask

task automatic test_log_balance(bit with_events);
  logic [31:0] value;
  bit          slverr;
  int          popped   = 0;
  int          poisoned = 0;
  longint      counted  = 0;
  int          in_log;
  int          lost;
  start_up();
  cfg.read_percent          = 40;
  cfg.rd_error_permille     = 30;
  cfg.rd_poison_permille    = 30;
  cfg.poison_percent        = with_events ? 10 : 0;
  traffic.out_of_range_percent = 5;
  traffic.use_streams(NUM_STREAMS < 4 ? NUM_STREAMS : 4);
  start_random(cfg.num_bursts / 2);
  while (!traffic.done()) begin
    wait_cycles(mkc_tb_range(10, 150));
    pop_log(mkc_tb_range(1, 4), popped, poisoned);
  end
  wait_quiet();
  wait_cycles(64);

  for (int kind = 0; kind < NUM_ERR_TYPES; kind++) begin
    apb_read(int'(REG_COUNTER_BASE) + 4 * kind, value, slverr);
    counted += value;
  end
  apb_read(int'(REG_LOG_OVERFLOW), value, slverr);
  lost = int'(value);
  apb_read(int'(REG_LOG_STATUS), value, slverr);
  in_log = int'(value[15:8]);
  pop_log(32, popped, poisoned);
  apb_read(int'(REG_LOG_STATUS), value, slverr);
  if (value != 32'h0)
    mkc_tb_error($sformatf("LOG_STATUS 0x%08h after popping every record", value));

  mkc_tb_note($sformatf(
              "log: %0d counted, %0d popped (%0d device poison), %0d lost, %0d left before the drain",
              counted,
              popped,
              poisoned,
              lost,
              in_log
              ));
  if (popped == 0) mkc_tb_error("no record reached the log");
  if (with_events && poisoned == 0) mkc_tb_error("no device poison record reached the log");
  if (counted != longint'(popped) + lost) begin
    mkc_tb_error(
        $sformatf(
        "counters sum to %0d, but %0d records were popped and %0d lost", counted, popped, lost));
  end
endtask

// LOG OVERFLOW SATURATION
// LOG_OVERFLOW is 32 bits and saturates. Reaching the top by traffic would take billions of
// lost records, so the count is preset close to it, and the log is then left unpopped while
// errors keep coming.
localparam logic [31:0] OVERFLOW_PRESET = 32'hFFFF_FFF0;

task automatic test_log_overflow_saturate();
  logic [31:0] value;
  bit          slverr;
  longint      counted = 0;
  longint      expected;
  int          in_log;
  start_up();
  preset_count(PRESET_LOG_OVERFLOW, OVERFLOW_PRESET);
  apb_read(int'(REG_LOG_OVERFLOW), value, slverr);
  if (value != OVERFLOW_PRESET) begin
    mkc_tb_error($sformatf(
                 "LOG_OVERFLOW 0x%08h after the preset, expected 0x%08h", value, OVERFLOW_PRESET));
  end

  cfg.read_percent             = 50;
  cfg.rd_error_permille        = 60;
  cfg.rd_poison_permille       = 60;
  traffic.out_of_range_percent = 5;
  traffic.use_streams(NUM_STREAMS < 4 ? NUM_STREAMS : 4);
  start_random(cfg.num_bursts / 2);
  wait_quiet();
  wait_cycles(64);

  for (int kind = 0; kind < NUM_ERR_TYPES; kind++) begin
    apb_read(int'(REG_COUNTER_BASE) + 4 * kind, value, slverr);
    counted += value;
  end
  apb_read(int'(REG_LOG_STATUS), value, slverr);
  in_log = int'(value[15:8]);
  expected = longint'(OVERFLOW_PRESET) + counted - in_log;
  if (expected > 64'hFFFF_FFFF) expected = 64'hFFFF_FFFF;
  apb_read(int'(REG_LOG_OVERFLOW), value, slverr);
  mkc_tb_note($sformatf(
              "log: %0d counted, %0d in the log, LOG_OVERFLOW 0x%08h", counted, in_log, value));
  if (counted - in_log < 16) mkc_tb_error("too few records lost to reach saturation");
  if (longint'(value) != expected) begin
    mkc_tb_error($sformatf("LOG_OVERFLOW 0x%08h, expected 0x%08h", value, expected));
  end
endtask

// PROTOCOL ERROR BURSTS
// With every RX credit back, the home sends unexpected messages for a tag above every tracker on
// one, two or all three receive channels, in each of a run of consecutive cycles: a data-buffer
// grant, a completion with a data error and an OK read flit. Each message is an event of
// stream 0, so COUNTER[8], S_ERR_COUNT[0] and the count in S_STATUS[0] grow by one per message,
// read 60 and again 660 cycles after the last one. The log holds 16 records, and every record it
// did not take counts in LOG_OVERFLOW and sets INT_STATUS bit 15.
localparam int BURST_TAG = 250;
localparam int LOG_ENTRIES = 16;

typedef struct {
  longint      counter;
  longint      stream_count;
  longint      status_count;
  longint      overflow;
  int          in_log;
  logic [31:0] int_status;
} mkc_tb_error_counts_t;

task automatic read_error_counts(output mkc_tb_error_counts_t counts);
  logic [31:0] value;
  read_register(int'(REG_COUNTER_BASE) + 4 * int'(ERR_PROTOCOL), value);
  counts.counter = longint'(value);
  read_register(stream_block(0) + int'(SREG_ERR_COUNT), value);
  counts.stream_count = longint'(value);
  read_register(stream_block(0) + int'(SREG_STATUS), value);
  counts.status_count = longint'(value[31:16]);
  read_register(int'(REG_LOG_OVERFLOW), value);
  counts.overflow = longint'(value);
  read_register(int'(REG_LOG_STATUS), value);
  counts.in_log = int'(value[15:8]);
  read_register(int'(REG_INT_STATUS), counts.int_status);
endtask

function automatic void check_error_burst(mkc_tb_error_counts_t earlier,
                                          mkc_tb_error_counts_t later, int sent, string what);
  longint      counted = later.counter - earlier.counter;
  longint      lost = later.overflow - earlier.overflow;
  logic [31:0] status_expected = (32'(1) << ERR_PROTOCOL) | ((lost > 0) ? 32'h8000 : 32'h0);
  if (counted != sent)
    mkc_tb_error($sformatf("%s: COUNTER[8] grew by %0d, expected %0d", what, counted, sent));
  if (later.stream_count - earlier.stream_count != sent) begin
    mkc_tb_error($sformatf("%s: S_ERR_COUNT[0] grew by %0d, expected %0d", what,
                           later.stream_count - earlier.stream_count, sent));
  end
  if (later.status_count - earlier.status_count != sent) begin
    mkc_tb_error($sformatf("%s: the count in S_STATUS[0] grew by %0d, expected %0d", what,
                           later.status_count - earlier.status_count, sent));
  end
  if (later.in_log > LOG_ENTRIES || longint'(later.in_log) + lost != sent) begin
    mkc_tb_error($sformatf("%s: %0d records in the log and %0d lost, expected %0d in all",
                           what, later.in_log, lost, sent));
  end
  if (later.int_status != status_expected) begin
    mkc_tb_error($sformatf("%s: INT_STATUS 0x%08h with %0d records lost, expected 0x%08h", what,
                           later.int_status, lost, status_expected));
  end
endfunction

task automatic error_burst_round(logic [2:0] channels, int cycles, output string figures);
  mkc_tb_home_kind_e    kinds[3] = '{HOME_GRANT, HOME_COMPLETION, HOME_READ_DATA};
  int                   statuses[3] = '{FAB_OK, FAB_DATA_ERR, FAB_OK};
  mkc_tb_home_msg       messages[$];
  mkc_tb_error_counts_t earlier;
  mkc_tb_error_counts_t later;
  longint               first_due;
  int                   sent = 0;
  string                what = $sformatf("channels %03b, %0d cycles", channels, cycles);

  read_error_counts(earlier);
  if (earlier.in_log != 0 || earlier.int_status != 0 || irq) begin
    mkc_tb_error($sformatf("%s: %0d records in the log, INT_STATUS 0x%08h before the burst",
                           what, earlier.in_log, earlier.int_status));
  end
  first_due = edge_count + 4;
  for (int offset = 0; offset < cycles; offset++) begin
    for (int channel = 0; channel < 3; channel++) begin
      if (!channels[channel]) continue;
      messages.push_back(home.inject_stray(kinds[channel], 0, BURST_TAG, statuses[channel],
                                           first_due + offset));
      ref_model.expect_record(ERR_PROTOCOL, 0, 0, 0, 0, first_due + offset, 1);
      sent++;
    end
  end
  irq_pending.push_back(first_due);

  while (edge_count < first_due + cycles - 1 + 60) wait_cycles(1);
  foreach (messages[index]) begin
    if (messages[index].port_cycle != messages[index].due) begin
      mkc_tb_error($sformatf("%s: the home sent message %0d in cycle %0d, planned %0d", what,
                             index, messages[index].port_cycle, messages[index].due));
    end
  end
  read_error_counts(later);
  check_error_burst(earlier, later, sent, {what, ", after 60 cycles"});
  while (edge_count < first_due + cycles - 1 + 660) wait_cycles(1);
  read_error_counts(later);
  check_error_burst(earlier, later, sent, {what, ", after 660 cycles"});
  figures = $sformatf("%0d/%0d/%0d/%0d", sent, later.counter - earlier.counter, later.in_log,
                      later.overflow - earlier.overflow);
  drain_log();
  clear_interrupts();
  wait_cycles(4);
  if (irq) mkc_tb_error($sformatf("%s: irq high after INT_STATUS was cleared", what));
endtask

// Each RESULT line gives sent/counted/logged/lost of one channel set for 1 to 6 cycles.
task automatic test_fabric_error_burst();
  logic [2:0] channel_sets[7] = '{3'b111, 3'b001, 3'b010, 3'b100, 3'b011, 3'b101, 3'b110};
  start_up();
  if (NUM_WR_TRACKERS + NUM_RD_TRACKERS > BURST_TAG) begin
    mkc_tb_error("every tag up to the burst tag names a tracker in this configuration");
    return;
  end
  wait_cycles(20);
  foreach (channel_sets[index]) begin
    string line = "";
    for (int cycles = 1; cycles <= 6; cycles++) begin
      string figures;
      error_burst_round(channel_sets[index], cycles, figures);
      line = {line, " ", figures};
    end
    $display("RESULT fabric_error_burst channels=%03b%s", channel_sets[index], line);
  end
  check_counters();
endtask
