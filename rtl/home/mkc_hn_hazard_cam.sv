// Line, wait chain, way record and hold of every tracker, with the release pick.
module mkc_hn_hazard_cam
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  parameter int unsigned SF_SETS           = 1024,
  parameter int unsigned SF_WAYS           = 8,
  localparam int unsigned NUM_TRACKERS     = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS,
  localparam int unsigned FLAT_W           = $clog2(NUM_TRACKERS),
  localparam int unsigned SET_BITS         = $clog2(SF_SETS)
) (
  input  logic                    clk,
  input  logic                    rst_n,

  // HAZARD STAGE
  input  logic                    h_live,          // the hazard item moves on and is not freed
  input  logic                    h_new,
  input  logic [FLAT_W-1:0]       h_flat,
  input  mkc_line_addr_t          h_line,
  input  mkc_hn_op_e              h_op,
  input  mkc_hn_port_t            h_port,
  output logic                    h_wait,          // joins the tail of the line's chain

  // COMPARE STAGE
  input  logic                    c_capture,       // correct stage item moves to compare
  input  mkc_line_addr_t          c_line,
  output logic [SF_WAYS-1:0]      m_hold_mask,     // ways of the compare item's set
  output logic [SF_WAYS-1:0]      m_record_mask,
  input  logic                    m_capture,       // compare stage item moves to decide
  input  logic                    m_valid,
  input  mkc_line_addr_t          m_line,

  // DECIDE STAGE
  input  logic                    d_fire,
  input  logic                    d_done,          // d_fire, or an orphan of a freed tracker
  input  logic [FLAT_W-1:0]       d_flat,
  input  logic                    d_give_up,
  input  logic                    d_record,        // the line occupies d_way
  input  logic                    d_line_record,   // the same for the entries on the line
  input  logic                    d_hold,          // the tracker will write d_way
  input  mkc_hn_way_t             d_way,
  input  logic                    d_evict,         // an eviction tracker takes the victim line
  input  logic [FLAT_W-1:0]       d_evict_flat,
  input  mkc_line_addr_t          d_evict_line,
  input  mkc_line_addr_t          d_line,

  // TRACKERS
  input  logic [NUM_TRACKERS-1:0] free,
  input  logic                    write_valid,     // filter update taken
  input  logic [FLAT_W-1:0]       write_flat,
  input  logic                    write_freeing,   // the way is written invalid
  input  mkc_line_addr_t          write_line,

  // RELEASE PICK
  input  logic                    pick_enable,
  output logic                    pick_valid,
  output logic [FLAT_W-1:0]       pick_flat,
  output mkc_hn_tracker_t         pick_id,
  output mkc_hn_op_e              pick_op,
  output mkc_hn_port_t            pick_port,
  output mkc_line_addr_t          pick_line,

  // STATE
  output logic [NUM_TRACKERS-1:0] busy_q,
  output mkc_line_addr_t          line_q [NUM_TRACKERS]
);

  localparam int unsigned N = NUM_TRACKERS;
  localparam int unsigned ID_W = $bits(mkc_hn_tracker_t);
  localparam int unsigned OP_W = $bits(mkc_hn_op_e);

  typedef logic [FLAT_W-1:0] flat_t;

  // A busy entry either waits behind pred (waiting), or holds its line. A holder is in the
  // pipeline, has had its lookup, is pending re-entry, or is parked after it gave up with no
  // waiter behind it.
  typedef struct packed {
    logic        busy;
    logic        waiting;
    logic        pending;
    logic        parked;
    logic        tail;
    flat_t       pred;
    logic        record;   // the line occupies way, or a waiter's copy of it
    logic        hold;     // the tracker will write way
    mkc_hn_way_t way;
    mkc_hn_op_e  op;
    mkc_hn_port_t port;
  } cam_entry_t;

  cam_entry_t                entry_q [N];
  logic [N-1:0]              set_match_q;     // entries of the compare item's set
  logic [N-1:0]              same_line_q;     // entries on the decide item's line
  /* verilator lint_off UNUSEDSIGNAL */  // kept for the formal bench, which checks every entry
  logic [N-1:0]              line_match_q;    // entries on the compare item's line
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      recent_event_q;  // a free or an update in the last cycle
  mkc_hn_tracker_t           id_of [N];

  // HAZARD MATCH
  logic [N-1:0]              tail_match;
  logic                      tail_hit;
  flat_t                     tail_flat;
  logic                      tail_freeing;
  logic                      tail_unlinked;
  logic                      tail_record;
  mkc_hn_way_t               tail_way;
  logic                      decide_match;
  logic                      h_write;
  logic                      h_write_line;
  logic                      n_waiting;
  flat_t                     n_pred;
  logic                      n_record;
  mkc_hn_way_t               n_way;

  // WAITING FREE
  logic [N-1:0]              unlink_onehot;
  logic                      unlink_valid;
  flat_t                     unlink_flat;
  flat_t                     unlink_pred;
  logic                      unlink_tail;
  logic                      unlink_pred_freeing;

  // CHAIN EVENTS
  logic [N-1:0]              successor_of_decide;
  logic                      decide_has_successor;
  logic                      any_free;
  logic                      retry_now;
  logic [N-1:0]              pick_candidates;
  logic [N-1:0]              pick_onehot;
  logic                      pick_found;

  // GIVE-UP JOIN
  logic                      give_up_join;    // the decide item goes behind its line's tail
  logic [N-1:0]              line_tail;
  flat_t                     line_tail_flat;
  logic                      line_tail_unlinked;
  flat_t                     join_pred;
  logic                      join_behind_decide;

  for (genvar e = 0; e < N; e++) begin : g_id
    if (e < HOME_TRACKERS) begin : g_home
      assign id_of[e] = '{kind: HN_KIND_HOME, index: mkc_hn_index_t'(e)};
    end else if (e < HOME_TRACKERS + IO_WRITE_TRACKERS) begin : g_io_write
      assign id_of[e] = '{kind: HN_KIND_IO_WRITE, index: mkc_hn_index_t'(e - HOME_TRACKERS)};
    end else begin : g_evict
      assign id_of[e] = '{
              kind: HN_KIND_EVICT,
              index: mkc_hn_index_t'(e - HOME_TRACKERS - IO_WRITE_TRACKERS)
          };
    end
  end

  // ENTRIES
  // Each entry is its own module, so synthesis maps the CAM one entry at a time.
  for (genvar e = 0; e < N; e++) begin : g_entry
    mkc_hn_hazard_entry #(
      .NUM_TRACKERS (N),
      .INDEX        (e),
      .SF_SETS      (SF_SETS)
    ) u_entry (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .h_write               (h_write),
      .h_flat                (h_flat),
      .h_line                (h_line),
      .h_op                  (h_op),
      .h_port                (h_port),
      .tail_freeing          (tail_freeing),
      .tail_unlinked         (tail_unlinked),
      .n_waiting             (n_waiting),
      .n_pred                (n_pred),
      .n_record              (n_record),
      .n_way                 (n_way),
      .tail_match            (tail_match[e]),
      .c_capture             (c_capture),
      .c_line                (c_line),
      .h_line_is_c           (h_line == c_line),
      .h_set_is_c            (h_line[SET_BITS-1:0] == c_line[SET_BITS-1:0]),
      .m_capture             (m_capture),
      .m_valid               (m_valid),
      .h_line_is_m           (h_line == m_line),
      .d_fire                (d_fire),
      .d_done                (d_done),
      .d_flat                (d_flat),
      .d_give_up             (d_give_up),
      .d_record              (d_record),
      .d_line_record         (d_line_record),
      .d_hold                (d_hold),
      .d_way                 (d_way),
      .d_evict               (d_evict),
      .d_evict_flat          (d_evict_flat),
      .d_evict_line          (d_evict_line),
      .successor_of_decide   (successor_of_decide[e]),
      .give_up_join          (give_up_join),
      .join_pred             (join_pred),
      .join_behind_decide    (join_behind_decide),
      .retry_now             (retry_now),
      .line_tail             (line_tail[e]),
      .free                  (free),
      .any_free              (any_free),
      .write_valid           (write_valid),
      .write_flat            (write_flat),
      .write_freeing         (write_freeing),
      .write_line            (write_line),
      .unlink_valid          (unlink_valid),
      .unlink_flat           (unlink_flat),
      .unlink_pred           (unlink_pred),
      .unlink_tail           (unlink_tail),
      .unlink_pred_freeing   (unlink_pred_freeing),
      .unlink_pred_is_decide (unlink_pred == d_flat),
      .unlink_onehot         (unlink_onehot[e]),
      .pick_taken            (pick_valid & pick_onehot[e]),
      .busy_q                (entry_q[e].busy),
      .waiting_q             (entry_q[e].waiting),
      .pending_q             (entry_q[e].pending),
      .parked_q              (entry_q[e].parked),
      .tail_q                (entry_q[e].tail),
      .pred_q                (entry_q[e].pred),
      .record_q              (entry_q[e].record),
      .hold_q                (entry_q[e].hold),
      .way_q                 (entry_q[e].way),
      .op_q                  (entry_q[e].op),
      .port_q                (entry_q[e].port),
      .line_q                (line_q[e]),
      .set_match_q           (set_match_q[e]),
      .line_match_q          (line_match_q[e]),
      .same_line_q           (same_line_q[e])
    );

    assign busy_q[e] = entry_q[e].busy;
  end

  assign any_free  = |free;
  assign retry_now = any_free | write_valid | recent_event_q;

  // WAITING FREE
  // The trackers free at most one waiting entry per cycle, so a single unlink suffices.
  always_comb begin
    unlink_flat  = '0;
    unlink_pred  = '0;
    unlink_tail  = 1'b0;
    for (int unsigned e = 0; e < N; e++) begin
      unlink_flat |= flat_t'(e) & {FLAT_W{unlink_onehot[e]}};
      unlink_pred |= entry_q[e].pred & {FLAT_W{unlink_onehot[e]}};
      unlink_tail |= entry_q[e].tail & unlink_onehot[e];
    end
  end

  assign unlink_valid        = |unlink_onehot;
  assign unlink_pred_freeing = free[unlink_pred];

  // HAZARD MATCH
  // Only a tail matches, so a line has one tail and a new request exactly one predecessor.
  always_comb begin
    tail_flat   = '0;
    tail_record = 1'b0;
    tail_way    = '0;
    for (int unsigned e = 0; e < N; e++) begin
      tail_flat |= flat_t'(e) & {FLAT_W{tail_match[e]}};
      tail_record |= entry_q[e].record & tail_match[e];
      tail_way |= entry_q[e].way & {SF_WAY_W{tail_match[e]}};
    end
  end

  assign tail_hit      = |tail_match;
  assign tail_freeing  = |(tail_match & free);
  assign tail_unlinked = |(tail_match & unlink_onehot);

  // A join behind the decide item's line copies the record that decide sets now. Decide never
  // takes the hazard item's line as its victim, so no join goes behind a new eviction entry.
  assign decide_match = d_done & (h_line == d_line);
  assign h_write      = h_live & h_new;

  always_comb begin
    n_waiting = 1'b0;
    n_pred    = '0;
    n_record  = tail_record;
    n_way     = tail_way;
    if (tail_hit && !tail_freeing) begin
      n_waiting = 1'b1;
      n_pred    = tail_flat;
    end else if (tail_hit && tail_unlinked && !unlink_pred_freeing) begin
      n_waiting = 1'b1;
      n_pred    = unlink_pred;
    end else if (!tail_hit) begin
      n_record = 1'b0;
    end
    if (h_write_line) begin
      n_record = 1'b0;
    end
    if (decide_match) begin
      n_record = d_line_record;
      n_way    = d_way;
    end
    if (join_behind_decide) begin
      n_waiting = 1'b1;
      n_pred    = d_flat;
    end
  end

  assign h_wait = h_new & n_waiting;

  // A new request on the line of a freeing write starts with no record.
  assign h_write_line = write_valid & write_freeing & (write_line == h_line);

  assign decide_has_successor = |successor_of_decide;

  // GIVE-UP JOIN
  // A request that gives up with a waiter behind it joins its line's tail at once, so the line
  // never has a transaction outside its chain. A waiting tail that is unlinked now hands the
  // tail to its predecessor, which is never the decide item because that item has a successor.
  // A request joining the line in this cycle goes behind the decide item.
  assign give_up_join = d_fire & d_give_up & decide_has_successor;

  always_comb begin
    line_tail_flat = '0;
    for (int unsigned e = 0; e < N; e++) begin
      line_tail_flat |= flat_t'(e) & {FLAT_W{line_tail[e]}};
    end
  end

  assign line_tail_unlinked = |(same_line_q & unlink_onehot) & unlink_tail;
  assign join_pred          = line_tail_unlinked ? unlink_pred : line_tail_flat;
  assign join_behind_decide = give_up_join & decide_match & h_write;

  // RELEASE PICK
  // The enable gates the result, not the request vector, to keep it off the pick's path. An
  // entry picked as it frees is dropped in the hazard stage. The pick is round robin, because
  // requests of a full set that give up release each other and, picked lowest index first,
  // would starve a pending entry whose progress frees the way they wait for.
  for (genvar e = 0; e < N; e++) begin : g_pending
    assign pick_candidates[e] = entry_q[e].busy & entry_q[e].pending;
  end

  mkc_rr_arbiter #(
    .N(N)
  ) u_pick (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_i    (pick_candidates),
    .take_i   (pick_enable),
    .valid_o  (pick_found),
    .grant_o  (pick_onehot),
    .index_o  (pick_flat)
  );

  assign pick_valid = pick_found & pick_enable;

  always_comb begin
    pick_id      = '0;
    pick_op      = mkc_hn_op_e'('0);
    pick_port    = '0;
    pick_line    = '0;
    for (int unsigned e = 0; e < N; e++) begin
      pick_id |= id_of[e] & {ID_W{pick_onehot[e]}};
      pick_op = mkc_hn_op_e'(pick_op | (entry_q[e].op & {OP_W{pick_onehot[e]}}));
      pick_port |= entry_q[e].port & {PORT_W{pick_onehot[e]}};
      pick_line |= line_q[e] & {LINE_ADDR_W{pick_onehot[e]}};
    end
  end

  // WAY MASKS
  always_comb begin
    m_hold_mask   = '0;
    m_record_mask = '0;
    for (int unsigned e = 0; e < N; e++) begin
      for (int unsigned w = 0; w < SF_WAYS; w++) begin
        m_hold_mask[w] |= set_match_q[e] & (entry_q[e].way == mkc_hn_way_t'(w)) & entry_q[e].hold;
        m_record_mask[w] |= set_match_q[e] & (entry_q[e].way == mkc_hn_way_t'(w))
                          & entry_q[e].record & ~entry_q[e].waiting;
      end
    end
  end

  // A decision was taken from state up to two cycles old, so a request that gives up right after
  // a free or an update tries again at once instead of parking.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_event_q <= 1'b0;
    end else begin
      recent_event_q <= any_free | write_valid;
    end
  end

endmodule
