// Error record of one event source, completed from the tracker the event names.
module mkc_hn_log_complete
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  localparam int unsigned NUM_TRACKERS     = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS
) (
  input  mkc_hn_err_event_t  event_in,
  input  mkc_line_addr_t     pl_all_line_q [NUM_TRACKERS],
  input  mkc_hn_tx_want_t    tk_all_want_q [NUM_TRACKERS],
  output mkc_hn_err_record_t record_out
);

  // TRACKER SELECT
  // A one-hot select over every tracker, empty when the identity names no tracker of this size.
  function automatic mkc_hn_tracker_t identity(int unsigned flat);
    mkc_hn_tracker_t id;
    if (flat < HOME_TRACKERS) begin
      id.kind  = HN_KIND_HOME;
      id.index = mkc_hn_index_t'(flat);
    end else if (flat < HOME_TRACKERS + IO_WRITE_TRACKERS) begin
      id.kind  = HN_KIND_IO_WRITE;
      id.index = mkc_hn_index_t'(flat - HOME_TRACKERS);
    end else begin
      id.kind  = HN_KIND_EVICT;
      id.index = mkc_hn_index_t'(flat - HOME_TRACKERS - IO_WRITE_TRACKERS);
    end
    return id;
  endfunction

  logic [NUM_TRACKERS-1:0] select;
  logic                    known;

  for (genvar t = 0; t < NUM_TRACKERS; t++) begin : g_select
    assign select[t] = (event_in.id == identity(t));
  end

  assign known = |select;

  // TRACKER LOOKUP
  mkc_line_addr_t          line;
  mkc_hn_port_t            port;
  mkc_tag_t                tag;
  logic [NUM_TRACKERS-1:0] unused_want;
  logic                    unused_valid;

  always_comb begin
    line = '0;
    port = '0;
    tag  = '0;
    for (int unsigned t = 0; t < NUM_TRACKERS; t++) begin
      line |= pl_all_line_q[t] & {LINE_ADDR_W{select[t]}};
      port |= tk_all_want_q[t].port & {PORT_W{select[t]}};
      tag |= tk_all_want_q[t].tag & {TAG_W{select[t]}};
    end
  end

  for (genvar t = 0; t < NUM_TRACKERS; t++) begin : g_unused
    assign unused_want[t] = ^tk_all_want_q[t];
  end

  assign unused_valid = event_in.valid;

  // RECORD
  // The tracker's line, and its requester's port and tag when the source left the tag invalid.
  always_comb begin
    record_out.kind       = event_in.kind;
    record_out.port       = event_in.port;
    record_out.tag_valid  = event_in.tag_valid;
    record_out.tag        = event_in.tag;
    record_out.id_valid   = event_in.id_valid;
    record_out.id         = event_in.id;
    record_out.line_valid = event_in.line_valid;
    record_out.line_addr  = event_in.line_addr;
    record_out.set_valid  = event_in.set_valid;
    record_out.set        = event_in.set;
    record_out.way        = event_in.way;
    record_out.agents     = event_in.agents;
    record_out.answered   = event_in.answered;
    if (event_in.from_tracker && known) begin
      record_out.id_valid   = 1'b1;
      record_out.line_valid = 1'b1;
      record_out.line_addr  = line;
      if (!event_in.tag_valid) begin
        record_out.port      = port;
        record_out.tag_valid = (port != NO_PORT);
        record_out.tag       = tag;
      end
    end
  end

endmodule
