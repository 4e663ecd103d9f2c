// Home ingress: RX queues and credits, tag tables, tracker pools, retries and request pick.
module mkc_hn_ingress
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned DATA_WIDTH        = 512,
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned IO_WRITE_TAGS     = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  localparam int unsigned NUM_PORTS        = NUM_CPU_PORTS + 1,
  localparam int unsigned NUM_TRACKERS     = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS,
  localparam int unsigned STRB_W           = DATA_WIDTH / 8,
  localparam int unsigned POISON_W         = DATA_WIDTH / 64
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     io_link_rst_n,
  input  logic [SLICE_W-1:0]       slice_id,

  // I/O PORT RX
  input  logic                     io_rxreq_rd_valid,
  input  mkc_fab_req_t             io_rxreq_rd,
  output logic                     io_rxreq_rd_credit,
  input  logic                     io_rxreq_wr_valid,
  input  mkc_fab_req_t             io_rxreq_wr,
  output logic                     io_rxreq_wr_credit,
  input  logic                     io_rxrsp_valid,
  input  mkc_fab_ack_t             io_rxrsp,
  output logic                     io_rxrsp_credit,
  input  logic                     io_rxdat_valid,
  input  mkc_fab_wdat_t            io_rxdat,
  input  logic [DATA_WIDTH-1:0]    io_rxdat_data,
  input  logic [STRB_W-1:0]        io_rxdat_mask,
  input  logic [POISON_W-1:0]      io_rxdat_poison,
  output logic                     io_rxdat_credit,

  // CPU PORTS RX
  input  logic [NUM_CPU_PORTS-1:0] cpu_rxreq_valid,
  input  mkc_chi_req_t             cpu_rxreq [NUM_CPU_PORTS],
  output logic [NUM_CPU_PORTS-1:0] cpu_rxreq_credit,
  input  logic [NUM_CPU_PORTS-1:0] cpu_rxrsp_valid,
  input  mkc_chi_rsp_t             cpu_rxrsp [NUM_CPU_PORTS],
  output logic [NUM_CPU_PORTS-1:0] cpu_rxrsp_credit,
  input  logic [NUM_CPU_PORTS-1:0] cpu_rxdat_valid,
  input  mkc_chi_wdat_t            cpu_rxdat [NUM_CPU_PORTS],
  input  logic [DATA_WIDTH-1:0]    cpu_rxdat_data [NUM_CPU_PORTS],
  input  logic [POISON_W-1:0]      cpu_rxdat_poison [NUM_CPU_PORTS],
  output logic [NUM_CPU_PORTS-1:0] cpu_rxdat_credit,

  // PIPELINE
  output mkc_hn_request_t          in_pl_request_q,        // held until taken
  input  logic                     pl_in_ready_q,
  input  logic                     pl_in_init_done_q,      // snoop filter clear, credits may go out

  // TRACKERS
  input  logic [NUM_TRACKERS-1:0]  tk_all_free,            // index back in its pool
  output mkc_hn_ack_t              in_tk_ack,
  output logic                     in_tk_link_abort,       // acknowledges applied, abandon the rest
  input  logic                     tk_in_link_clean,       // no bridge transaction left
  input  logic [NUM_TRACKERS-1:0]  tk_in_answered_q,
  input  logic [NUM_TRACKERS-1:0]  tk_in_data_expected_q,  // grant sent, line not yet in
  input  logic [NUM_TRACKERS-1:0]  tk_in_ack_expected_q,

  // SNOOP UNIT
  output mkc_hn_snoop_response_t   in_sn_response [NUM_CPU_PORTS],
  input  mkc_hn_snoop_expect_t     sn_in_expect_q [NUM_TRACKERS],

  // DATA BUFFER
  output mkc_hn_dbuf_write_t       in_dt_write,
  output logic [DATA_WIDTH-1:0]    in_dt_write_data,
  output logic [STRB_W-1:0]        in_dt_write_mask,
  output logic [POISON_W-1:0]      in_dt_write_poison,
  input  logic                     dt_in_write_ready,

  // EGRESS
  output mkc_hn_retry_t            in_eg_retry_q [NUM_PORTS],
  input  logic [NUM_PORTS-1:0]     eg_in_retry_taken,
  output logic [NUM_PORTS-1:0]     in_eg_credit_grant_q,
  input  logic [NUM_PORTS-1:0]     eg_in_credit_grant_taken,

  // ERRORS
  output mkc_hn_err_event_t        in_rg_err [IN_ERR_PORTS]
);

endmodule
