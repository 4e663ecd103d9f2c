// Home data buffer: SECDED line store with byte masks and poison, one row write and one read.
module mkc_hn_data
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned DATA_WIDTH        = 512,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  localparam int unsigned STRB_W           = DATA_WIDTH / 8,
  localparam int unsigned POISON_W         = DATA_WIDTH / 64
) (
  input  logic                  clk,
  input  logic                  rst_n,

  // INGRESS WRITES
  input  mkc_hn_dbuf_write_t    in_dt_write,
  input  logic [DATA_WIDTH-1:0] in_dt_write_data,
  input  logic [STRB_W-1:0]     in_dt_write_mask,
  input  logic [POISON_W-1:0]   in_dt_write_poison,
  output logic                  dt_in_write_ready,  // low while a memory R beat takes the port

  // MEMORY R WRITES
  input  mkc_hn_mem_beat_t      mem_all_r_q,        // always written, never waits
  input  logic [DATA_WIDTH-1:0] mem_all_r_data_q,
  input  logic [POISON_W-1:0]   mem_all_r_poison_q,

  // WRITE EVENTS
  output mkc_hn_dbuf_written_t  dt_all_written,     // in the cycle of the write

  // EGRESS READS
  input  mkc_hn_dbuf_read_t     eg_dt_read,
  output logic                  dt_eg_read_ready,
  output mkc_hn_dbuf_response_t dt_eg_response_q,
  output logic [DATA_WIDTH-1:0] dt_eg_data_q,
  output logic [POISON_W-1:0]   dt_eg_poison_q,

  // MEMORY READS
  input  mkc_hn_dbuf_read_t     mem_dt_read,
  output logic                  dt_mem_read_ready,
  output mkc_hn_dbuf_response_t dt_mem_response_q,
  output logic [DATA_WIDTH-1:0] dt_mem_data_q,
  output logic [STRB_W-1:0]     dt_mem_mask_q,
  output logic [POISON_W-1:0]   dt_mem_poison_q,

  // ERRORS
  output mkc_hn_err_event_t     dt_rg_err [DT_ERR_PORTS]
);

endmodule
