// Tags of one request lane in the order their lines became ready to request.
module mkc_fp_ready_queue #(
  parameter int unsigned NUM_TAGS = 64,
  parameter int unsigned LINK_W   = 8,
  localparam int unsigned INDEX_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1
) (
  input  logic                clk,
  input  logic                rst_n,

  // PICK
  input  logic [NUM_TAGS-1:0] ready_vec,    // request bits of the trackers
  input  logic [NUM_TAGS-1:0] resend_vec,   // waiting resends, picked ahead of new requests
  output logic                out_valid,
  output logic                out_resend,   // the pick is a waiting resend
  output logic [INDEX_W-1:0]  out_index,
  output logic [NUM_TAGS-1:0] out_onehot,
  input  logic                out_take,     // out_index is sent this cycle as a new request

  // RETRY LIST LINKS
  input  logic                link_write,
  input  logic [INDEX_W-1:0]  link_write_index,
  input  logic [LINK_W-1:0]   link_write_data,
  output logic [LINK_W-1:0]   link_q [NUM_TAGS]
);

  // A new group opens only for a tag that does not wait, so fewer than NUM_TAGS groups are
  // open when it does, and NUM_TAGS group numbers never alias.
  localparam int unsigned GROUP_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1;

  logic [NUM_TAGS-1:0] queued_q;   // tag waits in a group, fresh or stale
  logic [GROUP_W-1:0]  head_q;     // oldest open group
  logic [GROUP_W-1:0]  tail_q;     // group opened next

  logic [NUM_TAGS-1:0] fresh;
  logic                empty;
  logic [NUM_TAGS-1:0] in_head;
  logic                resend_waiting;
  logic [NUM_TAGS-1:0] candidates;
  logic                bypass;
  logic [NUM_TAGS-1:0] join_vec;
  logic [NUM_TAGS-1:0] leave_vec;
  logic                head_done;

  // HEAD GROUP
  // The tags that become ready in one cycle form a group, and groups go out oldest first.
  // Inside a group the lowest tag goes first. With nothing waiting, the lowest ready tag
  // goes out at once without joining a group. The waiting resends share the priority pick
  // and go first.
  assign fresh = ready_vec & ~queued_q;
  assign empty = (queued_q == '0);

  always_comb begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      in_head[t] = queued_q[t] & (link_q[t][GROUP_W-1:0] == head_q);
    end
  end

  assign resend_waiting = (resend_vec != '0);

  always_comb begin
    if (resend_waiting) begin
      candidates = resend_vec;
    end else if (empty) begin
      candidates = fresh;
    end else begin
      candidates = in_head & ready_vec;
    end
  end

  mkc_find_first #(
    .N(NUM_TAGS)
  ) u_pick (
    .req_i    (candidates),
    .valid_o  (out_valid),
    .onehot_o (out_onehot),
    .index_o  (out_index)
  );

  assign out_resend = resend_waiting;
  assign bypass     = empty & out_take;

  // GROUP UPDATE
  // A tag of the head group leaves when it is sent or when its request has dropped (the
  // line was aborted unsent). A stale tag of a younger group keeps its place, so a line that
  // becomes ready again goes in its old turn. The head moves on in the cycle its last tag
  // leaves, which keeps the lane free of a bubble between groups.
  assign join_vec  = fresh & ~(bypass ? out_onehot : '0);
  assign leave_vec = (in_head & ~ready_vec) | ((out_take & ~empty) ? out_onehot : '0);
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

  // LINKS
  // One register per tag holds its group number while it waits for its first send and its
  // retry list link while it waits for a resend. A tag is never in both, because its
  // request bit stays low from its send until its resend has gone.
  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      if (join_vec[t]) begin
        link_q[t] <= LINK_W'(tail_q);
      end else if (link_write && (link_write_index == INDEX_W'(t))) begin
        link_q[t] <= link_write_data;
      end
    end
  end

endmodule
