// Home APB4 registers, error log, counters and interrupts.
module mkc_hn_regs
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned DATA_WIDTH        = 512,
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned IO_WRITE_TAGS     = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  parameter int unsigned SF_SETS           = 1024,
  parameter int unsigned SF_WAYS           = 8,
  parameter int unsigned NUM_SLICES        = 8,
  localparam int unsigned NUM_TRACKERS     = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic [SLICE_W-1:0]    slice_id,

  // APB4
  input  logic                  apb_psel,
  input  logic                  apb_penable,
  input  logic                  apb_pwrite,
  input  logic [APB_ADDR_W-1:0] apb_paddr,
  input  logic [31:0]           apb_pwdata,
  input  logic [3:0]            apb_pstrb,
  input  logic [2:0]            apb_pprot,
  output logic                  apb_pready,
  output logic [31:0]           apb_prdata,
  output logic                  apb_pslverr,

  // INTERRUPTS
  output logic                  irq,
  output logic                  irq_fatal,

  // CONFIGURATION
  output logic [TIMEOUT_W-1:0]  rg_tk_snoop_timeout,
  output logic [TIMEOUT_W-1:0]  rg_tk_mem_timeout,
  output logic [TIMEOUT_W-1:0]  rg_tk_req_timeout,

  // ERROR EVENTS
  input  mkc_hn_err_event_t     in_rg_err [IN_ERR_PORTS],
  input  mkc_hn_err_event_t     pl_rg_err [PL_ERR_PORTS],
  input  mkc_hn_err_event_t     tk_rg_err [TK_ERR_PORTS],
  input  mkc_hn_err_event_t     sn_rg_err [SN_ERR_PORTS],
  input  mkc_hn_err_event_t     dt_rg_err [DT_ERR_PORTS],
  input  mkc_hn_err_event_t     mem_rg_err [MEM_ERR_PORTS],
  input  mkc_line_addr_t        pl_all_line_q [NUM_TRACKERS],  // for events naming a tracker
  input  mkc_hn_tx_want_t       tk_all_want_q [NUM_TRACKERS]
);

endmodule
