// One hazard CAM entry: the tracker's line, its place in the line's wait chain and its way record.
module mkc_hn_hazard_entry
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned NUM_TRACKERS = 132,
  parameter int unsigned INDEX        = 0,
  parameter int unsigned SF_SETS      = 1024,
  localparam int unsigned FLAT_W      = $clog2(NUM_TRACKERS),
  localparam int unsigned SET_BITS    = $clog2(SF_SETS)
) (
  input  logic                    clk,
  input  logic                    rst_n,

  // HAZARD STAGE
  input  logic                    h_write,
  input  logic [FLAT_W-1:0]       h_flat,
  input  mkc_line_addr_t          h_line,
  input  mkc_hn_op_e              h_op,
  input  mkc_hn_port_t            h_port,
  input  logic                    tail_freeing,
  input  logic                    tail_unlinked,
  input  logic                    n_waiting,
  input  logic [FLAT_W-1:0]       n_pred,
  input  logic                    n_record,
  input  mkc_hn_way_t             n_way,
  output logic                    tail_match,

  // COMPARE STAGE
  input  logic                    c_capture,
  input  mkc_line_addr_t          c_line,
  input  logic                    h_line_is_c,     // the hazard item is on the compare item's line
  input  logic                    h_set_is_c,
  input  logic                    m_capture,
  input  logic                    m_valid,
  input  logic                    h_line_is_m,

  // DECIDE STAGE
  input  logic                    d_fire,
  input  logic                    d_done,
  input  logic [FLAT_W-1:0]       d_flat,
  input  logic                    d_give_up,
  input  logic                    d_record,
  input  logic                    d_line_record,
  input  logic                    d_hold,
  input  mkc_hn_way_t             d_way,
  input  logic                    d_evict,
  input  logic [FLAT_W-1:0]       d_evict_flat,
  input  mkc_line_addr_t          d_evict_line,
  output logic                    successor_of_decide,

  // GIVE-UP JOIN
  input  logic                    give_up_join,
  input  logic [FLAT_W-1:0]       join_pred,
  input  logic                    join_behind_decide,
  input  logic                    retry_now,
  output logic                    line_tail,

  // TRACKERS
  input  logic [NUM_TRACKERS-1:0] free,
  input  logic                    any_free,
  input  logic                    write_valid,
  input  logic [FLAT_W-1:0]       write_flat,
  input  logic                    write_freeing,
  input  mkc_line_addr_t          write_line,

  // WAITING FREE
  input  logic                    unlink_valid,
  input  logic [FLAT_W-1:0]       unlink_flat,
  input  logic [FLAT_W-1:0]       unlink_pred,
  input  logic                    unlink_tail,
  input  logic                    unlink_pred_freeing,
  input  logic                    unlink_pred_is_decide,
  output logic                    unlink_onehot,

  // RELEASE PICK
  input  logic                    pick_taken,      // the pick takes this entry

  // STATE
  output logic                    busy_q,
  output logic                    waiting_q,
  output logic                    pending_q,
  output logic                    parked_q,
  output logic                    tail_q,
  output logic [FLAT_W-1:0]       pred_q,
  output logic                    record_q,
  output logic                    hold_q,
  output mkc_hn_way_t             way_q,
  output mkc_hn_op_e              op_q,
  output mkc_hn_port_t            port_q,
  output mkc_line_addr_t          line_q,
  output logic                    set_match_q,
  output logic                    line_match_q,
  output logic                    same_line_q
);

  typedef logic [FLAT_W-1:0] flat_t;

  typedef struct packed {
    logic         busy;
    logic         waiting;
    logic         pending;
    logic         parked;
    logic         tail;
    flat_t        pred;
    logic         record;
    logic         hold;
    mkc_hn_way_t  way;
    mkc_hn_op_e   op;
    mkc_hn_port_t port;
  } cam_entry_t;

  cam_entry_t     entry_q;
  cam_entry_t     entry_d;
  mkc_line_addr_t line_d;
  logic           c_line_match;
  logic           self_free;
  logic           self_h;
  logic           self_decide;
  logic           self_write;
  logic           evict_create;
  logic           write_line_match;
  logic           pred_freeing;
  logic           successor_of_unlink;
  logic           released;
  logic           give_up_released;

  assign self_free    = free[INDEX];
  assign self_h       = h_write && h_flat == flat_t'(INDEX);
  assign self_decide  = d_fire && d_flat == flat_t'(INDEX);
  assign self_write   = write_valid && write_flat == flat_t'(INDEX);
  assign evict_create = d_evict && d_evict_flat == flat_t'(INDEX);

  // MATCHES
  // A freeing write clears the record of every entry on its line, waiters included, because a
  // waiter can come to lead its chain without a lookup of its own when the waiters ahead of it
  // are abandoned.
  assign tail_match       = entry_q.busy & entry_q.tail & (line_q == h_line);
  assign write_line_match = write_valid & write_freeing & (line_q == write_line);
  assign unlink_onehot    = self_free & entry_q.busy & entry_q.waiting;
  assign line_tail        = same_line_q & entry_q.busy & entry_q.tail & ~self_free;

  // RELEASES
  // A waiter goes when its predecessor frees. Behind an unlinked waiter, it goes only when
  // that waiter's own predecessor frees in the same cycle.
  assign pred_freeing        = free[entry_q.pred];
  assign successor_of_unlink = unlink_valid & entry_q.busy & entry_q.waiting & ~self_free
                             & (entry_q.pred == unlink_flat);
  assign successor_of_decide = entry_q.busy & entry_q.waiting & ~self_free
                             & (successor_of_unlink ? unlink_pred_is_decide
                                                    : (entry_q.pred == d_flat));
  assign released            = entry_q.busy & entry_q.waiting & ~self_free
                             & (successor_of_unlink ? unlink_pred_freeing : pred_freeing);
  assign give_up_released    = d_fire & d_give_up & successor_of_decide;

  // NEXT STATE
  always_comb begin
    entry_d = entry_q;
    line_d  = line_q;

    // chain
    if (tail_match && h_write && !tail_freeing) begin
      entry_d.tail = 1'b0;
    end
    if (unlink_tail && unlink_pred == flat_t'(INDEX)) begin
      entry_d.tail = !(h_write && tail_unlinked);
    end
    if (successor_of_unlink) begin
      entry_d.pred = unlink_pred;
    end
    if (released || give_up_released) begin
      entry_d.waiting = 1'b0;
      entry_d.pending = 1'b1;
    end

    // parked holders try again once anything could have made a way qualify
    if (entry_q.parked && (any_free || write_valid || !entry_q.tail)) begin
      entry_d.parked  = 1'b0;
      entry_d.pending = 1'b1;
    end
    if (pick_taken) begin
      entry_d.pending = 1'b0;
    end

    // way record
    if (d_done && same_line_q && !self_decide) begin
      entry_d.record = d_line_record;
      entry_d.way    = d_way;
    end
    if (self_write) begin
      entry_d.hold = 1'b0;
    end
    if (write_line_match) begin
      entry_d.record = 1'b0;
    end

    // decide
    if (self_decide) begin
      entry_d.record = d_record & ~d_give_up;
      entry_d.hold   = d_hold & ~d_give_up;
      entry_d.way    = d_way;
      if (give_up_join) begin
        entry_d.waiting = 1'b1;
        entry_d.pending = 1'b0;
        entry_d.parked  = 1'b0;
        entry_d.pred    = join_pred;
        entry_d.tail    = !join_behind_decide;
      end else if (d_give_up) begin
        entry_d.pending = retry_now;
        entry_d.parked  = !retry_now;
      end
    end
    if (give_up_join && join_pred == flat_t'(INDEX)) begin
      entry_d.tail = 1'b0;
    end
    if (evict_create) begin
      entry_d = '{
          busy: 1'b1,
          waiting: 1'b0,
          pending: 1'b0,
          parked: 1'b0,
          tail: 1'b1,
          pred: '0,
          record: 1'b1,
          hold: 1'b0,
          way: d_way,
          op: HN_OP_BACK_INVALIDATE,
          port: NO_PORT
      };
      line_d = d_evict_line;
    end

    // hazard stage write of a new request
    if (self_h) begin
      entry_d.busy    = 1'b1;
      entry_d.waiting = n_waiting;
      entry_d.pending = 1'b0;
      entry_d.parked  = 1'b0;
      entry_d.tail    = 1'b1;
      entry_d.pred    = n_pred;
      entry_d.record  = n_record;
      entry_d.way     = n_way;
      entry_d.hold    = 1'b0;
      entry_d.op      = h_op;
      entry_d.port    = h_port;
      line_d          = h_line;
    end

    if (self_free) begin
      entry_d.busy    = 1'b0;
      entry_d.waiting = 1'b0;
      entry_d.pending = 1'b0;
      entry_d.parked  = 1'b0;
      entry_d.tail    = 1'b0;
      entry_d.record  = 1'b0;
      entry_d.hold    = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry_d;
    end
  end

  always_ff @(posedge clk) begin
    line_q <= line_d;
  end

  assign busy_q    = entry_q.busy;
  assign waiting_q = entry_q.waiting;
  assign pending_q = entry_q.pending;
  assign parked_q  = entry_q.parked;
  assign tail_q    = entry_q.tail;
  assign pred_q    = entry_q.pred;
  assign record_q  = entry_q.record;
  assign hold_q    = entry_q.hold;
  assign way_q     = entry_q.way;
  assign op_q      = entry_q.op;
  assign port_q    = entry_q.port;

  // WAY MASKS
  // Matches are taken as the item leaves the correct stage, counting a request written in the
  // same cycle. An entry allocated later cannot set a record or hold before this item has
  // decided. Entries on the item's own line are left out, because their records can only name
  // the way the lookup itself finds, or a way that line has since left. A waiter's copy of its
  // line's record is not counted, because the entry ahead of it on the line carries it.
  always_comb begin
    if (self_h) begin
      c_line_match = h_line_is_c;
    end else begin
      c_line_match = entry_q.busy & (line_q == c_line);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_match_q  <= 1'b0;
      line_match_q <= 1'b0;
    end else if (c_capture) begin
      line_match_q <= c_line_match & ~self_free;
      if (self_h) begin
        set_match_q <= h_set_is_c & ~c_line_match;
      end else begin
        set_match_q <= entry_q.busy & (line_q[SET_BITS-1:0] == c_line[SET_BITS-1:0])
                     & ~c_line_match;
      end
    end else begin
      line_match_q <= line_match_q & ~self_free;
    end
  end

  // Every entry on the decide item's line takes its record, so whichever of them holds the line
  // next already has it. A request joining in the capture cycle is counted too. An entry that
  // frees leaves both match vectors, so a request that takes its tracker later on another line
  // is not given this line's record.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      same_line_q <= 1'b0;
    end else if (m_capture) begin
      if (self_h && h_line_is_m) begin
        same_line_q <= m_valid;
      end else begin
        same_line_q <= m_valid & line_match_q & ~self_free;
      end
    end else begin
      same_line_q <= same_line_q & ~self_free;
    end
  end

endmodule
