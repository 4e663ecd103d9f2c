// Home request pipeline: hazard CAM and wait chains, snoop filter banks, lookup, decide and update.
module mkc_hn_pipeline
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  parameter int unsigned SF_SETS           = 1024,
  parameter int unsigned SF_WAYS           = 8,
  localparam int unsigned NUM_TRACKERS     = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS
) (
  input  logic                    clk,
  input  logic                    rst_n,

  // INGRESS
  input  mkc_hn_request_t         in_pl_request_q,
  output logic                    pl_in_ready_q,      // low when a waiter takes the slot
  output logic                    pl_in_init_done_q,  // every way written invalid after reset

  // TRACKERS
  output mkc_hn_alloc_t           pl_tk_alloc,        // hazard stage
  output mkc_hn_load_t            pl_tk_load,         // decide stage
  input  mkc_hn_sf_write_t        tk_pl_sf_write_q,
  output logic                    pl_tk_sf_write_ready_q,
  input  logic [NUM_TRACKERS-1:0] tk_all_free,        // transaction ended, next waiter goes
  output mkc_line_addr_t          pl_all_line_q [NUM_TRACKERS],

  // SNOOP UNIT
  output mkc_hn_snoop_request_t   pl_sn_snoop,        // decide stage, with the load
  input  logic                    sn_pl_ready_q,      // room in every snoop queue

  // ERRORS
  output mkc_hn_err_event_t       pl_rg_err [PL_ERR_PORTS]
);

endmodule
