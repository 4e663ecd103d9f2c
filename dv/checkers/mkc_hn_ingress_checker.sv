// Handshake and credit assertions of the home ingress.
module mkc_hn_ingress_checker
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  localparam int unsigned NUM_PORTS        = NUM_CPU_PORTS + 1,
  localparam int unsigned LANES            = NUM_CPU_PORTS + 2,
  localparam int unsigned ERR_SOURCES      = 3 * NUM_CPU_PORTS + 4
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic                     io_link_rst_n,
  input logic                     in_all_link_down,
  input logic                     pl_in_init_done_q,
  input logic                     io_rxreq_rd_credit,
  input logic                     io_rxreq_wr_credit,
  input logic                     io_rxrsp_credit,
  input logic                     io_rxdat_credit,
  input logic [NUM_CPU_PORTS-1:0] cpu_rxreq_credit,
  input logic [NUM_CPU_PORTS-1:0] cpu_rxrsp_credit,
  input logic [NUM_CPU_PORTS-1:0] cpu_rxdat_credit,
  input mkc_hn_request_t          in_pl_request_q,
  input logic                     pl_in_ready_q,
  input mkc_hn_retry_t            in_eg_retry_q [NUM_PORTS],
  input logic [NUM_PORTS-1:0]     eg_in_retry_taken,
  input logic [NUM_PORTS-1:0]     in_eg_credit_grant_q,
  input logic [NUM_PORTS-1:0]     eg_in_credit_grant_taken,
  input logic                     link_up,
  input mkc_hn_dbuf_write_t       in_dt_write,
  input logic                     dt_in_write_ready,
  input mkc_hn_err_event_t        in_rg_err [IN_ERR_PORTS],
  input logic [ERR_SOURCES-1:0]   in_rg_unexpected_q,
  input logic [NUM_PORTS-1:0]     in_rg_poisoned_q,

  // VERDICTS AND HEAD DROPS
  input logic [LANES-1:0]         lane_valid,
  input logic [NUM_PORTS-1:0]     response_valid,
  input logic [NUM_PORTS-1:0]     data_valid,
  input logic [LANES-1:0]         lane_flush,
  input logic [LANES-1:0]         lane_dropped,      // verdict: drop the request
  input logic [LANES-1:0]         lane_skip,         // head: a dropped request leaves
  input logic [NUM_PORTS-1:0]     response_dropped,  // verdict: a bad acknowledge
  input logic [NUM_CPU_PORTS-1:0] response_passed,   // verdict: a snoop response goes on
  input logic [NUM_PORTS-1:0]     response_marked,
  input logic [NUM_PORTS-1:0]     response_skip,
  input logic [NUM_PORTS-1:0]     data_bad,
  input logic [NUM_PORTS-1:0]     data_dropped,      // verdict: snoop data counted as none
  input logic [NUM_PORTS-1:0]     data_marked,
  input logic [NUM_PORTS-1:0]     data_skip
);

  localparam int unsigned IO = NUM_CPU_PORTS;

  logic init_seen_q;
  logic io_credit;
  logic cpu_credit;
  logic write_op;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen_q <= 1'b0;
    end else if (pl_in_init_done_q) begin
      init_seen_q <= 1'b1;
    end
  end

  assign io_credit  = io_rxreq_rd_credit | io_rxreq_wr_credit | io_rxrsp_credit | io_rxdat_credit;
  assign cpu_credit = |{cpu_rxreq_credit, cpu_rxrsp_credit, cpu_rxdat_credit};
  assign write_op   = (in_pl_request_q.op == HN_OP_WR_FULL) |
                      (in_pl_request_q.op == HN_OP_WR_PARTIAL) |
                      (in_pl_request_q.op == HN_OP_WR_NOSNOOP);

  // CREDITS
  a_no_credit_before_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !init_seen_q |-> !(io_credit || cpu_credit));

  a_no_io_credit_in_link_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !io_link_rst_n |-> !io_credit);

  // LINK DOWN
  a_link_down_after_link_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !io_link_rst_n |=> in_all_link_down);

  a_no_io_credit_while_link_down :
  assert property (@(posedge clk) disable iff (!rst_n) in_all_link_down |-> !io_credit);

  // FIRST I/O CREDITS AFTER MAIN RESET
  // Both request lanes must receive credits soon after the filter clear with the link high.
  // Until the first link reset nothing is left to abandon, so the link reset's bound of 16
  // cycles holds.
  localparam int unsigned FIRST_CREDIT_CYCLES = 16;

  logic [1:0] lane_credited_q;
  logic       link_reset_seen_q;
  logic [4:0] io_wait_q;
  logic       io_waiting;

  assign io_waiting = init_seen_q & io_link_rst_n & ~link_reset_seen_q & ~(&lane_credited_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_credited_q   <= '0;
      link_reset_seen_q <= 1'b0;
      io_wait_q         <= '0;
    end else begin
      lane_credited_q <= lane_credited_q | {io_rxreq_wr_credit, io_rxreq_rd_credit};
      if (!io_link_rst_n) begin
        link_reset_seen_q <= 1'b1;
      end
      if (io_waiting && io_wait_q != '1) begin
        io_wait_q <= io_wait_q + 5'd1;
      end
      if (io_waiting) begin
        a_io_first_credit : assert (int'(io_wait_q) < FIRST_CREDIT_CYCLES);
      end
    end
  end

  // PIPELINE SLOT
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_pl_request_q.valid && !pl_in_ready_q |=> $stable(in_pl_request_q));

  a_request_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_pl_request_q.valid |->
                   (write_op ? (in_pl_request_q.id.kind == HN_KIND_IO_WRITE &&
                                int'(in_pl_request_q.id.index) < IO_WRITE_TRACKERS) :
                               (in_pl_request_q.id.kind == HN_KIND_HOME &&
                                int'(in_pl_request_q.id.index) < HOME_TRACKERS)));

  a_reserve_own_port :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_pl_request_q.valid && !write_op &&
                   int'(in_pl_request_q.id.index) < NUM_PORTS |->
                   (in_pl_request_q.port == ((int'(in_pl_request_q.id.index) == IO) ? IO_PORT :
                                             mkc_hn_port_t'(in_pl_request_q.id.index))));

  // DATA BUFFER WRITE
  // A waiting bridge write leaves without being written only when the link reset flushes the
  // I/O port.
  a_io_write_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_dt_write.valid && !dt_in_write_ready &&
                   in_dt_write.source == DATA_SRC_IO_WRITE |=>
                   (in_dt_write.valid && $stable(in_dt_write)) || !link_up);

  // UNEXPECTED MESSAGES
  a_unexpected_record :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_rg_err[0].valid == (in_rg_unexpected_q != '0));

  a_unexpected_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_rg_err[0].valid |-> in_rg_err[0].kind == ERR_PROTOCOL);

  a_poison_record :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_rg_err[1].valid == (in_rg_poisoned_q != '0));

  a_poison_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_rg_err[1].valid |-> in_rg_err[1].kind == EVT_DATA_POISON);

  // EVENT DELAY
  // Every message is judged a fixed number of cycles after it is at the port and reported in
  // the next cycle, whatever waits ahead of it: a request or a response after one cycle, a
  // bridge data flit after one, a CPU data flit after SNOOP_SETTLE.
  localparam int unsigned REPORT_DELAY = 2;
  localparam int unsigned CPU_DATA_REPORT_DELAY = mkc_hn_ingress_pkg::SNOOP_SETTLE + 1;

  for (genvar l = 0; l < LANES; l++) begin : g_lane_delay
    a_lane_report_delay :
    assert property (@(posedge clk) disable iff (!rst_n)
                     in_rg_unexpected_q[l] |-> $past(lane_valid[l], REPORT_DELAY));
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_delay
    localparam int unsigned DATA_DELAY = (p == IO) ? REPORT_DELAY : CPU_DATA_REPORT_DELAY;

    a_response_report_delay :
    assert property (@(posedge clk) disable iff (!rst_n)
                     in_rg_unexpected_q[LANES+p] |-> $past(response_valid[p], REPORT_DELAY));

    a_data_report_delay :
    assert property (@(posedge clk) disable iff (!rst_n)
                     in_rg_unexpected_q[LANES+NUM_PORTS+p] |-> $past(data_valid[p], DATA_DELAY));

    a_poison_report_delay :
    assert property (@(posedge clk) disable iff (!rst_n)
                     in_rg_poisoned_q[p] |-> $past(data_valid[p], DATA_DELAY));
  end

  // HEAD DROPS
  // A head drops only a message whose verdict dropped it, so the drops a queue still owes
  // never go negative and never exceed its depth.
  localparam int unsigned OWED_W = 5;
  localparam int unsigned LANE_DEPTH = RX_REQ_CREDITS + mkc_hn_ingress_pkg::RESEND_SLOTS;

  for (genvar l = 0; l < LANES; l++) begin : g_lane_owed
    logic [OWED_W-1:0] owed_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owed_q <= '0;
      end else if (lane_flush[l]) begin
        owed_q <= '0;
      end else begin
        owed_q <= owed_q + OWED_W'(lane_dropped[l]) - OWED_W'(lane_skip[l]);
      end
    end

    a_lane_drop_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !lane_flush[l] && lane_skip[l] |-> owed_q != '0 || lane_dropped[l]);

    a_lane_drops_fit :
    assert property (@(posedge clk) disable iff (!rst_n) int'(owed_q) <= LANE_DEPTH);
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_owed
    logic [OWED_W-1:0] response_owed_q;
    logic [OWED_W-1:0] data_owed_q;
    logic              response_judged;
    logic              response_left;
    logic              data_judged;
    logic              data_left;
    logic              data_flush;

    if (p == IO) begin : g_io
      assign response_judged = response_dropped[p];
    end else begin : g_cpu
      assign response_judged = response_dropped[p] | response_passed[p];
    end
    assign response_left   = response_marked[p] & response_skip[p];
    assign data_judged     = data_bad[p] | data_dropped[p];
    assign data_left       = data_marked[p] & data_skip[p];
    assign data_flush      = (p == IO) ? !link_up : 1'b0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        response_owed_q <= '0;
        data_owed_q     <= '0;
      end else begin
        response_owed_q <= response_owed_q + OWED_W'(response_judged) - OWED_W'(response_left);
        if (data_flush) begin
          data_owed_q <= '0;
        end else begin
          data_owed_q <= data_owed_q + OWED_W'(data_judged) - OWED_W'(data_left);
        end
      end
    end

    a_response_drop_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
                     response_left |-> response_owed_q != '0 || response_judged);

    a_response_drops_fit :
    assert property (@(posedge clk) disable iff (!rst_n) int'(response_owed_q) <= RX_RSP_CREDITS);

    a_data_drop_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !data_flush && data_left |-> data_owed_q != '0 || data_judged);

    a_data_drops_fit :
    assert property (@(posedge clk) disable iff (!rst_n) int'(data_owed_q) <= RX_DAT_CREDITS);
  end

  // RETRIES AND GRANTS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    // The link reset clears the I/O port's retry and grant, so only CPU ports hold.
    if (p != IO) begin : g_cpu
      mkc_hn_retry_t retry_q;
      logic          retry_hold_q;
      logic          grant_hold_q;

      // Each waiting retry and grant is compared with its value one cycle earlier.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          retry_q      <= '0;
          retry_hold_q <= 1'b0;
          grant_hold_q <= 1'b0;
        end else begin
          retry_q      <= in_eg_retry_q[p];
          retry_hold_q <= in_eg_retry_q[p].valid & ~eg_in_retry_taken[p];
          grant_hold_q <= in_eg_credit_grant_q[p] & ~eg_in_credit_grant_taken[p];
          if (retry_hold_q) begin
            a_retry_held : assert (in_eg_retry_q[p] == retry_q);
          end
          if (grant_hold_q) begin
            a_grant_held : assert (in_eg_credit_grant_q[p]);
          end
        end
      end
    end
  end

endmodule

bind mkc_hn_ingress mkc_hn_ingress_checker #(
  .NUM_CPU_PORTS     (NUM_CPU_PORTS),
  .HOME_TRACKERS     (HOME_TRACKERS),
  .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS)
) u_checker (
  .clk                      (clk),
  .rst_n                    (rst_n),
  .io_link_rst_n            (io_link_rst_n),
  .in_all_link_down         (in_all_link_down),
  .pl_in_init_done_q        (pl_in_init_done_q),
  .io_rxreq_rd_credit       (io_rxreq_rd_credit),
  .io_rxreq_wr_credit       (io_rxreq_wr_credit),
  .io_rxrsp_credit          (io_rxrsp_credit),
  .io_rxdat_credit          (io_rxdat_credit),
  .cpu_rxreq_credit         (cpu_rxreq_credit),
  .cpu_rxrsp_credit         (cpu_rxrsp_credit),
  .cpu_rxdat_credit         (cpu_rxdat_credit),
  .in_pl_request_q          (in_pl_request_q),
  .pl_in_ready_q            (pl_in_ready_q),
  .in_eg_retry_q            (in_eg_retry_q),
  .eg_in_retry_taken        (eg_in_retry_taken),
  .in_eg_credit_grant_q     (in_eg_credit_grant_q),
  .eg_in_credit_grant_taken (eg_in_credit_grant_taken),
  .link_up                  (link_up),
  .in_dt_write              (in_dt_write),
  .dt_in_write_ready        (dt_in_write_ready),
  .in_rg_err                (in_rg_err),
  .in_rg_unexpected_q       (in_rg_unexpected_q),
  .in_rg_poisoned_q         (in_rg_poisoned_q),
  .lane_valid               (lane_valid),
  .response_valid           (response_valid),
  .data_valid               (data_valid),
  .lane_flush               (u_request.flush),
  .lane_dropped             (u_request.check_bad),
  .lane_skip                (u_request.is_skip),
  .response_dropped         (u_response.ack_bad),
  .response_passed          (u_response.snoop_passed),
  .response_marked          (u_response.head_marked),
  .response_skip            (u_response.head_skip),
  .data_bad                 (u_data.bad),
  .data_dropped             (u_data.drop),
  .data_marked              (u_data.head_marked),
  .data_skip                (u_data.head_skip)
);
