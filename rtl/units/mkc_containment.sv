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
  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned LOG_LEVEL_W = $clog2(LOG_DEPTH + 1);
  localparam int unsigned DEADLINE_W = TIMEOUT_W + 2;
  localparam int unsigned WR_PTR_W = $clog2(NUM_WR_TRACKERS);
  localparam int unsigned RD_PTR_W = $clog2(NUM_RD_TRACKERS);
  localparam int unsigned EVENT_SUM_W = $clog2(NUM_SOURCES + 1);
  localparam int unsigned LOST_SUM_W = $clog2(2 * NUM_SOURCES + 1);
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
  mkc_stream_t    fp_wr_stream [FP_ERR_PORTS];
  mkc_stream_t    fp_rd_stream [FP_ERR_PORTS];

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
          fp_cu_err[p].is_read ? fp_rd_stream[p] : fp_wr_stream[p];
      end
    end
  end

  // FABRIC PORT STREAMS
  for (genvar p = 0; p < FP_ERR_PORTS; p++) begin : g_fp_stream
    mkc_cu_lookup #(
      .NUM_ENTRIES (NUM_WR_TRACKERS),
      .WIDTH       ($bits(mkc_stream_t))
    ) u_write_stream (
      .entries_i (oe_all_wr_stream),
      .index_i   (fp_cu_err[p].tag[WR_PTR_W-1:0]),
      .entry_o   (fp_wr_stream[p])
    );

    mkc_cu_lookup #(
      .NUM_ENTRIES (NUM_RD_TRACKERS),
      .WIDTH       ($bits(mkc_stream_t))
    ) u_read_stream (
      .entries_i (oe_all_rd_stream),
      .index_i   (fp_cu_err[p].tag[RD_PTR_W-1:0]),
      .entry_o   (fp_rd_stream[p])
    );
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
  logic [NUM_WR_TRACKERS-1:0] abort_pick_onehot;
  logic [WR_PTR_W-1:0]        abort_pick_index;
  mkc_stream_t                abort_pick_stream;
  mkc_abort_t                 abort_q;

  assign abort_done      = abort_q.valid ? (NUM_WR_TRACKERS'(1) << abort_q.tag) : '0;
  assign abort_pick_req  = abort_pending_q & ~abort_done;
  assign abort_pending_d = abort_pick_req | fail_now_tag;

  mkc_find_first #(
    .N(NUM_WR_TRACKERS)
  ) u_abort_pick (
    .req_i    (abort_pick_req),
    .valid_o  (abort_pick_valid),
    .onehot_o (abort_pick_onehot),
    .index_o  (abort_pick_index)
  );

  always_comb begin
    abort_pick_stream = '0;
    for (int unsigned t = 0; t < NUM_WR_TRACKERS; t++) begin
      abort_pick_stream |= oe_all_wr_stream[t] & {$bits(mkc_stream_t) {abort_pick_onehot[t]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_pending_q <= '0;
      abort_q         <= '0;
    end else begin
      abort_pending_q <= abort_pending_d;
      abort_q.valid   <= abort_pick_valid;
      if (abort_pick_valid) begin
        abort_q.tag    <= mkc_idx_t'(abort_pick_index);
        abort_q.stream <= abort_pick_stream;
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

  // SOURCE KINDS
  // A source names a write tracker, a read tracker or, at the fabric port, either. The read
  // buffer error takes its line from the row check instead.
  function automatic logic [NUM_SOURCES-1:0] write_source_mask();
    logic [NUM_SOURCES-1:0] mask;
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      mask[p] = (p < RT_BASE && p != FE_RANGE_PORT) || p >= FP_BASE;
    end
    return mask;
  endfunction

  function automatic logic [NUM_SOURCES-1:0] read_source_mask();
    logic [NUM_SOURCES-1:0] mask;
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      mask[p] = p >= RT_BASE && p != RT_ECC_PORT;
    end
    return mask;
  endfunction

  // Protocol errors may name a tracker that retires in the event cycle, so their write line
  // must be read in the event stage.
  function automatic logic [NUM_SOURCES-1:0] early_write_mask();
    logic [NUM_SOURCES-1:0] mask;
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      mask[p] = p == WT_BASE || p >= FP_BASE;
    end
    return mask;
  endfunction

  function automatic logic [NUM_SOURCES-1:0] shared_source_mask();
    logic [NUM_SOURCES-1:0] mask;
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      mask[p] = p == WT_BASE || p == RT_BASE || p >= FP_BASE;
    end
    return mask;
  endfunction

  localparam logic [NUM_SOURCES-1:0] WRITE_SOURCES = write_source_mask();
  localparam logic [NUM_SOURCES-1:0] READ_SOURCES = read_source_mask();
  localparam logic [NUM_SOURCES-1:0] EARLY_WRITE_SOURCES = early_write_mask();
  localparam logic [NUM_SOURCES-1:0] STAGED_WRITE_SOURCES = WRITE_SOURCES & ~EARLY_WRITE_SOURCES;

  // LOOKUP NEEDS
  logic [NUM_SOURCES-1:0] early_write_need;
  logic [NUM_SOURCES-1:0] early_read_need;
  logic [NUM_SOURCES-1:0] staged_early_need;
  logic [NUM_SOURCES-1:0] staged_write_need;
  logic [NUM_SOURCES-1:0] staged_row;

  always_comb begin
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      early_write_need[p]  = EARLY_WRITE_SOURCES[p] & events[p].valid & events[p].tag_valid
                             & ~events[p].is_read;
      early_read_need[p]   = READ_SOURCES[p] & events[p].valid & events[p].tag_valid
                             & events[p].is_read;
      staged_early_need[p] = event_q[p].valid & event_q[p].tag_valid
                             & (event_q[p].is_read ? READ_SOURCES[p] : EARLY_WRITE_SOURCES[p]);
      staged_write_need[p] = STAGED_WRITE_SOURCES[p] & event_q[p].valid & event_q[p].tag_valid
                             & ~event_q[p].is_read;
      staged_row[p]        = (p == RT_ECC_PORT) & event_q[p].tag_valid & event_q[p].is_read;
    end
  end

  // ROW LINE
  // The read buffer error comes three cycles after its beat, when the tag of a last beat may
  // already be reused, so its line is taken at the row check and delayed to match.
  mkc_line_addr_t row_line;
  mkc_line_addr_t row_line_s2;
  mkc_line_addr_t row_line_s3;
  mkc_line_addr_t row_line_s4;

  mkc_cu_lookup #(
    .NUM_ENTRIES (NUM_RD_TRACKERS),
    .WIDTH       ($bits(mkc_line_addr_t))
  ) u_row_lookup (
    .entries_i (oe_all_rd_line_addr),
    .index_i   (rt_cu_row_check.tag[RD_PTR_W-1:0]),
    .entry_o   (row_line)
  );

  always_ff @(posedge clk) begin
    if (rt_cu_row_check.valid) begin
      row_line_s2 <= row_line;
    end
    row_line_s3 <= row_line_s2;
    row_line_s4 <= row_line_s3;
  end

  // ERROR LOG HOLDING REGISTERS
  // Each source keeps one record waiting for the log. A second record from the same source
  // while the first still waits is lost. A record is also dropped as lost while the log is
  // full, so that every counted event is in the log, popped or lost. A record asks for the
  // log only once its line address has arrived.
  mkc_err_event_t         hold_q [NUM_SOURCES];
  mkc_line_addr_t         hold_line_q [NUM_SOURCES];
  logic [NUM_SOURCES-1:0] hold_wait_q;   // line address still to come
  logic [NUM_SOURCES-1:0] hold_retry_q;  // write line to be asked for once more
  logic [NUM_SOURCES-1:0] hold_valid;
  logic [NUM_SOURCES-1:0] hold_ready;
  logic [NUM_SOURCES-1:0] hold_take;
  logic [NUM_SOURCES-1:0] hold_busy;
  logic [NUM_SOURCES-1:0] hold_drop;
  logic [NUM_SOURCES-1:0] hold_expire;
  logic [NUM_SOURCES-1:0] hold_clear;
  logic [NUM_SOURCES-1:0] hold_lost;     // waiting record dropped
  logic [NUM_SOURCES-1:0] event_lost;    // new record not taken in
  logic [NUM_SOURCES-1:0] hold_load;
  logic                   log_push;
  logic                   log_push_ready;
  logic                   log_source_valid;

  always_comb begin
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      hold_valid[p] = hold_q[p].valid;
    end
  end

  // LOG ORDER
  // A held record asks for the log only while no older record of its type is held, so each
  // type enters the log in event order. Protocol errors are the only type with several
  // sources. The write tracker reports an unexpected completion in its decode cycle, a cycle
  // sooner after the message than the fabric port and the read tracker report theirs.
  localparam logic [NUM_SOURCES-1:0] SHARED_SOURCES = shared_source_mask();
  localparam logic [NUM_SOURCES-1:0] SOONER_SOURCES = NUM_SOURCES'(1) << WT_BASE;

  mkc_err_type_e          hold_kind [NUM_SOURCES];
  logic [NUM_SOURCES-1:0] hold_oldest;

  always_comb begin
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      hold_kind[p] = hold_q[p].kind;
    end
  end

  mkc_cu_log_order #(
    .NUM_SOURCES (NUM_SOURCES),
    .SHARED      (SHARED_SOURCES),
    .SOONER      (SOONER_SOURCES)
  ) u_log_order (
    .clk      (clk),
    .rst_n    (rst_n),
    .load_i   (hold_load),
    .valid_i  (hold_valid),
    .kind_i   (hold_kind),
    .oldest_o (hold_oldest)
  );

  assign hold_ready = hold_valid & ~hold_wait_q & hold_oldest;

  mkc_rr_arbiter #(
    .N(NUM_SOURCES)
  ) u_log_arbiter (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_i   (hold_ready),
    .take_i  (log_push_ready),
    .valid_o (log_source_valid),
    .grant_o (hold_take),
    .index_o ()
  );

  assign log_push = log_source_valid & log_push_ready;

  always_comb begin
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      hold_busy[p] = hold_q[p].valid & log_push_ready & ~hold_take[p];
      hold_drop[p] = hold_q[p].valid & ~log_push_ready;
    end
  end

  // LOOKUP REQUESTS
  // One write line and one read line are read per cycle, each through a registered index.
  // A request made in the event cycle (early) reads the line in the event stage, and every
  // read record and protocol error must be served so. A write tracker named by a failure, a
  // corrected flit or device poison keeps its line op for two more cycles, so those records
  // ask from the event stage (staged) and, if they lose, once from the holding register
  // (held). A record that is not served in time is dropped as lost.
  logic [NUM_SOURCES-1:0] write_staged_req;
  logic [NUM_SOURCES-1:0] write_held_req;
  logic [NUM_SOURCES-1:0] write_delivery;
  logic [NUM_SOURCES-1:0] read_delivery;
  logic [NUM_SOURCES-1:0] early_delivery;
  logic [NUM_SOURCES-1:0] held_delivery;
  logic [NUM_SOURCES-1:0] staged_expire;

  always_comb begin
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      write_staged_req[p] = staged_write_need[p] & ~hold_busy[p];
      write_held_req[p]   = hold_q[p].valid & hold_retry_q[p] & log_push_ready;
    end
  end

  // WRITE LOOKUP
  // Early requests go first, then held ones, since neither has another chance.
  logic [NUM_SOURCES-1:0]   write_early_grant;
  logic [2*NUM_SOURCES-1:0] write_late_onehot;
  logic [NUM_SOURCES-1:0]   write_staged_grant;
  logic [NUM_SOURCES-1:0]   write_held_grant;
  logic [NUM_SOURCES-1:0]   write_grant;
  logic                     write_early_valid;
  logic                     write_late_valid;
  logic                     write_valid_q;
  logic [NUM_SOURCES-1:0]   write_source_q;
  logic                     write_early_q;
  logic [WR_PTR_W-1:0]      write_tag;
  logic [WR_PTR_W-1:0]      write_tag_q;
  mkc_line_addr_t           write_line;

  mkc_find_first #(
    .N(NUM_SOURCES)
  ) u_write_early_pick (
    .req_i    (early_write_need),
    .valid_o  (write_early_valid),
    .onehot_o (write_early_grant),
    .index_o  ()
  );

  mkc_find_first #(
    .N(2 * NUM_SOURCES)
  ) u_write_late_pick (
    .req_i    ({write_staged_req, write_held_req}),
    .valid_o  (write_late_valid),
    .onehot_o (write_late_onehot),
    .index_o  ()
  );

  always_comb begin
    write_held_grant   = write_early_valid ? '0 : write_late_onehot[NUM_SOURCES-1:0];
    write_staged_grant = write_early_valid ? '0 : write_late_onehot[2*NUM_SOURCES-1:NUM_SOURCES];
    write_grant        = write_early_grant | write_held_grant | write_staged_grant;
    write_tag          = '0;
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      write_tag |= events[p].tag[WR_PTR_W-1:0] & {WR_PTR_W{write_early_grant[p]}};
      write_tag |= event_q[p].tag[WR_PTR_W-1:0] & {WR_PTR_W{write_staged_grant[p]}};
      write_tag |= hold_q[p].tag[WR_PTR_W-1:0] & {WR_PTR_W{write_held_grant[p]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q  <= 1'b0;
      write_source_q <= '0;
      write_early_q  <= 1'b0;
    end else begin
      write_valid_q  <= write_early_valid | write_late_valid;
      write_source_q <= write_grant;
      write_early_q  <= write_early_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (write_early_valid || write_late_valid) begin
      write_tag_q <= write_tag;
    end
  end

  mkc_cu_lookup #(
    .NUM_ENTRIES (NUM_WR_TRACKERS),
    .WIDTH       ($bits(mkc_line_addr_t))
  ) u_write_lookup (
    .entries_i (oe_all_wr_line_addr),
    .index_i   (write_tag_q),
    .entry_o   (write_line)
  );

  // READ LOOKUP
  logic [NUM_SOURCES-1:0] read_grant;
  logic                   read_valid;
  logic                   read_valid_q;
  logic [NUM_SOURCES-1:0] read_source_q;
  logic [RD_PTR_W-1:0]    read_tag;
  logic [RD_PTR_W-1:0]    read_tag_q;
  mkc_line_addr_t         read_line;

  mkc_find_first #(
    .N(NUM_SOURCES)
  ) u_read_pick (
    .req_i    (early_read_need),
    .valid_o  (read_valid),
    .onehot_o (read_grant),
    .index_o  ()
  );

  always_comb begin
    read_tag = '0;
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      read_tag |= events[p].tag[RD_PTR_W-1:0] & {RD_PTR_W{read_grant[p]}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q  <= 1'b0;
      read_source_q <= '0;
    end else begin
      read_valid_q  <= read_valid;
      read_source_q <= read_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      read_tag_q <= read_tag;
    end
  end

  mkc_cu_lookup #(
    .NUM_ENTRIES (NUM_RD_TRACKERS),
    .WIDTH       ($bits(mkc_line_addr_t))
  ) u_read_lookup (
    .entries_i (oe_all_rd_line_addr),
    .index_i   (read_tag_q),
    .entry_o   (read_line)
  );

  // LINE DELIVERY
  // An early line belongs to the event stage, a late one to the holding register.
  assign write_delivery = write_valid_q ? write_source_q : '0;
  assign read_delivery  = read_valid_q ? read_source_q : '0;
  assign early_delivery = read_delivery | (write_early_q ? write_delivery : '0);
  assign held_delivery  = write_early_q ? '0 : write_delivery;

  // HOLDING REGISTER UPDATE
  // An early record without its line and a held write record that lost are dropped as lost.
  always_comb begin
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      staged_expire[p] = staged_early_need[p] & ~early_delivery[p] & ~hold_busy[p];
      hold_expire[p]   = write_held_req[p] & ~write_held_grant[p];
      hold_clear[p]    = hold_drop[p] | (hold_take[p] & log_push_ready) | hold_expire[p];
      hold_lost[p]     = hold_drop[p] | hold_expire[p];
      event_lost[p]    = (event_q[p].valid & hold_busy[p]) | staged_expire[p];
      hold_load[p]     = event_q[p].valid & ~hold_busy[p] & ~staged_expire[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
        hold_q[p] <= '0;
      end
      hold_wait_q  <= '0;
      hold_retry_q <= '0;
    end else begin
      hold_retry_q <= hold_load & write_staged_req & ~write_staged_grant;
      for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
        if (hold_load[p]) begin
          hold_q[p]      <= event_q[p];
          hold_wait_q[p] <= staged_write_need[p];
        end else if (hold_clear[p]) begin
          hold_q[p].valid <= 1'b0;
          hold_wait_q[p]  <= 1'b0;
        end else if (held_delivery[p]) begin
          hold_wait_q[p] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      if (hold_load[p]) begin
        if (early_delivery[p]) begin
          hold_line_q[p] <= read_delivery[p] ? read_line : write_line;
        end else begin
          hold_line_q[p] <= staged_row[p] ? row_line_s4 : '0;
        end
      end else if (held_delivery[p]) begin
        hold_line_q[p] <= write_line;
      end
    end
  end

  // LOG RECORD
  mkc_err_event_t  log_event;
  mkc_line_addr_t  log_line;
  mkc_err_record_t log_record;

  always_comb begin
    log_event = '0;
    log_line  = '0;
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      log_event |= hold_q[p] & {$bits(mkc_err_event_t) {hold_take[p]}};
      log_line |= hold_line_q[p] & {$bits(mkc_line_addr_t) {hold_take[p]}};
    end
  end

  assign log_record.kind      = log_event.kind;
  assign log_record.stream    = log_event.stream;
  assign log_record.tag_valid = log_event.tag_valid;
  assign log_record.tag       = ~log_event.tag_valid ? '0
                              : log_event.is_read ? mkc_tag_t'(NUM_WR_TRACKERS) + mkc_tag_t'(log_event.tag)
                                                  : mkc_tag_t'(log_event.tag);
  assign log_record.line_addr = log_line;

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
  logic [LOST_SUM_W-1:0]  lost_count;
  logic [COUNTER_W:0]     overflow_sum;
  logic [COUNTER_W-1:0]   overflow_q;

  always_comb begin
    lost_count = '0;
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      lost_count += LOST_SUM_W'(hold_lost[p]) + LOST_SUM_W'(event_lost[p]);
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
    status_set[INT_OVERFLOW_BIT] = |(hold_lost | event_lost);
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
