// Write tracker assertions, checked against a shadow of the burst and tag events.
module mkc_wr_tracker_checker
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_STREAMS     = 32
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       axi_bvalid,
  input logic                       axi_bready,
  input logic [ID_W-1:0]            axi_bid,
  input logic [1:0]                 axi_bresp,
  input logic                       wt_fe_tag_free_valid,
  input mkc_idx_t                   wt_fe_tag_free_idx,
  input mkc_burst_alloc_t           fe_all_wburst_alloc,
  input mkc_wr_alloc_t              fe_all_wr_alloc,
  input mkc_wline_t                 fe_wt_wline,
  input logic [NUM_WR_TRACKERS-1:0] oe_wt_blocked,
  input logic [NUM_WR_TRACKERS-1:0] oe_wt_abort_vec,
  input mkc_ack_t                   oe_all_ack_q,
  input logic [NUM_WR_TRACKERS-1:0] wt_oe_cmp_ok_vec,
  input logic [NUM_WR_TRACKERS-1:0] wt_oe_abort_ack_vec,
  input mkc_idx_event_t             wt_oe_drop_retire,
  input logic [NUM_WR_TRACKERS-1:0] wt_fp_req_vec,
  input logic [NUM_WR_TRACKERS-1:0] wt_fp_data_vec,
  input mkc_tag_event_t             fp_all_wr_req_sent,
  input mkc_rx_req_t                fp_all_rx_req,
  input mkc_rx_rsp_t                fp_all_rx_rsp,
  input mkc_idx_event_t             cu_wt_timeout,
  input logic [NUM_WR_TRACKERS-1:0] wt_cu_wait_vec
);

  // A record holds one accepted write burst until its B handshake and the retirement of its
  // tagged lines, which an early B goes ahead of. A new burst takes the lowest free record. At
  // most the table size plus the two B output registers can owe a B, so the records run out only
  // if a B or a retirement is lost.
  localparam int unsigned RECORDS = 256;
  localparam int unsigned RECORD_W = $clog2(RECORDS);
  localparam int unsigned NUM_IDS = 1 << ID_W;

  typedef logic [RECORD_W-1:0] record_t;
  typedef logic [MAX_TRACKERS-1:0] tag_vec_t;

  // TAG SHADOW
  tag_vec_t tag_live_q;
  tag_vec_t tag_wline_q;
  tag_vec_t tag_aborted_q;
  tag_vec_t tag_sent_q;
  tag_vec_t cmp_ok_q;
  tag_vec_t abort_ack_q;
  tag_vec_t tag_unsent_timeout_q;   // timed out before its request, answered then
  record_t  tag_record_q [MAX_TRACKERS];

  tag_vec_t req_vec;
  tag_vec_t blocked_vec;
  tag_vec_t data_vec;
  tag_vec_t wait_vec;
  tag_vec_t cmp_ok_vec;
  tag_vec_t abort_ack_vec;

  assign req_vec       = tag_vec_t'(wt_fp_req_vec);
  assign blocked_vec   = tag_vec_t'(oe_wt_blocked);
  assign data_vec      = tag_vec_t'(wt_fp_data_vec);
  assign wait_vec      = tag_vec_t'(wt_cu_wait_vec);
  assign cmp_ok_vec    = tag_vec_t'(wt_oe_cmp_ok_vec);
  assign abort_ack_vec = tag_vec_t'(wt_oe_abort_ack_vec);

  // BURST RECORDS
  logic [RECORDS-1:0]  rec_live_q;
  mkc_axi_id_t         rec_id_q [RECORDS];
  mkc_idx_t            rec_burst_q [RECORDS];
  int unsigned         rec_seq_q [RECORDS];
  logic                rec_late_q [RECORDS];
  logic                rec_err_q [RECORDS];
  logic                rec_split_q [RECORDS];
  logic                rec_wlast_q [RECORDS];
  logic                rec_abort_acked_q [RECORDS];
  int unsigned         rec_tagged_q [RECORDS];
  int unsigned         rec_acked_q [RECORDS];
  int unsigned         rec_dropped_q [RECORDS];
  int unsigned         rec_answered_q [RECORDS];
  int unsigned         rec_decided_q [RECORDS];
  logic [RECORDS-1:0]  rec_held;
  record_t             burst_record_q [MAX_TRACKERS];
  logic [MAX_TRACKERS-1:0] burst_used_q;
  int unsigned         id_alloc_seq_q [NUM_IDS];
  int unsigned         id_b_seq_q [NUM_IDS];

  // EVENT RECORDS
  logic    record_free;
  record_t new_record;
  logic    late_sampled;
  logic    op_same;
  logic    wlast_same;
  record_t op_record;
  record_t wlast_record;
  record_t ack_record;
  record_t drop_record;
  record_t timeout_record;
  logic    unsent_timeout;
  logic    drop_decides;
  logic    b_handshake;
  logic    b_holding_q;
  logic    b_new;
  logic    b_found;
  record_t b_record;
  logic    b_complete;
  logic    b_retired;
  logic    b_resp_ok;
  record_t old_record;
  logic    old_finished;

  // RECORD ALLOCATION
  for (genvar r = 0; r < RECORDS; r++) begin : g_record_held
    assign rec_held[r] = rec_live_q[r] | (rec_tagged_q[r] != rec_acked_q[r] + rec_dropped_q[r]);
  end

  always_comb begin
    record_free = 1'b0;
    new_record  = '0;
    for (int r = RECORDS - 1; r >= 0; r--) begin
      if (!rec_held[r]) begin
        record_free = 1'b1;
        new_record  = record_t'(r);
      end
    end
  end

  // The front end samples the mode at the AW handshake, and its checker compares it there.
  assign late_sampled = fe_all_wburst_alloc.b_late;

  assign op_same      = fe_all_wburst_alloc.valid & (fe_all_wburst_alloc.burst == fe_all_wr_alloc.burst);
  assign wlast_same   = fe_all_wburst_alloc.valid & (fe_all_wburst_alloc.burst == fe_wt_wline.burst);
  assign op_record    = op_same ? new_record : burst_record_q[fe_all_wr_alloc.burst];
  assign wlast_record = wlast_same ? new_record : burst_record_q[fe_wt_wline.burst];
  assign ack_record   = tag_record_q[oe_all_ack_q.tag];
  assign drop_record  = tag_record_q[wt_oe_drop_retire.tag];
  assign timeout_record = tag_record_q[cu_wt_timeout.tag];

  // A timeout before the first send is taken unless the send goes in the same cycle.
  assign unsent_timeout = cu_wt_timeout.valid & ~tag_sent_q[cu_wt_timeout.tag] &
                          ~(fp_all_wr_req_sent.valid && !fp_all_wr_req_sent.resend &&
                            fp_all_wr_req_sent.tag == cu_wt_timeout.tag);
  assign drop_decides   = wt_oe_drop_retire.valid & ~tag_unsent_timeout_q[wt_oe_drop_retire.tag];
  assign b_handshake  = axi_bvalid & axi_bready;
  assign b_new        = axi_bvalid & ~b_holding_q;

  // B REFERENCE
  // The B on the bus must answer the oldest burst of its ID that has not been answered.
  always_comb begin
    b_found  = 1'b0;
    b_record = '0;
    for (int unsigned r = 0; r < RECORDS; r++) begin
      if (rec_live_q[r] && rec_id_q[r] == axi_bid && rec_seq_q[r] == id_b_seq_q[axi_bid]) begin
        b_found  = 1'b1;
        b_record = record_t'(r);
      end
    end
  end

  assign b_complete = rec_wlast_q[b_record] & rec_split_q[b_record];
  assign b_retired  = (rec_tagged_q[b_record] == rec_decided_q[b_record]);
  assign b_resp_ok  = axi_bresp == ((rec_err_q[b_record] |
                                     (rec_late_q[b_record] &
                                      (rec_abort_acked_q[b_record] | (rec_dropped_q[b_record] != 0) |
                                       (rec_answered_q[b_record] != 0)))) ?
                                    AXI_RESP_SLVERR : AXI_RESP_OKAY);

  assign old_record   = burst_record_q[fe_all_wburst_alloc.burst];
  assign old_finished = ~burst_used_q[fe_all_wburst_alloc.burst] | ~rec_live_q[old_record] |
                        (rec_burst_q[old_record] != fe_all_wburst_alloc.burst) |
                        (rec_wlast_q[old_record] & rec_split_q[old_record] &
                         (rec_tagged_q[old_record] == rec_acked_q[old_record] + rec_dropped_q[old_record]));

  // SHADOW UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_live_q    <= '0;
      tag_wline_q   <= '0;
      tag_aborted_q <= '0;
      tag_sent_q    <= '0;
      tag_unsent_timeout_q <= '0;
      cmp_ok_q      <= '0;
      abort_ack_q   <= '0;
      rec_live_q    <= '0;
      burst_used_q  <= '0;
      b_holding_q   <= 1'b0;
      for (int unsigned id = 0; id < NUM_IDS; id++) begin
        id_alloc_seq_q[id] <= 0;
        id_b_seq_q[id]     <= 0;
      end
      for (int unsigned r = 0; r < RECORDS; r++) begin
        rec_tagged_q[r]  <= 0;
        rec_acked_q[r]   <= 0;
        rec_dropped_q[r] <= 0;
      end
    end else begin
      cmp_ok_q    <= cmp_ok_vec;
      abort_ack_q <= abort_ack_vec;
      b_holding_q <= axi_bvalid & ~axi_bready;

      tag_aborted_q <= tag_aborted_q | (tag_vec_t'(oe_wt_abort_vec) & tag_live_q);

      if (fe_all_wburst_alloc.valid) begin
        rec_live_q[new_record]        <= 1'b1;
        rec_id_q[new_record]          <= fe_all_wburst_alloc.id;
        rec_burst_q[new_record]       <= fe_all_wburst_alloc.burst;
        rec_seq_q[new_record]         <= id_alloc_seq_q[fe_all_wburst_alloc.id];
        rec_late_q[new_record]        <= late_sampled;
        rec_err_q[new_record]         <= fe_all_wburst_alloc.err |
                                         (op_same & fe_all_wr_alloc.valid & ~fe_all_wr_alloc.has_tag);
        rec_split_q[new_record]       <= op_same & fe_all_wr_alloc.valid & fe_all_wr_alloc.last;
        rec_wlast_q[new_record]       <= wlast_same & fe_wt_wline.valid & fe_wt_wline.wlast;
        rec_tagged_q[new_record]      <= (op_same & fe_all_wr_alloc.valid & fe_all_wr_alloc.has_tag) ? 1 : 0;
        rec_acked_q[new_record]       <= 0;
        rec_dropped_q[new_record]     <= 0;
        rec_answered_q[new_record]    <= 0;
        rec_decided_q[new_record]     <= 0;
        rec_abort_acked_q[new_record] <= 1'b0;
        id_alloc_seq_q[fe_all_wburst_alloc.id] <= id_alloc_seq_q[fe_all_wburst_alloc.id] + 1;
        burst_record_q[fe_all_wburst_alloc.burst] <= new_record;
        burst_used_q[fe_all_wburst_alloc.burst]   <= 1'b1;
      end

      if (fe_all_wr_alloc.valid) begin
        if (!op_same) begin
          if (fe_all_wr_alloc.has_tag) begin
            rec_tagged_q[op_record] <= rec_tagged_q[op_record] + 1;
          end else begin
            rec_err_q[op_record] <= 1'b1;
          end
          if (fe_all_wr_alloc.last) begin
            rec_split_q[op_record] <= 1'b1;
          end
        end
        if (fe_all_wr_alloc.has_tag) begin
          tag_record_q[fe_all_wr_alloc.tag] <= op_record;
        end
      end

      if (fe_wt_wline.valid && fe_wt_wline.wlast && !wlast_same) begin
        rec_wlast_q[wlast_record] <= 1'b1;
      end

      if (oe_all_ack_q.valid) begin
        rec_acked_q[ack_record] <= rec_acked_q[ack_record] + 1;
        if (!oe_all_ack_q.commit) begin
          rec_abort_acked_q[ack_record] <= 1'b1;
        end
      end

      if (wt_oe_drop_retire.valid) begin
        rec_dropped_q[drop_record] <= rec_dropped_q[drop_record] + 1;
      end

      if (unsent_timeout) begin
        rec_answered_q[timeout_record] <= rec_answered_q[timeout_record] + 1;
      end

      // lines whose outcome is known, for the late B; up to three in a cycle, maybe of one record
      if (oe_all_ack_q.valid) begin
        rec_decided_q[ack_record] <= rec_decided_q[ack_record] + 1
                                     + ((drop_decides && drop_record == ack_record) ? 1 : 0)
                                     + ((unsent_timeout && timeout_record == ack_record) ? 1 : 0);
      end
      if (drop_decides && !(oe_all_ack_q.valid && drop_record == ack_record)) begin
        rec_decided_q[drop_record] <= rec_decided_q[drop_record] + 1
                                      + ((unsent_timeout && timeout_record == drop_record) ? 1 : 0);
      end
      if (unsent_timeout && !(oe_all_ack_q.valid && timeout_record == ack_record)
          && !(drop_decides && timeout_record == drop_record)) begin
        rec_decided_q[timeout_record] <= rec_decided_q[timeout_record] + 1;
      end

      if (b_handshake && b_found) begin
        rec_live_q[b_record] <= 1'b0;
        id_b_seq_q[axi_bid]  <= id_b_seq_q[axi_bid] + 1;
      end

      // tag life
      for (int unsigned i = 0; i < MAX_TRACKERS; i++) begin
        if ((oe_all_ack_q.valid && oe_all_ack_q.tag == mkc_idx_t'(i)) ||
            (wt_oe_drop_retire.valid && wt_oe_drop_retire.tag == mkc_idx_t'(i))) begin
          tag_live_q[i] <= 1'b0;
        end
        if (unsent_timeout && cu_wt_timeout.tag == mkc_idx_t'(i)) begin
          tag_unsent_timeout_q[i] <= 1'b1;
        end
        if (fe_all_wr_alloc.valid && fe_all_wr_alloc.has_tag && fe_all_wr_alloc.tag == mkc_idx_t'(i)) begin
          tag_live_q[i]           <= 1'b1;
          tag_wline_q[i]          <= 1'b0;
          tag_aborted_q[i]        <= 1'b0;
          tag_sent_q[i]           <= 1'b0;
          tag_unsent_timeout_q[i] <= 1'b0;
        end
        if (fe_wt_wline.valid && fe_wt_wline.has_tag && fe_wt_wline.tag == mkc_idx_t'(i)) begin
          tag_wline_q[i] <= 1'b1;
        end
        if (fp_all_wr_req_sent.valid && fp_all_wr_req_sent.tag == mkc_idx_t'(i)) begin
          tag_sent_q[i] <= 1'b1;
        end
      end
    end
  end

  // AXI B HANDSHAKE
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_bvalid && !axi_bready |=> axi_bvalid && $stable(
      axi_bid
  ) && $stable(
      axi_bresp
  ))
  else $error("B changed or dropped before bready");

  // B ORDER AND CONTENT
  a_b_owed :
  assert property (@(posedge clk) disable iff (!rst_n) b_new |-> b_found)
  else $error("B for ID %0h with no burst owing one", axi_bid);

  a_b_after_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) b_new && b_found |-> b_complete)
  else $error("B for ID %0h before the WLAST of its oldest burst", axi_bid);

  a_b_late_retired :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_new && b_found && rec_late_q[b_record] |-> b_retired)
  else $error("late B for ID %0h before every line retired", axi_bid);

  a_b_resp :
  assert property (@(posedge clk) disable iff (!rst_n) b_new && b_found |-> b_resp_ok)
  else $error("B for ID %0h has response %0d", axi_bid, axi_bresp);

  a_record_space :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_all_wburst_alloc.valid |-> record_free)
  else $error("more than %0d bursts owe a B or a line retirement", RECORDS);

  a_burst_reuse :
  assert property (@(posedge clk) disable iff (!rst_n) fe_all_wburst_alloc.valid |-> old_finished)
  else $error("burst entry %0d reallocated before its lines retired", fe_all_wburst_alloc.burst);

  // TAG LIFE
  a_tag_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_all_wr_alloc.valid && fe_all_wr_alloc.has_tag |-> !tag_live_q[fe_all_wr_alloc.tag])
  else $error("tag %0d allocated while live", fe_all_wr_alloc.tag);

  a_tag_offer_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    wt_fe_tag_free_valid |-> !tag_live_q[wt_fe_tag_free_idx])
  else $error("tag %0d offered while live", wt_fe_tag_free_idx);

  a_ack_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    oe_all_ack_q.valid |-> tag_live_q[oe_all_ack_q.tag])
  else $error("tag %0d retired by acknowledge while not live", oe_all_ack_q.tag);

  a_drop_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    wt_oe_drop_retire.valid |-> tag_live_q[wt_oe_drop_retire.tag])
  else $error("tag %0d drop retired while not live", wt_oe_drop_retire.tag);

  a_retire_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    oe_all_ack_q.valid && wt_oe_drop_retire.valid |-> oe_all_ack_q.tag != wt_oe_drop_retire.tag)
  else $error("tag %0d retired twice in one cycle", oe_all_ack_q.tag);

  a_drop_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
    wt_oe_drop_retire.valid |-> (tag_aborted_q[wt_oe_drop_retire.tag] ||
                                 tag_unsent_timeout_q[wt_oe_drop_retire.tag]) &&
                                tag_wline_q[wt_oe_drop_retire.tag] &&
                                !tag_sent_q[wt_oe_drop_retire.tag] &&
                                !blocked_vec[wt_oe_drop_retire.tag])
  else
    $error(
        "tag %0d drop retired while sent, blocked, neither aborted nor timed out, or W not in",
        wt_oe_drop_retire.tag
    );

  a_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    oe_all_ack_q.valid |-> (oe_all_ack_q.commit ? cmp_ok_q[oe_all_ack_q.tag] :
                                                  abort_ack_q[oe_all_ack_q.tag]))
  else $error("acknowledge of tag %0d without a matching completion", oe_all_ack_q.tag);

  // REQUESTS
  a_req_after_wline :
  assert property (@(posedge clk) disable iff (!rst_n)
    (req_vec & ~(tag_wline_q & tag_live_q)) == '0)
  else $error("write requests before its W line is in");

  a_req_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    (req_vec & (blocked_vec | tag_aborted_q | tag_unsent_timeout_q)) == '0)
  else $error("write requests while blocked, aborted or timed out");

  a_req_once :
  assert property (@(posedge clk) disable iff (!rst_n) (req_vec & tag_sent_q) == '0)
  else $error("write requests again after it was sent");

  a_sent_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    fp_all_wr_req_sent.valid && !fp_all_wr_req_sent.resend |-> req_vec[fp_all_wr_req_sent.tag])
  else $error("tag %0d sent without a request", fp_all_wr_req_sent.tag);

  a_wline_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_wt_wline.valid && fe_wt_wline.has_tag |->
      tag_live_q[fe_wt_wline.tag] ||
      (fe_all_wr_alloc.valid && fe_all_wr_alloc.has_tag && fe_all_wr_alloc.tag == fe_wt_wline.tag))
  else $error("W line for tag %0d that is not allocated", fe_wt_wline.tag);

  // LINE STATE
  a_cmp_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (cmp_ok_vec & abort_ack_vec) == '0)
  else $error("tag holds both an OK completion and an abort acknowledge");

  a_data_sent_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((data_vec | cmp_ok_vec | abort_ack_vec) & ~(tag_sent_q & tag_live_q)) == '0)
  else $error("data or completion state on a tag never sent");

  a_wait_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wait_vec & ~(tag_wline_q & tag_live_q)) == '0)
  else $error("timeout watch on a tag without its W line");

  a_wait_unanswered :
  assert property (@(posedge clk) disable iff (!rst_n) (wait_vec & tag_unsent_timeout_q) == '0)
  else $error("timeout watch on a tag that already timed out");

  a_timeout_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    cu_wt_timeout.valid |-> wait_vec[cu_wt_timeout.tag])
  else $error("timeout for tag %0d that is not waiting", cu_wt_timeout.tag);

  // COVER SHADOW
  // Grant, open retry, stream, age and relaxed bit of every tag, and the B mode of the last
  // burst of every AXI ID.
  tag_vec_t    tag_granted_q;
  tag_vec_t    tag_retry_open_q;
  tag_vec_t    tag_relaxed_q;
  mkc_stream_t tag_stream_q [MAX_TRACKERS];
  int unsigned tag_seq_q [MAX_TRACKERS];
  int unsigned op_count_q;
  logic        id_late_q [NUM_IDS];
  logic        grant_now;
  logic        retry_now;
  logic        completion_now;

  assign grant_now      = fp_all_rx_req.valid & (fp_all_rx_req.kind == FAB_DBGRANT)
                        & ~fp_all_rx_req.is_read;
  assign retry_now      = fp_all_rx_rsp.valid & (fp_all_rx_rsp.kind == FAB_RETRY)
                        & ~fp_all_rx_rsp.is_read;
  assign completion_now = fp_all_rx_rsp.valid & (fp_all_rx_rsp.kind == FAB_COMPLETION)
                        & ~fp_all_rx_rsp.is_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_granted_q    <= '0;
      tag_retry_open_q <= '0;
      op_count_q       <= 0;
    end else begin
      if (grant_now) begin
        tag_granted_q[fp_all_rx_req.tag] <= 1'b1;
      end
      if (retry_now) begin
        tag_retry_open_q[fp_all_rx_rsp.tag] <= 1'b1;
      end
      if (completion_now) begin
        tag_retry_open_q[fp_all_rx_rsp.tag] <= 1'b0;
      end
      if (fe_all_wr_alloc.valid && fe_all_wr_alloc.has_tag) begin
        tag_granted_q[fe_all_wr_alloc.tag]    <= 1'b0;
        tag_retry_open_q[fe_all_wr_alloc.tag] <= 1'b0;
        op_count_q                            <= op_count_q + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fe_all_wr_alloc.valid && fe_all_wr_alloc.has_tag) begin
      tag_relaxed_q[fe_all_wr_alloc.tag] <= fe_all_wr_alloc.relaxed;
      tag_stream_q[fe_all_wr_alloc.tag]  <= fe_all_wr_alloc.stream;
      tag_seq_q[fe_all_wr_alloc.tag]     <= op_count_q;
    end
    if (fe_all_wburst_alloc.valid) begin
      id_late_q[fe_all_wburst_alloc.id] <= fe_all_wburst_alloc.b_late;
    end
  end

  // COVER POINTS
  logic retry_older_than_done;
  logic mode_change_open_id;

  always_comb begin
    retry_older_than_done = 1'b0;
    for (int unsigned i = 0; i < NUM_WR_TRACKERS; i++) begin
      if (tag_live_q[i] && tag_retry_open_q[i]) begin
        for (int unsigned j = 0; j < NUM_WR_TRACKERS; j++) begin
          if (cmp_ok_vec[j] && !tag_relaxed_q[j] && (tag_stream_q[j] == tag_stream_q[i])
              && (tag_seq_q[j] > tag_seq_q[i])) begin
            retry_older_than_done = 1'b1;
          end
        end
      end
    end
  end

  assign mode_change_open_id = fe_all_wburst_alloc.valid
                             && (id_alloc_seq_q[fe_all_wburst_alloc.id]
                                 != id_b_seq_q[fe_all_wburst_alloc.id])
                             && (id_late_q[fe_all_wburst_alloc.id] != fe_all_wburst_alloc.b_late);

  cover_aborted_write_resent :
  cover property (@(posedge clk) disable iff (!rst_n)
    fp_all_wr_req_sent.valid && fp_all_wr_req_sent.resend && tag_aborted_q[fp_all_wr_req_sent.tag]);
  cover_wr_timeout_at_completion :
  cover property (@(posedge clk) disable iff (!rst_n)
    cu_wt_timeout.valid && completion_now && (fp_all_rx_rsp.tag == cu_wt_timeout.tag));
  cover_wr_timeout_before_grant :
  cover property (@(posedge clk) disable iff (!rst_n)
    cu_wt_timeout.valid && tag_sent_q[cu_wt_timeout.tag] && !tag_granted_q[cu_wt_timeout.tag]);
  cover_drop_waits_for_data :
  cover property (@(posedge clk) disable iff (!rst_n)
    (tag_live_q & tag_aborted_q & ~tag_wline_q & ~tag_sent_q) != '0);
  cover_drop_waits_for_predecessor :
  cover property (@(posedge clk) disable iff (!rst_n)
    (tag_live_q & tag_aborted_q & tag_wline_q & ~tag_sent_q & blocked_vec) != '0);
  cover_retry_older_than_completed :
  cover property (@(posedge clk) disable iff (!rst_n) retry_older_than_done);
  cover_early_late_one_id :
  cover property (@(posedge clk) disable iff (!rst_n) mode_change_open_id);

  // W data complete in the cycle its tag is allocated
  logic wline_at_alloc;

  assign wline_at_alloc = fe_wt_wline.valid & fe_wt_wline.has_tag & fe_all_wr_alloc.valid
                        & fe_all_wr_alloc.has_tag & (fe_all_wr_alloc.tag == fe_wt_wline.tag);

  cover_wline_at_alloc :
  cover property (@(posedge clk) disable iff (!rst_n) wline_at_alloc);

  // REACH COUNTS
  // Directed top-level tests read these by hierarchical name to show that they hit their corner.
  int unsigned reach_wline_at_alloc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reach_wline_at_alloc <= 0;
    end else if (wline_at_alloc) begin
      reach_wline_at_alloc <= reach_wline_at_alloc + 1;
    end
  end

  // UNUSED FIELDS
  logic unused_fields;
  assign unused_fields = ^{fe_all_wburst_alloc.relaxed,
                           fe_all_wburst_alloc.nosnoop,
                           fe_all_wr_alloc.line_addr,
                           fe_all_wr_alloc.nosnoop,
                           fe_wt_wline.full,
                           fp_all_rx_req.slice,
                           fp_all_rx_rsp.status,
                           fp_all_rx_rsp.slice};

endmodule

bind mkc_wr_tracker mkc_wr_tracker_checker #(
  .NUM_WR_TRACKERS (NUM_WR_TRACKERS),
  .NUM_STREAMS     (NUM_STREAMS)
) u_wr_tracker_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .axi_bvalid           (axi_bvalid),
  .axi_bready           (axi_bready),
  .axi_bid              (axi_bid),
  .axi_bresp            (axi_bresp),
  .wt_fe_tag_free_valid (wt_fe_tag_free_valid),
  .wt_fe_tag_free_idx   (wt_fe_tag_free_idx),
  .fe_all_wburst_alloc  (fe_all_wburst_alloc),
  .fe_all_wr_alloc      (fe_all_wr_alloc),
  .fe_wt_wline          (fe_wt_wline),
  .oe_wt_blocked        (oe_wt_blocked),
  .oe_wt_abort_vec      (oe_wt_abort_vec),
  .oe_all_ack_q         (oe_all_ack_q),
  .wt_oe_cmp_ok_vec     (wt_oe_cmp_ok_vec),
  .wt_oe_abort_ack_vec  (wt_oe_abort_ack_vec),
  .wt_oe_drop_retire    (wt_oe_drop_retire),
  .wt_fp_req_vec        (wt_fp_req_vec),
  .wt_fp_data_vec       (wt_fp_data_vec),
  .fp_all_wr_req_sent   (fp_all_wr_req_sent),
  .fp_all_rx_req        (fp_all_rx_req),
  .fp_all_rx_rsp        (fp_all_rx_rsp),
  .cu_wt_timeout        (cu_wt_timeout),
  .wt_cu_wait_vec       (wt_cu_wait_vec)
);
