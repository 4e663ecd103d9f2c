// Records private to the ingress and its sub-units.
package mkc_hn_ingress_pkg;
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;

  // SIZES
  localparam int unsigned RESEND_SLOTS = 4;  // grants a port may have out before resending
  localparam int unsigned SNOOP_SETTLE = 2;  // cycles for a snoop response to set its expectation

  // what the ingress sees of one tracker
  typedef struct packed {
    logic         allocated;      // busy with a transaction that the ingress gave it
    logic         settled;        // the tracker has cleared the flags of its last transaction
    mkc_hn_port_t port;
    mkc_tag_t     tag;
    logic         answered;
    logic         ack_expected;
    logic         data_expected;
  } mkc_hn_in_status_t;

  // one request at the head of a request lane
  typedef struct packed {
    mkc_hn_op_e     op;
    logic           reserved;     // resend on a granted credit
    logic           bad;          // undefined opcode, or a write tag out of range
    mkc_tag_t       tag;
    mkc_line_addr_t line_addr;
  } mkc_hn_in_request_t;

  // one message of a response channel
  typedef struct packed {
    logic       ack;              // completion acknowledge, else snoop response
    logic       commit;
    logic       shared;
    logic       data;
    mkc_hn_id_t id;               // acknowledge: the tag in the low bits
  } mkc_hn_in_response_t;

  // one data flit header; data, mask and poison ride beside it
  typedef struct packed {
    logic       snoop;            // snoop data, naming a tracker
    mkc_hn_id_t id;               // otherwise the tag in the low bits
    logic       beat;
    logic       last;
  } mkc_hn_in_data_t;

  // TRACKER NUMBERS
  function automatic mkc_hn_tracker_t mkc_hn_in_identity(
      int unsigned flat, int unsigned home_trackers, int unsigned io_write_trackers);
    mkc_hn_tracker_t id;
    if (flat < home_trackers) begin
      id.kind  = HN_KIND_HOME;
      id.index = mkc_hn_index_t'(flat);
    end else if (flat < home_trackers + io_write_trackers) begin
      id.kind  = HN_KIND_IO_WRITE;
      id.index = mkc_hn_index_t'(flat - home_trackers);
    end else begin
      id.kind  = HN_KIND_EVICT;
      id.index = mkc_hn_index_t'(flat - home_trackers - io_write_trackers);
    end
    return id;
  endfunction

  // a tracker that a message may name
  function automatic logic mkc_hn_in_known(mkc_hn_id_t raw, int unsigned home_trackers,
                                           int unsigned io_write_trackers,
                                           int unsigned evict_trackers);
    mkc_hn_tracker_t id;
    id = mkc_hn_tracker_t'(raw);
    case (id.kind)
      HN_KIND_HOME:     return int'(id.index) < home_trackers;
      HN_KIND_IO_WRITE: return int'(id.index) < io_write_trackers;
      HN_KIND_EVICT:    return int'(id.index) < evict_trackers;
      default:          return 1'b0;
    endcase
  endfunction

endpackage
