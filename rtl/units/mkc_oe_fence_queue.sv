// Fence queue of read bursts, each waiting on a snapshot of the writes of its stream.
module mkc_oe_fence_queue
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_STREAMS     = 32,
  parameter int unsigned DEPTH           = FENCE_DEPTH
) (
  input  logic                       clk,
  input  logic                       rst_n,

  // INSERT
  input  logic                       insert_valid,
  input  mkc_idx_t                   insert_burst,
  input  mkc_stream_t                insert_stream,
  input  logic                       insert_unfenced,  // relaxed or error burst, no snapshot
  input  logic                       insert_err,
  output logic                       insert_ready,

  // WRITE STATE
  input  mkc_stream_t                wr_stream_q [NUM_WR_TRACKERS],
  input  logic [NUM_WR_TRACKERS-1:0] wr_live_q,
  input  logic [NUM_WR_TRACKERS-1:0] wr_picked_q,
  input  logic [NUM_WR_TRACKERS-1:0] wr_retire,      // acknowledged or dropped this cycle
  input  logic [NUM_WR_TRACKERS-1:0] wr_dead,        // failed or aborted, this cycle included
  input  logic [NUM_WR_TRACKERS-1:0] cmp_ok_vec,

  // CONTAINMENT
  input  logic [NUM_STREAMS-1:0]     hold,
  input  logic                       abort_valid,
  input  mkc_stream_t                abort_stream,

  // ID ORDER
  input  logic [NUM_RD_TRACKERS-1:0] burst_wait,       // an older burst of the ID is unreleased

  // RELEASE
  output logic                       release_valid,
  output mkc_idx_t                   release_burst,
  output mkc_stream_t                release_stream,
  output logic                       release_unfenced,
  output logic                       release_err,
  input  logic                       release_take
);

  localparam int unsigned N = NUM_WR_TRACKERS;

  logic [DEPTH-1:0]        valid_q;
  logic [DEPTH-1:0]        unfenced_q;
  logic [DEPTH-1:0]        err_q;
  mkc_idx_t                burst_q [DEPTH];
  mkc_stream_t             stream_q [DEPTH];
  logic [N-1:0]            fence_q [DEPTH];
  logic [DEPTH-1:0]        older_q [DEPTH];    // bit k: entry k was inserted earlier

  logic [MAX_STREAMS-1:0]  hold_all;
  logic [MAX_TRACKERS-1:0] wait_all;
  logic [DEPTH-1:0]        id_wait;
  logic [N-1:0]            snapshot;
  logic [N-1:0]            fence_clear;
  logic                    free_valid;
  logic [DEPTH-1:0]        free_onehot;
  logic                    insert;
  logic [DEPTH-1:0]        insert_onehot;
  logic [DEPTH-1:0]        mark;
  logic [DEPTH-1:0]        releasable;
  logic [DEPTH-1:0]        oldest;
  logic [DEPTH-1:0]        take_onehot;

  assign hold_all = MAX_STREAMS'(hold);
  assign wait_all = MAX_TRACKERS'(burst_wait);

  // SNAPSHOT
  // Live writes of the stream without an OK completion, not yet picked and not dead. A write
  // that retires in this cycle is left out, since no later event would clear its bit.
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      snapshot[i] = wr_live_q[i] & ~wr_picked_q[i] & ~wr_retire[i] & ~cmp_ok_vec[i] & ~wr_dead[i]
                  & (wr_stream_q[i] == insert_stream) & ~insert_unfenced;
    end
  end

  // A bit also clears when its write dies. Every entry fenced on that write is of the same
  // stream and takes the abort mark in that cycle, so it is released with err and the clear
  // only keeps the vectors tidy. Error completions never raise cmp_ok_vec, so their bits
  // stay until the broadcast.
  assign fence_clear = cmp_ok_vec | wr_retire | wr_dead;

  // FREE ENTRY
  mkc_find_first #(
    .N(DEPTH)
  ) u_free (
    .req_i    (~valid_q),
    .valid_o  (free_valid),
    .onehot_o (free_onehot),
    .index_o  ()
  );

  assign insert_ready  = free_valid;
  assign insert        = insert_valid & free_valid;
  assign insert_onehot = insert ? free_onehot : '0;

  // RELEASE CHOICE
  // Oldest entry that is aborted, or whose vector is clear while the stream is not held, once
  // no older burst of its ID is left. Unfenced entries wait for nothing else.
  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      id_wait[e]    = wait_all[burst_q[e]];
      mark[e]       = abort_valid & ~unfenced_q[e] & (stream_q[e] == abort_stream);
      releasable[e] = valid_q[e] & ~id_wait[e]
                    & (err_q[e] | unfenced_q[e] | (~(|fence_q[e]) & ~hold_all[stream_q[e]]));
    end
    for (int unsigned e = 0; e < DEPTH; e++) begin
      oldest[e] = releasable[e] & ~(|(older_q[e] & releasable));
    end
  end

  assign release_valid = |oldest;
  assign take_onehot   = release_take ? oldest : '0;

  always_comb begin
    release_burst    = '0;
    release_stream   = '0;
    release_unfenced = 1'b0;
    release_err      = 1'b0;
    for (int unsigned e = 0; e < DEPTH; e++) begin
      if (oldest[e]) begin
        release_burst |= burst_q[e];
        release_stream |= stream_q[e];
        release_unfenced |= unfenced_q[e];
        release_err |= err_q[e] | mark[e];
      end
    end
  end

  // ENTRY STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= '0;
      unfenced_q <= '0;
      err_q      <= '0;
    end else begin
      valid_q <= (valid_q & ~take_onehot) | insert_onehot;
      for (int unsigned e = 0; e < DEPTH; e++) begin
        if (insert_onehot[e]) begin
          unfenced_q[e] <= insert_unfenced;
          err_q[e]      <= insert_err
                         | (~insert_unfenced & abort_valid & (insert_stream == abort_stream));
        end else if (mark[e]) begin
          err_q[e] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      if (insert_onehot[e]) begin
        burst_q[e]  <= insert_burst;
        stream_q[e] <= insert_stream;
        fence_q[e]  <= snapshot;
        older_q[e]  <= valid_q & ~take_onehot;
      end else begin
        if (valid_q[e]) begin
          fence_q[e] <= fence_q[e] & ~fence_clear;
        end
        if (insert) begin
          older_q[e] <= older_q[e] & ~free_onehot;
        end
      end
    end
  end

endmodule
