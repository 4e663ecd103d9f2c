// Types and inter-unit signal groups of the home node.
package mkc_home_pkg;
  import mkc_fabric_pkg::*;

  // LIMITS
  localparam int unsigned MAX_CPU_PORTS = 8;
  localparam int unsigned MAX_PORTS = MAX_CPU_PORTS + 1;
  localparam int unsigned PORT_W = $clog2(MAX_PORTS);
  localparam int unsigned MAX_HOME_TRACKERS = 128;
  localparam int unsigned MAX_IO_WRITE_TRACKERS = 128;
  localparam int unsigned MAX_EVICT_TRACKERS = 4;
  localparam int unsigned MAX_KIND_TRACKERS =
      (MAX_HOME_TRACKERS > MAX_IO_WRITE_TRACKERS) ?
      ((MAX_HOME_TRACKERS > MAX_EVICT_TRACKERS) ? MAX_HOME_TRACKERS : MAX_EVICT_TRACKERS) :
      ((MAX_IO_WRITE_TRACKERS > MAX_EVICT_TRACKERS) ? MAX_IO_WRITE_TRACKERS : MAX_EVICT_TRACKERS);
  localparam int unsigned TRACKER_INDEX_W = $clog2(MAX_KIND_TRACKERS);  // index inside one kind
  localparam int unsigned MAX_SF_SETS = 2048;
  localparam int unsigned MAX_SF_WAYS = 16;
  localparam int unsigned SF_SET_W = $clog2(MAX_SF_SETS);
  localparam int unsigned SF_WAY_W = $clog2(MAX_SF_WAYS);
  localparam int unsigned SF_BANKS = 4;  // banks by the two low set bits
  localparam int unsigned SF_BANK_W = 2;
  localparam int unsigned SF_QUEUE_DEPTH = 12;  // update writes waiting per bank
  localparam int unsigned SNOOP_QUEUE_DEPTH = 8;  // snoops waiting per CPU port

  // CREDITS
  // Credits the home hands out per RX channel of each port, and so the depth of its RX queues.
  localparam int unsigned RX_REQ_CREDITS = 8;  // per request lane
  localparam int unsigned RX_RSP_CREDITS = 8;
  localparam int unsigned RX_DAT_CREDITS = 8;
  localparam int unsigned CREDIT_W = 8;

  // MEMORY PORT
  localparam int unsigned MEM_ID_W = HN_ID_W;
  localparam int unsigned MEM_ADDR_W = ADDR_W;
  localparam int unsigned MEM_LEN_W = 8;

  // REGISTERS AND ERRORS
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned TIMEOUT_W = 16;  // phase timeout, in ticks
  localparam int unsigned TICK_SHIFT = 8;  // one timeout tick is 256 cycles
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned LOG_DEPTH = 16;

  // PORT NUMBERS
  // CPU port p is port p and owns presence bit p. Per-port arrays hold the I/O port last, at
  // index NUM_CPU_PORTS.
  typedef logic [PORT_W-1:0] mkc_hn_port_t;
  localparam mkc_hn_port_t IO_PORT = 4'd8;
  localparam mkc_hn_port_t MEMORY_PORT = 4'd9;  // error records only
  localparam mkc_hn_port_t NO_PORT = 4'd15;  // eviction trackers

  typedef logic [MAX_CPU_PORTS-1:0] mkc_hn_presence_t;

  // TRACKER IDENTITY
  // The same nine bits name a tracker in snoops, snoop responses and memory AXI IDs.
  typedef enum logic [1:0] {
    HN_KIND_HOME     = 2'd0,
    HN_KIND_IO_WRITE = 2'd1,
    HN_KIND_EVICT    = 2'd2
  } mkc_hn_kind_e;

  typedef logic [TRACKER_INDEX_W-1:0] mkc_hn_index_t;

  typedef struct packed {
    mkc_hn_kind_e  kind;
    mkc_hn_index_t index;
  } mkc_hn_tracker_t;

  // Inside the home, per-tracker vectors run over every tracker: home trackers first, then
  // bridge write trackers, then eviction trackers.
  function automatic int unsigned mkc_hn_flat(mkc_hn_tracker_t tracker, int unsigned home_trackers,
                                              int unsigned io_write_trackers);
    case (tracker.kind)
      HN_KIND_HOME:     return int'(tracker.index);
      HN_KIND_IO_WRITE: return home_trackers + int'(tracker.index);
      default:          return home_trackers + io_write_trackers + int'(tracker.index);
    endcase
  endfunction

  // REQUESTS
  typedef enum logic [3:0] {
    HN_OP_READ_SHARED     = 4'd0,
    HN_OP_READ_UNIQUE     = 4'd1,
    HN_OP_CLEAN_UNIQUE    = 4'd2,
    HN_OP_WRITE_BACK      = 4'd3,
    HN_OP_EVICT           = 4'd4,
    HN_OP_RD_SNAPSHOT     = 4'd5,
    HN_OP_RD_NOSNOOP      = 4'd6,
    HN_OP_WR_FULL         = 4'd7,
    HN_OP_WR_PARTIAL      = 4'd8,
    HN_OP_WR_NOSNOOP      = 4'd9,
    HN_OP_BACK_INVALIDATE = 4'd10   // eviction tracker
  } mkc_hn_op_e;

  // ingress to pipeline, one per cycle, with its tracker already taken
  typedef struct packed {
    logic            valid;
    mkc_hn_tracker_t id;
    mkc_hn_op_e      op;
    mkc_hn_port_t    port;
    mkc_tag_t        tag;
    mkc_line_addr_t  line_addr;
  } mkc_hn_request_t;

  // SNOOP FILTER ENTRY
  // The tag field is as wide as the smallest set count needs. A bank stores only its low
  // LINE_ADDR_W - log2(SF_SETS) bits.
  localparam int unsigned SF_TAG_W = LINE_ADDR_W - SF_BANK_W;
  localparam int unsigned SF_CHECK_W = CHECK_W;  // one SECDED code word per entry

  typedef struct packed {
    logic             valid;
    logic             exclusive;
    mkc_hn_presence_t presence;
    logic [SF_TAG_W-1:0] tag;
  } mkc_hn_sf_entry_t;

  typedef logic [SF_SET_W-1:0] mkc_hn_set_t;
  typedef logic [SF_WAY_W-1:0] mkc_hn_way_t;

  // PIPELINE STAGE RECORDS
  // hazard, read, correct, compare and decide stages carry this context
  typedef struct packed {
    logic            valid;
    mkc_hn_tracker_t id;
    mkc_hn_op_e      op;
    mkc_hn_port_t    port;
    mkc_line_addr_t  line_addr;
    logic            reentry;    // released waiter or a request sent back behind its waiter
  } mkc_hn_pl_context_t;

  // compare stage result, registered into decide
  typedef struct packed {
    logic        hit;
    mkc_hn_way_t hit_way;
    logic        free_found;     // an invalid way that no tracker holds
    mkc_hn_way_t free_way;
    logic        victim_found;   // oldest valid way with no hold and no transaction on its line
    mkc_hn_way_t victim_way;
    logic        corrected;      // a way of the set was corrected and needs writing back
    logic        uncorrectable;  // a way of the set read as invalid after a double-bit error
  } mkc_hn_pl_match_t;

  // SNOOPS
  typedef struct packed {
    logic             valid;
    mkc_chi_rxreq_e   kind;      // SnpShared, SnpUnique or SnpOnce
    mkc_hn_tracker_t  id;        // requester, or the eviction tracker of a victim
    mkc_hn_presence_t targets;
    logic             exclusive;  // the one target is the unique owner
    mkc_line_addr_t   line_addr;
  } mkc_hn_snoop_request_t;

  // snoop unit to ingress, per tracker, the agent whose snoop data may arrive now
  typedef struct packed {
    logic         valid;
    mkc_hn_port_t port;
  } mkc_hn_snoop_expect_t;

  // snoop unit to egress, one per CPU port
  typedef struct packed {
    logic            valid;
    mkc_chi_rxreq_e  kind;
    mkc_hn_tracker_t id;
    mkc_line_addr_t  line_addr;
  } mkc_hn_snoop_message_t;

  // ingress to snoop unit, one per CPU port
  typedef struct packed {
    logic            valid;
    mkc_hn_tracker_t id;
    logic            shared;     // the agent keeps S
    logic            data;       // snoop data follows
  } mkc_hn_snoop_response_t;

  // snoop unit to trackers, once every response and its data are in
  typedef struct packed {
    logic             valid;
    mkc_hn_tracker_t  id;
    logic             dirty;     // snoop data is in the tracker's line
    mkc_hn_presence_t kept;      // agents that answered with S
  } mkc_hn_snoop_done_t;

  // PIPELINE TO TRACKERS
  // hazard stage, one new request per cycle
  typedef struct packed {
    logic            valid;
    mkc_hn_tracker_t id;
    mkc_hn_op_e      op;
    mkc_hn_port_t    port;
    mkc_tag_t        tag;
    logic            waiting;    // joined the tail of the line's wait chain
  } mkc_hn_alloc_t;

  // decide stage, one per cycle, also starting the eviction tracker of a victim
  typedef struct packed {
    logic             valid;
    mkc_hn_tracker_t  id;
    logic             hit;
    mkc_hn_way_t      way;       // hit way, or the way for the new entry
    mkc_hn_sf_entry_t entry;     // corrected entry of a hit
    logic             victim;
    mkc_hn_index_t    evict_index;
    mkc_hn_sf_entry_t victim_entry;
  } mkc_hn_load_t;

  // trackers to pipeline, update writes into the bank queues
  typedef struct packed {
    logic             valid;
    mkc_hn_tracker_t  id;
    mkc_line_addr_t   line_addr;
    mkc_hn_way_t      way;
    logic             entry_valid;
    logic             exclusive;
    mkc_hn_presence_t presence;
  } mkc_hn_sf_write_t;

  // TRACKER STATES
  typedef enum logic [3:0] {
    HOME_IDLE       = 4'd0,
    HOME_WAIT_LINE  = 4'd1,   // behind another transaction on the line
    HOME_LOOKUP     = 4'd2,
    HOME_WAIT_EVICT = 4'd3,   // the victim's eviction tracker still holds the way
    HOME_SNOOP      = 4'd4,
    HOME_READ       = 4'd5,
    HOME_SEND       = 4'd6,   // data flits or completion to the requester
    HOME_WAIT_DATA  = 4'd7,   // WriteBack data after the grant
    HOME_WRITE      = 4'd8,   // memory write, waiting for B
    HOME_WAIT_ACK   = 4'd9,
    HOME_UPDATE     = 4'd10,  // snoop filter write not yet taken
    HOME_DRAIN      = 4'd11   // timed out, waiting for the missing responses
  } mkc_hn_home_state_e;

  typedef enum logic [3:0] {
    IOW_IDLE      = 4'd0,
    IOW_WAIT_LINE = 4'd1,
    IOW_LOOKUP    = 4'd2,
    IOW_SNOOP     = 4'd3,
    IOW_WAIT_DATA = 4'd4,
    IOW_UPDATE    = 4'd5,
    IOW_WAIT_ACK  = 4'd6,     // completion sent
    IOW_WRITE     = 4'd7,     // memory write after the acknowledge, waiting for B
    IOW_DRAIN     = 4'd8
  } mkc_hn_io_write_state_e;

  typedef enum logic [2:0] {
    EVICT_IDLE   = 3'd0,
    EVICT_SNOOP  = 3'd1,
    EVICT_WRITE  = 3'd2,      // dirty victim data to memory, waiting for B
    EVICT_UPDATE = 3'd3,      // victim way written invalid
    EVICT_DRAIN  = 3'd4
  } mkc_hn_evict_state_e;

  // ACKNOWLEDGES
  // bridge commit or abort, or a caching agent's completion acknowledge
  typedef struct packed {
    logic            valid;
    mkc_hn_tracker_t id;
    logic            commit;
  } mkc_hn_ack_t;

  // DATA BUFFER
  typedef enum logic {
    DBUF_OWN = 1'b0,          // the only line of a home or eviction tracker, a write's new line
    DBUF_OLD = 1'b1           // a bridge write's old line
  } mkc_hn_dbuf_line_e;

  typedef enum logic [1:0] {
    DATA_SRC_IO_WRITE   = 2'd0,
    DATA_SRC_WRITE_BACK = 2'd1,
    DATA_SRC_SNOOP      = 2'd2,
    DATA_SRC_MEMORY     = 2'd3
  } mkc_hn_data_source_e;

  // one row write per cycle, with data, byte mask and poison beside it
  typedef struct packed {
    logic                valid;
    mkc_hn_tracker_t     id;
    mkc_hn_dbuf_line_e   line;
    logic                beat;
    logic                last;
    mkc_hn_data_source_e source;
  } mkc_hn_dbuf_write_t;

  // every port data write, in the cycle it is written
  typedef struct packed {
    logic                valid;
    mkc_hn_tracker_t     id;
    mkc_hn_dbuf_line_e   line;
    logic                last;
    mkc_hn_data_source_e source;
    logic                poison;     // any chunk of the row poisoned
  } mkc_hn_dbuf_written_t;

  // one row read per cycle, a merge taking two
  typedef struct packed {
    logic              valid;
    mkc_hn_tracker_t   id;
    mkc_hn_dbuf_line_e line;
    logic              merge;
    logic              beat;
  } mkc_hn_dbuf_read_t;

  // read data in request order, with data, byte mask and poison beside it
  typedef struct packed {
    logic            valid;
    mkc_hn_tracker_t id;
    logic            beat;
    logic            uncorrectable;  // a chunk left with poison after a double-bit error
  } mkc_hn_dbuf_response_t;

  // MEMORY PORT
  typedef struct packed {
    logic              valid;
    mkc_hn_tracker_t   id;
    logic              write;
    mkc_line_addr_t    line_addr;
    mkc_hn_dbuf_line_e line;      // row of the write data
    logic              merge;     // new bytes over the dirty old line
    logic              partial;   // WSTRB from the byte mask
  } mkc_hn_mem_command_t;

  typedef struct packed {
    logic            valid;
    mkc_hn_tracker_t id;
    logic            beat;
    logic            last;
    mkc_fab_status_e status;
  } mkc_hn_mem_beat_t;

  typedef struct packed {
    logic            valid;
    mkc_hn_tracker_t id;
    mkc_fab_status_e status;
  } mkc_hn_mem_done_t;

  // EGRESS
  // what each tracker wants sent to its requester
  typedef struct packed {
    logic            grant;         // data-buffer grant on the request channel
    logic            completion;
    mkc_fab_status_e completion_status;
    logic            data;          // next flit from the buffer
    logic            data_bypass;   // next flit from memory R when it arrives
    logic            data_beat;
    mkc_fab_status_e data_status;
    mkc_chi_state_e  data_state;
    mkc_hn_port_t    port;
    mkc_tag_t        tag;
  } mkc_hn_tx_want_t;

  // ingress to egress, one per port
  typedef struct packed {
    logic     valid;
    mkc_tag_t tag;
  } mkc_hn_retry_t;

  // ERROR EVENTS
  typedef enum logic [3:0] {
    ERR_MEM_READ    = 4'd0,
    ERR_MEM_WRITE   = 4'd1,
    ERR_DBUF_DED    = 4'd2,
    ERR_REQ_TIMEOUT = 4'd3,
    ERR_PROTOCOL    = 4'd4,
    ERR_MEM_TIMEOUT = 4'd5,
    ERR_SNP_TIMEOUT = 4'd6,
    ERR_SF_DED      = 4'd7,
    EVT_SF_SEC      = 4'd8,
    EVT_DBUF_SEC    = 4'd9,
    EVT_MEM_POISON  = 4'd10,
    EVT_DATA_POISON = 4'd11
  } mkc_hn_err_type_e;

  localparam int unsigned NUM_ERR_TYPES = 12;
  localparam int unsigned INT_OVERFLOW_BIT = 15;
  localparam logic [15:0] IRQ_BITS = 16'h8F1F;
  localparam logic [15:0] IRQ_FATAL_BITS = 16'h00E0;

  localparam int unsigned IN_ERR_PORTS = 2;  // unexpected message, poisoned line received
  localparam int unsigned PL_ERR_PORTS = 2;  // corrected and uncorrectable entry
  localparam int unsigned TK_ERR_PORTS = 4;  // failing R, failing B, poisoned R, timeout
  localparam int unsigned SN_ERR_PORTS = MAX_CPU_PORTS;  // unexpected snoop response, per port
  localparam int unsigned DT_ERR_PORTS = 2;  // corrected and uncorrectable row
  localparam int unsigned MEM_ERR_PORTS = 2;  // R and B with no burst outstanding

  // An event with from_tracker set takes its port, tag and line from the tracker named by
  // id when it is logged, because the data buffer knows only the tracker.
  typedef struct packed {
    logic             valid;
    mkc_hn_err_type_e kind;
    logic             from_tracker;
    mkc_hn_port_t     port;
    logic             tag_valid;
    mkc_tag_t         tag;
    logic             id_valid;
    mkc_hn_tracker_t  id;
    logic             line_valid;
    mkc_line_addr_t   line_addr;
    logic             set_valid;
    mkc_hn_set_t      set;
    mkc_hn_way_t      way;
    mkc_hn_presence_t agents;    // snoop timeout, agents whose response is missing
    logic             answered;  // timeout after the requester had its answer
  } mkc_hn_err_event_t;

  typedef struct packed {
    mkc_hn_err_type_e kind;
    mkc_hn_port_t     port;
    logic             tag_valid;
    mkc_tag_t         tag;
    logic             id_valid;
    mkc_hn_tracker_t  id;
    logic             line_valid;
    mkc_line_addr_t   line_addr;
    logic             set_valid;
    mkc_hn_set_t      set;
    mkc_hn_way_t      way;
    mkc_hn_presence_t agents;
    logic             answered;
  } mkc_hn_err_record_t;

  // REGISTERS
  localparam logic [31:0] HOME_ID_VALUE = 32'h4D4B_4801;

  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_PARAM0 = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_PARAM1 = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_PARAM2 = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_INT_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_INT_MASK = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_INT_CLEAR = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_HEAD0 = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_HEAD1 = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_HEAD2 = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_HEAD3 = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_POP = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_OVERFLOW = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_COUNTER_BASE = 12'h040;  // one word per event type
  localparam logic [APB_ADDR_W-1:0] REG_SNOOP_TIMEOUT = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_MEM_TIMEOUT = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_REQ_TIMEOUT = 12'h088;

  localparam logic [15:0] INT_MASK_RESET = 16'h0F00;  // counted events
  localparam logic [TIMEOUT_W-1:0] SNOOP_TIMEOUT_RESET = 16'h0040;
  localparam logic [TIMEOUT_W-1:0] MEM_TIMEOUT_RESET = 16'h0040;
  localparam logic [TIMEOUT_W-1:0] REQ_TIMEOUT_RESET = 16'h0100;

endpackage
