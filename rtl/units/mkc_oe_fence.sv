// Read burst release: write burst counts, strict FIFO, fence queue, relaxed FIFO and ID order.
module mkc_oe_fence
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_STREAMS     = 32
) (
  input  logic                       clk,
  input  logic                       rst_n,

  // ALLOCATION
  input  logic                       wburst_accept,
  input  mkc_stream_t                wburst_accept_stream,
  input  logic                       wburst_split,  // last line op of a write burst
  input  mkc_stream_t                wburst_split_stream,
  input  logic                       rburst_valid,
  input  mkc_idx_t                   rburst_burst,
  input  mkc_axi_id_t                rburst_id,
  input  mkc_stream_t                rburst_stream,
  input  logic                       rburst_relaxed,
  input  logic                       rburst_err,
  input  logic [AW_AHEAD_W-1:0]      rburst_aw_ahead,  // AWs of its stream not yet passed on

  // WRITE STATE
  input  mkc_stream_t                wr_stream_q [NUM_WR_TRACKERS],
  input  logic [NUM_WR_TRACKERS-1:0] wr_live_q,
  input  logic [NUM_WR_TRACKERS-1:0] wr_picked_q,
  input  logic [NUM_WR_TRACKERS-1:0] wr_retire,
  input  logic [NUM_WR_TRACKERS-1:0] wr_dead,      // failed or aborted, this cycle included
  input  logic [NUM_WR_TRACKERS-1:0] cmp_ok_vec,

  // CONTAINMENT
  input  logic [NUM_STREAMS-1:0]     hold,
  input  logic                       abort_valid,
  input  mkc_stream_t                abort_stream,
  output logic [NUM_STREAMS-1:0]     stream_busy_q,

  output mkc_burst_release_t         release_q
);

  localparam int unsigned NR = NUM_RD_TRACKERS;
  localparam int unsigned PTR_W = (NR > 1) ? $clog2(NR) : 1;
  localparam int unsigned LEVEL_W = $clog2(NR + 1);

  // Outstanding write bursts of a stream never exceed NUM_WR_TRACKERS, and the reached
  // pointer visits an entry at most NUM_RD_TRACKERS cycles after its count is reached, so two
  // more bits than a tracker index keep every compare inside half the counter range.
  localparam int unsigned COUNT_W = IDX_W + 2;

  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    mkc_idx_t burst;
    logic     err;
  } relaxed_entry_t;

  // WRITE BURST COUNTS
  // One pair of counters per stream, so a read never waits for the split of another stream's
  // bursts. Bursts with a stream out of range are not counted, since no fenced read has one.
  count_t wburst_accepted_q [NUM_STREAMS];
  count_t wburst_split_q [NUM_STREAMS];
  count_t read_target;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
        wburst_accepted_q[s] <= '0;
        wburst_split_q[s]    <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
        if (wburst_accept && (wburst_accept_stream == STREAM_W'(s))) begin
          wburst_accepted_q[s] <= wburst_accepted_q[s] + 1'b1;
        end
        if (wburst_split && (wburst_split_stream == STREAM_W'(s))) begin
          wburst_split_q[s] <= wburst_split_q[s] + 1'b1;
        end
      end
    end
  end

  // An AW of the stream passed on in the same cycle counts ahead of the AR, and so do the AWs
  // of the stream handshaken before the AR that the front end still holds.
  always_comb begin
    read_target = '0;
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      if (rburst_stream == STREAM_W'(s)) begin
        read_target = wburst_accepted_q[s]
                    + count_t'(wburst_accept && (wburst_accept_stream == rburst_stream))
                    + count_t'(rburst_aw_ahead);
      end
    end
  end

  // STRICT FIFO
  // Entries between head and reached have seen their write bursts fully split, and entries
  // from reached to tail still wait. Only the entry at the reached pointer is compared. A
  // relaxed or error burst that has to wait behind an older burst of its ID (see ORDER BY ID)
  // goes through here too, unfenced: it has no write count and no fence.
  logic               unfenced;
  logic               divert;
  logic               strict_push;
  logic               strict_pop;
  logic               strict_reach;
  logic [PTR_W-1:0]   head_q;
  logic [PTR_W-1:0]   reached_q;
  logic [PTR_W-1:0]   tail_q;
  logic [LEVEL_W-1:0] ready_count_q;
  logic [LEVEL_W-1:0] waiting_count_q;
  mkc_idx_t           strict_burst_q [NR];
  mkc_stream_t        strict_stream_q [NR];
  count_t             strict_target_q [NR];
  logic [NR-1:0]      strict_unfenced_q;
  logic [NR-1:0]      strict_err_q;
  count_t             reach_distance;
  count_t             reached_split;
  logic               head_err;
  logic               fence_insert_ready;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(NR - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign unfenced    = rburst_relaxed | rburst_err;
  assign strict_push = rburst_valid & (~unfenced | divert);

  always_comb begin
    reached_split = '0;
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      if (strict_stream_q[reached_q] == STREAM_W'(s)) begin
        reached_split = wburst_split_q[s];
      end
    end
  end

  assign reach_distance = reached_split - strict_target_q[reached_q];
  assign strict_reach   = (waiting_count_q != '0)
                        & (strict_unfenced_q[reached_q] | ~reach_distance[COUNT_W-1]);

  assign head_err   = strict_err_q[head_q];
  assign strict_pop = (ready_count_q != '0) & fence_insert_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q          <= '0;
      reached_q       <= '0;
      tail_q          <= '0;
      ready_count_q   <= '0;
      waiting_count_q <= '0;
    end else begin
      if (strict_push) begin
        tail_q <= next_ptr(tail_q);
      end
      if (strict_reach) begin
        reached_q <= next_ptr(reached_q);
      end
      if (strict_pop) begin
        head_q <= next_ptr(head_q);
      end
      if (strict_push != strict_reach) begin
        waiting_count_q <= strict_push ? waiting_count_q + 1'b1 : waiting_count_q - 1'b1;
      end
      if (strict_reach != strict_pop) begin
        ready_count_q <= strict_reach ? ready_count_q + 1'b1 : ready_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (strict_push) begin
      strict_burst_q[tail_q]  <= rburst_burst;
      strict_stream_q[tail_q] <= rburst_stream;
      strict_target_q[tail_q] <= read_target;
    end
  end

  // Abort marks reach every waiting fenced entry of the stream, including one pushed this
  // cycle. Relaxed entries are left to the front end, which marks them when it splits them.
  logic push_abort;

  assign push_abort = ~unfenced & abort_valid & (abort_stream == rburst_stream);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strict_unfenced_q <= '0;
      strict_err_q      <= '0;
    end else begin
      for (int unsigned k = 0; k < NR; k++) begin
        if (strict_push && (tail_q == PTR_W'(k))) begin
          strict_unfenced_q[k] <= unfenced;
          strict_err_q[k]      <= rburst_err | push_abort;
        end else if (abort_valid && !strict_unfenced_q[k] && (strict_stream_q[k] == abort_stream)) begin
          strict_err_q[k] <= 1'b1;
        end
      end
    end
  end

  // FENCE QUEUE
  logic          fence_valid;
  mkc_idx_t      fence_burst;
  mkc_stream_t   fence_stream;
  logic          fence_unfenced;
  logic          fence_err;
  logic          take_fence;
  logic [NR-1:0] order_wait_q;    // an older burst of its ID is unreleased

  mkc_oe_fence_queue #(
    .NUM_WR_TRACKERS (NUM_WR_TRACKERS),
    .NUM_RD_TRACKERS (NR),
    .NUM_STREAMS     (NUM_STREAMS),
    .DEPTH           (FENCE_DEPTH)
  ) u_fence_queue (
    .clk              (clk),
    .rst_n            (rst_n),
    .insert_valid     (ready_count_q != '0),
    .insert_burst     (strict_burst_q[head_q]),
    .insert_stream    (strict_stream_q[head_q]),
    .insert_unfenced  (strict_unfenced_q[head_q]),
    .insert_err       (head_err),
    .insert_ready     (fence_insert_ready),
    .wr_stream_q      (wr_stream_q),
    .wr_live_q        (wr_live_q),
    .wr_picked_q      (wr_picked_q),
    .wr_retire        (wr_retire),
    .wr_dead          (wr_dead),
    .cmp_ok_vec       (cmp_ok_vec),
    .hold             (hold),
    .abort_valid      (abort_valid),
    .abort_stream     (abort_stream),
    .burst_wait       (order_wait_q),
    .release_valid    (fence_valid),
    .release_burst    (fence_burst),
    .release_stream   (fence_stream),
    .release_unfenced (fence_unfenced),
    .release_err      (fence_err),
    .release_take     (take_fence)
  );

  // RELAXED FIFO
  // Relaxed bursts and bursts already in error need no fence and leave in arrival order.
  relaxed_entry_t relaxed_in;
  relaxed_entry_t relaxed_out;
  logic           relaxed_valid;
  logic           take_relaxed;

  assign relaxed_in.burst = rburst_burst;
  assign relaxed_in.err   = rburst_err;

  mkc_fifo #(
    .WIDTH ($bits(relaxed_entry_t)),
    .DEPTH (NR)
  ) u_relaxed_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (rburst_valid & unfenced & ~divert),
    .in_ready  (),
    .in_data   (relaxed_in),
    .out_valid (relaxed_valid),
    .out_ready (take_relaxed),
    .out_data  (relaxed_out),
    .level     ()
  );

  // RELEASE
  // The two sources alternate when both have a burst ready.
  logic fence_turn_q;

  assign take_fence   = fence_valid & (~relaxed_valid | fence_turn_q);
  assign take_relaxed = relaxed_valid & ~take_fence;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_turn_q <= 1'b0;
    end else if (fence_valid & relaxed_valid) begin
      fence_turn_q <= ~take_fence;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
    end else begin
      release_q.valid <= take_fence | take_relaxed;
      if (take_fence) begin
        release_q.burst <= fence_burst;
        release_q.err   <= fence_err;
      end else if (take_relaxed) begin
        release_q.burst <= relaxed_out.burst;
        release_q.err   <= relaxed_out.err;
      end
    end
  end

  // ORDER BY ID
  // rt returns the bursts of one AXI ID in acceptance order and holds each read tag until its
  // last beat is read out, and fe splits the bursts one after the other in release order. A burst
  // released ahead of an older one of its ID could therefore take every tag and starve it, so
  // each burst in the fence queue waits until the older burst of its ID has been released. The
  // relaxed FIFO never waits, so an unfenced burst joins the strict FIFO when the youngest
  // unreleased burst of its ID is already on that path.
  logic [NR-1:0] order_tail_q;      // youngest unreleased burst of its ID
  logic [NR-1:0] order_fenced_q;    // waits on the strict FIFO and fence queue path
  mkc_axi_id_t   order_id_q [NR];
  mkc_idx_t      order_pred_q [NR];
  logic [NR-1:0] order_alloc_onehot;
  logic          take_valid;
  mkc_idx_t      take_burst;
  logic [NR-1:0] take_onehot;
  logic [NR-1:0] id_match;
  mkc_idx_t      pred_index;

  assign take_valid  = take_fence | take_relaxed;
  assign take_burst  = take_fence ? fence_burst : relaxed_out.burst;
  assign take_onehot = take_valid ? (NR'(1) << take_burst) : '0;

  assign order_alloc_onehot = rburst_valid ? (NR'(1) << rburst_burst) : '0;

  // Tail match from next-cycle state: a burst released in this cycle no longer counts.
  always_comb begin
    pred_index = '0;
    for (int unsigned k = 0; k < NR; k++) begin
      id_match[k] = order_tail_q[k] & ~take_onehot[k] & (order_id_q[k] == rburst_id);
      if (id_match[k]) begin
        pred_index |= IDX_W'(k);
      end
    end
  end

  assign divert = unfenced & (|(id_match & order_fenced_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_tail_q   <= '0;
      order_fenced_q <= '0;
      order_wait_q   <= '0;
    end else begin
      for (int unsigned k = 0; k < NR; k++) begin
        if (order_alloc_onehot[k]) begin
          order_tail_q[k]   <= 1'b1;
          order_fenced_q[k] <= ~unfenced | divert;
          order_wait_q[k]   <= |id_match;
        end else begin
          if (take_onehot[k]) begin
            order_fenced_q[k] <= 1'b0;
          end
          if (take_onehot[k] || (rburst_valid && id_match[k])) begin
            order_tail_q[k] <= 1'b0;
          end
          if (take_valid && (order_pred_q[k] == take_burst)) begin
            order_wait_q[k] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < NR; k++) begin
      if (order_alloc_onehot[k]) begin
        order_id_q[k]   <= rburst_id;
        order_pred_q[k] <= pred_index;
      end
    end
  end

  // STREAM BUSY
  // One counter per stream of strict bursts between acceptance and release.
  localparam int unsigned BUSY_W = $clog2(NR + 1);

  logic [BUSY_W-1:0]     busy_count_q [NUM_STREAMS];
  logic [NUM_STREAMS-1:0] busy_up;
  logic [NUM_STREAMS-1:0] busy_down;

  always_comb begin
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      busy_up[s]   = strict_push & ~unfenced & (rburst_stream == STREAM_W'(s));
      busy_down[s] = take_fence & ~fence_unfenced & (fence_stream == STREAM_W'(s));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
        busy_count_q[s] <= '0;
      end
      stream_busy_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
        if (busy_up[s] != busy_down[s]) begin
          busy_count_q[s]  <= busy_up[s] ? busy_count_q[s] + 1'b1 : busy_count_q[s] - 1'b1;
          stream_busy_q[s] <= busy_up[s] | (busy_count_q[s] != BUSY_W'(1));
        end
      end
    end
  end

endmodule
