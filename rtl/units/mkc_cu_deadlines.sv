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
  logic [TIMEOUT_W-1:0]      ready_timeout;
  logic [TIMEOUT_W-1:0]      send_timeout;
  logic [PTR_W-1:0]          send_tag;
  logic                      first_send;
  logic                      scan_arming;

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

  assign ready_timeout = timeout_i[stream_i[ready_tag_q][STREAM_IDX_W-1:0]];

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

  assign send_timeout = timeout_i[stream_i[send_tag][STREAM_IDX_W-1:0]];

  // A send in the cycle of a ready arm for the same tag writes the same value, and goes last.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= '0;
    end else begin
      if (ready_q) begin
        armed_q[ready_tag_q] <= (ready_timeout != '0);
      end
      if (first_send) begin
        armed_q[send_tag] <= (send_timeout != '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ready_q) begin
      deadline_q[ready_tag_q] <= now_i + deadline_t'(ready_timeout) + 1'b1;
    end
    if (first_send) begin
      deadline_q[send_tag] <= now_i + deadline_t'(send_timeout) + 1'b1;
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
  // compare cycle is skipped, because its stored deadline is the old one.
  logic             fire_q;
  logic [PTR_W-1:0] fire_tag_q;

  assign scan_arming = (ready_q & (ready_tag_q == scan_q)) | (first_send & (send_tag == scan_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_q     <= 1'b0;
      fire_tag_q <= '0;
    end else begin
      fire_q     <= wait_vec_i[scan_q] & armed_q[scan_q] & ~scan_arming
                    & deadline_passed(now_i, deadline_q[scan_q])
                    & (timeout_i[stream_i[scan_q][STREAM_IDX_W-1:0]] != '0);
      fire_tag_q <= scan_q;
    end
  end

  assign timeout_o.valid = fire_q & wait_vec_i[fire_tag_q];
  assign timeout_o.tag   = mkc_idx_t'(fire_tag_q);

  logic unused_ready_tag;
  assign unused_ready_tag = ^ready_i.tag;

endmodule
