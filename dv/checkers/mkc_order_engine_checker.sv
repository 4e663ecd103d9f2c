// Assertions on the ordering engine, bound into every instance.
module mkc_order_engine_checker
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_STREAMS     = 32
) (
  input logic                       clk,
  input logic                       rst_n,

  // PORTS
  input mkc_burst_alloc_t           fe_all_wburst_alloc,
  input mkc_wr_alloc_t              fe_all_wr_alloc,
  input mkc_rd_alloc_t              fe_all_rd_alloc,
  input mkc_burst_alloc_t           fe_all_rburst_alloc,
  input mkc_burst_release_t         oe_fe_rburst_release,
  input logic [NUM_WR_TRACKERS-1:0] wt_oe_cmp_ok_vec,
  input logic [NUM_WR_TRACKERS-1:0] wt_oe_abort_ack_vec,
  input mkc_idx_event_t             wt_oe_drop_retire,
  input mkc_idx_event_t             rt_oe_release,
  input logic                       fp_oe_ack_credit_ok,
  input mkc_ack_t                   oe_all_ack_q,
  input logic [NUM_WR_TRACKERS-1:0] oe_wt_blocked,
  input logic [NUM_RD_TRACKERS-1:0] oe_rt_blocked,
  input logic [NUM_STREAMS-1:0]     cu_oe_hold,
  input mkc_abort_t                 cu_all_abort,
  input logic [NUM_WR_TRACKERS-1:0] oe_wt_abort_vec,

  // ENGINE STATE
  input logic [NUM_WR_TRACKERS-1:0] wr_live_q,
  input logic [NUM_RD_TRACKERS-1:0] rd_live_q,
  input logic [NUM_WR_TRACKERS-1:0] wr_relaxed_q,
  input mkc_stream_t                wr_stream_q [NUM_WR_TRACKERS],
  input mkc_line_addr_t             wr_line_addr_q [NUM_WR_TRACKERS],
  input mkc_line_addr_t             rd_line_addr_q [NUM_RD_TRACKERS],
  input logic [NUM_WR_TRACKERS-1:0] wr_retire,
  input logic [NUM_RD_TRACKERS-1:0] rd_release_onehot,
  input logic [NUM_WR_TRACKERS-1:0] pick_onehot,
  input logic [NUM_WR_TRACKERS-1:0] picked_q,
  input logic [NUM_WR_TRACKERS-1:0] wr_dead_q,
  input logic                       choose_abort,
  input logic [NUM_WR_TRACKERS-1:0] row_q [NUM_WR_TRACKERS],
  input logic [FENCE_DEPTH-1:0]     fence_valid_q,
  input logic [FENCE_DEPTH-1:0]     fence_insert,
  input mkc_stream_t                fence_stream_q [FENCE_DEPTH],
  input mkc_stream_t                fence_insert_stream,
  input logic [NUM_WR_TRACKERS-1:0] fence_q [FENCE_DEPTH],
  input logic                       strict_push,
  input logic [7:0]                 strict_level,
  input logic                       relaxed_push,
  input logic                       relaxed_ready,
  input logic [NUM_WR_TRACKERS-1:0] wr_tail_q,
  input logic [NUM_RD_TRACKERS-1:0] rd_tail_q,
  input logic [NUM_WR_TRACKERS-1:0] wr_tail_by_wr,
  input logic [NUM_RD_TRACKERS-1:0] rd_tail_by_wr,
  input logic [NUM_WR_TRACKERS-1:0] wr_tail_by_rd,
  input logic [NUM_RD_TRACKERS-1:0] rd_tail_by_rd
);

  localparam int unsigned NW = NUM_WR_TRACKERS;
  localparam int unsigned NR = NUM_RD_TRACKERS;
  localparam int unsigned NE = NW + NR;

  logic [MAX_STREAMS-1:0] hold_all;

  assign hold_all = MAX_STREAMS'(cu_oe_hold);

  // ALLOCATION ORDER
  // Each write gets a sequence number at allocation, and each fence entry the number of
  // the first write allocated after its snapshot.
  logic [31:0] alloc_count_q;
  logic [31:0] seq_q [NW];
  logic [31:0] snap_q [FENCE_DEPTH];
  logic        wr_alloc_valid;
  logic        rd_alloc_valid;

  assign wr_alloc_valid = fe_all_wr_alloc.valid & fe_all_wr_alloc.has_tag;
  assign rd_alloc_valid = fe_all_rd_alloc.valid & fe_all_rd_alloc.has_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_count_q <= '0;
    end else if (wr_alloc_valid) begin
      alloc_count_q <= alloc_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NW; i++) begin
      if (wr_alloc_valid && (fe_all_wr_alloc.tag == IDX_W'(i))) begin
        seq_q[i] <= alloc_count_q;
      end
    end
    for (int unsigned e = 0; e < FENCE_DEPTH; e++) begin
      if (fence_insert[e]) begin
        snap_q[e] <= alloc_count_q;
      end
    end
  end

  logic [NW-1:0] cmp_ok_last_q;
  logic [FENCE_DEPTH-1:0] fence_insert_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_ok_last_q       <= '0;
      fence_insert_last_q <= '0;
    end else begin
      cmp_ok_last_q       <= wt_oe_cmp_ok_vec;
      fence_insert_last_q <= fence_insert;
    end
  end

  function automatic logic older_live(int unsigned j, int unsigned i);
    return wr_live_q[j] & (wr_stream_q[j] == wr_stream_q[i]) & (seq_q[j] < seq_q[i]);
  endfunction

  // AGE MATRIX
  // Every live row holds exactly the older unpicked live writes of its stream, so no bit
  // can point at a free or younger entry.
  logic row_wrong;
  int   row_wrong_index;

  always_comb begin
    row_wrong       = 1'b0;
    row_wrong_index = 0;
    for (int unsigned i = 0; i < NW; i++) begin
      if (wr_live_q[i]) begin
        for (int unsigned j = 0; j < NW; j++) begin
          if (row_q[i][j] != (older_live(j, i) & ~picked_q[j])) begin
            row_wrong       = 1'b1;
            row_wrong_index = int'(i);
          end
        end
      end
    end
  end

  a_age_row_exact :
  assert property (@(posedge clk) disable iff (!rst_n) !row_wrong)
  else $error("age row %0d differs from the live older writes of its stream", row_wrong_index);

  // FENCE VECTORS
  // A fence bit names a live write of the entry's stream allocated before its snapshot, and
  // a write seen with an OK completion loses its bit by the next cycle.
  logic fence_wrong;
  logic fence_stale;

  always_comb begin
    fence_wrong = 1'b0;
    fence_stale = 1'b0;
    for (int unsigned e = 0; e < FENCE_DEPTH; e++) begin
      if (fence_valid_q[e]) begin
        for (int unsigned j = 0; j < NW; j++) begin
          if (fence_q[e][j]) begin
            if (!wr_live_q[j] || (wr_stream_q[j] != fence_stream_q[e]) || (seq_q[j] >= snap_q[e])) begin
              fence_wrong = 1'b1;
            end
            if (cmp_ok_last_q[j] && !fence_insert_last_q[e]) begin
              fence_stale = 1'b1;
            end
          end
        end
      end
    end
  end

  a_fence_bit_live_older :
  assert property (@(posedge clk) disable iff (!rst_n) !fence_wrong)
  else $error("fence bit on a free, foreign or younger write");
  a_fence_bit_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) !fence_stale)
  else $error("fence bit survived an OK completion");

  // HAZARD CAM
  // Every live line has one tail and one unblocked op.
  logic [NE-1:0]   entry_live;
  logic [NE-1:0]   entry_tail;
  logic [NE-1:0]   entry_free_to_go;
  mkc_line_addr_t  entry_line [NE];
  logic            tail_count_wrong;
  logic            head_count_wrong;

  always_comb begin
    for (int unsigned k = 0; k < NW; k++) begin
      entry_live[k]       = wr_live_q[k];
      entry_tail[k]       = wr_tail_q[k];
      entry_free_to_go[k] = ~oe_wt_blocked[k];
      entry_line[k]       = wr_line_addr_q[k];
    end
    for (int unsigned k = 0; k < NR; k++) begin
      entry_live[NW+k]       = rd_live_q[k];
      entry_tail[NW+k]       = rd_tail_q[k];
      entry_free_to_go[NW+k] = ~oe_rt_blocked[k];
      entry_line[NW+k]       = rd_line_addr_q[k];
    end
  end

  always_comb begin
    tail_count_wrong = 1'b0;
    head_count_wrong = 1'b0;
    for (int unsigned k = 0; k < NE; k++) begin
      if (entry_live[k]) begin
        int unsigned tails;
        int unsigned heads;
        tails = 0;
        heads = 0;
        for (int unsigned m = 0; m < NE; m++) begin
          if (entry_live[m] && (entry_line[m] == entry_line[k])) begin
            tails += int'(entry_tail[m]);
            heads += int'(entry_free_to_go[m]);
          end
        end
        if (tails != 1) begin
          tail_count_wrong = 1'b1;
        end
        if (heads != 1) begin
          head_count_wrong = 1'b1;
        end
      end
    end
  end

  a_cam_one_tail :
  assert property (@(posedge clk) disable iff (!rst_n) !tail_count_wrong)
  else $error("a live line has no tail or two tails");
  a_cam_one_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n) !head_count_wrong)
  else $error("a live line has no unblocked op or two");
  a_cam_one_match_wr :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({wr_tail_by_wr, rd_tail_by_wr}))
  else $error("new write matched two tails");
  a_cam_one_match_rd :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({wr_tail_by_rd, rd_tail_by_rd}))
  else $error("new read matched two tails");

  // COMMIT PICK
  // Legality is rebuilt from sequence numbers, independent of the age matrix.
  logic        pick_valid;
  int unsigned pick_index;
  logic        pick_legal;

  always_comb begin
    pick_valid = |pick_onehot;
    pick_index = 0;
    for (int unsigned i = 0; i < NW; i++) begin
      if (pick_onehot[i]) begin
        pick_index = i;
      end
    end
    pick_legal = fp_oe_ack_credit_ok & wr_live_q[pick_index] & ~picked_q[pick_index]
               & ~hold_all[wr_stream_q[pick_index]];
    if (choose_abort) begin
      pick_legal &= wt_oe_abort_ack_vec[pick_index];
    end else begin
      pick_legal &= wt_oe_cmp_ok_vec[pick_index];
      if (!wr_relaxed_q[pick_index]) begin
        for (int unsigned j = 0; j < NW; j++) begin
          if (older_live(j, pick_index) && !picked_q[j] && !wr_dead_q[j]) begin
            pick_legal = 1'b0;
          end
        end
      end
    end
  end

  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick_onehot))
  else $error("more than one pick");
  a_pick_legal :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> pick_legal)
  else $error("illegal pick of write %0d", pick_index);
  a_ack_follows_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid |=> (oe_all_ack_q.valid && (oe_all_ack_q.tag == IDX_W'($past(
      pick_index
  ))) && (oe_all_ack_q.commit == !$past(
      choose_abort
  ))))
  else $error("acknowledge does not carry the last pick");
  a_ack_only_after_pick :
  assert property (@(posedge clk) disable iff (!rst_n) !pick_valid |=> !oe_all_ack_q.valid)
  else $error("acknowledge without a pick");
  a_picked_is_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
    picked_q == (oe_all_ack_q.valid ? (NW'(1) << oe_all_ack_q.tag) : '0))
  else $error("picked vector and acknowledge disagree");
  a_ack_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    oe_all_ack_q.valid |-> !oe_wt_blocked[oe_all_ack_q.tag])
  else $error("acknowledge of a blocked write");

  // FAILURE HOLD
  // An abort acknowledge on a write that no abort vector marked means the write failed
  // itself. Its stream must be held from the first such cycle through its own broadcast,
  // since a pick would clear its column before the broadcast reads it. A write that was
  // live and younger in the stream at that point, or at the broadcast, never commits.
  logic [NW-1:0] marked_q;
  logic [NW-1:0] broadcast_q;
  logic [NW-1:0] doomed_q;
  logic [NW-1:0] broadcast_now;
  logic [NW-1:0] failed_shown;
  logic [NW-1:0] tracker_held;
  logic [NW-1:0] doomed_now;
  logic [NW-1:0] doomed_new;

  assign broadcast_now = cu_all_abort.valid ? (NW'(1) << cu_all_abort.tag) : '0;
  assign failed_shown  = wt_oe_abort_ack_vec & wr_live_q & ~marked_q & ~broadcast_q;

  always_comb begin
    for (int unsigned j = 0; j < NW; j++) begin
      tracker_held[j] = hold_all[wr_stream_q[j]];
      doomed_now[j]   = doomed_q[j];
      doomed_new[j]   = 1'b0;
      for (int unsigned k = 0; k < NW; k++) begin
        if (older_live(k, j)) begin
          doomed_now[j] |= failed_shown[k];
          doomed_new[j] |= failed_shown[k] | broadcast_now[k];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked_q    <= '0;
      broadcast_q <= '0;
      doomed_q    <= '0;
    end else begin
      for (int unsigned j = 0; j < NW; j++) begin
        if (wr_alloc_valid && (fe_all_wr_alloc.tag == IDX_W'(j))) begin
          marked_q[j]    <= 1'b0;
          broadcast_q[j] <= 1'b0;
          doomed_q[j]    <= 1'b0;
        end else begin
          marked_q[j]    <= marked_q[j] | oe_wt_abort_vec[j];
          broadcast_q[j] <= broadcast_q[j] | broadcast_now[j];
          doomed_q[j]    <= doomed_q[j] | (wr_live_q[j] & doomed_new[j]);
        end
      end
    end
  end

  a_failure_held :
  assert property (@(posedge clk) disable iff (!rst_n) (failed_shown & ~tracker_held) == '0)
  else
    $error(
        "failed write %h shows its abort acknowledge on a stream that is not held",
        failed_shown & ~tracker_held
    );
  a_no_commit_after_failure :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pick_valid && !choose_abort) |-> !doomed_now[pick_index])
  else $error("write %0d picked for commit after an older write of its stream failed", pick_index);

  // ABORT VECTOR
  a_abort_vec_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cu_all_abort.valid |-> (oe_wt_abort_vec == '0))
  else $error("abort vector without a broadcast");
  a_abort_vec_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    (oe_wt_abort_vec & ~(wr_live_q & ~picked_q)) == '0)
  else $error("abort vector marks a free or picked write");

  // CAPACITY
  a_strict_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) strict_push |-> (32'(strict_level) < NR))
  else $error("strict read FIFO overflow");
  a_relaxed_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) relaxed_push |-> relaxed_ready)
  else $error("relaxed read FIFO overflow");

  // NEIGHBOUR OBLIGATIONS
  a_wr_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_alloc_valid |-> ((32'(fe_all_wr_alloc.tag) < NW) && !wr_live_q[fe_all_wr_alloc.tag]))
  else $error("write allocation of a live tag");
  a_rd_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_alloc_valid |-> ((32'(fe_all_rd_alloc.tag) < NR) && !rd_live_q[fe_all_rd_alloc.tag]))
  else $error("read allocation of a live tag");
  a_drop_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    wt_oe_drop_retire.valid |-> (wr_live_q[wt_oe_drop_retire.tag] && !picked_q[wt_oe_drop_retire.tag]
                                 && !oe_wt_blocked[wt_oe_drop_retire.tag]))
  else $error("drop of a free, picked or blocked write");
  a_read_release_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    rt_oe_release.valid |-> (rd_live_q[rt_oe_release.tag] && !oe_rt_blocked[rt_oe_release.tag]))
  else $error("release of a free or blocked read");
  a_completion_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((wt_oe_cmp_ok_vec | wt_oe_abort_ack_vec) & ~wr_live_q) == '0)
  else $error("completion flag on a free write");
  a_completion_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wt_oe_cmp_ok_vec & wt_oe_abort_ack_vec) == '0)
  else $error("write both OK and to be aborted");
  a_abort_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    cu_all_abort.valid |-> (wr_live_q[cu_all_abort.tag]
                            && (wr_stream_q[cu_all_abort.tag] == cu_all_abort.stream)))
  else $error("abort broadcast for a free write or the wrong stream");
  a_abort_no_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cu_all_abort.valid && wr_alloc_valid) |-> (fe_all_wr_alloc.stream != cu_all_abort.stream))
  else $error("tagged write allocated in the abort cycle of its stream");

  // WRITE BURST COUNTS
  // Every accepted write burst ends with exactly one last op, and no more bursts can wait to be
  // split than there are write burst entries.
  logic [31:0] wburst_accepted_q;
  logic [31:0] wburst_split_q;
  logic [31:0] wburst_accepted_d;
  logic [31:0] wburst_split_d;

  assign wburst_accepted_d = wburst_accepted_q + 32'(fe_all_wburst_alloc.valid);
  assign wburst_split_d    = wburst_split_q + 32'(fe_all_wr_alloc.valid & fe_all_wr_alloc.last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wburst_accepted_q <= '0;
      wburst_split_q    <= '0;
    end else begin
      wburst_accepted_q <= wburst_accepted_d;
      wburst_split_q    <= wburst_split_d;
    end
  end

  a_split_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wburst_split_d <= wburst_accepted_d) && (wburst_accepted_d - wburst_split_d <= NW))
  else
    $error(
        "write bursts split (%0d) out of step with bursts accepted (%0d)",
        wburst_split_d,
        wburst_accepted_d
    );

  // READ RELEASE ORDER
  // A read burst is released only after every older burst of its AXI ID, and only a strict
  // burst can come back with an error it did not have at acceptance.
  logic [31:0]   rburst_count_q;
  logic [NR-1:0] rburst_pending_q;
  logic [NR-1:0] rburst_relaxed_q;
  logic [NR-1:0] rburst_err_q;
  logic [31:0]   rburst_seq_q [NR];
  mkc_axi_id_t   rburst_id_q [NR];
  logic          release_overtakes;
  logic          release_unknown;
  int unsigned   release_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rburst_count_q   <= '0;
      rburst_pending_q <= '0;
      rburst_relaxed_q <= '0;
      rburst_err_q     <= '0;
    end else begin
      if (oe_fe_rburst_release.valid) begin
        rburst_pending_q[oe_fe_rburst_release.burst] <= 1'b0;
      end
      if (fe_all_rburst_alloc.valid) begin
        rburst_count_q                              <= rburst_count_q + 1'b1;
        rburst_pending_q[fe_all_rburst_alloc.burst] <= 1'b1;
        rburst_relaxed_q[fe_all_rburst_alloc.burst] <= fe_all_rburst_alloc.relaxed;
        rburst_err_q[fe_all_rburst_alloc.burst]     <= fe_all_rburst_alloc.err;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fe_all_rburst_alloc.valid) begin
      rburst_seq_q[fe_all_rburst_alloc.burst] <= rburst_count_q;
      rburst_id_q[fe_all_rburst_alloc.burst]  <= fe_all_rburst_alloc.id;
    end
  end

  always_comb begin
    release_index     = 32'(oe_fe_rburst_release.burst);
    release_unknown   = (release_index >= NR) || !rburst_pending_q[release_index];
    release_overtakes = 1'b0;
    if (!release_unknown) begin
      for (int unsigned k = 0; k < NR; k++) begin
        if (rburst_pending_q[k] && (rburst_id_q[k] == rburst_id_q[release_index])
            && (rburst_seq_q[k] < rburst_seq_q[release_index])) begin
          release_overtakes = 1'b1;
        end
      end
    end
  end

  a_release_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    oe_fe_rburst_release.valid |-> !release_unknown)
  else $error("release of read burst %0d, which is not waiting", oe_fe_rburst_release.burst);
  a_release_id_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    oe_fe_rburst_release.valid |-> !release_overtakes)
  else
    $error("read burst %0d released ahead of an older burst of its ID", oe_fe_rburst_release.burst);
  a_release_err_strict :
  assert property (@(posedge clk) disable iff (!rst_n)
    (oe_fe_rburst_release.valid && oe_fe_rburst_release.err && !release_unknown)
    |-> (!rburst_relaxed_q[release_index] || rburst_err_q[release_index]))
  else
    $error("relaxed read burst %0d released with an error of its own", oe_fe_rburst_release.burst);

  // COVER POINTS
  logic alloc_meets_retire;
  logic alloc_meets_pick;
  logic snapshot_meets_completion;
  logic lookup_meets_leaving_tail;
  logic lookup_meets_leaving_read;
  logic same_cycle_line;
  logic ack_strict_commit;
  mkc_stream_t ack_stream;
  logic [NE-1:0] entry_leaving;

  assign entry_leaving = {rd_release_onehot, wr_retire};

  always_comb begin
    alloc_meets_retire        = 1'b0;
    alloc_meets_pick          = 1'b0;
    snapshot_meets_completion = 1'b0;
    lookup_meets_leaving_tail = 1'b0;
    lookup_meets_leaving_read = 1'b0;
    for (int unsigned j = 0; j < NW; j++) begin
      if (wr_alloc_valid && (wr_stream_q[j] == fe_all_wr_alloc.stream)) begin
        alloc_meets_retire |= wr_live_q[j] & wr_retire[j];
        alloc_meets_pick |= pick_onehot[j];
      end
      if ((|fence_insert) && wr_live_q[j] && (wr_stream_q[j] == fence_insert_stream)) begin
        snapshot_meets_completion |= (wt_oe_cmp_ok_vec[j] & ~cmp_ok_last_q[j]) | wr_retire[j];
      end
    end
    for (int unsigned k = 0; k < NE; k++) begin
      if (entry_live[k] && entry_tail[k] && entry_leaving[k]
          && ((wr_alloc_valid && (entry_line[k] == fe_all_wr_alloc.line_addr))
              || (rd_alloc_valid && (entry_line[k] == fe_all_rd_alloc.line_addr)))) begin
        lookup_meets_leaving_tail = 1'b1;
        lookup_meets_leaving_read |= (k >= NW);
      end
    end
    same_cycle_line   = wr_alloc_valid & rd_alloc_valid
                      & (fe_all_wr_alloc.line_addr == fe_all_rd_alloc.line_addr);
    ack_strict_commit = oe_all_ack_q.valid & oe_all_ack_q.commit & ~wr_relaxed_q[oe_all_ack_q.tag];
    ack_stream        = wr_stream_q[oe_all_ack_q.tag];
  end

  cover_alloc_at_retire :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_meets_retire);
  cover_alloc_at_pick :
  cover property (@(posedge clk) disable iff (!rst_n) alloc_meets_pick);
  cover_snapshot_at_completion :
  cover property (@(posedge clk) disable iff (!rst_n) snapshot_meets_completion);
  cover_fence_full_read_waits :
  cover property (@(posedge clk) disable iff (!rst_n) (&fence_valid_q) && (strict_level != '0));
  cover_strict_commits_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
    ack_strict_commit ##1 (ack_strict_commit && (ack_stream == $past(
      ack_stream
  ))));
  cover_commit_abort_alternate :
  cover property (@(posedge clk) disable iff (!rst_n)
    (oe_all_ack_q.valid && oe_all_ack_q.commit) ##1 (oe_all_ack_q.valid && !oe_all_ack_q.commit)
    ##1 (oe_all_ack_q.valid && oe_all_ack_q.commit));
  cover_lookup_at_tail_leave :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_meets_leaving_tail);
  cover_lookup_at_read_tail_leave :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_meets_leaving_read);
  cover_write_and_read_one_line :
  cover property (@(posedge clk) disable iff (!rst_n) same_cycle_line);
  cover_relaxed_behind_strict :
  cover property (@(posedge clk) disable iff (!rst_n) strict_push && fe_all_rburst_alloc.relaxed);
  cover_abort_meets_strict_push :
  cover property (@(posedge clk) disable iff (!rst_n)
    cu_all_abort.valid && strict_push && (fe_all_rburst_alloc.stream == cu_all_abort.stream));

  // FAILURE CORNERS
  logic relaxed_ok_at_failure;
  logic fail_after_younger_done;

  always_comb begin
    relaxed_ok_at_failure   = 1'b0;
    fail_after_younger_done = 1'b0;
    for (int unsigned k = 0; k < NW; k++) begin
      if (failed_shown[k]) begin
        logic has_younger;
        logic younger_open;
        has_younger  = 1'b0;
        younger_open = 1'b0;
        for (int unsigned j = 0; j < NW; j++) begin
          if (older_live(k, j) && !picked_q[j]) begin
            has_younger = 1'b1;
            younger_open |= ~(wt_oe_cmp_ok_vec[j] | wt_oe_abort_ack_vec[j]);
            relaxed_ok_at_failure |= wr_relaxed_q[j] & wt_oe_cmp_ok_vec[j];
          end
        end
        fail_after_younger_done |= has_younger & ~younger_open;
      end
    end
  end

  cover_relaxed_ok_at_older_failure :
  cover property (@(posedge clk) disable iff (!rst_n) relaxed_ok_at_failure);
  cover_fail_after_younger_completed :
  cover property (@(posedge clk) disable iff (!rst_n) fail_after_younger_done);

  // SAME-LINE CHAIN
  // A dead write with a live write of another stream ahead of it on its line and one of a
  // third stream behind it.
  logic chain_middle_dead;

  always_comb begin
    chain_middle_dead = 1'b0;
    for (int unsigned k = 0; k < NW; k++) begin
      if (wr_live_q[k] && wr_dead_q[k]) begin
        logic        has_older;
        mkc_stream_t older_stream;
        has_older    = 1'b0;
        older_stream = '0;
        for (int unsigned j = 0; j < NW; j++) begin
          if (wr_live_q[j] && (wr_line_addr_q[j] == wr_line_addr_q[k])
              && (wr_stream_q[j] != wr_stream_q[k]) && (seq_q[j] < seq_q[k])) begin
            has_older    = 1'b1;
            older_stream = wr_stream_q[j];
          end
        end
        for (int unsigned m = 0; m < NW; m++) begin
          if (has_older && wr_live_q[m] && (wr_line_addr_q[m] == wr_line_addr_q[k])
              && (wr_stream_q[m] != wr_stream_q[k]) && (wr_stream_q[m] != older_stream)
              && (seq_q[m] > seq_q[k])) begin
            chain_middle_dead = 1'b1;
          end
        end
      end
    end
  end

  cover_same_line_chain_middle_contained :
  cover property (@(posedge clk) disable iff (!rst_n) chain_middle_dead);

  // FULL POOLS AND ACKNOWLEDGE CREDIT
  // With no acknowledge in its register, a low credit flag means the response counter is zero.
  logic ack_waiting;

  assign ack_waiting = |((wt_oe_cmp_ok_vec | wt_oe_abort_ack_vec) & ~picked_q);

  cover_write_trackers_full :
  cover property (@(posedge clk) disable iff (!rst_n) &wr_live_q);
  cover_read_trackers_full :
  cover property (@(posedge clk) disable iff (!rst_n) &rd_live_q);
  cover_credit_zero_ack :
  cover property (@(posedge clk) disable iff (!rst_n)
    !fp_oe_ack_credit_ok && !oe_all_ack_q.valid && ack_waiting);

  // REACH COUNTS
  // Directed top-level tests read these by hierarchical name to show that they hit their corner.
  int unsigned reach_lookup_at_read_tail_leave;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reach_lookup_at_read_tail_leave <= 0;
    end else if (lookup_meets_leaving_read) begin
      reach_lookup_at_read_tail_leave <= reach_lookup_at_read_tail_leave + 1;
    end
  end

