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
  output mkc_hn_err_event_t      error_record [NUM_PORTS],
  input  logic [NUM_PORTS-1:0]   error_grant
);

  localparam int unsigned IO = NUM_CPU_PORTS;
  localparam int unsigned PORT_SEL_W = $clog2(NUM_PORTS);

  // QUEUES
  logic [NUM_PORTS-1:0] head_valid_q;
  mkc_hn_in_response_t  head_q [NUM_PORTS];
  logic [NUM_PORTS-1:0] head_load;
  mkc_hn_in_response_t  next_data [NUM_PORTS];
  logic [NUM_PORTS-1:0] take;
  logic [NUM_PORTS-1:0] unused_overflow;
  logic [FLAT_W-1:0]    index_q [NUM_PORTS];
  logic [NUM_PORTS-1:0] error_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_queue
    mkc_hn_ingress_queue #(
      .WIDTH ($bits(mkc_hn_in_response_t)),
      .DEPTH (RX_RSP_CREDITS)
    ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (1'b0),
      .in_valid     (rx_valid[p]),
      .in_data      (rx[p]),
      .take         (take[p]),
      .head_valid_q (head_valid_q[p]),
      .head_q       (head_q[p]),
      .head_load    (head_load[p]),
      .next_data    (next_data[p]),
      .overflow     (unused_overflow[p])
    );

    // The tracker of the acknowledge's tag is looked up as the message reaches the head.
    assign lookup_tag[p] = next_data[p].id[TAG_W-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        index_q[p] <= '0;
      end else if (head_load[p]) begin
        index_q[p] <= lookup_index[p];
      end
    end
  end

  assign empty   = ~head_valid_q;
  assign consume = take;

  // ACKNOWLEDGE CHECK
  // An acknowledge counts when the tracker of its tag expects it. One that the tracker unit
  // has not yet seen (in_tk_ack this cycle) is a repeat.
  mkc_hn_ack_t          ack_q;
  logic [NUM_PORTS-1:0] ack_ok;
  logic [NUM_PORTS-1:0] ack_bad;
  logic [NUM_PORTS-1:0] snoop_pass;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check
    mkc_hn_in_status_t status_hit;
    logic              live;
    logic              repeat_hit;
    logic              unused_flags;

    assign status_hit = status[index_q[p]];
    assign unused_flags = status_hit.answered ^ status_hit.data_expected;
    assign live       = status_hit.allocated & status_hit.settled &
                        (status_hit.port == ((p == IO) ? IO_PORT : mkc_hn_port_t'(p))) &
                        (status_hit.tag == head_q[p].id[TAG_W-1:0]);
    assign repeat_hit = ack_q.valid &
                        (ack_q.id == mkc_hn_in_identity(int'(index_q[p]), HOME_TRACKERS,
                                                        IO_WRITE_TRACKERS));

    assign ack_ok[p]     = head_valid_q[p] & ~error_q[p] & head_q[p].ack & live &
                           status_hit.ack_expected & ~repeat_hit;
    assign ack_bad[p]    = head_valid_q[p] & ~error_q[p] & head_q[p].ack & ~ack_ok[p];
    assign snoop_pass[p] = head_valid_q[p] & ~head_q[p].ack;
  end

  // ACKNOWLEDGE PICK
  logic [NUM_PORTS-1:0]  ack_grant;
  logic                  ack_pick_valid;
  logic [PORT_SEL_W-1:0] ack_pick_index;

  mkc_rr_arbiter #(
    .N(NUM_PORTS)
  ) u_ack_pick (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_i   (ack_ok),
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
      ack_q.id     <= mkc_hn_in_identity(int'(index_q[ack_pick_index]), HOME_TRACKERS,
                                         IO_WRITE_TRACKERS);
      ack_q.commit <= head_q[ack_pick_index].commit;
      ack_io_q     <= ack_pick_valid & (ack_pick_index == PORT_SEL_W'(IO));
    end
  end

  assign in_tk_ack = ack_q;

  // SNOOP RESPONSES
  // Every snoop response goes on in the cycle it reaches the head; the snoop unit checks it.
  for (genvar p = 0; p < NUM_CPU_PORTS; p++) begin : g_snoop
    assign in_sn_response[p].valid  = snoop_pass[p];
    assign in_sn_response[p].id     = mkc_hn_tracker_t'(head_q[p].id);
    assign in_sn_response[p].shared = head_q[p].shared;
    assign in_sn_response[p].data   = head_q[p].data;
  end

  // ERRORS
  // A bad acknowledge waits at the head for the error slot, and is then dropped.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_error
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        error_q[p] <= 1'b0;
      end else if (take[p]) begin
        error_q[p] <= 1'b0;
      end else if (ack_bad[p]) begin
        error_q[p] <= 1'b1;
      end
    end

    assign error_request[p] = head_valid_q[p] & error_q[p];

    always_comb begin
      error_record[p]           = '0;
      error_record[p].valid     = 1'b1;
      error_record[p].kind      = ERR_PROTOCOL;
      error_record[p].port      = (p == IO) ? IO_PORT : mkc_hn_port_t'(p);
      error_record[p].tag_valid = 1'b1;
      error_record[p].tag       = head_q[p].id[TAG_W-1:0];
    end

    // The I/O port carries no snoop response, so its head leaves only as an acknowledge.
    assign take[p] = (ack_grant[p] & ack_pick_valid) | (error_grant[p] & error_request[p]) |
                     (snoop_pass[p] & (p != IO));
  end

endmodule
