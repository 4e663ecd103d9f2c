// Home memory port: AXI4 master with the tracker as ID, one line per burst.
module mkc_hn_memory
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned DATA_WIDTH = 512,
  localparam int unsigned STRB_W    = DATA_WIDTH / 8,
  localparam int unsigned POISON_W  = DATA_WIDTH / 64
) (
  input  logic                  clk,
  input  logic                  rst_n,

  // AXI WRITE ADDRESS
  output logic                  mem_awvalid,
  input  logic                  mem_awready,
  output logic [MEM_ID_W-1:0]   mem_awid,
  output logic [MEM_ADDR_W-1:0] mem_awaddr,
  output logic [MEM_LEN_W-1:0]  mem_awlen,
  output logic [2:0]            mem_awsize,
  output logic [1:0]            mem_awburst,

  // AXI WRITE DATA
  output logic                  mem_wvalid,
  input  logic                  mem_wready,
  output logic [DATA_WIDTH-1:0] mem_wdata,
  output logic [STRB_W-1:0]     mem_wstrb,
  output logic                  mem_wlast,
  output logic [POISON_W-1:0]   mem_wuser,  // poison per 8 bytes

  // AXI WRITE RESPONSE
  input  logic                  mem_bvalid,
  output logic                  mem_bready,
  input  logic [MEM_ID_W-1:0]   mem_bid,
  input  logic [1:0]            mem_bresp,

  // AXI READ ADDRESS
  output logic                  mem_arvalid,
  input  logic                  mem_arready,
  output logic [MEM_ID_W-1:0]   mem_arid,
  output logic [MEM_ADDR_W-1:0] mem_araddr,
  output logic [MEM_LEN_W-1:0]  mem_arlen,
  output logic [2:0]            mem_arsize,
  output logic [1:0]            mem_arburst,

  // AXI READ DATA
  input  logic                  mem_rvalid,
  output logic                  mem_rready,
  input  logic [MEM_ID_W-1:0]   mem_rid,
  input  logic [DATA_WIDTH-1:0] mem_rdata,
  input  logic [1:0]            mem_rresp,
  input  logic                  mem_rlast,
  input  logic [POISON_W-1:0]   mem_ruser,

  // TRACKERS
  input  mkc_hn_mem_command_t   tk_mem_command_q,
  output logic                  mem_tk_ready,
  output mkc_hn_mem_done_t      mem_tk_read_done,
  output mkc_hn_mem_done_t      mem_tk_write_done,

  // R BEATS TO THE DATA BUFFER AND EGRESS
  output mkc_hn_mem_beat_t      mem_all_r_q,
  output logic [DATA_WIDTH-1:0] mem_all_r_data_q,
  output logic [POISON_W-1:0]   mem_all_r_poison_q,

  // DATA BUFFER READS
  output mkc_hn_dbuf_read_t     mem_dt_read,
  input  logic                  dt_mem_read_ready,
  input  mkc_hn_dbuf_response_t dt_mem_response_q,
  input  logic [DATA_WIDTH-1:0] dt_mem_data_q,
  input  logic [STRB_W-1:0]     dt_mem_mask_q,
  input  logic [POISON_W-1:0]   dt_mem_poison_q,

  // ERRORS
  output mkc_hn_err_event_t     mem_rg_err [MEM_ERR_PORTS]
);

endmodule
