// Checker for the home snoop unit: queue bounds, issue and data handshakes, tracker records.
module mkc_hn_snoop_checker
  import mkc_home_pkg::*;
#(
  parameter int unsigned NUM_CPU_PORTS = 4,
  parameter int unsigned NUM_TRACKERS  = 132,
  parameter int unsigned DEPTH         = 8,
  parameter int unsigned LEVEL_W       = 4
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic                     snoop_valid,
  input logic                     ready_q,
  input logic                     issue_active,
  input logic [NUM_CPU_PORTS-1:0] push,
  input logic [NUM_CPU_PORTS-1:0] taken,
  input mkc_hn_snoop_message_t    head_q [NUM_CPU_PORTS],
  input logic [LEVEL_W-1:0]       level_q [NUM_CPU_PORTS],
  input logic                     written_snoop,
  input logic                     written_expected,
  input logic [NUM_TRACKERS-1:0]  active_q,
  input mkc_hn_snoop_expect_t     expect_q [NUM_TRACKERS],
  input mkc_hn_presence_t         pending_q [NUM_TRACKERS],
  input mkc_hn_presence_t         drop_q [NUM_TRACKERS]
);

  logic [NUM_CPU_PORTS-1:0] head_valid;
  logic [NUM_TRACKERS-1:0]  expect_valid;
  logic [NUM_TRACKERS-1:0]  expect_pending;

  for (genvar p = 0; p < NUM_CPU_PORTS; p++) begin : g_head
    assign head_valid[p] = head_q[p].valid;
  end

  for (genvar t = 0; t < NUM_TRACKERS; t++) begin : g_expect
    assign expect_valid[t]   = expect_q[t].valid;
    assign expect_pending[t] = 32'(expect_q[t].port) < NUM_CPU_PORTS &&
                               pending_q[t][expect_q[t].port[2:0]];
  end

  // ISSUE
  property p_issue_ready;
    @(posedge clk) disable iff (!rst_n) snoop_valid |-> ready_q;
  endproperty
  assert property (p_issue_ready)
  else $error("snoop issued while sn_pl_ready_q was low");

  property p_issue_idle;
    @(posedge clk) disable iff (!rst_n) snoop_valid |-> !issue_active;
  endproperty
  assert property (p_issue_idle)
  else $error("snoop issued for a tracker whose snoops are still open");

  // QUEUES
  for (genvar p = 0; p < NUM_CPU_PORTS; p++) begin : g_port
    property p_level_bound;
      @(posedge clk) disable iff (!rst_n) 32'(level_q[p]) <= DEPTH;
    endproperty
    assert property (p_level_bound)
    else $error("snoop queue %0d above its depth", p);

    property p_push_fits;
      @(posedge clk) disable iff (!rst_n)
      push[p] |-> 32'(level_q[p]) < DEPTH || (taken[p] && head_valid[p]);
    endproperty
    assert property (p_push_fits)
    else $error("snoop pushed into the full queue of port %0d", p);

    property p_taken_offered;
      @(posedge clk) disable iff (!rst_n) taken[p] |-> head_valid[p];
    endproperty
    assert property (p_taken_offered)
    else $error("egress took a snoop from the empty queue of port %0d", p);

    property p_head_level;
      @(posedge clk) disable iff (!rst_n) head_valid[p] == (level_q[p] != '0);
    endproperty
    assert property (p_head_level)
    else $error("snoop queue %0d head disagrees with its level", p);
  end

  // SNOOP DATA
  property p_written_expected;
    @(posedge clk) disable iff (!rst_n) written_snoop |-> written_expected;
  endproperty
  assert property (p_written_expected)
  else $error("snoop data written for a tracker that expects none");

  // TRACKER RECORDS
  for (genvar t = 0; t < NUM_TRACKERS; t++) begin : g_tracker
    property p_expect_active;
      @(posedge clk) disable iff (!rst_n) expect_valid[t] |-> active_q[t] && expect_pending[t];
    endproperty
    assert property (p_expect_active)
    else $error("tracker %0d expects snoop data outside an open snoop", t);

    property p_drop_pending;
      @(posedge clk) disable iff (!rst_n)
      drop_q[t] != '0 |-> active_q[t] && (drop_q[t] & ~pending_q[t]) == '0 && !expect_valid[t];
    endproperty
    assert property (p_drop_pending)
    else $error("tracker %0d drops snoop data outside an open snoop or beside owner data", t);
  end

endmodule

bind mkc_hn_snoop mkc_hn_snoop_checker #(
  .NUM_CPU_PORTS (NUM_CPU_PORTS),
  .NUM_TRACKERS  (NUM_TRACKERS),
  .DEPTH         (SNOOP_QUEUE_DEPTH),
  .LEVEL_W       (LEVEL_W)
) u_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .snoop_valid      (pl_sn_snoop.valid),
  .ready_q          (sn_pl_ready_q),
  .issue_active     (active_q[issue_flat]),
  .push             (push),
  .taken            (eg_sn_snoop_taken),
  .head_q           (sn_eg_snoop_q),
  .level_q          (level_q),
  .written_snoop    (written_snoop),
  .written_expected (expect_q[written_flat].valid),
  .active_q         (active_q),
  .expect_q         (expect_q),
  .pending_q        (pending_q),
  .drop_q           (drop_q)
);
