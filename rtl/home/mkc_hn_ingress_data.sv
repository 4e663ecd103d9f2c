// Data channels of the ingress: flit checks, one data buffer write per cycle, poison events.
module mkc_hn_ingress_data
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
  import mkc_hn_ingress_pkg::*;
#(
  parameter int unsigned DATA_WIDTH        = 512,
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  localparam int unsigned NUM_PORTS        = NUM_CPU_PORTS + 1,
  localparam int unsigned NUM_TRACKERS     = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS,
  localparam int unsigned FLAT_W           = $clog2(NUM_TRACKERS),
  localparam int unsigned STRB_W           = DATA_WIDTH / 8,
  localparam int unsigned POISON_W         = DATA_WIDTH / 64
) (
  input  logic                  clk,
  input  logic                  rst_n,

  // RECEIVED FLITS
  input  logic [NUM_PORTS-1:0]  rx_valid,
  input  mkc_hn_in_data_t       rx [NUM_PORTS],
  input  logic [DATA_WIDTH-1:0] rx_data [NUM_PORTS],
  input  logic [STRB_W-1:0]     rx_mask [NUM_PORTS],
  input  logic [POISON_W-1:0]   rx_poison [NUM_PORTS],
  output logic [NUM_PORTS-1:0]  consume,
  input  logic [NUM_PORTS-1:0]  flush,
  input  logic [NUM_PORTS-1:0]  response_empty,  // no snoop response still on its way

  // TAG LOOKUP AND STATUS
  output mkc_tag_t              lookup_tag [NUM_PORTS],
  input  logic [FLAT_W-1:0]     lookup_index [NUM_PORTS],
  input  mkc_hn_in_status_t     status [NUM_TRACKERS],
  input  mkc_hn_snoop_expect_t  sn_in_expect_q [NUM_TRACKERS],
  input  mkc_hn_presence_t      sn_in_drop_q [NUM_TRACKERS],

  // DROPPED SNOOP DATA
  output logic [NUM_CPU_PORTS-1:0] in_sn_dropped,          // last flit of the line dropped
  output mkc_hn_tracker_t       in_sn_dropped_id [NUM_CPU_PORTS],

  // DATA BUFFER
  output mkc_hn_dbuf_write_t    in_dt_write,
  output logic [DATA_WIDTH-1:0] in_dt_write_data,
  output logic [STRB_W-1:0]     in_dt_write_mask,
  output logic [POISON_W-1:0]   in_dt_write_poison,
  input  logic                  dt_in_write_ready,

  // ERRORS
  output mkc_hn_err_event_t     poison_event_q,
  output logic [NUM_PORTS-1:0]  error_request,
  output mkc_hn_err_event_t     error_record [NUM_PORTS],
  input  logic [NUM_PORTS-1:0]  error_grant
);

  localparam int unsigned IO = NUM_CPU_PORTS;
  localparam int unsigned PORT_SEL_W = $clog2(NUM_PORTS);
  localparam int unsigned HEADER_W = $bits(mkc_hn_in_data_t);
  localparam int unsigned WIDTH = HEADER_W + DATA_WIDTH + STRB_W + POISON_W;
  localparam bit TWO_BEATS = (DATA_WIDTH < LINE_BITS);
  localparam int unsigned SETTLE_W = $clog2(SNOOP_SETTLE + 1);

  function automatic mkc_hn_port_t number_of(int unsigned port);
    return (port == IO) ? IO_PORT : mkc_hn_port_t'(port);
  endfunction

  // QUEUES
  logic [NUM_PORTS-1:0] head_valid_q;
  logic [WIDTH-1:0]     head_raw_q [NUM_PORTS];
  logic [NUM_PORTS-1:0] head_load;
  logic [WIDTH-1:0]     next_raw [NUM_PORTS];
  logic [NUM_PORTS-1:0] unused_overflow;
  logic [NUM_PORTS-1:0] take;
  mkc_hn_in_data_t      head [NUM_PORTS];
  logic [DATA_WIDTH-1:0] head_data [NUM_PORTS];
  logic [STRB_W-1:0]    head_mask [NUM_PORTS];
  logic [POISON_W-1:0]  head_poison [NUM_PORTS];
  logic [FLAT_W-1:0]    index_q [NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_queue
    mkc_hn_in_data_t next_header;
    logic            unused_next_fields;

    mkc_hn_ingress_queue #(
      .WIDTH (WIDTH),
      .DEPTH (RX_DAT_CREDITS)
    ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush[p]),
      .in_valid     (rx_valid[p]),
      .in_data      ({rx[p], rx_data[p], rx_mask[p], rx_poison[p]}),
      .take         (take[p]),
      .head_valid_q (head_valid_q[p]),
      .head_q       (head_raw_q[p]),
      .head_load    (head_load[p]),
      .next_data    (next_raw[p]),
      .overflow     (unused_overflow[p])
    );

    assign {head[p], head_data[p], head_mask[p], head_poison[p]} = head_raw_q[p];
    assign next_header   = mkc_hn_in_data_t'(next_raw[p][WIDTH-1-:HEADER_W]);
    assign lookup_tag[p] = next_header.id[TAG_W-1:0];
    assign unused_next_fields = ^{next_header.snoop, next_header.id[TAG_W], next_header.beat,
                                  next_header.last};
    assign consume[p]    = take[p];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        index_q[p] <= '0;
      end else if (head_load[p]) begin
        index_q[p] <= lookup_index[p];
      end
    end
  end

  // FLIT CHECKS
  // A line's flits come in order and unmixed, so each port tracks the one line it is on.
  logic [NUM_PORTS-1:0] second_q;        // beat 0 taken, beat 1 of the same line is next
  mkc_hn_in_data_t      second_header_q [NUM_PORTS];
  logic [NUM_PORTS-1:0] line_poison_q;
  logic [NUM_PORTS-1:0] done_valid_q;    // last flit written last cycle, flags still stale
  logic [FLAT_W-1:0]    done_flat_q [NUM_PORTS];
  logic [SETTLE_W-1:0]  settle_q [NUM_PORTS];
  logic [NUM_PORTS-1:0] ready;
  logic [NUM_PORTS-1:0] drop;            // snoop data of a response that counts as without data
  logic [NUM_PORTS-1:0] bad;
  logic [FLAT_W-1:0]    target_flat [NUM_PORTS];
  mkc_hn_tracker_t      target_id [NUM_PORTS];
  logic [NUM_PORTS-1:0] target_known;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check
    mkc_hn_in_status_t hit;
    mkc_hn_tracker_t   named;
    logic              sequence_ok;
    logic              stale;
    logic              owned;
    logic              wanted;
    logic              settled;
    logic              unused_flags;

    assign named = mkc_hn_tracker_t'(head[p].id);

    always_comb begin
      if (head[p].snoop) begin
        target_known[p] = mkc_hn_in_known(head[p].id, HOME_TRACKERS, IO_WRITE_TRACKERS,
                                          EVICT_TRACKERS);
        target_flat[p]  = target_known[p] ?
                          FLAT_W'(mkc_hn_flat(named, HOME_TRACKERS, IO_WRITE_TRACKERS)) : '0;
        target_id[p]    = named;
      end else begin
        target_known[p] = ~head[p].id[TAG_W];
        target_flat[p]  = index_q[p];
        target_id[p]    = mkc_hn_in_identity(int'(index_q[p]), HOME_TRACKERS,
                                             IO_WRITE_TRACKERS);
      end
    end

    assign hit = status[target_flat[p]];
    assign unused_flags = hit.answered ^ hit.ack_expected;

    always_comb begin
      if (second_q[p]) begin
        sequence_ok = head[p].beat & head[p].last & (head[p].snoop == second_header_q[p].snoop) &
                      (head[p].id == second_header_q[p].id);
      end else begin
        sequence_ok = ~head[p].beat & (head[p].last == ~TWO_BEATS);
      end
    end

    assign stale = done_valid_q[p] & (done_flat_q[p] == target_flat[p]);
    assign owned = hit.allocated & hit.settled & (hit.port == number_of(p)) &
                   (hit.tag == head[p].id[TAG_W-1:0]);

    if (p == IO) begin : g_io
      assign wanted  = ~head[p].snoop & owned & hit.data_expected;
      assign drop[p] = 1'b0;
    end else begin : g_cpu
      assign drop[p] = head_valid_q[p] & ~flush[p] & head[p].snoop & target_known[p] &
                       sn_in_drop_q[target_flat[p]][p];
      assign wanted = head[p].snoop ?
                      (sn_in_expect_q[target_flat[p]].valid &
                       (sn_in_expect_q[target_flat[p]].port == number_of(
          p
      ))) : (owned & hit.data_expected);
    end

    // Snoop data may reach the head before its response has set the expectation.
    assign settled  = ~head[p].snoop | ((settle_q[p] == SETTLE_W'(SNOOP_SETTLE)) &
                                        response_empty[p]);
    assign ready[p] = head_valid_q[p] & ~flush[p] & sequence_ok & target_known[p] & wanted &
                      ~stale;
    assign bad[p]   = head_valid_q[p] & ~flush[p] & ~ready[p] & ~drop[p] &
                      (~head[p].snoop | settled);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        settle_q[p] <= '0;
      end else if (take[p] || !head_valid_q[p] || flush[p]) begin
        settle_q[p] <= '0;
      end else if (settle_q[p] != SETTLE_W'(SNOOP_SETTLE)) begin
        settle_q[p] <= settle_q[p] + 1'b1;
      end
    end
  end

  // WRITE PICK
  logic                  pick_valid;
  logic [NUM_PORTS-1:0]  pick_grant;
  logic [PORT_SEL_W-1:0] pick_port;
  logic                  written;
  logic                  held_q;
  logic [NUM_PORTS-1:0]  held_grant_q;
  logic [NUM_PORTS-1:0]  pick_request;

  // A write turned away by a memory R beat is offered again unchanged, so a port that
  // becomes ready meanwhile cannot take its place.
  assign pick_request = (held_q && ((ready & held_grant_q) != '0)) ? held_grant_q : ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q       <= 1'b0;
      held_grant_q <= '0;
    end else begin
      held_q <= pick_valid & ~dt_in_write_ready;
      if (pick_valid && !dt_in_write_ready) begin
        held_grant_q <= pick_grant;
      end
    end
  end

  mkc_rr_arbiter #(
    .N(NUM_PORTS)
  ) u_pick (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_i   (pick_request),
    .take_i  (written),
    .valid_o (pick_valid),
    .grant_o (pick_grant),
    .index_o (pick_port)
  );

  assign written = pick_valid & dt_in_write_ready;

  always_comb begin
    in_dt_write.valid  = pick_valid;
    in_dt_write.id     = target_id[pick_port];
    in_dt_write.line   = (head[pick_port].snoop && target_id[pick_port].kind == HN_KIND_IO_WRITE) ?
                         DBUF_OLD : DBUF_OWN;
    in_dt_write.beat   = head[pick_port].beat;
    in_dt_write.last   = head[pick_port].last;
    if (head[pick_port].snoop) begin
      in_dt_write.source = DATA_SRC_SNOOP;
    end else if (int'(pick_port) == IO) begin
      in_dt_write.source = DATA_SRC_IO_WRITE;
    end else begin
      in_dt_write.source = DATA_SRC_WRITE_BACK;
    end
    in_dt_write_data   = head_data[pick_port];
    in_dt_write_mask   = (int'(pick_port) == IO) ? head_mask[pick_port] : '1;
    in_dt_write_poison = head_poison[pick_port];
  end

  // LINE STATE
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_line
    logic here;

    assign here    = written & pick_grant[p];
    assign take[p] = here | drop[p] | (error_request[p] & error_grant[p]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        second_q[p]        <= 1'b0;
        second_header_q[p] <= '0;
        line_poison_q[p]   <= 1'b0;
        done_valid_q[p]    <= 1'b0;
        done_flat_q[p]     <= '0;
      end else if (flush[p]) begin
        second_q[p]      <= 1'b0;
        line_poison_q[p] <= 1'b0;
        done_valid_q[p]  <= 1'b0;
      end else begin
        done_valid_q[p] <= here & head[p].last;
        if (here) begin
          second_q[p]        <= ~head[p].last;
          second_header_q[p] <= head[p];
          line_poison_q[p]   <= ~head[p].last & (line_poison_q[p] | (|head_poison[p]));
          done_flat_q[p]     <= target_flat[p];
        end else if (error_request[p] && error_grant[p]) begin
          second_q[p]      <= 1'b0;
          line_poison_q[p] <= 1'b0;
        end
      end
    end
  end

  // DROPPED SNOOP DATA
  for (genvar p = 0; p < NUM_CPU_PORTS; p++) begin : g_dropped
    assign in_sn_dropped[p]    = drop[p] & head[p].last;
    assign in_sn_dropped_id[p] = target_id[p];
  end

  // POISON EVENTS
  // At most one line ends per cycle, because one flit is written per cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_event_q <= '0;
    end else begin
      poison_event_q              <= '0;
      poison_event_q.valid        <= written & head[pick_port].last &
                                     (line_poison_q[pick_port] | (|head_poison[pick_port]));
      poison_event_q.kind         <= EVT_DATA_POISON;
      poison_event_q.from_tracker <= 1'b1;
      poison_event_q.port         <= number_of(int'(pick_port));
      poison_event_q.id_valid     <= 1'b1;
      poison_event_q.id           <= target_id[pick_port];
    end
  end

  // ERRORS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_error
    assign error_request[p] = bad[p];

    always_comb begin
      error_record[p]           = '0;
      error_record[p].valid     = 1'b1;
      error_record[p].kind      = ERR_PROTOCOL;
      error_record[p].port      = number_of(p);
      error_record[p].tag_valid = ~head[p].snoop;
      error_record[p].tag       = head[p].id[TAG_W-1:0];
      error_record[p].id_valid  = head[p].snoop & target_known[p];
      error_record[p].id        = mkc_hn_tracker_t'(head[p].id);
    end
  end

endmodule
