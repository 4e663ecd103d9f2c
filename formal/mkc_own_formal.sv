// Formal harness for single line ownership on the fabric, over the ordering engine harness.
module mkc_own_formal
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_WR_TRACKERS = 4,
  parameter int unsigned NUM_RD_TRACKERS = 4,
  parameter int unsigned NUM_STREAMS     = 2
) (
  input  logic                       clk,
  input  logic                       rst_n,

  // ORDERING ENGINE HARNESS
  input  mkc_burst_alloc_t           fe_all_wburst_alloc,
  input  mkc_wr_alloc_t              fe_all_wr_alloc,
  input  mkc_burst_alloc_t           fe_all_rburst_alloc,
  input  mkc_rd_alloc_t              fe_all_rd_alloc,
  input  logic [NUM_WR_TRACKERS-1:0] write_send,
  input  logic [NUM_WR_TRACKERS-1:0] write_complete,
  input  logic [NUM_WR_TRACKERS-1:0] write_complete_err,
  input  logic [NUM_WR_TRACKERS-1:0] write_fail,
  input  mkc_idx_event_t             wt_oe_drop_retire,
  input  mkc_idx_event_t             rt_oe_release,
  input  logic                       fp_oe_ack_credit_ok,
  input  logic [NUM_STREAMS-1:0]     cu_oe_hold,
  input  mkc_abort_t                 cu_all_abort,

  // READ TRACKER AND FABRIC PORT
  input  logic [NUM_RD_TRACKERS-1:0] read_send,    // request picked for the read lane
  input  logic [NUM_RD_TRACKERS-1:0] read_last,    // last data flit of the read at the port

  // WATCHED LINE
  input  mkc_line_addr_t             watch_line
);

  localparam int unsigned NW = NUM_WR_TRACKERS;
  localparam int unsigned NR = NUM_RD_TRACKERS;
  localparam int unsigned COUNT_W = $clog2(NW + NR + 1);

  // Age and fence checks are left to their own proofs. The line CAM checks stay, because they
  // are the invariants this proof rests on.
  mkc_oe_formal #(
    .NUM_WR_TRACKERS (NW),
    .NUM_RD_TRACKERS (NR),
    .NUM_STREAMS     (NUM_STREAMS),
    .AGE_CHECKS      (1'b0),
    .FENCE_CHECKS    (1'b0),
    .CAM_CHECKS      (1'b1)
  ) u_env (
    .clk                 (clk),
    .rst_n               (rst_n),
    .fe_all_wburst_alloc (fe_all_wburst_alloc),
    .fe_all_wr_alloc     (fe_all_wr_alloc),
    .fe_all_rburst_alloc (fe_all_rburst_alloc),
    .fe_all_rd_alloc     (fe_all_rd_alloc),
    .write_send          (write_send),
    .write_complete      (write_complete),
    .write_complete_err  (write_complete_err),
    .write_fail          (write_fail),
    .wt_oe_drop_retire   (wt_oe_drop_retire),
    .rt_oe_release       (rt_oe_release),
    .fp_oe_ack_credit_ok (fp_oe_ack_credit_ok),
    .cu_oe_hold          (cu_oe_hold),
    .cu_all_abort        (cu_all_abort)
  );

  // EVENTS
  logic [NW-1:0] write_live;
  logic [NR-1:0] read_live;
  logic [NW-1:0] write_blocked;
  logic [NR-1:0] read_blocked;
  logic [NW-1:0] acked;
  logic [NR-1:0] read_alloc;
  logic [NR-1:0] read_release;

  assign write_live    = u_env.write_live_q;
  assign read_live     = u_env.read_live_q;
  assign write_blocked = u_env.oe_wt_blocked;
  assign read_blocked  = u_env.oe_rt_blocked;
  assign acked         = u_env.acked;
  assign read_alloc    = u_env.read_alloc_onehot;
  assign read_release  = u_env.read_release;

  // PORT MODEL
  // A write holds its line from the cycle its request is at the port (the cycle after the
  // pick) until the cycle its acknowledge is at the port, in which the next operation may
  // send. A read holds its line from its request through its last data flit.
  logic [NW-1:0] write_hold_q;
  logic [NR-1:0] read_sent_q;     // picked in an earlier cycle of this allocation
  logic [NR-1:0] read_hold_q;
  logic [NR-1:0] read_last_q;     // last flit at the port in an earlier cycle
  logic [NR-1:0] read_last_2_q;   // and not in the previous one

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_hold_q  <= '0;
      read_sent_q   <= '0;
      read_hold_q   <= '0;
      read_last_q   <= '0;
      read_last_2_q <= '0;
    end else begin
      write_hold_q  <= (write_hold_q | write_send) & ~acked;
      read_sent_q   <= (read_sent_q | read_send) & ~read_alloc;
      read_hold_q   <= (read_hold_q | read_send) & ~read_last;
      read_last_q   <= (read_last_q | read_last) & ~read_alloc;
      read_last_2_q <= read_last_q & ~read_alloc;
    end
  end

  // TRACKER AND FABRIC PORT GUARANTEES
  // A read sends once per allocation, when it is live and unblocked. Its last flit comes
  // while it holds the line, and it is released unsent or from the second cycle after that
  // flit.
  always_comb begin
    if (!rst_n) begin
      assume (read_send == '0);
      assume (read_last == '0);
    end
    assume ((read_send & ~(read_live & ~read_blocked & ~read_sent_q)) == '0);
    assume ((read_last & ~read_hold_q) == '0);
    assume ((read_release & read_sent_q & ~read_last_2_q) == '0);
    assume ((read_release & (read_hold_q | read_send)) == '0);
  end

  // WATCHED LINE
  logic [COUNT_W-1:0] holders;
  mkc_line_addr_t     watch_q;
  logic               first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    watch_q <= watch_line;
  end

  always_comb begin
    if (!first_q) begin
      assume (watch_line == watch_q);
    end
  end

  always_comb begin
    holders = '0;
    for (int unsigned t = 0; t < NW; t++) begin
      holders = holders + COUNT_W'(write_hold_q[t] && (u_env.write_line_q[t] == watch_q));
    end
    for (int unsigned t = 0; t < NR; t++) begin
      holders = holders + COUNT_W'(read_hold_q[t] && (u_env.read_line_q[t] == watch_q));
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (holders <= COUNT_W'(1));

      // an operation holding its line is live and unblocked
      assert ((write_hold_q & ~(write_live & ~write_blocked)) == '0);
      assert ((read_hold_q & ~(read_live & ~read_blocked)) == '0);
      assert ((read_hold_q & ~read_sent_q) == '0);
      assert ((read_last_2_q & ~read_last_q) == '0);
      assert ((write_hold_q & ~u_env.write_sent_q) == '0);
    end
  end

  // REACHABILITY
  // Sends on the watched line, so the cover run shows two operations taking it in turn,
  // a write after a write and a read after a write.
  logic [NW-1:0] write_on_line;
  logic [NR-1:0] read_on_line;
  logic [1:0]    line_sends_q;
  logic          write_took_line_q;

  always_comb begin
    for (int unsigned t = 0; t < NW; t++) begin
      write_on_line[t] = (u_env.write_line_q[t] == watch_q);
    end
    for (int unsigned t = 0; t < NR; t++) begin
      read_on_line[t] = (u_env.read_line_q[t] == watch_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_sends_q      <= '0;
      write_took_line_q <= 1'b0;
    end else begin
      if (((write_send & write_on_line) != '0) || ((read_send & read_on_line) != '0)) begin
        line_sends_q <= (line_sends_q == 2'd2) ? 2'd2 : line_sends_q + 1'b1;
      end
      if ((write_send & write_on_line) != '0) begin
        write_took_line_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover ((line_sends_q == 2'd1) && write_took_line_q && ((write_send & write_on_line) != '0));
      cover ((line_sends_q == 2'd1) && write_took_line_q && ((read_send & read_on_line) != '0));
    end
  end

endmodule
