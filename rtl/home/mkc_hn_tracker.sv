// Home, bridge write and eviction trackers, one state machine each, with their timeouts.
module mkc_hn_tracker
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned DATA_WIDTH        = 512,
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  localparam int unsigned NUM_TRACKERS     = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS,
  localparam int unsigned POISON_W         = DATA_WIDTH / 64
) (
  input  logic                    clk,
  input  logic                    rst_n,

  // PIPELINE
  input  mkc_hn_alloc_t           pl_tk_alloc,
  input  mkc_hn_load_t            pl_tk_load,
  output mkc_hn_sf_write_t        tk_pl_sf_write_q,
  input  logic                    pl_tk_sf_write_ready_q,
  output logic [NUM_TRACKERS-1:0] tk_all_free,
  input  mkc_line_addr_t          pl_all_line_q [NUM_TRACKERS],

  // INGRESS
  input  mkc_hn_ack_t             in_tk_ack,
  input  logic                    in_tk_link_abort,
  output logic                    tk_in_link_clean,
  output logic [NUM_TRACKERS-1:0] tk_in_answered_q,
  output logic [NUM_TRACKERS-1:0] tk_in_data_expected_q,
  output logic [NUM_TRACKERS-1:0] tk_in_ack_expected_q,

  // SNOOP UNIT
  input  mkc_hn_snoop_done_t      sn_tk_done,
  input  mkc_hn_presence_t        sn_tk_pending_q [NUM_TRACKERS],  // responses or data missing

  // DATA BUFFER
  input  mkc_hn_dbuf_written_t    dt_all_written,

  // MEMORY PORT
  output mkc_hn_mem_command_t     tk_mem_command_q,  // held until taken
  input  logic                    mem_tk_ready,
  input  mkc_hn_mem_done_t        mem_tk_read_done,  // last R beat, worst status of the burst
  input  mkc_hn_mem_done_t        mem_tk_write_done,
  input  mkc_hn_mem_beat_t        mem_all_r_q,
  input  logic [POISON_W-1:0]     mem_all_r_poison_q,

  // EGRESS
  output mkc_hn_tx_want_t         tk_all_want_q [NUM_TRACKERS],
  input  logic [NUM_TRACKERS-1:0] eg_tk_grant_sent,
  input  logic [NUM_TRACKERS-1:0] eg_tk_completion_sent,
  input  logic [NUM_TRACKERS-1:0] eg_tk_data_sent,   // one flit

  // REGISTERS
  input  logic [TIMEOUT_W-1:0]    rg_tk_snoop_timeout,
  input  logic [TIMEOUT_W-1:0]    rg_tk_mem_timeout,
  input  logic [TIMEOUT_W-1:0]    rg_tk_req_timeout,
  output mkc_hn_err_event_t       tk_rg_err [TK_ERR_PORTS]
);

endmodule
