// Checker for the home egress: credits, sent pulses against wants, buffer reads in flight.
module mkc_hn_egress_checker
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned NUM_PORTS         = 5,
  parameter int unsigned NUM_TRACKERS      = 132,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned INFLIGHT_DEPTH    = 4,
  parameter int unsigned INFLIGHT_W        = 3
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic [CREDIT_W-1:0]     credit_q [3][NUM_PORTS],
  input logic [NUM_PORTS-1:0]    credit_in [3],
  input logic [NUM_PORTS-1:0]    credit_used [3],
  input logic [NUM_PORTS-1:0]    credit_bypass,
  input logic [NUM_PORTS-1:0]    live,
  input logic [NUM_PORTS-1:0]    may_send,
  input mkc_hn_tx_want_t         want [NUM_TRACKERS],
  input logic [NUM_TRACKERS-1:0] grant_sent,
  input logic [NUM_TRACKERS-1:0] completion_sent,
  input logic [NUM_TRACKERS-1:0] data_sent,
  input logic [INFLIGHT_W-1:0]   inflight_level_q,
  input logic                    read_accepted,
  input logic                    response_valid,
  input logic                    read_valid,
  input logic                    read_ready
);

  // CREDITS
  for (genvar c = 0; c < 3; c++) begin : g_channel
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      logic [1:0] used;
      assign used = 2'(credit_used[c][p]) + ((c == 2) ? 2'(credit_bypass[p]) : 2'd0);

      property p_credit_held;
        @(posedge clk) disable iff (!rst_n) 32'(used) <= 32'(credit_q[c][p]);
      endproperty
      assert property (p_credit_held)
      else $error("port %0d channel %0d sent without a credit", p, c);

      property p_credit_live;
        @(posedge clk) disable iff (!rst_n) !live[p] |-> used == '0;
      endproperty
      assert property (p_credit_live)
      else $error("port %0d channel %0d used a credit in its link reset", p, c);

      property p_credit_link_down;
        @(posedge clk) disable iff (!rst_n) !may_send[p] |-> used == '0;
      endproperty
      assert property (p_credit_link_down)
      else $error("port %0d channel %0d used a credit while its link was down", p, c);

      property p_credit_bound;
        @(posedge clk) disable iff (!rst_n)
        credit_in[c][p] && live[p] |-> credit_q[c][p] != '1 || used != '0;
      endproperty
      assert property (p_credit_bound)
      else $error("port %0d channel %0d credit counter overflow", p, c);
    end
  end

  // SENT PULSES
  for (genvar t = 0; t < NUM_TRACKERS; t++) begin : g_tracker
    property p_grant_wanted;
      @(posedge clk) disable iff (!rst_n) grant_sent[t] |-> want[t].grant;
    endproperty
    assert property (p_grant_wanted)
    else $error("grant sent for tracker %0d without a want", t);

    property p_completion_wanted;
      @(posedge clk) disable iff (!rst_n) completion_sent[t] |-> want[t].completion;
    endproperty
    assert property (p_completion_wanted)
    else $error("completion sent for tracker %0d without a want", t);

    property p_data_wanted;
      @(posedge clk) disable iff (!rst_n) data_sent[t] |-> want[t].data || want[t].data_bypass;
    endproperty
    assert property (p_data_wanted)
    else $error("data flit sent for tracker %0d without a want", t);

    // The picks run over the trackers that can send on each port.
    if (t < HOME_TRACKERS) begin : g_home
      property p_data_or_bypass;
        @(posedge clk) disable iff (!rst_n) !(want[t].data && want[t].data_bypass);
      endproperty
      assert property (p_data_or_bypass)
      else $error("home tracker %0d wants a buffer flit and the bypass", t);
    end else if (t < HOME_TRACKERS + IO_WRITE_TRACKERS) begin : g_write
      property p_write_sends;
        @(posedge clk) disable iff (!rst_n)
        !want[t].data && !want[t].data_bypass &&
        (!(want[t].grant || want[t].completion) || want[t].port == IO_PORT);
      endproperty
      assert property (p_write_sends)
      else $error("write tracker %0d wants data or a port other than the I/O port", t);
    end else begin : g_evict
      property p_evict_silent;
        @(posedge clk) disable iff (!rst_n)
        !want[t].grant && !want[t].completion && !want[t].data && !want[t].data_bypass;
      endproperty
      assert property (p_evict_silent)
      else $error("eviction tracker %0d wants to send", t);
    end
  end

  // BUFFER READS
  property p_inflight_bound;
    @(posedge clk) disable iff (!rst_n)
    32'(inflight_level_q) + 32'(read_accepted) <= INFLIGHT_DEPTH + 32'(response_valid);
  endproperty
  assert property (p_inflight_bound)
  else $error("more buffer reads in flight than headers kept");

  property p_response_expected;
    @(posedge clk) disable iff (!rst_n) response_valid |-> inflight_level_q != '0;
  endproperty
  assert property (p_response_expected)
  else $error("buffer response with no read in flight");

  property p_read_held;
    @(posedge clk) disable iff (!rst_n) read_valid && !read_ready |=> read_valid;
  endproperty
  assert property (p_read_held)
  else $error("buffer read withdrawn before it was accepted");

endmodule

bind mkc_hn_egress mkc_hn_egress_checker #(
  .NUM_PORTS         (NUM_PORTS),
  .NUM_TRACKERS      (NUM_TRACKERS),
  .HOME_TRACKERS     (HOME_TRACKERS),
  .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
  .INFLIGHT_DEPTH    (INFLIGHT_DEPTH),
  .INFLIGHT_W        (INFLIGHT_W)
) u_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .credit_q         (credit_q),
  .credit_in        (credit_in),
  .credit_used      (credit_used),
  .credit_bypass    (credit_bypass),
  .live             (live),
  .may_send         (may_send),
  .want             (tk_all_want_q),
  .grant_sent       (eg_tk_grant_sent),
  .completion_sent  (eg_tk_completion_sent),
  .data_sent        (eg_tk_data_sent),
  .inflight_level_q (inflight_level_q),
  .read_accepted    (read_accepted),
  .response_valid   (dt_eg_response_q.valid),
  .read_valid       (eg_dt_read.valid),
  .read_ready       (dt_eg_read_ready)
);
