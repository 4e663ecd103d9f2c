// Tags of one request lane in the order their lines became ready to request.
module mkc_fp_ready_queue #(
  parameter int unsigned NUM_TAGS = 64,
  localparam int unsigned INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1
) (
  input  logic                clk,
  input  logic                rst_n,

  input  logic [NUM_TAGS-1:0] ready_vec,   // request bits of the trackers
  output logic                out_valid,
  output logic [INDEX_W-1:0]  out_index,
  input  logic                out_take     // out_index is sent this cycle
);

  // Every open group holds at least one waiting tag, so at most NUM_TAGS groups are open
  // and a group number one bit wider than the count never aliases.
  localparam int unsigned GROUP_W = $clog2(NUM_TAGS + 1);

  logic [GROUP_W-1:0]  group_q [NUM_TAGS];   // group of a waiting tag
  logic [NUM_TAGS-1:0] queued_q;             // tag waits in a group, fresh or stale
  logic [GROUP_W-1:0]  head_q;               // oldest open group
  logic [GROUP_W-1:0]  tail_q;               // group opened next

  logic [NUM_TAGS-1:0] fresh;
  logic                empty;
  logic [NUM_TAGS-1:0] in_head;
  logic [NUM_TAGS-1:0] candidates;
  logic                pick_valid;
  logic [NUM_TAGS-1:0] pick_onehot;
  logic [INDEX_W-1:0]  pick_index;
  logic                bypass;
  logic [NUM_TAGS-1:0] join_vec;
  logic [NUM_TAGS-1:0] leave_vec;
  logic                head_done;

  // HEAD GROUP
  // The tags that become ready in one cycle form a group, and groups go out oldest first.
  // Inside a group the lowest tag goes first. With nothing waiting, the lowest ready tag
  // goes out at once without joining a group.
  assign fresh = ready_vec & ~queued_q;
  assign empty = (queued_q == '0);

  always_comb begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      in_head[t] = queued_q[t] & (group_q[t] == head_q);
    end
  end

  assign candidates = empty ? fresh : (in_head & ready_vec);

  mkc_find_first #(
    .N(NUM_TAGS)
  ) u_pick (
    .req_i    (candidates),
    .valid_o  (pick_valid),
    .onehot_o (pick_onehot),
    .index_o  (pick_index)
  );

  assign out_valid = pick_valid;
  assign out_index = pick_index;
  assign bypass    = empty & out_take;

  // GROUP UPDATE
  // A tag of the head group leaves when it is sent or when its request has dropped (the
  // line was aborted unsent). A stale tag of a younger group keeps its place, so a line that
  // becomes ready again goes in its old turn. The head moves on in the cycle its last tag
  // leaves, which keeps the lane free of a bubble between groups.
  assign join_vec  = fresh & ~(bypass ? pick_onehot : '0);
  assign leave_vec = (in_head & ~ready_vec) | ((out_take & ~empty) ? pick_onehot : '0);
  assign head_done = ~empty & ((in_head & ~leave_vec) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
      head_q   <= '0;
      tail_q   <= '0;
    end else if ((join_vec != '0) || (leave_vec != '0)) begin
      queued_q <= (queued_q & ~leave_vec) | join_vec;
      head_q   <= head_q + GROUP_W'(head_done);
      tail_q   <= tail_q + GROUP_W'(join_vec != '0);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      if (join_vec[t]) begin
        group_q[t] <= tail_q;
      end
    end
  end

endmodule
