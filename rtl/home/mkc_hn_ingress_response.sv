// Response channels of the ingress: acknowledges to the trackers, snoop responses onward.
module mkc_hn_ingress_response
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
  import mkc_hn_ingress_pkg::*;
#(
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  localparam int unsigned NUM_PORTS        = NUM_CPU_PORTS + 1,
  localparam int unsigned NUM_TRACKERS     = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS,
  localparam int unsigned FLAT_W           = $clog2(NUM_TRACKERS)
) (
  input  logic                   clk,
  input  logic                   rst_n,

  // RECEIVED MESSAGES
  input  logic [NUM_PORTS-1:0]   rx_valid,
  input  mkc_hn_in_response_t    rx [NUM_PORTS],
  output logic [NUM_PORTS-1:0]   consume,
  output logic [NUM_PORTS-1:0]   empty,

  // TAG LOOKUP
  output mkc_tag_t               lookup_tag [NUM_PORTS],
  input  logic [FLAT_W-1:0]      lookup_index [NUM_PORTS],
  input  mkc_hn_in_status_t      status [NUM_TRACKERS],

  // TRACKERS AND SNOOP UNIT
  output mkc_hn_ack_t            in_tk_ack,
  output logic                   ack_io_q,        // in_tk_ack came from the I/O port
  output mkc_hn_snoop_response_t in_sn_response [NUM_CPU_PORTS],

  // ERRORS
  output logic [NUM_PORTS-1:0]   error_request,
  output mkc_hn_err_event_t      error_record [NUM_PORTS]
);

  localparam int unsigned IO = NUM_CPU_PORTS;
  localparam int unsigned PORT_SEL_W = $clog2(NUM_PORTS);

  // a response on its way to its verdict
  typedef struct packed {
    logic                valid;
    mkc_hn_in_response_t message;
    logic [FLAT_W-1:0]   index;
  } arrival_t;

  // QUEUES
  // The tracker of an acknowledge's tag is looked up at the port and rides with it.
  logic [NUM_PORTS-1:0] head_valid_q;
  mkc_hn_in_response_t  head_q [NUM_PORTS];
  logic [FLAT_W-1:0]    head_index_q [NUM_PORTS];
  logic [NUM_PORTS-1:0] unused_head_load;
  logic [FLAT_W-1:0]    unused_next_index [NUM_PORTS];
  mkc_hn_in_response_t  unused_next_data [NUM_PORTS];
  logic [NUM_PORTS-1:0] take;
  logic [NUM_PORTS-1:0] unused_overflow;
  logic [NUM_PORTS-1:0] head_marked;
  logic [NUM_PORTS-1:0] head_skip;        // passed on or dropped at its verdict
  logic [NUM_PORTS-1:0] verdict_skip;
  arrival_t             arrival_q [NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_queue
    mkc_hn_ingress_queue #(
      .WIDTH  ($bits(mkc_hn_in_response_t) + FLAT_W),
      .DEPTH  (RX_RSP_CREDITS),
      .MARK_W (1)
    ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (1'b0),
      .in_valid     (rx_valid[p]),
      .in_data      ({rx[p], lookup_index[p]}),
      .take         (take[p]),
      .head_valid_q (head_valid_q[p]),
      .head_q       ({head_q[p], head_index_q[p]}),
      .head_load    (unused_head_load[p]),
      .next_data    ({unused_next_data[p], unused_next_index[p]}),
      .overflow     (unused_overflow[p]),
      .mark_valid   (arrival_q[p].valid),
      .mark         (verdict_skip[p]),
      .head_marked  (head_marked[p]),
      .head_mark    (head_skip[p])
    );

    assign lookup_tag[p] = rx[p].id[TAG_W-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        arrival_q[p] <= '0;
      end else begin
        arrival_q[p].valid   <= rx_valid[p];
        arrival_q[p].message <= rx[p];
        arrival_q[p].index   <= lookup_index[p];
      end
    end
  end

  assign empty   = ~head_valid_q;
  assign consume = take;

  // VERDICTS
  // Every response is judged in the cycle after it is at the port. An acknowledge counts
  // when the tracker of its tag expects it and no earlier acknowledge for that tracker is
  // queued or on its way to the tracker unit.
  mkc_hn_ack_t             ack_q;
  logic [NUM_TRACKERS-1:0] ack_queued_q;
  logic [NUM_PORTS-1:0]    ack_ok;
  logic [NUM_PORTS-1:0]    ack_bad;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check
    mkc_hn_in_status_t status_hit;
    logic              live;
    logic              repeat_hit;
    logic              unused_flags;

    assign status_hit = status[arrival_q[p].index];
    assign unused_flags = status_hit.answered ^ status_hit.data_expected;
    assign live       = status_hit.allocated & status_hit.settled &
                        (status_hit.port == ((p == IO) ? IO_PORT : mkc_hn_port_t'(p))) &
                        (status_hit.tag == arrival_q[p].message.id[TAG_W-1:0]);
    assign repeat_hit = ack_queued_q[arrival_q[p].index] |
                        (ack_q.valid &
                         (ack_q.id == mkc_hn_in_identity(int'(arrival_q[p].index), HOME_TRACKERS,
                                                         IO_WRITE_TRACKERS)));

    assign ack_ok[p]  = arrival_q[p].valid & arrival_q[p].message.ack & live & status_hit.ack_expected &
                        ~repeat_hit;
    assign ack_bad[p] = arrival_q[p].valid & arrival_q[p].message.ack & ~ack_ok[p];

    assign verdict_skip[p] = ~ack_ok[p];
  end

  // SNOOP RESPONSES
  // Every snoop response goes on in its verdict cycle, ahead of any acknowledge queued before
  // it; the snoop unit checks it. Its queue entry only returns the credit.
  logic [NUM_CPU_PORTS-1:0] snoop_passed;

  for (genvar p = 0; p < NUM_CPU_PORTS; p++) begin : g_snoop
    assign snoop_passed[p]          = arrival_q[p].valid & ~arrival_q[p].message.ack;
    assign in_sn_response[p].valid  = snoop_passed[p];
    assign in_sn_response[p].id     = mkc_hn_tracker_t'(arrival_q[p].message.id);
    assign in_sn_response[p].shared = arrival_q[p].message.shared;
    assign in_sn_response[p].data   = arrival_q[p].message.data;
  end

  // ACKNOWLEDGE PICK
  logic [NUM_PORTS-1:0]  ack_ready;
  logic [NUM_PORTS-1:0]  ack_grant;
  logic                  ack_pick_valid;
  logic [PORT_SEL_W-1:0] ack_pick_index;

  assign ack_ready = head_marked & ~head_skip;

  mkc_rr_arbiter #(
    .N(NUM_PORTS)
  ) u_ack_pick (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_i   (ack_ready),
    .take_i  (ack_pick_valid),
    .valid_o (ack_pick_valid),
    .grant_o (ack_grant),
    .index_o (ack_pick_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q    <= '0;
      ack_io_q <= 1'b0;
    end else begin
      ack_q.valid  <= ack_pick_valid;
      ack_q.id     <= mkc_hn_in_identity(int'(head_index_q[ack_pick_index]), HOME_TRACKERS,
                                         IO_WRITE_TRACKERS);
      ack_q.commit <= head_q[ack_pick_index].commit;
      ack_io_q     <= ack_pick_valid & (ack_pick_index == PORT_SEL_W'(IO));
    end
  end

  assign in_tk_ack = ack_q;

  // Acknowledges of different ports never name one tracker, because the owner's port must
  // match. A fresh head can be judged and picked in one cycle, so the pick wins.
  for (genvar t = 0; t < NUM_TRACKERS; t++) begin : g_queued
    logic judged;
    logic picked;

    always_comb begin
      judged = 1'b0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        judged |= ack_ok[p] & (arrival_q[p].index == FLAT_W'(t));
      end
    end

    assign picked = ack_pick_valid & (head_index_q[ack_pick_index] == FLAT_W'(t));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ack_queued_q[t] <= 1'b0;
      end else if (picked) begin
        ack_queued_q[t] <= 1'b0;
      end else if (judged) begin
        ack_queued_q[t] <= 1'b1;
      end
    end
  end

  // HEAD TAKE AND ERRORS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_error
    assign take[p] = (ack_grant[p] & ack_pick_valid) | (head_marked[p] & head_skip[p]);

    assign error_request[p] = ack_bad[p];

    always_comb begin
      error_record[p]           = '0;
      error_record[p].valid     = 1'b1;
      error_record[p].kind      = ERR_PROTOCOL;
      error_record[p].port      = (p == IO) ? IO_PORT : mkc_hn_port_t'(p);
      error_record[p].tag_valid = 1'b1;
      error_record[p].tag       = arrival_q[p].message.id[TAG_W-1:0];
    end
  end

endmodule
