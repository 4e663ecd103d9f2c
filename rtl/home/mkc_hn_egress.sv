// Home egress: TX credit counters, per-channel picks and message formatting for every port.
module mkc_hn_egress
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned DATA_WIDTH        = 512,
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  localparam int unsigned NUM_PORTS        = NUM_CPU_PORTS + 1,
  localparam int unsigned NUM_TRACKERS     = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS,
  localparam int unsigned POISON_W         = DATA_WIDTH / 64
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     io_link_rst_n,
  input  logic [SLICE_W-1:0]       slice_id,

  // I/O PORT TX
  output logic                     io_txreq_valid,
  output mkc_fab_rxreq_t           io_txreq,
  input  logic                     io_txreq_credit,
  output logic                     io_txrsp_valid,
  output mkc_fab_rxrsp_t           io_txrsp,
  input  logic                     io_txrsp_credit,
  output logic                     io_txdat_valid,
  output mkc_fab_rdat_t            io_txdat,
  output logic [DATA_WIDTH-1:0]    io_txdat_data,
  output logic [POISON_W-1:0]      io_txdat_poison,
  input  logic                     io_txdat_credit,

  // CPU PORTS TX
  output logic [NUM_CPU_PORTS-1:0] cpu_txreq_valid,
  output mkc_chi_rxreq_t           cpu_txreq [NUM_CPU_PORTS],
  input  logic [NUM_CPU_PORTS-1:0] cpu_txreq_credit,
  output logic [NUM_CPU_PORTS-1:0] cpu_txrsp_valid,
  output mkc_chi_rxrsp_t           cpu_txrsp [NUM_CPU_PORTS],
  input  logic [NUM_CPU_PORTS-1:0] cpu_txrsp_credit,
  output logic [NUM_CPU_PORTS-1:0] cpu_txdat_valid,
  output mkc_chi_rdat_t            cpu_txdat [NUM_CPU_PORTS],
  output logic [DATA_WIDTH-1:0]    cpu_txdat_data [NUM_CPU_PORTS],
  output logic [POISON_W-1:0]      cpu_txdat_poison [NUM_CPU_PORTS],
  input  logic [NUM_CPU_PORTS-1:0] cpu_txdat_credit,

  // TRACKERS
  input  mkc_hn_tx_want_t          tk_all_want_q [NUM_TRACKERS],
  output logic [NUM_TRACKERS-1:0]  eg_tk_grant_sent,
  output logic [NUM_TRACKERS-1:0]  eg_tk_completion_sent,
  output logic [NUM_TRACKERS-1:0]  eg_tk_data_sent,

  // SNOOP UNIT
  input  mkc_hn_snoop_message_t    sn_eg_snoop_q [NUM_CPU_PORTS],
  output logic [NUM_CPU_PORTS-1:0] eg_sn_snoop_taken,

  // INGRESS
  input  mkc_hn_retry_t            in_eg_retry_q [NUM_PORTS],
  output logic [NUM_PORTS-1:0]     eg_in_retry_taken,
  input  logic [NUM_PORTS-1:0]     in_eg_credit_grant_q,
  output logic [NUM_PORTS-1:0]     eg_in_credit_grant_taken,

  // DATA BUFFER READS
  output mkc_hn_dbuf_read_t        eg_dt_read,
  input  logic                     dt_eg_read_ready,
  input  mkc_hn_dbuf_response_t    dt_eg_response_q,
  input  logic [DATA_WIDTH-1:0]    dt_eg_data_q,
  input  logic [POISON_W-1:0]      dt_eg_poison_q,

  // MEMORY R BYPASS
  input  mkc_hn_mem_beat_t         mem_all_r_q,
  input  logic [DATA_WIDTH-1:0]    mem_all_r_data_q,
  input  logic [POISON_W-1:0]      mem_all_r_poison_q
);

endmodule
