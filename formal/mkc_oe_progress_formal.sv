// Formal harness for the pick bound of the commit and abort acknowledge selection.
module mkc_oe_progress_formal
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_WR_TRACKERS = 4,
  parameter int unsigned NUM_STREAMS     = 2
) (
  input  logic                       clk,
  input  logic                       rst_n,

  input  mkc_stream_t                wr_stream [NUM_WR_TRACKERS],
  input  logic [NUM_WR_TRACKERS-1:0] wr_live,
  input  logic [NUM_WR_TRACKERS-1:0] wr_relaxed,
  input  logic [NUM_WR_TRACKERS-1:0] older_pending,
  input  logic [NUM_WR_TRACKERS-1:0] cmp_ok_vec,
  input  logic [NUM_WR_TRACKERS-1:0] abort_ack_vec,
  input  logic [NUM_STREAMS-1:0]     hold,
  input  logic                       credit_ok
);

  localparam int unsigned NW = NUM_WR_TRACKERS;
  localparam int unsigned INDEX_W = (NW > 1) ? $clog2(NW) : 1;
  localparam int unsigned WAIT_W = $clog2(2 * NW + 1);
  localparam int unsigned BOUND = 2 * NW - 1;  // cycles a ready write can go unpicked

  // DUT
  logic [NW-1:0] pick_onehot;
  logic [NW-1:0] picked_q;
  mkc_ack_t      ack_q;

  mkc_oe_commit_select #(
    .NUM_WR_TRACKERS (NW),
    .NUM_STREAMS     (NUM_STREAMS)
  ) u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .wr_stream_q   (wr_stream),
    .wr_live_q     (wr_live),
    .wr_relaxed_q  (wr_relaxed),
    .older_pending (older_pending),
    .cmp_ok_vec    (cmp_ok_vec),
    .abort_ack_vec (abort_ack_vec),
    .hold          (hold),
    .credit_ok     (credit_ok),
    .pick_onehot   (pick_onehot),
    .picked_q      (picked_q),
    .ack_q         (ack_q)
  );

  // RESET
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // WATCHED WRITE
  // Free at reset and constant after it.
  logic [INDEX_W-1:0] watch_q;

  always_ff @(posedge clk) begin
    watch_q <= watch_q;
  end

  // A write is ready for its pick when it holds an OK completion, is live and unpicked, has
  // no older write of its stream pending (unless relaxed) and its stream is not held. The
  // count runs over consecutive ready cycles with the response credit available.
  logic              ready;
  logic [WAIT_W-1:0] wait_q;

  assign ready = cmp_ok_vec[watch_q] & wr_live[watch_q] & ~picked_q[watch_q]
               & (wr_relaxed[watch_q] | ~older_pending[watch_q])
               & ~hold[wr_stream[watch_q]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (ready && credit_ok && !pick_onehot[watch_q]) begin
      wait_q <= wait_q + 1'b1;
    end else begin
      wait_q <= '0;
    end
  end

  // ENVIRONMENT
  // The engine keeps a ready write ready until its pick or a hold of its stream: its
  // completion and stream stay, and a write allocated later is younger, so its older writes
  // can only leave. The bound checker asserts this on the engine in simulation.
  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready & ~pick_onehot[watch_q];
    end
  end

  always_comb begin
    assume (32'(watch_q) < NW);
    assume (32'(wr_stream[watch_q]) < NUM_STREAMS);
    if (ready_q) begin
      assume (ready || hold[wr_stream[watch_q]]);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      assert (32'(wait_q) <= BOUND);
      assert (((u_dut.u_commit_arbiter.mask_q << 1) & ~u_dut.u_commit_arbiter.mask_q) == '0);
      assert (((u_dut.u_abort_arbiter.mask_q << 1) & ~u_dut.u_abort_arbiter.mask_q) == '0);
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      cover (pick_onehot[watch_q] && (32'(wait_q) == BOUND));
    end
  end

endmodule
