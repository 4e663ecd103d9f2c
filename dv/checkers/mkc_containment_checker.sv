// Checker for the containment unit.
module mkc_containment_checker
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_STREAMS     = 32,
  parameter int unsigned NUM_SOURCES     = 13
) (
  input logic                       clk,
  input logic                       rst_n,
  input mkc_fail_t                  wt_cu_fail [FAIL_PORTS],
  input mkc_err_event_t             fp_cu_err [FP_ERR_PORTS],
  input logic [NUM_STREAMS-1:0]     cu_oe_hold,
  input mkc_abort_t                 cu_all_abort,
  input mkc_idx_event_t             cu_wt_timeout,
  input mkc_idx_event_t             cu_rt_timeout,
  input logic [NUM_WR_TRACKERS-1:0] wt_cu_wait_vec,
  input logic [NUM_RD_TRACKERS-1:0] rt_cu_wait_vec,
  input mkc_idx_event_t             wt_cu_ready,
  input mkc_idx_event_t             rt_cu_ready,
  input logic [NUM_WR_TRACKERS-1:0] abort_pending_q,
  input logic [15:0]                rg_cu_int_mask,
  input logic [TIMEOUT_W-1:0]       rg_cu_timeout [NUM_STREAMS],
  input mkc_stream_t                oe_all_wr_stream [NUM_WR_TRACKERS],
  input mkc_stream_t                oe_all_rd_stream [NUM_RD_TRACKERS],
  input mkc_tag_event_t             fp_all_wr_req_sent,
  input mkc_tag_event_t             fp_all_rd_req_sent,
  input mkc_stream_state_e          cu_all_stream_state [NUM_STREAMS],
  input mkc_reg_cmd_t               rg_cu_cmd,
  input logic [NUM_STREAMS-1:0]     rt_cu_stream_busy,
  input logic                       log_push,
  input logic                       log_lost,
  input logic                       irq,

  // ERROR LOG
  input mkc_line_addr_t             oe_all_wr_line_addr [NUM_WR_TRACKERS],
  input mkc_line_addr_t             oe_all_rd_line_addr [NUM_RD_TRACKERS],
  input mkc_idx_event_t             rt_cu_row_check,
  input mkc_err_event_t             event_q [NUM_SOURCES],
  input logic [NUM_SOURCES-1:0]     hold_valid,
  input logic [NUM_SOURCES-1:0]     hold_wait,
  input logic [NUM_SOURCES-1:0]     hold_oldest,
  input logic [NUM_SOURCES-1:0]     hold_load,
  input logic [NUM_SOURCES-1:0]     hold_take,
  input logic [NUM_SOURCES-1:0]     hold_lost,
  input logic [NUM_SOURCES-1:0]     event_lost,
  input mkc_err_record_t            log_record
);

  localparam int unsigned WR_PTR_W = $clog2(NUM_WR_TRACKERS);
  localparam int unsigned RD_PTR_W = $clog2(NUM_RD_TRACKERS);
  localparam int unsigned STREAM_IDX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  // The specification counts from the fabric port, and a failing completion reaches this unit
  // one cycle later through the RX input register. Double-bit and timeout failures arrive no
  // later than their port cycle, so the tighter bound holds for them too.
  localparam int unsigned IRQ_BUDGET = 16;
  localparam int unsigned RX_STAGES = 1;

  for (genvar p = 0; p < FAIL_PORTS; p++) begin : g_port
    logic                    fail_valid;
    logic [WR_PTR_W-1:0]     fail_tag;
    logic [STREAM_IDX_W-1:0] fail_stream;
    logic                    fail_unmasked;

    assign fail_valid    = wt_cu_fail[p].valid;
    assign fail_tag      = wt_cu_fail[p].tag[WR_PTR_W-1:0];
    assign fail_stream   = wt_cu_fail[p].stream[STREAM_IDX_W-1:0];
    assign fail_unmasked = ~rg_cu_int_mask[4'(wt_cu_fail[p].kind)];

    // hold from the cycle after the failure
    property p_hold_next;
      @(posedge clk) disable iff (!rst_n) fail_valid |=> cu_oe_hold[$past(
          fail_stream
      )];
    endproperty
    assert property (p_hold_next)
    else $error("failure without a hold in the next cycle");

    // every failure is queued for a broadcast
    property p_queued;
      @(posedge clk) disable iff (!rst_n) fail_valid |=> abort_pending_q[$past(
          fail_tag
      )];
    endproperty
    assert property (p_queued)
    else $error("failure not queued for its abort broadcast");

    // the interrupt follows an unmasked failure within the budget
    property p_irq_budget;
      @(posedge clk) disable iff (!rst_n)
        fail_valid && fail_unmasked |-> ##[1:IRQ_BUDGET-RX_STAGES] irq;
    endproperty
    assert property (p_irq_budget)
    else $error("interrupt later than its budget");
  end

  // a queued failure keeps its stream held until it has been broadcast
  for (genvar t = 0; t < NUM_WR_TRACKERS; t++) begin : g_tag
    property p_pending_until_broadcast;
      @(posedge clk) disable iff (!rst_n)
        abort_pending_q[t] && !(cu_all_abort.valid && cu_all_abort.tag[WR_PTR_W-1:0] == WR_PTR_W'(t))
        |=> abort_pending_q[t];
    endproperty
    assert property (p_pending_until_broadcast)
    else $error("failure dropped before its broadcast");
  end

  property p_broadcast_held;
    @(posedge clk) disable iff (!rst_n)
      cu_all_abort.valid |-> cu_oe_hold[cu_all_abort.stream[STREAM_IDX_W-1:0]];
  endproperty
  assert property (p_broadcast_held)
  else $error("broadcast cycle without a hold on its stream");

  property p_write_timeout_waiting;
    @(posedge clk) disable iff (!rst_n)
      cu_wt_timeout.valid |-> wt_cu_wait_vec[cu_wt_timeout.tag[WR_PTR_W-1:0]];
  endproperty
  assert property (p_write_timeout_waiting)
  else $error("write timeout for a tag that is not waiting");

  // WATCH STARTS ARMED
  // A tracker starts to wait only in the cycle after it announced itself ready, so no tracker
  // waits without a deadline.
  logic [NUM_WR_TRACKERS-1:0] wr_wait_prev_q;
  logic [NUM_RD_TRACKERS-1:0] rd_wait_prev_q;
  logic [NUM_WR_TRACKERS-1:0] wr_ready_prev_q;
  logic [NUM_RD_TRACKERS-1:0] rd_ready_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_wait_prev_q  <= '0;
      rd_wait_prev_q  <= '0;
      wr_ready_prev_q <= '0;
      rd_ready_prev_q <= '0;
    end else begin
      wr_wait_prev_q  <= wt_cu_wait_vec;
      rd_wait_prev_q  <= rt_cu_wait_vec;
      wr_ready_prev_q <= wt_cu_ready.valid ? (NUM_WR_TRACKERS'(1) << wt_cu_ready.tag[WR_PTR_W-1:0]) : '0;
      rd_ready_prev_q <= rt_cu_ready.valid ? (NUM_RD_TRACKERS'(1) << rt_cu_ready.tag[RD_PTR_W-1:0]) : '0;
    end
  end

  property p_write_wait_armed;
    @(posedge clk) disable iff (!rst_n) (wt_cu_wait_vec & ~wr_wait_prev_q & ~wr_ready_prev_q) == '0;
  endproperty
  assert property (p_write_wait_armed)
  else $error("write tracker waits without a ready arm");

  property p_read_wait_armed;
    @(posedge clk) disable iff (!rst_n) (rt_cu_wait_vec & ~rd_wait_prev_q & ~rd_ready_prev_q) == '0;
  endproperty
  assert property (p_read_wait_armed)
  else $error("read tracker waits without a ready arm");

  property p_read_timeout_waiting;
    @(posedge clk) disable iff (!rst_n)
      cu_rt_timeout.valid |-> rt_cu_wait_vec[cu_rt_timeout.tag[RD_PTR_W-1:0]];
  endproperty
  assert property (p_read_timeout_waiting)
  else $error("read timeout for a tag that is not waiting");

  // EARLIEST TIMEOUT
  // No tracker times out within 256 T cycles of its last arming, with T of its stream at
  // the arming. The ready arm takes T one cycle later, once the stream array holds it.
  longint      cycle_count;
  longint      wr_arm_cycle [NUM_WR_TRACKERS];
  longint      rd_arm_cycle [NUM_RD_TRACKERS];
  longint      wr_arm_ticks [NUM_WR_TRACKERS];
  longint      rd_arm_ticks [NUM_RD_TRACKERS];
  logic        wr_ready_q;
  logic        rd_ready_q;
  int unsigned wr_ready_tag_q;
  int unsigned rd_ready_tag_q;
  int unsigned tag;

  function automatic longint stream_ticks(mkc_stream_t stream);
    return longint'(rg_cu_timeout[stream[STREAM_IDX_W-1:0]]);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count = 0;
      wr_ready_q  = 1'b0;
      rd_ready_q  = 1'b0;
    end else begin
      if (cu_wt_timeout.valid) begin
        tag = int'(cu_wt_timeout.tag[WR_PTR_W-1:0]);
        assert (cycle_count - wr_arm_cycle[tag] >= 256 * wr_arm_ticks[tag])
        else
          $error(
              "write tracker %0d timed out %0d cycles after its arming with T = %0d",
              tag,
              cycle_count - wr_arm_cycle[tag],
              wr_arm_ticks[tag]
          );
      end
      if (cu_rt_timeout.valid) begin
        tag = int'(cu_rt_timeout.tag[RD_PTR_W-1:0]);
        assert (cycle_count - rd_arm_cycle[tag] >= 256 * rd_arm_ticks[tag])
        else
          $error(
              "read tracker %0d timed out %0d cycles after its arming with T = %0d",
              tag,
              cycle_count - rd_arm_cycle[tag],
              rd_arm_ticks[tag]
          );
      end

      if (wr_ready_q) begin
        wr_arm_cycle[wr_ready_tag_q] = cycle_count - 1;
        wr_arm_ticks[wr_ready_tag_q] = stream_ticks(oe_all_wr_stream[wr_ready_tag_q]);
      end
      if (rd_ready_q) begin
        rd_arm_cycle[rd_ready_tag_q] = cycle_count - 1;
        rd_arm_ticks[rd_ready_tag_q] = stream_ticks(oe_all_rd_stream[rd_ready_tag_q]);
      end
      if (fp_all_wr_req_sent.valid && !fp_all_wr_req_sent.resend) begin
        tag = int'(fp_all_wr_req_sent.tag[WR_PTR_W-1:0]);
        wr_arm_cycle[tag] = cycle_count;
        wr_arm_ticks[tag] = stream_ticks(oe_all_wr_stream[tag]);
      end
      if (fp_all_rd_req_sent.valid && !fp_all_rd_req_sent.resend) begin
        tag = int'(fp_all_rd_req_sent.tag[RD_PTR_W-1:0]);
        rd_arm_cycle[tag] = cycle_count;
        rd_arm_ticks[tag] = stream_ticks(oe_all_rd_stream[tag]);
      end

      wr_ready_q     = wt_cu_ready.valid;
      rd_ready_q     = rt_cu_ready.valid;
      wr_ready_tag_q = int'(wt_cu_ready.tag[WR_PTR_W-1:0]);
      rd_ready_tag_q = int'(rt_cu_ready.tag[RD_PTR_W-1:0]);
      cycle_count    = cycle_count + 1;
    end
  end

  // RECORD LINES
  // Every record reaches the log with the line its tracker held in the cycle after the event,
  // or for a read buffer error in the cycle after its row check. The expected line is taken
  // here from the engine's arrays, apart from the unit's own lookups.
  localparam int unsigned FE_BASE = FAIL_PORTS;
  localparam int unsigned RT_BASE = FE_BASE + FE_ERR_PORTS + WT_ERR_PORTS;
  localparam int unsigned FP_BASE = RT_BASE + RT_ERR_PORTS;
  localparam int unsigned FE_RANGE_PORT = FE_BASE + 2;
  localparam int unsigned RT_ECC_PORT = RT_BASE + 1;

  mkc_line_addr_t row_line_q [3];
  mkc_line_addr_t expected_line [NUM_SOURCES];
  mkc_line_addr_t held_line_q [NUM_SOURCES];
  mkc_line_addr_t taken_line;

  always_ff @(posedge clk) begin
    if (rt_cu_row_check.valid) begin
      row_line_q[0] <= oe_all_rd_line_addr[rt_cu_row_check.tag[RD_PTR_W-1:0]];
    end
    row_line_q[1] <= row_line_q[0];
    row_line_q[2] <= row_line_q[1];
  end

  always_comb begin
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      logic writes;
      logic reads;
      writes = (p < RT_BASE && p != FE_RANGE_PORT) || p >= FP_BASE;
      reads  = p >= RT_BASE;
      expected_line[p] = '0;
      if (event_q[p].tag_valid && !event_q[p].is_read && writes) begin
        expected_line[p] = oe_all_wr_line_addr[event_q[p].tag[WR_PTR_W-1:0]];
      end else if (event_q[p].tag_valid && event_q[p].is_read && reads) begin
        expected_line[p] = (p == RT_ECC_PORT) ? row_line_q[2]
                                              : oe_all_rd_line_addr[event_q[p].tag[RD_PTR_W-1:0]];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      if (hold_load[p]) begin
        held_line_q[p] <= expected_line[p];
      end
    end
  end

  always_comb begin
    taken_line = '0;
    for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
      if (hold_take[p]) begin
        taken_line = held_line_q[p];
      end
    end
  end

  property p_record_line;
    @(posedge clk) disable iff (!rst_n) log_push |-> log_record.line_addr == taken_line;
  endproperty
  assert property (p_record_line)
  else $error("log record line 0x%0h, its tracker held 0x%0h", log_record.line_addr, taken_line);

  // LINE WINDOWS
  // The unit may read a write line as late as two cycles after the event stage for a failure,
  // a corrected flit or device poison. Every such tracker must keep its line that long,
  // whether or not the lookup was late this time.
  localparam int unsigned WT_BASE = FE_BASE + FE_ERR_PORTS;
  localparam int unsigned WINDOW = 2;

  for (genvar p = 0; p < WT_BASE; p++) begin : g_window
    logic           window_valid_q [WINDOW];
    mkc_idx_t       window_tag_q   [WINDOW];
    mkc_line_addr_t window_line_q  [WINDOW];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int unsigned k = 0; k < WINDOW; k++) begin
          window_valid_q[k] <= 1'b0;
        end
      end else begin
        window_valid_q[0] <= event_q[p].valid && event_q[p].tag_valid && !event_q[p].is_read
                             && p != FE_RANGE_PORT;
        window_tag_q[0]   <= event_q[p].tag;
        window_line_q[0]  <= expected_line[p];
        for (int unsigned k = 1; k < WINDOW; k++) begin
          window_valid_q[k] <= window_valid_q[k-1];
          window_tag_q[k]   <= window_tag_q[k-1];
          window_line_q[k]  <= window_line_q[k-1];
        end
      end
    end

    for (genvar k = 0; k < WINDOW; k++) begin : g_stage
      always @(posedge clk) begin
        if (rst_n && window_valid_q[k]) begin
          assert (oe_all_wr_line_addr[window_tag_q[k][WR_PTR_W-1:0]] == window_line_q[k])
          else
            $error(
                "source %0d: write tracker %0d changed its line %0d cycles after the event stage",
                p,
                window_tag_q[k],
                k + 1
            );
        end
      end
    end
  end

  // RECORD BALANCE
  // Every event of the event stage is pushed into the log, lost, or still held.
  longint events_total;
  longint pushed_total;
  longint lost_total;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_total = 0;
      pushed_total = 0;
      lost_total   = 0;
    end else begin
      assert (events_total == pushed_total + lost_total + longint'($countones(hold_valid)))
      else
        $error(
            "%0d events, but %0d pushed, %0d lost and %0d held",
            events_total,
            pushed_total,
            lost_total,
            $countones(hold_valid)
        );
      for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
        events_total += longint'(event_q[p].valid);
      end
      pushed_total += longint'(log_push);
      lost_total += longint'($countones(hold_lost)) + longint'($countones(event_lost));
    end
  end

  // TYPE ORDER
  // Records of one type enter the log in the order of their events. Each held record is
  // stamped here with its event cycle, the cycle its event stage saw it less the source's
  // latency from the event to this unit's input. A message counts from the fabric port. The
  // write tracker reports an unexpected completion one cycle after the port, the fabric port
  // and the read tracker report two cycles after it. Every other type has one source, whose
  // latency does not matter. A source that reports a type outside its own list below fails,
  // because the stamps would then order it against sources of unknown latency.
  localparam int unsigned RT_DATA_PORT = RT_BASE;
  localparam int unsigned WT_ERR_PORT = WT_BASE;

  function automatic logic [NUM_ERR_TYPES-1:0] type_bit(mkc_err_type_e kind);
    return NUM_ERR_TYPES'(1) << kind;
  endfunction

  function automatic logic [NUM_ERR_TYPES-1:0] source_types(int unsigned p);
    case (p)
      0:             return type_bit(ERR_WR_CMP_DATA) | type_bit(ERR_WR_CMP_NONDATA);
      1:             return type_bit(ERR_WBUF_DED);
      2:             return type_bit(ERR_WR_TIMEOUT);
      FE_BASE:       return type_bit(EVT_WBUF_SEC);
      FE_BASE + 1:   return type_bit(EVT_DEV_POISON);
      FE_RANGE_PORT: return type_bit(ERR_STREAM_RANGE);
      WT_ERR_PORT:   return type_bit(ERR_PROTOCOL);
      RT_DATA_PORT:  return type_bit(ERR_RD_DATA) | type_bit(ERR_RD_POISON) | type_bit(ERR_PROTOCOL);
      RT_ECC_PORT:   return type_bit(ERR_RBUF_DED) | type_bit(EVT_RBUF_SEC);
      RT_BASE + 2:   return type_bit(ERR_RD_TIMEOUT);
      default:       return type_bit(ERR_PROTOCOL);
    endcase
  endfunction

  function automatic longint source_latency(int unsigned p);
    if (p == WT_ERR_PORT) return 1;
    if (p == RT_DATA_PORT || p >= FP_BASE) return 2;
    return 0;
  endfunction

  longint        order_cycle;
  longint        held_stamp [NUM_SOURCES];
  mkc_err_type_e held_kind [NUM_SOURCES];
  longint        pushed_stamp [NUM_ERR_TYPES];
  int unsigned   taken;
  logic          order_wait;  // a ready record waits for an older one of its type

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_cycle = 0;
      for (int unsigned k = 0; k < NUM_ERR_TYPES; k++) begin
        pushed_stamp[k] = -1;
      end
    end else begin
      for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
        if (event_q[p].valid) begin
          assert (source_types(p) [event_q[p].kind])
          else
            $error(
                "source %0d reported type %0d, which it is not known to report", p, event_q[p].kind
            );
        end
      end

      if (log_push) begin
        taken = NUM_SOURCES;
        for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
          if (hold_take[p]) taken = p;
        end
        if (taken < NUM_SOURCES) begin
          assert (held_kind[taken] == log_record.kind)
          else
            $error(
                "source %0d pushed type %0d, its holding register was loaded with %0d",
                taken,
                log_record.kind,
                held_kind[taken]
            );
          assert (held_stamp[taken] >= pushed_stamp[held_kind[taken]])
          else
            $error(
                "type %0d: record of event cycle %0d pushed after one of cycle %0d",
                held_kind[taken],
                held_stamp[taken],
                pushed_stamp[held_kind[taken]]
            );
          for (int unsigned q = 0; q < NUM_SOURCES; q++) begin
            if (q != taken && hold_valid[q] && held_kind[q] == held_kind[taken]) begin
              assert (held_stamp[q] >= held_stamp[taken])
              else
                $error(
                    "type %0d: source %0d of event cycle %0d passed source %0d of cycle %0d",
                    held_kind[taken],
                    taken,
                    held_stamp[taken],
                    q,
                    held_stamp[q]
                );
            end
          end
          pushed_stamp[held_kind[taken]] = held_stamp[taken];
        end
      end

      for (int unsigned p = 0; p < NUM_SOURCES; p++) begin
        if (hold_load[p]) begin
          held_stamp[p] = order_cycle - 1 - source_latency(p);
          held_kind[p]  = event_q[p].kind;
        end
      end
      order_cycle = order_cycle + 1;
    end
  end

  assign order_wait = |(hold_valid & ~hold_wait & ~hold_oldest);

  // COVER POINTS
  mkc_stream_state_e state_last_q [NUM_STREAMS];
  logic [4:0]        moved;   // the five stream transitions, in the order of the covers below
  logic              failure_in_contained;
  logic              reenable_reads_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
        state_last_q[s] <= STREAM_NORMAL;
      end
    end else begin
      for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
        state_last_q[s] <= cu_all_stream_state[s];
      end
    end
  end

  always_comb begin
    moved                = '0;
    failure_in_contained = 1'b0;
    reenable_reads_busy  = 1'b0;
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      mkc_stream_state_e was;
      mkc_stream_state_e now;
      was = state_last_q[s];
      now = cu_all_stream_state[s];
      moved[0] |= (was == STREAM_NORMAL) && (now == STREAM_CONTAINED);
      moved[1] |= (was == STREAM_NORMAL) && (now == STREAM_DRAINING);
      moved[2] |= (was == STREAM_DRAINING) && (now == STREAM_CONTAINED);
      moved[3] |= (was == STREAM_CONTAINED) && (now == STREAM_NORMAL);
      moved[4] |= (was == STREAM_DRAINING) && (now == STREAM_NORMAL);
      reenable_reads_busy |= rg_cu_cmd.reenable[s] && rt_cu_stream_busy[s]
                             && (cu_all_stream_state[s] != STREAM_NORMAL);
    end
    for (int unsigned p = 0; p < FAIL_PORTS; p++) begin
      logic [STREAM_IDX_W-1:0] stream;
      stream = wt_cu_fail[p].stream[STREAM_IDX_W-1:0];
      failure_in_contained |= wt_cu_fail[p].valid && (cu_all_stream_state[stream] == STREAM_CONTAINED);
    end
  end

  cover_stream_normal_to_contained :
  cover property (@(posedge clk) disable iff (!rst_n) moved[0]);
  cover_stream_normal_to_draining :
  cover property (@(posedge clk) disable iff (!rst_n) moved[1]);
  cover_stream_draining_to_contained :
  cover property (@(posedge clk) disable iff (!rst_n) moved[2]);
  cover_stream_contained_to_normal :
  cover property (@(posedge clk) disable iff (!rst_n) moved[3]);
  cover_stream_draining_to_normal :
  cover property (@(posedge clk) disable iff (!rst_n) moved[4]);
  cover_second_failure_contained :
  cover property (@(posedge clk) disable iff (!rst_n) failure_in_contained);
  cover_reenable_reads_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) reenable_reads_busy);
  cover_log_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) log_lost);
  cover_log_pop_meets_record :
  cover property (@(posedge clk) disable iff (!rst_n) log_push && rg_cu_cmd.log_pop);

  // fabric protocol error on a write tag
  logic protocol_write_tag;

  always_comb begin
    protocol_write_tag = 1'b0;
    for (int unsigned p = 0; p < FP_ERR_PORTS; p++) begin
      protocol_write_tag |= fp_cu_err[p].valid & fp_cu_err[p].tag_valid & ~fp_cu_err[p].is_read;
    end
  end

  cover_protocol_error_write_tag :
  cover property (@(posedge clk) disable iff (!rst_n) protocol_write_tag);

  // a record held back behind an older one of its type
  cover_log_order_wait :
  cover property (@(posedge clk) disable iff (!rst_n) order_wait);

  // REACH COUNTS
  // Directed top-level tests read these by hierarchical name to show that they hit their corner.
  int unsigned reach_protocol_error_write_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reach_protocol_error_write_tag <= 0;
    end else if (protocol_write_tag) begin
      reach_protocol_error_write_tag <= reach_protocol_error_write_tag + 1;
    end
  end

