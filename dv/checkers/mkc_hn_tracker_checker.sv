// Tracker unit assertions: held picks, wants against sent pulses, bursts and updates per tracker.
module mkc_hn_tracker_checker
  import mkc_fabric_pkg::*;
  import mkc_home_pkg::*;
  import mkc_hn_tracker_pkg::*;
#(
  parameter int unsigned NUM_CPU_PORTS     = 4,
  parameter int unsigned HOME_TRACKERS     = 64,
  parameter int unsigned IO_WRITE_TRACKERS = 64,
  parameter int unsigned EVICT_TRACKERS    = 4,
  localparam int unsigned NUM_TRACKERS     = HOME_TRACKERS + IO_WRITE_TRACKERS + EVICT_TRACKERS
) (
  input logic                    clk,
  input logic                    rst_n,
  input mkc_hn_alloc_t           pl_tk_alloc,
  input mkc_hn_sf_write_t        tk_pl_sf_write_q,
  input logic                    pl_tk_sf_write_ready_q,
  input logic [NUM_TRACKERS-1:0] tk_all_free,
  input logic                    tk_in_link_clean,
  input logic [NUM_TRACKERS-1:0] tk_in_data_expected_q,
  input logic [NUM_TRACKERS-1:0] tk_in_ack_expected_q,
  input mkc_hn_mem_command_t     tk_mem_command_q,
  input logic                    mem_tk_ready,
  input mkc_hn_mem_done_t        mem_tk_read_done,
  input mkc_hn_mem_done_t        mem_tk_write_done,
  input mkc_hn_tx_want_t         tk_all_want_q [NUM_TRACKERS],
  input logic [NUM_TRACKERS-1:0] eg_tk_grant_sent,
  input logic [NUM_TRACKERS-1:0] eg_tk_completion_sent,
  input logic [NUM_TRACKERS-1:0] eg_tk_data_sent,
  input mkc_hn_err_event_t       tk_rg_err [TK_ERR_PORTS],
  input mkc_hn_tracker_status_t  status [NUM_TRACKERS],
  input logic [NUM_TRACKERS-1:0] leave_grant,
  input logic [NUM_TRACKERS-1:0] leave_request
);

  localparam mkc_hn_presence_t PORT_MASK = mkc_hn_port_mask(NUM_CPU_PORTS);

  function automatic int unsigned flat(mkc_hn_tracker_t id);
    return mkc_hn_flat(id, HOME_TRACKERS, IO_WRITE_TRACKERS);
  endfunction

  // PICK REGISTERS
  property p_command_held;
    @(posedge clk) disable iff (!rst_n) tk_mem_command_q.valid && !mem_tk_ready |=>
      tk_mem_command_q.valid && $stable(tk_mem_command_q);
  endproperty
  assert property (p_command_held)
  else $error("memory command changed before it was taken");

  property p_update_held;
    @(posedge clk) disable iff (!rst_n) tk_pl_sf_write_q.valid && !pl_tk_sf_write_ready_q |=>
      tk_pl_sf_write_q.valid && $stable(tk_pl_sf_write_q);
  endproperty
  assert property (p_update_held)
  else $error("filter update changed before it was taken");

  property p_update_presence;
    @(posedge clk) disable iff (!rst_n) tk_pl_sf_write_q.valid |->
      (tk_pl_sf_write_q.presence & ~PORT_MASK) == '0 &&
      tk_pl_sf_write_q.entry_valid == (tk_pl_sf_write_q.presence != '0) &&
      (!tk_pl_sf_write_q.exclusive || $onehot(tk_pl_sf_write_q.presence));
  endproperty
  assert property (p_update_presence)
  else $error("filter update with a malformed entry");

  // CHAIN LEAVES
  property p_one_leave;
    @(posedge clk) disable iff (!rst_n) $onehot0(leave_grant & leave_request);
  endproperty
  assert property (p_one_leave)
  else $error("more than one waiter left its chain in a cycle");

  // SHADOWS
  // One burst in flight per tracker, and a free only for a tracker that was busy.
  logic [NUM_TRACKERS-1:0] burst_q;
  logic [NUM_TRACKERS-1:0] busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_q <= '0;
      busy_q  <= '0;
    end else begin
      if (mem_tk_read_done.valid) begin
        burst_q[flat(mem_tk_read_done.id)] <= 1'b0;
      end
      if (mem_tk_write_done.valid) begin
        burst_q[flat(mem_tk_write_done.id)] <= 1'b0;
      end
      if (tk_mem_command_q.valid && mem_tk_ready) begin
        burst_q[flat(tk_mem_command_q.id)] <= 1'b1;
      end
      for (int unsigned i = 0; i < NUM_TRACKERS; i++) begin
        busy_q[i] <= status[i].busy;
      end
    end
  end

  property p_one_burst;
    @(posedge clk) disable iff (!rst_n) tk_mem_command_q.valid && mem_tk_ready |->
      !burst_q[flat(tk_mem_command_q.id)];
  endproperty
  assert property (p_one_burst)
  else $error("second burst of a tracker before the first one ended");

  for (genvar i = 0; i < NUM_TRACKERS; i++) begin : g_tracker
    property p_free_after_busy;
      @(posedge clk) disable iff (!rst_n) tk_all_free[i] |-> busy_q[i] && !status[i].busy;
    endproperty
    assert property (p_free_after_busy)
    else $error("tracker %0d freed while idle", i);

    property p_free_without_burst;
      @(posedge clk) disable iff (!rst_n) tk_all_free[i] |-> !burst_q[i];
    endproperty
    assert property (p_free_without_burst)
    else $error("tracker %0d freed with a burst outstanding", i);

    property p_idle_wants_nothing;
      @(posedge clk) disable iff (!rst_n) !status[i].busy |->
        !tk_all_want_q[i].grant && !tk_all_want_q[i].completion && !tk_all_want_q[i].data &&
        !tk_all_want_q[i].data_bypass;
    endproperty
    assert property (p_idle_wants_nothing)
    else $error("idle tracker %0d wants a message sent", i);

    property p_expects_when_busy;
      @(posedge clk) disable iff (!rst_n) tk_in_data_expected_q[i] || tk_in_ack_expected_q[i] |->
        status[i].busy;
    endproperty
    assert property (p_expects_when_busy)
    else $error("idle tracker %0d expects data or an acknowledge", i);

    property p_one_data_source;
      @(posedge clk) disable iff (!rst_n) !(tk_all_want_q[i].data && tk_all_want_q[i].data_bypass);
    endproperty
    assert property (p_one_data_source)
    else $error("tracker %0d wants a flit from the buffer and from memory at once", i);

    property p_grant_wanted;
      @(posedge clk) disable iff (!rst_n) eg_tk_grant_sent[i] |-> tk_all_want_q[i].grant;
    endproperty
    assert property (p_grant_wanted)
    else $error("grant of tracker %0d sent without a want", i);

    property p_completion_wanted;
      @(posedge clk) disable iff (!rst_n) eg_tk_completion_sent[i] |->
        tk_all_want_q[i].completion;
    endproperty
    assert property (p_completion_wanted)
    else $error("completion of tracker %0d sent without a want", i);

    property p_data_wanted;
      @(posedge clk) disable iff (!rst_n) eg_tk_data_sent[i] |->
        tk_all_want_q[i].data || tk_all_want_q[i].data_bypass;
    endproperty
    assert property (p_data_wanted)
    else $error("flit of tracker %0d sent without a want", i);
  end

  // LINK
  logic bridge_busy;

  always_comb begin
    bridge_busy = 1'b0;
    for (int unsigned i = 0; i < NUM_TRACKERS; i++) begin
      bridge_busy |= status[i].bridge;
    end
  end

  property p_link_clean;
    @(posedge clk) disable iff (!rst_n) tk_in_link_clean == !bridge_busy;
  endproperty
  assert property (p_link_clean)
  else $error("link clean does not match the bridge trackers");

  // ERROR RECORDS
  for (genvar e = 0; e < TK_ERR_PORTS; e++) begin : g_error
    property p_record_names_tracker;
      @(posedge clk) disable iff (!rst_n) tk_rg_err[e].valid |->
        tk_rg_err[e].from_tracker && tk_rg_err[e].id_valid &&
        (tk_rg_err[e].agents & ~PORT_MASK) == '0 && !tk_rg_err[e].set_valid;
    endproperty
    assert property (p_record_names_tracker)
    else $error("tracker error record %0d malformed", e);
  end

  property p_timeout_kind;
    @(posedge clk) disable iff (!rst_n) tk_rg_err[3].valid |->
      tk_rg_err[3].kind inside {ERR_SNP_TIMEOUT, ERR_MEM_TIMEOUT, ERR_REQ_TIMEOUT};
  endproperty
  assert property (p_timeout_kind)
  else $error("timeout record with another kind");

  logic unused_fields;
  assign unused_fields = ^{pl_tk_alloc};

endmodule

bind mkc_hn_tracker mkc_hn_tracker_checker #(
  .NUM_CPU_PORTS     (NUM_CPU_PORTS),
  .HOME_TRACKERS     (HOME_TRACKERS),
  .IO_WRITE_TRACKERS (IO_WRITE_TRACKERS),
  .EVICT_TRACKERS    (EVICT_TRACKERS)
) u_checker (
  .clk                    (clk),
  .rst_n                  (rst_n),
  .pl_tk_alloc            (pl_tk_alloc),
  .tk_pl_sf_write_q       (tk_pl_sf_write_q),
  .pl_tk_sf_write_ready_q (pl_tk_sf_write_ready_q),
  .tk_all_free            (tk_all_free),
  .tk_in_link_clean       (tk_in_link_clean),
  .tk_in_data_expected_q  (tk_in_data_expected_q),
  .tk_in_ack_expected_q   (tk_in_ack_expected_q),
  .tk_mem_command_q       (tk_mem_command_q),
  .mem_tk_ready           (mem_tk_ready),
  .mem_tk_read_done       (mem_tk_read_done),
  .mem_tk_write_done      (mem_tk_write_done),
  .tk_all_want_q          (tk_all_want_q),
  .eg_tk_grant_sent       (eg_tk_grant_sent),
  .eg_tk_completion_sent  (eg_tk_completion_sent),
  .eg_tk_data_sent        (eg_tk_data_sent),
  .tk_rg_err              (tk_rg_err),
  .status                 (status),
  .leave_grant            (leave_grant),
  .leave_request          (leave_request)
);
