// Commit order, failure rule, acknowledge bound and per-ID AXI responses of the bridge.
module mkc_iocu_order_props
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_STREAMS     = 32
) (
  input logic                       clk,
  input logic                       rst_n,

  // AXI
  input logic                       axi_awvalid,
  input logic                       axi_awready,
  input logic [ID_W-1:0]            axi_awid,
  input logic                       axi_wvalid,
  input logic                       axi_wready,
  input logic                       axi_wlast,
  input logic                       axi_bvalid,
  input logic                       axi_bready,
  input logic [ID_W-1:0]            axi_bid,
  input logic                       axi_arvalid,
  input logic                       axi_arready,
  input logic [ID_W-1:0]            axi_arid,
  input logic [LEN_W-1:0]           axi_arlen,
  input logic                       axi_rvalid,
  input logic                       axi_rready,
  input logic [ID_W-1:0]            axi_rid,
  input logic                       axi_rlast,

  // FABRIC
  input logic                       fab_txrsp_valid,
  input mkc_fab_ack_t               fab_txrsp,
  input logic                       fab_txdat_valid,
  input mkc_fab_wdat_t              fab_txdat,
  input logic                       fab_rxrsp_valid,
  input mkc_fab_rxrsp_t             fab_rxrsp,

  // INSIDE THE TOP
  input mkc_wr_alloc_t              fe_all_wr_alloc,
  input mkc_idx_event_t             wt_oe_drop_retire,
  input logic [NUM_WR_TRACKERS-1:0] oe_wt_abort_vec,
  input mkc_fail_t                  wt_cu_fail [FAIL_PORTS],
  input logic [NUM_STREAMS-1:0]     cu_oe_hold,
  input mkc_stream_state_e          cu_all_stream_state [NUM_STREAMS],
  input logic [CREDIT_W-1:0]        ack_credit_count,
  input logic [NUM_WR_TRACKERS-1:0] commit_req,
  input logic [NUM_WR_TRACKERS-1:0] tracker_hold,
  input logic [NUM_WR_TRACKERS-1:0] pick_onehot,
  input logic                       pick_credit_ok
);

  localparam int unsigned NW = NUM_WR_TRACKERS;
  localparam int unsigned NS = NUM_STREAMS;
  localparam int unsigned DOOM_W = 3;
  localparam logic [DOOM_W-1:0] DOOM_LATE = DOOM_W'(4);
  localparam int unsigned WAIT_W = $clog2(2 * NW + 3) + 1;
  localparam int unsigned PICK_BOUND = 2 * NW - 1;
  localparam int unsigned ACK_BOUND = 2 * NW + 1;

  logic active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) active <= 1'b0;
    else active <= 1'b1;
  end

  // WRITE EVENTS
  logic [NW-1:0] alloc_onehot;
  logic [NW-1:0] ack_onehot;
  logic [NW-1:0] drop_onehot;
  logic [NW-1:0] data_onehot;
  logic [NW-1:0] completion_onehot;
  logic [NW-1:0] failing;
  logic [NW-1:0] ok_completion;

  always_comb begin
    for (int unsigned w = 0; w < NW; w++) begin
      alloc_onehot[w]      = fe_all_wr_alloc.valid & fe_all_wr_alloc.has_tag
                           & (fe_all_wr_alloc.tag == IDX_W'(w));
      ack_onehot[w]        = fab_txrsp_valid & (fab_txrsp.tag == TAG_W'(w));
      drop_onehot[w]       = wt_oe_drop_retire.valid & (wt_oe_drop_retire.tag == IDX_W'(w));
      data_onehot[w]       = fab_txdat_valid & fab_txdat.last & (fab_txdat.tag == TAG_W'(w));
      completion_onehot[w] = fab_rxrsp_valid & (fab_rxrsp.kind == FAB_COMPLETION)
                           & (fab_rxrsp.tag == TAG_W'(w));
    end
  end

  // WRITE MODEL
  logic [NW-1:0]  live_q;
  logic [NW-1:0]  data_sent_q;
  logic [NW-1:0]  failed_q;
  logic [NW-1:0]  aborted_q;
  logic [NW-1:0]  relaxed_q;
  mkc_stream_t    stream_q [NW];
  logic [NW-1:0]  older_q [NW];
  logic [NW-1:0]  dead_before_q [NW];
  logic [NW-1:0]  same_stream [NW];
  logic [NW-1:0]  dead;

  // An error completion counts from its cycle at the port, as does a completion in the
  // cycle of the last data flit. The tracker's failure event covers the rest.
  always_comb begin
    failing       = completion_onehot & (data_sent_q | data_onehot) & live_q
                  & {NW{fab_rxrsp.status != FAB_OK}};
    ok_completion = completion_onehot & (data_sent_q | data_onehot) & live_q
                  & {NW{fab_rxrsp.status == FAB_OK}};
    for (int unsigned p = 0; p < FAIL_PORTS; p++) begin
      if (wt_cu_fail[p].valid && (32'(wt_cu_fail[p].tag) < NW)) begin
        failing[wt_cu_fail[p].tag] = 1'b1;
      end
    end
    for (int unsigned j = 0; j < NW; j++) begin
      for (int unsigned k = 0; k < NW; k++) begin
        same_stream[j][k] = (stream_q[j] == stream_q[k]);
      end
    end
  end

  assign dead = failed_q | aborted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q      <= '0;
      data_sent_q <= '0;
      failed_q    <= '0;
      aborted_q   <= '0;
    end else begin
      live_q      <= (live_q & ~ack_onehot & ~drop_onehot) | alloc_onehot;
      data_sent_q <= (data_sent_q | data_onehot) & ~completion_onehot & ~alloc_onehot;
      failed_q    <= (failed_q | failing) & ~alloc_onehot;
      aborted_q   <= (aborted_q | oe_wt_abort_vec) & ~alloc_onehot;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < NW; j++) begin
      if (alloc_onehot[j]) begin
        stream_q[j]  <= fe_all_wr_alloc.stream;
        relaxed_q[j] <= fe_all_wr_alloc.relaxed;
        older_q[j]   <= live_q & ~ack_onehot & ~drop_onehot;
        for (int unsigned k = 0; k < NW; k++) begin
          dead_before_q[j][k] <= live_q[k] & ~ack_onehot[k] & ~drop_onehot[k]
                               & (dead[k] | failing[k])
                               & (stream_q[k] == fe_all_wr_alloc.stream);
        end
      end else if (alloc_onehot != '0) begin
        older_q[j]       <= older_q[j] & ~alloc_onehot;
        dead_before_q[j] <= dead_before_q[j] & ~alloc_onehot;
      end
    end
  end

  // FAILURE CLOCK
  // Cycles since a failure the write is younger than, saturating at F+4. A re-enable
  // starts the stream afresh for writes allocated after it.
  logic [DOOM_W-1:0] doom_q [NW];
  logic [DOOM_W-1:0] stream_clock_q [NS];
  logic [NS-1:0]     stream_failing;
  logic [NS-1:0]     stream_normal_q;

  function automatic logic [DOOM_W-1:0] tick(logic [DOOM_W-1:0] count, logic start);
    if (count != '0) begin
      return (count == DOOM_LATE) ? DOOM_LATE : count + 1'b1;
    end
    return DOOM_W'(start);
  endfunction

  always_comb begin
    stream_failing = '0;
    for (int unsigned k = 0; k < NW; k++) begin
      if (failing[k] && (32'(stream_q[k]) < NS)) begin
        stream_failing[stream_q[k]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < NS; s++) begin
        stream_clock_q[s]  <= '0;
        stream_normal_q[s] <= 1'b1;
      end
      for (int unsigned j = 0; j < NW; j++) begin
        doom_q[j] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NS; s++) begin
        stream_normal_q[s] <= (cu_all_stream_state[s] == STREAM_NORMAL);
        if (!stream_normal_q[s] && (cu_all_stream_state[s] == STREAM_NORMAL)
            && !stream_failing[s]) begin
          stream_clock_q[s] <= '0;
        end else begin
          stream_clock_q[s] <= tick(stream_clock_q[s], stream_failing[s]);
        end
      end
      for (int unsigned j = 0; j < NW; j++) begin
        if (alloc_onehot[j]) begin
          doom_q[j] <= (32'(fe_all_wr_alloc.stream) < NS) ? tick(
              stream_clock_q[fe_all_wr_alloc.stream], stream_failing[fe_all_wr_alloc.stream]) : '0;
        end else begin
          doom_q[j] <=
              tick(doom_q[j], |(failing & (older_q[j] | (NW'(1) << j)) & same_stream[j] & live_q));
        end
      end
    end
  end

  // COMMIT ORDER
  logic          ack_live;
  logic          commit_blocked;
  logic          commit_late;

  always_comb begin
    ack_live       = (32'(fab_txrsp.tag) < NW) && live_q[fab_txrsp.tag];
    commit_blocked = 1'b0;
    commit_late    = 1'b0;
    if (ack_live && fab_txrsp.commit) begin
      commit_blocked = !relaxed_q[fab_txrsp.tag]
                     && ((older_q[fab_txrsp.tag] & same_stream[fab_txrsp.tag] & live_q
                          & ~dead_before_q[fab_txrsp.tag]) != '0);
      commit_late    = (doom_q[fab_txrsp.tag] == DOOM_LATE);
    end
  end

  assert property (@(posedge clk) disable iff (!active) fab_txrsp_valid |-> ack_live)
  else $error("acknowledge for tag %0d, which holds no write", fab_txrsp.tag);

  assert property (@(posedge clk) disable iff (!active) fab_txrsp_valid |-> !commit_blocked)
  else
    $error(
        "strict commit of tag %0d while an older write of its stream is unacknowledged",
        fab_txrsp.tag
    );

  assert property (@(posedge clk) disable iff (!active) fab_txrsp_valid |-> !commit_late)
  else
    $error(
        "commit of tag %0d four or more cycles after a failure it is younger than", fab_txrsp.tag
    );

  // ACKNOWLEDGE BOUND
  // Ready from two cycles after the OK completion, with every older write of the stream
  // acknowledged or dead, over a run with the stream not held and two response credits.
  logic [NW-1:0]     ok_seen_q;
  logic [NW-1:0]     ok_ready_q;
  logic [NW-1:0]     port_ready;
  logic [WAIT_W-1:0] port_wait_q [NW];
  logic [WAIT_W-1:0] pick_wait_q [NW];
  logic [NW-1:0]     port_late;
  logic [NW-1:0]     pick_late;
  logic              credit_two;

  assign credit_two = (ack_credit_count >= CREDIT_W'(2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ok_seen_q  <= '0;
      ok_ready_q <= '0;
    end else begin
      ok_seen_q  <= (ok_seen_q | ok_completion) & ~alloc_onehot;
      ok_ready_q <= ok_seen_q & ~alloc_onehot;
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < NW; j++) begin
      port_ready[j] = live_q[j] & ok_ready_q[j] & ~dead[j] & (doom_q[j] == '0)
                    & (relaxed_q[j] | ((older_q[j] & same_stream[j] & live_q & ~dead) == '0))
                    & (32'(stream_q[j]) < NS) & credit_two;
      if (32'(stream_q[j]) < NS) begin
        port_ready[j] &= ~cu_oe_hold[stream_q[j]];
      end
      port_late[j] = (32'(port_wait_q[j]) > ACK_BOUND);
      pick_late[j] = (32'(pick_wait_q[j]) > PICK_BOUND);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned j = 0; j < NW; j++) begin
        port_wait_q[j] <= '0;
        pick_wait_q[j] <= '0;
      end
    end else begin
      for (int unsigned j = 0; j < NW; j++) begin
        if (port_ready[j] && !ack_onehot[j] && !port_late[j]) begin
          port_wait_q[j] <= port_wait_q[j] + 1'b1;
        end else if (!port_ready[j] || ack_onehot[j]) begin
          port_wait_q[j] <= '0;
        end
        if (commit_req[j] && pick_credit_ok && !pick_onehot[j] && !pick_late[j]) begin
          pick_wait_q[j] <= pick_wait_q[j] + 1'b1;
        end else if (!commit_req[j] || !pick_credit_ok || pick_onehot[j]) begin
          pick_wait_q[j] <= '0;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!active) port_late == '0)
  else $error("a ready write went unacknowledged for more than %0d cycles", ACK_BOUND);

  assert property (@(posedge clk) disable iff (!active) pick_late == '0)
  else $error("a commit candidate went unpicked for more than %0d cycles", PICK_BOUND);

  // The pick bound proof of the commit selection assumes that a candidate stays one until
  // its pick or a hold of its stream.
  for (genvar j = 0; j < NW; j++) begin : g_stay
    assert property (@(posedge clk) disable iff (!active)
      commit_req[j] && !pick_onehot[j] |=> commit_req[j] || tracker_hold[j])
    else $error("commit candidate %0d dropped out before its pick", j);
  end

  // B PER ID
  // W may lead its AW, so AWs and WLASTs are paired in order as both arrive. The pairing
  // works on blocking copies, and the assertions read the registered counts, so a pair
  // made at a clock edge owes its B from the next cycle.
  int unsigned b_owed [1 << ID_W];
  int unsigned b_owed_q [1 << ID_W];
  int unsigned aw_open [$];
  int unsigned wlast_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < (1 << ID_W); i++) begin
        b_owed[i] = 0;
      end
      aw_open.delete();
      wlast_open = 0;
    end else begin
      if (axi_bvalid && axi_bready && (b_owed[axi_bid] > 0)) begin
        b_owed[axi_bid] = b_owed[axi_bid] - 1;
      end
      if (axi_awvalid && axi_awready) begin
        aw_open.push_back(int'(axi_awid));
      end
      if (axi_wvalid && axi_wready && axi_wlast) begin
        wlast_open = wlast_open + 1;
      end
      while ((aw_open.size() > 0) && (wlast_open > 0)) begin
        automatic int unsigned id = aw_open.pop_front();
        b_owed[id] = b_owed[id] + 1;
        wlast_open = wlast_open - 1;
      end
    end
    b_owed_q <= b_owed;
  end

  logic b_allowed;

  assign b_allowed = (b_owed_q[axi_bid] > 0);

  assert property (@(posedge clk) disable iff (!active) axi_bvalid |-> b_allowed)
  else $error("B for ID %0x with no burst of that ID past its WLAST", axi_bid);

  // R PER ID
  // Open bursts per ID in AR order, and the registered count, head length and beat.
  int unsigned r_len [1 << ID_W][$];
  int unsigned r_count_q [1 << ID_W];
  int unsigned r_head_q [1 << ID_W];
  int unsigned r_beat_q [1 << ID_W];
  logic        r_open;
  logic        r_last_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < (1 << ID_W); i++) begin
        r_len[i].delete();
        r_count_q[i] <= 0;
        r_head_q[i]  <= 0;
        r_beat_q[i]  <= 0;
      end
    end else begin
      if (axi_rvalid && axi_rready && (r_len[axi_rid].size() > 0)) begin
        if (axi_rlast) begin
          void'(r_len[axi_rid].pop_front());
          r_beat_q[axi_rid] <= 0;
        end else begin
          r_beat_q[axi_rid] <= r_beat_q[axi_rid] + 1;
        end
      end
      if (axi_arvalid && axi_arready) begin
        r_len[axi_arid].push_back(int'(axi_arlen));
      end
      r_count_q[axi_rid]  <= r_len[axi_rid].size();
      r_head_q[axi_rid]   <= (r_len[axi_rid].size() > 0) ? r_len[axi_rid][0] : 0;
      r_count_q[axi_arid] <= r_len[axi_arid].size();
      r_head_q[axi_arid]  <= (r_len[axi_arid].size() > 0) ? r_len[axi_arid][0] : 0;
    end
  end

  assign r_open          = (r_count_q[axi_rid] > 0);
  assign r_last_expected = r_open && (r_beat_q[axi_rid] == r_head_q[axi_rid]);

  assert property (@(posedge clk) disable iff (!active) axi_rvalid |-> r_open)
  else $error("R beat for ID %0x with no open burst of that ID", axi_rid);

  assert property (@(posedge clk) disable iff (!active) axi_rvalid |-> axi_rlast == r_last_expected)
  else
    $error(
        "RLAST %0b on beat %0d of the oldest open burst of ID %0x",
        axi_rlast,
        r_beat_q[axi_rid],
        axi_rid
    );

endmodule

bind mkc_iocu mkc_iocu_order_props #(
  .NUM_WR_TRACKERS (NUM_WR_TRACKERS),
  .NUM_STREAMS     (NUM_STREAMS)
) u_mkc_iocu_order_props (
  .clk               (clk),
  .rst_n             (rst_n),
  .axi_awvalid       (axi_awvalid),
  .axi_awready       (axi_awready),
  .axi_awid          (axi_awid),
  .axi_wvalid        (axi_wvalid),
  .axi_wready        (axi_wready),
  .axi_wlast         (axi_wlast),
  .axi_bvalid        (axi_bvalid),
  .axi_bready        (axi_bready),
  .axi_bid           (axi_bid),
  .axi_arvalid       (axi_arvalid),
  .axi_arready       (axi_arready),
  .axi_arid          (axi_arid),
  .axi_arlen         (axi_arlen),
  .axi_rvalid        (axi_rvalid),
  .axi_rready        (axi_rready),
  .axi_rid           (axi_rid),
  .axi_rlast         (axi_rlast),
  .fab_txrsp_valid   (fab_txrsp_valid),
  .fab_txrsp         (fab_txrsp),
  .fab_txdat_valid   (fab_txdat_valid),
  .fab_txdat         (fab_txdat),
  .fab_rxrsp_valid   (fab_rxrsp_valid),
  .fab_rxrsp         (fab_rxrsp),
  .fe_all_wr_alloc   (fe_all_wr_alloc),
  .wt_oe_drop_retire (wt_oe_drop_retire),
  .oe_wt_abort_vec   (oe_wt_abort_vec),
  .wt_cu_fail        (wt_cu_fail),
  .cu_oe_hold        (cu_oe_hold),
  .cu_all_stream_state (cu_all_stream_state),
  .ack_credit_count  (u_fabric_port.ack_credit_count),
  .commit_req        (u_order_engine.u_commit_select.commit_req),
  .tracker_hold      (u_order_engine.u_commit_select.tracker_hold),
  .pick_onehot       (u_order_engine.u_commit_select.pick_onehot),
  .pick_credit_ok    (u_order_engine.u_commit_select.credit_ok)
);
