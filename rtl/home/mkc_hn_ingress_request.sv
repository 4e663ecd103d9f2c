// Request lanes of the ingress: tag checks, tracker pools, retries, credit grants and the pick.
module mkc_hn_ingress_request
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
  import mkc_hn_ingress_pkg::*;
#(
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  localparam int unsigned NUM_PORTS        = NUM_CPU_PORTS + 1,
  localparam int unsigned LANES            = NUM_CPU_PORTS + 2,
  localparam int unsigned NUM_TRACKERS     = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS,
  localparam int unsigned FLAT_W           = $clog2(NUM_TRACKERS)
) (
  input  logic                   clk,
  input  logic                   rst_n,

  // RECEIVED REQUESTS
  input  logic [LANES-1:0]       rx_valid,
  input  mkc_hn_in_request_t     rx [LANES],
  output logic [LANES-1:0]       consume,          // a credited request left its queue
  input  logic                   link_up,          // I/O lanes run

  // TRACKER STATUS
  input  logic [NUM_TRACKERS-1:0] tk_all_free,
  input  logic [NUM_TRACKERS-1:0] tk_in_answered_q,
  input  logic [NUM_TRACKERS-1:0] tk_in_ack_expected_q,
  input  logic [NUM_TRACKERS-1:0] tk_in_data_expected_q,
  output mkc_hn_in_status_t      status [NUM_TRACKERS],
  output logic                   io_busy,          // an I/O transaction is still allocated

  // TAG LOOKUPS OF THE RESPONSE AND DATA CHANNELS
  input  mkc_tag_t               response_tag [NUM_PORTS],
  output logic [FLAT_W-1:0]      response_index [NUM_PORTS],
  input  mkc_tag_t               data_tag [NUM_PORTS],
  output logic [FLAT_W-1:0]      data_index [NUM_PORTS],

  // PIPELINE
  output mkc_hn_request_t        in_pl_request_q,
  input  logic                   pl_in_ready_q,

  // EGRESS
  output mkc_hn_retry_t          in_eg_retry_q [NUM_PORTS],
  input  logic [NUM_PORTS-1:0]   eg_in_retry_taken,
  output logic [NUM_PORTS-1:0]   in_eg_credit_grant_q,
  input  logic [NUM_PORTS-1:0]   eg_in_credit_grant_taken,

  // ERRORS
  output logic [LANES-1:0]       error_request,
  output mkc_hn_err_event_t      error_record [LANES]
);

  localparam int unsigned IO = NUM_CPU_PORTS;
  localparam int unsigned IO_WRITE_LANE = NUM_CPU_PORTS + 1;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned PORT_SEL_W = $clog2(NUM_PORTS);
  localparam int unsigned HOME_W = $clog2(HOME_TRACKERS);
  localparam int unsigned WRITE_W = $clog2(IO_WRITE_TRACKERS);
  localparam int unsigned HOME_COUNT_W = $clog2(HOME_TRACKERS + 1);
  localparam int unsigned WRITE_COUNT_W = $clog2(IO_WRITE_TRACKERS + 1);
  localparam int unsigned ORDER_W = TAG_W;
  localparam int unsigned ORDER_DEPTH = 1 << ORDER_W;  // one place per I/O tag
  localparam int unsigned GRANT_W = $clog2(RESEND_SLOTS + 1) + 1;

  function automatic int unsigned port_of(int unsigned lane);
    return (lane < NUM_CPU_PORTS) ? lane : IO;
  endfunction

  function automatic mkc_hn_port_t number_of(int unsigned port);
    return (port == IO) ? IO_PORT : mkc_hn_port_t'(port);
  endfunction

  // LANE QUEUES
  // The verdict of a request carries the tracker its tag named then, which is still the one
  // whose acknowledge the request may wait for at the head.
  typedef struct packed {
    logic              skip;          // dropped at its verdict
    logic [FLAT_W-1:0] index;
  } verdict_t;

  typedef struct packed {
    logic               valid;
    mkc_hn_in_request_t request;
  } arrival_t;

  logic [LANES-1:0]   unused_head_valid;
  mkc_hn_in_request_t head_q [LANES];
  logic [LANES-1:0]   unused_head_load;
  mkc_hn_in_request_t unused_next_data [LANES];
  logic [LANES-1:0]   unused_overflow;
  logic [LANES-1:0]   take;
  logic [LANES-1:0]   flush;
  logic [LANES-1:0]   head_marked;
  verdict_t           head_verdict [LANES];
  verdict_t           verdict [LANES];
  arrival_t           arrival_q [LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_queue
    assign flush[l] = (l >= NUM_CPU_PORTS) ? ~link_up : 1'b0;

    mkc_hn_ingress_queue #(
      .WIDTH  ($bits(mkc_hn_in_request_t)),
      .DEPTH  (RX_REQ_CREDITS + RESEND_SLOTS),
      .MARK_W ($bits(verdict_t))
    ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush[l]),
      .in_valid     (rx_valid[l]),
      .in_data      (rx[l]),
      .take         (take[l]),
      .head_valid_q (unused_head_valid[l]),
      .head_q       (head_q[l]),
      .head_load    (unused_head_load[l]),
      .next_data    (unused_next_data[l]),
      .overflow     (unused_overflow[l]),
      .mark_valid   (arrival_q[l].valid),
      .mark         (verdict[l]),
      .head_marked  (head_marked[l]),
      .head_mark    (head_verdict[l])
    );

    assign consume[l] = take[l] & ~head_q[l].reserved;

    // Every request is judged in the cycle after it is at the port.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        arrival_q[l] <= '0;
      end else begin
        arrival_q[l].valid   <= rx_valid[l] & ~flush[l];
        arrival_q[l].request <= rx[l];
      end
    end
  end

  // TAG TABLES
  localparam int unsigned READS = 4;  // two lanes, response, data

  mkc_tag_t             table_read_tag [NUM_PORTS][READS];
  logic [FLAT_W-1:0]    table_read_index [NUM_PORTS][READS];
  logic [READS-1:0]     table_read_refused [NUM_PORTS];
  logic [NUM_PORTS-1:0] table_write;
  mkc_tag_t             table_write_tag [NUM_PORTS];
  logic [FLAT_W-1:0]    table_write_index [NUM_PORTS];
  logic [NUM_PORTS-1:0] table_refuse;
  logic [NUM_PORTS-1:0] table_resend;
  logic [NUM_PORTS-1:0] table_clear;
  mkc_tag_t             lane_tag [LANES];
  logic [LANES-1:0]     lane_tag_refused;
  logic [FLAT_W-1:0]    lane_tag_index [LANES];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_table
    assign table_read_tag[p][0] = arrival_q[p].request.tag;
    assign table_read_tag[p][1] = (p == IO) ? arrival_q[IO_WRITE_LANE].request.tag :
                                              arrival_q[p].request.tag;
    assign table_read_tag[p][2] = response_tag[p];
    assign table_read_tag[p][3] = data_tag[p];
    assign response_index[p]    = table_read_index[p][2];
    assign data_index[p]        = table_read_index[p][3];
    assign table_clear[p]       = (p == IO) ? ~link_up : 1'b0;

    mkc_hn_tag_table #(
      .READS   (READS),
      .INDEX_W (FLAT_W)
    ) u_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .read_tag      (table_read_tag[p]),
      .read_index    (table_read_index[p]),
      .read_refused  (table_read_refused[p]),
      .write_valid   (table_write[p]),
      .write_tag     (table_write_tag[p]),
      .write_index   (table_write_index[p]),
      .refuse_valid  (table_refuse[p]),
      .refuse_tag    (table_write_tag[p]),
      .resend_valid  (table_resend[p]),
      .resend_tag    (table_write_tag[p]),
      .clear_refused (table_clear[p])
    );
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane_tag
    localparam int unsigned R = (l == IO_WRITE_LANE) ? 1 : 0;

    assign lane_tag[l]         = arrival_q[l].request.tag;
    assign lane_tag_index[l]   = table_read_index[port_of(l)][R];
    assign lane_tag_refused[l] = table_read_refused[port_of(l)][R];
  end

  // POOLS
  logic                    home_accept_ok_q;
  logic [HOME_W-1:0]       home_candidate_q;
  logic                    home_accept;
  logic                    home_refuse_ok_q;
  logic                    unused_write_refuse_ok_q;
  logic                    home_refuse;
  logic [PORT_SEL_W-1:0]   home_refuse_port;
  logic                    home_resend;
  logic [PORT_SEL_W-1:0]   home_resend_port;
  logic [HOME_W-1:0]       home_reserved_head_q [NUM_PORTS];
  logic [HOME_COUNT_W-1:0] home_granted_q [NUM_PORTS];
  logic [NUM_PORTS-1:0]    home_ungranted_q;
  logic [NUM_PORTS-1:0]    home_grant_taken;
  logic                    write_accept_ok_q;
  logic [WRITE_W-1:0]      write_candidate_q;
  logic                    write_accept;
  logic                    write_refuse;
  logic                    write_resend;
  logic [WRITE_W-1:0]      write_reserved_head_q [1];
  logic [WRITE_COUNT_W-1:0] write_granted_q [1];
  logic [0:0]              write_ungranted_q;
  logic [0:0]              write_grant_taken;

  mkc_hn_refusal_list #(
    .PORTS    (NUM_PORTS),
    .TRACKERS (HOME_TRACKERS),
    .RESERVES    (1'b1)
  ) u_home_pool (
    .clk             (clk),
    .rst_n           (rst_n),
    .freed           (tk_all_free[HOME_TRACKERS-1:0]),
    .accept_ok_q     (home_accept_ok_q),
    .candidate_q     (home_candidate_q),
    .accept          (home_accept),
    .refuse_ok_q     (home_refuse_ok_q),
    .refuse          (home_refuse),
    .refuse_port     (home_refuse_port),
    .resend          (home_resend),
    .resend_port     (home_resend_port),
    .reserved_head_q (home_reserved_head_q),
    .granted_q       (home_granted_q),
    .ungranted_q     (home_ungranted_q),
    .grant_taken     (home_grant_taken),
    .drop            (~link_up),
    .drop_port       (PORT_SEL_W'(IO))
  );

  mkc_hn_refusal_list #(
    .PORTS    (1),
    .TRACKERS (IO_WRITE_TRACKERS),
    .RESERVES    (1'b0)
  ) u_write_pool (
    .clk             (clk),
    .rst_n           (rst_n),
    .freed           (tk_all_free[HOME_TRACKERS+:IO_WRITE_TRACKERS]),
    .accept_ok_q     (write_accept_ok_q),
    .candidate_q     (write_candidate_q),
    .accept          (write_accept),
    .refuse_ok_q     (unused_write_refuse_ok_q),
    .refuse          (write_refuse),
    .refuse_port     (1'b0),
    .resend          (write_resend),
    .resend_port     (1'b0),
    .reserved_head_q (write_reserved_head_q),
    .granted_q       (write_granted_q),
    .ungranted_q     (write_ungranted_q),
    .grant_taken     (write_grant_taken),
    .drop            (~link_up),
    .drop_port       (1'b0)
  );

  // VERDICTS
  // A new request is dropped when its tag belongs to an unanswered or refused transaction of
  // the port, or to a new request queued ahead of it, and a resend when every grant
  // outstanding is already matched by a resend queued ahead of it.
  localparam int unsigned RESEND_COUNT_W = $clog2(RX_REQ_CREDITS + RESEND_SLOTS + 1);
  localparam int unsigned TAGS = 1 << TAG_W;

  logic [TAGS-1:0]           tag_queued_q [NUM_PORTS];
  logic [RESEND_COUNT_W-1:0] resends_queued_q [LANES];
  logic [LANES-1:0]          check_bad;
  logic [LANES-1:0]          check_new;      // a new request that is not dropped
  logic [LANES-1:0]          check_resend;   // a resend that is not dropped

  for (genvar l = 0; l < LANES; l++) begin : g_verdict
    localparam int unsigned P = port_of(l);
    localparam bit WRITE_LANE = (l == IO_WRITE_LANE);

    mkc_hn_in_request_t request;
    mkc_hn_in_status_t  hit;
    logic               live;
    logic               unanswered;
    logic               in_use;
    logic               crossed;
    logic               resend_room;
    logic               unused_flags;
    logic               unused_fields;

    assign request     = arrival_q[l].request;
    assign unused_fields = ^{request.op, request.line_addr};
    assign hit         = status[lane_tag_index[l]];
    assign unused_flags = hit.data_expected ^ hit.ack_expected;
    assign live        = hit.allocated & (hit.port == number_of(P)) & (hit.tag == lane_tag[l]);
    assign unanswered  = live & ~(hit.settled & hit.answered);
    assign resend_room = WRITE_LANE ?
                         (int'(resends_queued_q[l]) < int'(write_granted_q[0])) :
                         (int'(resends_queued_q[l]) < int'(home_granted_q[P]));

    // The bridge lanes meet in one tag table. A read and a write on one tag in the same cycle
    // keep the write.
    if (l == NUM_CPU_PORTS) begin : g_read_lane
      assign crossed = check_new[IO_WRITE_LANE] &
                       (arrival_q[IO_WRITE_LANE].request.tag == request.tag);
    end else begin : g_other_lane
      assign crossed = 1'b0;
    end

    assign in_use = lane_tag_refused[l] | unanswered | tag_queued_q[P][request.tag] | crossed;

    assign check_bad[l]    = arrival_q[l].valid &
                             (request.bad | (request.reserved & ~resend_room) |
                              (~request.reserved & in_use));
    assign check_new[l]    = arrival_q[l].valid & ~request.bad & ~request.reserved & ~in_use;
    assign check_resend[l] = arrival_q[l].valid & ~request.bad & request.reserved & resend_room;

    assign verdict[l].skip  = check_bad[l];
    assign verdict[l].index = lane_tag_index[l];
  end

  // LANE CHECKS
  // A request whose tag's acknowledge is outstanding waits at the head of its lane.
  logic [LANES-1:0] is_resend;
  logic [LANES-1:0] is_accept;
  logic [LANES-1:0] is_refuse;
  logic [LANES-1:0] is_skip;
  logic [LANES-1:0] slot_want;
  logic [LANES-1:0] retry_want;
  logic             slot_free;
  logic [NUM_PORTS-1:0] retry_free;
  logic             order_full;

  assign slot_free = ~in_pl_request_q.valid | pl_in_ready_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_retry_free
    assign retry_free[p] = ~in_eg_retry_q[p].valid | eg_in_retry_taken[p];
  end

  for (genvar l = 0; l < LANES; l++) begin : g_check
    localparam int unsigned P = port_of(l);
    localparam bit WRITE_LANE = (l == IO_WRITE_LANE);

    mkc_hn_in_status_t hit;
    logic              head_ok;
    logic              live;
    logic              ack_wait;
    logic              accept_ok;
    logic              unused_flags;

    assign hit          = status[head_verdict[l].index];
    assign unused_flags = hit.data_expected ^ hit.answered;
    assign head_ok      = head_marked[l] & ~head_verdict[l].skip & ~flush[l];
    assign live         = hit.allocated & (hit.port == number_of(P)) & (hit.tag == head_q[l].tag);
    assign ack_wait     = live & hit.settled & hit.ack_expected;
    assign accept_ok    = WRITE_LANE ? write_accept_ok_q : home_accept_ok_q;

    assign is_skip[l]   = head_marked[l] & head_verdict[l].skip & ~flush[l];
    assign is_resend[l] = head_ok & head_q[l].reserved;
    assign is_accept[l] = head_ok & ~head_q[l].reserved & ~ack_wait & accept_ok;
    assign is_refuse[l] = head_ok & ~head_q[l].reserved & ~ack_wait & ~accept_ok;

    assign slot_want[l]  = (is_resend[l] | is_accept[l]) & slot_free;
    assign retry_want[l] = is_refuse[l] & retry_free[P] & ((P != IO) | ~order_full) &
                           (WRITE_LANE | home_refuse_ok_q);
  end

  // PICK
  // One lane per cycle goes into the pipeline slot or is refused.
  logic              pick_valid;
  logic [LANES-1:0]  pick_grant;
  logic [LANE_W-1:0] pick_lane;
  logic              pick_slot;
  logic              pick_refuse;
  logic              pick_write;
  int unsigned       pick_port;

  mkc_rr_arbiter #(
    .N(LANES)
  ) u_pick (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_i   (slot_want | retry_want),
    .take_i  (pick_valid),
    .valid_o (pick_valid),
    .grant_o (pick_grant),
    .index_o (pick_lane)
  );

  assign pick_slot   = pick_valid & |(pick_grant & slot_want);
  assign pick_refuse = pick_valid & |(pick_grant & retry_want);
  assign pick_write  = (int'(pick_lane) == IO_WRITE_LANE);
  assign pick_port   = port_of(int'(pick_lane));

  for (genvar l = 0; l < LANES; l++) begin : g_take
    assign take[l] = (pick_valid & pick_grant[l]) | is_skip[l];
  end

  // QUEUED TAGS AND RESENDS
  // A fresh head can be judged and picked in one cycle, so the pick wins.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_tag_queued
    for (genvar t = 0; t < TAGS; t++) begin : g_tag
      logic judged;
      logic picked;

      always_comb begin
        judged = 1'b0;
        for (int unsigned l = 0; l < LANES; l++) begin
          if (port_of(l) == p) begin
            judged |= check_new[l] & (arrival_q[l].request.tag == TAG_W'(t));
          end
        end
      end

      assign picked = pick_valid & (pick_port == p) & ~head_q[pick_lane].reserved &
                      (head_q[pick_lane].tag == TAG_W'(t));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tag_queued_q[p][t] <= 1'b0;
        end else if ((p == IO) && !link_up) begin
          tag_queued_q[p][t] <= 1'b0;
        end else if (picked) begin
          tag_queued_q[p][t] <= 1'b0;
        end else if (judged) begin
          tag_queued_q[p][t] <= 1'b1;
        end
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_resends_queued
    logic resend_taken;

    assign resend_taken = pick_valid & pick_grant[l] & head_q[l].reserved;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        resends_queued_q[l] <= '0;
      end else if (flush[l]) begin
        resends_queued_q[l] <= '0;
      end else if (check_resend[l] != resend_taken) begin
        resends_queued_q[l] <= check_resend[l] ? resends_queued_q[l] + 1'b1 :
                                                 resends_queued_q[l] - 1'b1;
      end
    end
  end

  assign home_accept      = pick_slot & ~pick_write & is_accept[pick_lane];
  assign home_resend      = pick_slot & ~pick_write & is_resend[pick_lane];
  assign home_resend_port = PORT_SEL_W'(pick_port);
  assign home_refuse      = pick_refuse & ~pick_write;
  assign home_refuse_port = PORT_SEL_W'(pick_port);
  assign write_accept     = pick_slot & pick_write & is_accept[pick_lane];
  assign write_resend     = pick_slot & pick_write & is_resend[pick_lane];
  assign write_refuse     = pick_refuse & pick_write;

  // TRACKER TAKEN
  mkc_hn_tracker_t pick_id;
  int unsigned     pick_flat;

  always_comb begin
    if (pick_write) begin
      pick_id.kind  = HN_KIND_IO_WRITE;
      pick_id.index = write_resend ? mkc_hn_index_t'(write_reserved_head_q[0]) :
                                     mkc_hn_index_t'(write_candidate_q);
      pick_flat     = HOME_TRACKERS + int'(pick_id.index);
    end else begin
      pick_id.kind  = HN_KIND_HOME;
      pick_id.index = home_resend ? mkc_hn_index_t'(home_reserved_head_q[pick_port]) :
                                    mkc_hn_index_t'(home_candidate_q);
      pick_flat     = int'(pick_id.index);
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_table_write
    assign table_write[p]       = pick_slot & (pick_port == p);
    assign table_write_tag[p]   = head_q[pick_lane].tag;
    assign table_write_index[p] = FLAT_W'(pick_flat);
    assign table_refuse[p]      = pick_refuse & (pick_port == p);
    assign table_resend[p]      = pick_slot & is_resend[pick_lane] & (pick_port == p);
  end

  // PIPELINE SLOT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pl_request_q <= '0;
    end else if (pick_slot) begin
      in_pl_request_q.valid     <= 1'b1;
      in_pl_request_q.id        <= pick_id;
      in_pl_request_q.op        <= head_q[pick_lane].op;
      in_pl_request_q.port      <= number_of(pick_port);
      in_pl_request_q.tag       <= head_q[pick_lane].tag;
      in_pl_request_q.line_addr <= head_q[pick_lane].line_addr;
    end else if (pl_in_ready_q) begin
      in_pl_request_q.valid <= 1'b0;
    end
  end

  // TRACKER STATUS
  // The flags of a tracker count only once it has been seen unanswered since the ingress
  // gave it out, because they still show its last transaction until the pipeline reaches it.
  logic [NUM_TRACKERS-1:0] allocated_q;
  logic [NUM_TRACKERS-1:0] settled_q;
  mkc_hn_port_t            owner_port_q [NUM_TRACKERS];
  mkc_tag_t                owner_tag_q [NUM_TRACKERS];
  logic [NUM_TRACKERS-1:0] io_owned;

  for (genvar t = 0; t < NUM_TRACKERS; t++) begin : g_status
    if (t < HOME_TRACKERS + IO_WRITE_TRACKERS) begin : g_pooled
      logic set;

      assign set = pick_slot & (pick_flat == t);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          allocated_q[t]  <= 1'b0;
          settled_q[t]    <= 1'b0;
          owner_port_q[t] <= '0;
          owner_tag_q[t]  <= '0;
        end else begin
          if (set) begin
            allocated_q[t]  <= 1'b1;
            settled_q[t]    <= 1'b0;
            owner_port_q[t] <= number_of(pick_port);
            owner_tag_q[t]  <= head_q[pick_lane].tag;
          end else begin
            if (tk_all_free[t]) begin
              allocated_q[t] <= 1'b0;
            end
            if (allocated_q[t] && !tk_in_answered_q[t]) begin
              settled_q[t] <= 1'b1;
            end
          end
        end
      end
    end else begin : g_evict
      assign allocated_q[t]  = 1'b0;
      assign settled_q[t]    = 1'b0;
      assign owner_port_q[t] = NO_PORT;
      assign owner_tag_q[t]  = '0;
    end

    assign status[t].allocated     = allocated_q[t];
    assign status[t].settled       = settled_q[t];
    assign status[t].port          = owner_port_q[t];
    assign status[t].tag           = owner_tag_q[t];
    assign status[t].answered      = tk_in_answered_q[t];
    assign status[t].ack_expected  = tk_in_ack_expected_q[t];
    assign status[t].data_expected = tk_in_data_expected_q[t];
    assign io_owned[t]             = allocated_q[t] & (owner_port_q[t] == IO_PORT);
  end

  logic unused_evict_free;

  assign unused_evict_free = ^tk_all_free[NUM_TRACKERS-1:HOME_TRACKERS+IO_WRITE_TRACKERS];

  assign io_busy = (|io_owned) | (in_pl_request_q.valid & (in_pl_request_q.port == IO_PORT));

  // RETRIES
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_retry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_eg_retry_q[p] <= '0;
      end else if ((p == IO) && !link_up) begin
        in_eg_retry_q[p] <= '0;
      end else if (pick_refuse && pick_port == p) begin
        in_eg_retry_q[p].valid <= 1'b1;
        in_eg_retry_q[p].tag   <= head_q[pick_lane].tag;
      end else if (eg_in_retry_taken[p]) begin
        in_eg_retry_q[p].valid <= 1'b0;
      end
    end
  end

  // I/O REFUSAL ORDER
  // Grants to the I/O port follow its refusal order across both pools, so the pool of each
  // refusal is kept in order.
  logic [ORDER_DEPTH-1:0] order_write_q;    // refusal of the write pool
  logic [ORDER_W-1:0]     order_read_ptr_q;
  logic [ORDER_W-1:0]     order_write_ptr_q;
  logic [ORDER_W:0]       order_level_q;
  logic                   order_push;
  logic                   order_pop;
  logic                   order_head_write;

  assign order_full       = (order_level_q == (ORDER_W + 1)'(ORDER_DEPTH));
  assign order_push       = pick_refuse & (pick_port == IO);
  assign order_pop        = in_eg_credit_grant_q[IO] & eg_in_credit_grant_taken[IO];
  assign order_head_write = order_write_q[order_read_ptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_read_ptr_q  <= '0;
      order_write_ptr_q <= '0;
      order_level_q     <= '0;
    end else if (!link_up) begin
      order_read_ptr_q  <= '0;
      order_write_ptr_q <= '0;
      order_level_q     <= '0;
    end else begin
      if (order_push) begin
        order_write_ptr_q <= order_write_ptr_q + 1'b1;
      end
      if (order_pop) begin
        order_read_ptr_q <= order_read_ptr_q + 1'b1;
      end
      if (order_push != order_pop) begin
        order_level_q <= order_push ? order_level_q + 1'b1 : order_level_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (order_push) begin
      order_write_q[order_write_ptr_q] <= pick_write;
    end
  end

  // CREDIT GRANTS
  // A port gets no grant while RESEND_SLOTS grants are unmatched, which bounds the resends
  // that its lane queues must hold beside the credited requests.
  logic [NUM_PORTS-1:0] grant_want;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_grant
    logic [GRANT_W-1:0] out;

    if (p == IO) begin : g_io
      assign out = GRANT_W'(home_granted_q[p]) + GRANT_W'(write_granted_q[0]);
      assign grant_want[p] = link_up & (order_level_q != '0) &
                             (order_head_write ? write_ungranted_q[0] : home_ungranted_q[p]) &
                             (out < GRANT_W'(RESEND_SLOTS));
      assign home_grant_taken[p] = order_pop & ~order_head_write;
    end else begin : g_cpu
      assign out = GRANT_W'(home_granted_q[p]);
      assign grant_want[p] = home_ungranted_q[p] & (out < GRANT_W'(RESEND_SLOTS));
      assign home_grant_taken[p] = in_eg_credit_grant_q[p] & eg_in_credit_grant_taken[p];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_eg_credit_grant_q[p] <= 1'b0;
      end else if ((p == IO) && !link_up) begin
        in_eg_credit_grant_q[p] <= 1'b0;
      end else if (in_eg_credit_grant_q[p]) begin
        in_eg_credit_grant_q[p] <= ~eg_in_credit_grant_taken[p];
      end else begin
        in_eg_credit_grant_q[p] <= grant_want[p];
      end
    end
  end

  assign write_grant_taken[0] = order_pop & order_head_write;

  // ERRORS
  for (genvar l = 0; l < LANES; l++) begin : g_error
    assign error_request[l] = check_bad[l];

    always_comb begin
      error_record[l]            = '0;
      error_record[l].valid      = 1'b1;
      error_record[l].kind       = ERR_PROTOCOL;
      error_record[l].port       = number_of(port_of(l));
      error_record[l].tag_valid  = 1'b1;
      error_record[l].tag        = arrival_q[l].request.tag;
      error_record[l].line_valid = 1'b1;
      error_record[l].line_addr  = arrival_q[l].request.line_addr;
    end
  end

endmodule
