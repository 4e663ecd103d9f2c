// Formal harness for tag allocation and release in the write trackers and the read tag table.
module mkc_tags_formal
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 256,
  parameter int unsigned NUM_WR_TRACKERS = 4,
  parameter int unsigned NUM_RD_TRACKERS = 4,
  parameter int unsigned NUM_STREAMS     = 2,
  localparam int unsigned POISON_W       = DATA_WIDTH / 64
) (
  input  logic                       clk,
  input  logic                       rst_n,

  // FRONT END
  input  mkc_burst_alloc_t           fe_all_wburst_alloc,
  input  mkc_wr_alloc_t              fe_all_wr_alloc,
  input  mkc_wline_t                 fe_wt_wline,
  input  mkc_rd_alloc_t              fe_all_rd_alloc,
  input  logic [NUM_RD_TRACKERS-1:0] bt_tt_relaxed,
  input  mkc_idx_event_t             rp_tt_read_done,
  input  logic                       axi_bready,

  // ORDERING ENGINE
  input  logic [NUM_WR_TRACKERS-1:0] oe_wt_blocked,
  input  logic [NUM_RD_TRACKERS-1:0] oe_rt_blocked,
  input  logic [NUM_WR_TRACKERS-1:0] oe_wt_abort_vec,
  input  mkc_ack_t                   oe_all_ack_q,

  // FABRIC PORT
  input  mkc_tag_event_t             fp_all_wr_req_sent,
  input  mkc_tag_event_t             fp_all_rd_req_sent,
  input  mkc_data_sent_t             fp_wt_data_sent,
  input  mkc_rx_req_t                fp_all_rx_req,
  input  mkc_rx_rsp_t                fp_all_rx_rsp,
  input  mkc_rx_dat_t                fp_rt_rx_dat,
  input  logic [POISON_W-1:0]        fp_rt_rx_poison,

  // CONTAINMENT
  input  mkc_idx_event_t             cu_wt_timeout,
  input  mkc_idx_event_t             cu_rt_timeout,
  input  mkc_abort_t                 cu_all_abort
);

  localparam int unsigned NW = NUM_WR_TRACKERS;
  localparam int unsigned NR = NUM_RD_TRACKERS;

  // RESET
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // WRITE TRACKERS
  logic           wt_fe_tag_free_valid;
  mkc_idx_t       wt_fe_tag_free_idx;
  logic [NW-1:0]  wt_oe_cmp_ok_vec;
  logic [NW-1:0]  wt_oe_abort_ack_vec;
  mkc_idx_event_t wt_oe_drop_retire;
  logic [NW-1:0]  wt_fp_req_vec;
  mkc_fail_t      wt_cu_fail [FAIL_PORTS];

  mkc_wr_tracker #(
    .NUM_WR_TRACKERS (NW),
    .NUM_STREAMS     (NUM_STREAMS)
  ) u_wt (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .axi_bvalid             (),
    .axi_bready             (axi_bready),
    .axi_bid                (),
    .axi_bresp              (),
    .wt_fe_burst_free_valid (),
    .wt_fe_burst_free_idx   (),
    .wt_fe_tag_free_valid   (wt_fe_tag_free_valid),
    .wt_fe_tag_free_idx     (wt_fe_tag_free_idx),
    .fe_all_wburst_alloc    (fe_all_wburst_alloc),
    .fe_all_wr_alloc        (fe_all_wr_alloc),
    .fe_wt_wline            (fe_wt_wline),
    .oe_wt_blocked          (oe_wt_blocked),
    .oe_wt_abort_vec        (oe_wt_abort_vec),
    .oe_all_ack_q           (oe_all_ack_q),
    .wt_oe_cmp_ok_vec       (wt_oe_cmp_ok_vec),
    .wt_oe_abort_ack_vec    (wt_oe_abort_ack_vec),
    .wt_oe_drop_retire      (wt_oe_drop_retire),
    .wt_fp_req_vec          (wt_fp_req_vec),
    .wt_fp_req_info         (),
    .wt_fp_data_vec         (),
    .fp_all_wr_req_sent     (fp_all_wr_req_sent),
    .fp_wt_data_sent        (fp_wt_data_sent),
    .fp_all_rx_req          (fp_all_rx_req),
    .fp_all_rx_rsp          (fp_all_rx_rsp),
    .cu_wt_timeout          (cu_wt_timeout),
    .cu_all_abort           (cu_all_abort),
    .wt_cu_ready            (),
    .wt_cu_fail             (wt_cu_fail),
    .wt_cu_err              (),
    .wt_cu_wait_vec         (),
    .wt_cu_stream_busy      ()
  );

  // READ TAG TABLE
  logic           rt_fe_tag_free_valid;
  mkc_idx_t       rt_fe_tag_free_idx;
  logic [NR-1:0]  rt_fp_req_vec;
  mkc_idx_event_t rt_oe_release;

  mkc_rt_tag_table #(
    .DATA_WIDTH      (DATA_WIDTH),
    .NUM_RD_TRACKERS (NR),
    .NUM_STREAMS     (NUM_STREAMS)
  ) u_rt (
    .clk                  (clk),
    .rst_n                (rst_n),
    .rt_fe_tag_free_valid (rt_fe_tag_free_valid),
    .rt_fe_tag_free_idx   (rt_fe_tag_free_idx),
    .fe_all_rd_alloc      (fe_all_rd_alloc),
    .bt_tt_relaxed        (bt_tt_relaxed),
    .oe_rt_blocked        (oe_rt_blocked),
    .rt_fp_req_vec        (rt_fp_req_vec),
    .rt_fp_req_info       (),
    .fp_all_rd_req_sent   (fp_all_rd_req_sent),
    .fp_all_rx_rsp        (fp_all_rx_rsp),
    .fp_rt_rx_dat         (fp_rt_rx_dat),
    .fp_rt_rx_poison      (fp_rt_rx_poison),
    .tt_rb_write          (),
    .tt_rb_write_row      (),
    .rt_oe_release        (rt_oe_release),
    .tt_bt_ready          (),
    .tt_bt_done           (),
    .tt_bt_timeout        (),
    .tt_rp_timed_out      (),
    .tt_rp_row_error      (),
    .tt_rp_row_poison     (),
    .rp_tt_read_done      (rp_tt_read_done),
    .cu_rt_timeout        (cu_rt_timeout),
    .tt_cu_data_err       (),
    .tt_cu_timeout_err    (),
    .rt_cu_wait_vec       (),
    .tt_stream_busy       ()
  );

  // EVENTS
  logic [NW-1:0] write_alloc;
  logic [NW-1:0] write_ack;
  logic [NW-1:0] write_drop;
  logic [NW-1:0] write_free;
  logic [NW-1:0] write_offer;
  logic [NW-1:0] write_done;
  logic [NR-1:0] read_alloc;
  logic [NR-1:0] read_release;
  logic [NR-1:0] read_out;
  logic [NR-1:0] read_idle;

  assign write_alloc = (fe_all_wr_alloc.valid & fe_all_wr_alloc.has_tag)
                     ? (NW'(1) << fe_all_wr_alloc.tag) : '0;
  assign write_ack   = oe_all_ack_q.valid ? (NW'(1) << oe_all_ack_q.tag) : '0;
  assign write_drop  = wt_oe_drop_retire.valid ? (NW'(1) << wt_oe_drop_retire.tag) : '0;
  assign write_free  = write_ack | write_drop;
  assign write_offer = wt_fe_tag_free_valid ? (NW'(1) << wt_fe_tag_free_idx) : '0;
  assign write_done  = wt_oe_cmp_ok_vec | wt_oe_abort_ack_vec;
  assign read_alloc  = (fe_all_rd_alloc.valid & fe_all_rd_alloc.has_tag)
                     ? (NR'(1) << fe_all_rd_alloc.tag) : '0;
  assign read_release = rt_oe_release.valid ? (NR'(1) << rt_oe_release.tag) : '0;
  assign read_out    = rp_tt_read_done.valid ? (NR'(1) << rp_tt_read_done.tag) : '0;

  logic [NW-1:0] write_retried;

  for (genvar i = 0; i < NW; i++) begin : g_retried
    assign write_retried[i] = (u_wt.g_line[i].u_line.state_q == 4'd4);
  end

  always_comb begin
    for (int unsigned t = 0; t < NR; t++) begin
      read_idle[t] = (u_rt.state_q[t] == 3'd0);
    end
  end

  // TAG MODEL
  // A write tag is held from its allocation until its acknowledge or drop retire. A read tag
  // leaves the hazard chain once (its release) and its R beats are read out once, and only
  // then may it be offered again.
  logic [NW-1:0] write_held_q;
  logic [NW-1:0] write_acked_q;       // acknowledged in the previous cycle
  logic [NW-1:0] write_done_q;        // offered for an acknowledge in the previous cycle
  logic [NR-1:0] read_held_q;
  logic [NR-1:0] read_released_q;
  logic [NR-1:0] read_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_held_q    <= '0;
      write_acked_q   <= '0;
      write_done_q    <= '0;
      read_held_q     <= '0;
      read_released_q <= '0;
      read_out_q      <= '0;
    end else begin
      write_held_q    <= (write_held_q & ~write_free) | write_alloc;
      write_acked_q   <= write_ack;
      write_done_q    <= write_done;
      read_held_q     <= (read_held_q & ~(read_idle & ~read_alloc)) | read_alloc;
      read_released_q <= (read_released_q | read_release) & ~read_alloc;
      read_out_q      <= (read_out_q | read_out) & ~read_alloc;
    end
  end

  // ENVIRONMENT
  // The front end takes the offered tag. The engine acknowledges a write it saw done in the
  // previous cycle and did not pick then. The return path reads a read line out once. The
  // fabric port sends a new request only for a tracker asking for it in that cycle.
  always_comb begin
    if (!rst_n) begin
      assume (!fe_all_wr_alloc.valid && !fe_all_rd_alloc.valid);
      assume (!oe_all_ack_q.valid && !rp_tt_read_done.valid);
    end
    if (fe_all_wr_alloc.valid && fe_all_wr_alloc.has_tag) begin
      assume (wt_fe_tag_free_valid && (fe_all_wr_alloc.tag == wt_fe_tag_free_idx));
    end
    if (fe_all_rd_alloc.valid && fe_all_rd_alloc.has_tag) begin
      assume (rt_fe_tag_free_valid && (fe_all_rd_alloc.tag == rt_fe_tag_free_idx));
    end
    if (oe_all_ack_q.valid) begin
      assume (32'(oe_all_ack_q.tag) < NW);
      assume (write_done_q[oe_all_ack_q.tag] && !write_acked_q[oe_all_ack_q.tag]);
    end
    if (rp_tt_read_done.valid) begin
      assume (32'(rp_tt_read_done.tag) < NR);
      assume (read_held_q[rp_tt_read_done.tag] && !read_out_q[rp_tt_read_done.tag]);
    end
    if (fp_all_wr_req_sent.valid) begin
      assume (32'(fp_all_wr_req_sent.tag) < NW);
      assume (fp_all_wr_req_sent.resend || wt_fp_req_vec[fp_all_wr_req_sent.tag]);
      assume (!fp_all_wr_req_sent.resend || write_retried[fp_all_wr_req_sent.tag]);
    end
    if (fp_all_rd_req_sent.valid) begin
      assume (32'(fp_all_rd_req_sent.tag) < NR);
      assume (fp_all_rd_req_sent.resend || rt_fp_req_vec[fp_all_rd_req_sent.tag]);
      assume (!fp_all_rd_req_sent.resend || (u_rt.state_q[fp_all_rd_req_sent.tag] == 3'd3));
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      // writes: offered tags are free, every free names a held tag once, and the tracker
      // holds exactly the allocated tags
      assert ((write_offer & write_held_q) == '0);
      assert ((write_free & ~write_held_q) == '0);
      assert ((write_ack & write_drop) == '0);
      assert (u_wt.line_live == write_held_q);
      if (wt_oe_drop_retire.valid) begin
        assert (32'(wt_oe_drop_retire.tag) < NW);
        assert (!wt_oe_cmp_ok_vec[wt_oe_drop_retire.tag]);
        assert (!wt_oe_abort_ack_vec[wt_oe_drop_retire.tag]);
      end

      // reads: allocation of a free tag, one release per allocation, and a tag is freed
      // only after its release and its read-out
      assert ((read_alloc & ~read_idle) == '0);
      assert ((read_release & ~read_held_q) == '0);
      assert ((read_release & read_released_q) == '0);
      assert ((read_held_q & read_idle & ~(read_released_q & read_out_q)) == '0);
      assert ((~read_held_q & ~read_idle) == '0);
      if (rt_oe_release.valid) begin
        assert (32'(rt_oe_release.tag) < NR);
      end
    end
  end

  // HELPERS
  // A read line is released in the cycle it reaches its done state, and the tag table
  // keeps the same read-out flag as the model.
  for (genvar t = 0; t < NR; t++) begin : g_read
    logic released;

    assign released = read_released_q[t] | read_release[t];

    always_comb begin
      if (rst_n) begin
        assert (u_rt.read_out_q[t] == read_out_q[t]);
        if (u_rt.state_q[t] == 3'd5) begin
          assert (released);
        end else if (u_rt.state_q[t] != 3'd0) begin
          assert (!released);
        end
      end
    end
  end

  // The registered drop pick names a line waiting in its drop state.
  for (genvar i = 0; i < NW; i++) begin : g_drop
    always_comb begin
      if (rst_n && u_wt.drop_valid_q && (u_wt.drop_tag_q == IDX_W'(i))) begin
        assert (u_wt.g_line[i].u_line.state_q == 4'd8);
      end
    end
  end

endmodule