endmodule

bind mkc_order_engine mkc_order_engine_checker #(
  .NUM_WR_TRACKERS (NUM_WR_TRACKERS),
  .NUM_RD_TRACKERS (NUM_RD_TRACKERS),
  .NUM_STREAMS     (NUM_STREAMS)
) u_checker (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .fe_all_wburst_alloc   (fe_all_wburst_alloc),
  .fe_all_wr_alloc       (fe_all_wr_alloc),
  .fe_all_rd_alloc       (fe_all_rd_alloc),
  .fe_all_rburst_alloc   (fe_all_rburst_alloc),
  .oe_fe_rburst_release  (oe_fe_rburst_release),
  .wt_oe_cmp_ok_vec      (wt_oe_cmp_ok_vec),
  .wt_oe_abort_ack_vec   (wt_oe_abort_ack_vec),
  .wt_oe_drop_retire     (wt_oe_drop_retire),
  .rt_oe_release         (rt_oe_release),
  .fp_oe_ack_credit_ok   (fp_oe_ack_credit_ok),
  .oe_all_ack_q          (oe_all_ack_q),
  .oe_wt_blocked         (oe_wt_blocked),
  .oe_rt_blocked         (oe_rt_blocked),
  .cu_oe_hold            (cu_oe_hold),
  .cu_all_abort          (cu_all_abort),
  .oe_wt_abort_vec       (oe_wt_abort_vec),
  .wr_live_q             (wr_live_q),
  .rd_live_q             (rd_live_q),
  .wr_relaxed_q          (wr_relaxed_q),
  .wr_stream_q           (wr_stream_q),
  .wr_line_addr_q        (wr_line_addr_q),
  .rd_line_addr_q        (rd_line_addr_q),
  .wr_retire             (wr_retire),
  .rd_release_onehot     (rd_release_onehot),
  .pick_onehot           (pick_onehot),
  .picked_q              (picked_q),
  .wr_dead_q             (wr_dead_q),
  .choose_abort          (u_commit_select.choose_abort),
  .row_q                 (u_age_matrix.row_q),
  .fence_valid_q         (u_fence.u_fence_queue.valid_q),
  .fence_insert          (u_fence.u_fence_queue.insert_onehot),
  .fence_stream_q        (u_fence.u_fence_queue.stream_q),
  .fence_insert_stream   (u_fence.u_fence_queue.insert_stream),
  .fence_q               (u_fence.u_fence_queue.fence_q),
  .strict_push           (u_fence.strict_push),
  .strict_level          (8'(u_fence.ready_count_q) + 8'(u_fence.waiting_count_q)),
  .relaxed_push          (u_fence.u_relaxed_fifo.in_valid),
  .relaxed_ready         (u_fence.u_relaxed_fifo.in_ready),
  .wr_tail_q             (u_hazard_cam.wr_tail_q),
  .rd_tail_q             (u_hazard_cam.rd_tail_q),
  .wr_tail_by_wr         (u_hazard_cam.wr_tail_by_wr),
  .rd_tail_by_wr         (u_hazard_cam.rd_tail_by_wr),
  .wr_tail_by_rd         (u_hazard_cam.wr_tail_by_rd),
  .rd_tail_by_rd         (u_hazard_cam.rd_tail_by_rd)
);
