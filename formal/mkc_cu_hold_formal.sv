// Formal harness for the abort queue and failure hold of the containment unit.
module mkc_cu_hold_formal
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned NUM_WR_TRACKERS = 4,
  parameter int unsigned NUM_RD_TRACKERS = 4,
  parameter int unsigned NUM_STREAMS     = 2
) (
  input  logic                       clk,
  input  logic                       rst_n,

  // FAILURES AND ERRORS
  input  mkc_fail_t                  wt_cu_fail [FAIL_PORTS],
  input  mkc_err_event_t             fe_cu_err [FE_ERR_PORTS],
  input  mkc_err_event_t             wt_cu_err [WT_ERR_PORTS],
  input  mkc_err_event_t             rt_cu_err [RT_ERR_PORTS],
  input  mkc_err_event_t             fp_cu_err [FP_ERR_PORTS],

  // OTHER INPUTS
  input  logic [NUM_STREAMS-1:0]     stream_busy,
  input  mkc_tag_event_t             fp_all_wr_req_sent,
  input  mkc_tag_event_t             fp_all_rd_req_sent,
  input  logic [NUM_WR_TRACKERS-1:0] wt_cu_wait_vec,
  input  logic [NUM_RD_TRACKERS-1:0] rt_cu_wait_vec,
  input  mkc_line_addr_t             line_addr,
  input  logic [TIMEOUT_W-1:0]       timeout,
  input  logic [15:0]                int_mask,
  input  mkc_reg_cmd_t               reg_cmd,

  // WRITE ALLOCATION
  input  logic [NUM_WR_TRACKERS-1:0] stream_load,
  input  mkc_stream_t                stream_new
);

  localparam int unsigned NW = NUM_WR_TRACKERS;
  localparam int unsigned NR = NUM_RD_TRACKERS;
  localparam int unsigned NS = NUM_STREAMS;

  // DUT
  mkc_stream_state_e cu_all_stream_state [NS];
  logic [NS-1:0]     cu_oe_hold;
  mkc_abort_t        cu_all_abort;
  mkc_stream_t       wr_stream_q [NW];
  mkc_stream_t       rd_stream [NR];
  mkc_line_addr_t    wr_line_addr [NW];
  mkc_line_addr_t    rd_line_addr [NR];
  logic [TIMEOUT_W-1:0] timeouts [NS];

  always_comb begin
    for (int unsigned t = 0; t < NR; t++) begin
      rd_stream[t]    = '0;
      rd_line_addr[t] = line_addr;
    end
    for (int unsigned t = 0; t < NW; t++) begin
      wr_line_addr[t] = line_addr;
    end
    for (int unsigned s = 0; s < NS; s++) begin
      timeouts[s] = timeout;
    end
  end

  mkc_containment #(
    .NUM_WR_TRACKERS (NW),
    .NUM_RD_TRACKERS (NR),
    .NUM_STREAMS     (NS)
  ) u_dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .wt_cu_fail          (wt_cu_fail),
    .fe_cu_err           (fe_cu_err),
    .wt_cu_err           (wt_cu_err),
    .rt_cu_err           (rt_cu_err),
    .fp_cu_err           (fp_cu_err),
    .cu_all_stream_state (cu_all_stream_state),
    .cu_oe_hold          (cu_oe_hold),
    .cu_all_abort        (cu_all_abort),
    .fe_cu_stream_busy   (stream_busy),
    .wt_cu_stream_busy   (stream_busy),
    .rt_cu_stream_busy   (stream_busy),
    .oe_cu_stream_busy   (stream_busy),
    .fp_all_wr_req_sent  (fp_all_wr_req_sent),
    .fp_all_rd_req_sent  (fp_all_rd_req_sent),
    .wt_cu_wait_vec      (wt_cu_wait_vec),
    .rt_cu_wait_vec      (rt_cu_wait_vec),
    .oe_all_wr_stream    (wr_stream_q),
    .oe_all_rd_stream    (rd_stream),
    .oe_all_wr_line_addr (wr_line_addr),
    .oe_all_rd_line_addr (rd_line_addr),
    .cu_wt_timeout       (),
    .cu_rt_timeout       (),
    .rg_cu_timeout       (timeouts),
    .rg_cu_int_mask      (int_mask),
    .rg_cu_cmd           (reg_cmd),
    .cu_rg_idle          (),
    .cu_rg_err_count     (),
    .cu_rg_int_status    (),
    .cu_rg_log_valid     (),
    .cu_rg_log_head      (),
    .cu_rg_log_level     (),
    .cu_rg_log_overflow  (),
    .cu_rg_counter       (),
    .irq                 ()
  );

  // RESET
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // WRITE STREAMS
  // The engine writes a tag's stream only when the tag is allocated, and a failed write
  // stays live at least until its broadcast has gone.
  logic [NW-1:0] failing;
  logic [NW-1:0] waiting_q;   // failed, broadcast not yet out
  logic [NW-1:0] broadcast_onehot;

  always_comb begin
    failing = '0;
    for (int unsigned p = 0; p < FAIL_PORTS; p++) begin
      if (wt_cu_fail[p].valid) begin
        failing[wt_cu_fail[p].tag[$clog2(NW)-1:0]] = 1'b1;
      end
    end
  end

  assign broadcast_onehot = cu_all_abort.valid ? (NW'(1) << cu_all_abort.tag) : '0;

  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < NW; t++) begin
      if (stream_load[t]) begin
        wr_stream_q[t] <= stream_new;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= (waiting_q & ~broadcast_onehot) | failing;
    end
  end

  // ENVIRONMENT
  always_comb begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < FAIL_PORTS; p++) begin
        assume (!wt_cu_fail[p].valid);
      end
      for (int unsigned t = 0; t < NW; t++) begin
        assume (32'(wr_stream_q[t]) < NS);
      end
    end
    assume (32'(stream_new) < NS);
    assume ((stream_load & (waiting_q | failing)) == '0);
    for (int unsigned p = 0; p < FAIL_PORTS; p++) begin
      if (wt_cu_fail[p].valid) begin
        assume (32'(wt_cu_fail[p].tag) < NW);
        assume (wt_cu_fail[p].stream == wr_stream_q[wt_cu_fail[p].tag]);
      end
    end
  end

  logic [NW-1:0] stream_match[NS];

  always_comb begin
    for (int unsigned s = 0; s < NS; s++) begin
      for (int unsigned t = 0; t < NW; t++) begin
        stream_match[s][t] = (wr_stream_q[t] == STREAM_W'(s));
      end
    end
  end

  // PROPERTIES
  // A failure holds its stream from the next cycle through the cycle of its own broadcast,
  // whatever other failures of the stream are broadcast meanwhile. Every broadcast names a
  // failure still waiting for it, with that write's stream.
  always_comb begin
    if (rst_n) begin
      for (int unsigned t = 0; t < NW; t++) begin
        assert (32'(wr_stream_q[t]) < NS);
        if (waiting_q[t]) begin
          assert (cu_oe_hold[wr_stream_q[t]]);
        end
      end
      if (cu_all_abort.valid) begin
        assert (32'(cu_all_abort.tag) < NW);
        assert (waiting_q[cu_all_abort.tag]);
        assert (cu_all_abort.stream == wr_stream_q[cu_all_abort.tag]);
      end

      // the hold has no other source
      for (int unsigned s = 0; s < NS; s++) begin
        assert (cu_oe_hold[s] == (|(waiting_q & stream_match[s])));
      end
      assert (u_dut.abort_pending_q == waiting_q);
    end
  end

  // REACHABILITY
  logic broadcast_meets_waiting;

  always_comb begin
    broadcast_meets_waiting = 1'b0;
    for (int unsigned t = 0; t < NW; t++) begin
      broadcast_meets_waiting |= cu_all_abort.valid & waiting_q[t] & ~broadcast_onehot[t]
                               & (wr_stream_q[t] == cu_all_abort.stream);
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (broadcast_meets_waiting);
      cover (failing != '0 && cu_all_abort.valid && ((failing & broadcast_onehot) != '0));
    end
  end

endmodule