endmodule

bind mkc_containment mkc_containment_checker #(
  .NUM_WR_TRACKERS (NUM_WR_TRACKERS),
  .NUM_RD_TRACKERS (NUM_RD_TRACKERS),
  .NUM_STREAMS     (NUM_STREAMS),
  .NUM_SOURCES     (NUM_SOURCES)
) u_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .wt_cu_fail      (wt_cu_fail),
  .fp_cu_err       (fp_cu_err),
  .cu_oe_hold      (cu_oe_hold),
  .cu_all_abort    (cu_all_abort),
  .cu_wt_timeout   (cu_wt_timeout),
  .cu_rt_timeout   (cu_rt_timeout),
  .wt_cu_wait_vec  (wt_cu_wait_vec),
  .rt_cu_wait_vec  (rt_cu_wait_vec),
  .wt_cu_ready     (wt_cu_ready),
  .rt_cu_ready     (rt_cu_ready),
  .abort_pending_q (abort_pending_q),
  .rg_cu_int_mask  (rg_cu_int_mask),
  .rg_cu_timeout   (rg_cu_timeout),
  .oe_all_wr_stream (oe_all_wr_stream),
  .oe_all_rd_stream (oe_all_rd_stream),
  .fp_all_wr_req_sent (fp_all_wr_req_sent),
  .fp_all_rd_req_sent (fp_all_rd_req_sent),
  .cu_all_stream_state (cu_all_stream_state),
  .rg_cu_cmd       (rg_cu_cmd),
  .rt_cu_stream_busy (rt_cu_stream_busy),
  .log_push        (log_push),
  .log_lost        (|(hold_lost | event_lost)),
  .irq             (irq),
  .oe_all_wr_line_addr (oe_all_wr_line_addr),
  .oe_all_rd_line_addr (oe_all_rd_line_addr),
  .rt_cu_row_check (rt_cu_row_check),
  .event_q         (event_q),
  .hold_valid      (hold_valid),
  .hold_wait       (hold_wait_q),
  .hold_oldest     (hold_oldest),
  .hold_load       (hold_load),
  .hold_take       (hold_take),
  .hold_lost       (hold_lost),
  .event_lost      (event_lost),
  .log_record      (log_record)
);
