// Checker for the request pipeline's handshakes with the ingress, trackers and snoop unit.
module mkc_hn_pipeline_checker
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
#(
  parameter int unsigned SF_WAYS = 8
) (
  input logic                    clk,
  input logic                    rst_n,
  input mkc_hn_request_t         in_pl_request_q,
  input logic                    pl_in_ready_q,
  input logic                    pl_in_init_done_q,
  input mkc_hn_alloc_t           pl_tk_alloc,
  input mkc_hn_load_t            pl_tk_load,
  input mkc_hn_sf_write_t        tk_pl_sf_write_q,
  input logic                    pl_tk_sf_write_ready_q,
  input mkc_hn_snoop_request_t   pl_sn_snoop,
  input logic                    sn_pl_ready_q,
  input logic                    stall,
  input logic                    d_needs_snoop,
  input logic                    d_valid,
  input logic                    d_orphan,
  input logic                    h_valid,
  input mkc_line_addr_t          h_line,
  input logic                    d_evict,
  input mkc_line_addr_t          d_evict_line
);

  // INGRESS
  property p_request_held;
    @(posedge clk) disable iff (!rst_n)
    in_pl_request_q.valid && !pl_in_ready_q |=> in_pl_request_q.valid && $stable(
        in_pl_request_q
    );
  endproperty
  assert property (p_request_held)
  else $error("request withdrawn or changed before the pipeline took it");

  property p_ready_after_clear;
    @(posedge clk) disable iff (!rst_n) pl_in_ready_q |-> pl_in_init_done_q;
  endproperty
  assert property (p_ready_after_clear)
  else $error("pipeline ready before the snoop filter is clear");

  property p_clear_stays_done;
    @(posedge clk) disable iff (!rst_n) pl_in_init_done_q |=> pl_in_init_done_q;
  endproperty
  assert property (p_clear_stays_done)
  else $error("filter clear done dropped");

  // TRACKERS
  property p_write_held;
    @(posedge clk) disable iff (!rst_n)
    tk_pl_sf_write_q.valid && !pl_tk_sf_write_ready_q |=>
        tk_pl_sf_write_q.valid && $stable(
        tk_pl_sf_write_q
    );
  endproperty
  assert property (p_write_held)
  else $error("filter update withdrawn or changed before it was taken");

  property p_write_ready_after_clear;
    @(posedge clk) disable iff (!rst_n) pl_tk_sf_write_ready_q |-> pl_in_init_done_q;
  endproperty
  assert property (p_write_ready_after_clear)
  else $error("update ready before the snoop filter is clear");

  property p_load_way;
    @(posedge clk) disable iff (!rst_n)
    pl_tk_load.valid && (pl_tk_load.hit || pl_tk_load.victim) |->
        32'(pl_tk_load.way) < SF_WAYS;
  endproperty
  assert property (p_load_way)
  else $error("load names a way beyond the set");

  property p_alloc_after_clear;
    @(posedge clk) disable iff (!rst_n) pl_tk_alloc.valid || pl_tk_load.valid |-> pl_in_init_done_q;
  endproperty
  assert property (p_alloc_after_clear)
  else $error("tracker event before the snoop filter is clear");

  property p_evict_index;
    @(posedge clk) disable iff (!rst_n)
    pl_tk_load.valid && pl_tk_load.victim |-> pl_tk_load.hit == 1'b0;
  endproperty
  assert property (p_evict_index)
  else $error("a hit took a victim");

  // SNOOP UNIT
  property p_snoop_with_load;
    @(posedge clk) disable iff (!rst_n) pl_sn_snoop.valid |-> pl_tk_load.valid && sn_pl_ready_q;
  endproperty
  assert property (p_snoop_with_load)
  else $error("snoop request without its load or without room");

  property p_snoop_targets;
    @(posedge clk) disable iff (!rst_n) pl_sn_snoop.valid |-> pl_sn_snoop.targets != '0;
  endproperty
  assert property (p_snoop_targets)
  else $error("snoop request with no target");

  property p_stall_cause;
    @(posedge clk) disable iff (!rst_n) stall |-> d_needs_snoop && !sn_pl_ready_q;
  endproperty
  assert property (p_stall_cause)
  else $error("decide stage held without a snoop waiting for room");

  // ORPHANS
  property p_orphan_silent;
    @(posedge clk) disable iff (!rst_n)
    d_valid && d_orphan |-> !pl_tk_load.valid && !pl_sn_snoop.valid;
  endproperty
  assert property (p_orphan_silent)
  else $error("the lookup of a freed tracker loaded or snooped");

  // VICTIMS
  property p_victim_not_entering;
    @(posedge clk) disable iff (!rst_n) d_evict |-> !(h_valid && h_line == d_evict_line);
  endproperty
  assert property (p_victim_not_entering)
  else $error("victim taken on the line of a request entering the hazard stage");

endmodule

bind mkc_hn_pipeline mkc_hn_pipeline_checker #(
  .SF_WAYS(SF_WAYS)
) u_checker (
  .clk                    (clk),
  .rst_n                  (rst_n),
  .in_pl_request_q        (in_pl_request_q),
  .pl_in_ready_q          (pl_in_ready_q),
  .pl_in_init_done_q      (pl_in_init_done_q),
  .pl_tk_alloc            (pl_tk_alloc),
  .pl_tk_load             (pl_tk_load),
  .tk_pl_sf_write_q       (tk_pl_sf_write_q),
  .pl_tk_sf_write_ready_q (pl_tk_sf_write_ready_q),
  .pl_sn_snoop            (pl_sn_snoop),
  .sn_pl_ready_q          (sn_pl_ready_q),
  .stall                  (stall),
  .d_needs_snoop          (d_needs_snoop),
  .d_valid                (d_q.stage.item.valid),
  .d_orphan               (d_orphan),
  .h_valid                (h_cur.valid),
  .h_line                 (h_cur.line_addr),
  .d_evict                (d_evict),
  .d_evict_line           (d_victim_line)
);
