// Assertions on the credits, retries and answers of the fabric port.
module mkc_fabric_port_checker
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 512,
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_SLICES      = 8
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       fab_txreq_rd_valid,
  input mkc_fab_req_t               fab_txreq_rd,
  input logic                       fab_txreq_rd_credit,
  input logic                       fab_txreq_wr_valid,
  input mkc_fab_req_t               fab_txreq_wr,
  input logic                       fab_txreq_wr_credit,
  input logic                       fab_txrsp_valid,
  input logic                       fab_txrsp_credit,
  input logic                       fab_txdat_valid,
  input mkc_fab_wdat_t              fab_txdat,
  input logic                       fab_txdat_credit,
  input logic                       fab_rxreq_valid,
  input mkc_fab_rxreq_t             fab_rxreq,
  input logic                       fab_rxreq_credit,
  input logic                       fab_rxrsp_valid,
  input logic                       fab_rxrsp_credit,
  input logic                       fab_rxdat_valid,
  input logic                       fab_rxdat_credit,
  input logic [NUM_WR_TRACKERS-1:0] wt_fp_req_vec,
  input logic [NUM_RD_TRACKERS-1:0] rt_fp_req_vec,
  input mkc_tag_event_t             fp_all_wr_req_sent,
  input mkc_tag_event_t             fp_all_rd_req_sent,
  input logic [NUM_WR_TRACKERS-1:0] wt_fp_data_vec,
  input logic                       fp_fe_wbuf_rd_valid,
  input mkc_idx_t                   fp_fe_wbuf_rd_tag,
  input logic                       fe_fp_wbuf_valid_q,
  input mkc_data_sent_t             fp_wt_data_sent,
  input mkc_ack_t                   oe_all_ack_q,
  input logic                       fp_oe_ack_credit_ok,
  input mkc_rx_req_t                fp_all_rx_req,
  input mkc_rx_rsp_t                fp_all_rx_rsp,
  input logic [NUM_WR_TRACKERS-1:0] retry_wr_resend_vec,
  input logic [NUM_RD_TRACKERS-1:0] retry_rd_resend_vec,
  input mkc_idx_event_t             retry_wr_pop_now,
  input mkc_idx_event_t             retry_rd_pop_now,
  input logic                       port_credit_grant,
  input logic                       retry_pop_resend,    // a grant meets a listed retry
  input logic                       retry_grant_ahead,   // a retry meets an unmatched grant
  input logic [CREDIT_W-1:0]        wr_lane_credit,
  input logic [CREDIT_W-1:0]        rd_lane_credit,
  input logic [CREDIT_W-1:0]        data_credit,
  input mkc_idx_event_t             retry_wr_link_write,
  input mkc_idx_event_t             retry_rd_link_write,
  input logic [NUM_WR_TRACKERS-1:0] wr_queued,         // tags waiting in a ready group
  input logic [NUM_RD_TRACKERS-1:0] rd_queued,
  input int unsigned                wr_open_groups,    // tail minus head, modulo the width
  input int unsigned                rd_open_groups
);

  localparam int unsigned NUM_TAGS = NUM_WR_TRACKERS + NUM_RD_TRACKERS;
  localparam int CREDIT_MAX = (1 << CREDIT_W) - 1;
  localparam int TX_CHANNELS = 4;  // write lane, read lane, response, data
  localparam int RX_CHANNELS = 3;  // request, response, data

  int                  tx_credits [TX_CHANNELS];  // credits given by the home, not yet spent
  logic                tx_credit_in [TX_CHANNELS];
  logic                tx_spend [TX_CHANNELS];
  int                  rx_owed [RX_CHANNELS];     // initial handout plus consumed, minus returned
  int                  rx_home [RX_CHANNELS];     // credits the home holds
  logic                rx_arrive [RX_CHANNELS];
  logic                rx_return [RX_CHANNELS];
  int                  rx_due [RX_CHANNELS];      // credits that must be on the wire now
  logic                rx_arrive_q [RX_CHANNELS];
  logic                active_q;                  // cycle 1 after reset and later
  int                  reserved [NUM_SLICES];     // credit grants not yet used by a resend
  logic [NUM_TAGS-1:0] retry_open;                // retried, resend still due
  longint              cycle_q;
  longint              wr_ready_at [NUM_WR_TRACKERS];  // cycle the request bit rose
  longint              rd_ready_at [NUM_RD_TRACKERS];
  longint              wr_ready_now [NUM_WR_TRACKERS];
  longint              rd_ready_now [NUM_RD_TRACKERS];
  logic [NUM_WR_TRACKERS-1:0] wr_req_q;
  logic [NUM_RD_TRACKERS-1:0] rd_req_q;
  mkc_tag_event_t      wr_sent_q;
  mkc_tag_event_t      rd_sent_q;
  logic [NUM_WR_TRACKERS-1:0] wr_dropped;          // request fell unsent, an old queue place may remain
  logic [NUM_RD_TRACKERS-1:0] rd_dropped;
  logic                wr_overtaken;
  logic                rd_overtaken;

  // CREDIT MODELS
  always_comb begin
    tx_credit_in[0] = fab_txreq_wr_credit;
    tx_credit_in[1] = fab_txreq_rd_credit;
    tx_credit_in[2] = fab_txrsp_credit;
    tx_credit_in[3] = fab_txdat_credit;
    tx_spend[0]     = fab_txreq_wr_valid & ~fab_txreq_wr.reserved;
    tx_spend[1]     = fab_txreq_rd_valid & ~fab_txreq_rd.reserved;
    tx_spend[2]     = fab_txrsp_valid;
    tx_spend[3]     = fab_txdat_valid;
    rx_arrive[0]    = fab_rxreq_valid;
    rx_arrive[1]    = fab_rxrsp_valid;
    rx_arrive[2]    = fab_rxdat_valid;
    rx_return[0]    = fab_rxreq_credit;
    rx_return[1]    = fab_rxrsp_credit;
    rx_return[2]    = fab_rxdat_credit;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      for (int k = 0; k < TX_CHANNELS; k++) begin
        tx_credits[k] <= 0;
      end
      for (int k = 0; k < RX_CHANNELS; k++) begin
        rx_owed[k]     <= RX_CREDITS;
        rx_home[k]     <= 0;
        rx_due[k]      <= RX_CREDITS;
        rx_arrive_q[k] <= 1'b0;
      end
    end else begin
      active_q <= 1'b1;
      for (int k = 0; k < TX_CHANNELS; k++) begin
        tx_credits[k] <= tx_credits[k] + int'(tx_credit_in[k] && active_q) - int'(tx_spend[k]);
      end
      for (int k = 0; k < RX_CHANNELS; k++) begin
        rx_owed[k]     <= rx_owed[k] + int'(rx_arrive[k]) - int'(rx_return[k]);
        rx_home[k]     <= rx_home[k] - int'(rx_arrive[k]) + int'(rx_return[k]);
        rx_due[k]      <= rx_due[k] + int'(rx_arrive_q[k]) - int'(rx_return[k]);
        rx_arrive_q[k] <= rx_arrive[k];
      end
    end
  end

  // RESERVED CREDITS AND RETRIES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        reserved[s] <= 0;
      end
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        reserved[s] <= reserved[s]
            + int'(fab_rxreq_valid && (fab_rxreq.kind == FAB_CREDIT_GRANT) &&
                   (fab_rxreq.slice == SLICE_W'(s)))
            - int'(fab_txreq_wr_valid && fab_txreq_wr.reserved && (fab_txreq_wr.slice == SLICE_W'(s)))
            - int'(fab_txreq_rd_valid && fab_txreq_rd.reserved && (fab_txreq_rd.slice == SLICE_W'(s)));
      end
    end
  end

  function automatic int fabric_tag(logic is_read, mkc_idx_t index);
    return is_read ? int'(NUM_WR_TRACKERS) + int'(index) : int'(index);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_open <= '0;
    end else begin
      if (fp_all_rx_rsp.valid && (fp_all_rx_rsp.kind == FAB_RETRY)) begin
        retry_open[fabric_tag(fp_all_rx_rsp.is_read, fp_all_rx_rsp.tag)] <= 1'b1;
      end
      if (fp_all_wr_req_sent.valid && fp_all_wr_req_sent.resend) begin
        retry_open[fabric_tag(1'b0, fp_all_wr_req_sent.tag)] <= 1'b0;
      end
      if (fp_all_rd_req_sent.valid && fp_all_rd_req_sent.resend) begin
        retry_open[fabric_tag(1'b1, fp_all_rd_req_sent.tag)] <= 1'b0;
      end
    end
  end

  // READY ORDER
  // A new request goes in the order the request bits rose. A line whose request once fell
  // unsent may still hold the queue place of that earlier request.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q    <= 0;
      wr_req_q   <= '0;
      rd_req_q   <= '0;
      wr_sent_q  <= '0;
      rd_sent_q  <= '0;
      wr_dropped <= '0;
      rd_dropped <= '0;
    end else begin
      cycle_q   <= cycle_q + 1;
      wr_req_q  <= wt_fp_req_vec;
      rd_req_q  <= rt_fp_req_vec;
      wr_sent_q <= fp_all_wr_req_sent;
      rd_sent_q <= fp_all_rd_req_sent;
      for (int unsigned t = 0; t < NUM_WR_TRACKERS; t++) begin
        wr_ready_at[t] <= wr_ready_now[t];
        if (!wt_fp_req_vec[t] && wr_req_q[t] && !(wr_sent_q.valid && (wr_sent_q.tag == IDX_W'(t)))) begin
          wr_dropped[t] <= 1'b1;
        end else if (fp_all_wr_req_sent.valid && !fp_all_wr_req_sent.resend &&
                     (fp_all_wr_req_sent.tag == IDX_W'(t))) begin
          wr_dropped[t] <= 1'b0;
        end
      end
      for (int unsigned t = 0; t < NUM_RD_TRACKERS; t++) begin
        rd_ready_at[t] <= rd_ready_now[t];
        if (!rt_fp_req_vec[t] && rd_req_q[t] && !(rd_sent_q.valid && (rd_sent_q.tag == IDX_W'(t)))) begin
          rd_dropped[t] <= 1'b1;
        end else if (fp_all_rd_req_sent.valid && !fp_all_rd_req_sent.resend &&
                     (fp_all_rd_req_sent.tag == IDX_W'(t))) begin
          rd_dropped[t] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NUM_WR_TRACKERS; t++) begin
      wr_ready_now[t] = (wt_fp_req_vec[t] && !wr_req_q[t]) ? cycle_q : wr_ready_at[t];
    end
    for (int unsigned t = 0; t < NUM_RD_TRACKERS; t++) begin
      rd_ready_now[t] = (rt_fp_req_vec[t] && !rd_req_q[t]) ? cycle_q : rd_ready_at[t];
    end
    wr_overtaken = 1'b0;
    if (fp_all_wr_req_sent.valid && !fp_all_wr_req_sent.resend && !wr_dropped[fp_all_wr_req_sent.tag]) begin
      for (int unsigned t = 0; t < NUM_WR_TRACKERS; t++) begin
        wr_overtaken |= wt_fp_req_vec[t] && (wr_ready_now[t] < wr_ready_now[fp_all_wr_req_sent.tag]);
      end
    end
    rd_overtaken = 1'b0;
    if (fp_all_rd_req_sent.valid && !fp_all_rd_req_sent.resend && !rd_dropped[fp_all_rd_req_sent.tag]) begin
      for (int unsigned t = 0; t < NUM_RD_TRACKERS; t++) begin
        rd_overtaken |= rt_fp_req_vec[t] && (rd_ready_now[t] < rd_ready_now[fp_all_rd_req_sent.tag]);
      end
    end
  end

  property wr_oldest_ready_first;
    @(posedge clk) disable iff (!rst_n) !wr_overtaken;
  endproperty
  assert_wr_oldest_ready_first :
  assert property (wr_oldest_ready_first);

  property rd_oldest_ready_first;
    @(posedge clk) disable iff (!rst_n) !rd_overtaken;
  endproperty
  assert_rd_oldest_ready_first :
  assert property (rd_oldest_ready_first);

  // READY-ORDER QUEUES
  // Every open group holds a waiting tag. The count of open groups is read modulo the
  // group width, so it shows 0 when every tag waits in a group of its own.
  property wr_groups_held;
    @(posedge clk) disable iff (!rst_n)
      (wr_open_groups <= $countones(wr_queued)) && ((wr_queued == '0) -> (wr_open_groups == 0));
  endproperty
  assert_wr_groups_held :
  assert property (wr_groups_held);

  property rd_groups_held;
    @(posedge clk) disable iff (!rst_n)
      (rd_open_groups <= $countones(rd_queued)) && ((rd_queued == '0) -> (rd_open_groups == 0));
  endproperty
  assert_rd_groups_held :
  assert property (rd_groups_held);

  // A tag's register holds its ready group or its retry list link, never both.
  property wr_link_not_queued;
    @(posedge clk) disable iff (!rst_n)
      retry_wr_link_write.valid |-> !wr_queued[retry_wr_link_write.tag];
  endproperty
  assert_wr_link_not_queued :
  assert property (wr_link_not_queued);

  property rd_link_not_queued;
    @(posedge clk) disable iff (!rst_n)
      retry_rd_link_write.valid |-> !rd_queued[retry_rd_link_write.tag];
  endproperty
  assert_rd_link_not_queued :
  assert property (rd_link_not_queued);

  // RESENDS AHEAD
  // A resend matched in this cycle or waiting keeps new requests off its lane. A matched
  // resend goes out in its matching cycle and is at the port in the next.
  property wr_resend_ahead;
    @(posedge clk) disable iff (!rst_n)
      fp_all_wr_req_sent.valid && !fp_all_wr_req_sent.resend |->
        (retry_wr_resend_vec == '0) && !retry_wr_pop_now.valid;
  endproperty
  assert_wr_resend_ahead :
  assert property (wr_resend_ahead);

  property rd_resend_ahead;
    @(posedge clk) disable iff (!rst_n)
      fp_all_rd_req_sent.valid && !fp_all_rd_req_sent.resend |->
        (retry_rd_resend_vec == '0) && !retry_rd_pop_now.valid;
  endproperty
  assert_rd_resend_ahead :
  assert property (rd_resend_ahead);

  property wr_popped_resend_sent;
    @(posedge clk) disable iff (!rst_n)
      retry_wr_pop_now.valid |->
        fp_all_wr_req_sent.valid && fp_all_wr_req_sent.resend &&
        (fp_all_wr_req_sent.tag == retry_wr_pop_now.tag) ##1
        fab_txreq_wr_valid && fab_txreq_wr.reserved &&
        (fab_txreq_wr.tag == TAG_W'($past(
        retry_wr_pop_now.tag
    ))) && (fab_txreq_wr.slice == $past(
        fab_rxreq.slice
    ));
  endproperty
  assert_wr_popped_resend_sent :
  assert property (wr_popped_resend_sent);

  property rd_popped_resend_sent;
    @(posedge clk) disable iff (!rst_n)
      retry_rd_pop_now.valid |->
        fp_all_rd_req_sent.valid && fp_all_rd_req_sent.resend &&
        (fp_all_rd_req_sent.tag == retry_rd_pop_now.tag) ##1
        fab_txreq_rd_valid && fab_txreq_rd.reserved &&
        (fab_txreq_rd.tag == TAG_W'(NUM_WR_TRACKERS) + TAG_W'($past(
        retry_rd_pop_now.tag
    ))) && (fab_txreq_rd.slice == $past(
        fab_rxreq.slice
    ));
  endproperty
  assert_rd_popped_resend_sent :
  assert property (rd_popped_resend_sent);

  property pop_has_grant;
    @(posedge clk) disable iff (!rst_n)
      retry_wr_pop_now.valid || retry_rd_pop_now.valid |-> port_credit_grant;
  endproperty
  assert_pop_has_grant :
  assert property (pop_has_grant);

  // A waiting resend is taken in the first cycle without a matched resend on its lane.
  property wr_waiting_resend_taken;
    @(posedge clk) disable iff (!rst_n)
      (retry_wr_resend_vec != '0) && !retry_wr_pop_now.valid |->
        fp_all_wr_req_sent.valid && fp_all_wr_req_sent.resend &&
        retry_wr_resend_vec[fp_all_wr_req_sent.tag];
  endproperty
  assert_wr_waiting_resend_taken :
  assert property (wr_waiting_resend_taken);

  property rd_waiting_resend_taken;
    @(posedge clk) disable iff (!rst_n)
      (retry_rd_resend_vec != '0) && !retry_rd_pop_now.valid |->
        fp_all_rd_req_sent.valid && fp_all_rd_req_sent.resend &&
        retry_rd_resend_vec[fp_all_rd_req_sent.tag];
  endproperty
  assert_rd_waiting_resend_taken :
  assert property (rd_waiting_resend_taken);

  // TX CREDITS
  for (genvar k = 0; k < TX_CHANNELS; k++) begin : g_tx
    property send_has_credit;
      @(posedge clk) disable iff (!rst_n) tx_spend[k] |-> (tx_credits[k] > 0);
    endproperty
    assert_send_has_credit :
    assert property (send_has_credit);

    property counter_holds_credits;
      @(posedge clk) disable iff (!rst_n) tx_credits[k] <= CREDIT_MAX;
    endproperty
    assume_counter_holds_credits :
    assume property (counter_holds_credits);
  end

  property ack_pick_has_credit;
    @(posedge clk) disable iff (!rst_n) oe_all_ack_q.valid |-> $past(
        fp_oe_ack_credit_ok
    );
  endproperty
  assume_ack_pick_has_credit :
  assume property (ack_pick_has_credit);

  // RX CREDITS
  for (genvar k = 0; k < RX_CHANNELS; k++) begin : g_rx
    property credit_returned_when_owed;
      @(posedge clk) disable iff (!rst_n) rx_return[k] |-> (rx_owed[k] > 0);
    endproperty
    assert_credit_returned_when_owed :
    assert property (credit_returned_when_owed);

    // A message at the port in cycle n is owed back from cycle n+2.
    property credit_returned_in_time;
      @(posedge clk) disable iff (!active_q) (rx_due[k] > 0) |-> rx_return[k];
    endproperty
    assert_credit_returned_in_time :
    assert property (credit_returned_in_time);

    property home_sends_with_credit;
      @(posedge clk) disable iff (!rst_n) rx_arrive[k] |-> (rx_home[k] > 0);
    endproperty
    assume_home_sends_with_credit :
    assume property (home_sends_with_credit);
  end

  // RESENDS
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    property resend_has_reserved_credit;
      @(posedge clk) disable iff (!rst_n)
        (fab_txreq_wr_valid && fab_txreq_wr.reserved && (fab_txreq_wr.slice == SLICE_W'(s))) ||
        (fab_txreq_rd_valid && fab_txreq_rd.reserved && (fab_txreq_rd.slice == SLICE_W'(s)))
        |-> (reserved[s] > int'(fab_txreq_wr_valid && fab_txreq_wr.reserved &&
                                 fab_txreq_rd_valid && fab_txreq_rd.reserved &&
                                 (fab_txreq_wr.slice == fab_txreq_rd.slice)));
    endproperty
    assert_resend_has_reserved_credit :
    assert property (resend_has_reserved_credit);
  end

  property wr_resend_was_retried;
    @(posedge clk) disable iff (!rst_n) fp_all_wr_req_sent.valid |-> (retry_open[fabric_tag(
        1'b0, fp_all_wr_req_sent.tag
    )] == fp_all_wr_req_sent.resend);
  endproperty
  assert_wr_resend_was_retried :
  assert property (wr_resend_was_retried);

  property rd_resend_was_retried;
    @(posedge clk) disable iff (!rst_n) fp_all_rd_req_sent.valid |-> (retry_open[fabric_tag(
        1'b1, fp_all_rd_req_sent.tag
    )] == fp_all_rd_req_sent.resend);
  endproperty
  assert_rd_resend_was_retried :
  assert property (rd_resend_was_retried);

  property retry_once_per_send;
    @(posedge clk) disable iff (!rst_n)
      fp_all_rx_rsp.valid && (fp_all_rx_rsp.kind == FAB_RETRY) |->
        !retry_open[fabric_tag(
        fp_all_rx_rsp.is_read, fp_all_rx_rsp.tag
    )];
  endproperty
  assert_retry_once_per_send :
  assert property (retry_once_per_send);

  // REQUEST PICKS
  property wr_pick_in_range;
    @(posedge clk) disable iff (!rst_n)
      fp_all_wr_req_sent.valid |-> (int'(fp_all_wr_req_sent.tag) < NUM_WR_TRACKERS);
  endproperty
  assert_wr_pick_in_range :
  assert property (wr_pick_in_range);

  property rd_pick_in_range;
    @(posedge clk) disable iff (!rst_n)
      fp_all_rd_req_sent.valid |-> (int'(fp_all_rd_req_sent.tag) < NUM_RD_TRACKERS);
  endproperty
  assert_rd_pick_in_range :
  assert property (rd_pick_in_range);

  property wr_new_pick_requested;
    @(posedge clk) disable iff (!rst_n)
      fp_all_wr_req_sent.valid && !fp_all_wr_req_sent.resend |->
        wt_fp_req_vec[fp_all_wr_req_sent.tag];
  endproperty
  assert_wr_new_pick_requested :
  assert property (wr_new_pick_requested);

  property rd_new_pick_requested;
    @(posedge clk) disable iff (!rst_n)
      fp_all_rd_req_sent.valid && !fp_all_rd_req_sent.resend |->
        rt_fp_req_vec[fp_all_rd_req_sent.tag];
  endproperty
  assert_rd_new_pick_requested :
  assert property (rd_new_pick_requested);

  // The trackers drop a request bit in the cycle after its pick.
  property wr_request_dropped;
    @(posedge clk) disable iff (!rst_n) fp_all_wr_req_sent.valid |=> !wt_fp_req_vec[$past(
        fp_all_wr_req_sent.tag
    )];
  endproperty
  assume_wr_request_dropped :
  assume property (wr_request_dropped);

  property rd_request_dropped;
    @(posedge clk) disable iff (!rst_n) fp_all_rd_req_sent.valid |=> !rt_fp_req_vec[$past(
        fp_all_rd_req_sent.tag
    )];
  endproperty
  assume_rd_request_dropped :
  assume property (rd_request_dropped);

  // WRITE DATA
  property buffer_read_granted;
    @(posedge clk) disable iff (!rst_n) fp_fe_wbuf_rd_valid |-> wt_fp_data_vec[fp_fe_wbuf_rd_tag];
  endproperty
  assert_buffer_read_granted :
  assert property (buffer_read_granted);

  property buffer_latency;
    @(posedge clk) disable iff (!rst_n) fp_fe_wbuf_rd_valid |-> ##WBUF_RD_LAT fe_fp_wbuf_valid_q;
  endproperty
  assume_buffer_latency :
  assume property (buffer_latency);

  property buffer_return_requested;
    @(posedge clk) disable iff (!rst_n) fe_fp_wbuf_valid_q |-> $past(
        fp_fe_wbuf_rd_valid, WBUF_RD_LAT
    );
  endproperty
  assume_buffer_return_requested :
  assume property (buffer_return_requested);

  // The second flit of a line may wait for its credit, but no other flit goes between.
  logic          data_line_open_q;
  mkc_fab_wdat_t data_open_flit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_line_open_q <= 1'b0;
    end else if (fab_txdat_valid) begin
      data_line_open_q <= !fab_txdat.last;
    end
  end

  always_ff @(posedge clk) begin
    if (fab_txdat_valid) begin
      data_open_flit_q <= fab_txdat;
    end
  end

  property line_flits_not_interleaved;
    @(posedge clk) disable iff (!rst_n)
      fab_txdat_valid && data_line_open_q |->
        (fab_txdat.tag == data_open_flit_q.tag) && (fab_txdat.beat == ~data_open_flit_q.beat);
  endproperty
  assert_line_flits_not_interleaved :
  assert property (line_flits_not_interleaved);

  property line_starts_at_beat_0;
    @(posedge clk) disable iff (!rst_n) fab_txdat_valid && !data_line_open_q |-> !fab_txdat.beat;
  endproperty
  assert_line_starts_at_beat_0 :
  assert property (line_starts_at_beat_0);

  property data_sent_with_last_flit;
    @(posedge clk) disable iff (!rst_n)
      fp_wt_data_sent.valid == (fab_txdat_valid && fab_txdat.last);
  endproperty
  assert_data_sent_with_last_flit :
  assert property (data_sent_with_last_flit);

  // RESET
  property quiet_in_reset;
    @(posedge clk)
      !rst_n |-> !fab_txreq_wr_valid && !fab_txreq_rd_valid && !fab_txrsp_valid &&
                 !fab_txdat_valid && !fab_rxreq_credit && !fab_rxrsp_credit &&
                 !fab_rxdat_credit && !fp_all_wr_req_sent.valid && !fp_all_rd_req_sent.valid &&
                 !fp_fe_wbuf_rd_valid && !fp_wt_data_sent.valid && !fp_all_rx_req.valid &&
                 !fp_all_rx_rsp.valid && !fp_oe_ack_credit_ok;
  endproperty
  assert_quiet_in_reset :
  assert property (quiet_in_reset);

  // COVER POINTS
  logic any_resend;

  assign any_resend = (fp_all_wr_req_sent.valid && fp_all_wr_req_sent.resend)
                    || (fp_all_rd_req_sent.valid && fp_all_rd_req_sent.resend);

  cover_retry_before_grant :
  cover property (@(posedge clk) disable iff (!rst_n) retry_pop_resend);
  cover_grant_before_retry :
  cover property (@(posedge clk) disable iff (!rst_n) retry_grant_ahead && !port_credit_grant);
  cover_retry_meets_grant_resent :
  cover property (@(posedge clk) disable iff (!rst_n)
    (retry_grant_ahead && !port_credit_grant) ##1 any_resend);

  cover_credit_zero_wr_lane :
  cover property (@(posedge clk) disable iff (!rst_n)
    (wr_lane_credit == '0) && (wt_fp_req_vec != '0));
  cover_credit_zero_rd_lane :
  cover property (@(posedge clk) disable iff (!rst_n)
    (rd_lane_credit == '0) && (rt_fp_req_vec != '0));
  cover_credit_zero_data :
  cover property (@(posedge clk) disable iff (!rst_n)
    (data_credit == '0) && (wt_fp_data_vec != '0));

endmodule

bind mkc_fabric_port mkc_fabric_port_checker #(
  .DATA_WIDTH      (DATA_WIDTH),
  .NUM_WR_TRACKERS (NUM_WR_TRACKERS),
  .NUM_RD_TRACKERS (NUM_RD_TRACKERS),
  .NUM_SLICES      (NUM_SLICES)
) u_fabric_port_checker (
  .*,
  .retry_pop_resend  (u_retry_queue.pop_resend),
  .retry_grant_ahead (u_retry_queue.retry_resend),
  .wr_lane_credit    (u_wr_lane.credit_count),
  .rd_lane_credit    (u_rd_lane.credit_count),
  .data_credit       (u_tx_data.credit_count),
  .wr_queued         (u_wr_lane.u_ready_queue.queued_q),
  .rd_queued         (u_rd_lane.u_ready_queue.queued_q),
  .wr_open_groups    ((32'(u_wr_lane.u_ready_queue.tail_q) - 32'(u_wr_lane.u_ready_queue.head_q)) % (32'd1 << $bits(u_wr_lane.u_ready_queue.tail_q))),
  .rd_open_groups    ((32'(u_rd_lane.u_ready_queue.tail_q) - 32'(u_rd_lane.u_ready_queue.head_q)) % (32'd1 << $bits(u_rd_lane.u_ready_queue.tail_q)))
);
