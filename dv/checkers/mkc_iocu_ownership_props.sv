// Line ownership, tags, credits and resend bound of the bridge, with the unit proofs' assumptions.
module mkc_iocu_ownership_props
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 512,
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_SLICES      = 8
) (
  input logic                       clk,
  input logic                       rst_n,

  // FABRIC PORTS
  input logic                       fab_txreq_rd_valid,
  input mkc_fab_req_t               fab_txreq_rd,
  input logic                       fab_txreq_rd_credit,
  input logic                       fab_txreq_wr_valid,
  input mkc_fab_req_t               fab_txreq_wr,
  input logic                       fab_txreq_wr_credit,
  input logic                       fab_txrsp_valid,
  input mkc_fab_ack_t               fab_txrsp,
  input logic                       fab_txrsp_credit,
  input logic                       fab_txdat_valid,
  input logic                       fab_txdat_credit,
  input logic                       fab_rxreq_valid,
  input mkc_fab_rxreq_t             fab_rxreq,
  input logic                       fab_rxreq_credit,
  input logic                       fab_rxrsp_valid,
  input mkc_fab_rxrsp_t             fab_rxrsp,
  input logic                       fab_rxrsp_credit,
  input logic                       fab_rxdat_valid,
  input mkc_fab_rdat_t              fab_rxdat,
  input logic                       fab_rxdat_credit,

  // UNIT EDGES
  input mkc_wr_alloc_t              fe_all_wr_alloc,
  input mkc_rd_alloc_t              fe_all_rd_alloc,
  input logic                       wt_fe_tag_free_valid,
  input mkc_idx_t                   wt_fe_tag_free_idx,
  input logic                       rt_fe_tag_free_valid,
  input mkc_idx_t                   rt_fe_tag_free_idx,
  input mkc_ack_t                   oe_all_ack_q,
  input logic                       fp_oe_ack_credit_ok,
  input logic [NUM_WR_TRACKERS-1:0] wt_oe_cmp_ok_vec,
  input logic [NUM_WR_TRACKERS-1:0] wt_oe_abort_ack_vec,
  input mkc_idx_event_t             wt_oe_drop_retire,
  input mkc_idx_event_t             rt_oe_release,
  input logic [NUM_WR_TRACKERS-1:0] oe_wt_blocked,
  input logic [NUM_RD_TRACKERS-1:0] oe_rt_blocked,
  input logic [NUM_WR_TRACKERS-1:0] wt_fp_req_vec,
  input logic [NUM_RD_TRACKERS-1:0] rt_fp_req_vec,
  input mkc_tag_event_t             fp_all_wr_req_sent,
  input mkc_tag_event_t             fp_all_rd_req_sent,
  input mkc_rx_rsp_t                fp_all_rx_rsp,
  input mkc_idx_event_t             rt_read_done   // last R beat of a read line read out
);

  localparam int unsigned NW = NUM_WR_TRACKERS;
  localparam int unsigned NR = NUM_RD_TRACKERS;
  localparam int unsigned NT = NW + NR;
  localparam int unsigned ROWS = LINE_BITS / DATA_WIDTH;
  localparam int unsigned COUNT_W = 32;

  // Cycle 1 after reset begins at the first rising edge that sees rst_n high.
  logic           active;
  logic [63:0]    cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      cycle  <= '0;
    end else begin
      active <= 1'b1;
      cycle  <= cycle + 1'b1;
    end
  end

  // PORT EVENTS
  logic            wr_new;
  logic            rd_new;
  logic            wr_resend;
  logic            rd_resend;
  logic [NT-1:0]   ack_at_port;
  logic [NT-1:0]   last_flit;
  logic [ROWS-1:0] rows_q [NT];

  assign wr_new    = fab_txreq_wr_valid & ~fab_txreq_wr.reserved;
  assign rd_new    = fab_txreq_rd_valid & ~fab_txreq_rd.reserved;
  assign wr_resend = fab_txreq_wr_valid & fab_txreq_wr.reserved;
  assign rd_resend = fab_txreq_rd_valid & fab_txreq_rd.reserved;

  always_comb begin
    for (int unsigned t = 0; t < NT; t++) begin
      ack_at_port[t] = fab_txrsp_valid && (int'(fab_txrsp.tag) == int'(t));
      last_flit[t]   = fab_rxdat_valid && (int'(fab_rxdat.tag) == int'(t))
                     && ((rows_q[t] | (ROWS'(1) << fab_rxdat.beat)) == '1);
    end
  end

  // LINE OWNERSHIP
  // A write holds its line from its request until the cycle of its acknowledge, in which the
  // next operation may already send. A read holds it through its last data flit.
  logic           holding_q [NT];
  mkc_line_addr_t holding_line_q [NT];
  logic           wr_conflict;
  logic           rd_conflict;

  always_comb begin
    wr_conflict = wr_new && rd_new && (fab_txreq_wr.line_addr == fab_txreq_rd.line_addr);
    rd_conflict = 1'b0;
    for (int unsigned t = 0; t < NT; t++) begin
      if (holding_q[t] && !ack_at_port[t]) begin
        wr_conflict |= wr_new && (holding_line_q[t] == fab_txreq_wr.line_addr);
        rd_conflict |= rd_new && (holding_line_q[t] == fab_txreq_rd.line_addr);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned t = 0; t < NT; t++) begin
        holding_q[t] <= 1'b0;
        rows_q[t]    <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < NT; t++) begin
        if ((t < NW) && ack_at_port[t]) begin
          holding_q[t] <= 1'b0;
        end
        if (last_flit[t]) begin
          holding_q[t] <= 1'b0;
          rows_q[t]    <= '0;
        end else if (fab_rxdat_valid && (int'(fab_rxdat.tag) == int'(t))) begin
          rows_q[t] <= rows_q[t] | (ROWS'(1) << fab_rxdat.beat);
        end
      end
      if (wr_new) begin
        holding_q[fab_txreq_wr.tag]      <= 1'b1;
        holding_line_q[fab_txreq_wr.tag] <= fab_txreq_wr.line_addr;
        rows_q[fab_txreq_wr.tag]         <= '0;
      end
      if (rd_new) begin
        holding_q[fab_txreq_rd.tag]      <= 1'b1;
        holding_line_q[fab_txreq_rd.tag] <= fab_txreq_rd.line_addr;
        rows_q[fab_txreq_rd.tag]         <= '0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!active) !wr_conflict)
  else $error("write request for line %h while another operation holds it", fab_txreq_wr.line_addr);

  assert property (@(posedge clk) disable iff (!active) !rd_conflict)
  else $error("read request for line %h while another operation holds it", fab_txreq_rd.line_addr);

  // TRACKER GUARANTEES
  // What the line ownership proof assumes of the trackers and the fabric port: a new request
  // once per allocation from a tracker that asks for it unblocked, a drop only unsent and
  // unblocked, and a read released unsent or from the second cycle after its last flit.
  logic [NW-1:0] wr_sent_q;
  logic [NR-1:0] rd_sent_q;
  logic [NR-1:0] rd_last_q;
  logic [NR-1:0] rd_last_2_q;
  logic [NR-1:0] rd_last_now;

  always_comb begin
    for (int unsigned r = 0; r < NR; r++) begin
      rd_last_now[r] = last_flit[NW+r];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_sent_q   <= '0;
      rd_sent_q   <= '0;
      rd_last_q   <= '0;
      rd_last_2_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NW; t++) begin
        if (fe_all_wr_alloc.valid && fe_all_wr_alloc.has_tag && (int'(fe_all_wr_alloc.tag) == int'(t))) begin
          wr_sent_q[t] <= 1'b0;
        end else if (fp_all_wr_req_sent.valid && (int'(fp_all_wr_req_sent.tag) == int'(t))) begin
          wr_sent_q[t] <= 1'b1;
        end
      end
      for (int unsigned r = 0; r < NR; r++) begin
        if (fe_all_rd_alloc.valid && fe_all_rd_alloc.has_tag && (int'(fe_all_rd_alloc.tag) == int'(r))) begin
          rd_sent_q[r]   <= 1'b0;
          rd_last_q[r]   <= 1'b0;
          rd_last_2_q[r] <= 1'b0;
        end else begin
          if (fp_all_rd_req_sent.valid && (int'(fp_all_rd_req_sent.tag) == int'(r))) begin
            rd_sent_q[r] <= 1'b1;
          end
          rd_last_q[r]   <= rd_last_q[r] | rd_last_now[r];
          rd_last_2_q[r] <= rd_last_q[r];
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!active)
    fp_all_wr_req_sent.valid && !fp_all_wr_req_sent.resend |->
      wt_fp_req_vec[fp_all_wr_req_sent.tag] && !oe_wt_blocked[fp_all_wr_req_sent.tag] &&
      !wr_sent_q[fp_all_wr_req_sent.tag])
  else $error("write tag %0d sent without asking, blocked or twice", fp_all_wr_req_sent.tag);

  assert property (@(posedge clk) disable iff (!active)
    fp_all_rd_req_sent.valid && !fp_all_rd_req_sent.resend |->
      rt_fp_req_vec[fp_all_rd_req_sent.tag] && !oe_rt_blocked[fp_all_rd_req_sent.tag] &&
      !rd_sent_q[fp_all_rd_req_sent.tag])
  else $error("read tag %0d sent without asking, blocked or twice", fp_all_rd_req_sent.tag);

  assert property (@(posedge clk) disable iff (!active)
    wt_oe_drop_retire.valid |->
      !wr_sent_q[wt_oe_drop_retire.tag] && !oe_wt_blocked[wt_oe_drop_retire.tag])
  else $error("write tag %0d dropped after its request or while blocked", wt_oe_drop_retire.tag);

  assert property (@(posedge clk) disable iff (!active)
    rt_oe_release.valid |->
      (!rd_sent_q[rt_oe_release.tag] || rd_last_2_q[rt_oe_release.tag]) &&
      !(fp_all_rd_req_sent.valid && fp_all_rd_req_sent.tag == rt_oe_release.tag))
  else
    $error("read tag %0d released before the second cycle after its last flit", rt_oe_release.tag);

  // TAGS
  // A write tag is held from its allocation to one acknowledge or drop retire. A read tag is
  // released from the line chain once and read out once before it is allocated again.
  logic [NW-1:0] wr_held_q;
  logic [NW-1:0] wr_done_q;       // offered for an acknowledge in the previous cycle
  logic [NW-1:0] wr_acked_q;      // acknowledged in the previous cycle
  logic [NR-1:0] rd_held_q;
  logic [NR-1:0] rd_released_q;
  logic [NR-1:0] rd_out_q;
  logic [NT-1:0] retried_q;       // decoded retry, resend not yet picked

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_held_q     <= '0;
      wr_done_q     <= '0;
      wr_acked_q    <= '0;
      rd_held_q     <= '0;
      rd_released_q <= '0;
      rd_out_q      <= '0;
      retried_q     <= '0;
    end else begin
      wr_done_q  <= wt_oe_cmp_ok_vec | wt_oe_abort_ack_vec;
      wr_acked_q <= oe_all_ack_q.valid ? (NW'(1) << oe_all_ack_q.tag) : '0;
      if (oe_all_ack_q.valid) begin
        wr_held_q[oe_all_ack_q.tag] <= 1'b0;
      end
      if (wt_oe_drop_retire.valid) begin
        wr_held_q[wt_oe_drop_retire.tag] <= 1'b0;
      end
      if (fe_all_wr_alloc.valid && fe_all_wr_alloc.has_tag) begin
        wr_held_q[fe_all_wr_alloc.tag] <= 1'b1;
      end
      if (rt_oe_release.valid) begin
        rd_released_q[rt_oe_release.tag] <= 1'b1;
      end
      if (rt_read_done.valid) begin
        rd_out_q[rt_read_done.tag] <= 1'b1;
      end
      if (fe_all_rd_alloc.valid && fe_all_rd_alloc.has_tag) begin
        rd_held_q[fe_all_rd_alloc.tag]     <= 1'b1;
        rd_released_q[fe_all_rd_alloc.tag] <= 1'b0;
        rd_out_q[fe_all_rd_alloc.tag]      <= 1'b0;
      end
      if (fp_all_rx_rsp.valid && (fp_all_rx_rsp.kind == FAB_RETRY)) begin
        retried_q[fp_all_rx_rsp.is_read ? NW + int'(fp_all_rx_rsp.tag) : int'(fp_all_rx_rsp.tag)] <= 1'b1;
      end
      if (fp_all_wr_req_sent.valid && fp_all_wr_req_sent.resend) begin
        retried_q[fp_all_wr_req_sent.tag] <= 1'b0;
      end
      if (fp_all_rd_req_sent.valid && fp_all_rd_req_sent.resend) begin
        retried_q[NW+int'(fp_all_rd_req_sent.tag)] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!active)
    fe_all_wr_alloc.valid && fe_all_wr_alloc.has_tag |->
      wt_fe_tag_free_valid && (fe_all_wr_alloc.tag == wt_fe_tag_free_idx) &&
      !wr_held_q[fe_all_wr_alloc.tag])
  else $error("write tag %0d allocated while held or not offered", fe_all_wr_alloc.tag);

  assert property (@(posedge clk) disable iff (!active)
    oe_all_ack_q.valid |->
      wr_held_q[oe_all_ack_q.tag] && wr_done_q[oe_all_ack_q.tag] && !wr_acked_q[oe_all_ack_q.tag])
  else $error("write tag %0d acknowledged while not done or twice", oe_all_ack_q.tag);

  assert property (@(posedge clk) disable iff (!active) oe_all_ack_q.valid |-> $past(
      fp_oe_ack_credit_ok
  ))
  else $error("write tag %0d acknowledged without a response credit", oe_all_ack_q.tag);

  assert property (@(posedge clk) disable iff (!active)
    wt_oe_drop_retire.valid |->
      wr_held_q[wt_oe_drop_retire.tag] &&
      !(oe_all_ack_q.valid && oe_all_ack_q.tag == wt_oe_drop_retire.tag))
  else $error("write tag %0d dropped while free or acknowledged", wt_oe_drop_retire.tag);

  assert property (@(posedge clk) disable iff (!active)
    fe_all_rd_alloc.valid && fe_all_rd_alloc.has_tag |->
      rt_fe_tag_free_valid && (fe_all_rd_alloc.tag == rt_fe_tag_free_idx) &&
      (!rd_held_q[fe_all_rd_alloc.tag] ||
       (rd_released_q[fe_all_rd_alloc.tag] && rd_out_q[fe_all_rd_alloc.tag])))
  else $error("read tag %0d allocated before its release and read-out", fe_all_rd_alloc.tag);

  assert property (@(posedge clk) disable iff (!active)
    rt_oe_release.valid |-> rd_held_q[rt_oe_release.tag] && !rd_released_q[rt_oe_release.tag])
  else $error("read tag %0d released twice or while free", rt_oe_release.tag);

  assert property (@(posedge clk) disable iff (!active)
    rt_read_done.valid |-> rd_held_q[rt_read_done.tag] && !rd_out_q[rt_read_done.tag])
  else $error("read tag %0d read out twice or while free", rt_read_done.tag);

  assert property (@(posedge clk) disable iff (!active)
    fp_all_wr_req_sent.valid && fp_all_wr_req_sent.resend |-> retried_q[fp_all_wr_req_sent.tag])
  else $error("write tag %0d resent without a retry", fp_all_wr_req_sent.tag);

  assert property (@(posedge clk) disable iff (!active)
    fp_all_rd_req_sent.valid && fp_all_rd_req_sent.resend |-> retried_q[NW+int'(fp_all_rd_req_sent.tag)])
  else $error("read tag %0d resent without a retry", fp_all_rd_req_sent.tag);

  // CREDITS
  // Every credit the home has handed out is in the bridge's counter, in its input register, or
  // held by a message picked and not yet past the port. Every RX credit is with the home, in
  // the bridge's input register or owed back.
  logic [COUNT_W-1:0] home_tx_rd;
  logic [COUNT_W-1:0] home_tx_wr;
  logic [COUNT_W-1:0] home_tx_rsp;
  logic [COUNT_W-1:0] home_tx_dat;
  logic [COUNT_W-1:0] home_rx [3];
  logic [2:0]         rx_valid;
  logic [2:0]         rx_credit;
  logic [COUNT_W-1:0] rd_held_credits;
  logic [COUNT_W-1:0] wr_held_credits;
  logic [COUNT_W-1:0] rsp_held_credits;
  logic [COUNT_W-1:0] dat_held_credits;
  logic [COUNT_W-1:0] rx_owed [3];

  assign rx_valid  = {fab_rxdat_valid, fab_rxrsp_valid, fab_rxreq_valid};
  assign rx_credit = {fab_rxdat_credit, fab_rxrsp_credit, fab_rxreq_credit};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      home_tx_rd  <= '0;
      home_tx_wr  <= '0;
      home_tx_rsp <= '0;
      home_tx_dat <= '0;
      for (int channel = 0; channel < 3; channel++) home_rx[channel] <= '0;
    end else begin
      home_tx_rd  <= home_tx_rd + COUNT_W'(fab_txreq_rd_credit && active) - COUNT_W'(rd_new);
      home_tx_wr  <= home_tx_wr + COUNT_W'(fab_txreq_wr_credit && active) - COUNT_W'(wr_new);
      home_tx_rsp <= home_tx_rsp + COUNT_W'(fab_txrsp_credit && active) - COUNT_W'(fab_txrsp_valid);
      home_tx_dat <= home_tx_dat + COUNT_W'(fab_txdat_credit && active) - COUNT_W'(fab_txdat_valid);
      for (int channel = 0; channel < 3; channel++) begin
        home_rx[channel] <= home_rx[channel] + COUNT_W'(rx_credit[channel]) - COUNT_W'(rx_valid[channel]);
      end
    end
  end

  always_comb begin
    rd_held_credits  = COUNT_W'(u_fabric_port.u_rd_lane.credit_count)
                     + COUNT_W'(u_fabric_port.u_rd_lane.u_credit.credit_q) + COUNT_W'(rd_new);
    wr_held_credits  = COUNT_W'(u_fabric_port.u_wr_lane.credit_count)
                     + COUNT_W'(u_fabric_port.u_wr_lane.u_credit.credit_q) + COUNT_W'(wr_new);
    rsp_held_credits = COUNT_W'(u_fabric_port.ack_credit_count)
                     + COUNT_W'(u_fabric_port.u_ack_credit.credit_q) + COUNT_W'(fab_txrsp_valid);
    dat_held_credits = COUNT_W'(u_fabric_port.u_tx_data.credit_count)
                     + COUNT_W'(u_fabric_port.u_tx_data.u_credit.credit_q) + COUNT_W'(fab_txdat_valid)
                     + COUNT_W'(u_fabric_port.u_tx_data.issue_valid_s1);
    for (int k = 0; k < int'(WBUF_RD_LAT); k++) begin
      dat_held_credits += COUNT_W'(u_fabric_port.u_tx_data.pipe_valid_q[k]);
    end
    rx_owed[0] = COUNT_W'(u_fabric_port.u_rx.u_req_credit.owed_q) + COUNT_W'(u_fabric_port.u_rx.req_valid_s1);
    rx_owed[1] = COUNT_W'(u_fabric_port.u_rx.u_rsp_credit.owed_q) + COUNT_W'(u_fabric_port.u_rx.rsp_valid_s1);
    rx_owed[2] = COUNT_W'(u_fabric_port.u_rx.u_dat_credit.owed_q) + COUNT_W'(u_fabric_port.u_rx.dat_valid_s1);
  end

  assert property (@(posedge clk) disable iff (!active) home_tx_rd == rd_held_credits)
  else $error("read lane: %0d credits at the home, %0d in the bridge", home_tx_rd, rd_held_credits);

  assert property (@(posedge clk) disable iff (!active) home_tx_wr == wr_held_credits)
  else
    $error("write lane: %0d credits at the home, %0d in the bridge", home_tx_wr, wr_held_credits);

  assert property (@(posedge clk) disable iff (!active) home_tx_rsp == rsp_held_credits)
  else
    $error(
        "response channel: %0d credits at the home, %0d in the bridge",
        home_tx_rsp,
        rsp_held_credits
    );

  assert property (@(posedge clk) disable iff (!active) home_tx_dat == dat_held_credits)
  else
    $error(
        "data channel: %0d credits at the home, %0d in the bridge", home_tx_dat, dat_held_credits
    );

  for (genvar channel = 0; channel < 3; channel++) begin : g_rx
    assert property (@(posedge clk) disable iff (!active)
      home_rx[channel] + rx_owed[channel] == COUNT_W'(RX_CREDITS))
    else
      $error(
          "RX channel %0d: %0d credits at the home, %0d owed",
          channel,
          home_rx[channel],
          rx_owed[channel]
      );
  end

  // RESEND BOUND
  // The k-th retry from a slice is matched by its k-th credit grant, and a grant in the cycle
  // of the retry counts first. A retry at the port in cycle r whose grant is there in cycle g
  // is resent by cycle max(r + 2, g + 1) + N, N being the tracker count of its kind.
  mkc_slice_t  req_slice_q [NT];
  int unsigned retry_fifo [NUM_SLICES][$];
  int unsigned spare_grants [NUM_SLICES];
  logic        waiting_q [NT];
  logic        matched_q [NT];
  logic [63:0] retry_cycle_q [NT];
  logic [63:0] deadline_q [NT];
  logic        overdue;
  logic        wr_resend_ok;
  logic        rd_resend_ok;

  function automatic logic [63:0] resend_deadline(logic [63:0] retry_cycle,
                                                  logic [63:0] grant_cycle, int unsigned tag);
    logic [63:0] start;
    start = (retry_cycle + 2 > grant_cycle + 1) ? retry_cycle + 2 : grant_cycle + 1;
    return start + ((tag < NW) ? 64'(NW) : 64'(NR));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned t = 0; t < NT; t++) begin
        waiting_q[t] <= 1'b0;
        matched_q[t] <= 1'b0;
      end
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        retry_fifo[s].delete();
        spare_grants[s] = 0;
      end
    end else begin
      if (wr_new) req_slice_q[fab_txreq_wr.tag] <= fab_txreq_wr.slice;
      if (rd_new) req_slice_q[fab_txreq_rd.tag] <= fab_txreq_rd.slice;

      if (fab_rxreq_valid && (fab_rxreq.kind == FAB_CREDIT_GRANT) && (int'(fab_rxreq.slice) < int'(NUM_SLICES))) begin
        int unsigned slice;
        slice = int'(fab_rxreq.slice);
        if (retry_fifo[slice].size() != 0) begin
          int unsigned tag;
          tag = retry_fifo[slice].pop_front();
          matched_q[tag]  <= 1'b1;
          deadline_q[tag] <= resend_deadline(retry_cycle_q[tag], cycle, tag);
        end else begin
          spare_grants[slice]++;
        end
      end

      if (fab_rxrsp_valid && (fab_rxrsp.kind == FAB_RETRY) && (int'(fab_rxrsp.tag) < int'(NT))) begin
        int unsigned tag;
        int unsigned slice;
        tag   = int'(fab_rxrsp.tag);
        slice = int'(req_slice_q[tag]);
        waiting_q[tag]     <= 1'b1;
        retry_cycle_q[tag] <= cycle;
        if (spare_grants[slice] != 0) begin
          spare_grants[slice]--;
          matched_q[tag]  <= 1'b1;
          deadline_q[tag] <= resend_deadline(cycle, cycle, tag);
        end else begin
          matched_q[tag] <= 1'b0;
          retry_fifo[slice].push_back(tag);
        end
      end

      if (wr_resend) begin
        waiting_q[fab_txreq_wr.tag] <= 1'b0;
        matched_q[fab_txreq_wr.tag] <= 1'b0;
      end
      if (rd_resend) begin
        waiting_q[fab_txreq_rd.tag] <= 1'b0;
        matched_q[fab_txreq_rd.tag] <= 1'b0;
      end
    end
  end

  always_comb begin
    overdue = 1'b0;
    for (int unsigned t = 0; t < NT; t++) begin
      overdue |= waiting_q[t] && matched_q[t] && (cycle > deadline_q[t]);
    end
    wr_resend_ok = waiting_q[fab_txreq_wr.tag] && matched_q[fab_txreq_wr.tag];
    rd_resend_ok = waiting_q[fab_txreq_rd.tag] && matched_q[fab_txreq_rd.tag];
  end

  assert property (@(posedge clk) disable iff (!active) wr_resend |-> wr_resend_ok)
  else $error("write tag %0d resent without its retry and grant", fab_txreq_wr.tag);

  assert property (@(posedge clk) disable iff (!active) rd_resend |-> rd_resend_ok)
  else $error("read tag %0d resent without its retry and grant", fab_txreq_rd.tag);

  assert property (@(posedge clk) disable iff (!active) !overdue)
  else $error("a refused request was not resent within the resend bound");

endmodule

bind mkc_iocu mkc_iocu_ownership_props #(
  .DATA_WIDTH      (DATA_WIDTH),
  .NUM_WR_TRACKERS (NUM_WR_TRACKERS),
  .NUM_RD_TRACKERS (NUM_RD_TRACKERS),
  .NUM_SLICES      (NUM_SLICES)
) u_ownership_props (
  .rt_read_done (u_rd_tracker.rp_tt_read_done),
  .*
);
