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
  output logic [NUM_PORTS-1:0]  poison_request,
  output mkc_hn_err_event_t     poison_record [NUM_PORTS],
  output logic [NUM_PORTS-1:0]  error_request,
  output mkc_hn_err_event_t     error_record [NUM_PORTS]
);

  localparam int unsigned IO = NUM_CPU_PORTS;
  localparam int unsigned PORT_SEL_W = $clog2(NUM_PORTS);
  localparam int unsigned HEADER_W = $bits(mkc_hn_in_data_t);
  localparam int unsigned WIDTH = HEADER_W + FLAT_W + DATA_WIDTH + STRB_W + POISON_W;
  localparam bit TWO_BEATS = (DATA_WIDTH < LINE_BITS);

  function automatic mkc_hn_port_t number_of(int unsigned port);
    return (port == IO) ? IO_PORT : mkc_hn_port_t'(port);
  endfunction

  // Tracker a flit writes: named by snoop data, looked up from the tag for other data.
  function automatic logic [FLAT_W-1:0] flat_of(logic snoop, mkc_hn_id_t id,
                                                logic [FLAT_W-1:0] index);
    if (!snoop) begin
      return index;
    end
    if (!mkc_hn_in_known(id, HOME_TRACKERS, IO_WRITE_TRACKERS, EVICT_TRACKERS)) begin
      return '0;
    end
    return FLAT_W'(mkc_hn_flat(mkc_hn_tracker_t'(id), HOME_TRACKERS, IO_WRITE_TRACKERS));
  endfunction

  // a flit on its way to its verdict
  typedef struct packed {
    logic              valid;
    mkc_hn_in_data_t   header;
    logic [FLAT_W-1:0] index;
    logic              poisoned;
  } arrival_t;

  // QUEUES
  // The tracker of a WriteBack or bridge write tag is looked up at the port and rides with
  // the flit.
  logic [NUM_PORTS-1:0] unused_head_valid;
  logic [WIDTH-1:0]     head_raw_q [NUM_PORTS];
  logic [NUM_PORTS-1:0] unused_head_load;
  logic [WIDTH-1:0]     unused_next_raw [NUM_PORTS];
  logic [NUM_PORTS-1:0] unused_overflow;
  logic [NUM_PORTS-1:0] take;
  mkc_hn_in_data_t      head [NUM_PORTS];
  logic [FLAT_W-1:0]    head_index [NUM_PORTS];
  logic [DATA_WIDTH-1:0] head_data [NUM_PORTS];
  logic [STRB_W-1:0]    head_mask [NUM_PORTS];
  logic [POISON_W-1:0]  head_poison [NUM_PORTS];
  logic [NUM_PORTS-1:0] head_marked;
  logic [NUM_PORTS-1:0] head_skip;        // dropped at its verdict
  logic [NUM_PORTS-1:0] verdict_valid;
  logic [NUM_PORTS-1:0] verdict_skip;
  arrival_t             checked [NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_queue
    mkc_hn_ingress_queue #(
      .WIDTH  (WIDTH),
      .DEPTH  (RX_DAT_CREDITS),
      .MARK_W (1)
    ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush[p]),
      .in_valid     (rx_valid[p]),
      .in_data      ({rx[p], lookup_index[p], rx_data[p], rx_mask[p], rx_poison[p]}),
      .take         (take[p]),
      .head_valid_q (unused_head_valid[p]),
      .head_q       (head_raw_q[p]),
      .head_load    (unused_head_load[p]),
      .next_data    (unused_next_raw[p]),
      .overflow     (unused_overflow[p]),
      .mark_valid   (verdict_valid[p]),
      .mark         (verdict_skip[p]),
      .head_marked  (head_marked[p]),
      .head_mark    (head_skip[p])
    );

    assign {head[p], head_index[p], head_data[p], head_mask[p], head_poison[p]} = head_raw_q[p];
    assign lookup_tag[p] = rx[p].id[TAG_W-1:0];
    assign consume[p]    = take[p];

    // ARRIVAL STAGES
    // CPU flits wait SNOOP_SETTLE cycles, so that a snoop response at the port no later than
    // its data has set the expectation. Bridge flits are judged in the next cycle.
    localparam int unsigned STAGES = (p == IO) ? 1 : SNOOP_SETTLE;

    arrival_t stage_q[STAGES];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int unsigned s = 0; s < STAGES; s++) begin
          stage_q[s] <= '0;
        end
      end else begin
        stage_q[0].valid    <= rx_valid[p] & ~flush[p];
        stage_q[0].header   <= rx[p];
        stage_q[0].index    <= lookup_index[p];
        stage_q[0].poisoned <= |rx_poison[p];
        for (int unsigned s = 1; s < STAGES; s++) begin
          stage_q[s]       <= stage_q[s-1];
          stage_q[s].valid <= stage_q[s-1].valid & ~flush[p];
        end
      end
    end

    always_comb begin
      checked[p]       = stage_q[STAGES-1];
      checked[p].valid = stage_q[STAGES-1].valid & ~flush[p];
    end
  end

  // VERDICTS
  // Each flit is judged against the state of its verdict cycle and the lines ahead of it,
  // and its event is raised then. The head only writes or drops it.
  logic [NUM_PORTS-1:0]    second_q;        // beat 0 judged, beat 1 of the same line is next
  mkc_hn_in_data_t         second_header_q [NUM_PORTS];
  logic [NUM_PORTS-1:0]    line_poison_q;
  logic [NUM_TRACKERS-1:0] line_in_q;       // a judged CPU line not yet seen in the flags
  logic [NUM_TRACKERS-1:0] io_line_in_q;    // the same for bridge lines, flushed with the port
  logic [NUM_PORTS-1:0]    done_valid_q;    // last flit written last cycle
  logic [FLAT_W-1:0]       done_flat_q [NUM_PORTS];
  logic [NUM_PORTS-1:0]    good;
  logic [NUM_PORTS-1:0]    drop;            // snoop data of a response that counts as without data
  logic [NUM_PORTS-1:0]    bad;
  logic [FLAT_W-1:0]       target_flat [NUM_PORTS];
  mkc_hn_tracker_t         target_named [NUM_PORTS];
  logic [NUM_PORTS-1:0]    target_known;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check
    mkc_hn_in_data_t   header;
    mkc_hn_port_t      port;
    mkc_hn_in_status_t hit;
    logic              sequence_ok;
    logic              owned;
    logic              wanted;
    logic              unused_flags;

    assign header         = checked[p].header;
    assign port           = number_of(p);
    assign target_named[p] = mkc_hn_tracker_t'(header.id);

    assign target_known[p] = header.snoop ?
                             mkc_hn_in_known(header.id, HOME_TRACKERS, IO_WRITE_TRACKERS,
                                             EVICT_TRACKERS) : ~header.id[TAG_W];
    assign target_flat[p]  = flat_of(header.snoop, header.id, checked[p].index);

    assign hit = status[target_flat[p]];
    assign unused_flags = hit.answered ^ hit.ack_expected;

    always_comb begin
      if (second_q[p]) begin
        sequence_ok = header.beat & header.last & (header.snoop == second_header_q[p].snoop) &
                      (header.id == second_header_q[p].id);
      end else begin
        sequence_ok = ~header.beat & (header.last == ~TWO_BEATS);
      end
    end

    assign owned = hit.allocated & hit.settled & (hit.port == port) &
                   (hit.tag == header.id[TAG_W-1:0]);

    if (p == IO) begin : g_io
      assign wanted  = ~header.snoop & owned & hit.data_expected;
      assign drop[p] = 1'b0;
    end else begin : g_cpu
      assign drop[p] = checked[p].valid & header.snoop & target_known[p] &
                       sn_in_drop_q[target_flat[p]][p];
      assign wanted = header.snoop ?
                      (sn_in_expect_q[target_flat[p]].valid &
                       (sn_in_expect_q[target_flat[p]].port == number_of(
          p
      ))) : (owned & hit.data_expected);
    end

    // A line already judged whole leaves its flags set until it is written, so a flit for
    // the same tracker behind it is beyond the line.
    assign good[p] = checked[p].valid & ~drop[p] & sequence_ok & target_known[p] & wanted &
                     ~((p == IO) ? io_line_in_q[target_flat[p]] : line_in_q[target_flat[p]]);
    assign bad[p]  = checked[p].valid & ~drop[p] & ~good[p];

    assign verdict_valid[p] = checked[p].valid;
    assign verdict_skip[p]  = ~good[p];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        second_q[p]        <= 1'b0;
        second_header_q[p] <= '0;
        line_poison_q[p]   <= 1'b0;
      end else if (flush[p]) begin
        second_q[p]      <= 1'b0;
        line_poison_q[p] <= 1'b0;
      end else if (good[p]) begin
        second_q[p]        <= ~header.last;
        second_header_q[p] <= header;
        line_poison_q[p]   <= ~header.last & (line_poison_q[p] | checked[p].poisoned);
      end else if (bad[p]) begin
        second_q[p]      <= 1'b0;
        line_poison_q[p] <= 1'b0;
      end
    end
  end

  // LINES IN
  // A line is judged before it is written, so its bit is never set and cleared at once.
  for (genvar t = 0; t < NUM_TRACKERS; t++) begin : g_line_in
    logic judged;
    logic cleared;
    logic io_judged;
    logic io_cleared;

    always_comb begin
      judged  = 1'b0;
      cleared = 1'b0;
      for (int unsigned p = 0; p < NUM_CPU_PORTS; p++) begin
        judged |= good[p] & checked[p].header.last & (target_flat[p] == FLAT_W'(t));
        cleared |= done_valid_q[p] & (done_flat_q[p] == FLAT_W'(t));
      end
    end

    assign io_judged  = good[IO] & checked[IO].header.last & (target_flat[IO] == FLAT_W'(t));
    assign io_cleared = done_valid_q[IO] & (done_flat_q[IO] == FLAT_W'(t));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_in_q[t]    <= 1'b0;
        io_line_in_q[t] <= 1'b0;
      end else begin
        if (judged || cleared) begin
          line_in_q[t] <= judged;
        end
        if (flush[IO]) begin
          io_line_in_q[t] <= 1'b0;
        end else if (io_judged || io_cleared) begin
          io_line_in_q[t] <= io_judged;
        end
      end
    end
  end

  // HEAD TARGETS
  logic [NUM_PORTS-1:0] ready;
  logic [FLAT_W-1:0]    head_flat [NUM_PORTS];
  mkc_hn_tracker_t      head_id [NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_target
    mkc_hn_tracker_t named;

    assign named = mkc_hn_tracker_t'(head[p].id);

    assign head_flat[p] = flat_of(head[p].snoop, head[p].id, head_index[p]);
    assign head_id[p]   = head[p].snoop ? named :
                          mkc_hn_in_identity(int'(head_index[p]), HOME_TRACKERS,
                                             IO_WRITE_TRACKERS);

    assign ready[p] = head_marked[p] & ~head_skip[p] & ~flush[p];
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
    in_dt_write.id     = head_id[pick_port];
    in_dt_write.line   = (head[pick_port].snoop && head_id[pick_port].kind == HN_KIND_IO_WRITE) ?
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

  // HEAD TAKE
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_line
    logic here;

    assign here    = written & pick_grant[p];
    assign take[p] = here | (head_marked[p] & head_skip[p]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        done_valid_q[p] <= 1'b0;
        done_flat_q[p]  <= '0;
      end else begin
        done_valid_q[p] <= here & head[p].last & ~flush[p];
        if (here) begin
          done_flat_q[p] <= head_flat[p];
        end
      end
    end
  end

  // DROPPED SNOOP DATA
  for (genvar p = 0; p < NUM_CPU_PORTS; p++) begin : g_dropped
    assign in_sn_dropped[p]    = drop[p] & checked[p].header.last;
    assign in_sn_dropped_id[p] = target_named[p];
  end

  // EVENTS
  // A poisoned line counts once, at the verdict of its last flit.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_error
    assign poison_request[p] = good[p] & checked[p].header.last &
                               (line_poison_q[p] | checked[p].poisoned);

    always_comb begin
      poison_record[p]              = '0;
      poison_record[p].valid        = 1'b1;
      poison_record[p].kind         = EVT_DATA_POISON;
      poison_record[p].from_tracker = 1'b1;
      poison_record[p].port         = number_of(p);
      poison_record[p].id_valid     = 1'b1;
      poison_record[p].id           = checked[p].header.snoop ? target_named[p] :
                                      mkc_hn_in_identity(int'(checked[p].index), HOME_TRACKERS,
                                                         IO_WRITE_TRACKERS);
    end

    assign error_request[p] = bad[p];

    always_comb begin
      error_record[p]           = '0;
      error_record[p].valid     = 1'b1;
      error_record[p].kind      = ERR_PROTOCOL;
      error_record[p].port      = number_of(p);
      error_record[p].tag_valid = ~checked[p].header.snoop;
      error_record[p].tag       = checked[p].header.id[TAG_W-1:0];
      error_record[p].id_valid  = checked[p].header.snoop & target_known[p];
      error_record[p].id        = target_named[p];
    end
  end

endmodule
