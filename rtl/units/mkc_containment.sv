// Containment: timeout wheel, stream states, abort broadcast, error log and interrupt.
module mkc_containment
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_STREAMS     = 32
) (
  input  logic                       clk,
  input  logic                       rst_n,

  // FAILURES AND ERRORS
  input  mkc_fail_t                  wt_cu_fail [FAIL_PORTS],
  input  mkc_err_event_t             fe_cu_err [FE_ERR_PORTS],
  input  mkc_err_event_t             wt_cu_err [WT_ERR_PORTS],
  input  mkc_err_event_t             rt_cu_err [RT_ERR_PORTS],
  input  mkc_err_event_t             fp_cu_err [FP_ERR_PORTS],

  // STREAM CONTROL
  output mkc_stream_state_e          cu_all_stream_state [NUM_STREAMS],
  output logic [NUM_STREAMS-1:0]     cu_oe_hold,
  output mkc_abort_t                 cu_all_abort,
  input  logic [NUM_STREAMS-1:0]     fe_cu_stream_busy,
  input  logic [NUM_STREAMS-1:0]     wt_cu_stream_busy,
  input  logic [NUM_STREAMS-1:0]     rt_cu_stream_busy,
  input  logic [NUM_STREAMS-1:0]     oe_cu_stream_busy,

  // TIMEOUT WHEEL
  input  mkc_idx_event_t             wt_cu_ready,
  input  mkc_idx_event_t             rt_cu_ready,
  input  mkc_idx_event_t             rt_cu_row_check,
  input  mkc_tag_event_t             fp_all_wr_req_sent,
  input  mkc_tag_event_t             fp_all_rd_req_sent,
  input  logic [NUM_WR_TRACKERS-1:0] wt_cu_wait_vec,
  input  logic [NUM_RD_TRACKERS-1:0] rt_cu_wait_vec,
  input  mkc_stream_t                oe_all_wr_stream [NUM_WR_TRACKERS],
  input  mkc_stream_t                oe_all_rd_stream [NUM_RD_TRACKERS],
  input  mkc_line_addr_t             oe_all_wr_line_addr [NUM_WR_TRACKERS],
  input  mkc_line_addr_t             oe_all_rd_line_addr [NUM_RD_TRACKERS],
  output mkc_idx_event_t             cu_wt_timeout,
  output mkc_idx_event_t             cu_rt_timeout,

  // REGISTERS
  input  logic [TIMEOUT_W-1:0]       rg_cu_timeout [NUM_STREAMS],
  input  logic [15:0]                rg_cu_int_mask,
  input  mkc_reg_cmd_t               rg_cu_cmd,
  output logic [NUM_STREAMS-1:0]     cu_rg_idle,
  output logic [ERR_COUNT_W-1:0]     cu_rg_err_count [NUM_STREAMS],
  output logic [15:0]                cu_rg_int_status,
  output logic                       cu_rg_log_valid,
  output mkc_err_record_t            cu_rg_log_head,
  output logic [7:0]                 cu_rg_log_level,
  output logic [COUNTER_W-1:0]       cu_rg_log_overflow,
  output logic [COUNTER_W-1:0]       cu_rg_counter [NUM_ERR_TYPES],

  output logic                       irq
);

  localparam int unsigned NUM_SOURCES = FAIL_PORTS + FE_ERR_PORTS + WT_ERR_PORTS
                                        + RT_ERR_PORTS + FP_ERR_PORTS;
  localparam int unsigned SOURCE_W = $clog2(NUM_SOURCES);
  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned LOG_LEVEL_W = $clog2(LOG_DEPTH + 1);
  localparam int unsigned DEADLINE_W = TIMEOUT_W + 2;
  localparam int unsigned WR_PTR_W = $clog2(NUM_WR_TRACKERS);
  localparam int unsigned RD_PTR_W = $clog2(NUM_RD_TRACKERS);
  localparam int unsigned EVENT_SUM_W = $clog2(NUM_SOURCES + 1);
  localparam int unsigned STREAM_IDX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;

  typedef logic [DEADLINE_W-1:0] deadline_t;

  // Event ports in order, and the kind of tracker each one names.
  localparam int unsigned FE_BASE = FAIL_PORTS;
  localparam int unsigned WT_BASE = FE_BASE + FE_ERR_PORTS;
  localparam int unsigned RT_BASE = WT_BASE + WT_ERR_PORTS;
  localparam int unsigned FP_BASE = RT_BASE + RT_ERR_PORTS;
  localparam int unsigned FE_RANGE_PORT = FE_BASE + 2;
  localparam int unsigned RT_ECC_PORT = RT_BASE + 1;

  // EVENT COLLECTION
  // Failures are logged like any other error, so every source becomes one event port.
  mkc_err_event_t events[NUM_SOURCES];

  always_comb begin
    for (int unsigned p = 0; p < FAIL_PORTS; p++) begin
      events[p].valid     = wt_cu_fail[p].valid;
      events[p].kind      = wt_cu_fail[p].kind;
      events[p].stream    = wt_cu_fail[p].stream;
      events[p].tag_valid = 1'b1;
      events[p].is_read   = 1'b0;
      events[p].tag       = wt_cu_fail[p].tag;
    end
    for (int unsigned p = 0; p < FE_ERR_PORTS; p++) begin
      events[FAIL_PORTS+p] = fe_cu_err[p];
    end
    for (int unsigned p = 0; p < WT_ERR_PORTS; p++) begin
      events[FAIL_PORTS+FE_ERR_PORTS+p] = wt_cu_err[p];
    end
    for (int unsigned p = 0; p < RT_ERR_PORTS; p++) begin
      events[FAIL_PORTS+FE_ERR_PORTS+WT_ERR_PORTS+p] = rt_cu_err[p];
    end
    // The fabric port knows no streams, so its records take the stream of the named tracker.
    for (int unsigned p = 0; p < FP_ERR_PORTS; p++) begin
      events[FAIL_PORTS+FE_ERR_PORTS+WT_ERR_PORTS+RT_ERR_PORTS+p] = fp_cu_err[p];
      if (fp_cu_err[p].tag_valid) begin
        events[FAIL_PORTS + FE_ERR_PORTS + WT_ERR_PORTS + RT_ERR_PORTS + p].stream =
          fp_cu_err[p].is_read ? oe_all_rd_stream[fp_cu_err[p].tag[RD_PTR_W-1:0]]
                               : oe_all_wr_stream[fp_cu_err[p].tag[WR_PTR_W-1:0]];
      end
    end
  end

  // FAILURES THIS CYCLE
  logic [NUM_STREAMS-1:0]     fail_now_stream;
  logic [NUM_WR_TRACKERS-1:0] fail_now_tag;

  always_comb begin
    fail_now_stream = '0;
    fail_now_tag    = '0;
    for (int unsigned p = 0; p < FAIL_PORTS; p++) begin
      if (wt_cu_fail[p].valid) begin
        fail_now_stream[wt_cu_fail[p].stream[STREAM_IDX_W-1:0]] = 1'b1;
        fail_now_tag[wt_cu_fail[p].tag[WR_PTR_W-1:0]] = 1'b1;
      end
    end
  end

  // ABORT QUEUE
  // One pending bit per failed write, so failures never queue behind each other and
  // none is lost when several arrive in one cycle. The broadcasts commute, so the
  // order of service is free.
  logic [NUM_WR_TRACKERS-1:0] abort_pending_q;
  logic [NUM_WR_TRACKERS-1:0] abort_pending_d;
  logic [NUM_WR_TRACKERS-1:0] abort_done;
  logic [NUM_WR_TRACKERS-1:0] abort_pick_req;
  logic                       abort_pick_valid;
  logic [WR_PTR_W-1:0]        abort_pick_index;
  mkc_abort_t                 abort_q;

  assign abort_done      = abort_q.valid ? (NUM_WR_TRACKERS'(1) << abort_q.tag) : '0;
  assign abort_pick_req  = abort_pending_q & ~abort_done;
  assign abort_pending_d = abort_pick_req | fail_now_tag;

  mkc_find_first #(
    .N(NUM_WR_TRACKERS)
  ) u_abort_pick (
    .req_i    (abort_pick_req),
    .valid_o  (abort_pick_valid),
    .onehot_o (),
    .index_o  (abort_pick_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_pending_q <= '0;
      abort_q         <= '0;
    end else begin
      abort_pending_q <= abort_pending_d;
      abort_q.valid   <= abort_pick_valid;
      if (abort_pick_valid) begin
        abort_q.tag    <= mkc_idx_t'(abort_pick_index);
        abort_q.stream <= oe_all_wr_stream[abort_pick_index];
      end
    end
  end

  assign cu_all_abort = abort_q;

  // HOLD
  // Registered from next-cycle pending bits, so the engine's pick never sees the fabric
  // decode. A failure decoded in cycle D holds its stream from D+1, the first cycle its
  // abort acknowledge can show, through its broadcast cycle. The marks are in place the
  // cycle after the broadcast.
  logic [NUM_STREAMS-1:0] stream_hold_d;
  logic [NUM_STREAMS-1:0] stream_hold_q;

  always_comb begin
    stream_hold_d = '0;
    for (int unsigned t = 0; t < NUM_WR_TRACKERS; t++) begin
      if (abort_pending_d[t]) begin
        stream_hold_d[oe_all_wr_stream[t][STREAM_IDX_W-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_hold_q <= '0;
    end else begin
      stream_hold_q <= stream_hold_d;
    end
  end

  assign cu_oe_hold = stream_hold_q;

  // STREAM STATES
  mkc_stream_state_e stream_state_q[NUM_STREAMS];

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    mkc_stream_state_e stream_state_d;

    always_comb begin
      stream_state_d = stream_state_q[s];
      if (rg_cu_cmd.reenable[s]) begin
        stream_state_d = STREAM_NORMAL;
      end else if (rg_cu_cmd.drain[s] && stream_state_q[s] == STREAM_NORMAL) begin
        stream_state_d = STREAM_DRAINING;
      end
      if (fail_now_stream[s]) begin
        stream_state_d = STREAM_CONTAINED;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stream_state_q[s] <= STREAM_NORMAL;
      end else begin
        stream_state_q[s] <= stream_state_d;
      end
    end

    assign cu_all_stream_state[s] = stream_state_q[s];
  end

  // IDLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cu_rg_idle <= '1;
    end else begin
      cu_rg_idle <= ~(fe_cu_stream_busy | wt_cu_stream_busy | rt_cu_stream_busy
                      | oe_cu_stream_busy);
    end
  end

  // COARSE TIME
  logic [TICK_SHIFT-1:0] prescale_q;
  deadline_t             now_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_q <= '0;
      now_q      <= '0;
    end else begin
      prescale_q <= prescale_q + 1'b1;
      if (prescale_q == '1) begin
        now_q <= now_q + 1'b1;
      end
    end
  end

  // DEADLINES
  mkc_cu_deadlines #(
    .NUM_TRACKERS (NUM_WR_TRACKERS),
    .NUM_STREAMS  (NUM_STREAMS),
    .DEADLINE_W   (DEADLINE_W)
  ) u_wr_deadlines (
    .clk        (clk),
    .rst_n      (rst_n),
    .now_i      (now_q),
    .ready_i    (wt_cu_ready),
    .req_sent_i (fp_all_wr_req_sent),
    .wait_vec_i (wt_cu_wait_vec),
    .stream_i   (oe_all_wr_stream),
    .timeout_i  (rg_cu_timeout),
    .timeout_o  (cu_wt_timeout)
  );

  mkc_cu_deadlines #(
    .NUM_TRACKERS (NUM_RD_TRACKERS),
    .NUM_STREAMS  (NUM_STREAMS),
    .DEADLINE_W   (DEADLINE_W)
  ) u_rd_deadlines (
    .clk        (clk),
    .rst_n      (rst_n),
    .now_i      (now_q),
    .ready_i    (rt_cu_ready),
    .req_sent_i (fp_all_rd_req_sent),
    .wait_vec_i (rt_cu_wait_vec),
    .stream_i   (oe_all_rd_stream),
    .timeout_i  (rg_cu_timeout),
    .timeout_o  (cu_rt_timeout)
  );

  // EVENT STAGE
  // Every event is registered once; counters, status and the per-stream counts work from
  // this copy so the event fan-in stays off the source units' paths.
  mkc_err_event_t event_q[NUM_SOURCES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
        event_q[p] <= '0;
      end
    end else begin
      for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
        event_q[p] <= events[p];
      end
    end
  end

  function automatic logic is_error(mkc_err_type_e kind);
    return (kind != EVT_WBUF_SEC) && (kind != EVT_RBUF_SEC) && (kind != EVT_DEV_POISON);
  endfunction

  // COUNTERS
  for (genvar t = 0; t < NUM_ERR_TYPES; t++) begin : g_counter
    logic [EVENT_SUM_W-1:0] type_events;
    logic [COUNTER_W:0]     type_sum;
    logic [COUNTER_W-1:0]   counter_q;

    always_comb begin
      type_events = '0;
      for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
        type_events += EVENT_SUM_W'(event_q[p].valid && event_q[p].kind == mkc_err_type_e'(t));
      end
    end

    assign type_sum = {1'b0, counter_q} + (COUNTER_W + 1)'(type_events);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_q <= '0;
      end else if (type_events != '0) begin
        counter_q <= type_sum[COUNTER_W] ? '1 : type_sum[COUNTER_W-1:0];
      end
    end

    assign cu_rg_counter[t] = counter_q;
  end

  // PER-STREAM ERROR COUNTS
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream_count
    logic [EVENT_SUM_W-1:0] stream_events;
    logic [ERR_COUNT_W:0]   stream_sum;
    logic [ERR_COUNT_W-1:0] count_q;

    always_comb begin
      stream_events = '0;
      for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
        stream_events +=
            EVENT_SUM_W'(event_q[p].valid && is_error(event_q[p].kind) && event_q[p].kind !=
                         ERR_STREAM_RANGE && event_q[p].stream == mkc_stream_t'(s));
      end
    end

    assign stream_sum = {1'b0, count_q} + (ERR_COUNT_W + 1)'(stream_events);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (stream_events != '0) begin
        count_q <= stream_sum[ERR_COUNT_W] ? '1 : stream_sum[ERR_COUNT_W-1:0];
      end
    end

    assign cu_rg_err_count[s] = count_q;
  end

  // LINE CAPTURE
  // The line address is taken from the engine's arrays one cycle after the event, while
  // the tracker still holds the line op, and travels with the record. A write line
  // allocated in the event cycle is in the array by then. The read buffer error comes
  // too late for that, since its tag may be reused right after the last beat, so its
  // line is taken from the row announcement and delayed to match.
  mkc_line_addr_t event_line [NUM_SOURCES];
  mkc_line_addr_t row_line_s2;
  mkc_line_addr_t row_line_s3;
  mkc_line_addr_t row_line_s4;

  always_ff @(posedge clk) begin
    if (rt_cu_row_check.valid) begin
      row_line_s2 <= oe_all_rd_line_addr[rt_cu_row_check.tag[RD_PTR_W-1:0]];
    end
    row_line_s3 <= row_line_s2;
    row_line_s4 <= row_line_s3;
  end

  for (genvar p = 0; p < NUM_SOURCES; p++) begin : g_event_line
    mkc_line_addr_t write_line;
    mkc_line_addr_t read_line;

    if (p < RT_BASE && p != FE_RANGE_PORT) begin : g_write
      assign write_line = oe_all_wr_line_addr[event_q[p].tag[WR_PTR_W-1:0]];
      assign read_line  = '0;
    end else if (p >= RT_BASE && p < FP_BASE) begin : g_read
      assign write_line = '0;
      assign read_line  = (p == RT_ECC_PORT) ? row_line_s4
                                             : oe_all_rd_line_addr[event_q[p].tag[RD_PTR_W-1:0]];
    end else if (p >= FP_BASE) begin : g_both
      assign write_line = oe_all_wr_line_addr[event_q[p].tag[WR_PTR_W-1:0]];
      assign read_line  = oe_all_rd_line_addr[event_q[p].tag[RD_PTR_W-1:0]];
    end else begin : g_none
      assign write_line = '0;
      assign read_line  = '0;
    end

    always_comb begin
      event_line[p] = '0;
      if (event_q[p].tag_valid) begin
        event_line[p] = event_q[p].is_read ? read_line : write_line;
      end
    end
  end

  // ERROR LOG HOLDING REGISTERS
  // Each source keeps one record waiting for the log. A second record from the same
  // source while the first still waits is lost. A record is also dropped as lost while
  // the log is full, so that every counted event is in the log, popped or lost.
  mkc_err_event_t         hold_q [NUM_SOURCES];
  mkc_line_addr_t         hold_line_q [NUM_SOURCES];
  logic [NUM_SOURCES-1:0] hold_valid;
  logic [NUM_SOURCES-1:0] hold_take;
  logic [NUM_SOURCES-1:0] hold_busy;
  logic [NUM_SOURCES-1:0] hold_drop;
  logic [NUM_SOURCES-1:0] hold_clear;
  logic [NUM_SOURCES-1:0] hold_lost;
  logic [NUM_SOURCES-1:0] hold_load;
  logic                   log_push;
  logic                   log_push_ready;
  logic [SOURCE_W-1:0]    log_source;
  logic                   log_source_valid;

  always_comb begin
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      hold_valid[p] = hold_q[p].valid;
    end
  end

  mkc_rr_arbiter #(
    .N(NUM_SOURCES)
  ) u_log_arbiter (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_i   (hold_valid),
    .take_i  (log_push_ready),
    .valid_o (log_source_valid),
    .grant_o (hold_take),
    .index_o (log_source)
  );

  assign log_push = log_source_valid & log_push_ready;

  always_comb begin
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      hold_busy[p]  = hold_q[p].valid & log_push_ready & ~hold_take[p];
      hold_drop[p]  = hold_q[p].valid & ~log_push_ready;
      hold_clear[p] = hold_drop[p] | (hold_take[p] & log_push_ready);
      hold_lost[p]  = hold_drop[p] | (event_q[p].valid & hold_busy[p]);
      hold_load[p]  = event_q[p].valid & ~hold_busy[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
        hold_q[p] <= '0;
      end
    end else begin
      for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
        if (hold_load[p]) begin
          hold_q[p] <= event_q[p];
        end else if (hold_clear[p]) begin
          hold_q[p].valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      if (hold_load[p]) begin
        hold_line_q[p] <= event_line[p];
      end
    end
  end

  // LOG RECORD
  mkc_err_record_t log_record;
  mkc_idx_t        log_tag;
  logic            log_is_read;

  assign log_tag     = hold_q[log_source].tag;
  assign log_is_read = hold_q[log_source].is_read;

  assign log_record.kind      = hold_q[log_source].kind;
  assign log_record.stream    = hold_q[log_source].stream;
  assign log_record.tag_valid = hold_q[log_source].tag_valid;
  assign log_record.tag       = ~hold_q[log_source].tag_valid ? '0
                              : log_is_read ? mkc_tag_t'(NUM_WR_TRACKERS) + mkc_tag_t'(log_tag)
                                            : mkc_tag_t'(log_tag);
  assign log_record.line_addr = hold_line_q[log_source];

  // LOG FIFO
  logic [LOG_LEVEL_W-1:0] log_level;

  mkc_fifo #(
    .WIDTH ($bits(mkc_err_record_t)),
    .DEPTH (LOG_DEPTH)
  ) u_log_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (log_push),
    .in_ready  (log_push_ready),
    .in_data   (log_record),
    .out_valid (cu_rg_log_valid),
    .out_ready (rg_cu_cmd.log_pop),
    .out_data  (cu_rg_log_head),
    .level     (log_level)
  );

  assign cu_rg_log_level = 8'(log_level);

  // OVERFLOW COUNT
  logic [EVENT_SUM_W-1:0] lost_count;
  logic [COUNTER_W:0]     overflow_sum;
  logic [COUNTER_W-1:0]   overflow_q;

  always_comb begin
    lost_count = '0;
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      lost_count += EVENT_SUM_W'(hold_lost[p]);
    end
  end

  assign overflow_sum = {1'b0, overflow_q} + (COUNTER_W + 1)'(lost_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= '0;
    end else if (lost_count != '0) begin
      overflow_q <= overflow_sum[COUNTER_W] ? '1 : overflow_sum[COUNTER_W-1:0];
    end
  end

  assign cu_rg_log_overflow = overflow_q;

  // INTERRUPT
  logic [15:0] status_set;
  logic [15:0] int_status_q;
  logic        irq_q;

  always_comb begin
    status_set = '0;
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      if (event_q[p].valid) begin
        status_set[event_q[p].kind] = 1'b1;
      end
    end
    status_set[INT_OVERFLOW_BIT] = |hold_lost;
  end

  // A new event wins over a clear of the same bit in one cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      int_status_q <= (int_status_q & ~rg_cu_cmd.int_clear) | status_set;
      irq_q        <= |(int_status_q & ~rg_cu_int_mask);
    end
  end

  assign cu_rg_int_status = int_status_q;
  assign irq              = irq_q;

endmodule
