// Timeout deadlines of one tracker kind, armed when ready and at the first send, checked by a scan.
module mkc_cu_deadlines
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_TRACKERS = 64,
  parameter int unsigned NUM_STREAMS  = 32,
  parameter int unsigned DEADLINE_W   = TIMEOUT_W + 2,
  localparam int unsigned PTR_W        = $clog2(NUM_TRACKERS),
  localparam int unsigned STREAM_IDX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic [DEADLINE_W-1:0]   now_i,
  input  mkc_idx_event_t          ready_i,      // tracker ready to issue its request
  input  mkc_tag_event_t          req_sent_i,
  input  logic [NUM_TRACKERS-1:0] wait_vec_i,
  input  mkc_stream_t             stream_i [NUM_TRACKERS],
  input  logic [TIMEOUT_W-1:0]    timeout_i [NUM_STREAMS],
  output mkc_idx_event_t          timeout_o
);

  typedef logic [DEADLINE_W-1:0] deadline_t;

  // A deadline has passed when now minus deadline lands in the lower half of the range.
  function automatic logic deadline_passed(deadline_t now, deadline_t deadline);
    deadline_t difference;
    difference = now - deadline;
    return ~difference[DEADLINE_W-1];
  endfunction

  deadline_t                 deadline_q [NUM_TRACKERS];
  logic [NUM_TRACKERS-1:0]   armed_q;
  logic [PTR_W-1:0]          scan_q;
  logic                      ready_q;
  logic [PTR_W-1:0]          ready_tag_q;
  logic [STREAM_IDX_W-1:0]   stream_index [NUM_TRACKERS];
  logic [STREAM_IDX_W-1:0]   ready_stream;
  logic [TIMEOUT_W-1:0]      ready_timeout;
  deadline_t                 ready_deadline;
  logic [NUM_TRACKERS-1:0]   ready_arm;
  logic [STREAM_IDX_W-1:0]   send_stream;
  logic [TIMEOUT_W-1:0]      send_timeout;
  deadline_t                 send_deadline;
  logic [NUM_TRACKERS-1:0]   send_arm;
  logic [PTR_W-1:0]          send_tag;
  logic                      first_send;
  logic                      scan_arming;

  // STREAM INDEX
  always_comb begin
    for (int unsigned t = 0; t < NUM_TRACKERS; t++) begin
      stream_index[t] = stream_i[t][STREAM_IDX_W-1:0];
    end
  end

  // READY ARMING
  // Taken one cycle late, so the engine's stream array already holds a tracker allocated
  // in the cycle it became ready.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_i.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ready_i.valid) begin
      ready_tag_q <= ready_i.tag[PTR_W-1:0];
    end
  end

  mkc_cu_lookup #(
    .NUM_ENTRIES (NUM_TRACKERS),
    .WIDTH       (STREAM_IDX_W)
  ) u_ready_stream (
    .entries_i (stream_index),
    .index_i   (ready_tag_q),
    .entry_o   (ready_stream)
  );

  mkc_cu_lookup #(
    .NUM_ENTRIES (NUM_STREAMS),
    .WIDTH       (TIMEOUT_W)
  ) u_ready_timeout (
    .entries_i (timeout_i),
    .index_i   (ready_stream),
    .entry_o   (ready_timeout)
  );

  // SEND ARMING
  // Also taken one cycle late. The sent event comes straight from the request pick, and
  // the stream and timeout lookups behind it do not fit in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_send <= 1'b0;
    end else begin
      first_send <= req_sent_i.valid & ~req_sent_i.resend;
    end
  end

  always_ff @(posedge clk) begin
    if (req_sent_i.valid) begin
      send_tag <= req_sent_i.tag[PTR_W-1:0];
    end
  end

  mkc_cu_lookup #(
    .NUM_ENTRIES (NUM_TRACKERS),
    .WIDTH       (STREAM_IDX_W)
  ) u_send_stream (
    .entries_i (stream_index),
    .index_i   (send_tag),
    .entry_o   (send_stream)
  );

  mkc_cu_lookup #(
    .NUM_ENTRIES (NUM_STREAMS),
    .WIDTH       (TIMEOUT_W)
  ) u_send_timeout (
    .entries_i (timeout_i),
    .index_i   (send_stream),
    .entry_o   (send_timeout)
  );

  // DEADLINE WRITE
  // A send in the cycle of a ready arm for the same tag writes the same value, and goes last.
  assign ready_deadline = now_i + deadline_t'(ready_timeout) + 1'b1;
  assign send_deadline  = now_i + deadline_t'(send_timeout) + 1'b1;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TRACKERS; t++) begin
      ready_arm[t] = ready_q & (ready_tag_q == PTR_W'(t));
      send_arm[t]  = first_send & (send_tag == PTR_W'(t));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_TRACKERS; t++) begin
        if (send_arm[t]) begin
          armed_q[t] <= send_timeout != '0;
        end else if (ready_arm[t]) begin
          armed_q[t] <= ready_timeout != '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < NUM_TRACKERS; t++) begin
      if (send_arm[t]) begin
        deadline_q[t] <= send_deadline;
      end else if (ready_arm[t]) begin
        deadline_q[t] <= ready_deadline;
      end
    end
  end

  // SCAN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q <= '0;
    end else begin
      scan_q <= (scan_q == PTR_W'(NUM_TRACKERS - 1)) ? '0 : scan_q + 1'b1;
    end
  end

  // The compare is registered to keep the deadline mux off the hold path; the tag must
  // still be waiting when the registered timeout is presented. A tag armed in the
  // compare cycle is skipped, because its stored deadline is the old one. A first send
  // picked in the compare cycle is armed only in the next, so its timeout is dropped
  // there instead, which keeps the request pick off the compare.
  logic [NUM_STREAMS-1:0] stream_timeout_on;
  logic [STREAM_IDX_W-1:0] scan_stream;
  logic                   scan_timeout_on;
  deadline_t              scan_deadline;
  logic                   fire_q;
  logic [PTR_W-1:0]       fire_tag_q;
  logic                   fire_send_arm;

  always_comb begin
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      stream_timeout_on[s] = timeout_i[s] != '0;
    end
  end

  mkc_cu_lookup #(
    .NUM_ENTRIES (NUM_TRACKERS),
    .WIDTH       (STREAM_IDX_W)
  ) u_scan_stream (
    .entries_i (stream_index),
    .index_i   (scan_q),
    .entry_o   (scan_stream)
  );

  mkc_cu_lookup #(
    .NUM_ENTRIES (NUM_TRACKERS),
    .WIDTH       (DEADLINE_W)
  ) u_scan_deadline (
    .entries_i (deadline_q),
    .index_i   (scan_q),
    .entry_o   (scan_deadline)
  );

  assign scan_timeout_on = stream_timeout_on[scan_stream];
  assign scan_arming     = (ready_q & (ready_tag_q == scan_q)) | (first_send & (send_tag == scan_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_q     <= 1'b0;
      fire_tag_q <= '0;
    end else begin
      fire_q     <= wait_vec_i[scan_q] & armed_q[scan_q] & ~scan_arming
                    & deadline_passed(now_i, scan_deadline) & scan_timeout_on;
      fire_tag_q <= scan_q;
    end
  end

  assign fire_send_arm   = first_send & (send_tag == fire_tag_q);
  assign timeout_o.valid = fire_q & wait_vec_i[fire_tag_q] & ~fire_send_arm;
  assign timeout_o.tag   = mkc_idx_t'(fire_tag_q);

  logic unused_ready_tag;
  assign unused_ready_tag = ^ready_i.tag;

endmodule
