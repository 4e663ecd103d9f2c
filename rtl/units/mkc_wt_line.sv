// State of one write tag from allocation to retire.
module mkc_wt_line
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
(
  input  logic          clk,
  input  logic          rst_n,

  // EVENTS FOR THIS TAG
  input  logic          alloc_hit,
  input  mkc_stream_t   alloc_stream,
  input  mkc_idx_t      alloc_burst,
  input  logic          alloc_relaxed,
  input  logic          alloc_nosnoop,
  input  logic          wline_hit,
  input  logic          wline_full,
  input  logic          sent_hit,
  input  logic          sent_resend,
  input  logic          grant_hit,
  input  logic          retry_hit,
  input  logic          data_hit,
  input  logic          data_ded,
  input  logic          completion_hit,
  input  logic          completion_ok,
  input  logic          timeout_hit,
  input  logic          abort_hit,
  input  logic          broadcast_hit,  // the abort broadcast of this tag's own failure
  input  logic          drop_pick,
  input  logic          retire_hit,   // acknowledge or drop retire
  input  logic          blocked,

  // STATE
  output logic          live,
  output logic          request,
  output mkc_req_info_t request_info,
  output logic          data_request,
  output logic          cmp_ok,
  output logic          abort_ack,
  output logic          waiting,
  output logic          drop_candidate,
  output mkc_stream_t   stream,
  output mkc_idx_t      burst,

  // ACCEPTED EVENTS
  output logic          completion_taken,
  output logic          completion_unexpected,
  output logic          ded_taken,
  output logic          timeout_taken,
  output logic          timeout_unsent,  // timed out before its request was sent
  output logic          timed_out
);

  typedef enum logic [3:0] {
    LINE_IDLE      = 4'd0,
    LINE_WAIT_DATA = 4'd1,
    LINE_READY     = 4'd2,
    LINE_SENT      = 4'd3,
    LINE_RETRY     = 4'd4,
    LINE_GRANTED   = 4'd5,
    LINE_DATA_SENT = 4'd6,
    LINE_DONE      = 4'd7,
    LINE_DROP      = 4'd8
  } line_state_e;

  line_state_e state_q;
  line_state_e state_d;
  logic        aborted_q;
  logic        failed_q;
  logic        timed_out_q;
  logic        broadcast_owed_q;
  logic        aborted_d;
  logic        failed_d;
  logic        timed_out_d;
  logic        nosnoop_q;
  logic        relaxed_q;
  mkc_fab_op_e opcode_q;
  mkc_stream_t stream_q;
  mkc_idx_t    burst_q;
  logic        nosnoop_now;
  logic        in_flight;
  logic        unsent;

  // OUTPUTS
  assign in_flight = (state_q == LINE_SENT) | (state_q == LINE_RETRY) | (state_q == LINE_GRANTED) |
                     (state_q == LINE_DATA_SENT);
  assign unsent    = (state_q == LINE_READY);

  // A line in READY is watched too, blocked or not, so a lost predecessor cannot hold it
  // forever. Once timed out it never requests and leaves through the drop path. The
  // request is masked in the timeout cycle so a send never races the timeout, which keeps
  // the request pick off the failure and hold path.
  assign live           = (state_q != LINE_IDLE);
  assign request        = unsent & ~aborted_q & ~timed_out_q & ~timeout_hit & ~blocked;
  assign data_request   = (state_q == LINE_GRANTED);
  assign cmp_ok         = (state_q == LINE_DONE) & ~failed_q & ~aborted_q;
  assign abort_ack      = (state_q == LINE_DONE) & (failed_q | aborted_q);
  assign waiting        = (in_flight | unsent) & ~timed_out_q;
  assign drop_candidate = unsent & (aborted_q | timed_out_q) & ~broadcast_owed_q & ~timeout_unsent
                          & ~blocked;
  assign stream         = stream_q;
  assign burst          = burst_q;
  assign timed_out      = timed_out_q;

  assign request_info.opcode  = opcode_q;
  assign request_info.relaxed = relaxed_q;

  // A completion in the cycle of the timeout wins, and the timeout is dropped.
  assign completion_taken      = completion_hit & (state_q == LINE_DATA_SENT);
  assign completion_unexpected = completion_hit & (state_q != LINE_DATA_SENT);
  assign ded_taken             = data_hit & data_ded & (state_q == LINE_GRANTED);
  assign timeout_taken         = timeout_hit & waiting & ~completion_taken;
  assign timeout_unsent        = timeout_taken & unsent;

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LINE_IDLE: begin
        if (alloc_hit) begin
          state_d = wline_hit ? LINE_READY : LINE_WAIT_DATA;
        end
      end
      LINE_WAIT_DATA: begin
        if (wline_hit) begin
          state_d = LINE_READY;
        end
      end
      LINE_READY: begin
        if (sent_hit & ~sent_resend) begin
          state_d = LINE_SENT;
        end else if (drop_pick) begin
          state_d = LINE_DROP;
        end
      end
      LINE_SENT: begin
        if (grant_hit) begin
          state_d = LINE_GRANTED;
        end else if (retry_hit & ~(sent_hit & sent_resend)) begin
          state_d = LINE_RETRY;
        end
      end
      LINE_RETRY: begin
        if (sent_hit & sent_resend) begin
          state_d = LINE_SENT;
        end
      end
      LINE_GRANTED: begin
        if (data_hit) begin
          state_d = LINE_DATA_SENT;
        end
      end
      LINE_DATA_SENT: begin
        if (completion_hit) begin
          state_d = LINE_DONE;
        end
      end
      LINE_DONE, LINE_DROP: begin
        if (retire_hit) begin
          state_d = LINE_IDLE;
        end
      end
      default: state_d = LINE_IDLE;
    endcase
  end

  // FLAGS
  always_comb begin
    if (alloc_hit) begin
      aborted_d   = 1'b0;
      failed_d    = 1'b0;
      timed_out_d = 1'b0;
    end else begin
      aborted_d   = aborted_q | (abort_hit & live);
      failed_d    = failed_q | (completion_taken & ~completion_ok) | ded_taken | timeout_taken;
      timed_out_d = timed_out_q | timeout_taken;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= LINE_IDLE;
      aborted_q   <= 1'b0;
      failed_q    <= 1'b0;
      timed_out_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      aborted_q   <= aborted_d;
      failed_q    <= failed_d;
      timed_out_q <= timed_out_d;
    end
  end

  // An unsent line that failed stays until its own abort broadcast has gone, since the
  // broadcast finds the younger writes through this tag's column of the age matrix.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      broadcast_owed_q <= 1'b0;
    end else if (timeout_unsent | broadcast_hit | alloc_hit) begin
      broadcast_owed_q <= timeout_unsent;
    end
  end

  // ATTRIBUTES
  assign nosnoop_now = alloc_hit ? alloc_nosnoop : nosnoop_q;

  always_ff @(posedge clk) begin
    if (alloc_hit) begin
      stream_q  <= alloc_stream;
      burst_q   <= alloc_burst;
      relaxed_q <= alloc_relaxed;
      nosnoop_q <= alloc_nosnoop;
    end
    if (wline_hit) begin
      if (nosnoop_now) begin
        opcode_q <= FAB_WR_NOSNOOP;
      end else if (wline_full) begin
        opcode_q <= FAB_WR_FULL;
      end else begin
        opcode_q <= FAB_WR_PARTIAL;
      end
    end
  end

endmodule
