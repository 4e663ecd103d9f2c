// Formal harness for the ordering engine with models of its neighbours.
module mkc_oe_formal
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_WR_TRACKERS = 4,
  parameter int unsigned NUM_RD_TRACKERS = 4,
  parameter int unsigned NUM_STREAMS     = 2,
  parameter bit          AGE_CHECKS      = 1'b1,
  parameter bit          FENCE_CHECKS    = 1'b1,
  parameter bit          CAM_CHECKS      = 1'b1
) (
  input  logic                       clk,
  input  logic                       rst_n,

  // FRONT END
  input  mkc_burst_alloc_t           fe_all_wburst_alloc,
  input  mkc_wr_alloc_t              fe_all_wr_alloc,
  input  mkc_burst_alloc_t           fe_all_rburst_alloc,
  input  mkc_rd_alloc_t              fe_all_rd_alloc,

  // WRITE AND READ TRACKERS
  input  logic [NUM_WR_TRACKERS-1:0] write_send,          // request goes to the fabric
  input  logic [NUM_WR_TRACKERS-1:0] write_complete,
  input  logic [NUM_WR_TRACKERS-1:0] write_complete_err,
  input  logic [NUM_WR_TRACKERS-1:0] write_fail,          // timeout or buffer double-bit error
  input  mkc_idx_event_t             wt_oe_drop_retire,
  input  mkc_idx_event_t             rt_oe_release,

  // FABRIC PORT AND CONTAINMENT
  input  logic                       fp_oe_ack_credit_ok,
  input  logic [NUM_STREAMS-1:0]     cu_oe_hold,
  input  mkc_abort_t                 cu_all_abort
);

  localparam int unsigned NW = NUM_WR_TRACKERS;
  localparam int unsigned NR = NUM_RD_TRACKERS;
  localparam int unsigned NS = NUM_STREAMS;
  localparam int unsigned NE = NW + NR;
  localparam int unsigned COUNT_W = $clog2(NW + 1) + 1;
  localparam bit ROW_CHECKS = AGE_CHECKS | FENCE_CHECKS;

  // DUT
  mkc_burst_release_t oe_fe_rburst_release;
  logic [NW-1:0]      wt_oe_cmp_ok_vec;
  logic [NW-1:0]      wt_oe_abort_ack_vec;
  mkc_ack_t           oe_all_ack_q;
  logic [NW-1:0]      oe_wt_blocked;
  logic [NR-1:0]      oe_rt_blocked;
  logic [NW-1:0]      oe_wt_abort_vec;
  logic [NS-1:0]      oe_cu_stream_busy;
  mkc_line_addr_t     oe_all_wr_line_addr [NW];
  mkc_line_addr_t     oe_all_rd_line_addr [NR];
  mkc_stream_t        oe_all_wr_stream [NW];
  mkc_stream_t        oe_all_rd_stream [NR];

  mkc_order_engine #(
    .NUM_WR_TRACKERS (NW),
    .NUM_RD_TRACKERS (NR),
    .NUM_STREAMS     (NS)
  ) u_dut (
    .clk                  (clk),
    .rst_n                (rst_n),
    .fe_all_wburst_alloc  (fe_all_wburst_alloc),
    .fe_all_wr_alloc      (fe_all_wr_alloc),
    .fe_all_rburst_alloc  (fe_all_rburst_alloc),
    .fe_all_rd_alloc      (fe_all_rd_alloc),
    .oe_fe_rburst_release (oe_fe_rburst_release),
    .wt_oe_cmp_ok_vec     (wt_oe_cmp_ok_vec),
    .wt_oe_abort_ack_vec  (wt_oe_abort_ack_vec),
    .wt_oe_drop_retire    (wt_oe_drop_retire),
    .rt_oe_release        (rt_oe_release),
    .fp_oe_ack_credit_ok  (fp_oe_ack_credit_ok),
    .oe_all_ack_q         (oe_all_ack_q),
    .oe_wt_blocked        (oe_wt_blocked),
    .oe_rt_blocked        (oe_rt_blocked),
    .cu_oe_hold           (cu_oe_hold),
    .cu_all_abort         (cu_all_abort),
    .oe_wt_abort_vec      (oe_wt_abort_vec),
    .oe_cu_stream_busy    (oe_cu_stream_busy),
    .oe_all_wr_line_addr  (oe_all_wr_line_addr),
    .oe_all_rd_line_addr  (oe_all_rd_line_addr),
    .oe_all_wr_stream     (oe_all_wr_stream),
    .oe_all_rd_stream     (oe_all_rd_stream)
  );

  // RESET
  // Reset is applied in the first cycle only.
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // EVENTS
  logic [NW-1:0]          write_alloc_onehot;
  logic [NR-1:0]          read_alloc_onehot;
  logic [NW-1:0]          acked;
  logic [NW-1:0]          dropped;
  logic [NW-1:0]          write_retire;
  logic [NR-1:0]          read_release;
  logic [NW-1:0]          broadcast_onehot;
  logic [NW-1:0]          failing;
  logic                   write_alloc;
  logic                   read_alloc;
  logic                   wburst_split;
  logic [MAX_STREAMS-1:0] hold_all;

  assign write_alloc        = fe_all_wr_alloc.valid & fe_all_wr_alloc.has_tag;
  assign read_alloc         = fe_all_rd_alloc.valid & fe_all_rd_alloc.has_tag;
  assign write_alloc_onehot = write_alloc ? (NW'(1) << fe_all_wr_alloc.tag) : '0;
  assign read_alloc_onehot  = read_alloc ? (NR'(1) << fe_all_rd_alloc.tag) : '0;
  assign acked              = oe_all_ack_q.valid ? (NW'(1) << oe_all_ack_q.tag) : '0;
  assign dropped            = wt_oe_drop_retire.valid ? (NW'(1) << wt_oe_drop_retire.tag) : '0;
  assign write_retire       = acked | dropped;
  assign read_release       = rt_oe_release.valid ? (NR'(1) << rt_oe_release.tag) : '0;
  assign broadcast_onehot   = cu_all_abort.valid ? (NW'(1) << cu_all_abort.tag) : '0;
  assign failing            = write_fail | (write_complete & write_complete_err);
  assign wburst_split       = fe_all_wr_alloc.valid & fe_all_wr_alloc.last;
  assign hold_all           = MAX_STREAMS'(cu_oe_hold);

  // WRITE TRACKER MODEL
  logic [NW-1:0]  write_live_q;
  logic [NW-1:0]  write_sent_q;
  logic [NW-1:0]  write_done_q;       // holds a completion
  logic [NW-1:0]  write_failed_q;
  logic [NW-1:0]  write_aborted_q;    // marked by the abort vector
  logic [NW-1:0]  write_broadcast_q;  // its latest failure has been broadcast
  logic [NW-1:0]  write_relaxed_q;
  mkc_stream_t    write_stream_q [NW];
  mkc_line_addr_t write_line_q [NW];
  logic [NW-1:0]  write_older_q [NW]; // bit k: write k was allocated earlier

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_live_q      <= '0;
      write_sent_q      <= '0;
      write_done_q      <= '0;
      write_failed_q    <= '0;
      write_aborted_q   <= '0;
      write_broadcast_q <= '0;
    end else begin
      write_live_q      <= (write_live_q & ~write_retire) | write_alloc_onehot;
      write_sent_q      <= (write_sent_q | write_send) & ~write_alloc_onehot;
      write_done_q      <= (write_done_q | write_complete) & ~write_alloc_onehot;
      write_failed_q    <= (write_failed_q | failing) & ~write_alloc_onehot;
      write_aborted_q   <= (write_aborted_q | oe_wt_abort_vec) & ~write_alloc_onehot;
      write_broadcast_q <= (write_broadcast_q | broadcast_onehot) & ~write_alloc_onehot & ~failing;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NW; i++) begin
      if (write_alloc_onehot[i]) begin
        write_stream_q[i]  <= fe_all_wr_alloc.stream;
        write_relaxed_q[i] <= fe_all_wr_alloc.relaxed;
        write_line_q[i]    <= fe_all_wr_alloc.line_addr;
        write_older_q[i]   <= write_live_q;
      end else if (write_alloc) begin
        write_older_q[i] <= write_older_q[i] & ~write_alloc_onehot;
      end
    end
  end

  // A write is doomed once an older write of its stream fails while it is live, or when
  // it is allocated behind a failure that has not been broadcast. A failure counts from
  // the cycle after it is seen, so a pick in the failure cycle itself is still free.
  logic [NW-1:0] write_doomed_q;
  logic          alloc_doomed;

  always_comb begin
    alloc_doomed = 1'b0;
    for (int unsigned k = 0; k < NW; k++) begin
      if (write_stream_q[k] == fe_all_wr_alloc.stream) begin
        alloc_doomed |= write_live_q[k] & (failing[k] | (write_failed_q[k] & ~write_broadcast_q[k]));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_doomed_q <= '0;
    end else begin
      for (int unsigned j = 0; j < NW; j++) begin
        if (write_alloc_onehot[j]) begin
          write_doomed_q[j] <= alloc_doomed;
        end else begin
          for (int unsigned k = 0; k < NW; k++) begin
            if (write_live_q[j] && write_older_q[j][k] && failing[k]
                && (write_stream_q[k] == write_stream_q[j])) begin
              write_doomed_q[j] <= 1'b1;
            end
          end
        end
      end
    end
  end

  assign wt_oe_cmp_ok_vec    = write_live_q & write_done_q & ~write_failed_q & ~write_aborted_q;
  assign wt_oe_abort_ack_vec = write_live_q & write_done_q & (write_failed_q | write_aborted_q);

  // Same-stream masks and the writes the model expects in each age row.
  logic [NW-1:0] same_stream [NW];
  logic [NW-1:0] expected_row [NW];

  always_comb begin
    for (int unsigned i = 0; i < NW; i++) begin
      for (int unsigned k = 0; k < NW; k++) begin
        same_stream[i][k] = (write_stream_q[k] == write_stream_q[i]);
      end
      expected_row[i] = write_live_q & write_older_q[i] & same_stream[i] & ~acked;
    end
  end

  // Every live, unacknowledged write of the stream younger than the broadcast write.
  logic [NW-1:0] expected_abort;

  always_comb begin
    for (int unsigned j = 0; j < NW; j++) begin
      expected_abort[j] = cu_all_abort.valid & write_live_q[j] & ~acked[j]
                        & write_older_q[j][cu_all_abort.tag]
                        & (write_stream_q[j] == cu_all_abort.stream);
    end
  end

  // DEAD WRITES
  // Dead from the broadcast that aborts the write or carries its own failure until its
  // retire. The current-cycle view counts this cycle's broadcast.
  logic [NW-1:0] write_dead_q;
  logic [NW-1:0] write_dead_now;

  assign write_dead_now = write_dead_q | ((expected_abort | broadcast_onehot) & write_live_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_dead_q <= '0;
    end else begin
      write_dead_q <= write_dead_now & ~write_retire;
    end
  end

  // READ TRACKER MODEL
  logic [NR-1:0]  read_live_q;
  mkc_line_addr_t read_line_q [NR];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_live_q <= '0;
    end else begin
      read_live_q <= (read_live_q & ~read_release) | read_alloc_onehot;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < NR; i++) begin
      if (read_alloc_onehot[i]) begin
        read_line_q[i] <= fe_all_rd_alloc.line_addr;
      end
    end
  end

  // BURSTS
  // Write bursts accepted and not fully split, and read burst entries not yet released. A
  // read burst entry is taken as free again at its release, which is the earliest rt could
  // free it.
  logic [COUNT_W-1:0] wburst_open_q;
  logic [NR-1:0]      rburst_busy_q;
  logic [NR-1:0]      rburst_alloc_onehot;
  logic [NR-1:0]      rburst_release_onehot;

  assign rburst_alloc_onehot   = fe_all_rburst_alloc.valid
                               ? (NR'(1) << fe_all_rburst_alloc.burst) : '0;
  assign rburst_release_onehot = oe_fe_rburst_release.valid
                               ? (NR'(1) << oe_fe_rburst_release.burst) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wburst_open_q <= '0;
      rburst_busy_q <= '0;
    end else begin
      wburst_open_q <= wburst_open_q + COUNT_W'(fe_all_wburst_alloc.valid) - COUNT_W'(wburst_split);
      rburst_busy_q <= (rburst_busy_q & ~rburst_release_onehot) | rburst_alloc_onehot;
    end
  end

  // CONTAINMENT MODEL
  // The hold is registered: a stream is held from the cycle after its failure is seen
  // through the cycle of its broadcast. Nothing holds it in the failure cycle itself.
  logic [NS-1:0] hold_needed;

  always_comb begin
    for (int unsigned s = 0; s < NS; s++) begin
      hold_needed[s] = 1'b0;
      for (int unsigned j = 0; j < NW; j++) begin
        if (write_stream_q[j] == STREAM_W'(s)) begin
          hold_needed[s] |= write_live_q[j] & write_failed_q[j] & ~write_broadcast_q[j];
        end
      end
    end
  end

  // ENVIRONMENT
  // A failure other than an error completion is a timeout or a double-bit error at data send,
  // so it hits a sent write still waiting for its completion.
  logic [NW-1:0] send_allowed;
  logic [NW-1:0] fail_allowed;

  assign send_allowed = write_live_q & ~oe_wt_blocked & ~write_sent_q & ~write_aborted_q;
  assign fail_allowed = write_sent_q & ~write_done_q & ~write_failed_q & ~write_complete;

  always_comb begin
    if (!rst_n) begin
      assume (!fe_all_wburst_alloc.valid);
      assume (!fe_all_wr_alloc.valid);
      assume (!fe_all_rburst_alloc.valid);
      assume (!fe_all_rd_alloc.valid);
      assume (write_send == '0);
      assume (write_complete == '0);
      assume (write_fail == '0);
      assume (!wt_oe_drop_retire.valid);
      assume (!rt_oe_release.valid);
      assume (!cu_all_abort.valid);
    end

    // write bursts and line ops
    if (fe_all_wburst_alloc.valid) begin
      assume (wburst_open_q < COUNT_W'(NW));
    end
    if (fe_all_wr_alloc.valid) begin
      assume ((wburst_open_q != '0) || fe_all_wburst_alloc.valid);
    end
    if (write_alloc) begin
      assume (32'(fe_all_wr_alloc.tag) < NW);
      assume (!write_live_q[fe_all_wr_alloc.tag]);
      assume (32'(fe_all_wr_alloc.stream) < NS);
      assume (!(cu_all_abort.valid && (cu_all_abort.stream == fe_all_wr_alloc.stream)));
    end

    // read bursts and line ops
    if (fe_all_rburst_alloc.valid) begin
      assume (32'(fe_all_rburst_alloc.burst) < NR);
      assume (!rburst_busy_q[fe_all_rburst_alloc.burst]);
      assume (fe_all_rburst_alloc.err || (32'(fe_all_rburst_alloc.stream) < NS));
    end
    if (read_alloc) begin
      assume (32'(fe_all_rd_alloc.tag) < NR);
      assume (!read_live_q[fe_all_rd_alloc.tag]);
    end
    if (rt_oe_release.valid) begin
      assume (32'(rt_oe_release.tag) < NR);
      assume (read_live_q[rt_oe_release.tag]);
      assume (!oe_rt_blocked[rt_oe_release.tag]);
    end

    // write tracker
    assume ((write_send & ~send_allowed) == '0);
    assume ((write_complete & ~(write_sent_q & ~write_done_q)) == '0);
    assume ((write_complete_err & ~write_complete) == '0);
    assume ((write_fail & ~fail_allowed) == '0);
    if (wt_oe_drop_retire.valid) begin
      assume (32'(wt_oe_drop_retire.tag) < NW);
      assume (write_live_q[wt_oe_drop_retire.tag]);
      assume (write_aborted_q[wt_oe_drop_retire.tag]);
      assume (!write_sent_q[wt_oe_drop_retire.tag]);
      assume (!oe_wt_blocked[wt_oe_drop_retire.tag]);
    end

    // containment
    assume ((hold_needed & ~cu_oe_hold) == '0);
    if (cu_all_abort.valid) begin
      assume (32'(cu_all_abort.tag) < NW);
      assume (write_live_q[cu_all_abort.tag]);
      assume (write_failed_q[cu_all_abort.tag]);
      assume (!write_broadcast_q[cu_all_abort.tag]);
      assume (cu_all_abort.stream == write_stream_q[cu_all_abort.tag]);
    end
  end

  // MODEL AGREEMENT
  // The engine's own copies of tracker state match the model while the tracker lives.
  always_comb begin
    if (rst_n) begin
      assert (u_dut.wr_live_q == write_live_q);
      assert (u_dut.rd_live_q == read_live_q);
      assert (u_dut.picked_q == acked);
      assert (!oe_all_ack_q.valid || (32'(oe_all_ack_q.tag) < NW));
      assert ((acked & write_failed_q & ~write_broadcast_q) == '0);
      assert ((write_live_q & write_sent_q & oe_wt_blocked) == '0);
      assert ((write_live_q & write_done_q & ~write_sent_q) == '0);
      assert ((write_sent_q & ~write_done_q & ~write_live_q) == '0);
      assert ((write_live_q & write_failed_q & ~write_sent_q) == '0);
      assert ((acked & ~(write_live_q & write_done_q)) == '0);
      for (int unsigned j = 0; j < NW; j++) begin
        if (write_live_q[j]) begin
          assert (32'(write_stream_q[j]) < NS);
          assert (oe_all_wr_stream[j] == write_stream_q[j]);
          assert (oe_all_wr_line_addr[j] == write_line_q[j]);
          assert (u_dut.wr_relaxed_q[j] == write_relaxed_q[j]);
        end
      end
      for (int unsigned j = 0; j < NR; j++) begin
        if (read_live_q[j]) begin
          assert (oe_all_rd_line_addr[j] == read_line_q[j]);
        end
      end
    end
  end

  // REACHABILITY
  // Covers show that the constrained neighbours still reach the races the proofs are about.
  logic [NW-1:0] blocked_last_q;
  logic          strict_ack_last_q;
  mkc_stream_t   ack_stream_last_q;
  logic          strict_ack;
  logic          alloc_meets_retire;
  logic          snapshot_meets_completion;
  logic [NW-1:0] insert_stream_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_last_q    <= '0;
      strict_ack_last_q <= 1'b0;
      ack_stream_last_q <= '0;
    end else begin
      blocked_last_q    <= oe_wt_blocked & write_live_q;
      strict_ack_last_q <= strict_ack;
      ack_stream_last_q <= write_stream_q[oe_all_ack_q.tag];
    end
  end

  assign strict_ack = oe_all_ack_q.valid & oe_all_ack_q.commit & ~write_relaxed_q[oe_all_ack_q.tag];

  // a commit picked in the failure cycle of an older write of its stream, and a broadcast
  // going out while another failure of its stream still waits for its own
  logic commit_meets_failure;
  logic broadcast_meets_failure;

  always_comb begin
    broadcast_meets_failure = 1'b0;
    for (int unsigned k = 0; k < NW; k++) begin
      broadcast_meets_failure |= cu_all_abort.valid & (cu_all_abort.tag != IDX_W'(k))
                               & write_live_q[k] & write_failed_q[k] & ~write_broadcast_q[k]
                               & (write_stream_q[k] == cu_all_abort.stream);
    end
  end

  always_comb begin
    commit_meets_failure = 1'b0;
    for (int unsigned j = 0; j < NW; j++) begin
      for (int unsigned k = 0; k < NW; k++) begin
        commit_meets_failure |= u_dut.pick_onehot[j] & ~u_dut.u_commit_select.choose_abort
                              & failing[k] & write_older_q[j][k]
                              & (write_stream_q[k] == write_stream_q[j]);
      end
    end
  end

  // a strict write committing past a dead write that still sits in its row
  logic commit_past_dead;

  always_comb begin
    commit_past_dead = 1'b0;
    for (int unsigned j = 0; j < NW; j++) begin
      commit_past_dead |= u_dut.pick_onehot[j] & ~u_dut.u_commit_select.choose_abort
                        & ~write_relaxed_q[j] & (|(u_dut.u_age_matrix.row_q[j] & write_dead_q));
    end
  end

  always_comb begin
    alloc_meets_retire        = 1'b0;
    snapshot_meets_completion = 1'b0;
    for (int unsigned j = 0; j < NW; j++) begin
      insert_stream_match[j] = (write_stream_q[j] == u_dut.u_fence.u_fence_queue.insert_stream);
      alloc_meets_retire |= write_alloc & write_live_q[j] & write_retire[j]
                          & (write_stream_q[j] == fe_all_wr_alloc.stream);
    end
    snapshot_meets_completion = (|u_dut.u_fence.u_fence_queue.insert_onehot)
                              & (|(insert_stream_match & write_live_q
                                   & (wt_oe_cmp_ok_vec | write_retire)));
  end

  always_comb begin
    if (rst_n) begin
      cover (alloc_meets_retire);
      cover (strict_ack && strict_ack_last_q
             && (write_stream_q[oe_all_ack_q.tag] == ack_stream_last_q));
      cover (oe_all_ack_q.valid && !oe_all_ack_q.commit);
      cover (wt_oe_drop_retire.valid);
      cover (oe_wt_abort_vec != '0);
      cover (commit_meets_failure);
      cover (commit_past_dead);
      cover (broadcast_meets_failure);
      cover (snapshot_meets_completion);
      cover (oe_fe_rburst_release.valid && oe_fe_rburst_release.err);
      cover ((blocked_last_q & ~oe_wt_blocked & write_live_q) != '0);
      cover (write_alloc && read_alloc && (fe_all_wr_alloc.line_addr == fe_all_rd_alloc.line_addr));
    end
  end

  // AGE ROWS AND DEAD WRITES
  // The fence proof needs these too, since a dead write must belong to the aborted stream.
  if (ROW_CHECKS) begin : g_rows
    always_comb begin
      if (rst_n) begin
        for (int unsigned i = 0; i < NW; i++) begin
          if (write_live_q[i]) begin
            assert ((u_dut.u_age_matrix.row_q[i] & ~write_live_q) == '0);  // free write
            assert ((u_dut.u_age_matrix.row_q[i] & ~write_older_q[i]) == '0);  // younger write
            assert ((u_dut.u_age_matrix.row_q[i] & ~same_stream[i]) == '0);
            assert ((u_dut.u_age_matrix.row_q[i] & acked) == '0);
            assert ((expected_row[i] & ~u_dut.u_age_matrix.row_q[i]) == '0);
          end
        end

        assert (oe_wt_abort_vec == expected_abort);

        assert (u_dut.wr_dead_q == write_dead_q);
        assert (u_dut.wr_dead == write_dead_now);
        assert ((write_dead_q & ~write_live_q) == '0);
        assert ((write_live_q & (write_aborted_q | write_broadcast_q) & ~write_dead_q) == '0);
        assert ((write_dead_q & ~(write_aborted_q | write_broadcast_q | write_failed_q)) == '0);
      end
    end
  end

  // AGE MATRIX AND COMMIT PICK
  if (AGE_CHECKS) begin : g_age
    logic [NW-1:0] commit_legal;
    logic [NW-1:0] abort_legal;
    logic [NW-1:0] commit_legal_q;
    logic [NW-1:0] abort_legal_q;
    logic          credit_q;

    // Legal candidates rebuilt from the model, compared with the acknowledge a cycle later.
    always_comb begin
      for (int unsigned i = 0; i < NW; i++) begin
        abort_legal[i]  = wt_oe_abort_ack_vec[i] & write_live_q[i] & ~acked[i]
                        & ~hold_all[write_stream_q[i]];
        commit_legal[i] = wt_oe_cmp_ok_vec[i] & write_live_q[i] & ~acked[i]
                        & ~hold_all[write_stream_q[i]]
                        & (write_relaxed_q[i] | ((expected_row[i] & ~write_dead_q) == '0));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        commit_legal_q <= '0;
        abort_legal_q  <= '0;
        credit_q       <= 1'b0;
      end else begin
        commit_legal_q <= commit_legal;
        abort_legal_q  <= abort_legal;
        credit_q       <= fp_oe_ack_credit_ok;
      end
    end

    always_comb begin
      if (rst_n) begin
        if (oe_all_ack_q.valid) begin
          assert (credit_q);
          if (oe_all_ack_q.commit) begin
            assert (commit_legal_q[oe_all_ack_q.tag]);
          end else begin
            assert (abort_legal_q[oe_all_ack_q.tag]);
          end
        end

        // Nothing commits behind a failure. A doomed write is either marked or still waits
        // behind a failed write whose broadcast has not gone.
        assert ((u_dut.pick_onehot & write_doomed_q & {NW{~u_dut.u_commit_select.choose_abort}})
                == '0);
        for (int unsigned j = 0; j < NW; j++) begin
          if (write_live_q[j] && write_doomed_q[j] && !acked[j] && !write_aborted_q[j]) begin
            assert ((u_dut.u_age_matrix.row_q[j] & write_live_q & write_failed_q
                     & ~write_broadcast_q) != '0);
          end
        end
      end
    end
  end

  // READ FENCES
  if (FENCE_CHECKS) begin : g_fence
    logic [FENCE_DEPTH-1:0] fence_valid;
    logic [FENCE_DEPTH-1:0] fence_insert;
    logic [FENCE_DEPTH-1:0] fence_take;
    logic [FENCE_DEPTH-1:0] fence_unfenced;
    logic [FENCE_DEPTH-1:0] fence_err;
    logic [FENCE_DEPTH-1:0] fence_mark;
    logic [NW-1:0]          fence_snapshot_q [FENCE_DEPTH];  // writes live at the snapshot
    logic [NW-1:0]          fence_bits [FENCE_DEPTH];
    mkc_stream_t            fence_stream [FENCE_DEPTH];
    mkc_stream_t            insert_stream;
    logic                   insert_unfenced;
    logic [NW-1:0]          expected_snapshot;
    logic [NW-1:0]          fence_last_q [FENCE_DEPTH];
    logic [FENCE_DEPTH-1:0] fence_valid_last_q;
    logic [FENCE_DEPTH-1:0] fence_failed_q;     // a write of its stream failed while it waited
    logic [FENCE_DEPTH-1:0] stream_failing;
    logic [FENCE_DEPTH-1:0] stream_failure_open; // a failure of its stream awaits its broadcast
    logic                   insert_failing;
    logic [NR-1:0]          strict_failed_q;      // the same, for strict FIFO slots
    logic [NR-1:0]          strict_occupied;
    logic [NR-1:0]          strict_failing;
    logic [NR-1:0]          strict_failure_open;
    logic                   push_failing;
    logic [NW-1:0]          cmp_ok_last_q;
    logic [NW-1:0]          retire_last_q;
    logic [NW-1:0]          dead_last_q;

    assign fence_valid     = u_dut.u_fence.u_fence_queue.valid_q;
    assign fence_insert    = u_dut.u_fence.u_fence_queue.insert_onehot;
    assign fence_take      = u_dut.u_fence.u_fence_queue.take_onehot;
    assign fence_unfenced  = u_dut.u_fence.u_fence_queue.unfenced_q;
    assign fence_err       = u_dut.u_fence.u_fence_queue.err_q;
    assign fence_mark      = u_dut.u_fence.u_fence_queue.mark;
    assign fence_bits      = u_dut.u_fence.u_fence_queue.fence_q;
    assign fence_stream    = u_dut.u_fence.u_fence_queue.stream_q;
    assign insert_stream   = u_dut.u_fence.u_fence_queue.insert_stream;
    assign insert_unfenced = u_dut.u_fence.u_fence_queue.insert_unfenced;

    // Writes a new fence must wait for: live writes of its stream that neither retire nor
    // hold an OK completion and are not dead, this cycle's broadcast included.
    always_comb begin
      insert_failing = 1'b0;
      for (int unsigned j = 0; j < NW; j++) begin
        expected_snapshot[j] = write_live_q[j] & ~write_retire[j] & ~wt_oe_cmp_ok_vec[j]
                             & ~write_dead_now[j] & (write_stream_q[j] == insert_stream)
                             & ~insert_unfenced;
        insert_failing |= write_live_q[j] & failing[j] & (write_stream_q[j] == insert_stream);
      end
      push_failing = 1'b0;
      for (int unsigned j = 0; j < NW; j++) begin
        push_failing |= write_live_q[j] & failing[j]
                      & (write_stream_q[j] == u_dut.u_fence.rburst_stream);
      end
      for (int unsigned k = 0; k < NR; k++) begin
        strict_occupied[k]     = 32'((k + NR - 32'(u_dut.u_fence.head_q)) % NR)
                               < (32'(u_dut.u_fence.ready_count_q)
                                  + 32'(u_dut.u_fence.waiting_count_q));
        strict_failing[k]      = 1'b0;
        strict_failure_open[k] = 1'b0;
        for (int unsigned j = 0; j < NW; j++) begin
          strict_failing[k]      |= write_live_q[j] & failing[j]
                                  & (write_stream_q[j] == u_dut.u_fence.strict_stream_q[k]);
          strict_failure_open[k] |= write_live_q[j] & write_failed_q[j] & ~write_broadcast_q[j]
                                  & (write_stream_q[j] == u_dut.u_fence.strict_stream_q[k]);
        end
      end
      for (int unsigned e = 0; e < FENCE_DEPTH; e++) begin
        stream_failing[e]      = 1'b0;
        stream_failure_open[e] = 1'b0;
        for (int unsigned j = 0; j < NW; j++) begin
          stream_failing[e]      |= write_live_q[j] & failing[j]
                                  & (write_stream_q[j] == fence_stream[e]);
          stream_failure_open[e] |= write_live_q[j] & write_failed_q[j] & ~write_broadcast_q[j]
                                  & (write_stream_q[j] == fence_stream[e]);
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int unsigned e = 0; e < FENCE_DEPTH; e++) begin
        if (fence_insert[e]) begin
          fence_snapshot_q[e] <= write_live_q & ~write_retire;
          fence_failed_q[e]   <= insert_failing | strict_failed_q[u_dut.u_fence.head_q];
        end else begin
          fence_snapshot_q[e] <= fence_snapshot_q[e] & ~write_retire;
          fence_failed_q[e]   <= fence_failed_q[e] | stream_failing[e];
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int unsigned k = 0; k < NR; k++) begin
        if (u_dut.u_fence.strict_push && (32'(u_dut.u_fence.tail_q) == k)) begin
          strict_failed_q[k] <= push_failing;
        end else begin
          strict_failed_q[k] <= strict_failed_q[k] | strict_failing[k];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fence_valid_last_q <= '0;
        cmp_ok_last_q      <= '0;
        retire_last_q      <= '0;
        dead_last_q        <= '0;
      end else begin
        fence_valid_last_q <= fence_valid;
        cmp_ok_last_q      <= wt_oe_cmp_ok_vec;
        retire_last_q      <= write_retire;
        dead_last_q        <= write_dead_now;
      end
    end

    always_ff @(posedge clk) begin
      fence_last_q <= fence_bits;
    end

    always_comb begin
      if (rst_n) begin
        if (fence_insert != '0) begin
          assert (u_dut.u_fence.u_fence_queue.snapshot == expected_snapshot);
        end

        for (int unsigned e = 0; e < FENCE_DEPTH; e++) begin
          if (fence_valid[e]) begin
            assert ((fence_bits[e] & ~write_live_q) == '0);  // free write
            assert ((fence_bits[e] & ~fence_snapshot_q[e]) == '0);  // younger write
            assert ((fence_bits[e] & write_dead_q) == '0);
            assert (!fence_unfenced[e] || (fence_bits[e] == '0));
            for (int unsigned j = 0; j < NW; j++) begin
              if (fence_bits[e][j]) begin
                assert (write_stream_q[j] == fence_stream[e]);
              end
            end
          end

          // An error completion never clears a bit: only an OK completion, a retire or a
          // death does, and a death leaves the entry marked.
          if (fence_valid[e] && fence_valid_last_q[e]) begin
            assert ((fence_last_q[e] & ~fence_bits[e]
                     & ~(cmp_ok_last_q | retire_last_q | dead_last_q)) == '0);
            if ((fence_last_q[e] & ~fence_bits[e] & ~(cmp_ok_last_q | retire_last_q)) != '0) begin
              assert (fence_err[e]);
            end
          end

          // A failure of the stream is broadcast before the entry can leave, which marks it.
          if (fence_valid[e] && !fence_unfenced[e] && fence_failed_q[e] && !fence_err[e]) begin
            assert (stream_failure_open[e]);
          end

          // Released without err only with every write passed and no failure seen.
          if (fence_take[e] && !fence_unfenced[e] && !fence_err[e] && !fence_mark[e]) begin
            assert (fence_bits[e] == '0);
            assert (!hold_all[fence_stream[e]]);
            assert (!fence_failed_q[e]);
          end
        end
      end
    end

    // A strict burst still waiting for its write bursts is marked the same way.
    always_comb begin
      if (rst_n) begin
        assert (32'(u_dut.u_fence.reached_q) == (32'(u_dut.u_fence.head_q)
                                                + 32'(u_dut.u_fence.ready_count_q)) % NR);
        assert (32'(u_dut.u_fence.tail_q) == (32'(u_dut.u_fence.reached_q)
                                             + 32'(u_dut.u_fence.waiting_count_q)) % NR);
        for (int unsigned k = 0; k < NR; k++) begin
          if (strict_occupied[k] && !u_dut.u_fence.strict_unfenced_q[k] && strict_failed_q[k]
              && !u_dut.u_fence.strict_err_q[k]) begin
            assert (strict_failure_open[k]);
          end
        end
      end
    end

    // a bit cleared by its write's death, and an entry leaving after a failure of its stream
    logic clear_by_death;
    logic take_after_failure;

    always_comb begin
      clear_by_death     = 1'b0;
      take_after_failure = 1'b0;
      for (int unsigned e = 0; e < FENCE_DEPTH; e++) begin
        clear_by_death     |= fence_valid[e] & fence_valid_last_q[e]
                            & (|(fence_last_q[e] & ~fence_bits[e]
                                 & ~(cmp_ok_last_q | retire_last_q)));
        take_after_failure |= fence_take[e] & ~fence_unfenced[e] & fence_failed_q[e];
      end
    end

    always_comb begin
      if (rst_n) begin
        cover (clear_by_death);
        cover (take_after_failure);
      end
    end
  end

  // HAZARD CAM
  if (CAM_CHECKS) begin : g_cam
    // Entries 0 to NW-1 are the write trackers, then the read trackers.
    logic [NE-1:0]  entry_live;
    logic [NE-1:0]  entry_tail;
    logic [NE-1:0]  entry_blocked;
    logic [NE-1:0]  entry_alloc;
    mkc_line_addr_t entry_line [NE];
    logic [NE-1:0]  entry_pred [NE];        // one-hot predecessor of each entry
    logic [NE-1:0]  entry_older_q [NE];     // bit y: entry y was allocated earlier
    logic [NE-1:0]  read_alloc_older;
    logic [NE-1:0]  same_line [NE];

    function automatic logic [NE-1:0] pred_onehot(logic is_read, mkc_idx_t index);
      logic [NE-1:0] onehot;
      onehot = '0;
      for (int unsigned k = 0; k < NW; k++) begin
        onehot[k] = !is_read && (index == IDX_W'(k));
      end
      for (int unsigned k = 0; k < NR; k++) begin
        onehot[NW+k] = is_read && (index == IDX_W'(k));
      end
      return onehot;
    endfunction

    always_comb begin
      for (int unsigned k = 0; k < NW; k++) begin
        entry_live[k]    = write_live_q[k];
        entry_tail[k]    = u_dut.u_hazard_cam.wr_tail_q[k];
        entry_blocked[k] = oe_wt_blocked[k];
        entry_line[k]    = write_line_q[k];
        entry_pred[k]    = pred_onehot(u_dut.u_hazard_cam.wr_pred_q[k].is_read,
                                       u_dut.u_hazard_cam.wr_pred_q[k].index);
      end
      for (int unsigned k = 0; k < NR; k++) begin
        entry_live[NW+k]    = read_live_q[k];
        entry_tail[NW+k]    = u_dut.u_hazard_cam.rd_tail_q[k];
        entry_blocked[NW+k] = oe_rt_blocked[k];
        entry_line[NW+k]    = read_line_q[k];
        entry_pred[NW+k]    = pred_onehot(u_dut.u_hazard_cam.rd_pred_q[k].is_read,
                                          u_dut.u_hazard_cam.rd_pred_q[k].index);
      end
      for (int unsigned x = 0; x < NE; x++) begin
        for (int unsigned y = 0; y < NE; y++) begin
          same_line[x][y] = (entry_line[x] == entry_line[y]);
        end
      end
    end

    // ALLOCATION ORDER
    // A write and a read allocated together count the write as the older.
    assign entry_alloc      = {read_alloc_onehot, write_alloc_onehot};
    assign read_alloc_older = entry_live | NE'(write_alloc_onehot);

    always_ff @(posedge clk) begin
      for (int unsigned x = 0; x < NE; x++) begin
        if (entry_alloc[x]) begin
          entry_older_q[x] <= (x < NW) ? entry_live : read_alloc_older;
        end else if (entry_alloc != '0) begin
          entry_older_q[x] <= entry_older_q[x] & ~entry_alloc;
        end
      end
    end

    // Allocation order is strict and total over the live entries.
    always_comb begin
      if (rst_n) begin
        for (int unsigned x = 0; x < NE; x++) begin
          if (entry_live[x]) begin
            assert (!entry_older_q[x][x]);
          end
          for (int unsigned y = 0; y < NE; y++) begin
            if ((x != y) && entry_live[x] && entry_live[y]) begin
              assert (entry_older_q[x][y] != entry_older_q[y][x]);
            end
          end
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        for (int unsigned x = 0; x < NE; x++) begin
          // A blocked op waits on a live, older op of its own line.
          if (entry_live[x] && entry_blocked[x]) begin
            assert ((entry_pred[x] != '0) && ((entry_pred[x] & (entry_pred[x] - 1'b1)) == '0));
            assert ((entry_pred[x] & ~entry_live) == '0);
            assert ((entry_pred[x] & ~entry_older_q[x]) == '0);
            for (int unsigned y = 0; y < NE; y++) begin
              if (entry_pred[x][y]) begin
                assert (entry_line[y] == entry_line[x]);
                assert (!entry_tail[y]);
                assert ((entry_live & same_line[x] & entry_older_q[x] & ~entry_older_q[y]
                         & ~entry_pred[x]) == '0);
              end
            end
          end

          // The tail is the youngest op of its line, and exactly the oldest op is unblocked.
          if (entry_live[x] && entry_tail[x]) begin
            assert ((entry_live & same_line[x] & ~entry_older_q[x] & ~(NE'(1) << x)) == '0);
          end
          if (entry_live[x]) begin
            assert (entry_blocked[x] == ((entry_live & same_line[x] & entry_older_q[x]) != '0));
            assert (|(entry_live & entry_tail & same_line[x]));
          end
          for (int unsigned y = x + 1; y < NE; y++) begin
            if (entry_live[x] && entry_live[y] && (entry_line[x] == entry_line[y])) begin
              assert (!(entry_tail[x] && entry_tail[y]));
              assert (entry_blocked[x] || entry_blocked[y]);
              if (entry_blocked[x] && entry_blocked[y]) begin
                assert (entry_pred[x] != entry_pred[y]);
              end
            end
          end
        end
      end
    end
  end

endmodule
