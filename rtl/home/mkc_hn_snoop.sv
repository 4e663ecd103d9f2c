// Home snoop unit: snoop queues per CPU port, pending responses and snoop data per tracker.
module mkc_hn_snoop
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  localparam int unsigned NUM_TRACKERS     = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS
) (
  input  logic                     clk,
  input  logic                     rst_n,

  // PIPELINE
  input  mkc_hn_snoop_request_t    pl_sn_snoop,
  output logic                     sn_pl_ready_q,

  // INGRESS
  input  mkc_hn_snoop_response_t   in_sn_response [NUM_CPU_PORTS],
  output mkc_hn_snoop_expect_t     sn_in_expect_q [NUM_TRACKERS],

  // DATA BUFFER
  input  mkc_hn_dbuf_written_t     dt_all_written,

  // TRACKERS
  output mkc_hn_snoop_done_t       sn_tk_done,
  output mkc_hn_presence_t         sn_tk_pending_q [NUM_TRACKERS],  // responses or data missing

  // EGRESS
  output mkc_hn_snoop_message_t    sn_eg_snoop_q [NUM_CPU_PORTS],
  input  logic [NUM_CPU_PORTS-1:0] eg_sn_snoop_taken,

  // ERRORS
  output mkc_hn_err_event_t        sn_rg_err [SN_ERR_PORTS]
);

endmodule
