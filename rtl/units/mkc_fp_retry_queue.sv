// Retry lists per home slice, matched against the slices' credit grants.
module mkc_fp_retry_queue
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_SLICES      = 8
) (
  input  logic                       clk,
  input  logic                       rst_n,

  // RECEIVE SIDE
  input  logic                       retry_valid,   // decoded
  input  logic                       retry_is_read,
  input  mkc_idx_t                   retry_index,
  input  mkc_slice_t                 retry_slice,   // slice its request went to
  input  logic                       grant_valid,   // credit grant at the port
  input  mkc_slice_t                 grant_slice,

  // REQUEST LANES
  output logic [NUM_WR_TRACKERS-1:0] wr_resend_vec,
  output logic [NUM_RD_TRACKERS-1:0] rd_resend_vec,
  output mkc_idx_event_t             wr_pop_now,      // a grant matched a write in this cycle
  output mkc_idx_event_t             rd_pop_now,
  input  logic [NUM_WR_TRACKERS-1:0] wr_take_vec,
  input  logic [NUM_RD_TRACKERS-1:0] rd_take_vec,

  // LIST LINKS
  // The links sit in the lanes, in the register that holds a waiting tag's ready group.
  output mkc_idx_event_t             wr_link_write,
  output mkc_idx_event_t             rd_link_write,
  output mkc_tag_t                   link_write_data,
  input  mkc_tag_t                   wr_link [NUM_WR_TRACKERS],   // valid while listed
  input  mkc_tag_t                   rd_link [NUM_RD_TRACKERS]
);

  localparam int unsigned NUM_TAGS = NUM_WR_TRACKERS + NUM_RD_TRACKERS;
  localparam int unsigned COUNT_W = $clog2(NUM_TAGS + 1);

  mkc_tag_t             retry_tag;
  mkc_tag_t             grant_head;
  mkc_tag_t             grant_next;

  mkc_tag_t             head_q [NUM_SLICES];
  mkc_tag_t             tail_q [NUM_SLICES];
  logic                 listed_q [NUM_SLICES];
  logic [COUNT_W-1:0]   count_q [NUM_SLICES];  // credit grants not yet matched

  mkc_tag_t             head_d [NUM_SLICES];
  mkc_tag_t             tail_d [NUM_SLICES];
  logic                 listed_d [NUM_SLICES];
  logic [COUNT_W-1:0]   count_d [NUM_SLICES];
  logic                 append;
  mkc_tag_t             append_tail;
  logic                 pop_resend;          // head of the grant's slice goes out
  logic                 retry_resend;        // the new retry is resent next cycle
  logic                 grant_head_is_read;
  logic [NUM_TAGS-1:0]  resend_q;
  logic [NUM_TAGS-1:0]  resend_set;
  logic [NUM_TAGS-1:0]  resend_clear;

  // FABRIC TAG
  assign retry_tag = retry_is_read ? TAG_W'(NUM_WR_TRACKERS) + TAG_W'(retry_index)
                                  : TAG_W'(retry_index);

  // GRANT SLICE LOOKUP
  always_comb begin
    grant_head = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      if (grant_slice == SLICE_W'(s)) begin
        grant_head |= head_q[s];
      end
    end
  end

  always_comb begin
    grant_next = '0;
    for (int unsigned t = 0; t < NUM_WR_TRACKERS; t++) begin
      if (grant_head == TAG_W'(t)) begin
        grant_next |= wr_link[t];
      end
    end
    for (int unsigned t = 0; t < NUM_RD_TRACKERS; t++) begin
      if (grant_head == TAG_W'(NUM_WR_TRACKERS + t)) begin
        grant_next |= rd_link[t];
      end
    end
  end

  // LIST UPDATE
  // With an empty list, a grant and a retry of the same slice arriving together are
  // matched with each other, because the grant may have overtaken its retry.
  always_comb begin
    append       = 1'b0;
    append_tail  = '0;
    pop_resend   = 1'b0;
    retry_resend = 1'b0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      logic retry_here;
      logic grant_here;
      retry_here  = retry_valid & (retry_slice == SLICE_W'(s));
      grant_here  = grant_valid & (grant_slice == SLICE_W'(s));
      head_d[s]   = head_q[s];
      tail_d[s]   = tail_q[s];
      listed_d[s] = listed_q[s];
      count_d[s]  = count_q[s];

      if (listed_q[s]) begin
        if (grant_here) begin
          pop_resend = 1'b1;
          head_d[s]  = grant_next;
          if (head_q[s] == tail_q[s]) begin
            head_d[s]   = retry_tag;
            listed_d[s] = retry_here;
          end
        end
        if (retry_here) begin
          tail_d[s] = retry_tag;
          if (!(grant_here && (head_q[s] == tail_q[s]))) begin
            append      = 1'b1;
            append_tail = tail_q[s];
          end
        end
      end else if (retry_here && (grant_here || (count_q[s] != '0))) begin
        retry_resend = 1'b1;
        if (!grant_here) begin
          count_d[s] = count_q[s] - 1'b1;
        end
      end else if (retry_here) begin
        head_d[s]   = retry_tag;
        tail_d[s]   = retry_tag;
        listed_d[s] = 1'b1;
      end else if (grant_here && (count_q[s] != '1)) begin
        count_d[s] = count_q[s] + 1'b1;
      end
    end
  end

  // SLICE STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        head_q[s]   <= '0;
        tail_q[s]   <= '0;
        listed_q[s] <= 1'b0;
        count_q[s]  <= '0;
      end
    end else if (retry_valid || grant_valid) begin
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        head_q[s]   <= head_d[s];
        tail_q[s]   <= tail_d[s];
        listed_q[s] <= listed_d[s];
        count_q[s]  <= count_d[s];
      end
    end
  end

  // LINKS
  assign link_write_data     = retry_tag;
  assign wr_link_write.valid = append & ({1'b0, append_tail} < (TAG_W + 1)'(NUM_WR_TRACKERS));
  assign wr_link_write.tag   = IDX_W'(append_tail);
  assign rd_link_write.valid = append & ({1'b0, append_tail} >= (TAG_W + 1)'(NUM_WR_TRACKERS));
  assign rd_link_write.tag   = IDX_W'(append_tail - TAG_W'(NUM_WR_TRACKERS));

  // RESEND REQUESTS
  // A popped head is sent by its lane in the grant's arrival cycle, ahead of everything else
  // on that lane. A retry met by a waiting grant is resent a cycle later, because its tracker
  // takes the retry in this cycle.
  assign grant_head_is_read = ({1'b0, grant_head} >= (TAG_W + 1)'(NUM_WR_TRACKERS));

  assign wr_pop_now.valid = pop_resend & ~grant_head_is_read;
  assign wr_pop_now.tag   = IDX_W'(grant_head);
  assign rd_pop_now.valid = pop_resend & grant_head_is_read;
  assign rd_pop_now.tag   = IDX_W'(grant_head - TAG_W'(NUM_WR_TRACKERS));

  always_comb begin
    resend_set = '0;
    for (int unsigned t = 0; t < NUM_TAGS; t++) begin
      if (retry_resend && (retry_tag == TAG_W'(t))) begin
        resend_set[t] = 1'b1;
      end
    end
  end

  assign resend_clear = {rd_take_vec, wr_take_vec};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resend_q <= '0;
    end else if ((resend_set != '0) || (resend_clear != '0)) begin
      resend_q <= (resend_q & ~resend_clear) | resend_set;
    end
  end

  assign wr_resend_vec = resend_q[NUM_WR_TRACKERS-1:0];
  assign rd_resend_vec = resend_q[NUM_TAGS-1:NUM_WR_TRACKERS];

endmodule
