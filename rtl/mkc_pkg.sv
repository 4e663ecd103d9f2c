// Types and inter-unit signal groups of the bridge.
package mkc_pkg;
  import mkc_fabric_pkg::*;

  // FIXED WIDTHS
  localparam int unsigned ID_W = 10;
  localparam int unsigned STREAM_W = 5;
  localparam int unsigned MAX_STREAMS = 32;
  localparam int unsigned MAX_TRACKERS = 128;
  localparam int unsigned IDX_W = 7;  // tracker and burst index, any configuration
  localparam int unsigned AXUSER_W = 7;  // {no-snoop, relaxed, stream}
  localparam int unsigned LEN_W = 8;
  localparam int unsigned BEAT_CNT_W = 7;  // AXI beats inside one line op, up to 64
  localparam int unsigned CREDIT_W = 8;
  localparam int unsigned RX_CREDITS = 8;  // credits the bridge hands out per RX channel
  localparam int unsigned TIMEOUT_W = 16;  // per-stream timeout, in ticks
  localparam int unsigned TICK_SHIFT = 8;  // one timeout tick is 256 cycles
  localparam int unsigned ERR_COUNT_W = 16;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned FENCE_DEPTH = 32;  // strict read bursts waiting on writes
  localparam int unsigned AW_AHEAD_W = 2;  // AWs an AR can find in the two-entry AW skid buffer
  localparam int unsigned WBUF_RD_LAT = 3;  // write buffer read request to decoded data
  localparam int unsigned APB_ADDR_W = 12;

  // AXI USER LAYOUT
  localparam int unsigned AXUSER_STREAM_LSB = 0;
  localparam int unsigned AXUSER_RO_BIT = 5;
  localparam int unsigned AXUSER_NS_BIT = 6;

  typedef logic [STREAM_W-1:0] mkc_stream_t;
  typedef logic [ID_W-1:0] mkc_axi_id_t;
  typedef logic [IDX_W-1:0] mkc_idx_t;

  typedef enum logic [1:0] {
    AXI_BURST_FIXED = 2'd0,
    AXI_BURST_INCR  = 2'd1,
    AXI_BURST_WRAP  = 2'd2
  } mkc_axi_burst_e;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'd0,
    AXI_RESP_EXOKAY = 2'd1,
    AXI_RESP_SLVERR = 2'd2,
    AXI_RESP_DECERR = 2'd3
  } mkc_axi_resp_e;

  // STREAM STATE
  typedef enum logic [1:0] {
    STREAM_NORMAL    = 2'd0,
    STREAM_CONTAINED = 2'd1,
    STREAM_DRAINING  = 2'd2
  } mkc_stream_state_e;

  // ERROR EVENTS
  typedef enum logic [3:0] {
    ERR_WR_CMP_DATA    = 4'd0,
    ERR_WR_CMP_NONDATA = 4'd1,
    ERR_WR_TIMEOUT     = 4'd2,
    ERR_WBUF_DED       = 4'd3,
    ERR_RD_DATA        = 4'd4,
    ERR_RD_POISON      = 4'd5,
    ERR_RBUF_DED       = 4'd6,
    ERR_RD_TIMEOUT     = 4'd7,
    ERR_PROTOCOL       = 4'd8,
    ERR_STREAM_RANGE   = 4'd9,
    EVT_WBUF_SEC       = 4'd10,
    EVT_RBUF_SEC       = 4'd11,
    EVT_DEV_POISON     = 4'd12
  } mkc_err_type_e;

  localparam int unsigned NUM_ERR_TYPES = 13;
  localparam int unsigned INT_OVERFLOW_BIT = 15;

  typedef struct packed {
    logic          valid;
    mkc_err_type_e kind;
    mkc_stream_t   stream;
    logic          tag_valid;
    logic          is_read;
    mkc_idx_t      tag;      // tracker index of the kind above
  } mkc_err_event_t;

  typedef struct packed {
    mkc_err_type_e  kind;
    mkc_stream_t    stream;
    logic           tag_valid;
    mkc_tag_t       tag;      // fabric tag
    mkc_line_addr_t line_addr;
  } mkc_err_record_t;

  // a write of the stream failed: completion error, buffer double-bit error or timeout
  typedef struct packed {
    logic          valid;
    mkc_idx_t      tag;
    mkc_stream_t   stream;
    mkc_err_type_e kind;
  } mkc_fail_t;

  localparam int unsigned FAIL_PORTS = 3;  // completion, data send, timeout
  localparam int unsigned FE_ERR_PORTS = 3;  // write buffer correction, device poison, stream range
  localparam int unsigned WT_ERR_PORTS = 1;  // unexpected completion
  localparam int unsigned RT_ERR_PORTS = 3;  // arriving data, R read, timeout
  localparam int unsigned FP_ERR_PORTS = 3;  // unexpected request, response and data message

  // abort broadcast from containment
  typedef struct packed {
    logic        valid;
    mkc_stream_t stream;
    mkc_idx_t    tag;       // the failing write
  } mkc_abort_t;

  // FRONT END TO TRACKERS AND ORDERING ENGINE
  typedef struct packed {
    logic        valid;
    mkc_idx_t    burst;
    mkc_axi_id_t id;
    mkc_stream_t stream;
    logic        relaxed;
    logic        nosnoop;
    logic        err;       // answered SLVERR without the fabric
    logic        b_late;    // B mode sampled at the AW handshake, 0 for a read
    logic [AW_AHEAD_W-1:0] aw_ahead;  // AWs handshaken no later than this AR, not yet passed on
  } mkc_burst_alloc_t;

  typedef struct packed {
    logic           valid;
    logic           has_tag;  // 0 for a line of a marked or failed burst
    mkc_idx_t       tag;
    mkc_line_addr_t line_addr;
    mkc_stream_t    stream;
    logic           relaxed;
    logic           nosnoop;
    mkc_idx_t       burst;
    logic           last;    // last line op of the burst
  } mkc_wr_alloc_t;

  typedef struct packed {
    logic     valid;
    logic     has_tag;
    mkc_idx_t tag;
    mkc_idx_t burst;
    logic     full;          // every byte of the line strobed
    logic     wlast;         // the line held the burst's WLAST beat
  } mkc_wline_t;

  typedef struct packed {
    logic                  valid;
    logic                  has_tag;
    mkc_idx_t              tag;
    mkc_line_addr_t        line_addr;
    mkc_stream_t           stream;
    logic                  nosnoop;
    mkc_idx_t              burst;
    logic                  last;
    logic                  first_row;     // row of the first beat, 0 at 512 bits
    logic [BEAT_CNT_W-1:0] beats_first;   // beats read from the first row
    logic [BEAT_CNT_W-1:0] beats_second;  // then from the other row
  } mkc_rd_alloc_t;

  typedef struct packed {
    logic     valid;
    mkc_idx_t burst;
    logic     err;           // aborted while fenced
  } mkc_burst_release_t;

  // TRACKERS, ORDERING ENGINE AND FABRIC PORT
  typedef struct packed {
    mkc_fab_op_e opcode;
    logic        relaxed;
  } mkc_req_info_t;

  typedef struct packed {
    logic     valid;
    mkc_idx_t tag;
  } mkc_idx_event_t;

  typedef struct packed {
    logic     valid;
    mkc_idx_t tag;
    logic     resend;
  } mkc_tag_event_t;

  typedef struct packed {
    logic     valid;
    mkc_idx_t tag;
    logic     ded;           // double-bit error in an enabled chunk
  } mkc_data_sent_t;

  typedef struct packed {
    logic     valid;
    mkc_idx_t tag;
    logic     commit;
  } mkc_ack_t;

  // decoded home messages, tag already split into kind and index
  typedef struct packed {
    logic           valid;
    mkc_fab_rxreq_e kind;
    logic           is_read;
    mkc_idx_t       tag;
    mkc_slice_t     slice;
  } mkc_rx_req_t;

  typedef struct packed {
    logic            valid;
    mkc_fab_rxrsp_e  kind;
    mkc_fab_status_e status;
    logic            is_read;
    mkc_idx_t        tag;
    mkc_slice_t      slice;
  } mkc_rx_rsp_t;

  typedef struct packed {
    logic            valid;
    mkc_idx_t        tag;    // read tracker index
    logic            beat;
    mkc_fab_status_e status;
  } mkc_rx_dat_t;

  // REGISTERS
  localparam logic [31:0] MKC_ID_VALUE = 32'h4D4B_4301;

  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_PARAM0 = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_PARAM1 = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_INT_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_INT_MASK = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_INT_CLEAR = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_HEAD0 = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_HEAD1 = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_HEAD2 = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_POP = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_OVERFLOW = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_COUNTER_BASE = 12'h040;  // one word per error type
  localparam logic [APB_ADDR_W-1:0] REG_STREAM_BASE = 12'h100;  // 32 bytes per stream
  localparam int unsigned STREAM_STRIDE = 32;
  localparam logic [4:0] SREG_CTRL = 5'h00;
  localparam logic [4:0] SREG_TIMEOUT = 5'h04;
  localparam logic [4:0] SREG_STATUS = 5'h08;
  localparam logic [4:0] SREG_ERR_COUNT = 5'h0C;
  localparam logic [4:0] SREG_CMD = 5'h10;

  localparam logic [15:0] INT_MASK_RESET = 16'h1C00;  // corrected errors and device poison
  localparam logic [TIMEOUT_W-1:0] TIMEOUT_RESET = 16'd64;

  typedef struct packed {
    logic [MAX_STREAMS-1:0] drain;
    logic [MAX_STREAMS-1:0] reenable;
    logic                   log_pop;
    logic [15:0]            int_clear;
  } mkc_reg_cmd_t;

endpackage
