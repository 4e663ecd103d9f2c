// Checker for the hazard CAM: one tail and one holder per line, and the victim and hold rules.
module mkc_hn_hazard_cam_checker
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned NUM_TRACKERS = 132,
  parameter int unsigned SF_SETS      = 1024,
  parameter int unsigned FLAT_W       = 8,
  // the CAM's entry layout, which must match mkc_hn_hazard_cam
  parameter type cam_entry_t = struct packed {
    logic         busy;
    logic         waiting;
    logic         pending;
    logic         parked;
    logic         tail;
    logic [FLAT_W-1:0] pred;
    logic         record;
    logic         hold;
    mkc_hn_way_t  way;
    mkc_hn_op_e   op;
    mkc_hn_port_t port;
  }
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic [NUM_TRACKERS-1:0] tail_match,
  input logic [NUM_TRACKERS-1:0] unlink_onehot,
  input logic [NUM_TRACKERS-1:0] free,
  input logic                    h_write,
  input logic                    n_waiting,
  input logic [FLAT_W-1:0]       h_flat,
  input mkc_line_addr_t          h_line,
  input logic                    write_valid,
  input logic [FLAT_W-1:0]       write_flat,
  input logic                    write_freeing,
  input mkc_line_addr_t          write_line,
  input logic                    d_fire,
  input logic [FLAT_W-1:0]       d_flat,
  input logic                    give_up_join,
  input logic [NUM_TRACKERS-1:0] line_tail,
  input logic                    line_tail_unlinked,
  input logic [FLAT_W-1:0]       join_pred,
  input logic                    d_give_up,
  input logic                    d_hold,
  input mkc_hn_way_t             d_way,
  input mkc_line_addr_t          d_line,
  input logic                    d_evict,
  input mkc_line_addr_t          d_evict_line,
  input cam_entry_t              entry_q [NUM_TRACKERS],
  input mkc_line_addr_t          line_q [NUM_TRACKERS]
);

  localparam int unsigned SET_BITS = $clog2(SF_SETS);

  logic [NUM_TRACKERS-1:0] busy;
  logic [NUM_TRACKERS-1:0] waiting;
  logic [NUM_TRACKERS-1:0] hold;
  mkc_hn_way_t             way [NUM_TRACKERS];

  for (genvar e = 0; e < NUM_TRACKERS; e++) begin : g_entry
    assign busy[e]    = entry_q[e].busy;
    assign waiting[e] = entry_q[e].waiting;
    assign hold[e]    = entry_q[e].hold;
    assign way[e]     = entry_q[e].way;
  end

  logic victim_busy;
  logic hold_taken;
  logic freed_line_q;
  mkc_line_addr_t freed_line_addr_q;
  logic freed_record;
  logic joined_q;
  logic join_tail_single;
  logic [FLAT_W-1:0] joined_flat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_line_q      <= 1'b0;
      freed_line_addr_q <= '0;
    end else begin
      freed_line_q      <= write_valid && write_freeing;
      freed_line_addr_q <= write_line;
    end
  end

  assign join_tail_single = $countones({line_tail, line_tail_unlinked}) == 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      joined_q      <= 1'b0;
      joined_flat_q <= '0;
    end else begin
      joined_q      <= give_up_join;
      joined_flat_q <= d_flat;
    end
  end

  always_comb begin
    freed_record = 1'b0;
    for (int unsigned e = 0; e < NUM_TRACKERS; e++) begin
      if (busy[e] && entry_q[e].record && line_q[e] == freed_line_addr_q) freed_record = 1'b1;
    end
  end

  always_comb begin
    victim_busy   = 1'b0;
    hold_taken    = 1'b0;
    for (int unsigned e = 0; e < NUM_TRACKERS; e++) begin
      if (busy[e] && !free[e] && line_q[e] == d_evict_line) begin
        victim_busy = 1'b1;
      end
      if (busy[e] && hold[e] && way[e] == d_way
          && line_q[e][SET_BITS-1:0] == d_line[SET_BITS-1:0]) begin
        hold_taken = 1'b1;
      end
    end
  end

  property p_one_tail;
    @(posedge clk) disable iff (!rst_n) h_write |-> $countones(
        tail_match
    ) <= 1;
  endproperty
  assert property (p_one_tail)
  else $error("two tails on one line");

  property p_one_waiting_free;
    @(posedge clk) disable iff (!rst_n) $countones(
        unlink_onehot
    ) <= 1;
  endproperty
  assert property (p_one_waiting_free)
  else $error("trackers freed two waiting entries in one cycle");

  property p_victim_has_no_transaction;
    @(posedge clk) disable iff (!rst_n) d_evict |-> !victim_busy;
  endproperty
  assert property (p_victim_has_no_transaction)
  else $error("victim line has a transaction");

  property p_hold_unique;
    @(posedge clk) disable iff (!rst_n) d_fire && d_hold && !d_give_up |-> !hold_taken;
  endproperty
  assert property (p_hold_unique)
  else $error("way held by two trackers");

  // Every entry on a line, waiters included, loses its way record when the line leaves its way.
  property p_freeing_write_clears_line;
    @(posedge clk) disable iff (!rst_n) freed_line_q |-> !freed_record;
  endproperty
  assert property (p_freeing_write_clears_line)
  else $error("way record left on a line after its freeing write");

  // A request that gives up with a successor goes behind exactly one tail of its line, never
  // behind itself, and waits from the next cycle.
  property p_give_up_finds_tail;
    @(posedge clk) disable iff (!rst_n) give_up_join |-> join_tail_single && join_pred != d_flat;
  endproperty
  assert property (p_give_up_finds_tail)
  else $error("request gave up its line with no tail to join");

  property p_give_up_waits;
    @(posedge clk) disable iff (!rst_n) joined_q |-> busy[joined_flat_q] && waiting[joined_flat_q];
  endproperty
  assert property (p_give_up_waits)
  else $error("request gave up its line and does not wait in the chain");

  property p_write_from_busy;
    @(posedge clk) disable iff (!rst_n) write_valid |-> busy[write_flat];
  endproperty
  assert property (p_write_from_busy)
  else $error("filter update from a tracker with no transaction");

  // CHAIN SHAPE
  logic [NUM_TRACKERS-1:0] successor;
  logic [NUM_TRACKERS-1:0] leads;
  logic                    broken_link;
  logic                    shared_pred;
  logic                    misplaced_tail;
  logic                    two_holders;
  logic                    unled;
  logic                    line_taken;

  always_comb begin
    successor   = '0;
    broken_link = 1'b0;
    for (int unsigned e = 0; e < NUM_TRACKERS; e++) begin
      if (busy[e] && waiting[e]) begin
        successor[entry_q[e].pred] = 1'b1;
        broken_link |= (entry_q[e].pred == FLAT_W'(e)) || !busy[entry_q[e].pred]
                     || (line_q[entry_q[e].pred] != line_q[e]);
      end
    end
  end

  always_comb begin
    leads = busy & ~waiting;
    for (int unsigned step = 1; step < NUM_TRACKERS; step++) begin
      for (int unsigned e = 0; e < NUM_TRACKERS; e++) begin
        leads[e] = (busy[e] & ~waiting[e]) | (busy[e] & waiting[e] & leads[entry_q[e].pred]);
      end
    end
    unled = (busy & ~leads) != '0;
  end

  always_comb begin
    shared_pred    = 1'b0;
    misplaced_tail = 1'b0;
    two_holders    = 1'b0;
    line_taken     = 1'b0;
    for (int unsigned e = 0; e < NUM_TRACKERS; e++) begin
      misplaced_tail |= busy[e] & (entry_q[e].tail == successor[e]);
      line_taken |= busy[e] & ~free[e] & (FLAT_W'(e) != h_flat) & (line_q[e] == h_line);
      for (int unsigned f = e + 1; f < NUM_TRACKERS; f++) begin
        shared_pred |= busy[e] & waiting[e] & busy[f] & waiting[f]
                     & (entry_q[e].pred == entry_q[f].pred);
        two_holders |= busy[e] & ~waiting[e] & busy[f] & ~waiting[f] & (line_q[e] == line_q[f]);
      end
    end
  end

  property p_waiter_linked;
    @(posedge clk) disable iff (!rst_n) !broken_link;
  endproperty
  assert property (p_waiter_linked)
  else $error("waiter behind an entry that is free or on another line");

  property p_chain_has_holder;
    @(posedge clk) disable iff (!rst_n) !unled;
  endproperty
  assert property (p_chain_has_holder)
  else $error("waiter chain with a cycle or without a holder");

  property p_chain_single_file;
    @(posedge clk) disable iff (!rst_n) !shared_pred;
  endproperty
  assert property (p_chain_single_file)
  else $error("two waiters behind one entry");

  property p_tail_is_last;
    @(posedge clk) disable iff (!rst_n) !misplaced_tail;
  endproperty
  assert property (p_tail_is_last)
  else $error("tail bit on an entry with a waiter, or missing on the last one");

  property p_one_holder_per_line;
    @(posedge clk) disable iff (!rst_n) !two_holders;
  endproperty
  assert property (p_one_holder_per_line)
  else $error("two entries hold one line");

  property p_new_request_waits;
    @(posedge clk) disable iff (!rst_n) h_write && line_taken |-> n_waiting;
  endproperty
  assert property (p_new_request_waits)
  else $error("new request taken without waiting on a line with a transaction");

endmodule

bind mkc_hn_hazard_cam mkc_hn_hazard_cam_checker #(
  .NUM_TRACKERS (NUM_TRACKERS),
  .SF_SETS      (SF_SETS),
  .FLAT_W       (FLAT_W)
) u_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .tail_match    (tail_match),
  .unlink_onehot (unlink_onehot),
  .free          (free),
  .h_write       (h_write),
  .n_waiting     (n_waiting),
  .h_flat        (h_flat),
  .h_line        (h_line),
  .write_valid   (write_valid),
  .write_flat    (write_flat),
  .write_freeing (write_freeing),
  .write_line    (write_line),
  .d_fire        (d_fire),
  .d_flat        (d_flat),
  .give_up_join  (give_up_join),
  .line_tail     (line_tail),
  .line_tail_unlinked (line_tail_unlinked),
  .join_pred     (join_pred),
  .d_give_up     (d_give_up),
  .d_hold        (d_hold),
  .d_way         (d_way),
  .d_line        (d_line),
  .d_evict       (d_evict),
  .d_evict_line  (d_evict_line),
  .entry_q       (entry_q),
  .line_q        (line_q)
);
