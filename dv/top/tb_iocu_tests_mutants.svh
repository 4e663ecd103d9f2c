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

// STREAM IDLE BIT
// S_STATUS idle is read at random while half of the streams carry traffic. An unused stream
// must always read idle. A used stream must read busy while it has had an open burst or a
// fabric tag for the last 6 cycles, which covers the 4-cycle delay of the bit. The second
// phase makes reads time out, so tags wait for late data after their R beats have gone.
int idle_tag_stream[int];
longint idle_tag_cycle[int];
int idle_checks_busy;

function automatic void note_tag_streams();
  foreach (ref_model.tag_op[tag]) begin
    if (!ref_model.requests.exists(tag)) continue;
    idle_tag_stream[tag] = ref_model.tag_op[tag].stream;
    idle_tag_cycle[tag]  = ref_model.requests[tag].cycle;
  end
endfunction

function automatic string open_work(int stream, longint latest);
  foreach (ref_model.b_queue[id]) begin
    foreach (ref_model.b_queue[id][position]) begin
      mkc_tb_burst burst = ref_model.b_queue[id][position];
      if (burst.stream == stream && burst.addr_cycle >= 0 && burst.addr_cycle <= latest)
        return burst.describe();
    end
  end
  foreach (ref_model.r_queue[id]) begin
    foreach (ref_model.r_queue[id][position]) begin
      mkc_tb_burst burst = ref_model.r_queue[id][position];
      if (burst.stream == stream && burst.addr_cycle >= 0 && burst.addr_cycle <= latest)
        return burst.describe();
    end
  end
  foreach (ref_model.requests[tag]) begin
    mkc_tb_request request = ref_model.requests[tag];
    if (!idle_tag_stream.exists(tag) || idle_tag_cycle[tag] != request.cycle) continue;
    if (idle_tag_stream[tag] == stream && request.cycle <= latest) begin
      return $sformatf(
          "fabric tag %0d of line 0x%0h, requested in cycle %0d",
          tag,
          request.line_addr,
          request.cycle
      );
    end
  end
  return "";
endfunction

task automatic check_idle_bit(int stream, int used);
  logic [31:0] value;
  logic [31:0] rdata;
  bit          slverr;
  longint      access_cycle;
  string       work;
  apb_access(0, int'(REG_STREAM_BASE) + stream * STREAM_STRIDE + int'(SREG_STATUS), '0, 4'h0, rdata,
             slverr, access_cycle);
  value = rdata;
  if (slverr) mkc_tb_error($sformatf("read of S_STATUS[%0d] got PSLVERR", stream));
  if (stream >= used) begin
    if (!value[4])
      mkc_tb_error($sformatf("unused stream %0d reads busy in cycle %0d", stream, access_cycle));
    return;
  end
  if (!value[4]) begin
    idle_checks_busy++;
    return;
  end
  wait_cycles(1);
  work = open_work(stream, access_cycle - 6);
  if (work != "") begin
    mkc_tb_error($sformatf("stream %0d reads idle in cycle %0d with %s", stream, access_cycle, work
                 ));
  end
endtask

task automatic poll_idle_bits(int used);
  while (!traffic.done() || !ref_model.quiet() || !home.idle()) begin
    check_idle_bit($urandom_range(NUM_STREAMS - 1), used);
    wait_cycles(mkc_tb_range(0, 12));
  end
endtask

task automatic test_stream_idle();
  int used = (NUM_STREAMS > 1) ? NUM_STREAMS / 2 : 1;
  bit slverr;
  longint access_cycle;
  start_up();
  fork
    forever begin
      @(posedge clk);
      note_tag_streams();
    end
  join_none
  traffic.use_streams(used);
  for (int stream = 0; stream < used; stream++) write_late_mode(stream, stream % 2);

  // early and late B with writes still at the home
  cfg.set_wr_latency(60, 200);
  start_random(cfg.num_bursts / 2);
  poll_idle_bits(used);
  wait_quiet();

  // read timeouts with the data held back past them
  for (int stream = 0; stream < used; stream++) begin
    apb_write(int'(REG_STREAM_BASE) + stream * STREAM_STRIDE + int'(SREG_TIMEOUT), 32'd1, 4'hF,
              slverr, access_cycle);
    ref_model.note_timeout(stream, 1, access_cycle);
  end
  cfg.read_percent  = 100;
  cfg.late_permille = 150;
  cfg.late_cycles   = 1500;
  start_random(cfg.num_bursts / 4);
  poll_idle_bits(used);
  wait_quiet();

  wait_cycles(8);
  for (int stream = 0; stream < NUM_STREAMS; stream++) begin
    logic [31:0] value;
    apb_read(int'(REG_STREAM_BASE) + stream * STREAM_STRIDE + int'(SREG_STATUS), value, slverr);
    if (!value[4])
      mkc_tb_error($sformatf("stream %0d reads busy after the traffic has drained", stream));
  end
  mkc_tb_note($sformatf("%0d busy reads of used streams", idle_checks_busy));
  if (idle_checks_busy == 0) mkc_tb_error("no used stream ever read busy");
endtask

// LOG OVERFLOW SATURATION
// LOG_OVERFLOW is 32 bits and saturates. Reaching the top by traffic would take billions of
// lost records, so the count is preset close to it through a force on the containment
// register, and the log is then left unpopped while errors keep coming.
localparam logic [31:0] OVERFLOW_PRESET = 32'hFFFF_FFF0;

task automatic test_log_overflow_saturate();
`ifdef MKC_TB_RTL_NAMES
  logic [31:0] value;
  bit          slverr;
  longint      counted = 0;
  longint      expected;
  int          in_log;
  start_up();
  force u_dut.u_containment.overflow_q = OVERFLOW_PRESET;
  wait_cycles(2);
  release u_dut.u_containment.overflow_q;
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
`else
  mkc_tb_error("log_overflow_saturate needs a force on an RTL name, and this build has none");
`endif
endtask
