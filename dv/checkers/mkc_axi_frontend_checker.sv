// Protocol and order assertions for the AXI front end.
module mkc_axi_frontend_checker
  import mkc_fabric_pkg::*;
  import mkc_pkg::*;
#(
  parameter int unsigned DATA_WIDTH      = 512,
  parameter int unsigned NUM_WR_TRACKERS = 64,
  parameter int unsigned NUM_RD_TRACKERS = 96,
  parameter int unsigned NUM_STREAMS     = 32,
  localparam int unsigned STRB_W         = DATA_WIDTH / 8,
  localparam int unsigned POISON_W       = DATA_WIDTH / 64
) (
  input logic                   clk,
  input logic                   rst_n,

  // AXI
  input logic                   axi_awvalid,
  input logic                   axi_awready,
  input logic [ID_W-1:0]        axi_awid,
  input logic [ADDR_W-1:0]      axi_awaddr,
  input logic [LEN_W-1:0]       axi_awlen,
  input logic [2:0]             axi_awsize,
  input logic [1:0]             axi_awburst,
  input logic [AXUSER_W-1:0]    axi_awuser,
  input logic                   axi_wvalid,
  input logic                   axi_wready,
  input logic [DATA_WIDTH-1:0]  axi_wdata,
  input logic [STRB_W-1:0]      axi_wstrb,
  input logic                   axi_wlast,
  input logic [POISON_W-1:0]    axi_wuser,
  input logic                   axi_arvalid,
  input logic                   axi_arready,
  input logic [ID_W-1:0]        axi_arid,
  input logic [ADDR_W-1:0]      axi_araddr,
  input logic [LEN_W-1:0]       axi_arlen,
  input logic [2:0]             axi_arsize,
  input logic [1:0]             axi_arburst,
  input logic [AXUSER_W-1:0]    axi_aruser,

  // UNIT PORTS
  input mkc_stream_state_e      cu_all_stream_state [NUM_STREAMS],
  input logic [NUM_STREAMS-1:0] rg_fe_b_late,
  input mkc_abort_t             cu_all_abort,
  input logic                   wt_fe_burst_free_valid,
  input mkc_idx_t               wt_fe_burst_free_idx,
  input logic                   wt_fe_tag_free_valid,
  input mkc_idx_t               wt_fe_tag_free_idx,
  input mkc_burst_alloc_t       fe_all_wburst_alloc,
  input mkc_wr_alloc_t          fe_all_wr_alloc,
  input mkc_wline_t             fe_wt_wline,
  input logic                   rt_fe_burst_free_valid,
  input mkc_idx_t               rt_fe_burst_free_idx,
  input logic                   rt_fe_tag_free_valid,
  input mkc_idx_t               rt_fe_tag_free_idx,
  input mkc_burst_alloc_t       fe_all_rburst_alloc,
  input mkc_burst_release_t     oe_fe_rburst_release,
  input mkc_rd_alloc_t          fe_all_rd_alloc,
  input logic                   fp_fe_wbuf_rd_valid,
  input logic                   fe_fp_wbuf_valid_q,
  input logic [STRB_W-1:0]      fe_fp_wbuf_mask_q,
  input logic [POISON_W-1:0]    fe_fp_wbuf_ded_q,
  input mkc_err_event_t         fe_cu_err [FE_ERR_PORTS],

  // INTERNAL HANDSHAKES
  input logic                   aw_take,
  input logic                   awq_ready,
  input logic                   w_take,
  input logic                   wq_valid,
  input logic                   wq_ready,
  input logic                   wq_pop,
  input logic                   release_ready,

  // MARKS AND WRITE BUFFER DECODE
  input logic [NUM_WR_TRACKERS-1:0] wr_burst_live,
  input logic [NUM_WR_TRACKERS-1:0] wr_burst_marked,
  input mkc_stream_t            wr_burst_stream [NUM_WR_TRACKERS],
  input logic [NUM_RD_TRACKERS-1:0] rd_burst_live,
  input logic [NUM_RD_TRACKERS-1:0] rd_burst_marked,
  input mkc_stream_t            rd_burst_stream [NUM_RD_TRACKERS],
  input logic                   wbuf_valid_s2,
  input logic [POISON_W-1:0]    wbuf_chunk_double,
  input logic [POISON_W-1:0]    wbuf_chunk_enabled
);

  localparam int unsigned ROWS = LINE_BYTES / STRB_W;
  localparam int unsigned SHADOW = 256;
  localparam int unsigned SHADOW_W = $clog2(SHADOW);

  function automatic logic stream_normal(mkc_stream_t stream);
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      if (stream == STREAM_W'(s)) begin
        return cu_all_stream_state[s] == STREAM_NORMAL;
      end
    end
    return 1'b0;
  endfunction

  // AXI SOURCE RULES
  // These check the master, so a failure here points at the testbench.
  axi_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid && !axi_awready |=> axi_awvalid && $stable(
      {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awuser}
  ));
  axi_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      {axi_wdata, axi_wstrb, axi_wlast, axi_wuser}
  ));
  axi_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      {axi_araddr, axi_arid, axi_arlen, axi_arsize, axi_arburst, axi_aruser}
  ));

  // RESET
  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !axi_awready && !axi_wready && !axi_arready);
  valid_low_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !fe_all_wburst_alloc.valid && !fe_all_wr_alloc.valid && !fe_wt_wline.valid
            && !fe_all_rburst_alloc.valid && !fe_all_rd_alloc.valid && !fe_fp_wbuf_valid_q);
  ready_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |=> axi_awready && axi_arready);

  // OFFERED ENTRIES AND TAGS
  wburst_takes_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_all_wburst_alloc.valid |-> wt_fe_burst_free_valid
                                  && fe_all_wburst_alloc.burst == wt_fe_burst_free_idx);
  wr_tag_takes_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_all_wr_alloc.valid && fe_all_wr_alloc.has_tag |-> wt_fe_tag_free_valid
                                                        && fe_all_wr_alloc.tag == wt_fe_tag_free_idx);
  rburst_takes_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_all_rburst_alloc.valid |-> rt_fe_burst_free_valid
                                  && fe_all_rburst_alloc.burst == rt_fe_burst_free_idx);
  rd_tag_takes_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_all_rd_alloc.valid && fe_all_rd_alloc.has_tag |-> rt_fe_tag_free_valid
                                                        && fe_all_rd_alloc.tag == rt_fe_tag_free_idx);

  // STREAM CHECKS AT THE HANDSHAKE
  // The stream state and the B mode count in the handshake cycle. An abort of the stream from
  // that cycle until the burst is passed on marks it, which it reports as err.
  typedef struct {
    mkc_stream_t     stream;
    logic            err;
    logic            b_late;
    longint unsigned aws;     // AW handshakes so far, this cycle included
  } handshake_t;

  longint unsigned aw_count;

  handshake_t aw_waiting [$];
  handshake_t ar_waiting [$];

  function automatic logic late_of(mkc_stream_t stream);
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      if (stream == STREAM_W'(s)) begin
        return rg_fe_b_late[s];
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_waiting.delete();
      ar_waiting.delete();
      aw_count = 0;
    end else begin
      if (cu_all_abort.valid) begin
        foreach (aw_waiting[k]) begin
          if (aw_waiting[k].stream == cu_all_abort.stream) aw_waiting[k].err = 1'b1;
        end
        foreach (ar_waiting[k]) begin
          if (ar_waiting[k].stream == cu_all_abort.stream) ar_waiting[k].err = 1'b1;
        end
      end
      if (fe_all_wburst_alloc.valid) begin
        wburst_after_handshake :
        assert (aw_waiting.size() != 0)
        else $error("write burst passed on without an AW handshake");
        if (aw_waiting.size() != 0) begin
          wburst_err_rule :
          assert (fe_all_wburst_alloc.err == aw_waiting[0].err)
          else
            $error(
                "write burst err %0b, expected %0b from its handshake",
                fe_all_wburst_alloc.err,
                aw_waiting[0].err
            );
          wburst_b_mode :
          assert (fe_all_wburst_alloc.b_late == aw_waiting[0].b_late)
          else
            $error(
                "write burst B mode %0b, S_CTRL held %0b at its handshake",
                fe_all_wburst_alloc.b_late,
                aw_waiting[0].b_late
            );
          void'(aw_waiting.pop_front());
        end
      end
      // The fence count of the ordering engine covers the AWs passed on, so an AR carries the
      // number of AWs of its stream handshaken before it or in its cycle that are still held.
      if (fe_all_rburst_alloc.valid) begin
        rburst_after_handshake :
        assert (ar_waiting.size() != 0)
        else $error("read burst passed on without an AR handshake");
      end
      if (fe_all_rburst_alloc.valid && ar_waiting.size() != 0) begin
        int unsigned ahead;
        ahead = 0;
        foreach (aw_waiting[k]) begin
          if (aw_waiting[k].aws <= ar_waiting[0].aws && aw_waiting[k].stream == ar_waiting[0].stream) begin
            ahead++;
          end
        end
        rburst_aw_ahead :
        assert (int'(fe_all_rburst_alloc.aw_ahead) == ahead)
        else
          $error(
              "AR passed on with %0d AWs of its stream ahead, %0d are still held",
              fe_all_rburst_alloc.aw_ahead,
              ahead
          );
        rburst_err_rule :
        assert (fe_all_rburst_alloc.err == ar_waiting[0].err)
        else
          $error(
              "read burst err %0b, expected %0b from its handshake",
              fe_all_rburst_alloc.err,
              ar_waiting[0].err
          );
        rburst_b_mode_clear :
        assert (!fe_all_rburst_alloc.b_late)
        else $error("read burst passed on with a B mode");
        void'(ar_waiting.pop_front());
      end
      if (axi_awvalid && axi_awready) begin
        aw_count++;
        aw_waiting.push_back('{aws: aw_count, stream: axi_awuser[AXUSER_STREAM_LSB+:STREAM_W],
                             err:
                             !
                             stream_normal
                             (
                                 axi_awuser[AXUSER_STREAM_LSB+:STREAM_W]
                             ) || (
                             cu_all_abort.valid
                             &&
                             cu_all_abort.stream
                             ==
                             axi_awuser[AXUSER_STREAM_LSB+:STREAM_W]
                             ),
                             b_late: late_of(axi_awuser[AXUSER_STREAM_LSB+:STREAM_W])});
      end
      if (axi_arvalid && axi_arready) begin
        ar_waiting.push_back('{aws: aw_count, stream: axi_aruser[AXUSER_STREAM_LSB+:STREAM_W],
                             err:
                             !
                             stream_normal
                             (
                                 axi_aruser[AXUSER_STREAM_LSB+:STREAM_W]
                             ) || (
                             cu_all_abort.valid
                             &&
                             cu_all_abort.stream
                             ==
                             axi_aruser[AXUSER_STREAM_LSB+:STREAM_W]
                             ),
                             b_late: 1'b0});
      end
    end
  end

  // INTERNAL QUEUES
  aw_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) aw_take |-> awq_ready);
  w_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fe_all_wr_alloc.valid |-> wq_ready);
  release_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    oe_fe_rburst_release.valid |-> release_ready);
  w_needs_line_op :
  assert property (@(posedge clk) disable iff (!rst_n) w_take |-> wq_valid);
  w_pop_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) wq_pop |-> w_take);

  // READ PLAN
  rd_plan_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_all_rd_alloc.valid |-> (fe_all_rd_alloc.beats_first != '0)
                              && (32'(fe_all_rd_alloc.beats_first) + 32'(fe_all_rd_alloc.beats_second) <= LINE_BYTES));
  rd_plan_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_all_rd_alloc.valid && (ROWS == 1 || fe_all_rd_alloc.first_row) |-> fe_all_rd_alloc.beats_second == '0);
  rd_plan_row_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_all_rd_alloc.valid && ROWS == 1 |-> !fe_all_rd_alloc.first_row);

  // WRITE BUFFER READ PORT
  wbuf_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    fp_fe_wbuf_rd_valid |-> ##3 fe_fp_wbuf_valid_q);
  wbuf_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) fe_fp_wbuf_valid_q |-> $past(
      fp_fe_wbuf_rd_valid, 3
  ));
  wbuf_ded_masked :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_fp_wbuf_valid_q |-> (fe_fp_wbuf_ded_q & ~chunk_enabled(
      fe_fp_wbuf_mask_q
  )) == '0);

  function automatic logic [POISON_W-1:0] chunk_enabled(logic [STRB_W-1:0] mask);
    for (int unsigned k = 0; k < POISON_W; k++) begin
      chunk_enabled[k] = |mask[8*k+:8];
    end
  endfunction

  // ERROR PORTS
  mkc_err_event_t sec_event;
  mkc_err_event_t poison_event;
  mkc_err_event_t range_event;

  assign sec_event    = fe_cu_err[0];
  assign poison_event = fe_cu_err[1];
  assign range_event  = fe_cu_err[2];

  sec_port_kind:
  assert property (@(posedge clk) disable iff (!rst_n)
    sec_event.valid |-> sec_event.kind == EVT_WBUF_SEC && fe_fp_wbuf_valid_q && sec_event.tag_valid);
  poison_port_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    poison_event.valid |-> poison_event.kind == EVT_DEV_POISON && fe_wt_wline.valid && fe_wt_wline.has_tag
                           && poison_event.tag == fe_wt_wline.tag);
  range_port_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    range_event.valid |-> range_event.kind == ERR_STREAM_RANGE && !range_event.tag_valid
                          && 32'(range_event.stream) >= NUM_STREAMS);
  range_port_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    range_event.valid && range_event.is_read |-> $past(
      fe_all_rburst_alloc.valid
  ));
  range_port_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    range_event.valid && !range_event.is_read |-> $past(
      fe_all_wburst_alloc.valid
  ));

  // SHADOW ORDER
  // Bursts are split in order of acceptance (writes) or release (reads), and
  // fe_wt_wline follows fe_all_wr_alloc one for one.
  typedef struct packed {
    logic     has_tag;
    mkc_idx_t tag;
    mkc_idx_t burst;
    logic     last;
  } shadow_op_t;

  mkc_idx_t   wburst_fifo [SHADOW];
  mkc_idx_t   release_fifo [SHADOW];
  shadow_op_t wop_fifo [SHADOW];
  logic [SHADOW_W:0] wburst_head_q, wburst_tail_q;
  logic [SHADOW_W:0] release_head_q, release_tail_q;
  logic [SHADOW_W:0] wop_head_q, wop_tail_q;
  logic [NUM_WR_TRACKERS-1:0] wlive_q;
  logic [NUM_WR_TRACKERS-1:0] wmarked_q;
  mkc_stream_t                wstream_q [NUM_WR_TRACKERS];
  logic [NUM_RD_TRACKERS-1:0] rlive_q;
  logic [NUM_RD_TRACKERS-1:0] rreleased_q;
  logic [NUM_RD_TRACKERS-1:0] rmarked_q;
  logic [NUM_RD_TRACKERS-1:0] rerr_q;
  mkc_stream_t                rstream_q [NUM_RD_TRACKERS];

  mkc_idx_t   wburst_head;
  mkc_idx_t   release_head;
  shadow_op_t wop_head;
  logic       wr_untagged;
  logic       rd_untagged;

  assign wburst_head  = wburst_fifo[wburst_head_q[SHADOW_W-1:0]];
  assign release_head = release_fifo[release_head_q[SHADOW_W-1:0]];
  assign wop_head     = wop_fifo[wop_head_q[SHADOW_W-1:0]];
  assign wr_untagged  = wmarked_q[fe_all_wr_alloc.burst]
                      | (cu_all_abort.valid && cu_all_abort.stream == fe_all_wr_alloc.stream);
  assign rd_untagged  = rmarked_q[fe_all_rd_alloc.burst] | rerr_q[fe_all_rd_alloc.burst]
                      | (cu_all_abort.valid && cu_all_abort.stream == fe_all_rd_alloc.stream);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wburst_head_q  <= '0;
      wburst_tail_q  <= '0;
      release_head_q <= '0;
      release_tail_q <= '0;
      wop_head_q     <= '0;
      wop_tail_q     <= '0;
      wlive_q        <= '0;
      wmarked_q      <= '0;
      rlive_q        <= '0;
      rreleased_q    <= '0;
      rmarked_q      <= '0;
      rerr_q         <= '0;
    end else begin
      if (cu_all_abort.valid) begin
        for (int unsigned b = 0; b < NUM_WR_TRACKERS; b++) begin
          if (wlive_q[b] && wstream_q[b] == cu_all_abort.stream) begin
            wmarked_q[b] <= 1'b1;
          end
        end
        for (int unsigned b = 0; b < NUM_RD_TRACKERS; b++) begin
          if (rlive_q[b] && rstream_q[b] == cu_all_abort.stream) begin
            rmarked_q[b] <= 1'b1;
          end
        end
      end
      if (fe_all_wburst_alloc.valid) begin
        wburst_fifo[wburst_tail_q[SHADOW_W-1:0]] <= fe_all_wburst_alloc.burst;
        wburst_tail_q <= wburst_tail_q + 1'b1;
        wlive_q[fe_all_wburst_alloc.burst]   <= 1'b1;
        wstream_q[fe_all_wburst_alloc.burst] <= fe_all_wburst_alloc.stream;
        wmarked_q[fe_all_wburst_alloc.burst] <= fe_all_wburst_alloc.err
          | (cu_all_abort.valid && cu_all_abort.stream == fe_all_wburst_alloc.stream);
      end
      if (fe_all_wr_alloc.valid) begin
        wop_fifo[wop_tail_q[SHADOW_W-1:0]] <= '{has_tag: fe_all_wr_alloc.has_tag, tag: fe_all_wr_alloc.tag,
                                                burst: fe_all_wr_alloc.burst, last: fe_all_wr_alloc.last};
        wop_tail_q <= wop_tail_q + 1'b1;
        if (fe_all_wr_alloc.last) begin
          wburst_head_q <= wburst_head_q + 1'b1;
          wlive_q[fe_all_wr_alloc.burst] <= 1'b0;
        end
      end
      if (fe_wt_wline.valid) begin
        wop_head_q <= wop_head_q + 1'b1;
      end
      if (fe_all_rburst_alloc.valid) begin
        rlive_q[fe_all_rburst_alloc.burst]     <= 1'b1;
        rreleased_q[fe_all_rburst_alloc.burst] <= 1'b0;
        rerr_q[fe_all_rburst_alloc.burst]      <= 1'b0;
        rstream_q[fe_all_rburst_alloc.burst]   <= fe_all_rburst_alloc.stream;
        rmarked_q[fe_all_rburst_alloc.burst]   <= fe_all_rburst_alloc.err
          | (cu_all_abort.valid && cu_all_abort.stream == fe_all_rburst_alloc.stream);
      end
      if (oe_fe_rburst_release.valid) begin
        release_fifo[release_tail_q[SHADOW_W-1:0]] <= oe_fe_rburst_release.burst;
        release_tail_q <= release_tail_q + 1'b1;
        rreleased_q[oe_fe_rburst_release.burst] <= 1'b1;
        rerr_q[oe_fe_rburst_release.burst]      <= oe_fe_rburst_release.err;
      end
      if (fe_all_rd_alloc.valid && fe_all_rd_alloc.last) begin
        release_head_q <= release_head_q + 1'b1;
        rlive_q[fe_all_rd_alloc.burst] <= 1'b0;
      end
    end
  end

  wr_op_burst_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_all_wr_alloc.valid |-> wburst_head_q != wburst_tail_q && fe_all_wr_alloc.burst == wburst_head);
  wr_op_tag_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_all_wr_alloc.valid |-> fe_all_wr_alloc.has_tag == !wr_untagged);
  wline_follows_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_wt_wline.valid |-> wop_head_q != wop_tail_q
                          && fe_wt_wline.has_tag == wop_head.has_tag
                          && (!wop_head.has_tag || fe_wt_wline.tag == wop_head.tag)
                          && fe_wt_wline.burst == wop_head.burst
                          && fe_wt_wline.wlast == wop_head.last);
  wop_shadow_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wop_tail_q - wop_head_q) < (SHADOW_W + 1)'(SHADOW));

  release_of_live_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    oe_fe_rburst_release.valid |-> rlive_q[oe_fe_rburst_release.burst]
                                   && !rreleased_q[oe_fe_rburst_release.burst]);
  rd_op_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_all_rd_alloc.valid |-> release_head_q != release_tail_q && fe_all_rd_alloc.burst == release_head);
  rd_op_tag_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_all_rd_alloc.valid |-> fe_all_rd_alloc.has_tag == !rd_untagged);

  // WLAST AGAINST AWLEN
  // Kept as queues because W beats can run ahead of their AW.
  int unsigned aw_lengths [$];
  int unsigned w_lengths [$];
  int unsigned w_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lengths.delete();
      w_lengths.delete();
      w_count = 0;
    end else begin
      if (axi_awvalid && axi_awready) begin
        aw_lengths.push_back(int'(axi_awlen) + 1);
      end
      if (axi_wvalid && axi_wready) begin
        w_count++;
        if (axi_wlast) begin
          w_lengths.push_back(w_count);
          w_count = 0;
        end
      end
      while (aw_lengths.size() > 0 && w_lengths.size() > 0) begin
        wlast_matches_awlen :
        assert (aw_lengths[0] == w_lengths[0])
        else $error("WLAST after %0d beats, AWLEN asks for %0d", w_lengths[0], aw_lengths[0]);
        void'(aw_lengths.pop_front());
        void'(w_lengths.pop_front());
      end
      if (aw_lengths.size() > 0) begin
        wlast_not_late :
        assert (w_count < aw_lengths[0])
        else $error("W burst runs past AWLEN (%0d beats)", aw_lengths[0]);
      end
    end
  end

  // COVER POINTS
  // A burst counts as started once its first op has been split.
  logic [NUM_WR_TRACKERS-1:0] wr_started_q;
  logic [NUM_RD_TRACKERS-1:0] rd_started_q;
  mkc_stream_state_e          state_last_q [NUM_STREAMS];
  logic [MAX_STREAMS-1:0]     reenabled_now;
  logic                       op_marked_at_split;
  logic                       unsplit_reached;
  logic                       reenable_meets_mark;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_started_q <= '0;
      rd_started_q <= '0;
      for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
        state_last_q[s] <= STREAM_NORMAL;
      end
    end else begin
      if (fe_all_wr_alloc.valid) begin
        wr_started_q[fe_all_wr_alloc.burst] <= 1'b1;
      end
      if (fe_all_wburst_alloc.valid) begin
        wr_started_q[fe_all_wburst_alloc.burst] <= 1'b0;
      end
      if (fe_all_rd_alloc.valid) begin
        rd_started_q[fe_all_rd_alloc.burst] <= 1'b1;
      end
      if (fe_all_rburst_alloc.valid) begin
        rd_started_q[fe_all_rburst_alloc.burst] <= 1'b0;
      end
      for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
        state_last_q[s] <= cu_all_stream_state[s];
      end
    end
  end

  always_comb begin
    reenabled_now = '0;
    for (int unsigned s = 0; s < NUM_STREAMS; s++) begin
      reenabled_now[s] = (state_last_q[s] != STREAM_NORMAL)
                         && (cu_all_stream_state[s] == STREAM_NORMAL);
    end

    op_marked_at_split = cu_all_abort.valid
        && ((fe_all_wr_alloc.valid && (fe_all_wr_alloc.stream == cu_all_abort.stream)
             && !wr_burst_marked[fe_all_wr_alloc.burst])
            || (fe_all_rd_alloc.valid && (fe_all_rd_alloc.stream == cu_all_abort.stream)
                && !rd_burst_marked[fe_all_rd_alloc.burst]));

    unsplit_reached     = 1'b0;
    reenable_meets_mark = 1'b0;
    for (int unsigned b = 0; b < NUM_WR_TRACKERS; b++) begin
      if (wr_burst_live[b] && !wr_burst_marked[b] && !wr_started_q[b]
          && (wr_burst_stream[b] == cu_all_abort.stream)) begin
        unsplit_reached |= cu_all_abort.valid;
      end
      if (wr_burst_live[b] && wr_burst_marked[b]) begin
        reenable_meets_mark |= reenabled_now[wr_burst_stream[b]];
      end
    end
    for (int unsigned b = 0; b < NUM_RD_TRACKERS; b++) begin
      if (rd_burst_live[b] && !rd_burst_marked[b] && !rd_started_q[b]
          && (rd_burst_stream[b] == cu_all_abort.stream)) begin
        unsplit_reached |= cu_all_abort.valid;
      end
      if (rd_burst_live[b] && rd_burst_marked[b]) begin
        reenable_meets_mark |= reenabled_now[rd_burst_stream[b]];
      end
    end
  end

  cover_abort_marks_op_at_split :
  cover property (@(posedge clk) disable iff (!rst_n) op_marked_at_split);
  cover_abort_reaches_unsplit_burst :
  cover property (@(posedge clk) disable iff (!rst_n) unsplit_reached);
  cover_reenable_marked_burst_splitting :
  cover property (@(posedge clk) disable iff (!rst_n) reenable_meets_mark);
  cover_partial_write_ded :
  cover property (@(posedge clk) disable iff (!rst_n)
    fe_fp_wbuf_valid_q && (fe_fp_wbuf_ded_q != '0) && !(&fe_fp_wbuf_mask_q));
  cover_ded_unstrobed_chunk :
  cover property (@(posedge clk) disable iff (!rst_n)
    wbuf_valid_s2 && ((wbuf_chunk_double & ~wbuf_chunk_enabled) != '0));

endmodule

bind mkc_axi_frontend mkc_axi_frontend_checker #(
  .DATA_WIDTH      (DATA_WIDTH),
  .NUM_WR_TRACKERS (NUM_WR_TRACKERS),
  .NUM_RD_TRACKERS (NUM_RD_TRACKERS),
  .NUM_STREAMS     (NUM_STREAMS)
) u_checker (
  .clk                    (clk),
  .rst_n                  (rst_n),
  .axi_awvalid            (axi_awvalid),
  .axi_awready            (axi_awready),
  .axi_awid               (axi_awid),
  .axi_awaddr             (axi_awaddr),
  .axi_awlen              (axi_awlen),
  .axi_awsize             (axi_awsize),
  .axi_awburst            (axi_awburst),
  .axi_awuser             (axi_awuser),
  .axi_wvalid             (axi_wvalid),
  .axi_wready             (axi_wready),
  .axi_wdata              (axi_wdata),
  .axi_wstrb              (axi_wstrb),
  .axi_wlast              (axi_wlast),
  .axi_wuser              (axi_wuser),
  .axi_arvalid            (axi_arvalid),
  .axi_arready            (axi_arready),
  .axi_arid               (axi_arid),
  .axi_araddr             (axi_araddr),
  .axi_arlen              (axi_arlen),
  .axi_arsize             (axi_arsize),
  .axi_arburst            (axi_arburst),
  .axi_aruser             (axi_aruser),
  .cu_all_stream_state    (cu_all_stream_state),
  .rg_fe_b_late           (rg_fe_b_late),
  .cu_all_abort           (cu_all_abort),
  .wt_fe_burst_free_valid (wt_fe_burst_free_valid),
  .wt_fe_burst_free_idx   (wt_fe_burst_free_idx),
  .wt_fe_tag_free_valid   (wt_fe_tag_free_valid),
  .wt_fe_tag_free_idx     (wt_fe_tag_free_idx),
  .fe_all_wburst_alloc    (fe_all_wburst_alloc),
  .fe_all_wr_alloc        (fe_all_wr_alloc),
  .fe_wt_wline            (fe_wt_wline),
  .rt_fe_burst_free_valid (rt_fe_burst_free_valid),
  .rt_fe_burst_free_idx   (rt_fe_burst_free_idx),
  .rt_fe_tag_free_valid   (rt_fe_tag_free_valid),
  .rt_fe_tag_free_idx     (rt_fe_tag_free_idx),
  .fe_all_rburst_alloc    (fe_all_rburst_alloc),
  .oe_fe_rburst_release   (oe_fe_rburst_release),
  .fe_all_rd_alloc        (fe_all_rd_alloc),
  .fp_fe_wbuf_rd_valid    (fp_fe_wbuf_rd_valid),
  .fe_fp_wbuf_valid_q     (fe_fp_wbuf_valid_q),
  .fe_fp_wbuf_mask_q      (fe_fp_wbuf_mask_q),
  .fe_fp_wbuf_ded_q       (fe_fp_wbuf_ded_q),
  .fe_cu_err              (fe_cu_err),
  .aw_take                (aw_take),
  .awq_ready              (awq_ready),
  .w_take                 (w_take),
  .wq_valid               (wq_valid),
  .wq_ready               (wq_ready),
  .wq_pop                 (wq_pop),
  .release_ready          (release_ready),
  .wr_burst_live          (u_wr_marks.live_q),
  .wr_burst_marked        (u_wr_marks.marked_q),
  .wr_burst_stream        (u_wr_marks.stream_q),
  .rd_burst_live          (u_rd_marks.live_q),
  .rd_burst_marked        (u_rd_marks.marked_q),
  .rd_burst_stream        (u_rd_marks.stream_q),
  .wbuf_valid_s2          (u_wbuf.valid_s2_q),
  .wbuf_chunk_double      (u_wbuf.chunk_double),
  .wbuf_chunk_enabled     (u_wbuf.chunk_enabled)
);
