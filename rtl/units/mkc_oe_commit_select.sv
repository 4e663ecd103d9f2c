// Commit and abort acknowledge selection, one pick per cycle.
module mkc_oe_commit_select
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_STREAMS     = 32
) (
  input  logic                       clk,
  input  logic                       rst_n,

  // TRACKER STATE
  input  mkc_stream_t                wr_stream_q [NUM_WR_TRACKERS],
  input  logic [NUM_WR_TRACKERS-1:0] wr_live_q,
  input  logic [NUM_WR_TRACKERS-1:0] wr_relaxed_q,
  input  logic [NUM_WR_TRACKERS-1:0] older_pending,
  input  logic [NUM_WR_TRACKERS-1:0] cmp_ok_vec,
  input  logic [NUM_WR_TRACKERS-1:0] abort_ack_vec,
  input  logic [NUM_STREAMS-1:0]     hold,
  input  logic                       credit_ok,

  // PICK
  output logic [NUM_WR_TRACKERS-1:0] pick_onehot,
  output logic [NUM_WR_TRACKERS-1:0] picked_q,       // one-hot copy of ack_q
  output mkc_ack_t                   ack_q
);

  localparam int unsigned N = NUM_WR_TRACKERS;
  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1;

  logic [MAX_STREAMS-1:0] hold_all;
  logic [N-1:0]           tracker_hold;
  logic [N-1:0]           commit_req;
  logic [N-1:0]           abort_req;
  logic                   commit_valid;
  logic [N-1:0]           commit_grant;
  logic [INDEX_W-1:0]     commit_index;
  logic                   abort_valid;
  logic [N-1:0]           abort_grant;
  logic [INDEX_W-1:0]     abort_index;
  logic                   abort_turn_q;   // abort acknowledges go first on a tie
  logic                   choose_abort;
  logic                   pick_valid;
  logic [INDEX_W-1:0]     pick_index;

  // CANDIDATES
  assign hold_all = MAX_STREAMS'(hold);

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      tracker_hold[i] = hold_all[wr_stream_q[i]];
    end
  end

  assign commit_req = cmp_ok_vec & wr_live_q & ~picked_q & (wr_relaxed_q | ~older_pending)
                    & ~tracker_hold;
  assign abort_req  = abort_ack_vec & wr_live_q & ~picked_q & ~tracker_hold;

  // ARBITERS
  mkc_rr_arbiter #(
    .N(N)
  ) u_commit_arbiter (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_i   (commit_req),
    .take_i  (pick_valid & ~choose_abort),
    .valid_o (commit_valid),
    .grant_o (commit_grant),
    .index_o (commit_index)
  );

  mkc_rr_arbiter #(
    .N(N)
  ) u_abort_arbiter (
    .clk     (clk),
    .rst_n   (rst_n),
    .req_i   (abort_req),
    .take_i  (pick_valid & choose_abort),
    .valid_o (abort_valid),
    .grant_o (abort_grant),
    .index_o (abort_index)
  );

  // PICK
  // The response credit is taken here, so the registered acknowledge always has one.
  assign choose_abort = abort_valid & (~commit_valid | abort_turn_q);
  assign pick_valid   = credit_ok & (commit_valid | abort_valid);
  assign pick_index   = choose_abort ? abort_index : commit_index;
  assign pick_onehot  = pick_valid ? (choose_abort ? abort_grant : commit_grant) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_turn_q <= 1'b0;
    end else if (pick_valid & commit_valid & abort_valid) begin
      abort_turn_q <= ~choose_abort;
    end
  end

  // ACKNOWLEDGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q    <= '0;
      picked_q <= '0;
    end else begin
      ack_q.valid <= pick_valid;
      picked_q    <= pick_onehot;
      if (pick_valid) begin
        ack_q.tag    <= IDX_W'(pick_index);
        ack_q.commit <= ~choose_abort;
      end
    end
  end

endmodule
